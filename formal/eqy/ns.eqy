[gold]
read_slang -D SYNTHESIS formal/eqy/gold_cdiv_ns.sv --top gold_cdiv_ns
prep -top gold_cdiv_ns
rename gold_cdiv_ns cal_cdiv_ns_core

[gate]
read_slang -D SYNTHESIS -I rtl/common -f formal/eqy/cdiv_cores.f --top cal_cdiv_ns_core
prep -flatten -top cal_cdiv_ns_core
memory_map
opt -fast

[strategy sby]
use sby
depth 1
engine smtbmc bitwuzla
