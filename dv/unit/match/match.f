rtl/pkg/hd_pkg.sv
rtl/common/hd_fifo.sv
rtl/common/hd_add_split.sv
rtl/common/hd_secded_enc.sv
rtl/common/hd_secded_dec.sv
rtl/match/hd_match.sv
dv/unit/match/tb_match.sv
