rtl/iv_pkg.sv
rtl/hash/iv_hash_pkg.sv
rtl/if/iv_bank_xbar_if.sv
rtl/if/iv_bank_mem_if.sv
rtl/if/iv_cfg_if.sv
rtl/if/iv_dir_if.sv
rtl/if/iv_err_if.sv
rtl/if/iv_hash_if.sv
rtl/if/iv_bump_if.sv
rtl/if/iv_maint_if.sv
rtl/pin/iv_pin_pkg.sv
rtl/if/iv_pin_if.sv
-f rtl/common/common.f
-f rtl/dir/dir.f
-f rtl/hash/hash.f
-f rtl/bank/bank.f
rtl/sva/iv_chk_reset.sv
rtl/sva/iv_fifo_head_chk.sv
rtl/sva/iv_fifo_head_bind.sv
rtl/sva/iv_dir_chk.sv
rtl/sva/iv_dir_decide_chk.sv
rtl/sva/iv_dir_bind.sv
rtl/sva/iv_bank_chk.sv
rtl/sva/iv_bank_bind.sv
rtl/sva/iv_bank_pf_chk.sv
rtl/sva/iv_bank_pf_bind.sv
rtl/sva/iv_mshr_chk.sv
rtl/sva/iv_mshr_bind.sv
rtl/sva/iv_hash_chk.sv
rtl/sva/iv_hash_bind.sv
rtl/sva/iv_ram_chk.sv
rtl/sva/iv_ram_bind.sv
rtl/sva/iv_bank_io_chk.sv
rtl/sva/iv_bank_io_bind.sv
rtl/sva/iv_pin_chk.sv
rtl/sva/iv_pin_bind.sv
rtl/sva/iv_bank_pin_chk.sv
rtl/sva/iv_bank_pin_bind.sv
+incdir+dv/unit/bank
rtl/sva/iv_bank_hold_chk.sv
rtl/sva/iv_bank_hold_bind.sv
rtl/sva/iv_ras_chk.sv
rtl/sva/iv_ras_bind.sv
rtl/sva/iv_ras_sweep_chk.sv
rtl/sva/iv_ras_sweep_bind.sv
rtl/sva/iv_bank_order_chk.sv
rtl/sva/iv_bank_order_bind.sv
rtl/sva/iv_bank_pin_turn_chk.sv
rtl/sva/iv_bank_pin_turn_bind.sv
rtl/sva/iv_mshr_probe_pass_chk.sv
rtl/sva/iv_mshr_probe_pass_bind.sv
