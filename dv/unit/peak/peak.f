rtl/pkg/hd_pkg.sv
rtl/common/hd_fifo.sv
rtl/common/hd_ram_1r1w.sv
rtl/common/hd_divider.sv
rtl/peak/hd_peak.sv
dv/unit/peak/tb_peak.sv
