// =============================================================================
// bw_hdr_entry.sv : beat checks and first walk registers
// =============================================================================

module bw_hdr_entry #(
    parameter bw_pkg::bw_cfg_t CFG    = bw_pkg::BW_CFG_DEFAULT,
    parameter type             beat_t = bw_pkg::bw_beat_t
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        hdr_i,
    input  beat_t                                       beat_i,
    output bw_hdr_parse_pkg::walk_t                     walk_o,
    output logic                    [bw_pkg::HDR_W-1:0] win_o,
    output bw_hdr_parse_pkg::acc_t                      acc_o
);

  import bw_pkg::*;
  import bw_hdr_parse_pkg::*;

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
    walk_entry.hdr     = hdr_i;
    walk_entry.active  = hdr_i && !mac_bad && !keep_bad;
    walk_entry.kind    = KIND_L2;
    walk_entry.lim     = LIM_W'(beat_i.user.pkt_len);
    walk_entry.len_lim = LIM_W'(beat_i.user.pkt_len);
    walk_entry.present = present;
    if (hdr_i && mac_bad) begin
      walk_entry.outer_exc = EXC_MAC;
    end else if (hdr_i && keep_bad) begin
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_o <= '0;
    end else begin
      walk_o <= walk_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_i) begin
      acc_o <= acc_entry;
    end
    if (walk_entry.active) begin
      win_o <= beat_i.data;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // a walk starts only on a clean header, at the outer L2 before any step
  a_start_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_o.active |-> walk_o.hdr && walk_o.outer_exc == EXC_NONE);

  a_exc_needs_header :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_o.outer_exc != EXC_NONE |-> walk_o.hdr && !walk_o.active);

  a_start_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_o.hdr |-> walk_o.kind == KIND_L2 && walk_o.off == '0 && walk_o.steps == '0
                   && walk_o.inner_exc == EXC_NONE && !walk_o.inner);

  a_present_bound :
  assert property (@(posedge clk) disable iff (!rst_n) walk_o.present <= PRESENT_W'(HDR_BYTES));
`endif

endmodule
