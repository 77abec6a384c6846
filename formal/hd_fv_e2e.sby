[tasks]
verdict
crc12
crc16
crc28
crc32
cover

[options]
verdict: mode bmc
verdict: depth 12
crc12: mode bmc
crc12: depth 10
crc16: mode bmc
crc16: depth 10
crc28: mode bmc
crc28: depth 10
crc32: mode bmc
crc32: depth 10
cover: mode cover
cover: depth 14

[engines]
verdict: smtbmc yices
crc12: abc bmc3
crc16: abc bmc3
crc28: abc bmc3
crc32: abc bmc3
cover: smtbmc yices

[script]
verdict: read_slang -D FORMAL -f files.f --top hd_fv_e2e
crc12: read_slang -D FORMAL -f files.f --top hd_fv_e2e -G CrcOnly=1 -G Length=12
crc16: read_slang -D FORMAL -f files.f --top hd_fv_e2e -G CrcOnly=1 -G Length=16
crc28: read_slang -D FORMAL -f files.f --top hd_fv_e2e -G CrcOnly=1 -G Length=28
crc32: read_slang -D FORMAL -f files.f --top hd_fv_e2e -G CrcOnly=1 -G Length=32
cover: read_slang -D FORMAL -f files.f --top hd_fv_e2e
setundef -undriven -anyseq
prep -top hd_fv_e2e

[file files.f]
hd_pkg.sv
hd_reg_pkg.sv
hd_crc32.sv
hd_fifo.sv
hd_fv_ram_sp.sv
hd_e2e_check.sv
hd_e2e_slots.sv
hd_e2e_rec.sv
hd_e2e.sv
hd_fv_e2e_check.sv
hd_fv_e2e.sv

[files]
../rtl/pkg/hd_pkg.sv
../rtl/pkg/hd_reg_pkg.sv
../rtl/common/hd_crc32.sv
../rtl/common/hd_fifo.sv
hd_fv_ram_sp.sv
../rtl/e2e/hd_e2e_check.sv
../rtl/e2e/hd_e2e_slots.sv
../rtl/e2e/hd_e2e_rec.sv
../rtl/e2e/hd_e2e.sv
hd_fv_e2e_check.sv
hd_fv_e2e.sv
