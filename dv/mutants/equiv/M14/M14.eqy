[gold]
read_slang -D SYNTHESIS --best-effort-hierarchy -G Cfg=hd_pkg::HdCfgSmall gold/rtl/pkg/hd_pkg.sv gold/rtl/qr/hd_qr_pkg.sv gold/rtl/common/hd_fifo.sv gold/rtl/common/hd_add_split.sv gold/rtl/common/hd_cordic_stage.sv gold/rtl/qr/hd_qr_cordic.sv gold/rtl/qr/hd_qr_proc.sv gold/rtl/qr/hd_qr_shadow.sv gold/rtl/qr/hd_qr.sv --top hd_qr
blackbox hd_qr_proc* hd_qr_shadow*
prep -top hd_qr

[gate]
read_slang -D SYNTHESIS --best-effort-hierarchy -G Cfg=hd_pkg::HdCfgSmall gate/rtl/pkg/hd_pkg.sv gate/rtl/qr/hd_qr_pkg.sv gate/rtl/common/hd_fifo.sv gate/rtl/common/hd_add_split.sv gate/rtl/common/hd_cordic_stage.sv gate/rtl/qr/hd_qr_cordic.sv gate/rtl/qr/hd_qr_proc.sv gate/rtl/qr/hd_qr_shadow.sv gate/rtl/qr/hd_qr.sv --top hd_qr
blackbox hd_qr_proc* hd_qr_shadow*
prep -top hd_qr

[collect *]
join *

[strategy sby]
use sby
depth 10
engine smtbmc bitwuzla
