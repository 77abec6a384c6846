[tasks]
bytes4
bytes8
bytes12
bytes16

[options]
mode prove

[engines]
abc pdr

[script]
bytes4: read_slang -D FORMAL hd_crc32.sv hd_fv_crc32.sv --top hd_fv_crc32 -G Bytes=4
bytes8: read_slang -D FORMAL hd_crc32.sv hd_fv_crc32.sv --top hd_fv_crc32 -G Bytes=8
bytes12: read_slang -D FORMAL hd_crc32.sv hd_fv_crc32.sv --top hd_fv_crc32 -G Bytes=12
bytes16: read_slang -D FORMAL hd_crc32.sv hd_fv_crc32.sv --top hd_fv_crc32 -G Bytes=16
prep -top hd_fv_crc32
flatten
techmap
opt -fast
# collapse the xor trees to bdds first, because sat engines stall on xor
# miters while the bdd of a parity function stays small
abc -script +strash;collapse;muxes;strash
techmap
opt -fast

[files]
../rtl/common/hd_crc32.sv
hd_fv_crc32.sv
