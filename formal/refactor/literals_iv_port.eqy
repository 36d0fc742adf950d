# ---------------------------------------------------------------------------
# literals_iv_port.eqy : engine port against its revision before named widths
# ---------------------------------------------------------------------------

# The acceptance, address and buffer children are read on both sides and
# flattened. Only registers and ports are matched. Two banks.

[gold]
read_slang --allow-toplevel-iface-ports gold/rtl/iv_pkg.sv gold/rtl/port/iv_port.sv -y gold/rtl/port -y gold/rtl/common -y gold/rtl/if -G NUM_BANKS=2 --top iv_port --unroll-limit 100000
prep -flatten -top iv_port
memory_map
opt_clean
select -set state t:$*dff* %x:+[Q] w:* %i
rename -hide w:* i:* o:* @state %u %u %d

[gate]
read_slang --allow-toplevel-iface-ports gate/rtl/iv_pkg.sv gate/rtl/port/iv_port.sv -y gate/rtl/port -y gate/rtl/common -y gate/rtl/if -G NUM_BANKS=2 --top iv_port --unroll-limit 100000
prep -flatten -top iv_port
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
