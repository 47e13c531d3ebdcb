// =============================================================================
// bw_top.f : source files of bw_top in compile order
// =============================================================================
rtl/pkg/bw_pkg.sv
rtl/infra/bw_sim_pkg.sv
rtl/infra/bw_sram_1rw.sv
rtl/infra/bw_sram_1r1w.sv
rtl/infra/bw_fifo.sv
rtl/infra/bw_delay.sv
rtl/infra/bw_slot_delay.sv
rtl/infra/bw_rst_sync.sv
rtl/ecc/bw_secded_enc.sv
rtl/ecc/bw_secded_dec.sv
rtl/infra/bw_bank_ret.sv
rtl/ecc/bw_tbl_bank.sv
rtl/ecc/bw_ecc_scrub.sv
rtl/ecc/bw_ecc_log.sv
rtl/ecc/bw_ecc.sv
rtl/hdr_parse/bw_hdr_parse_pkg.sv
rtl/hdr_parse/bw_hdr_entry.sv
rtl/hdr_parse/bw_hdr_step.sv
rtl/hdr_parse/bw_hdr_result.sv
rtl/hdr_parse/bw_hdr_parse.sv
rtl/key_build/bw_key_mix.sv
rtl/key_build/bw_key_crc.sv
rtl/key_build/bw_key_toeplitz.sv
rtl/key_build/bw_key_build.sv
rtl/lpm/bw_lpm_pkg.sv
rtl/lpm/bw_lpm_stage_prefix.sv
rtl/lpm/bw_lpm_stage.sv
rtl/lpm/bw_lpm_walk.sv
rtl/lpm/bw_lpm_ret.sv
rtl/lpm/bw_lpm.sv
rtl/em/bw_em_stash.sv
rtl/em/bw_em_match.sv
rtl/em/bw_em_ret.sv
rtl/em/bw_em_table.sv
rtl/em/bw_em.sv
rtl/acl_walk/bw_acl_level.sv
rtl/acl_walk/bw_acl_walk_ret.sv
rtl/acl_walk/bw_acl_walk.sv
rtl/acl_bucket/bw_acl_match.sv
rtl/acl_bucket/bw_acl_bucket_key.sv
rtl/acl_bucket/bw_acl_bucket_ret.sv
rtl/acl_bucket/bw_acl_bucket.sv
rtl/resolve/bw_route_sel.sv
rtl/resolve/bw_resolve.sv
rtl/ecmp/bw_ecmp.sv
rtl/update/bw_update_axi.sv
rtl/update/bw_update_cmd.sv
rtl/update/bw_update_exec.sv
rtl/update/bw_update.sv
rtl/csr_stats/bw_csr_rule_cnt.sv
rtl/csr_stats/bw_csr_stats.sv
rtl/top/bw_admit.sv
rtl/top/bw_result_fifo.sv
rtl/top/bw_top.sv
