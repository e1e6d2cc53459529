[gold]
read_slang -D SYNTHESIS formal/eqy/gold_cdiv_chan.sv --top gold_cdiv_chan -G NumChannels=6
prep -top gold_cdiv_chan
rename gold_cdiv_chan cal_cdiv_chan_core

[gate]
read_slang -D SYNTHESIS -I rtl/common -f formal/eqy/cdiv_cores.f --top cal_cdiv_chan_core -G NumChannels=6
prep -flatten -top cal_cdiv_chan_core
memory_map
opt -fast

[strategy sby]
use sby
depth 1
engine smtbmc bitwuzla
