// =============================================================================
// bw_csr_rule_cnt.sv : 48-bit per-rule hit counters with snapshot
// =============================================================================

module bw_csr_rule_cnt #(
    parameter  int CNT_W = 48,
    localparam int RULES = 1 << bw_pkg::RULE_W
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      hit_i,
    input  logic [bw_pkg::RULE_W-1:0] rule_i,
    input  logic                      sel_req_i,
    input  logic [bw_pkg::RULE_W-1:0] sel_rule_i,
    output logic [         CNT_W-1:0] snap_o,
    output logic                      ready_o
);

  import bw_pkg::*;

  // ===========================================================================
  // Pipeline registers
  // ===========================================================================

  // Stage 1 holds the array read, stage 2 the base count, stage 3 the sum
  // being written and stage 4 the sum written in the previous cycle. A read
  // does not see a write of the same cycle, so stage 4 is still forwarded.
  typedef struct packed {
    logic              known;  // the entry was written since reset
    logic [RULE_W-1:0] rule;
  } read_t;

  typedef struct packed {
    logic [RULE_W-1:0] rule;
    logic [CNT_W-1:0]  count;
  } count_t;

  logic                s1_hit;
  logic                s1_snap;
  read_t               s1;
  logic                s2_hit;
  logic                s2_snap;
  count_t              s2;
  logic                s3_hit;
  count_t              s3;
  logic                s4_hit;
  count_t              s4;
  logic   [ RULES-1:0] known;
  logic                pending;
  logic   [RULE_W-1:0] sel_rule;

  // ===========================================================================
  // Read issue
  // ===========================================================================

  logic                snap_issue;
  logic                snap_busy;
  logic                re;
  logic   [RULE_W-1:0] raddr;
  logic   [ CNT_W-1:0] rdata;

  assign snap_busy  = s1_snap || s2_snap;
  assign snap_issue = pending && !hit_i && !snap_busy && !sel_req_i;
  assign re         = hit_i || snap_issue;
  assign raddr      = hit_i ? rule_i : sel_rule;

  bw_sram_1r1w #(
      .DEPTH(RULES),
      .WIDTH(CNT_W)
  ) u_ram (
      .clk  (clk),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata),
      .we   (s3_hit),
      .waddr(s3.rule),
      .wdata(s3.count)
  );

  // ===========================================================================
  // Forwarding and add
  // ===========================================================================

  logic [CNT_W-1:0] s2_sum;
  logic [CNT_W-1:0] base;

  assign s2_sum = s2.count + 1'b1;

  always_comb begin
    if (s2_hit && s2.rule == s1.rule) begin
      base = s2_sum;
    end else if (s3_hit && s3.rule == s1.rule) begin
      base = s3.count;
    end else if (s4_hit && s4.rule == s1.rule) begin
      base = s4.count;
    end else if (s1.known) begin
      base = rdata;
    end else begin
      base = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_hit  <= 1'b0;
      s1_snap <= 1'b0;
      s2_hit  <= 1'b0;
      s2_snap <= 1'b0;
      s3_hit  <= 1'b0;
      s4_hit  <= 1'b0;
      known   <= '0;
    end else begin
      s1_hit  <= hit_i;
      s1_snap <= snap_issue;
      s2_hit  <= s1_hit;
      s2_snap <= s1_snap && !sel_req_i;
      s3_hit  <= s2_hit;
      s4_hit  <= s3_hit;
      if (s3_hit) begin
        known[s3.rule] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    s1.known <= known[raddr];
    s1.rule  <= raddr;
    s2.rule  <= s1.rule;
    s2.count <= base;
    s3.rule  <= s2.rule;
    s3.count <= s2_sum;
    s4       <= s3;
  end

  // ===========================================================================
  // Snapshot
  // ===========================================================================

  // A pending snapshot completes from its own read, or from a hit on the
  // selected rule that reaches stage 2 first. A new request discards both.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending  <= 1'b0;
      ready_o  <= 1'b0;
      sel_rule <= '0;
      snap_o   <= '0;
    end else if (sel_req_i) begin
      pending  <= 1'b1;
      ready_o  <= 1'b0;
      sel_rule <= sel_rule_i;
    end else if (pending && s2_snap) begin
      pending <= 1'b0;
      ready_o <= 1'b1;
      snap_o  <= s2.count;
    end else if (pending && s2_hit && s2.rule == sel_rule) begin
      pending <= 1'b0;
      ready_o <= 1'b1;
      snap_o  <= s2_sum;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  property p_one_snapshot_read;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        {snap_issue, s1_snap, s2_snap}
    );
  endproperty
  a_one_snapshot_read :
  assert property (p_one_snapshot_read);

  property p_snapshot_not_hit;
    @(posedge clk) disable iff (!rst_n) !(snap_issue && hit_i);
  endproperty
  a_snapshot_not_hit :
  assert property (p_snapshot_not_hit);

  property p_ready_not_pending;
    @(posedge clk) disable iff (!rst_n) !(ready_o && pending);
  endproperty
  a_ready_not_pending :
  assert property (p_ready_not_pending);

  property p_count_grows;
    @(posedge clk) disable iff (!rst_n) s2_hit |-> s2_sum != '0;
  endproperty
  a_count_grows :
  assert property (p_count_grows);
`endif

endmodule
