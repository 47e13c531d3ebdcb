// =============================================================================
// bw_fv_version.sv : version harness, admission, update and slot pipeline
// =============================================================================

module bw_fv_version #(
  parameter int  PIPE_LAT  = 3,
  parameter int  CREDITS   = 4,
  parameter int  CMD_DEPTH = 2,
  parameter int  RB_DEPTH  = 8,
  localparam int AXI_ID_W  = 1,
  localparam int AXI_AW    = 16,
  localparam int COUNT_W   = 4
) (
  input  logic                                         clk,
  input  logic                                         rst_n,
  // headers
  input  logic                                         s_valid,
  input  logic                                         init_done,
  input  logic                                         admit_en,
  output logic                                         s_ready,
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
  // bank read returns and scrubber
  input  logic                                         rd_ret_valid,
  input  logic                                         rd_ret_sbe,
  input  logic                                         rd_ret_dbe,
  input  logic                   [ bw_pkg::WORD_W-1:0] rd_ret_data,
  input  bw_pkg::bw_scrub_rd_t                         scrub_rd,
  input  bw_pkg::bw_scrub_wb_t                         scrub_wb,
  // observation
  output logic                   [bw_pkg::EPOCH_W-1:0] epoch,
  output logic                   [        COUNT_W-1:0] inflight_old,
  output bw_pkg::bw_upd_status_t                       status
);

  import bw_pkg::*;

  function automatic bw_cfg_t small_cfg();
    bw_cfg_t cfg;
    cfg                 = BW_CFG_MIN;
    cfg.res_fifo_depth  = CREDITS;
    cfg.cmd_queue_depth = CMD_DEPTH;
    cfg.rb_queue_depth  = RB_DEPTH;
    return cfg;
  endfunction

  localparam bw_cfg_t CFG = small_cfg();

  typedef struct packed {logic tag;} beat_t;

  // Banks whose rows belong to one version or carry live bits per version,
  // taken from the bank tables of the interface specification and the LPM
  // unit specification. The trie node arrays of both families are copy on
  // write and stay out.
  function automatic logic shared_bank(input logic [BANK_W-1:0] bank);
    return (bank == BK_PROFILE) || (bank == BK_VRF) || (bank == BK_LPM_L0) ||
        (bank == BK_LPM_L0P) || (bank == BK_ACL_ROOT) ||
        (bank >= BK_EM_H0 && bank <= BK_EM_FSTASH) ||
        (bank >= BK_ECMP0 && bank <= BANK_W'(int'(BK_ECMP0) + ECMP_STAGES - 1)) ||
        (bank >= BK_ACL_DESC0 && bank <= BANK_W'(int'(BK_ACL_DESC0) + ACL_LEVELS - 1));
  endfunction

  // ===========================================================================
  // Admission
  // ===========================================================================

  logic                   credit_ret;
  logic                   mslot_req;
  logic     [  BANKS-1:0] mslot_mask;
  logic                   mslot_grant;
  logic                   hdr_admit;
  logic                   hdr_version;
  beat_t                  s_beat;
  bw_slot_t               adm_slot;
  beat_t                  adm_beat;
  logic     [EPOCH_W-1:0] adm_epoch;

  assign s_beat.tag = 1'b0;

  bw_admit #(
    .CFG   (CFG),
    .beat_t(beat_t)
  ) u_admit (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_valid      (s_valid),
    .s_ready      (s_ready),
    .s_beat       (s_beat),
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
    .beat_o       (adm_beat),
    .epoch_o      (adm_epoch)
  );

  // ===========================================================================
  // Slot pipeline
  // ===========================================================================

  // Every bank executes its operation when the slot leaves the pipeline, and
  // a result is pushed for every header in the same cycle. Credits return at
  // the push, which stands for a result FIFO that is never stalled.
  bw_slot_t             pipe_slot;
  logic     [BANKS-1:0] done;

  bw_slot_delay #(
    .CYCLES(PIPE_LAT)
  ) u_slot_delay (
    .clk  (clk),
    .rst_n(rst_n),
    .din  (adm_slot),
    .dout (pipe_slot)
  );

  assign done       = pipe_slot.maint ? pipe_slot.mask : '0;
  assign credit_ret = pipe_slot.hdr;

  // ===========================================================================
  // Update unit
  // ===========================================================================

  bw_mop_t     mop;
  bw_rd_ret_t  rd_ret;
  logic        scrub_rd_ack;
  logic        scrub_wb_ack;
  logic        scrub_wb_cancel;
  bw_rd_ret_t  scrub_ret;
  bw_upd_evt_t evt;

  bw_update #(
    .CFG     (CFG),
    .AXI_ID_W(AXI_ID_W),
    .AXI_AW  (AXI_AW),
    .mop_t   (bw_mop_t),
    .rd_ret_t(bw_rd_ret_t)
  ) u_update (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axi_awid       (s_axi_awid),
    .s_axi_awaddr     (s_axi_awaddr),
    .s_axi_awlen      (s_axi_awlen),
    .s_axi_awsize     (s_axi_awsize),
    .s_axi_awburst    (s_axi_awburst),
    .s_axi_awvalid    (s_axi_awvalid),
    .s_axi_awready    (s_axi_awready),
    .s_axi_wdata      (s_axi_wdata),
    .s_axi_wstrb      (s_axi_wstrb),
    .s_axi_wlast      (s_axi_wlast),
    .s_axi_wvalid     (s_axi_wvalid),
    .s_axi_wready     (s_axi_wready),
    .s_axi_bid        (s_axi_bid),
    .s_axi_bresp      (s_axi_bresp),
    .s_axi_bvalid     (s_axi_bvalid),
    .s_axi_bready     (s_axi_bready),
    .s_axi_arid       (s_axi_arid),
    .s_axi_araddr     (s_axi_araddr),
    .s_axi_arlen      (s_axi_arlen),
    .s_axi_arsize     (s_axi_arsize),
    .s_axi_arburst    (s_axi_arburst),
    .s_axi_arvalid    (s_axi_arvalid),
    .s_axi_arready    (s_axi_arready),
    .s_axi_rid        (s_axi_rid),
    .s_axi_rdata      (s_axi_rdata),
    .s_axi_rresp      (s_axi_rresp),
    .s_axi_rlast      (s_axi_rlast),
    .s_axi_rvalid     (s_axi_rvalid),
    .s_axi_rready     (s_axi_rready),
    .init_done_i      (init_done),
    .mslot_req_o      (mslot_req),
    .mslot_mask_o     (mslot_mask),
    .mslot_grant_i    (mslot_grant),
    .epoch_o          (epoch),
    .hdr_admit_i      (hdr_admit),
    .hdr_version_i    (hdr_version),
    .res_push_i       (pipe_slot.hdr),
    .res_version_i    (pipe_slot.version),
    .mop_o            (mop),
    .done_i           (done),
    .rd_ret_i         (rd_ret),
    .scrub_rd_i       (scrub_rd),
    .scrub_rd_ack_o   (scrub_rd_ack),
    .scrub_wb_i       (scrub_wb),
    .scrub_wb_ack_o   (scrub_wb_ack),
    .scrub_wb_cancel_o(scrub_wb_cancel),
    .scrub_ret_o      (scrub_ret),
    .status_o         (status),
    .evt_o            (evt)
  );

  // ===========================================================================
  // Read return model
  // ===========================================================================

  // The one outstanding maintenance read returns in any later cycle with the
  // kind, bank and address it was issued with.
  logic              read_wait;
  logic [       1:0] read_kind;
  logic [BANK_W-1:0] read_bank;
  logic [ADDR_W-1:0] read_addr;
  logic              mop_read;

  assign mop_read = mop.valid && (mop.kind != MOP_WRITE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_wait <= 1'b0;
    end else if (mop_read) begin
      read_wait <= 1'b1;
    end else if (rd_ret_valid) begin
      read_wait <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (mop_read) begin
      read_kind <= mop.kind;
      read_bank <= mop.bank;
      read_addr <= mop.addr;
    end
  end

  assign rd_ret.valid = rd_ret_valid;
  assign rd_ret.kind  = read_kind;
  assign rd_ret.bank  = read_bank;
  assign rd_ret.addr  = read_addr;
  assign rd_ret.sbe   = rd_ret_sbe;
  assign rd_ret.dbe   = rd_ret_dbe;
  assign rd_ret.data  = rd_ret_data;

  // ===========================================================================
  // Reference state
  // ===========================================================================

  logic [COUNT_W-1:0] inflight      [2];
  logic [EPOCH_W-1:0] epoch_prev;
  logic               command_op;
  logic               mop_change;
  logic               shared_write;
  logic [ PIPE_LAT:0] stamp_valid;
  logic [ PIPE_LAT:0] stamp_version;

  for (genvar v = 0; v < 2; v++) begin : g_inflight
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        inflight[v] <= '0;
      end else begin
        inflight[v] <= inflight[v] + COUNT_W'(hdr_admit && (epoch[0] == 1'(v))) -
            COUNT_W'(pipe_slot.hdr && (pipe_slot.version == 1'(v)));
      end
    end
  end

  // Operations from commands are told apart from scrub write-backs by the
  // bind that produced them, one cycle ahead of mop_o.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_prev    <= '0;
      command_op    <= 1'b0;
      stamp_valid   <= '0;
      stamp_version <= '0;
    end else begin
      epoch_prev    <= epoch;
      command_op    <= u_update.u_exec.cmd_push;
      stamp_valid   <= {stamp_valid[PIPE_LAT-1:0], hdr_admit};
      stamp_version <= {stamp_version[PIPE_LAT-1:0], hdr_admit && epoch[0]};
    end
  end

  assign inflight_old = inflight[!epoch[0]];
  assign mop_change   = (mop.kind == MOP_WRITE) || (mop.kind == MOP_MOVE);
  assign shared_write = mop.valid && command_op && mop_change && shared_bank(mop.bank);

  logic unused_outputs;
  assign unused_outputs = ^{adm_beat, adm_epoch, scrub_rd_ack, scrub_wb_ack, scrub_wb_cancel,
                            scrub_ret, evt, mop.addr, mop.poison, mop.data};

  // ===========================================================================
  // Properties for the prover
  // ===========================================================================

  a_epoch_step :
  assert property (@(posedge clk) !rst_n || (epoch == epoch_prev) || (epoch == epoch_prev + 1'b1));

  a_epoch_clean :
  assert property (@(posedge clk) !rst_n || (epoch == epoch_prev) || (inflight[epoch[0]] == '0));

  a_settled_clean :
  assert property (@(posedge clk) !rst_n || u_update.drain_pending || (inflight_old == '0));

  // Helper invariants that make the properties above inductive
  logic [COUNT_W-1:0] staged[2];

  always_comb begin
    staged[0] = '0;
    staged[1] = '0;
    for (int i = 0; i <= PIPE_LAT; i++) begin
      staged[stamp_version[i]] = staged[stamp_version[i]] + COUNT_W'(stamp_valid[i]);
    end
  end

  a_count_matches_pipeline :
  assert property (@(posedge clk)
      !rst_n || ((inflight[0] == staged[0]) && (inflight[1] == staged[1])));

  a_count_matches_update :
  assert property (@(posedge clk)
      !rst_n || ((32'(u_update.inflight[0]) == 32'(inflight[0])) &&
                 (32'(u_update.inflight[1]) == 32'(inflight[1]))));

  a_stamp_matches_admit :
  assert property (@(posedge clk)
      !rst_n || ((adm_slot.hdr == stamp_valid[0]) && (adm_slot.version == stamp_version[0])));

  for (genvar i = 1; i <= PIPE_LAT; i++) begin : g_stage_check
    a_stamp_matches_stage :
    assert property (@(posedge clk)
        !rst_n || ((u_slot_delay.g_regs.stage[i-1].hdr == stamp_valid[i]) &&
                   (u_slot_delay.g_regs.stage[i-1].version == stamp_version[i])));
  end

  a_version_travels :
  assert property (@(posedge clk)
      !rst_n || ((pipe_slot.hdr == stamp_valid[PIPE_LAT]) &&
                 (pipe_slot.version == stamp_version[PIPE_LAT])));

  // ===========================================================================
  // Environment and covers for the prover
  // ===========================================================================

`ifdef FORMAL
  localparam int AX_W = AXI_ID_W + AXI_AW + 8 + 3 + 2;
  localparam int W_W = 128 + 16 + 1;

  logic            started = 1'b0;
  logic            aw_wait;
  logic            w_wait;
  logic            ar_wait;
  logic            s_wait;
  logic [AX_W-1:0] aw_now;
  logic [ W_W-1:0] w_now;
  logic [AX_W-1:0] ar_now;
  logic [AX_W-1:0] aw_prev;
  logic [ W_W-1:0] w_prev;
  logic [AX_W-1:0] ar_prev;

  assign aw_now = {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst};
  assign w_now  = {s_axi_wdata, s_axi_wstrb, s_axi_wlast};
  assign ar_now = {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst};

  always_ff @(posedge clk) begin
    started <= 1'b1;
    aw_wait <= rst_n && s_axi_awvalid && !s_axi_awready;
    w_wait  <= rst_n && s_axi_wvalid && !s_axi_wready;
    ar_wait <= rst_n && s_axi_arvalid && !s_axi_arready;
    s_wait  <= rst_n && s_valid && !s_ready;
    aw_prev <= aw_now;
    w_prev  <= w_now;
    ar_prev <= ar_now;
  end

  m_reset_once :
  assume property (@(posedge clk) started == rst_n);

  m_aw_held :
  assume property (@(posedge clk) !aw_wait || (s_axi_awvalid && (aw_prev == aw_now)));

  m_w_held :
  assume property (@(posedge clk) !w_wait || (s_axi_wvalid && (w_prev == w_now)));

  m_ar_held :
  assume property (@(posedge clk) !ar_wait || (s_axi_arvalid && (ar_prev == ar_now)));

  m_hdr_held :
  assume property (@(posedge clk) !s_wait || s_valid);

  m_return_after_read :
  assume property (@(posedge clk) !rd_ret_valid || (read_wait && !mop_read));

  m_scrub_bank :
  assume property (@(posedge clk)
      (!scrub_rd.valid || (int'(scrub_rd.bank) < NUM_BANKS)) &&
      (!scrub_wb.valid || (int'(scrub_wb.bank) < NUM_BANKS)));

  c_commit_in_traffic :
  cover property (@(posedge clk) rst_n && (epoch != epoch_prev) && (inflight[!epoch[0]] != '0));

  c_drain_wait :
  cover property (@(posedge clk) rst_n && u_update.u_exec.wait_drain && u_update.drain_pending &&
                  (inflight_old != '0));

  c_shared_write_after_commit :
  cover property (@(posedge clk) rst_n && shared_write && (epoch != '0));
`endif

  // ===========================================================================
  // Concurrent forms for simulation
  // ===========================================================================

`ifndef FORMAL
  property p_epoch_step;
    @(posedge clk) disable iff (!rst_n) $changed(
      epoch
    ) |-> epoch == $past(
      epoch
    ) + 1'b1;
  endproperty
  s_epoch_step :
  assert property (p_epoch_step);

  property p_epoch_clean;
    @(posedge clk) disable iff (!rst_n) $changed(
      epoch
    ) |-> inflight[epoch[0]] == '0;
  endproperty
  s_epoch_clean :
  assert property (p_epoch_clean);

  property p_settled_clean;
    @(posedge clk) disable iff (!rst_n) !u_update.drain_pending |-> inflight_old == '0;
  endproperty
  s_settled_clean :
  assert property (p_settled_clean);

  property p_version_travels;
    @(posedge clk) disable iff (!rst_n)
      hdr_admit |-> ##(PIPE_LAT + 1) pipe_slot.hdr && pipe_slot.version == $past(
      epoch[0], PIPE_LAT + 1
    );
  endproperty
  s_version_travels :
  assert property (p_version_travels);

  property p_no_stray_header;
    @(posedge clk) disable iff (!rst_n) pipe_slot.hdr |-> $past(
      hdr_admit, PIPE_LAT + 1
    );
  endproperty
  s_no_stray_header :
  assert property (p_no_stray_header);
`endif

endmodule
