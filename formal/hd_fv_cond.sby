[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL hd_pkg.sv hd_reg_pkg.sv hd_fifo.sv hd_fv_ram_sp.sv hd_cond.sv hd_fv_cond_check.sv hd_fv_cond.sv --top hd_fv_cond
setundef -undriven -anyseq
prep -top hd_fv_cond

[files]
../rtl/pkg/hd_pkg.sv
../rtl/pkg/hd_reg_pkg.sv
../rtl/common/hd_fifo.sv
hd_fv_ram_sp.sv
../rtl/cond/hd_cond.sv
hd_fv_cond_check.sv
hd_fv_cond.sv
