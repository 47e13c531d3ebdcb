-y dv/macros
rtl/pkg/bw_pkg.sv
rtl/infra/bw_sim_pkg.sv
dv/unit/common/tb_rank_pkg.sv
rtl/infra/bw_sram_1rw.sv
rtl/infra/bw_sram_1r1w.sv
rtl/infra/bw_fifo.sv
rtl/ecc/bw_secded_enc.sv
rtl/ecc/bw_secded_dec.sv
rtl/infra/bw_bank_ret.sv
rtl/ecc/bw_tbl_bank.sv
dv/unit/tbl_bank/tb_tbl_bank_bench.sv
dv/unit/tbl_bank/tb_tbl_bank.sv
