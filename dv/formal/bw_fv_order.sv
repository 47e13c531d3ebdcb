// =============================================================================
// bw_fv_order.sv : result order harness, admission to result FIFO
// =============================================================================

module bw_fv_order #(
  parameter int DEPTH    = 4,
  parameter int PIPE_LAT = 3,
  parameter int SEQ_W    = 4,
  localparam int OUT_W   = 4
) (
  input  logic                       clk,
  input  logic                       rst_n,
  input  logic                       s_valid,
  input  logic                       init_done,
  input  logic                       admit_en,
  input  logic                       mslot_req,
  input  logic                       mslot_bank,
  input  logic [bw_pkg::EPOCH_W-1:0] epoch,
  input  logic                       m_ready,
  output logic                       s_ready,
  output logic                       m_valid,
  output logic                       res_out,
  output logic [          OUT_W-1:0] outstanding
);

  import bw_pkg::*;

  localparam int QUIET_W = 4;

  // A result leaves at most this many cycles after the last one, or after its
  // header entered an idle pipeline, while m_ready stays high.
  localparam int PROGRESS_BOUND = PIPE_LAT + 1;

  typedef struct packed {logic [SEQ_W-1:0] seq;} tag_t;

  function automatic bw_cfg_t small_cfg();
    bw_cfg_t cfg;
    cfg                = BW_CFG_MIN;
    cfg.res_fifo_depth = DEPTH;
    return cfg;
  endfunction

  localparam bw_cfg_t CFG = small_cfg();

  // ===========================================================================
  // Admission
  // ===========================================================================

  logic                   credit_ret;
  logic                   mslot_grant;
  logic                   hdr_admit;
  logic                   hdr_version;
  logic     [  BANKS-1:0] mslot_mask;
  tag_t                   admit_tag;
  bw_slot_t               adm_slot;
  tag_t                   adm_tag;
  logic     [EPOCH_W-1:0] adm_epoch;
  logic     [  SEQ_W-1:0] admitted;
  logic     [  SEQ_W-1:0] returned;

  assign mslot_mask    = {{(BANKS - 1) {1'b0}}, mslot_bank};
  assign admit_tag.seq = admitted;

  bw_admit #(
    .CFG   (CFG),
    .beat_t(tag_t)
  ) u_admit (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_valid      (s_valid),
    .s_ready      (s_ready),
    .s_beat       (admit_tag),
    .init_done_i  (init_done),
    .admit_en_i   (admit_en),
    .credit_ret_i (credit_ret),
    .mslot_req_i  (mslot_req),
    .mslot_mask_i (mslot_mask),
    .mslot_grant_o(mslot_grant),
    .epoch_i      (epoch),
    .hdr_admit_o  (hdr_admit),
    .hdr_version_o(hdr_version),
    .slot_o       (adm_slot),
    .beat_o       (adm_tag),
    .epoch_o      (adm_epoch)
  );

  // ===========================================================================
  // Fixed-latency pipeline
  // ===========================================================================

  bw_slot_t pipe_slot;
  tag_t     pipe_tag;

  bw_slot_delay #(
    .CYCLES(PIPE_LAT)
  ) u_slot_delay (
    .clk  (clk),
    .rst_n(rst_n),
    .din  (adm_slot),
    .dout (pipe_slot)
  );

  bw_delay #(
    .data_t(tag_t),
    .CYCLES(PIPE_LAT)
  ) u_tag_delay (
    .clk (clk),
    .din (adm_tag),
    .dout(pipe_tag)
  );

  // ===========================================================================
  // Result FIFO
  // ===========================================================================

  tag_t m_tag;

  bw_result_fifo #(
    .CFG     (CFG),
    .result_t(tag_t)
  ) u_result_fifo (
    .clk        (clk),
    .rst_n      (rst_n),
    .push_i     (pipe_slot.hdr),
    .push_data_i(pipe_tag),
    .m_valid    (m_valid),
    .m_ready    (m_ready),
    .m_data     (m_tag),
    .pop_o      (credit_ret)
  );

  assign res_out = credit_ret;

  // ===========================================================================
  // Reference counters
  // ===========================================================================

  logic               held;
  tag_t               held_tag;
  logic [QUIET_W-1:0] quiet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admitted    <= '0;
      returned    <= '0;
      outstanding <= '0;
      held        <= 1'b0;
      quiet       <= '0;
    end else begin
      admitted    <= admitted + SEQ_W'(hdr_admit);
      returned    <= returned + SEQ_W'(credit_ret);
      outstanding <= outstanding + OUT_W'(hdr_admit) - OUT_W'(credit_ret);
      held        <= m_valid && !m_ready;

      if (!m_ready || credit_ret || (outstanding == '0)) begin
        quiet <= '0;
      end else if (quiet != '1) begin
        quiet <= quiet + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    held_tag <= m_tag;
  end

  // ===========================================================================
  // Properties for the prover
  // ===========================================================================

  logic unused_outputs;
  assign unused_outputs = ^{mslot_grant, hdr_version, adm_epoch, pipe_slot.maint,
                            pipe_slot.version, pipe_slot.mask};

  a_in_order :
  assert property (@(posedge clk) !rst_n || !credit_ret || (m_tag.seq == returned));

  a_result_has_header :
  assert property (@(posedge clk) !rst_n || !credit_ret || (outstanding != '0));

  a_outstanding_bound :
  assert property (@(posedge clk) !rst_n || (outstanding <= OUT_W'(DEPTH)));

  a_credit_balance :
  assert property (@(posedge clk) !rst_n || (32'(u_admit.credits) + 32'(outstanding) == DEPTH));

  a_stable :
  assert property (@(posedge clk) !rst_n || !held || (m_valid && (m_tag == held_tag)));

  a_progress :
  assert property (@(posedge clk) !rst_n || (quiet <= QUIET_W'(PROGRESS_BOUND)));

  // ===========================================================================
  // Environment and covers for the prover
  // ===========================================================================

`ifdef FORMAL
  logic started = 1'b0;
  logic s_wait;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    s_wait  <= rst_n && s_valid && !s_ready;
  end

  m_reset_once :
  assume property (@(posedge clk) started == rst_n);

  m_valid_held :
  assume property (@(posedge clk) !s_wait || s_valid);

  c_full :
  cover property (@(posedge clk) rst_n && (outstanding == OUT_W'(DEPTH)) && credit_ret);

  c_stalled_result :
  cover property (@(posedge clk) rst_n && held && credit_ret && (returned == SEQ_W'(DEPTH + 1)));

  c_slow_result :
  cover property (@(posedge clk) rst_n && (quiet == QUIET_W'(PROGRESS_BOUND)) && credit_ret);
`endif

  // ===========================================================================
  // Concurrent forms for simulation
  // ===========================================================================

`ifndef FORMAL
  property p_in_order;
    @(posedge clk) disable iff (!rst_n) m_valid && m_ready |-> m_tag.seq == returned;
  endproperty
  s_in_order :
  assert property (p_in_order);

  property p_result_has_header;
    @(posedge clk) disable iff (!rst_n) m_valid && m_ready |-> outstanding != '0;
  endproperty
  s_result_has_header :
  assert property (p_result_has_header);

  property p_outstanding_bound;
    @(posedge clk) disable iff (!rst_n) hdr_admit |-> outstanding < OUT_W'(DEPTH) || credit_ret;
  endproperty
  s_outstanding_bound :
  assert property (p_outstanding_bound);

  property p_credit_balance;
    @(posedge clk) disable iff (!rst_n) hdr_admit && !credit_ret |=> u_admit.credits == $past(
      u_admit.credits
    ) - 1'b1;
  endproperty
  s_credit_balance :
  assert property (p_credit_balance);

  property p_stable;
    @(posedge clk) disable iff (!rst_n) m_valid && !m_ready |=> m_valid && $stable(
      m_tag
    );
  endproperty
  s_stable :
  assert property (p_stable);

  property p_progress;
    @(posedge clk) disable iff (!rst_n)
      m_ready && (outstanding != '0) |-> ##[0:PROGRESS_BOUND] (credit_ret || !m_ready);
  endproperty
  s_progress :
  assert property (p_progress);
`endif

endmodule
