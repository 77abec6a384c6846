rtl/pkg/hd_pkg.sv
rtl/mvdr/hd_mvdr_pkg.sv
rtl/common/hd_fifo.sv
rtl/common/hd_ram_1r1w.sv
rtl/common/hd_divider.sv
rtl/common/hd_add_split.sv
rtl/mvdr/hd_mvdr_fbuf.sv
rtl/mvdr/hd_mvdr_norm.sv
rtl/mvdr/hd_mvdr_quant.sv
rtl/mvdr/hd_mvdr_lane.sv
rtl/mvdr/hd_mvdr_solve.sv
rtl/mvdr/hd_mvdr.sv
formal/hd_fv_mvdr_check.sv
formal/hd_fv_mvdr_bind.sv
dv/unit/mvdr/tb_mvdr.sv
