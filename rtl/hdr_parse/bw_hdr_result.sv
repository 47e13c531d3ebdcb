// =============================================================================
// bw_hdr_result.sv : parse result register
// =============================================================================

module bw_hdr_result #(
    parameter bw_pkg::bw_cfg_t CFG     = bw_pkg::BW_CFG_DEFAULT,
    parameter type             parse_t = bw_pkg::bw_parse_t
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  bw_hdr_parse_pkg::walk_t walk_i,
    input  bw_hdr_parse_pkg::acc_t  acc_i,
    output parse_t                  parse_o
);

  import bw_pkg::*;
  import bw_hdr_parse_pkg::*;

  logic unused_cfg;
  logic unused_walk;

  assign unused_cfg = ^CFG;
  assign unused_walk = ^{walk_i.active, walk_i.inner, walk_i.kind, walk_i.off, walk_i.lim,
                         walk_i.len_lim, walk_i.present, walk_i.first_more, walk_i.ext_count};

  // ===========================================================================
  // Result register
  // ===========================================================================

  logic             result_hdr;
  logic [EXC_W-1:0] result_outer_exc;
  logic [EXC_W-1:0] result_inner_exc;
  logic [      3:0] result_steps;
  acc_t             result_acc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_hdr       <= 1'b0;
      result_outer_exc <= '0;
      result_inner_exc <= '0;
      result_steps     <= '0;
    end else begin
      result_hdr       <= walk_i.hdr;
      result_outer_exc <= walk_i.outer_exc;
      result_inner_exc <= walk_i.inner_exc;
      result_steps     <= walk_i.steps;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_i.hdr) begin
      result_acc <= acc_i;
    end
  end

  // ===========================================================================
  // Result fields
  // ===========================================================================

  always_comb begin
    parse_o           = '0;
    parse_o.outer     = result_acc.outer;
    parse_o.vxlan_v   = result_acc.vxlan_v;
    parse_o.vni       = result_acc.vni;
    parse_o.inner     = result_acc.inner;
    parse_o.outer_exc = result_outer_exc;
    parse_o.inner_exc = result_inner_exc;
    parse_o.steps     = result_steps;
    parse_o.port      = result_acc.port;
    parse_o.pkt_len   = result_acc.pkt_len;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_outer_stops_inner :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_hdr && parse_o.outer_exc != EXC_NONE |-> parse_o.inner_exc == EXC_NONE
                                                   && !parse_o.inner.etype_v);

  a_inner_needs_vxlan :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_hdr && parse_o.inner.dmac_v |-> parse_o.outer.dport_v
                                          && parse_o.outer.dport == VXLAN_PORT);

  a_step_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_hdr |-> parse_o.steps <= 4'(MAX_STEPS));

  a_l4_needs_ip :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_hdr && parse_o.outer.sport_v |-> parse_o.outer.ipv4 || parse_o.outer.ipv6);
`endif

endmodule
