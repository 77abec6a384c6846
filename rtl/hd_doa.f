rtl/pkg/hd_pkg.sv
rtl/pkg/hd_reg_pkg.sv
rtl/qr/hd_qr_pkg.sv
rtl/common/hd_rst_sync.sv
rtl/common/hd_fifo.sv
rtl/common/hd_ram_sp.sv
rtl/common/hd_ram_1r1w.sv
rtl/common/hd_secded_enc.sv
rtl/common/hd_secded_dec.sv
rtl/common/hd_divider.sv
rtl/common/hd_crc32.sv
rtl/jobs/hd_jobs_ring_regs.sv
rtl/jobs/hd_jobs_regs.sv
rtl/jobs/hd_jobs_ring.sv
rtl/jobs/hd_jobs_check.sv
rtl/jobs/hd_jobs_admit.sv
rtl/jobs/hd_jobs_rdmux.sv
rtl/jobs/hd_jobs_cbload.sv
rtl/jobs/hd_jobs_rec.sv
rtl/jobs/hd_jobs.sv
rtl/axi/hd_axi_age.sv
rtl/axi/hd_axi_rd.sv
rtl/axi/hd_axi_wr.sv
rtl/axi/hd_axi.sv
rtl/e2e/hd_e2e_check.sv
rtl/e2e/hd_e2e_slots.sv
rtl/e2e/hd_e2e_rec.sv
rtl/e2e/hd_e2e.sv
rtl/cond/hd_cond.sv
rtl/cov/hd_cov_mvdr.sv
rtl/cov/hd_cov.sv
rtl/common/hd_add_split.sv
rtl/common/hd_cordic_stage.sv
rtl/qr/hd_qr_cordic.sv
rtl/qr/hd_qr_proc.sv
rtl/qr/hd_qr_shadow.sv
rtl/qr/hd_qr_mvdr.sv
rtl/qr/hd_qr_factor.sv
rtl/qr/hd_qr.sv
rtl/cb/hd_cb.sv
rtl/match/hd_match.sv
rtl/peak/hd_peak.sv
rtl/safety/hd_safety_watchdog.sv
rtl/safety/hd_safety_st.sv
rtl/safety/hd_safety.sv
rtl/alive/hd_alive.sv
rtl/mvdr/hd_mvdr_pkg.sv
rtl/mvdr/hd_mvdr_fbuf.sv
rtl/mvdr/hd_mvdr_norm.sv
rtl/mvdr/hd_mvdr_quant.sv
rtl/mvdr/hd_mvdr_lane.sv
rtl/mvdr/hd_mvdr_solve.sv
rtl/mvdr/hd_mvdr.sv
rtl/top/hd_doa.sv
