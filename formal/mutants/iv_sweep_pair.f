../../rtl/iv_pkg.sv
../../rtl/bank/iv_bank_pkg.sv
../../rtl/ras/iv_sweep_pkg.sv
../../rtl/ras/iv_ras_sweep_step.sv
../../rtl/ras/iv_ras_sweep.sv
iv_sweep_pair.sv
