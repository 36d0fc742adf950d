# ---------------------------------------------------------------------------
# ready_iv_mem.eqy : memory unit against its own write-back ready
# ---------------------------------------------------------------------------

# The write-back input ready of each bank moved from a register of the
# memory unit into the FIFO's registered-ready option. Only registers and
# ports are matched, and the moved registers are renamed to their former
# names. Two banks.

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
cd iv_mem
rename g_bank_if[0].u_wb_in.g_ready_reg.ready_q g_bank_if[0].wb_in_ready
rename g_bank_if[1].u_wb_in.g_ready_reg.ready_q g_bank_if[1].wb_in_ready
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
