rtl/dir/iv_dir_decide.sv
rtl/dir/iv_dir_apply.sv
rtl/dir/iv_dir.sv
