rtl/pkg/bw_pkg.sv
rtl/infra/bw_sim_pkg.sv
rtl/infra/bw_sram_1r1w.sv
rtl/infra/bw_fifo.sv
dv/unit/fifo/tb_fifo.sv
