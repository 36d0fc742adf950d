rtl/iv_pkg.sv
rtl/if/iv_dir_if.sv
rtl/if/iv_bank_xbar_if.sv
rtl/common/iv_fifo.sv
rtl/common/iv_rr_arb.sv
-f rtl/dir/dir.f
rtl/sva/iv_chk_reset.sv
rtl/sva/iv_dir_chk.sv
rtl/sva/iv_dir_decide_chk.sv
rtl/sva/iv_dir_bind.sv
dv/unit/dir/tb_dir_ref_pkg.sv
dv/unit/dir/tb_dir.sv
