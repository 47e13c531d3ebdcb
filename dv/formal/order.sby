[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL bw_pkg.sv bw_fifo.sv bw_sram_1r1w.sv bw_delay.sv bw_slot_delay.sv bw_admit.sv bw_result_fifo.sv bw_fv_order.sv --top bw_fv_order
prep -top bw_fv_order
async2sync

[files]
../../rtl/pkg/bw_pkg.sv
../../rtl/infra/bw_fifo.sv
../../rtl/infra/bw_sram_1r1w.sv
../../rtl/infra/bw_delay.sv
../../rtl/infra/bw_slot_delay.sv
../../rtl/top/bw_admit.sv
../../rtl/top/bw_result_fifo.sv
bw_fv_order.sv
