// =============================================================================
// bw_tbl_bank.sv : table bank with SECDED, operation FIFO and read return
// =============================================================================

module bw_tbl_bank #(
    parameter  int  BANK       = 0,
    parameter  int  DEPTH      = 256,
    parameter  int  DATA_W     = 32,
    parameter  int  COLS       = 1,
    parameter  int  FIFO_DEPTH = bw_pkg::MOP_FIFO_DEPTH,
    parameter  type mop_t      = bw_pkg::bw_mop_t,
    parameter  type rd_ret_t   = bw_pkg::bw_rd_ret_t,
    localparam int  AW         = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int  CB         = (COLS > 1) ? $clog2(COLS) : 0,
    localparam int  CW         = (CB > 0) ? CB : 1,
    localparam int  CODE_W     = bw_pkg::secded_w(DATA_W)
) (
    input logic clk,
    input logic rst_n,
    input bw_pkg::bw_init_t init_i,
    input mop_t mop_i,
    input logic mnt_go_i,  // maintenance slot with this bank's bit, access cycle
    input logic lk_en_i,
    input logic [AW-1:0] lk_addr_i,
    output logic [COLS-1:0][DATA_W-1:0] rdata_o,  // cycle after the access, corrected
    output logic [COLS-1:0] sbe_o,
    output logic [COLS-1:0] dbe_o,
    output logic done_o,  // an operation executes this cycle
    output rd_ret_t rd_ret_o,  // two cycles after the access
    output logic err_sbe_o,  // two cycles after the access
    output logic err_dbe_o,
    output logic [bw_pkg::ADDR_W-1:0] err_addr_o
);

  import bw_pkg::*;

  typedef struct packed {
    logic [1:0]        kind;
    logic [ADDR_W-1:0] addr;
    logic              poison;
    logic [DATA_W-1:0] data;
  } op_t;

  // ===========================================================================
  // Operation FIFO
  // ===========================================================================

  op_t                               push_op;
  op_t                               op;
  logic                              fifo_push;
  logic                              fifo_empty;
  logic                              fifo_full;
  logic [$clog2(FIFO_DEPTH + 1)-1:0] fifo_count;
  logic                              unused_count;

  assign unused_count   = ^fifo_count;

  assign fifo_push      = mop_i.valid && (mop_i.bank == BANK_W'(BANK));
  assign push_op.kind   = mop_i.kind;
  assign push_op.addr   = mop_i.addr;
  assign push_op.poison = mop_i.poison;
  assign push_op.data   = mop_i.data[DATA_W-1:0];

  bw_fifo #(
      .data_t(op_t),
      .DEPTH (FIFO_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fifo_push),
      .push_data(push_op),
      .pop      (mnt_go_i),
      .head     (op),
      .empty    (fifo_empty),
      .full     (fifo_full),
      .count    (fifo_count)
  );

  assign done_o = mnt_go_i;

  // ===========================================================================
  // Access
  // ===========================================================================

  logic [         AW-1:0] row;
  logic [         CW-1:0] col;
  logic                   mnt_write;
  logic                   en;
  logic [       COLS-1:0] we;
  logic [     CODE_W-1:0] code;
  logic [COLS*CODE_W-1:0] wdata;
  logic [COLS*CODE_W-1:0] rcode;

  assign row       = mnt_go_i ? op.addr[CB+:AW] : lk_addr_i;
  assign col       = (COLS > 1) ? op.addr[CW-1:0] : '0;
  assign mnt_write = mnt_go_i && (op.kind == MOP_WRITE);
  assign en        = lk_en_i || mnt_go_i;

  always_comb begin
    we = '0;
    if (mnt_write) begin
      we[col] = 1'b1;
    end
  end

  bw_secded_enc #(
      .K(DATA_W)
  ) u_enc (
      .data  (op.data),
      .poison(op.poison),
      .code  (code)
  );

  assign wdata = {COLS{code}};

  bw_sram_1rw #(
      .DEPTH     (DEPTH),
      .WIDTH     (COLS * CODE_W),
      .COLS      (COLS),
      .TILE_DEPTH(TILE_DEPTH),
      .BD_ID     (BANK)
  ) u_sram (
      .clk      (clk),
      .en       (en),
      .we       (we),
      .addr     (row),
      .wdata    (wdata),
      .rdata    (rcode),
      .clear    (init_i.active),
      .clear_row(init_i.row[$clog2(TILE_DEPTH)-1:0])
  );

  // ===========================================================================
  // Read side
  // ===========================================================================

  logic              rd_q;
  logic              mnt_rd_q;
  logic [       1:0] mnt_kind_q;
  logic [ADDR_W-1:0] mnt_addr_q;
  logic [    CW-1:0] mnt_col_q;
  logic [    AW-1:0] row_q;
  logic [  COLS-1:0] sbe_raw;
  logic [  COLS-1:0] dbe_raw;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_q     <= 1'b0;
      mnt_rd_q <= 1'b0;
    end else begin
      rd_q     <= en && !mnt_write && !init_i.active;
      mnt_rd_q <= mnt_go_i && (op.kind != MOP_WRITE);
    end
  end

  always_ff @(posedge clk) begin
    mnt_kind_q <= op.kind;
    mnt_addr_q <= op.addr;
    mnt_col_q  <= col;
    row_q      <= row;
  end

  for (genvar c = 0; c < COLS; c++) begin : g_dec
    bw_secded_dec #(
        .K(DATA_W)
    ) u_dec (
        .code(rcode[c*CODE_W+:CODE_W]),
        .data(rdata_o[c]),
        .sbe (sbe_raw[c]),
        .dbe (dbe_raw[c])
    );
  end

  assign sbe_o = rd_q ? sbe_raw : '0;
  assign dbe_o = rd_q ? dbe_raw : '0;

  // ===========================================================================
  // Read return and error events
  // ===========================================================================

  logic [CW-1:0] err_col;

  always_comb begin
    err_col = '0;
    for (int c = COLS - 1; c >= 0; c--) begin
      if (sbe_o[c] || dbe_o[c]) begin
        err_col = CW'(c);
      end
    end
  end

  rd_ret_t ret_q;
  logic    ret_valid_q;

  // idle returns are zero so that a unit can OR its banks together
  always_comb begin
    rd_ret_o       = ret_valid_q ? ret_q : '0;
    rd_ret_o.valid = ret_valid_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_valid_q <= 1'b0;
      err_sbe_o   <= 1'b0;
      err_dbe_o   <= 1'b0;
    end else begin
      ret_valid_q <= mnt_rd_q;
      if (mnt_rd_q) begin
        err_sbe_o <= sbe_o[mnt_col_q];
        err_dbe_o <= dbe_o[mnt_col_q];
      end else begin
        err_sbe_o <= |sbe_o;
        err_dbe_o <= |dbe_o;
      end
    end
  end

  always_ff @(posedge clk) begin
    ret_q.valid <= 1'b0;
    ret_q.kind  <= mnt_kind_q;
    ret_q.bank  <= BANK_W'(BANK);
    ret_q.addr  <= mnt_addr_q;
    ret_q.sbe   <= sbe_o[mnt_col_q];
    ret_q.dbe   <= dbe_o[mnt_col_q];
    ret_q.data  <= WORD_W'(rdata_o[mnt_col_q]);
    if (mnt_rd_q) begin
      err_addr_o <= mnt_addr_q;
    end else begin
      err_addr_o <= (COLS > 1) ? ADDR_W'({row_q, err_col}) : ADDR_W'(row_q);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  property p_go_has_op;
    @(posedge clk) disable iff (!rst_n) mnt_go_i |-> !fifo_empty;
  endproperty
  a_go_has_op :
  assert property (p_go_has_op);

  property p_no_overflow;
    @(posedge clk) disable iff (!rst_n) fifo_push |-> !fifo_full;
  endproperty
  a_no_overflow :
  assert property (p_no_overflow);

  property p_one_user;
    @(posedge clk) disable iff (!rst_n) !(mnt_go_i && lk_en_i);
  endproperty
  a_one_user :
  assert property (p_one_user);

  property p_quiet_in_init;
    @(posedge clk) disable iff (!rst_n) init_i.active |-> !en;
  endproperty
  a_quiet_in_init :
  assert property (p_quiet_in_init);

  property p_row_range;
    @(posedge clk) disable iff (!rst_n) mnt_go_i |-> (int'(op.addr) >> CB) < DEPTH;
  endproperty
  a_row_range :
  assert property (p_row_range);
`endif

endmodule
