[tasks]
order
wrap0
wrap1
wrap2
wrap3
wrap_reach
bound
cover

[options]
order: mode bmc
order: depth 20
wrap0: mode bmc
wrap0: depth 30
wrap1: mode bmc
wrap1: depth 30
wrap2: mode bmc
wrap2: depth 30
wrap3: mode bmc
wrap3: depth 30
wrap_reach: mode bmc
wrap_reach: depth 27
wrap_reach: expect fail
bound: mode bmc
bound: depth 20
cover: mode cover
cover: depth 24

[engines]
order: abc bmc3
wrap0: abc bmc3
wrap1: abc bmc3
wrap2: abc bmc3
wrap3: abc bmc3
wrap_reach: abc bmc3
bound: abc bmc3
cover: smtbmc yices

[script]
order: read_slang -D FORMAL -f files.f --top hd_fv_jobs
wrap0: read_slang -D FORMAL -f files.f --top hd_fv_jobs -G SmallRings=1 -G Rings=1 -G Fair=1 -G Patience=1
wrap1: read_slang -D FORMAL -f files.f --top hd_fv_jobs -G SmallRings=1 -G Rings=2 -G Fair=1 -G Patience=1
wrap2: read_slang -D FORMAL -f files.f --top hd_fv_jobs -G SmallRings=1 -G Rings=4 -G Fair=1 -G Patience=1
wrap3: read_slang -D FORMAL -f files.f --top hd_fv_jobs -G SmallRings=1 -G Rings=8 -G Fair=1 -G Patience=1
wrap_reach: read_slang -D FORMAL -f files.f --top hd_fv_jobs -G SmallRings=1 -G Rings=1 -G WrapWitness=1 -G Fair=1 -G Patience=1
bound: read_slang -D FORMAL -f files.f --top hd_fv_jobs -G Fair=1
cover: read_slang -D FORMAL -f files.f --top hd_fv_jobs
# register file outputs become free inputs constrained by the harness
cutpoint w:u_jobs.enable w:u_jobs.credit_limit w:u_jobs.fetch_delay w:u_jobs.rank_frac w:u_jobs.rank_floor
cutpoint w:u_jobs.cb_start w:u_jobs.cb_bank w:u_jobs.cb_addr w:u_jobs.clear w:u_jobs.drain
cutpoint w:u_jobs.ring_enable w:u_jobs.ring_stopped w:u_jobs.ring_prio w:u_jobs.desc_base
cutpoint w:u_jobs.ring_size w:u_jobs.desc_prod w:u_jobs.cpl_base w:u_jobs.cpl_host_cons
cutpoint w:u_jobs.rec_data_id w:u_jobs.cons_wr w:u_jobs.counter_wr w:u_jobs.position_wdata
# descriptor contents and their validation become free as well
cutpoint w:u_jobs.g_ring*.u_ring.check_fault w:u_jobs.g_ring*.u_ring.check_exp_len
cutpoint w:u_jobs.g_ring*.u_ring.check_beats w:u_jobs.g_ring*.u_ring.head_desc_o
setundef -undriven -anyseq
prep -top hd_fv_jobs

[file files.f]
hd_pkg.sv
hd_reg_pkg.sv
hd_fifo.sv
hd_fv_ram_sp.sv
hd_jobs_check.sv
hd_jobs_ring.sv
hd_jobs_admit.sv
hd_jobs_cbload.sv
hd_jobs_rdmux.sv
hd_jobs_rec.sv
hd_jobs_ring_regs.sv
hd_jobs_regs.sv
hd_jobs.sv
hd_fv_jobs_check.sv
hd_fv_jobs.sv

[files]
../rtl/pkg/hd_pkg.sv
../rtl/pkg/hd_reg_pkg.sv
../rtl/common/hd_fifo.sv
hd_fv_ram_sp.sv
../rtl/jobs/hd_jobs_check.sv
../rtl/jobs/hd_jobs_ring.sv
../rtl/jobs/hd_jobs_admit.sv
../rtl/jobs/hd_jobs_cbload.sv
../rtl/jobs/hd_jobs_rdmux.sv
../rtl/jobs/hd_jobs_rec.sv
../rtl/jobs/hd_jobs_ring_regs.sv
../rtl/jobs/hd_jobs_regs.sv
../rtl/jobs/hd_jobs.sv
hd_fv_jobs_check.sv
hd_fv_jobs.sv
