`verilator_config
// -----------------------------------------------------------------------------
// public_top.vlt : top-level signals the cocotb testbench reaches
// -----------------------------------------------------------------------------
// The testbench drives and reads the top level's ports only, so only the top
// module is public. Making every module public blocks most of Verilator's
// optimization.
public_flat_rw -module "iv_l2" -var "*"
