rtl/pkg/bw_pkg.sv
rtl/infra/bw_sim_pkg.sv
rtl/infra/bw_sram_1r1w.sv
rtl/infra/bw_fifo.sv
rtl/update/bw_update_axi.sv
rtl/update/bw_update_cmd.sv
rtl/update/bw_update_exec.sv
rtl/update/bw_update.sv
dv/unit/update/tb_update.sv
