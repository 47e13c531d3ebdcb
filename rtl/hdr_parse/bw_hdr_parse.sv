// =============================================================================
// bw_hdr_parse.sv : header walk, field extraction and exceptions
// =============================================================================

module bw_hdr_parse #(
    parameter bw_pkg::bw_cfg_t CFG     = bw_pkg::BW_CFG_DEFAULT,
    parameter type             beat_t  = bw_pkg::bw_beat_t,
    parameter type             parse_t = bw_pkg::bw_parse_t
) (
    input  logic             clk,
    input  logic             rst_n,
    input  bw_pkg::bw_slot_t slot_i,
    input  beat_t            beat_i,
    output bw_pkg::bw_slot_t slot_o,
    output parse_t           parse_o
);

  import bw_pkg::*;
  import bw_hdr_parse_pkg::*;

  localparam int ENTRY_STAGES = 1;
  localparam int EXIT_STAGES = 1;

  walk_t             walk_q    [MAX_STEPS+1];
  acc_t              acc_q     [MAX_STEPS+1];
  logic  [HDR_W-1:0] win_entry;

  // ===========================================================================
  // Entry checks and registers
  // ===========================================================================

  bw_hdr_entry #(
      .CFG   (CFG),
      .beat_t(beat_t)
  ) u_entry (
      .clk   (clk),
      .rst_n (rst_n),
      .hdr_i (slot_i.hdr),
      .beat_i(beat_i),
      .walk_o(walk_q[0]),
      .win_o (win_entry),
      .acc_o (acc_q[0])
  );

  // ===========================================================================
  // Walk steps
  // ===========================================================================

  for (genvar s = 1; s <= MAX_STEPS; s++) begin : g_step
    localparam int WIN_IN = step_window(4'(s));
    localparam int WIN_OUT = step_window_out(4'(s));

    logic [ WIN_IN*8-1:0] win_in;
    logic [WIN_OUT*8-1:0] win_out;

    if (s == 1) begin : g_first
      assign win_in = win_entry;
    end else begin : g_next
      assign win_in = g_step[s-1].win_out;
    end

    bw_hdr_step #(
        .STEP(s)
    ) u_step (
        .clk   (clk),
        .rst_n (rst_n),
        .walk_i(walk_q[s-1]),
        .win_i (win_in),
        .acc_i (acc_q[s-1]),
        .walk_o(walk_q[s]),
        .win_o (win_out),
        .acc_o (acc_q[s])
    );
  end

  logic unused_last_window;
  logic last_hdr;

  assign unused_last_window = ^g_step[MAX_STEPS].win_out;
  assign last_hdr           = walk_q[MAX_STEPS].hdr;

  // ===========================================================================
  // Result register
  // ===========================================================================

  bw_hdr_result #(
      .CFG    (CFG),
      .parse_t(parse_t)
  ) u_result (
      .clk    (clk),
      .rst_n  (rst_n),
      .walk_i (walk_q[MAX_STEPS]),
      .acc_i  (acc_q[MAX_STEPS]),
      .parse_o(parse_o)
  );

  // ===========================================================================
  // Slot delay
  // ===========================================================================

  bw_slot_delay #(
      .CYCLES(ENTRY_STAGES + MAX_STEPS + EXIT_STAGES)
  ) u_slot_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (slot_i),
      .dout (slot_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  if (ENTRY_STAGES + MAX_STEPS + EXIT_STAGES != LAT_PARSE) begin : g_latency_check
    $error("bw_hdr_parse: stage count does not match LAT_PARSE");
  end

`ifndef SYNTHESIS
  a_slot_header :
  assert property (@(posedge clk) disable iff (!rst_n) slot_o.hdr == $past(last_hdr));
`endif

endmodule
