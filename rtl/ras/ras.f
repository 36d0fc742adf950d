rtl/ras/iv_ras_scrub.sv
rtl/ras/iv_ras_inject.sv
