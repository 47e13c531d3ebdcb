rtl/pkg/bw_pkg.sv
rtl/top/bw_admit.sv
dv/unit/admit/tb_admit.sv
