// =============================================================================
// bw_em_stash.sv : flop stash with SECDED, searched in parallel
// =============================================================================

module bw_em_stash #(
    parameter  int  BANK       = 0,
    parameter  int  ENTRIES    = 4,
    parameter  int  DATA_W     = 32,
    parameter  int  FIFO_DEPTH = bw_pkg::MOP_FIFO_DEPTH,
    parameter  type mop_t      = bw_pkg::bw_mop_t,
    parameter  type rd_ret_t   = bw_pkg::bw_rd_ret_t,
    localparam int  IW         = (ENTRIES > 1) ? $clog2(ENTRIES) : 1,
    localparam int  CODE_W     = bw_pkg::secded_w(DATA_W)
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  bw_pkg::bw_init_t                                  init_i,
    input  mop_t                                              mop_i,
    input  logic                                              mnt_go_i,
    input  logic                                              lk_en_i,
    output logic             [       ENTRIES-1:0][DATA_W-1:0] rdata_o,
    output logic             [       ENTRIES-1:0]             sbe_o,
    output logic             [       ENTRIES-1:0]             dbe_o,
    output logic                                              done_o,
    output rd_ret_t                                           rd_ret_o,
    output logic                                              err_sbe_o,
    output logic                                              err_dbe_o,
    output logic             [bw_pkg::ADDR_W-1:0]             err_addr_o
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

  assign unused_count   = ^{fifo_count, init_i.row};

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
  // Storage
  // ===========================================================================

  logic [     IW-1:0]             index;
  logic                           mnt_write;
  logic [ CODE_W-1:0]             code;
  logic [ENTRIES-1:0][CODE_W-1:0] store;

  assign index     = op.addr[IW-1:0];
  assign mnt_write = mnt_go_i && (op.kind == MOP_WRITE);

  bw_secded_enc #(
      .K(DATA_W)
  ) u_enc (
      .data  (op.data),
      .poison(op.poison),
      .code  (code)
  );

  // Cleared by init like the SRAM banks, so no reset is needed here.
  always_ff @(posedge clk) begin
    if (init_i.active) begin
      store <= '0;
    end else if (mnt_write) begin
      store[index] <= code;
    end
`ifndef SYNTHESIS
    if (bw_sim_pkg::flip_req && bw_sim_pkg::flip_id == BANK && bw_sim_pkg::flip_row < ENTRIES) begin
      store[bw_sim_pkg::flip_row] <= store[bw_sim_pkg::flip_row] ^ bw_sim_pkg::flip_mask[CODE_W-1:0];
    end
`endif
  end

  // ===========================================================================
  // Read side
  // ===========================================================================

  // Decoders sit on the flops and are sampled the cycle after the access. A
  // header is never in the same cycle as a write, so the words seen then are
  // the words of the access cycle.
  logic               rd_q;
  logic [ENTRIES-1:0] sbe_raw;
  logic [ENTRIES-1:0] dbe_raw;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_q <= 1'b0;
    end else begin
      rd_q <= (lk_en_i || (mnt_go_i && !mnt_write)) && !init_i.active;
    end
  end

  for (genvar e = 0; e < ENTRIES; e++) begin : g_dec
    bw_secded_dec #(
        .K(DATA_W)
    ) u_dec (
        .code(store[e]),
        .data(rdata_o[e]),
        .sbe (sbe_raw[e]),
        .dbe (dbe_raw[e])
    );
  end

  assign sbe_o = rd_q ? sbe_raw : '0;
  assign dbe_o = rd_q ? dbe_raw : '0;

  // ===========================================================================
  // Read return and error events
  // ===========================================================================

  bw_bank_ret #(
      .BANK    (BANK),
      .ENTRIES (ENTRIES),
      .DATA_W  (DATA_W),
      .rd_ret_t(rd_ret_t)
  ) u_ret (
      .clk       (clk),
      .rst_n     (rst_n),
      .mnt_go_i  (mnt_go_i),
      .kind_i    (op.kind),
      .addr_i    (op.addr),
      .sel_i     (index),
      .rdata_i   (rdata_o),
      .sbe_i     (sbe_o),
      .dbe_i     (dbe_o),
      .base_i    ('0),
      .rd_ret_o  (rd_ret_o),
      .err_sbe_o (err_sbe_o),
      .err_dbe_o (err_dbe_o),
      .err_addr_o(err_addr_o)
  );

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
    @(posedge clk) disable iff (!rst_n) init_i.active |-> !(lk_en_i || mnt_go_i);
  endproperty
  a_quiet_in_init :
  assert property (p_quiet_in_init);

  property p_index_range;
    @(posedge clk) disable iff (!rst_n) mnt_go_i |-> int'(op.addr) < ENTRIES;
  endproperty
  a_index_range :
  assert property (p_index_range);
`endif

endmodule
