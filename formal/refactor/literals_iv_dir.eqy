# ---------------------------------------------------------------------------
# literals_iv_dir.eqy : directory against its revision before named widths
# ---------------------------------------------------------------------------

# Only registers and ports are matched. Small build sizes.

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

[strategy sat]
use sat
depth 1
timeout 60

[strategy sby]
use sby
depth 3
engine smtbmc bitwuzla
timeout 600
