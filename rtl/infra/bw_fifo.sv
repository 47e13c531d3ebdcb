// =============================================================================
// bw_fifo.sv : synchronous FIFO in flops or a two-port RAM
// =============================================================================

module bw_fifo #(
    parameter  type data_t = logic                           [31:0],
    parameter  int  DEPTH  = 4,
    localparam int  CW     = $clog2(DEPTH + 1),
    localparam int  PW     = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic           push,
    input  data_t          push_data,
    input  logic           pop,
    output data_t          head,
    output logic           empty,
    output logic           full,
    output logic  [CW-1:0] count
);

  // Storage above this size goes into a RAM, as the flow does not infer one
  localparam int FLOP_BITS = 4096;
  localparam int DATA_W = $bits(data_t);
  localparam bit USE_RAM = (DEPTH * DATA_W > FLOP_BITS);

  logic [PW-1:0] rd_ptr;
  logic [PW-1:0] wr_ptr;
  logic          ram_read;

  assign full = (count == CW'(DEPTH));

  // Pointers and level
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr <= '0;
      wr_ptr <= '0;
      count  <= '0;
    end else begin
      if (push) begin
        wr_ptr <= (wr_ptr == PW'(DEPTH - 1)) ? '0 : wr_ptr + 1'b1;
      end
      if (ram_read) begin
        rd_ptr <= (rd_ptr == PW'(DEPTH - 1)) ? '0 : rd_ptr + 1'b1;
      end
      count <= count + CW'(push) - CW'(pop);
    end
  end

  if (!USE_RAM) begin : g_flops
    data_t store[DEPTH];

    assign ram_read = pop;
    assign empty    = (count == '0);
    assign head     = store[rd_ptr];

    always_ff @(posedge clk) begin
      if (push) begin
        store[wr_ptr] <= push_data;
      end
    end
  end else begin : g_ram
    // =========================================================================
    // RAM with a two-word read-ahead queue
    // =========================================================================

    // A RAM word takes two cycles to reach the head: the read, then the
    // read-ahead queue. Words in the queue or in flight are counted in count.
    localparam int AHEAD = 2;

    logic  [DATA_W-1:0] ram_rdata;
    logic               read_pending;
    logic  [    CW-1:0] ram_level;
    logic  [       1:0] ahead_count;
    data_t              ahead        [AHEAD];
    logic               ahead_wr;
    logic               ahead_rd;

    assign ahead_rd = pop;

    // read ahead while the queue has room for the word in flight
    assign ram_read = (ram_level != '0) &&
        (3'(ahead_count) + 3'(read_pending) - 3'(pop) < 3'(AHEAD));

    assign empty = (ahead_count == '0);
    assign head = ahead[0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_pending <= 1'b0;
        ram_level    <= '0;
        ahead_count  <= '0;
      end else begin
        read_pending <= ram_read;
        ram_level    <= ram_level + CW'(push) - CW'(ram_read);
        ahead_count  <= ahead_count + 2'(read_pending) - 2'(pop);
      end
    end

    assign ahead_wr = read_pending;

    // shift queue, the head is entry 0
    always_ff @(posedge clk) begin
      if (ahead_rd) begin
        ahead[0] <= ahead[1];
      end
      if (ahead_wr) begin
        if (ahead_count == 2'd0 || (ahead_count == 2'd1 && ahead_rd)) begin
          ahead[0] <= data_t'(ram_rdata);
        end else begin
          ahead[1] <= data_t'(ram_rdata);
        end
      end
    end

    bw_sram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(DATA_W)
    ) u_ram (
        .clk  (clk),
        .re   (ram_read),
        .raddr(rd_ptr),
        .rdata(ram_rdata),
        .we   (push),
        .waddr(wr_ptr),
        .wdata(DATA_W'(push_data))
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  property p_no_overflow;
    @(posedge clk) disable iff (!rst_n) push |-> (!full || pop);
  endproperty
  a_no_overflow :
  assert property (p_no_overflow);

  property p_no_underflow;
    @(posedge clk) disable iff (!rst_n) pop |-> !empty;
  endproperty
  a_no_underflow :
  assert property (p_no_underflow);
`endif

endmodule
