[gold]
read_slang -D SYNTHESIS -G Cfg=hd_pkg::HdCfgSmall gold/rtl/pkg/hd_pkg.sv gold/syn/macro_ports.v gold/rtl/common/hd_fifo.sv gold/rtl/common/hd_ram_1r1w.sv gold/rtl/common/hd_divider.sv gold/rtl/peak/hd_peak.sv --top hd_peak
prep -top hd_peak

[gate]
read_slang -D SYNTHESIS -G Cfg=hd_pkg::HdCfgSmall gate/rtl/pkg/hd_pkg.sv gate/syn/macro_ports.v gate/rtl/common/hd_fifo.sv gate/rtl/common/hd_ram_1r1w.sv gate/rtl/common/hd_divider.sv gate/rtl/peak/hd_peak.sv --top hd_peak
prep -top hd_peak

[collect *]
join *

[strategy sby]
use sby
depth 10
engine smtbmc bitwuzla
