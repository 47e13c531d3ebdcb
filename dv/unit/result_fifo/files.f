rtl/pkg/bw_pkg.sv
rtl/infra/bw_sim_pkg.sv
rtl/infra/bw_sram_1r1w.sv
rtl/infra/bw_fifo.sv
rtl/top/bw_result_fifo.sv
dv/unit/result_fifo/tb_result_fifo.sv
