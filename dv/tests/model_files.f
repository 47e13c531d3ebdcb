rtl/pkg/bw_pkg.sv
rtl/infra/bw_sim_pkg.sv
rtl/lpm/bw_lpm_pkg.sv
+incdir+dv/tb
dv/tb/bw_port_if.sv
dv/tb/bw_tb_pkg.sv
dv/tests/tb_model_check.sv
