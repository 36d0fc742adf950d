rtl/ras/iv_sweep_pkg.sv
rtl/ras/iv_ras_sweep_step.sv
rtl/ras/iv_ras_sweep.sv
rtl/ras/iv_ras_scrub.sv
rtl/ras/iv_ras_inject.sv
