[tasks]
prove
bmc
cover_short cover
cover_long cover

[options]
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -DBW_STAGE_TEST bw_pkg.sv bw_fifo.sv bw_secded_enc.sv bw_secded_dec.sv bw_sram_1rw.sv bw_bank_ret.sv bw_tbl_bank.sv bw_fv_bank.sv --top bw_fv_bank
prep -top bw_fv_bank
async2sync
# units 0 and 1 (LAT 1 and 2) in cover_short, units 2 and 3 (LAT 3) in cover_long
cover_short: chformal -cover -remove bw_fv_bank/c:*unit?2?.c_* bw_fv_bank/c:*unit?3?.c_*
cover_long: chformal -cover -remove bw_fv_bank/c:*unit?0?.c_* bw_fv_bank/c:*unit?1?.c_*

[files]
../../rtl/pkg/bw_pkg.sv
../../rtl/infra/bw_fifo.sv
../../rtl/ecc/bw_secded_enc.sv
../../rtl/ecc/bw_secded_dec.sv
../../rtl/infra/bw_sram_1rw.sv
../../rtl/infra/bw_bank_ret.sv
../../rtl/ecc/bw_tbl_bank.sv
bw_fv_bank.sv
