rtl/pkg/bw_pkg.sv
rtl/infra/bw_sim_pkg.sv
rtl/infra/bw_sram_1r1w.sv
rtl/infra/bw_fifo.sv
rtl/infra/bw_delay.sv
rtl/infra/bw_slot_delay.sv
rtl/top/bw_admit.sv
rtl/top/bw_result_fifo.sv
dv/formal/bw_fv_order.sv
dv/formal/tb_fv_order.sv
