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

  logic unused_cfg;

  assign unused_cfg = ^CFG;

  // ===========================================================================
  // Entry checks
  // ===========================================================================

  logic  [PRESENT_W-1:0] present;
  logic  [HDR_BYTES-1:0] keep_expect;
  logic                  keep_bad;
  logic                  mac_bad;
  walk_t                 walk_entry;
  acc_t                  acc_entry;

  assign present = (beat_i.user.pkt_len >= PKT_LEN_W'(HDR_BYTES))
                   ? PRESENT_W'(HDR_BYTES) : beat_i.user.pkt_len[PRESENT_W-1:0];

  // keep must be the thermometer code of the present count
  always_comb begin
    for (int i = 0; i < HDR_BYTES; i++) begin
      keep_expect[i] = PRESENT_W'(i) < present;
    end
  end

  assign keep_bad = beat_i.keep != keep_expect;
  assign mac_bad  = |beat_i.user.mac_err;

  always_comb begin
    walk_entry         = '0;
    walk_entry.hdr     = slot_i.hdr;
    walk_entry.active  = slot_i.hdr && !mac_bad && !keep_bad;
    walk_entry.kind    = KIND_L2;
    walk_entry.lim     = LIM_W'(beat_i.user.pkt_len);
    walk_entry.present = present;
    if (slot_i.hdr && mac_bad) begin
      walk_entry.outer_exc = EXC_MAC;
    end else if (slot_i.hdr && keep_bad) begin
      walk_entry.outer_exc = EXC_KEEP;
    end
  end

  always_comb begin
    acc_entry         = '0;
    acc_entry.port    = beat_i.user.port;
    acc_entry.pkt_len = beat_i.user.pkt_len;
  end

  // ===========================================================================
  // Entry registers
  // ===========================================================================

  walk_t             walk_q[MAX_STEPS+1];
  acc_t              acc_q [MAX_STEPS+1];
  logic  [HDR_W-1:0] win_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q[0] <= '0;
    end else begin
      walk_q[0] <= walk_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_i.hdr) begin
      acc_q[0] <= acc_entry;
    end
    if (walk_entry.active) begin
      win_q <= beat_i.data;
    end
  end

  // ===========================================================================
  // Walk steps
  // ===========================================================================

  for (genvar s = 1; s <= MAX_STEPS; s++) begin : g_step
    localparam int WIN_IN = step_window(4'(s));
    localparam int WIN_OUT = step_window_out(4'(s));

    logic [ WIN_IN*8-1:0] win_in;
    logic [WIN_OUT*8-1:0] win_out;

    if (s == 1) begin : g_first
      assign win_in = win_q;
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

  assign unused_last_window = ^g_step[MAX_STEPS].win_out;

  // ===========================================================================
  // Result register
  // ===========================================================================

  walk_t walk_last;
  acc_t  acc_last;
  logic  unused_walk;

  assign walk_last = walk_q[MAX_STEPS];
  assign acc_last = acc_q[MAX_STEPS];
  assign unused_walk = ^{walk_last.active, walk_last.inner, walk_last.kind, walk_last.off,
                         walk_last.lim, walk_last.present, walk_last.first_more,
                         walk_last.ext_count};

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
      result_hdr       <= walk_last.hdr;
      result_outer_exc <= walk_last.outer_exc;
      result_inner_exc <= walk_last.inner_exc;
      result_steps     <= walk_last.steps;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_last.hdr) begin
      result_acc <= acc_last;
    end
  end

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
  assert property (@(posedge clk) disable iff (!rst_n) result_hdr == slot_o.hdr);

  a_outer_stops_inner :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_o.hdr && parse_o.outer_exc != EXC_NONE |-> parse_o.inner_exc == EXC_NONE
                                                    && !parse_o.inner.etype_v);

  a_inner_needs_vxlan :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_o.hdr && parse_o.inner.dmac_v |-> parse_o.outer.dport_v
                                           && parse_o.outer.dport == VXLAN_PORT);

  a_step_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_o.hdr |-> parse_o.steps <= 4'(MAX_STEPS));

  a_l4_needs_ip :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_o.hdr && parse_o.outer.sport_v |-> parse_o.outer.ipv4 || parse_o.outer.ipv6);
`endif

endmodule
