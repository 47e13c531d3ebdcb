rtl/pkg/bw_pkg.sv
rtl/infra/bw_sim_pkg.sv
rtl/infra/bw_sram_1r1w.sv
rtl/infra/bw_fifo.sv
rtl/infra/bw_slot_delay.sv
rtl/top/bw_admit.sv
rtl/update/bw_update_axi.sv
rtl/update/bw_update_cmd.sv
rtl/update/bw_update_exec.sv
rtl/update/bw_update.sv
dv/formal/bw_fv_version.sv
dv/formal/tb_fv_version.sv
