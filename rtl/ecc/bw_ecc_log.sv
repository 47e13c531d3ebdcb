// =============================================================================
// bw_ecc_log.sv : per-bank error counters and error log
// =============================================================================

module bw_ecc_log #(
    parameter bw_pkg::bw_cfg_t CFG       = bw_pkg::BW_CFG_DEFAULT,
    parameter int              SOURCES   = 6,
    parameter int              LOG_DEPTH = 16,
    parameter int              RECENT    = 8
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  bw_pkg::bw_ecc_evt_t [       SOURCES-1:0] evt_i,
    input  logic                                     pop_i,
    input  logic                [bw_pkg::BANK_W-1:0] count_sel_i,
    output logic                [              31:0] count_o,
    output bw_pkg::bw_err_log_t                      head_o,
    output logic                [               7:0] level_o,
    output logic                                     overflow_o,
    output logic                                     sbe_o,
    output logic                                     dbe_o
);

  import bw_pkg::*;

  localparam int HALF_W = 16;
  localparam int LEVEL_W = $clog2(LOG_DEPTH + 1);

  typedef struct packed {
    logic              dbe;
    logic [BANK_W-1:0] bank;
    logic [ADDR_W-1:0] addr;
  } entry_t;

  typedef struct packed {
    logic [HALF_W-1:0] dbe;
    logic [HALF_W-1:0] sbe;
  } count_t;

  // ===========================================================================
  // Merge of the sources
  // ===========================================================================

  // Banks belong to exactly one source, so the masks merge by OR. The log
  // takes one source, uncorrectable first, and the others are only counted.
  logic   [BANKS-1:0] sbe_any;
  logic   [BANKS-1:0] dbe_any;
  logic               pick_valid;
  entry_t             pick;

  always_comb begin
    sbe_any = '0;
    dbe_any = '0;
    for (int s = 0; s < SOURCES; s++) begin
      sbe_any = sbe_any | evt_i[s].sbe;
      dbe_any = dbe_any | evt_i[s].dbe;
    end
    pick_valid = |{sbe_any, dbe_any};
    pick       = '0;
    for (int s = SOURCES - 1; s >= 0; s--) begin
      if ((|dbe_any) ? (|evt_i[s].dbe) : (|evt_i[s].sbe)) begin
        pick.dbe  = |dbe_any;
        pick.bank = evt_i[s].bank;
        pick.addr = evt_i[s].addr;
      end
    end
  end

  logic   [BANKS-1:0] sbe_q;
  logic   [BANKS-1:0] dbe_q;
  logic               cand_valid;
  entry_t             cand;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sbe_q      <= '0;
      dbe_q      <= '0;
      cand_valid <= 1'b0;
    end else begin
      sbe_q      <= sbe_any;
      dbe_q      <= dbe_any;
      cand_valid <= pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    cand <= pick;
  end

  // ===========================================================================
  // Per-bank counters
  // ===========================================================================

  // Banks that the build leaves out have no counter and read zero
  function automatic logic [NUM_BANKS-1:0] present_banks(input bw_cfg_t cfg);
    logic [NUM_BANKS-1:0] present;
    for (int b = 0; b < NUM_BANKS; b++) present[b] = bank_op_depth(cfg, b) > 0;
    return present;
  endfunction

  localparam logic [NUM_BANKS-1:0] PRESENT = present_banks(CFG);

  count_t [NUM_BANKS-1:0] counts;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_count
    if (PRESENT[b]) begin : g_present
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          counts[b] <= '0;
        end else begin
          if (sbe_q[b] && counts[b].sbe != '1) begin
            counts[b].sbe <= counts[b].sbe + 1'b1;
          end
          if (dbe_q[b] && counts[b].dbe != '1) begin
            counts[b].dbe <= counts[b].dbe + 1'b1;
          end
        end
      end
    end else begin : g_absent
      assign counts[b] = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_o <= '0;
    end else begin
      count_o <= (int'(count_sel_i) < NUM_BANKS) ? counts[count_sel_i] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sbe_o <= 1'b0;
      dbe_o <= 1'b0;
    end else begin
      sbe_o <= |sbe_q;
      dbe_o <= |dbe_q;
    end
  end

  // ===========================================================================
  // Repeat filter
  // ===========================================================================

  logic   [RECENT-1:0] recent_valid;
  entry_t [RECENT-1:0] recent;
  logic                repeat_hit;
  logic                log_push;
  logic                log_full;
  logic                log_empty;
  logic                accept;

  always_comb begin
    repeat_hit = 1'b0;
    for (int i = 0; i < RECENT; i++) begin
      if (recent_valid[i] && recent[i] == cand) begin
        repeat_hit = 1'b1;
      end
    end
  end

  assign log_push = cand_valid && !repeat_hit;
  assign accept   = log_push && (!log_full || pop_i);

  // Only entries that reach the log are remembered, so a lost entry is
  // offered again the next time its word fails.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_valid <= '0;
    end else if (accept) begin
      recent_valid <= {recent_valid[RECENT-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      recent <= {recent[RECENT-2:0], cand};
    end
  end

  // ===========================================================================
  // Log FIFO
  // ===========================================================================

  entry_t               log_head;
  logic   [LEVEL_W-1:0] log_level;

  bw_fifo #(
      .data_t(entry_t),
      .DEPTH (LOG_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (accept),
      .push_data(cand),
      .pop      (pop_i && !log_empty),
      .head     (log_head),
      .empty    (log_empty),
      .full     (log_full),
      .count    (log_level)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_o <= 1'b0;
    end else if (log_push && !accept) begin
      overflow_o <= 1'b1;
    end else if (pop_i) begin
      overflow_o <= 1'b0;
    end
  end

  // The FIFO storage is not reset and keeps popped words, so the fields are
  // held at zero while the log is empty.
  assign head_o.valid = !log_empty;
  assign head_o.dbe   = !log_empty && log_head.dbe;
  assign head_o.bank  = log_empty ? '0 : log_head.bank;
  assign head_o.addr  = log_empty ? '0 : log_head.addr;
  assign level_o      = 8'(log_level);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Each source names its lowest bank of the worse kind, and no bank reports twice
  for (genvar s = 0; s < SOURCES; s++) begin : g_source_check
    logic [BANKS-1:0] erring;
    logic [BANKS-1:0] named;
    logic [BANKS-1:0] below;

    assign erring = evt_i[s].sbe | evt_i[s].dbe;
    assign named  = (|evt_i[s].dbe) ? evt_i[s].dbe : evt_i[s].sbe;
    assign below  = (BANKS'(1) << evt_i[s].bank) - 1'b1;

    property p_named_bank;
      @(posedge clk) disable iff (!rst_n)
        |erring |-> int'(evt_i[s].bank) < NUM_BANKS && named[evt_i[s].bank] && (named & below) == '0;
    endproperty
    a_named_bank :
    assert property (p_named_bank);

    property p_masks_in_range;
      @(posedge clk) disable iff (!rst_n) (erring >> NUM_BANKS) == '0;
    endproperty
    a_masks_in_range :
    assert property (p_masks_in_range);

    property p_masks_present;
      @(posedge clk) disable iff (!rst_n) (erring[NUM_BANKS-1:0] & ~PRESENT) == '0;
    endproperty
    a_masks_present :
    assert property (p_masks_present);

    for (genvar o = s + 1; o < SOURCES; o++) begin : g_pair
      property p_disjoint;
        @(posedge clk) disable iff (!rst_n) (erring & (evt_i[o].sbe | evt_i[o].dbe)) == '0;
      endproperty
      a_disjoint :
      assert property (p_disjoint);
    end
  end

  property p_no_log_overflow;
    @(posedge clk) disable iff (!rst_n) accept |-> !log_full || pop_i;
  endproperty
  a_no_log_overflow :
  assert property (p_no_log_overflow);

  property p_overflow_sticky;
    @(posedge clk) disable iff (!rst_n) overflow_o && !pop_i |=> overflow_o;
  endproperty
  a_overflow_sticky :
  assert property (p_overflow_sticky);

  property p_empty_head_zero;
    @(posedge clk) disable iff (!rst_n) log_empty |-> head_o == '0;
  endproperty
  a_empty_head_zero :
  assert property (p_empty_head_zero);
`endif

endmodule
