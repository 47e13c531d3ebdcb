[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL bw_pkg.sv bw_fifo.sv bw_sram_1r1w.sv bw_slot_delay.sv bw_admit.sv bw_update_axi.sv bw_update_cmd.sv bw_update_exec.sv bw_update.sv bw_fv_version.sv --top bw_fv_version
prep -top bw_fv_version
async2sync

[files]
../../rtl/pkg/bw_pkg.sv
../../rtl/infra/bw_fifo.sv
../../rtl/infra/bw_sram_1r1w.sv
../../rtl/infra/bw_slot_delay.sv
../../rtl/top/bw_admit.sv
../../rtl/update/bw_update_axi.sv
../../rtl/update/bw_update_cmd.sv
../../rtl/update/bw_update_exec.sv
../../rtl/update/bw_update.sv
bw_fv_version.sv
