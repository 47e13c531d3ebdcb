rtl/pkg/bw_pkg.sv
rtl/infra/bw_sim_pkg.sv
rtl/infra/bw_sram_1r1w.sv
rtl/csr_stats/bw_csr_rule_cnt.sv
rtl/csr_stats/bw_csr_stats.sv
dv/unit/csr_stats/tb_csr_stats.sv
