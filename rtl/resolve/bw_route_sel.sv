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
    // a cycle ahead of the LPM result
    input  bw_pkg::bw_meta_t meta_i,
    input  em_out_t          em_i,
    // LPM result, and the route in the same cycle
    input  bw_pkg::bw_slot_t slot_i,
    input  lpm_out_t         lpm_i,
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
  // Selection without the LPM, a cycle ahead
  // ===========================================================================

  // The exception and both EM hits outrank the LPM, and the VRF default only
  // stands in for an LPM miss. All of them are known a cycle before the LPM
  // result, so they are resolved and registered first.
  route_sel_t              early_d;
  logic                    early_final_d;
  route_sel_t              early_q;
  logic                    early_final_q;
  logic                    em_dbe_q;
  logic       [BANK_W-1:0] em_bank_q;
  bw_err_t                 em_err;

  always_comb begin
    early_d       = '0;
    early_final_d = 1'b1;
    if (meta_i.exc != '0) begin
      early_d.src = SRC_NONE;
    end else if (em_i.flow_hit) begin
      early_d.route = em_i.flow_route;
      early_d.src   = SRC_FLOW;
    end else if (em_i.host_hit) begin
      early_d.route = em_i.host_route;
      early_d.src   = SRC_HOST;
    end else begin
      early_final_d = 1'b0;
      if (meta_i.vrf_default.valid) begin
        early_d.route = meta_i.vrf_default;
        early_d.src   = SRC_DEFAULT;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_final_q <= 1'b0;
      early_q       <= '0;
      em_dbe_q      <= 1'b0;
    end else begin
      early_final_q <= early_final_d;
      early_q       <= early_d;
      em_dbe_q      <= em_i.err.dbe;
    end
  end

  // the bank only names the error that dbe flags
  always_ff @(posedge clk) begin
    em_bank_q <= em_i.err.bank;
  end

  assign em_err = '{dbe: em_dbe_q, bank: em_bank_q};

  // ===========================================================================
  // LPM route, in the ECMP access cycle
  // ===========================================================================

  // Only a two-input select lies between the LPM output registers and the
  // member bank address, because ECMP reads its banks in this cycle.
  always_comb begin
    route_o = early_q;
    if (!early_final_q && lpm_i.hit) begin
      route_o.route = lpm_i.route;
      route_o.src   = SRC_LPM;
    end

    // lower bank of the two lookup errors
    route_o.err = '0;
    if (lpm_i.err.dbe && (!em_err.dbe || (lpm_i.err.bank <= em_err.bank))) begin
      route_o.err = lpm_i.err;
    end else if (em_err.dbe) begin
      route_o.err = em_err;
    end
  end

  assign slot_o = slot_i;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic exc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exc_q <= 1'b0;
    end else begin
      exc_q <= meta_i.exc != '0;
    end
  end

  property p_exception_no_route;
    @(posedge clk) disable iff (!rst_n)
      slot_i.hdr && exc_q |-> !route_o.route.valid && (route_o.src == SRC_NONE);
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
