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
read_slang -D FORMAL hd_pkg.sv hd_reg_pkg.sv hd_fv_ram_sp.sv hd_secded_enc.sv hd_secded_dec.sv hd_cb.sv hd_fv_cb_check.sv hd_fv_cb.sv --top hd_fv_cb
setundef -undriven -anyseq
prep -top hd_fv_cb

[files]
../rtl/pkg/hd_pkg.sv
../rtl/pkg/hd_reg_pkg.sv
hd_fv_ram_sp.sv
../rtl/common/hd_secded_enc.sv
../rtl/common/hd_secded_dec.sv
../rtl/cb/hd_cb.sv
hd_fv_cb_check.sv
hd_fv_cb.sv
