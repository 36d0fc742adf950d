rtl/sva/iv_chk_reset.sv
rtl/sva/iv_fifo_chk.sv
rtl/sva/iv_fifo_bind.sv
rtl/sva/iv_fifo_head_chk.sv
rtl/sva/iv_fifo_head_bind.sv
rtl/sva/iv_err_queue_chk.sv
rtl/sva/iv_err_queue_bind.sv
rtl/sva/iv_ram_chk.sv
rtl/sva/iv_ram_bind.sv
rtl/sva/iv_port_chk.sv
rtl/sva/iv_port_bind.sv
rtl/sva/iv_port_rsp_chk.sv
rtl/sva/iv_port_rsp_bind.sv
rtl/sva/iv_port_turn_chk.sv
rtl/sva/iv_port_turn_bind.sv
rtl/sva/iv_xbar_chk.sv
rtl/sva/iv_xbar_bind.sv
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
rtl/sva/iv_mem_chk.sv
rtl/sva/iv_mem_bind.sv
rtl/sva/iv_mem_prefetch_chk.sv
rtl/sva/iv_mem_prefetch_bind.sv
rtl/sva/iv_csr_chk.sv
rtl/sva/iv_csr_bind.sv
rtl/sva/iv_io_chk.sv
rtl/sva/iv_io_bind.sv
rtl/sva/iv_hash_alloc_chk.sv
rtl/sva/iv_hash_alloc_bind.sv
rtl/sva/iv_bank_io_chk.sv
rtl/sva/iv_bank_io_bind.sv
rtl/sva/iv_pin_chk.sv
rtl/sva/iv_pin_bind.sv
rtl/sva/iv_bank_pin_chk.sv
rtl/sva/iv_bank_pin_bind.sv
rtl/sva/iv_bank_hold_chk.sv
rtl/sva/iv_bank_hold_bind.sv
rtl/sva/iv_ras_chk.sv
rtl/sva/iv_ras_bind.sv
rtl/sva/iv_ras_sweep_chk.sv
rtl/sva/iv_ras_sweep_bind.sv
rtl/sva/iv_csr_maint_chk.sv
rtl/sva/iv_csr_maint_bind.sv
rtl/sva/iv_bank_order_chk.sv
rtl/sva/iv_bank_order_bind.sv
rtl/sva/iv_bank_pin_turn_chk.sv
rtl/sva/iv_bank_pin_turn_bind.sv
rtl/sva/iv_bank_hash_order_chk.sv
rtl/sva/iv_bank_hash_order_bind.sv
rtl/sva/iv_mshr_probe_pass_chk.sv
rtl/sva/iv_mshr_probe_pass_bind.sv
