rtl/pkg/bw_pkg.sv
rtl/infra/bw_slot_delay.sv
rtl/hdr_parse/bw_hdr_parse_pkg.sv
rtl/hdr_parse/bw_hdr_entry.sv
rtl/hdr_parse/bw_hdr_step.sv
rtl/hdr_parse/bw_hdr_result.sv
rtl/hdr_parse/bw_hdr_parse.sv
dv/unit/hdr_parse/tb_hdr_parse.sv
