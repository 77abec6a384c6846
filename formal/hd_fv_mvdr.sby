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
read_slang -D FORMAL -f files.f --top hd_fv_mvdr
# the singular test is a cut point, so a weights job with a factor may skip or solve
cutpoint w:u_mvdr.head_singular
setundef -undriven -anyseq
prep -top hd_fv_mvdr

[file files.f]
hd_pkg.sv
hd_fifo.sv
hd_fv_mvdr_ram.sv
hd_fv_mvdr_solve.sv
hd_mvdr_fbuf.sv
hd_mvdr.sv
hd_fv_mvdr_check.sv
hd_fv_mvdr_bind.sv
hd_fv_mvdr.sv

[files]
../rtl/pkg/hd_pkg.sv
../rtl/common/hd_fifo.sv
hd_fv_mvdr_ram.sv
hd_fv_mvdr_solve.sv
../rtl/mvdr/hd_mvdr_fbuf.sv
../rtl/mvdr/hd_mvdr.sv
hd_fv_mvdr_check.sv
hd_fv_mvdr_bind.sv
hd_fv_mvdr.sv
