[gold]
read_slang -D SYNTHESIS --best-effort-hierarchy -G Cfg=hd_pkg::HdCfgSmall gold/rtl/pkg/hd_pkg.sv gold/rtl/qr/hd_qr_pkg.sv gold/rtl/common/hd_fifo.sv gold/rtl/common/hd_add_split.sv gold/rtl/common/hd_cordic_stage.sv gold/rtl/qr/hd_qr_cordic.sv gold/rtl/qr/hd_qr_proc.sv gold/rtl/qr/hd_qr_shadow.sv gold/syn/macro_ports.v gold/rtl/common/hd_ram_1r1w.sv gold/rtl/qr/hd_qr_mvdr.sv gold/rtl/qr/hd_qr_factor.sv gold/rtl/qr/hd_qr.sv --top hd_qr
blackbox hd_qr_proc* hd_qr_shadow* hd_qr_mvdr* hd_qr_factor*
prep -top hd_qr

[gate]
read_slang -D SYNTHESIS --best-effort-hierarchy -G Cfg=hd_pkg::HdCfgSmall gate/rtl/pkg/hd_pkg.sv gate/rtl/qr/hd_qr_pkg.sv gate/rtl/common/hd_fifo.sv gate/rtl/common/hd_add_split.sv gate/rtl/common/hd_cordic_stage.sv gate/rtl/qr/hd_qr_cordic.sv gate/rtl/qr/hd_qr_proc.sv gate/rtl/qr/hd_qr_shadow.sv gate/syn/macro_ports.v gate/rtl/common/hd_ram_1r1w.sv gate/rtl/qr/hd_qr_mvdr.sv gate/rtl/qr/hd_qr_factor.sv gate/rtl/qr/hd_qr.sv --top hd_qr
blackbox hd_qr_proc* hd_qr_shadow* hd_qr_mvdr* hd_qr_factor*
prep -top hd_qr

[collect *]
join *

[strategy sby]
use sby
depth 10
engine smtbmc bitwuzla
