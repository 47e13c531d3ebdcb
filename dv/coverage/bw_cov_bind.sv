// =============================================================================
// bw_cov_bind.sv : unit covergroups bound in for the coverage build
// =============================================================================

// These modules are compiled only by make coverage. They are bound into the
// units, so unit and top-level tests both count, and they read unit
// signals that the top-level testbench cannot see.

// =============================================================================
// ACL node kind on each level
// =============================================================================

module bw_cov_acl_level #(
    parameter int LEVEL = 0
) (
    input logic       clk,
    input logic       rst_n,
    input logic       walk,
    input logic [1:0] kind
);

  logic [2:0] level;

  assign level = 3'(LEVEL);

  covergroup cg_acl_node @(posedge clk);
    cp_level: coverpoint level iff (rst_n && walk) {
      bins level[] = {[0 : bw_pkg::ACL_LEVELS - 1]};
    }
    cp_kind: coverpoint kind iff (rst_n && walk) {
      bins bin = {bw_pkg::NODE_BIN};
      bins quad = {bw_pkg::NODE_QUAD};
      bins hash = {bw_pkg::NODE_HASH};
    }
    x_level_kind: cross cp_level, cp_kind;
  endgroup

  cg_acl_node acl_node = new();

endmodule

// =============================================================================
// EM hit source
// =============================================================================

module bw_cov_em_table #(
    parameter int CANDIDATES = 12,
    parameter int HOST       = 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  lookup,
    input logic [CANDIDATES-1:0] hits
);

  localparam int WAYS = bw_pkg::EM_WAYS;

  logic [1:0] table_kind;
  logic [1:0] source;
  logic       hit;

  assign table_kind = HOST != 0 ? 2'd0 : 2'd1;

  // first hit in the order choice 0, choice 1, stash, as the select stage
  always_comb begin
    hit    = 1'b0;
    source = 2'd0;
    for (int c = CANDIDATES - 1; c >= 0; c--) begin
      if (hits[c]) begin
        hit    = 1'b1;
        source = c < WAYS ? 2'd0 : c < 2 * WAYS ? 2'd1 : 2'd2;
      end
    end
  end

  covergroup cg_em_hit @(posedge clk);
    cp_table: coverpoint table_kind iff (rst_n && lookup && hit) {
      bins host = {0};
      bins flow = {1};
    }
    cp_source: coverpoint source iff (rst_n && lookup && hit) {
      bins choice0 = {0};
      bins choice1 = {1};
      bins stash = {2};
    }
    x_table_source: cross cp_table, cp_source;
  endgroup

  cg_em_hit em_hit = new();

endmodule

// =============================================================================
// ECMP valid member count
// =============================================================================

module bw_cov_ecmp #(
    parameter int LEAVES = 32
) (
    input logic              clk,
    input logic              rst_n,
    input logic              lookup,
    input logic [LEAVES-1:0] valid
);

  localparam int MEMBERS_MAX = bw_pkg::ECMP_STAGES * bw_pkg::ECMP_PER_STAGE;

  logic       scored;
  logic [5:0] count;

  // valid_mix is registered from the read cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scored <= 1'b0;
    end else begin
      scored <= lookup;
    end
  end

  assign count = 6'($countones(valid));

  covergroup cg_ecmp_members @(posedge clk);
    cp_count: coverpoint count iff (rst_n && scored) {
      bins members[] = {[0 : MEMBERS_MAX]};
    }
  endgroup

  cg_ecmp_members ecmp_members = new();

endmodule

// =============================================================================
// Command opcodes and error codes
// =============================================================================

module bw_cov_update_cmd (
    input logic       clk,
    input logic       rst_n,
    input logic       taken,
    input logic [7:0] opcode,
    input logic       error,
    input logic [7:0] code
);

  covergroup cg_cmd_opcode @(posedge clk);
    cp_opcode: coverpoint opcode iff (rst_n && taken) {
      bins nop = {bw_pkg::OP_NOP};
      bins write = {bw_pkg::OP_WRITE};
      bins read = {bw_pkg::OP_READ};
      bins commit = {bw_pkg::OP_COMMIT};
      bins mark = {bw_pkg::OP_MARK};
      bins move = {bw_pkg::OP_MOVE};
    }
  endgroup

  covergroup cg_cmd_error @(posedge clk);
    cp_code: coverpoint code iff (rst_n && error) {
      bins opcode = {1};
      bins bank = {2};
      bins addr = {3};
      bins len = {4};
      bins move = {5};
    }
  endgroup

  cg_cmd_opcode cmd_opcode = new();
  cg_cmd_error  cmd_error = new();

endmodule

// =============================================================================
// Binds
// =============================================================================

bind bw_acl_level bw_cov_acl_level #(
    .LEVEL(LEVEL)
) u_cov_acl_level (
    .clk  (clk),
    .rst_n(rst_n),
    .walk (walk_p),
    .kind (node_p.kind)
);

bind bw_em_table bw_cov_em_table #(
    .CANDIDATES(CANDIDATES),
    .HOST      (BANK_C0 == int'(bw_pkg::BK_EM_H0))
) u_cov_em_table (
    .clk   (clk),
    .rst_n (rst_n),
    .lookup(lk_select),
    .hits  (hits)
);

bind bw_ecmp bw_cov_ecmp #(
    .LEAVES(LEAVES)
) u_cov_ecmp (
    .clk   (clk),
    .rst_n (rst_n),
    .lookup(lk_read),
    .valid (valid_mix)
);

bind bw_update_cmd bw_cov_update_cmd u_cov_update_cmd (
    .clk   (clk),
    .rst_n (rst_n),
    .taken (dec_valid_o && dec_take_i),
    .opcode(dec_hdr_o.opcode),
    .error (err_o),
    .code  (err_code_o)
);
