[gold]
read_slang -D SYNTHESIS -G Cfg=hd_pkg::HdCfgSmall gold/rtl/pkg/hd_pkg.sv gold/rtl/common/hd_fifo.sv gold/syn/macro_ports.v gold/rtl/common/hd_ram_1r1w.sv gold/rtl/axi/hd_axi_wr.sv --top hd_axi_wr
blackbox hd_ram_1r1w*
prep -top hd_axi_wr

[gate]
read_slang -D SYNTHESIS -G Cfg=hd_pkg::HdCfgSmall gate/rtl/pkg/hd_pkg.sv gate/rtl/common/hd_fifo.sv gate/syn/macro_ports.v gate/rtl/common/hd_ram_1r1w.sv gate/rtl/axi/hd_axi_wr.sv --top hd_axi_wr
blackbox hd_ram_1r1w*
prep -top hd_axi_wr

[collect *]
join *

[strategy sby]
use sby
depth 10
engine smtbmc bitwuzla
