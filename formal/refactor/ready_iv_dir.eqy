# ---------------------------------------------------------------------------
# ready_iv_dir.eqy : directory against its own answer ready
# ---------------------------------------------------------------------------

# The snoop-answer ready moved from a register of the directory into the
# data FIFO's registered-ready option. Only registers and ports are matched,
# and the moved register is renamed to its former name. Small build sizes.

[gold]
read_slang --allow-toplevel-iface-ports gold/rtl/iv_pkg.sv gold/rtl/dir/iv_dir.sv -y gold/rtl/dir -y gold/rtl/common -y gold/rtl/if -G NUM_PORTS=4 -G NUM_MSHRS=4 --top iv_dir --unroll-limit 100000
prep -flatten -top iv_dir
memory_map
opt_clean
select -set state t:$*dff* %x:+[Q] w:* %i
rename -hide w:* i:* o:* @state %u %u %d

[gate]
read_slang --allow-toplevel-iface-ports gate/rtl/iv_pkg.sv gate/rtl/dir/iv_dir.sv -y gate/rtl/dir -y gate/rtl/common -y gate/rtl/if -G NUM_PORTS=4 -G NUM_MSHRS=4 --top iv_dir --unroll-limit 100000
prep -flatten -top iv_dir
memory_map
opt_clean
select -set state t:$*dff* %x:+[Q] w:* %i
rename -hide w:* i:* o:* @state %u %u %d
cd iv_dir
rename u_data_fifo.g_ready_reg.ready_q snpr_ready_q
cd ..

[strategy sat]
use sat
depth 1
timeout 60

[strategy sby]
use sby
depth 3
engine smtbmc bitwuzla
timeout 600
