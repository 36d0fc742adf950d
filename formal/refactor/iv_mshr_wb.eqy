# The RAM wrapper is a black box in both designs, so its ports are cut
# points and only the logic around it is compared.

[gold]
read_slang --allow-toplevel-iface-ports gold/rtl/iv_pkg.sv gold/rtl/bank/iv_bank_pkg.sv gold/rtl/bank/iv_mshr_wb.sv -y gold/rtl/common -y gold/rtl/if --blackboxed-module iv_ram_1r1w --top iv_mshr_wb --unroll-limit 100000
prep -flatten -top iv_mshr_wb
memory_map
opt_clean
select -set state t:$*dff* %x:+[Q] w:* %i
rename -hide w:* i:* o:* @state %u %u %d

[gate]
read_slang --allow-toplevel-iface-ports gate/rtl/iv_pkg.sv gate/rtl/bank/iv_bank_pkg.sv gate/rtl/bank/iv_mshr_wb.sv -y gate/rtl/common -y gate/rtl/if --blackboxed-module iv_ram_1r1w --top iv_mshr_wb --unroll-limit 100000
prep -flatten -top iv_mshr_wb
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
