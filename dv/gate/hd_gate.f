+define+HD_SMALL
+define+HD_NETLIST
rtl/pkg/hd_pkg.sv
rtl/pkg/hd_reg_pkg.sv
dv/gate/hd_gate_ram.sv
dv/gate/hd_gate_macros.sv
+incdir+dv/tb
dv/tb/hd_tb_apb_if.sv
dv/tb/hd_tb_pkg.sv
dv/tb/hd_tb_axi_mem.sv
dv/tb/hd_tb_axi_check.sv
dv/tb/hd_tb_cover.sv
dv/tb/tb.sv
