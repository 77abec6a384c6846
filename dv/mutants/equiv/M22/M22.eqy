[gold]
read_slang -D SYNTHESIS --best-effort-hierarchy gold/rtl/pkg/hd_pkg.sv gold/rtl/qr/hd_qr_pkg.sv gold/rtl/common/hd_add_split.sv gold/rtl/common/hd_cordic_stage.sv gold/rtl/qr/hd_qr_cordic.sv --top hd_qr_cordic
blackbox hd_cordic_stage*
prep -top hd_qr_cordic

[gate]
read_slang -D SYNTHESIS --best-effort-hierarchy gate/rtl/pkg/hd_pkg.sv gate/rtl/qr/hd_qr_pkg.sv gate/rtl/common/hd_add_split.sv gate/rtl/common/hd_cordic_stage.sv gate/rtl/qr/hd_qr_cordic.sv --top hd_qr_cordic
blackbox hd_cordic_stage*
prep -top hd_qr_cordic

[collect *]
join *

[strategy sby]
use sby
depth 10
engine smtbmc bitwuzla
