// =============================================================================
// bw_admit.sv : input register, credits, slot issue and epoch stamp
// =============================================================================

module bw_admit #(
    parameter bw_pkg::bw_cfg_t CFG    = bw_pkg::BW_CFG_DEFAULT,
    parameter type             beat_t = bw_pkg::bw_beat_t
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   s_valid,
    output logic                                   s_ready,
    input  beat_t                                  s_beat,
    input  logic                                   init_done_i,
    input  logic                                   admit_en_i,
    input  logic                                   credit_ret_i,
    input  logic                                   mslot_req_i,
    input  logic             [  bw_pkg::BANKS-1:0] mslot_mask_i,
    output logic                                   mslot_grant_o,
    input  logic             [bw_pkg::EPOCH_W-1:0] epoch_i,
    output logic                                   hdr_admit_o,
    output logic                                   hdr_version_o,
    output bw_pkg::bw_slot_t                       slot_o,
    output beat_t                                  beat_o,
    output logic             [bw_pkg::EPOCH_W-1:0] epoch_o
);

  import bw_pkg::*;

  localparam int CREDITS = CFG.res_fifo_depth;
  localparam int CREDIT_W = $clog2(CREDITS + 1);
  localparam int SLOT_GAP = 15;
  localparam int GAP_W = $clog2(SLOT_GAP + 1);

  // ===========================================================================
  // Admission decision
  // ===========================================================================

  logic                running;
  logic [CREDIT_W-1:0] credits;
  logic [   GAP_W-1:0] since_grant;
  logic                credit_free;
  logic                may_take;
  logic                take_slot;
  logic                admit;
  logic                grant;

  assign credit_free   = (credits != '0);
  assign may_take      = running && init_done_i && admit_en_i && credit_free;

  // A waiting header loses its cycle only after 15 cycles without a grant.
  // The decision does not look at s_valid, so s_ready never depends on it.
  assign take_slot     = mslot_req_i && (since_grant == GAP_W'(SLOT_GAP));

  assign s_ready       = may_take && !take_slot;
  assign admit         = s_valid && s_ready;

  // Grants wait for init_done because the banks are being cleared until then
  assign grant         = running && init_done_i && mslot_req_i && !admit;

  assign mslot_grant_o = grant;
  assign hdr_admit_o   = admit;
  assign hdr_version_o = epoch_i[0];

  // ===========================================================================
  // Credits and grant spacing
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running     <= 1'b0;
      credits     <= CREDIT_W'(CREDITS);
      since_grant <= GAP_W'(SLOT_GAP);
    end else begin
      running <= 1'b1;
      credits <= credits - CREDIT_W'(admit) + CREDIT_W'(credit_ret_i);

      if (grant) begin
        since_grant <= '0;
      end else if (since_grant != GAP_W'(SLOT_GAP)) begin
        since_grant <= since_grant + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Output registers
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_o <= '0;
    end else begin
      slot_o.hdr     <= admit;
      slot_o.maint   <= grant;
      slot_o.version <= admit && epoch_i[0];
      slot_o.mask    <= grant ? mslot_mask_i : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (admit) begin
      beat_o  <= s_beat;
      epoch_o <= epoch_i;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  property p_credit_range;
    @(posedge clk) disable iff (!rst_n) credits <= CREDIT_W'(CREDITS);
  endproperty
  a_credit_range :
  assert property (p_credit_range);

  property p_no_credit_overflow;
    @(posedge clk) disable iff (!rst_n) credit_ret_i && !admit |-> credits < CREDIT_W'(CREDITS);
  endproperty
  a_no_credit_overflow :
  assert property (p_no_credit_overflow);

  property p_grant_admit_exclusive;
    @(posedge clk) disable iff (!rst_n) !(grant && admit);
  endproperty
  a_grant_admit_exclusive :
  assert property (p_grant_admit_exclusive);

  property p_grant_needs_request;
    @(posedge clk) disable iff (!rst_n) grant |-> mslot_req_i;
  endproperty
  a_grant_needs_request :
  assert property (p_grant_needs_request);

  // A grant taken from a waiting header has no other grant in the 15 cycles before it
  property p_take_spacing;
    @(posedge clk) disable iff (!rst_n) grant && s_valid && may_take |-> since_grant == GAP_W'(SLOT_GAP);
  endproperty
  a_take_spacing :
  assert property (p_take_spacing);

  property p_valid_held;
    @(posedge clk) disable iff (!rst_n) s_valid && !s_ready |=> s_valid;
  endproperty
  a_valid_held :
  assert property (p_valid_held);
`endif

endmodule
