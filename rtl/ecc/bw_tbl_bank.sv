// =============================================================================
// bw_tbl_bank.sv : table bank with SECDED, operation FIFO and read return
// =============================================================================

module bw_tbl_bank #(
    parameter  int  BANK        = 0,
    parameter  int  DEPTH       = 256,
    parameter  int  DATA_W      = 32,
    parameter  int  COLS        = 1,
    parameter  int  FIFO_DEPTH  = bw_pkg::MOP_FIFO_DEPTH,
    parameter  type mop_t       = bw_pkg::bw_mop_t,
    parameter  type rd_ret_t    = bw_pkg::bw_rd_ret_t,
    parameter  int  RANK_CNT_W  = 0,
    parameter  int  RANK_BITS_W = 0,
    localparam int  AW          = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int  LK_W        = AW + RANK_CNT_W + RANK_BITS_W,
    localparam int  CB          = (COLS > 1) ? $clog2(COLS) : 0,
    localparam int  CW          = (CB > 0) ? CB : 1,
    localparam int  CODE_W      = bw_pkg::secded_w(DATA_W)
) (
    input logic clk,
    input logic rst_n,
    input bw_pkg::bw_init_t init_i,
    input mop_t mop_i,
    input logic mnt_go_i,  // maintenance slot with this bank's bit, access cycle
    input logic lk_en_i,
    input logic [LK_W-1:0] lk_addr_i,  // {rank bits, rank count, row}
    output logic [COLS-1:0][DATA_W-1:0] rdata_o,  // corrected, LAT cycles after the access
    output logic [COLS-1:0] sbe_o,
    output logic [COLS-1:0] dbe_o,
    output logic done_o,  // an operation executes this cycle
    output rd_ret_t rd_ret_o,  // LAT + 1 cycles after the access
    output logic err_sbe_o,  // LAT + 1 cycles after the access
    output logic err_dbe_o,
    output logic [bw_pkg::ADDR_W-1:0] err_addr_o
);

  import bw_pkg::*;

  localparam bw_stages_t ST = tbl_stages(BANK, DEPTH, DATA_W, COLS);
  localparam int LAT = tbl_lat(BANK, DEPTH, DATA_W, COLS);

  typedef struct packed {
    logic [1:0]        kind;
    logic [ADDR_W-1:0] addr;
    logic [CODE_W-1:0] code;
  } op_t;

  // ===========================================================================
  // Operation queue
  // ===========================================================================

  // The head of the queue is a register in front of the FIFO, and its check
  // bits have one copy for each macro column. The write data then reach the
  // macro data pins from flops placed beside them instead of through the
  // FIFO read mux, whose short paths missed hold at the fast corner.
  localparam int COPIES = (COLS > 1 && DEPTH * COLS * CODE_W > SRAM_FLOP_BITS) ? COLS : 1;

  op_t                                       push_op;
  op_t                                       next_op;
  op_t                                       fifo_head;
  logic                                      push;
  logic                                      head_valid;
  logic                                      head_free;
  logic                                      head_load;
  logic [                   1:0]             head_kind;
  logic [            ADDR_W-1:0]             head_addr;
  logic [            COPIES-1:0][CODE_W-1:0] head_code;
  logic                                      fifo_push;
  logic                                      fifo_pop;
  logic                                      fifo_empty;
  logic                                      fifo_full;
  logic [$clog2(FIFO_DEPTH)-1:0]             fifo_count;
  logic                                      fifo_idle;

  // Words are encoded on their way into the queue, so that the head holds
  // the code that the macros take.
  assign push         = mop_i.valid && (mop_i.bank == BANK_W'(BANK));
  assign push_op.kind = mop_i.kind;
  assign push_op.addr = mop_i.addr;

  bw_secded_enc #(
      .K(DATA_W)
  ) u_enc (
      .data  (mop_i.data[DATA_W-1:0]),
      .poison(mop_i.poison),
      .code  (push_op.code)
  );

  // An operation into an empty queue goes straight to the head. A FIFO in
  // RAM counts the words still in flight to its head, so the head waits for
  // them and keeps the order.
  assign fifo_idle = (fifo_count == '0);
  assign head_free = !head_valid || mnt_go_i;
  assign head_load = head_free && (!fifo_empty || (fifo_idle && push));
  assign fifo_pop  = head_free && !fifo_empty;
  assign fifo_push = push && !(head_free && fifo_idle);
  assign next_op   = fifo_empty ? push_op : fifo_head;

  bw_fifo #(
      .data_t(op_t),
      .DEPTH (FIFO_DEPTH - 1)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fifo_push),
      .push_data(push_op),
      .pop      (fifo_pop),
      .head     (fifo_head),
      .empty    (fifo_empty),
      .full     (fifo_full),
      .count    (fifo_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
    end else if (head_free) begin
      head_valid <= !fifo_empty || (fifo_idle && push);
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) begin
      head_kind <= next_op.kind;
      head_addr <= next_op.addr;
    end
  end

  for (genvar c = 0; c < COPIES; c++) begin : g_head_code
    (* keep *)
    always_ff @(posedge clk) begin
      if (head_load) begin
        head_code[c] <= next_op.code;
      end
    end
  end

  assign done_o = mnt_go_i;

  // ===========================================================================
  // Access
  // ===========================================================================

  logic [       LK_W-1:0] row;
  logic [         CW-1:0] col;
  logic                   mnt_write;
  logic                   en;
  logic [       COLS-1:0] we;
  logic [COLS*CODE_W-1:0] wdata;
  logic [COLS*CODE_W-1:0] rcode;

  assign row       = mnt_go_i ? LK_W'(head_addr[CB+:AW]) : lk_addr_i;
  assign col       = (COLS > 1) ? head_addr[CW-1:0] : '0;
  assign mnt_write = mnt_go_i && (head_kind == MOP_WRITE);
  assign en        = lk_en_i || mnt_go_i;

  always_comb begin
    we = '0;
    if (mnt_write) begin
      we[col] = 1'b1;
    end
  end

  for (genvar c = 0; c < COLS; c++) begin : g_wdata
    localparam int COPY = (COPIES > 1) ? c : 0;

    assign wdata[c*CODE_W+:CODE_W] = head_code[COPY];
  end

  bw_sram_1rw #(
      .DEPTH      (DEPTH),
      .WIDTH      (COLS * CODE_W),
      .COLS       (COLS),
      .BD_ID      (BANK),
      .ADDR_STAGES(int'(ST.addr)),
      .READ_STAGES(int'(ST.read)),
      .RANK_CNT_W (RANK_CNT_W),
      .RANK_BITS_W(RANK_BITS_W)
  ) u_sram (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (en),
      .we       (we),
      .addr     (row),
      .wdata    (wdata),
      .rdata    (rcode),
      .clear    (init_i.active),
      .clear_row(init_i.row)
  );

  // ===========================================================================
  // Read side
  // ===========================================================================

  // Read flag and row of each access, LAT cycles long
  logic [   LAT-1:0]             rd_line;
  logic [   LAT-1:0][  LK_W-1:0] row_line;
  logic                          rd_q;
  logic [    AW-1:0]             row_q;
  logic [  COLS-1:0][DATA_W-1:0] dec_data;
  logic [  COLS-1:0]             dec_sbe;
  logic [  COLS-1:0]             dec_dbe;
  logic [  COLS-1:0]             sbe_raw;
  logic [  COLS-1:0]             dbe_raw;
  logic [ADDR_W-1:0]             err_base;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_line <= '0;
    end else begin
      rd_line[0] <= en && !mnt_write && !init_i.active;
      for (int s = 1; s < LAT; s++) begin
        rd_line[s] <= rd_line[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    row_line[0] <= row;
    for (int s = 1; s < LAT; s++) begin
      row_line[s] <= row_line[s-1];
    end
  end

  assign rd_q = rd_line[LAT-1];
  // The logged row of a rank access is the row after the rank add.
  localparam bit RANK = RANK_BITS_W > 0;
  localparam int TILE_W = $clog2(sram_tile_depth(DEPTH, COLS * CODE_W, COLS));
  localparam int RANK_ROW_W = (TILE_W < AW) ? TILE_W : AW;

  if (RANK) begin : g_rank_row
    logic [63:0] rank_bits;
    logic [15:0] rank_count;

    assign rank_bits = 64'(row_line[LAT-1] >> (AW + RANK_CNT_W));
    assign rank_count = 16'(row_line[LAT-1] >> AW) & ((16'(1) << RANK_CNT_W) - 16'(1));
    assign row_q = AW'(rank_row(
        ADDR_W'(row_line[LAT-1][AW-1:0]), RANK_ROW_W, rank_bits, rank_count
    ));
  end else begin : g_plain_row
    assign row_q = row_line[LAT-1];
  end

  for (genvar c = 0; c < COLS; c++) begin : g_dec
    bw_secded_dec #(
        .K(DATA_W)
    ) u_dec (
        .code(rcode[c*CODE_W+:CODE_W]),
        .data(dec_data[c]),
        .sbe (dec_sbe[c]),
        .dbe (dec_dbe[c])
    );
  end

  // Correction stage
  if (ST.ecc) begin : g_ecc_stage
    always_ff @(posedge clk) begin
      if (rd_line[LAT-2]) begin
        rdata_o <= dec_data;
        sbe_raw <= dec_sbe;
        dbe_raw <= dec_dbe;
      end
    end
  end else begin : g_ecc_direct
    assign rdata_o = dec_data;
    assign sbe_raw = dec_sbe;
    assign dbe_raw = dec_dbe;
  end

  assign sbe_o    = rd_q ? sbe_raw : '0;
  assign dbe_o    = rd_q ? dbe_raw : '0;
  assign err_base = ADDR_W'(row_q) << CB;

  // ===========================================================================
  // Read return and error events
  // ===========================================================================

  bw_bank_ret #(
      .BANK    (BANK),
      .ENTRIES (COLS),
      .DATA_W  (DATA_W),
      .rd_ret_t(rd_ret_t),
      .READ_LAT(LAT)
  ) u_ret (
      .clk       (clk),
      .rst_n     (rst_n),
      .mnt_go_i  (mnt_go_i),
      .kind_i    (head_kind),
      .addr_i    (head_addr),
      .sel_i     (col),
      .rdata_i   (rdata_o),
      .sbe_i     (sbe_o),
      .dbe_i     (dbe_o),
      .base_i    (err_base),
      .rd_ret_o  (rd_ret_o),
      .err_sbe_o (err_sbe_o),
      .err_dbe_o (err_dbe_o),
      .err_addr_o(err_addr_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  if (FIFO_DEPTH < 2) begin : g_depth_check
    $error("bw_tbl_bank: FIFO_DEPTH %0d leaves no FIFO behind the head register", FIFO_DEPTH);
  end

`ifndef SYNTHESIS
  property p_go_has_op;
    @(posedge clk) disable iff (!rst_n) mnt_go_i |-> head_valid;
  endproperty
  a_go_has_op :
  assert property (p_go_has_op);

  property p_no_overflow;
    @(posedge clk) disable iff (!rst_n) push |-> !(head_valid && fifo_full);
  endproperty
  a_no_overflow :
  assert property (p_no_overflow);

  property p_head_first;
    @(posedge clk) disable iff (!rst_n) !head_valid |-> fifo_empty;
  endproperty
  a_head_first :
  assert property (p_head_first);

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

  // Every read returns a known word in its read cycle, LAT cycles after its
  // access. The macro models return unknown data in any other cycle.
  property p_read_known;
    @(posedge clk) disable iff (!rst_n) rd_q |-> !$isunknown(
        {sbe_raw, dbe_raw}
    );
  endproperty
  a_read_known :
  assert property (p_read_known);

  property p_row_range;
    @(posedge clk) disable iff (!rst_n) mnt_go_i |-> (int'(head_addr) >> CB) < DEPTH;
  endproperty
  a_row_range :
  assert property (p_row_range);
`endif

endmodule
