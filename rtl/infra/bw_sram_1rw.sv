// =============================================================================
// bw_sram_1rw.sv : single-port SRAM wrapper with column write enables
// =============================================================================

module bw_sram_1rw #(
  parameter int DEPTH      = 256,
  parameter int WIDTH      = 32,
  parameter int COLS       = 1,
  parameter int TILE_DEPTH = 256,
  parameter int BD_ID      = 0,
  localparam int AW        = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int COL_W     = WIDTH / COLS,
  localparam int TILES     = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH,
  localparam int ROW_W     = (TILE_DEPTH > 1) ? $clog2(TILE_DEPTH) : 1
) (
  input  logic                  clk,
  input  logic                  en,
  input  logic [COLS-1:0]       we,
  input  logic [AW-1:0]         addr,
  input  logic [WIDTH-1:0]      wdata,
  output logic [WIDTH-1:0]      rdata,
  input  logic                  clear,      // write zero to row clear_row of every tile
  input  logic [ROW_W-1:0]      clear_row
);

  logic [WIDTH-1:0] mem [DEPTH];

  // Array and read register
  always_ff @(posedge clk) begin
    if (clear) begin
      for (int t = 0; t < TILES; t++) begin
        if (t * TILE_DEPTH + int'(clear_row) < DEPTH) begin
          mem[t*TILE_DEPTH+int'(clear_row)] <= '0;
        end
      end
    end else if (en) begin
      for (int c = 0; c < COLS; c++) begin
        if (we[c]) begin
          mem[addr][c*COL_W+:COL_W] <= wdata[c*COL_W+:COL_W];
        end
      end
    end
`ifndef SYNTHESIS
    if (bw_sim_pkg::flip_req && bw_sim_pkg::flip_id == BD_ID && bw_sim_pkg::flip_row < DEPTH) begin
      mem[bw_sim_pkg::flip_row] <= mem[bw_sim_pkg::flip_row] ^ bw_sim_pkg::flip_mask[WIDTH-1:0];
    end
`endif
  end

  always_ff @(posedge clk) begin
    if (en && !clear) begin
      rdata <= mem[addr];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (WIDTH % COLS == 0)
    else $fatal(1, "bw_sram_1rw: width %0d not a multiple of %0d columns", WIDTH, COLS);
  end

  property p_addr_range;
    @(posedge clk) en |-> int'(addr) < DEPTH;
  endproperty
  a_addr_range : assert property (p_addr_range);
`endif

endmodule
