-f rtl/bw_top.f
-y rtl/infra
-y rtl/ecc
-y rtl/hdr_parse
-y rtl/key_build
-y rtl/lpm
-y rtl/em
-y rtl/acl_walk
-y rtl/acl_bucket
-y rtl/resolve
-y rtl/ecmp
-y rtl/update
-y rtl/csr_stats
-y rtl/top
+incdir+dv/tb
dv/tb/bw_port_if.sv
dv/tb/bw_tb_pkg.sv
dv/tests/bw_top_tests_pkg.sv
dv/tb/tb_top.sv
