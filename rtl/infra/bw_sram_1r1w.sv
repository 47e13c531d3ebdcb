// =============================================================================
// bw_sram_1r1w.sv : two-port SRAM wrapper, one read and one write port
// =============================================================================

module bw_sram_1r1w #(
  parameter int DEPTH  = 128,
  parameter int WIDTH  = 32,
  parameter int BD_ID  = 0,
  localparam int AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic             clk,
  input  logic             re,
  input  logic [AW-1:0]    raddr,
  output logic [WIDTH-1:0] rdata,
  input  logic             we,
  input  logic [AW-1:0]    waddr,
  input  logic [WIDTH-1:0] wdata
);

  logic [WIDTH-1:0] mem [DEPTH];

  always_ff @(posedge clk) begin
    if (we) begin
      mem[waddr] <= wdata;
    end
`ifndef SYNTHESIS
    if (bw_sim_pkg::flip_req && bw_sim_pkg::flip_id == BD_ID && bw_sim_pkg::flip_row < DEPTH) begin
      mem[bw_sim_pkg::flip_row] <= mem[bw_sim_pkg::flip_row] ^ bw_sim_pkg::flip_mask[WIDTH-1:0];
    end
`endif
  end

  // Read of the address being written returns the old word
  always_ff @(posedge clk) begin
    if (re) begin
      rdata <= mem[raddr];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  property p_raddr_range;
    @(posedge clk) re |-> int'(raddr) < DEPTH;
  endproperty
  a_raddr_range : assert property (p_raddr_range);

  property p_waddr_range;
    @(posedge clk) we |-> int'(waddr) < DEPTH;
  endproperty
  a_waddr_range : assert property (p_waddr_range);
`endif

endmodule
