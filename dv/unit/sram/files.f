-y dv/macros
rtl/pkg/bw_pkg.sv
rtl/infra/bw_sim_pkg.sv
dv/unit/common/tb_rank_pkg.sv
rtl/infra/bw_sram_1rw.sv
dv/unit/sram/tb_sram_bench.sv
dv/unit/sram/tb_sram.sv
