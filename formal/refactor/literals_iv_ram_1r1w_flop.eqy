# ---------------------------------------------------------------------------
# literals_iv_ram_1r1w_flop.eqy : RAM wrapper below the macro threshold
# ---------------------------------------------------------------------------

# Read with the macro define, so the threshold decides the implementation.
# Macros are boxes compared at their pins. Only registers and ports are
# matched.

[gold]
read_slang -D IV_ASAP7_MACROS gold/rtl/common/iv_ram_1r1w.sv -y gold/rtl/common/macros --blackboxed-module fakeram7_128x64 --blackboxed-module fakeregfile_128x64 -G WIDTH=32 -G DEPTH=16 --top iv_ram_1r1w
prep -flatten -top iv_ram_1r1w
expose -evert t:fakeram7_128x64 t:fakeregfile_128x64
memory_map
opt_clean
select -set state t:$*dff* %x:+[Q] w:* %i
rename -hide w:* i:* o:* @state %u %u %d

[gate]
read_slang -D IV_ASAP7_MACROS gate/rtl/common/iv_ram_1r1w.sv -y gate/rtl/common/macros --blackboxed-module fakeram7_128x64 --blackboxed-module fakeregfile_128x64 -G WIDTH=32 -G DEPTH=16 --top iv_ram_1r1w
prep -flatten -top iv_ram_1r1w
expose -evert t:fakeram7_128x64 t:fakeregfile_128x64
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
