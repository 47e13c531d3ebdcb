rtl/pkg/bw_pkg.sv
rtl/resolve/bw_route_sel.sv
rtl/resolve/bw_resolve.sv
dv/unit/resolve/tb_resolve.sv
