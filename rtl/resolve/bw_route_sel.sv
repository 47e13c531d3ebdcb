// =============================================================================
// bw_route_sel.sv : route priority selection
// =============================================================================

module bw_route_sel #(
    parameter bw_pkg::bw_cfg_t CFG         = bw_pkg::BW_CFG_DEFAULT,
    parameter type             lpm_out_t   = bw_pkg::bw_lpm_out_t,
    parameter type             em_out_t    = bw_pkg::bw_em_out_t,
    parameter type             route_sel_t = bw_pkg::bw_route_sel_t
) (
    input  logic             clk,
    input  logic             rst_n,
    input  bw_pkg::bw_slot_t slot_i,
    input  bw_pkg::bw_meta_t meta_i,
    input  lpm_out_t         lpm_i,
    input  em_out_t          em_i,
    output bw_pkg::bw_slot_t slot_o,
    output route_sel_t       route_o
);

  import bw_pkg::*;

  // only the exception and the default route steer the selection
  logic unused_inputs;

  assign unused_inputs = ^{CFG, meta_i.port, meta_i.epoch, meta_i.exc_inner, meta_i.kb_dbe,
                           meta_i.kb_dbe_bank, meta_i.exc_action, meta_i.def_action,
                           meta_i.def_qos, meta_i.def_nh, meta_i.hash};

  // ===========================================================================
  // Route priority
  // ===========================================================================

  route_sel_t route_d;

  always_comb begin
    route_d = '0;

    if (meta_i.exc != '0) begin
      route_d.src = SRC_NONE;
    end else if (em_i.flow_hit) begin
      route_d.route = em_i.flow_route;
      route_d.src   = SRC_FLOW;
    end else if (em_i.host_hit) begin
      route_d.route = em_i.host_route;
      route_d.src   = SRC_HOST;
    end else if (lpm_i.hit) begin
      route_d.route = lpm_i.route;
      route_d.src   = SRC_LPM;
    end else if (meta_i.vrf_default.valid) begin
      route_d.route = meta_i.vrf_default;
      route_d.src   = SRC_DEFAULT;
    end

    // lower bank of the two lookup errors
    if (lpm_i.err.dbe && (!em_i.err.dbe || (lpm_i.err.bank <= em_i.err.bank))) begin
      route_d.err = lpm_i.err;
    end else if (em_i.err.dbe) begin
      route_d.err = em_i.err;
    end
  end

  // ===========================================================================
  // Output registers
  // ===========================================================================

  bw_slot_t   slot_q;
  route_sel_t route_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else begin
      slot_q <= slot_i;
    end
  end

  always_ff @(posedge clk) begin
    route_q <= route_d;
  end

  assign slot_o  = slot_q;
  assign route_o = route_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  property p_exception_no_route;
    @(posedge clk) disable iff (!rst_n)
      slot_i.hdr && (meta_i.exc != '0) |=> !route_o.route.valid && (route_o.src == SRC_NONE);
  endproperty
  a_exception_no_route :
  assert property (p_exception_no_route);

  property p_none_is_invalid;
    @(posedge clk) disable iff (!rst_n)
      slot_o.hdr && (route_o.src == SRC_NONE) |-> !route_o.route.valid;
  endproperty
  a_none_is_invalid :
  assert property (p_none_is_invalid);
`endif

endmodule
