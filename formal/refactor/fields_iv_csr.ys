# ---------------------------------------------------------------------------
# fields_iv_csr.ys : register unit against its revision before named fields
# ---------------------------------------------------------------------------

# The error log child is read on both sides and flattened. Interface array
# ports of the top are read as plain ports.

# gold
read_slang --allow-toplevel-iface-ports gold/rtl/iv_pkg.sv gold/rtl/csr/iv_csr_pkg.sv gold/rtl/if/iv_apb_if.sv gold/rtl/if/iv_cfg_if.sv gold/rtl/if/iv_err_if.sv gold/rtl/if/iv_bump_if.sv gold/rtl/if/iv_maint_if.sv gold/rtl/csr/iv_csr.sv -y gold/rtl/csr -y gold/rtl/common -G NUM_PORTS=4 -G NUM_BANKS=2 -G NUM_ERR_SRCS=8 -G NUM_WAYS=8 -G NUM_MSHRS=4 -G NUM_SETS=16 --top iv_csr --unroll-limit 100000
prep -flatten -top iv_csr
memory_map
opt_clean
rename -top gold
design -stash gold

# gate
read_slang --allow-toplevel-iface-ports gate/rtl/iv_pkg.sv gate/rtl/csr/iv_csr_pkg.sv gate/rtl/if/iv_apb_if.sv gate/rtl/if/iv_cfg_if.sv gate/rtl/if/iv_err_if.sv gate/rtl/if/iv_bump_if.sv gate/rtl/if/iv_maint_if.sv gate/rtl/csr/iv_csr.sv -y gate/rtl/csr -y gate/rtl/common -G NUM_PORTS=4 -G NUM_BANKS=2 -G NUM_ERR_SRCS=8 -G NUM_WAYS=8 -G NUM_MSHRS=4 -G NUM_SETS=16 --top iv_csr --unroll-limit 100000
prep -flatten -top iv_csr
memory_map
opt_clean
rename -top gate
design -stash gate

# match and prove
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 5
equiv_induct -seq 5
equiv_status -assert
