rtl/pkg/hd_pkg.sv
rtl/pkg/hd_reg_pkg.sv
rtl/jobs/hd_jobs_check.sv
rtl/jobs/hd_jobs_ring.sv
rtl/jobs/hd_jobs_admit.sv
rtl/jobs/hd_jobs_rdmux.sv
rtl/jobs/hd_jobs_cbload.sv
rtl/jobs/hd_jobs_rec.sv
rtl/jobs/hd_jobs_ring_regs.sv
rtl/jobs/hd_jobs_regs.sv
rtl/jobs/hd_jobs.sv
dv/unit/jobs/tb.sv
