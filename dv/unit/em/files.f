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
rtl/em/bw_em_stash.sv
rtl/em/bw_em_match.sv
rtl/em/bw_em_ret.sv
rtl/em/bw_em_table.sv
rtl/em/bw_em.sv
dv/unit/em/tb_em.sv
