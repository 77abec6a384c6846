+incdir+dv/tb
dv/tb/hd_tb_apb_if.sv
dv/tb/hd_tb_pkg.sv
dv/tb/hd_tb_axi_mem.sv
dv/tb/hd_tb_axi_check.sv
dv/tb/hd_tb_cover.sv
dv/tb/tb.sv
formal/hd_fv_cond_check.sv
formal/hd_fv_cb_check.sv
formal/hd_fv_e2e_check.sv
formal/hd_fv_jobs_check.sv
formal/hd_fv_mvdr_check.sv
formal/hd_fv_bind.sv
formal/hd_fv_mvdr_bind.sv
