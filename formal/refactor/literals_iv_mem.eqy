# ---------------------------------------------------------------------------
# literals_iv_mem.eqy : memory unit against its revision before named widths
# ---------------------------------------------------------------------------

# The masters, read table, prefetcher and response children are read on both
# sides and flattened, and the RAMs are boxes compared at their pins. Only
# registers and ports are matched. Two banks.

[gold]
read_slang --allow-toplevel-iface-ports gold/rtl/iv_pkg.sv gold/rtl/mem/iv_mem.sv -y gold/rtl/mem -y gold/rtl/common -y gold/rtl/if --blackboxed-module iv_ram_1r1w --blackboxed-module iv_ram_1p -G NUM_BANKS=2 --top iv_mem --unroll-limit 100000
prep -flatten -top iv_mem
expose -evert t:iv_ram_1r1w t:iv_ram_1p
memory_map
opt_clean
select -set state t:$*dff* %x:+[Q] w:* %i
rename -hide w:* i:* o:* @state %u %u %d

[gate]
read_slang --allow-toplevel-iface-ports gate/rtl/iv_pkg.sv gate/rtl/mem/iv_mem.sv -y gate/rtl/mem -y gate/rtl/common -y gate/rtl/if --blackboxed-module iv_ram_1r1w --blackboxed-module iv_ram_1p -G NUM_BANKS=2 --top iv_mem --unroll-limit 100000
prep -flatten -top iv_mem
expose -evert t:iv_ram_1r1w t:iv_ram_1p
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
