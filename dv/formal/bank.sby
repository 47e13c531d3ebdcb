[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -DBW_STAGE_TEST bw_pkg.sv bw_fifo.sv bw_secded_enc.sv bw_secded_dec.sv bw_sram_1rw.sv bw_bank_ret.sv bw_tbl_bank.sv bw_fv_bank.sv --top bw_fv_bank
prep -top bw_fv_bank
async2sync

[files]
../../rtl/pkg/bw_pkg.sv
../../rtl/infra/bw_fifo.sv
../../rtl/ecc/bw_secded_enc.sv
../../rtl/ecc/bw_secded_dec.sv
../../rtl/infra/bw_sram_1rw.sv
../../rtl/infra/bw_bank_ret.sv
../../rtl/ecc/bw_tbl_bank.sv
bw_fv_bank.sv
