# ---------------------------------------------------------------------------
# opcode_iv_port.ys : engine port against its listed hash opcodes
# ---------------------------------------------------------------------------

# The acceptance, address and response stages and the hash issue test call
# is_hash_op instead of listing the four opcodes. The whole port is read
# flat on both sides, so the four stages are proved together.

# gold
read_slang --allow-toplevel-iface-ports gold/rtl/iv_pkg.sv gold/rtl/port/iv_port.sv -y gold/rtl/port -y gold/rtl/common -y gold/rtl/if -G NUM_BANKS=2 --top iv_port --unroll-limit 100000
prep -flatten -top iv_port
memory_map
opt_clean
rename -top gold
design -stash gold

# gate
read_slang --allow-toplevel-iface-ports gate/rtl/iv_pkg.sv gate/rtl/port/iv_port.sv -y gate/rtl/port -y gate/rtl/common -y gate/rtl/if -G NUM_BANKS=2 --top iv_port --unroll-limit 100000
prep -flatten -top iv_port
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
