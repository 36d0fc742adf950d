# ---------------------------------------------------------------------------
# literals_iv_pin.eqy : pin table against its revision before named widths
# ---------------------------------------------------------------------------

# The count RAM is a box on both sides, compared at its pins. Only registers
# and ports are matched. Four ports, eight ways, 16 entries.

[gold]
read_slang --allow-toplevel-iface-ports gold/rtl/iv_pkg.sv gold/rtl/pin/iv_pin_pkg.sv gold/rtl/pin/iv_pin.sv -y gold/rtl/pin -y gold/rtl/common -y gold/rtl/if --blackboxed-module iv_ram_1r1w -G NUM_PORTS=4 -G NUM_WAYS=8 -G NUM_ENTRIES=16 --top iv_pin --unroll-limit 100000
prep -flatten -top iv_pin
expose -evert t:iv_ram_1r1w
memory_map
opt_clean
select -set state t:$*dff* %x:+[Q] w:* %i
rename -hide w:* i:* o:* @state %u %u %d

[gate]
read_slang --allow-toplevel-iface-ports gate/rtl/iv_pkg.sv gate/rtl/pin/iv_pin_pkg.sv gate/rtl/pin/iv_pin.sv -y gate/rtl/pin -y gate/rtl/common -y gate/rtl/if --blackboxed-module iv_ram_1r1w -G NUM_PORTS=4 -G NUM_WAYS=8 -G NUM_ENTRIES=16 --top iv_pin --unroll-limit 100000
prep -flatten -top iv_pin
expose -evert t:iv_ram_1r1w
memory_map
opt_clean
select -set state t:$*dff* %x:+[Q] w:* %i
rename -hide w:* i:* o:* @state %u %u %d

[collect *]
group *

[strategy sby]
use sby
depth 1
engine smtbmc bitwuzla
timeout 600
