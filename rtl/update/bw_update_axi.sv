// =============================================================================
// bw_update_axi.sv : AXI4 command port and its two queues
// =============================================================================

module bw_update_axi #(
    parameter  bw_pkg::bw_cfg_t CFG      = bw_pkg::BW_CFG_DEFAULT,
    parameter  int              AXI_ID_W = 4,
    parameter  int              AXI_AW   = 16,
    localparam int              CQ_CW    = $clog2(CFG.cmd_queue_depth + 1),
    localparam int              RB_CW    = $clog2(CFG.rb_queue_depth + 1)
) (
    input  logic                clk,
    input  logic                rst_n,
    // write channels
    input  logic [AXI_ID_W-1:0] s_axi_awid,
    input  logic [  AXI_AW-1:0] s_axi_awaddr,
    input  logic [         7:0] s_axi_awlen,
    input  logic [         2:0] s_axi_awsize,
    input  logic [         1:0] s_axi_awburst,
    input  logic                s_axi_awvalid,
    output logic                s_axi_awready,
    input  logic [       127:0] s_axi_wdata,
    input  logic [        15:0] s_axi_wstrb,
    input  logic                s_axi_wlast,
    input  logic                s_axi_wvalid,
    output logic                s_axi_wready,
    output logic [AXI_ID_W-1:0] s_axi_bid,
    output logic [         1:0] s_axi_bresp,
    output logic                s_axi_bvalid,
    input  logic                s_axi_bready,
    // read channels
    input  logic [AXI_ID_W-1:0] s_axi_arid,
    input  logic [  AXI_AW-1:0] s_axi_araddr,
    input  logic [         7:0] s_axi_arlen,
    input  logic [         2:0] s_axi_arsize,
    input  logic [         1:0] s_axi_arburst,
    input  logic                s_axi_arvalid,
    output logic                s_axi_arready,
    output logic [AXI_ID_W-1:0] s_axi_rid,
    output logic [       127:0] s_axi_rdata,
    output logic [         1:0] s_axi_rresp,
    output logic                s_axi_rlast,
    output logic                s_axi_rvalid,
    input  logic                s_axi_rready,
    // command queue head
    output logic [       127:0] cmd_word_o,
    output logic                cmd_valid_o,
    input  logic                cmd_pop_i,
    output logic [   CQ_CW-1:0] cmd_level_o,
    // read-back queue tail
    input  logic                rb_push_i,
    input  logic [       127:0] rb_word_i,
    output logic [   RB_CW-1:0] rb_level_o
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] SIZE_16B = 3'd4;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int WINDOW_W = 12;
  localparam int BEAT_LSB = 4;
  localparam int BEAT_W = WINDOW_W - BEAT_LSB;

  localparam logic [AXI_AW-WINDOW_W-1:0] WRITE_PAGE = '0;
  localparam logic [AXI_AW-WINDOW_W-1:0] READ_PAGE = (AXI_AW - WINDOW_W)'(1);

  // Beats are whole words, so the low address bits carry nothing
  logic unused_low;
  assign unused_low = ^{s_axi_awaddr[BEAT_LSB-1:0], s_axi_araddr[BEAT_LSB-1:0]};

  // Readies stay low in reset and in the first cycle after it
  logic live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= 1'b0;
    end else begin
      live <= 1'b1;
    end
  end

  // Burst type, size and window
  function automatic logic burst_ok(input logic [AXI_AW-1:BEAT_LSB] addr, input logic [7:0] len,
                                    input logic [2:0] size, input logic [1:0] burst,
                                    input logic [AXI_AW-WINDOW_W-1:0] page);
    logic [BEAT_W:0] last_beat;
    last_beat = {1'b0, addr[WINDOW_W-1:BEAT_LSB]} + ((burst == BURST_INCR) ? {1'b0, len} : '0);
    return (size == SIZE_16B) && (burst == BURST_FIXED || burst == BURST_INCR) &&
           (addr[AXI_AW-1:WINDOW_W] == page) && !last_beat[BEAT_W];
  endfunction

  // ===========================================================================
  // Command queue
  // ===========================================================================

  logic cmd_push;
  logic cmd_empty;
  logic cmd_full;

  bw_fifo #(
      .data_t(logic [127:0]),
      .DEPTH (CFG.cmd_queue_depth)
  ) u_cmd_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (cmd_push),
      .push_data(s_axi_wdata),
      .pop      (cmd_pop_i),
      .head     (cmd_word_o),
      .empty    (cmd_empty),
      .full     (cmd_full),
      .count    (cmd_level_o)
  );

  assign cmd_valid_o = !cmd_empty;

  // ===========================================================================
  // Write bursts
  // ===========================================================================

  typedef enum logic [1:0] {
    WR_IDLE = 2'd0,
    WR_DATA = 2'd1,
    WR_RESP = 2'd2
  } wr_state_e;

  wr_state_e                wr_state;
  logic      [AXI_ID_W-1:0] wr_id;
  logic                     wr_discard;
  logic                     wr_slverr;
  logic                     aw_take;
  logic                     w_take;
  logic                     w_full_strobe;

  assign s_axi_awready = live && (wr_state == WR_IDLE);
  assign s_axi_wready  = live && (wr_state == WR_DATA) && (wr_discard || !cmd_full);
  assign s_axi_bvalid  = (wr_state == WR_RESP);
  assign s_axi_bid     = wr_id;
  assign s_axi_bresp   = wr_slverr ? RESP_SLVERR : RESP_OKAY;

  assign aw_take       = s_axi_awvalid && s_axi_awready;
  assign w_take        = s_axi_wvalid && s_axi_wready;
  assign w_full_strobe = &s_axi_wstrb;
  assign cmd_push      = w_take && !wr_discard && w_full_strobe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_state   <= WR_IDLE;
      wr_id      <= '0;
      wr_discard <= 1'b0;
      wr_slverr  <= 1'b0;
    end else begin
      case (wr_state)
        WR_IDLE: begin
          if (aw_take) begin
            wr_state <= WR_DATA;
            wr_id <= s_axi_awid;
            wr_discard <= !burst_ok(
                s_axi_awaddr[AXI_AW-1:BEAT_LSB],
                s_axi_awlen,
                s_axi_awsize,
                s_axi_awburst,
                WRITE_PAGE
            );
            wr_slverr <= !burst_ok(
                s_axi_awaddr[AXI_AW-1:BEAT_LSB],
                s_axi_awlen,
                s_axi_awsize,
                s_axi_awburst,
                WRITE_PAGE
            );
          end
        end
        WR_DATA: begin
          if (w_take) begin
            if (!w_full_strobe) begin
              wr_slverr <= 1'b1;
            end
            if (s_axi_wlast) begin
              wr_state <= WR_RESP;
            end
          end
        end
        WR_RESP: begin
          if (s_axi_bready) begin
            wr_state <= WR_IDLE;
          end
        end
        default: begin
          wr_state <= WR_IDLE;
        end
      endcase
    end
  end

  // ===========================================================================
  // Read-back queue
  // ===========================================================================

  logic         rb_pop;
  logic [127:0] rb_head;
  logic         rb_empty;
  logic         rb_full;

  bw_fifo #(
      .data_t(logic [127:0]),
      .DEPTH (CFG.rb_queue_depth)
  ) u_rb_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (rb_push_i),
      .push_data(rb_word_i),
      .pop      (rb_pop),
      .head     (rb_head),
      .empty    (rb_empty),
      .full     (rb_full),
      .count    (rb_level_o)
  );

  // ===========================================================================
  // Read bursts
  // ===========================================================================

  // Each beat is loaded into the R register before it is offered, so rdata
  // stays stable even when the queue fills while a zero beat is waiting.
  logic                rd_active;
  logic [AXI_ID_W-1:0] rd_id;
  logic                rd_error;
  logic [         8:0] rd_left;
  logic                ar_take;
  logic                r_load;
  logic                r_done;

  assign s_axi_arready = live && !rd_active;
  assign s_axi_rid     = rd_id;

  assign ar_take       = s_axi_arvalid && s_axi_arready;
  assign r_done        = s_axi_rvalid && s_axi_rready;
  assign r_load        = rd_active && (rd_left != '0) && (!s_axi_rvalid || s_axi_rready);
  assign rb_pop        = r_load && !rd_error && !rb_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_active    <= 1'b0;
      rd_id        <= '0;
      rd_error     <= 1'b0;
      rd_left      <= '0;
      s_axi_rvalid <= 1'b0;
      s_axi_rlast  <= 1'b0;
      s_axi_rresp  <= RESP_OKAY;
    end else begin
      if (ar_take) begin
        rd_active <= 1'b1;
        rd_id <= s_axi_arid;
        rd_error <= !burst_ok(
            s_axi_araddr[AXI_AW-1:BEAT_LSB], s_axi_arlen, s_axi_arsize, s_axi_arburst, READ_PAGE
        );
        rd_left <= {1'b0, s_axi_arlen} + 9'd1;
      end

      if (r_load) begin
        s_axi_rvalid <= 1'b1;
        s_axi_rlast  <= (rd_left == 9'd1);
        s_axi_rresp  <= rd_error ? RESP_SLVERR : RESP_OKAY;
        rd_left      <= rd_left - 9'd1;
      end else if (r_done) begin
        s_axi_rvalid <= 1'b0;
      end

      if (r_done && s_axi_rlast) begin
        rd_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_load) begin
      s_axi_rdata <= rb_pop ? rb_head : '0;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  property p_no_cmd_overflow;
    @(posedge clk) disable iff (!rst_n) cmd_push |-> !cmd_full;
  endproperty
  a_no_cmd_overflow :
  assert property (p_no_cmd_overflow);

  property p_no_rb_overflow;
    @(posedge clk) disable iff (!rst_n) rb_push_i |-> !rb_full || rb_pop;
  endproperty
  a_no_rb_overflow :
  assert property (p_no_rb_overflow);

  property p_b_stable;
    @(posedge clk) disable iff (!rst_n) s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
        {s_axi_bid, s_axi_bresp}
    );
  endproperty
  a_b_stable :
  assert property (p_b_stable);

  property p_r_stable;
    @(posedge clk) disable iff (!rst_n) s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
        {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
    );
  endproperty
  a_r_stable :
  assert property (p_r_stable);

  property p_pop_has_word;
    @(posedge clk) disable iff (!rst_n) cmd_pop_i |-> !cmd_empty;
  endproperty
  a_pop_has_word :
  assert property (p_pop_has_word);
`endif

endmodule
