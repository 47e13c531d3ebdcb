// The SECDED decoders of the 340-bit trie words expand to many megabytes of
// C++ with Verilator's default expansion, so both passes are turned off here.
-fno-expand
-fno-dfg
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
rtl/lpm/bw_lpm_pkg.sv
rtl/lpm/bw_lpm_stage_prefix.sv
rtl/lpm/bw_lpm_stage.sv
rtl/lpm/bw_lpm_walk.sv
rtl/lpm/bw_lpm_ret.sv
rtl/lpm/bw_lpm.sv
dv/unit/lpm/tb_lpm_pkg.sv
dv/unit/lpm/tb_lpm.sv
