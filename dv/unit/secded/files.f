rtl/pkg/bw_pkg.sv
rtl/ecc/bw_secded_enc.sv
rtl/ecc/bw_secded_dec.sv
dv/unit/secded/tb_secded_width.sv
dv/unit/secded/tb_secded.sv
