# ---------------------------------------------------------------------------
# literals_iv_io.eqy : host port against its revision before named widths
# ---------------------------------------------------------------------------

# The burst decode, read and write children are read on both sides and
# flattened, and the line RAM is a box compared at its pins. Only registers
# and ports are matched, and each wide bus and burst table is proved as one
# partition rather than bit by bit. Two banks.

[gold]
read_slang --allow-toplevel-iface-ports gold/rtl/iv_pkg.sv gold/rtl/io/iv_io_pkg.sv gold/rtl/io/iv_io.sv -y gold/rtl/io -y gold/rtl/common -y gold/rtl/if --blackboxed-module iv_ram_1r1w -G NUM_BANKS=2 --top iv_io --unroll-limit 100000
prep -flatten -top iv_io
expose -evert t:iv_ram_1r1w
memory_map
opt_clean
select -set state t:$*dff* %x:+[Q] w:* %i
rename -hide w:* i:* o:* @state %u %u %d

[gate]
read_slang --allow-toplevel-iface-ports gate/rtl/iv_pkg.sv gate/rtl/io/iv_io_pkg.sv gate/rtl/io/iv_io.sv -y gate/rtl/io -y gate/rtl/common -y gate/rtl/if --blackboxed-module iv_ram_1r1w -G NUM_BANKS=2 --top iv_io --unroll-limit 100000
prep -flatten -top iv_io
expose -evert t:iv_ram_1r1w
memory_map
opt_clean
select -set state t:$*dff* %x:+[Q] w:* %i
rename -hide w:* i:* o:* @state %u %u %d

[collect *]
group xbar.req_beat
group xbar.snpr_beat
group u_rd.u_lines.wdata
group u_rd.info
group u_wr.info
group u_req.id_context

[strategy sat]
use sat
depth 1
timeout 60

[strategy sby]
use sby
depth 3
engine smtbmc bitwuzla
timeout 600
