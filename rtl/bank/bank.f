rtl/bank/iv_bank_pkg.sv
-f rtl/ras/ras.f
rtl/bank/iv_bank_queues.sv
rtl/bank/iv_bank_arrays.sv
rtl/bank/iv_bank_issue.sv
rtl/bank/iv_bank_lookup.sv
rtl/bank/iv_bank_victim.sv
rtl/bank/iv_bank_write.sv
rtl/bank/iv_bank_decide_outcome.sv
rtl/bank/iv_bank_decide_cmd.sv
rtl/bank/iv_bank_decide_rsp.sv
rtl/bank/iv_bank_decide_err.sv
rtl/bank/iv_bank_decide.sv
rtl/bank/iv_bank_owners.sv
rtl/bank/iv_bank_guard.sv
rtl/bank/iv_bank_data.sv
rtl/bank/iv_mshr_lists.sv
rtl/bank/iv_mshr_wb.sv
rtl/bank/iv_mshr_lookup.sv
rtl/bank/iv_mshr_offer.sv
rtl/bank/iv_mshr_pick.sv
rtl/bank/iv_mshr.sv
rtl/hash/iv_hash_alloc.sv
rtl/bank/iv_bank_err.sv
rtl/bank/iv_bank_atomic.sv
rtl/bank/iv_bank_hash.sv
rtl/bank/iv_bank_late.sv
rtl/bank/iv_bank_merge.sv
rtl/bank/iv_bank.sv
rtl/bank/iv_bank_io.sv
rtl/pin/iv_pin_free.sv
rtl/pin/iv_pin.sv
rtl/bank/iv_bank_pin.sv
rtl/bank/iv_bank_order.sv
rtl/bank/iv_bank_pin_turn.sv
