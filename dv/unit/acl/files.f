+incdir+dv/tb
+incdir+dv/unit/acl
rtl/pkg/bw_pkg.sv
rtl/infra/bw_sim_pkg.sv
rtl/infra/bw_sram_1rw.sv
rtl/infra/bw_sram_1r1w.sv
rtl/infra/bw_fifo.sv
rtl/infra/bw_delay.sv
rtl/ecc/bw_secded_enc.sv
rtl/ecc/bw_secded_dec.sv
rtl/infra/bw_bank_ret.sv
rtl/ecc/bw_tbl_bank.sv
rtl/key_build/bw_key_mix.sv
rtl/acl_walk/bw_acl_level.sv
rtl/acl_walk/bw_acl_walk_ret.sv
rtl/acl_walk/bw_acl_walk.sv
rtl/acl_bucket/bw_acl_match.sv
rtl/acl_bucket/bw_acl_bucket_key.sv
rtl/acl_bucket/bw_acl_bucket_ret.sv
rtl/acl_bucket/bw_acl_bucket.sv
dv/unit/acl/tb_acl.sv
