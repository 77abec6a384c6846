[gold]
read_slang -D SYNTHESIS --best-effort-hierarchy -G Cfg=hd_pkg::HdCfgSmall -G Index=0 gold/rtl/pkg/hd_pkg.sv gold/rtl/qr/hd_qr_pkg.sv gold/rtl/common/hd_add_split.sv gold/rtl/common/hd_cordic_stage.sv gold/rtl/qr/hd_qr_cordic.sv gold/rtl/qr/hd_qr_proc.sv --top hd_qr_proc
blackbox hd_qr_cordic*
prep -top hd_qr_proc

[gate]
read_slang -D SYNTHESIS --best-effort-hierarchy -G Cfg=hd_pkg::HdCfgSmall -G Index=0 gate/rtl/pkg/hd_pkg.sv gate/rtl/qr/hd_qr_pkg.sv gate/rtl/common/hd_add_split.sv gate/rtl/common/hd_cordic_stage.sv gate/rtl/qr/hd_qr_cordic.sv gate/rtl/qr/hd_qr_proc.sv --top hd_qr_proc
blackbox hd_qr_cordic*
prep -top hd_qr_proc

[collect *]
join *

[strategy sby]
use sby
depth 10
engine smtbmc bitwuzla
