// =============================================================================
// bw_sram_1r1w.sv : two-port SRAM wrapper, one read and one write port
// =============================================================================

module bw_sram_1r1w #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 32,
    parameter int BD_ID = -1,  // -1 keeps the array out of the backdoor flips
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             re,
    input  logic [   AW-1:0] raddr,
    output logic [WIDTH-1:0] rdata,
    input  logic             we,
    input  logic [   AW-1:0] waddr,
    input  logic [WIDTH-1:0] wdata
);

`ifndef BW_MACROS
  logic [WIDTH-1:0] mem[DEPTH];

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

`else
  // ===========================================================================
  // Macro mapping
  // ===========================================================================

  // Arrays up to FLOP_BITS stay in flops. Larger ones are tiled onto register
  // file macros, the shallowest that holds the depth or 128 deep otherwise.
  localparam int FLOP_BITS = 4096;
  localparam int MACRO_DEPTH = (DEPTH > 64) ? 128 : (DEPTH > 32) ? 64 : 32;
  localparam int MACRO_W = (MACRO_DEPTH == 32) ? 46 : 64;
  localparam int MACRO_AW = $clog2(MACRO_DEPTH);
  localparam int ROW_TILES = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COL_TILES = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int SEL_W = (ROW_TILES > 1) ? $clog2(ROW_TILES) : 1;

  if (DEPTH * WIDTH <= FLOP_BITS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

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

    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= mem[raddr];
      end
    end
  end else begin : g_macros
    logic [            SEL_W-1:0]                        rd_sel;
    logic [            SEL_W-1:0]                        rd_sel_q;
    logic [            SEL_W-1:0]                        wr_sel;
    logic [COL_TILES*MACRO_W-1:0]                        wide_wdata;
    logic [        ROW_TILES-1:0][COL_TILES*MACRO_W-1:0] tile_rdata;

    if (ROW_TILES > 1) begin : g_sel
      assign rd_sel = raddr[AW-1:MACRO_AW];
      assign wr_sel = waddr[AW-1:MACRO_AW];
    end else begin : g_one
      assign rd_sel = '0;
      assign wr_sel = '0;
    end

    assign wide_wdata = (COL_TILES * MACRO_W)'(wdata);

    always_ff @(posedge clk) begin
      if (re) begin
        rd_sel_q <= rd_sel;
      end
    end

    assign rdata = tile_rdata[rd_sel_q][WIDTH-1:0];

    for (genvar t = 0; t < ROW_TILES; t++) begin : g_row
      logic ren;
      logic wen;

      assign ren = re && rd_sel == SEL_W'(t);
      assign wen = we && wr_sel == SEL_W'(t);

      for (genvar k = 0; k < COL_TILES; k++) begin : g_tile
`ifndef SYNTHESIS
        // Backdoor flip of the slice held by this macro
        logic [ MACRO_W-1:0] flip_bits;
        logic                flip_hit;
        logic [MACRO_AW-1:0] flip_macro_row;

        assign flip_bits = MACRO_W'(bw_sim_pkg::flip_mask[WIDTH-1:0] >> (k * MACRO_W));
        assign flip_hit = bw_sim_pkg::flip_req && bw_sim_pkg::flip_id == BD_ID &&
            bw_sim_pkg::flip_row < DEPTH && bw_sim_pkg::flip_row / MACRO_DEPTH == t;
        assign flip_macro_row = MACRO_AW'(bw_sim_pkg::flip_row % MACRO_DEPTH);
`endif

        if (MACRO_DEPTH == 128) begin : g_128
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (ren),
              .raddr_in (MACRO_AW'(raddr)),
              .rdata_out(tile_rdata[t][k*MACRO_W+:MACRO_W]),
              .wclk     (clk),
              .wen_in   (wen),
              .waddr_in (MACRO_AW'(waddr)),
              .wdata_in (wide_wdata[k*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}})
          );
`ifndef SYNTHESIS
          always @(posedge clk) begin
            if (flip_hit) begin
              u_macro.backdoor_flip(flip_macro_row, flip_bits);
            end
          end
`endif
        end else if (MACRO_DEPTH == 64) begin : g_64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (ren),
              .raddr_in (MACRO_AW'(raddr)),
              .rdata_out(tile_rdata[t][k*MACRO_W+:MACRO_W]),
              .wclk     (clk),
              .wen_in   (wen),
              .waddr_in (MACRO_AW'(waddr)),
              .wdata_in (wide_wdata[k*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}})
          );
`ifndef SYNTHESIS
          always @(posedge clk) begin
            if (flip_hit) begin
              u_macro.backdoor_flip(flip_macro_row, flip_bits);
            end
          end
`endif
        end else begin : g_32
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (ren),
              .raddr_in (MACRO_AW'(raddr)),
              .rdata_out(tile_rdata[t][k*MACRO_W+:MACRO_W]),
              .wclk     (clk),
              .wen_in   (wen),
              .waddr_in (MACRO_AW'(waddr)),
              .wdata_in (wide_wdata[k*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}})
          );
`ifndef SYNTHESIS
          always @(posedge clk) begin
            if (flip_hit) begin
              u_macro.backdoor_flip(flip_macro_row, flip_bits);
            end
          end
`endif
        end
      end
    end
  end
`endif

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  property p_raddr_range;
    @(posedge clk) re |-> int'(raddr) < DEPTH;
  endproperty
  a_raddr_range :
  assert property (p_raddr_range);

  property p_waddr_range;
    @(posedge clk) we |-> int'(waddr) < DEPTH;
  endproperty
  a_waddr_range :
  assert property (p_waddr_range);
`endif

endmodule
