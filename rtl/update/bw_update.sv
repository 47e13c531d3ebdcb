// =============================================================================
// bw_update.sv : command port, maintenance slots, epoch and drain
// =============================================================================

module bw_update #(
    parameter bw_pkg::bw_cfg_t CFG      = bw_pkg::BW_CFG_DEFAULT,
    parameter int              AXI_ID_W = 4,
    parameter int              AXI_AW   = 16,
    parameter type             mop_t    = bw_pkg::bw_mop_t,
    parameter type             rd_ret_t = bw_pkg::bw_rd_ret_t
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    // command port
    input  logic                   [       AXI_ID_W-1:0] s_axi_awid,
    input  logic                   [         AXI_AW-1:0] s_axi_awaddr,
    input  logic                   [                7:0] s_axi_awlen,
    input  logic                   [                2:0] s_axi_awsize,
    input  logic                   [                1:0] s_axi_awburst,
    input  logic                                         s_axi_awvalid,
    output logic                                         s_axi_awready,
    input  logic                   [              127:0] s_axi_wdata,
    input  logic                   [               15:0] s_axi_wstrb,
    input  logic                                         s_axi_wlast,
    input  logic                                         s_axi_wvalid,
    output logic                                         s_axi_wready,
    output logic                   [       AXI_ID_W-1:0] s_axi_bid,
    output logic                   [                1:0] s_axi_bresp,
    output logic                                         s_axi_bvalid,
    input  logic                                         s_axi_bready,
    input  logic                   [       AXI_ID_W-1:0] s_axi_arid,
    input  logic                   [         AXI_AW-1:0] s_axi_araddr,
    input  logic                   [                7:0] s_axi_arlen,
    input  logic                   [                2:0] s_axi_arsize,
    input  logic                   [                1:0] s_axi_arburst,
    input  logic                                         s_axi_arvalid,
    output logic                                         s_axi_arready,
    output logic                   [       AXI_ID_W-1:0] s_axi_rid,
    output logic                   [              127:0] s_axi_rdata,
    output logic                   [                1:0] s_axi_rresp,
    output logic                                         s_axi_rlast,
    output logic                                         s_axi_rvalid,
    input  logic                                         s_axi_rready,
    // initialization
    input  logic                                         init_done_i,
    // admission
    output logic                                         mslot_req_o,
    output logic                   [  bw_pkg::BANKS-1:0] mslot_mask_o,
    input  logic                                         mslot_grant_i,
    output logic                   [bw_pkg::EPOCH_W-1:0] epoch_o,
    input  logic                                         hdr_admit_i,
    input  logic                                         hdr_version_i,
    input  logic                                         res_push_i,
    input  logic                                         res_version_i,
    // table operations
    output mop_t                                         mop_o,
    input  logic                   [  bw_pkg::BANKS-1:0] done_i,
    input  rd_ret_t                                      rd_ret_i,
    // scrubber
    input  bw_pkg::bw_scrub_rd_t                         scrub_rd_i,
    output logic                                         scrub_rd_ack_o,
    input  bw_pkg::bw_scrub_wb_t                         scrub_wb_i,
    output logic                                         scrub_wb_ack_o,
    output logic                                         scrub_wb_cancel_o,
    output rd_ret_t                                      scrub_ret_o,
    // status
    output bw_pkg::bw_upd_status_t                       status_o,
    output bw_pkg::bw_upd_evt_t                          evt_o
);

  import bw_pkg::*;

  localparam int CQ_CW = $clog2(CFG.cmd_queue_depth + 1);
  localparam int RB_CW = $clog2(CFG.rb_queue_depth + 1);
  localparam int BEATS_W = 3;
  localparam int INFLIGHT_W = 12;

  // ===========================================================================
  // Command port and queues
  // ===========================================================================

  logic [CMD_W-1:0] cmd_word;
  logic             cmd_valid;
  logic             cmd_pop;
  logic [CQ_CW-1:0] cmd_level;
  logic             rb_push;
  logic [CMD_W-1:0] rb_word;
  logic [RB_CW-1:0] rb_level;

  bw_update_axi #(
      .CFG     (CFG),
      .AXI_ID_W(AXI_ID_W),
      .AXI_AW  (AXI_AW)
  ) u_axi (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .cmd_word_o   (cmd_word),
      .cmd_valid_o  (cmd_valid),
      .cmd_pop_i    (cmd_pop),
      .cmd_level_o  (cmd_level),
      .rb_push_i    (rb_push),
      .rb_word_i    (rb_word),
      .rb_level_o   (rb_level)
  );

  // ===========================================================================
  // Command checks
  // ===========================================================================

  logic                      dec_valid;
  bw_cmd_hdr_t               dec_hdr;
  logic        [ WORD_W-1:0] dec_data;
  logic        [BEATS_W-1:0] dec_beats;
  logic                      dec_take;
  logic                      exec_free;
  logic                      cmd_err;
  logic        [        7:0] cmd_err_code;

  bw_update_cmd #(
      .CFG(CFG)
  ) u_cmd (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_done_i(init_done_i),
      .cmd_word_i (cmd_word),
      .cmd_valid_i(cmd_valid),
      .cmd_pop_o  (cmd_pop),
      .dec_valid_o(dec_valid),
      .dec_hdr_o  (dec_hdr),
      .dec_data_o (dec_data),
      .dec_beats_o(dec_beats),
      .dec_take_i (dec_take),
      .exec_free_i(exec_free),
      .err_o      (cmd_err),
      .err_code_o (cmd_err_code)
  );

  // ===========================================================================
  // Execution and binding
  // ===========================================================================

  logic        drain_pending;
  logic        commit;
  logic        write;
  logic        drain_wait;
  logic        mark_done;
  logic [31:0] mark_tag;

  bw_update_exec #(
      .CFG     (CFG),
      .mop_t   (mop_t),
      .rd_ret_t(rd_ret_t)
  ) u_exec (
      .clk              (clk),
      .rst_n            (rst_n),
      .dec_valid_i      (dec_valid),
      .dec_hdr_i        (dec_hdr),
      .dec_data_i       (dec_data),
      .dec_beats_i      (dec_beats),
      .dec_take_o       (dec_take),
      .exec_free_o      (exec_free),
      .drain_pending_i  (drain_pending),
      .commit_o         (commit),
      .mslot_req_o      (mslot_req_o),
      .mslot_mask_o     (mslot_mask_o),
      .mslot_grant_i    (mslot_grant_i),
      .mop_o            (mop_o),
      .done_i           (done_i),
      .rd_ret_i         (rd_ret_i),
      .scrub_rd_i       (scrub_rd_i),
      .scrub_rd_ack_o   (scrub_rd_ack_o),
      .scrub_wb_i       (scrub_wb_i),
      .scrub_wb_ack_o   (scrub_wb_ack_o),
      .scrub_wb_cancel_o(scrub_wb_cancel_o),
      .scrub_ret_o      (scrub_ret_o),
      .rb_push_o        (rb_push),
      .rb_word_o        (rb_word),
      .rb_level_i       (rb_level),
      .write_o          (write),
      .drain_wait_o     (drain_wait),
      .mark_done_o      (mark_done),
      .mark_tag_o       (mark_tag)
  );

  // ===========================================================================
  // Epoch and drain
  // ===========================================================================

  logic [INFLIGHT_W-1:0] inflight    [2];
  logic                  old_version;
  logic                  drain_done;

  assign old_version = !epoch_o[0];
  assign drain_done  = drain_pending && (inflight[old_version] == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_o       <= '0;
      drain_pending <= 1'b0;
    end else if (commit) begin
      epoch_o       <= epoch_o + EPOCH_W'(1);
      drain_pending <= 1'b1;
    end else if (drain_done) begin
      drain_pending <= 1'b0;
    end
  end

  for (genvar v = 0; v < 2; v++) begin : g_inflight
    logic up;
    logic down;

    assign up   = hdr_admit_i && (hdr_version_i == 1'(v));
    assign down = res_push_i && (res_version_i == 1'(v));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        inflight[v] <= '0;
      end else begin
        inflight[v] <= inflight[v] + INFLIGHT_W'(up) - INFLIGHT_W'(down);
      end
    end
  end

  // ===========================================================================
  // Status and events
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_o <= '0;
      evt_o    <= '0;
    end else begin
      status_o.drain_pending <= drain_pending;
      status_o.queue_level   <= 8'(cmd_level);
      status_o.rb_level      <= 8'(rb_level);
      status_o.cmd_err_code  <= cmd_err_code;
      if (mark_done) begin
        status_o.seq_done <= mark_tag;
      end
      if (drain_done) begin
        status_o.drain_count <= status_o.drain_count + 32'd1;
      end
      if (drain_wait) begin
        status_o.drain_wait <= status_o.drain_wait + 32'd1;
      end
      if (write) begin
        status_o.writes <= status_o.writes + 32'd1;
      end
      evt_o.drain_done <= drain_done;
      evt_o.cmd_err    <= cmd_err;
      evt_o.seq_done   <= mark_done;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  property p_epoch_steps_without_drain;
    @(posedge clk) disable iff (!rst_n) epoch_o != $past(
        epoch_o
    ) |-> !$past(
        drain_pending
    );
  endproperty
  a_epoch_steps_without_drain :
  assert property (p_epoch_steps_without_drain);

  // Admission stamps a header with the current epoch, so no header of the
  // draining version can arrive once its count has reached zero.
  property p_admit_current_version;
    @(posedge clk) disable iff (!rst_n) hdr_admit_i |-> hdr_version_i == epoch_o[0];
  endproperty
  a_admit_current_version :
  assert property (p_admit_current_version);

  property p_commit_without_drain;
    @(posedge clk) disable iff (!rst_n) commit |-> !drain_pending;
  endproperty
  a_commit_without_drain :
  assert property (p_commit_without_drain);

  // A command behind a COMMIT that waits on the drain is not dropped
  property p_no_drop_during_drain_wait;
    @(posedge clk) disable iff (!rst_n) drain_wait |=> !cmd_err;
  endproperty
  a_no_drop_during_drain_wait :
  assert property (p_no_drop_during_drain_wait);

  for (genvar v = 0; v < 2; v++) begin : g_inflight_check
    property p_no_underflow;
      @(posedge clk) disable iff (!rst_n)
        res_push_i && res_version_i == 1'(v) && !(hdr_admit_i && hdr_version_i == 1'(v)) |->
          inflight[v] != '0;
    endproperty
    a_no_underflow :
    assert property (p_no_underflow);
  end
`endif

endmodule
