[gold]
read_slang -D SYNTHESIS -G Cfg=hd_pkg::HdCfgSmall --best-effort-hierarchy gold/rtl/pkg/hd_pkg.sv gold/rtl/common/hd_fifo.sv gold/rtl/common/hd_add_split.sv gold/rtl/match/hd_match.sv --top hd_match
blackbox hd_fifo*
prep -top hd_match

[gate]
read_slang -D SYNTHESIS -G Cfg=hd_pkg::HdCfgSmall --best-effort-hierarchy gate/rtl/pkg/hd_pkg.sv gate/rtl/common/hd_fifo.sv gate/rtl/common/hd_add_split.sv gate/rtl/match/hd_match.sv --top hd_match
blackbox hd_fifo*
prep -top hd_match

[collect *]
join *

[strategy sby]
use sby
depth 3
engine smtbmc bitwuzla
