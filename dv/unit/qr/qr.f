rtl/pkg/hd_pkg.sv
rtl/qr/hd_qr_pkg.sv
rtl/common/hd_fifo.sv
rtl/common/hd_ram_1r1w.sv
rtl/common/hd_add_split.sv
rtl/common/hd_cordic_stage.sv
rtl/qr/hd_qr_cordic.sv
rtl/qr/hd_qr_proc.sv
rtl/qr/hd_qr_shadow.sv
rtl/qr/hd_qr_mvdr.sv
rtl/qr/hd_qr_factor.sv
rtl/qr/hd_qr.sv
dv/unit/qr/tb_qr.sv
