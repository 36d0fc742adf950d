rtl/iv_pkg.sv
rtl/hash/iv_hash_pkg.sv
rtl/if/iv_axi_if.sv
rtl/if/iv_apb_if.sv
rtl/if/iv_cfg_if.sv
rtl/if/iv_err_if.sv
rtl/if/iv_port_xbar_if.sv
rtl/if/iv_bank_xbar_if.sv
rtl/if/iv_bank_mem_if.sv
rtl/if/iv_dir_if.sv
rtl/if/iv_bump_if.sv
rtl/if/iv_maint_if.sv
rtl/if/iv_hash_if.sv
rtl/pin/iv_pin_pkg.sv
rtl/if/iv_pin_if.sv
-f rtl/common/common.f
-f rtl/port/port.f
-f rtl/xbar/xbar.f
-f rtl/dir/dir.f
-f rtl/hash/hash.f
-f rtl/bank/bank.f
-f rtl/mem/mem.f
-f rtl/io/io.f
-f rtl/csr/csr.f
rtl/iv_l2.sv
