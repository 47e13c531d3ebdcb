// =============================================================================
// bw_sram_1rw.sv : single-port SRAM wrapper with column write enables
// =============================================================================

module bw_sram_1rw #(
    parameter  int DEPTH       = 256,
    parameter  int WIDTH       = 32,
    parameter  int COLS        = 1,
    parameter  int BD_ID       = 0,
    parameter  int CLEAR_W     = bw_pkg::INIT_ROW_W,
    parameter  int ADDR_STAGES = 0,
    parameter  int READ_STAGES = 0,
    parameter  int RANK_CNT_W  = 0,
    parameter  int RANK_BITS_W = 0,
    localparam int AW          = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int IN_W        = AW + RANK_CNT_W + RANK_BITS_W,
    localparam int COL_W       = WIDTH / COLS,
    localparam int KIND        = bw_pkg::sram_kind(DEPTH, WIDTH, COLS),
    localparam int TILE_DEPTH  = bw_pkg::sram_rows(KIND),
    localparam int TILES       = bw_pkg::sram_tiles(KIND, DEPTH),
    localparam int ROW_W       = $clog2(TILE_DEPTH)
) (
    input  logic               clk,
    // only the stage registers reset
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               en,
    input  logic [   COLS-1:0] we,
    input  logic [   IN_W-1:0] addr,      // {rank bits, rank count, row}
    input  logic [  WIDTH-1:0] wdata,
    output logic [  WIDTH-1:0] rdata,     // 1 + ADDR_STAGES + READ_STAGES cycles after the access
    input  logic               clear,     // write zero to row clear_row of every tile
    input  logic [CLEAR_W-1:0] clear_row  // rows past the tile depth are ignored
);

  // ===========================================================================
  // Tiling and rank add
  // ===========================================================================

  localparam bit RANK = RANK_BITS_W > 0;
  localparam int RANK_ROW_W = (ROW_W < AW) ? ROW_W : AW;
  localparam int RANK_W = RANK ? RANK_CNT_W + RANK_BITS_W : 1;

  // A rank address adds its count and the set bits of its rank bits to the
  // row inside its tile, after the address stages.
  function automatic logic [AW-1:0] rank_address(input logic [AW-1:0] row,
                                                 input logic [RANK_W-1:0] rank);
    logic [63:0] bits;
    logic [15:0] count;
    if (!RANK) return row;
    bits  = 64'(rank >> RANK_CNT_W);
    count = 16'(rank) & ((16'(1) << RANK_CNT_W) - 16'(1));
    return AW'(bw_pkg::rank_row(bw_pkg::ADDR_W'(row), RANK_ROW_W, bits, count));
  endfunction

  logic [    AW-1:0] addr_row;
  logic [RANK_W-1:0] addr_rank;

  assign addr_row  = addr[AW-1:0];
  assign addr_rank = RANK ? RANK_W'(addr >> AW) : '0;

  // The flop array clears by the same tiles as the macros, so the clear sweep
  // and its length are the same in both builds.
  logic             clear_hit;
  logic [ROW_W-1:0] clear_index;

  assign clear_hit   = clear && int'(clear_row) < TILE_DEPTH;
  assign clear_index = clear_row[ROW_W-1:0];

`ifdef BW_MACROS
  localparam bit IN_FLOPS = DEPTH * WIDTH <= bw_pkg::SRAM_FLOP_BITS;
`else
  localparam bit IN_FLOPS = 1'b1;
`endif

  // Elaboration report of the macro map
`ifdef BW_MACROS
`ifdef BW_SRAM_REPORT
  if (IN_FLOPS) begin : g_report_flops
    $info(
        "bw_sram_1rw bank %0d rows %0d bits %0d cols %0d flops tile %0d",
        BD_ID,
        DEPTH,
        WIDTH,
        COLS,
        TILE_DEPTH
    );
  end else begin : g_report_macros
    localparam int MACRO_BITS = bw_pkg::sram_bits(KIND);

    $info(
        "bw_sram_1rw bank %0d rows %0d bits %0d cols %0d macro %0dx%0d tiles %0d macros %0d",
        BD_ID,
        DEPTH,
        WIDTH,
        COLS,
        TILE_DEPTH,
        MACRO_BITS,
        TILES,
        bw_pkg::sram_macros(
            KIND, DEPTH, WIDTH, COLS
        )
    );
  end
`endif
`endif

  // ===========================================================================
  // Flop array
  // ===========================================================================

  // The clear passes the address stages with the accesses, so the array sees
  // clears and accesses in their order at the ports.
  if (IN_FLOPS) begin : g_flops
    typedef struct packed {
      logic [COLS-1:0]   we;
      logic [AW-1:0]     addr;
      logic [RANK_W-1:0] rank;
      logic [ROW_W-1:0]  index;
      logic [WIDTH-1:0]  wdata;
    } op_t;

    logic             access   [ADDR_STAGES+1];
    logic [   AW-1:0] row;
    logic             hit      [ADDR_STAGES+1];
    op_t              op       [ADDR_STAGES+1];
    logic [WIDTH-1:0] read_data[READ_STAGES+1];
    logic [WIDTH-1:0] mem      [        DEPTH];

    // Address stages
    assign access[0]   = en && !clear;
    assign hit[0]      = clear_hit;
    assign op[0].we    = we;
    assign op[0].addr  = addr_row;
    assign op[0].rank  = clear ? '0 : addr_rank;
    assign op[0].index = clear_index;
    assign op[0].wdata = wdata;

    for (genvar s = 0; s < ADDR_STAGES; s++) begin : g_addr
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          access[s+1] <= 1'b0;
          hit[s+1]    <= 1'b0;
        end else begin
          access[s+1] <= access[s];
          hit[s+1]    <= hit[s];
        end
      end

      always_ff @(posedge clk) begin
        op[s+1] <= op[s];
      end
    end

    assign row = rank_address(op[ADDR_STAGES].addr, op[ADDR_STAGES].rank);

    // Array and read register
    always_ff @(posedge clk) begin
      if (hit[ADDR_STAGES]) begin
        for (int t = 0; t < TILES; t++) begin
          if (t * TILE_DEPTH + int'(op[ADDR_STAGES].index) < DEPTH) begin
            mem[t*TILE_DEPTH+int'(op[ADDR_STAGES].index)] <= '0;
          end
        end
      end else if (access[ADDR_STAGES]) begin
        for (int c = 0; c < COLS; c++) begin
          if (op[ADDR_STAGES].we[c]) begin
            mem[row][c*COL_W+:COL_W] <= op[ADDR_STAGES].wdata[c*COL_W+:COL_W];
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
      if (access[ADDR_STAGES]) begin
        read_data[0] <= mem[row];
      end
    end

    // Read stages
    if (READ_STAGES > 0) begin : g_read
      logic read_valid[READ_STAGES];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read_valid[0] <= 1'b0;
        end else begin
          read_valid[0] <= access[ADDR_STAGES];
        end
      end

      for (genvar s = 1; s < READ_STAGES; s++) begin : g_valid
        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            read_valid[s] <= 1'b0;
          end else begin
            read_valid[s] <= read_valid[s-1];
          end
        end
      end

      for (genvar s = 0; s < READ_STAGES; s++) begin : g_data
        always_ff @(posedge clk) begin
          if (read_valid[s]) begin
            read_data[s+1] <= read_data[s];
          end
        end
      end
    end

    assign rdata = read_data[READ_STAGES];
  end
`ifdef BW_MACROS
  if (!IN_FLOPS) begin : g_macros
    // =========================================================================
    // Macro mapping
    // =========================================================================

    // Every macro lies inside one column because the macros have no bit write
    // mask. Tile groups of about the square root of the tile count balance
    // the read mux within a group against the mux across groups.
    localparam int MACRO_W = bw_pkg::sram_bits(KIND);
    localparam int COL_TILES = (COL_W + MACRO_W - 1) / MACRO_W;
    localparam int SEL_W = (TILES > 1) ? $clog2(TILES) : 1;
    localparam int GROUP_W = ($clog2(TILES) + 1) / 2;
    localparam int GROUP_TILES = 1 << GROUP_W;
    localparam int GROUPS = (TILES + GROUP_TILES - 1) / GROUP_TILES;
    localparam int LOCAL_W = (GROUP_W > 0) ? GROUP_W : 1;

    typedef struct packed {
      logic [COLS-1:0]   we;
      logic [SEL_W-1:0]  sel;
      logic [ROW_W-1:0]  row;
      logic [RANK_W-1:0] rank;
      logic [WIDTH-1:0]  wdata;
    } op_t;

    logic [SEL_W-1:0]            tile_sel;
    logic [TILES-1:0][WIDTH-1:0] tile_rdata;
    logic                        group_access[GROUPS];
    logic                        group_hit   [GROUPS];
    op_t                         group_op    [GROUPS];
    logic [ROW_W-1:0]            group_row   [GROUPS];

    if (TILES > 1) begin : g_sel
      assign tile_sel = addr_row[AW-1:ROW_W];
    end else begin : g_one
      assign tile_sel = '0;
    end

    // =========================================================================
    // Address stages, one copy per tile group
    // =========================================================================

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      logic access[ADDR_STAGES+1];
      logic hit   [ADDR_STAGES+1];
      op_t  op    [ADDR_STAGES+1];

      assign access[0]   = en && !clear;
      assign hit[0]      = clear_hit;
      assign op[0].we    = we;
      assign op[0].sel   = tile_sel;
      assign op[0].row   = clear ? clear_index : ROW_W'(addr_row);
      assign op[0].rank  = clear ? '0 : addr_rank;
      assign op[0].wdata = clear ? '0 : wdata;

      // Yosys merges equal flops unless the flop cell itself carries keep, so
      // the attribute sits on the process and not on the variable.
      for (genvar s = 0; s < ADDR_STAGES; s++) begin : g_addr
        (* keep *)
        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            access[s+1] <= 1'b0;
            hit[s+1]    <= 1'b0;
          end else begin
            access[s+1] <= access[s];
            hit[s+1]    <= hit[s];
          end
        end

        (* keep *)
        always_ff @(posedge clk) begin
          op[s+1] <= op[s];
        end
      end

      assign group_access[g] = access[ADDR_STAGES];
      assign group_hit[g]    = hit[ADDR_STAGES];
      assign group_op[g]     = op[ADDR_STAGES];

      // rank add beside the group's macros
      if (RANK) begin : g_rank
        assign group_row[g] = ROW_W'(rank_address(AW'(op[ADDR_STAGES].row), op[ADDR_STAGES].rank));
      end else begin : g_plain
        assign group_row[g] = op[ADDR_STAGES].row;
      end
    end

    // =========================================================================
    // Read mux
    // =========================================================================

    if (READ_STAGES == 0) begin : g_flat
      // One tile select register per macro column
      for (genvar c = 0; c < COLS; c++) begin : g_mux_col
        for (genvar k = 0; k < COL_TILES; k++) begin : g_mux_tile
          localparam int LOW = c * COL_W + k * MACRO_W;
          localparam int BITS = (COL_W - k * MACRO_W < MACRO_W) ? COL_W - k * MACRO_W : MACRO_W;

          logic [SEL_W-1:0] tile_sel_q;

          (* keep *)
          always_ff @(posedge clk) begin
            if (group_access[0]) begin
              tile_sel_q <= group_op[0].sel;
            end
          end

          assign rdata[LOW+:BITS] = tile_rdata[tile_sel_q][LOW+:BITS];
        end
      end
    end else begin : g_staged
      logic [GROUPS-1:0]            group_valid_q;
      logic [GROUPS-1:0][WIDTH-1:0] group_rdata;
      logic [GROUPS-1:0][WIDTH-1:0] group_rdata_q;
      logic [ WIDTH-1:0]            cross_rdata;
      logic [ WIDTH-1:0]            cross_rdata_q [READ_STAGES];

      // Mux within each group, then register beside the group
      for (genvar g = 0; g < GROUPS; g++) begin : g_group_mux
        logic mine;

        if (GROUPS > 1) begin : g_mine
          assign mine = group_access[g] && int'(group_op[g].sel[SEL_W-1:GROUP_W]) == g;
        end else begin : g_all
          assign mine = group_access[g];
        end

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            group_valid_q[g] <= 1'b0;
          end else begin
            group_valid_q[g] <= mine;
          end
        end

        for (genvar c = 0; c < COLS; c++) begin : g_mux_col
          for (genvar k = 0; k < COL_TILES; k++) begin : g_mux_tile
            localparam int LOW = c * COL_W + k * MACRO_W;
            localparam int BITS = (COL_W - k * MACRO_W < MACRO_W) ? COL_W - k * MACRO_W : MACRO_W;

            logic [GROUP_TILES-1:0][BITS-1:0] choice;
            logic [    LOCAL_W-1:0]           local_sel_q;

            for (genvar i = 0; i < GROUP_TILES; i++) begin : g_choice
              if (g * GROUP_TILES + i < TILES) begin : g_tile
                assign choice[i] = tile_rdata[g*GROUP_TILES+i][LOW+:BITS];
              end else begin : g_none
                assign choice[i] = '0;
              end
            end

            (* keep *)
            always_ff @(posedge clk) begin
              if (mine) begin
                local_sel_q <= LOCAL_W'(group_op[g].sel);
              end
            end

            if (GROUP_TILES > 1) begin : g_pick
              assign group_rdata[g][LOW+:BITS] = choice[local_sel_q];
            end else begin : g_only
              assign group_rdata[g][LOW+:BITS] = choice[0];
            end
          end
        end

        always_ff @(posedge clk) begin
          if (group_valid_q[g]) begin
            group_rdata_q[g] <= group_rdata[g];
          end
        end
      end

      // Mux across groups on a one-hot copy of the group valid flags
      for (genvar c = 0; c < COLS; c++) begin : g_cross_col
        for (genvar k = 0; k < COL_TILES; k++) begin : g_cross_tile
          localparam int LOW = c * COL_W + k * MACRO_W;
          localparam int BITS = (COL_W - k * MACRO_W < MACRO_W) ? COL_W - k * MACRO_W : MACRO_W;

          logic [GROUPS-1:0] group_sel_q;
          logic [  BITS-1:0] picked;

          (* keep *)
          always_ff @(posedge clk) begin
            if (|group_valid_q) begin
              group_sel_q <= group_valid_q;
            end
          end

          always_comb begin
            picked = '0;
            for (int g = 0; g < GROUPS; g++) begin
              if (group_sel_q[g]) begin
                picked = picked | group_rdata_q[g][LOW+:BITS];
              end
            end
          end

          assign cross_rdata[LOW+:BITS] = picked;
        end
      end

      // Further read stages after the cross mux
      assign cross_rdata_q[0] = cross_rdata;

      if (READ_STAGES > 1) begin : g_read
        logic cross_valid[READ_STAGES-1];

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            cross_valid[0] <= 1'b0;
          end else begin
            cross_valid[0] <= |group_valid_q;
          end
        end

        for (genvar s = 1; s < READ_STAGES - 1; s++) begin : g_valid
          always_ff @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              cross_valid[s] <= 1'b0;
            end else begin
              cross_valid[s] <= cross_valid[s-1];
            end
          end
        end

        for (genvar s = 1; s < READ_STAGES; s++) begin : g_data
          always_ff @(posedge clk) begin
            if (cross_valid[s-1]) begin
              cross_rdata_q[s] <= cross_rdata_q[s-1];
            end
          end
        end
      end

      assign rdata = cross_rdata_q[READ_STAGES-1];
    end

    // =========================================================================
    // Macros
    // =========================================================================

    for (genvar t = 0; t < TILES; t++) begin : g_row
      localparam int GROUP = t / GROUP_TILES;

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [COL_TILES*MACRO_W-1:0] col_wdata;
        // the last macro of a column can have unused bits past the column
        /* verilator lint_off UNUSEDSIGNAL */
        logic [COL_TILES*MACRO_W-1:0] col_rdata;
        /* verilator lint_on UNUSEDSIGNAL */
        logic                         ce;
        logic                         write;
        logic                         tile_hit;

        assign tile_hit = group_access[GROUP] && group_op[GROUP].sel == SEL_W'(t);
        assign ce = group_hit[GROUP] || tile_hit;
        assign write = group_hit[GROUP] || (tile_hit && group_op[GROUP].we[c]);
        assign col_wdata = (COL_TILES * MACRO_W)'(group_op[GROUP].wdata[c*COL_W+:COL_W]);

        assign tile_rdata[t][c*COL_W+:COL_W] = col_rdata[COL_W-1:0];

        for (genvar k = 0; k < COL_TILES; k++) begin : g_tile
`ifndef SYNTHESIS
          // Backdoor flip of the column slice held by this macro
          logic [MACRO_W-1:0] flip_bits;
          logic               flip_hit;
          logic [  ROW_W-1:0] flip_macro_row;

          assign flip_bits = MACRO_W'(bw_sim_pkg::flip_mask[c*COL_W+:COL_W] >> (k * MACRO_W));
          assign flip_hit = bw_sim_pkg::flip_req && bw_sim_pkg::flip_id == BD_ID &&
              bw_sim_pkg::flip_row < DEPTH && bw_sim_pkg::flip_row / TILE_DEPTH == t;
          assign flip_macro_row = ROW_W'(bw_sim_pkg::flip_row % TILE_DEPTH);
`endif

          if (KIND == 4) begin : g_2048
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (write),
                .addr_in(group_row[GROUP]),
                .wd_in  (col_wdata[k*MACRO_W+:MACRO_W]),
                .rd_out (col_rdata[k*MACRO_W+:MACRO_W])
            );
`ifndef SYNTHESIS
            always @(posedge clk) begin
              if (flip_hit) begin
                u_macro.backdoor_flip(flip_macro_row, flip_bits);
              end
            end
`endif
          end else if (KIND == 3) begin : g_256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (write),
                .addr_in(group_row[GROUP]),
                .wd_in  (col_wdata[k*MACRO_W+:MACRO_W]),
                .rd_out (col_rdata[k*MACRO_W+:MACRO_W])
            );
`ifndef SYNTHESIS
            always @(posedge clk) begin
              if (flip_hit) begin
                u_macro.backdoor_flip(flip_macro_row, flip_bits);
              end
            end
`endif
          end else if (KIND == 2) begin : g_128
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (write),
                .addr_in(group_row[GROUP]),
                .wd_in  (col_wdata[k*MACRO_W+:MACRO_W]),
                .rd_out (col_rdata[k*MACRO_W+:MACRO_W])
            );
`ifndef SYNTHESIS
            always @(posedge clk) begin
              if (flip_hit) begin
                u_macro.backdoor_flip(flip_macro_row, flip_bits);
              end
            end
`endif
          end else if (KIND == 1) begin : g_64
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (write),
                .addr_in(group_row[GROUP]),
                .wd_in  (col_wdata[k*MACRO_W+:MACRO_W]),
                .rd_out (col_rdata[k*MACRO_W+:MACRO_W])
            );
`ifndef SYNTHESIS
            always @(posedge clk) begin
              if (flip_hit) begin
                u_macro.backdoor_flip(flip_macro_row, flip_bits);
              end
            end
`endif
          end else begin : g_32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (write),
                .addr_in(group_row[GROUP]),
                .wd_in  (col_wdata[k*MACRO_W+:MACRO_W]),
                .rd_out (col_rdata[k*MACRO_W+:MACRO_W])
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
  end
`endif

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (WIDTH % COLS == 0)
    else $fatal(1, "bw_sram_1rw: width %0d not a multiple of %0d columns", WIDTH, COLS);
    assert (TILE_DEPTH <= 2 ** CLEAR_W)
    else $fatal(1, "bw_sram_1rw: tile depth %0d past the clear row range", TILE_DEPTH);
  end

  property p_addr_range;
    @(posedge clk) disable iff (!rst_n) en |-> int'(addr_row) < DEPTH;
  endproperty
  a_addr_range :
  assert property (p_addr_range);

  // A one-port macro takes one operation per cycle, so a row clear and an
  // access must never meet. Both pass the same address stages.
  property p_one_operation;
    @(posedge clk) disable iff (!rst_n) !(clear && en);
  endproperty
  a_one_operation :
  assert property (p_one_operation);

  // A clear sweep must reach the last row of every tile it clears.
  localparam int SWEEP_ROWS = (TILES > 1) ? TILE_DEPTH : DEPTH;

  logic [CLEAR_W-1:0] last_clear_row;

  always_ff @(posedge clk) begin
    last_clear_row <= clear_row;
  end

  property p_sweep_covers_tile;
    @(posedge clk) disable iff (!rst_n) clear ##1 !clear |-> int'(last_clear_row) >= SWEEP_ROWS - 1;
  endproperty
  a_sweep_covers_tile :
  assert property (p_sweep_covers_tile);
`endif

endmodule
