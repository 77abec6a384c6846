+incdir+dv/tb
dv/tb/hd_tb_apb_if.sv
dv/tb/hd_tb_pkg.sv
dv/tb/hd_tb_axi_mem.sv
dv/tb/tb.sv
