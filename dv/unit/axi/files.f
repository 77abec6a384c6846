rtl/pkg/hd_pkg.sv
rtl/common/hd_fifo.sv
rtl/common/hd_ram_1r1w.sv
rtl/axi/hd_axi_age.sv
rtl/axi/hd_axi_rd.sv
rtl/axi/hd_axi_wr.sv
rtl/axi/hd_axi.sv
dv/unit/axi/tb.sv
