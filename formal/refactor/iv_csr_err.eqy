[gold]
read_slang --allow-toplevel-iface-ports gold/rtl/iv_pkg.sv gold/rtl/csr/iv_csr_pkg.sv gold/rtl/csr/iv_csr_err.sv -y gold/rtl/common -y gold/rtl/if -G NUM_PORTS=4 -G NUM_BANKS=2 -G NUM_SRCS=8 --top iv_csr_err --unroll-limit 100000
prep -flatten -top iv_csr_err
memory_map
opt_clean
select -set state t:$*dff* %x:+[Q] w:* %i
rename -hide w:* i:* o:* @state %u %u %d

[gate]
read_slang --allow-toplevel-iface-ports gate/rtl/iv_pkg.sv gate/rtl/csr/iv_csr_pkg.sv gate/rtl/csr/iv_csr_err.sv -y gate/rtl/common -y gate/rtl/if -G NUM_PORTS=4 -G NUM_BANKS=2 -G NUM_SRCS=8 --top iv_csr_err --unroll-limit 100000
prep -flatten -top iv_csr_err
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
