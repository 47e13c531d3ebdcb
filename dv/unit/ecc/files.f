rtl/pkg/bw_pkg.sv
rtl/infra/bw_sim_pkg.sv
rtl/infra/bw_sram_1r1w.sv
rtl/infra/bw_fifo.sv
rtl/ecc/bw_ecc_scrub.sv
rtl/ecc/bw_ecc_log.sv
rtl/ecc/bw_ecc.sv
dv/unit/ecc/tb_ecc.sv
