// =============================================================================
// bw_fifo.sv : synchronous flop FIFO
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

  data_t          store  [DEPTH];
  logic  [PW-1:0] rd_ptr;
  logic  [PW-1:0] wr_ptr;

  assign empty = (count == '0);
  assign full  = (count == CW'(DEPTH));
  assign head  = store[rd_ptr];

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
      if (pop) begin
        rd_ptr <= (rd_ptr == PW'(DEPTH - 1)) ? '0 : rd_ptr + 1'b1;
      end
      count <= count + CW'(push) - CW'(pop);
    end
  end

  // Storage
  always_ff @(posedge clk) begin
    if (push) begin
      store[wr_ptr] <= push_data;
    end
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
