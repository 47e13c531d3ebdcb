rtl/pkg/bw_pkg.sv
rtl/infra/bw_sim_pkg.sv
rtl/infra/bw_sram_1rw.sv
rtl/infra/bw_sram_1r1w.sv
rtl/infra/bw_fifo.sv
rtl/infra/bw_delay.sv
rtl/infra/bw_slot_delay.sv
rtl/ecc/bw_secded_enc.sv
rtl/ecc/bw_secded_dec.sv
rtl/infra/bw_bank_ret.sv
rtl/ecc/bw_tbl_bank.sv
rtl/key_build/bw_key_mix.sv
rtl/key_build/bw_key_crc.sv
rtl/key_build/bw_key_toeplitz.sv
rtl/key_build/bw_key_build.sv
dv/unit/key_build/tb_key_build.sv
