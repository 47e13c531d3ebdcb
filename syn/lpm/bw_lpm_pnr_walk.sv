// =============================================================================
// bw_lpm_pnr_walk.sv : one trie walk loop for placed timing
// =============================================================================

module bw_lpm_pnr_walk #(
    parameter  bw_pkg::bw_cfg_t CFG        = bw_pkg::BW_CFG_DEFAULT,
    parameter  int              LEVEL      = 4,
    parameter  int              CYCLES     = 2,
    parameter  bit              LOCAL_RANK = 1'b0,
    parameter  bit              RAW_CHILD  = 1'b1,
    localparam int              BANK       = int'(bw_pkg::BK_LPM_L0) + LEVEL,
    localparam int              DEPTH      = bw_pkg::bank_ram_rows(CFG, BANK),
    localparam int              AW         = $clog2(DEPTH),
    localparam int              STRIDE     = 8,
    localparam int              DATA_W     = (LEVEL == 0) ? 1 + bw_pkg::PTR_W : 320 + bw_pkg::PTR_W,
    localparam int              CODE_W     = bw_pkg::secded_w(DATA_W)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  bw_pkg::bw_init_t              init_i,
    input  logic                          op_go_i,
    input  logic                          op_we_i,
    input  logic             [    AW-1:0] op_addr_i,
    input  logic             [CODE_W-1:0] op_code_i,
    input  logic             [STRIDE-1:0] stride_i,
    output logic                          walk_o,
    output logic             [    AW-1:0] addr_o,
    output logic                          sbe_o,
    output logic                          dbe_o
);

  import bw_pkg::*;

  localparam int CHUNK = 32;
  localparam int CHUNKS = 8;
  localparam int CHUNK_AW = $clog2(CHUNK);
  localparam int CNT_W = 8;
  localparam int SYNDROME_W = secded_r(DATA_W);

  // Walk words of the split node: level 0 keeps the child pointer, a node
  // stage the child bitmap, its chunk counts and the child base.
  typedef struct packed {
    logic             child_v;
    logic [PTR_W-1:0] child;
  } root_walk_t;

  typedef struct packed {
    logic [CHUNKS*CHUNK-1:0]      ext_bmp;
    logic [CHUNKS-1:0][CNT_W-1:0] ext_cnt;
    logic [PTR_W-1:0]             child_base;
  } node_walk_t;

  // Cycles past the copies and the macro: read stages of the wrapper, then a
  // correction register after SECDED. With the rank add beside each group, a
  // read stage in each group's wrapper, then one after the mux across groups.
  localparam int READ_STAGES = LOCAL_RANK ? int'(CYCLES > 2) : (CYCLES > 4) ? 2 : CYCLES - 2;
  localparam bit CROSS_STAGE = LOCAL_RANK && CYCLES > 3;
  localparam bit ECC_STAGE = !LOCAL_RANK && CYCLES > 4;
  localparam int LAT = 1 + 1 + READ_STAGES + int'(CROSS_STAGE) + int'(ECC_STAGE);

  // Tile groups of the wrapper, by the rule of bw_sram_1rw
  localparam int KIND = sram_kind(DEPTH, CODE_W, 1);
  localparam int ROW_W = $clog2(sram_rows(KIND));
  localparam int TILES = sram_tiles(KIND, DEPTH);
  localparam int TILE_GROUP_W = ($clog2(TILES) + 1) / 2;
  localparam int GROUP_TILES = 1 << TILE_GROUP_W;
  localparam int GROUPS = TILES / GROUP_TILES;
  localparam int MACRO_W = sram_bits(KIND);
  localparam int MACRO_COLS = (CODE_W + MACRO_W - 1) / MACRO_W;
  localparam int GROUP_AW = AW - ROW_W - TILE_GROUP_W;
  localparam bit LOCAL_OK = LEVEL > 0 && CYCLES <= 4 && GROUPS > 1 && GROUPS * GROUP_TILES == TILES;

  // Population count as a tree of pairwise sums
  function automatic logic [CHUNK_AW:0] ones(input logic [CHUNK-1:0] bits);
    logic [CHUNK-1:0][CHUNK_AW:0] sum;
    for (int i = 0; i < CHUNK; i++) begin
      sum[i] = (CHUNK_AW + 1)'(bits[i]);
    end
    for (int span = 1; span < CHUNK; span = 2 * span) begin
      for (int i = 0; i < CHUNK; i = i + 2 * span) begin
        sum[i] = sum[i] + sum[i+span];
      end
    end
    return sum[0];
  endfunction

  // Hamming positions of the walk word, as bw_secded_enc numbers them
  function automatic int position(input int bit_index);
    int p;
    p = 2;
    for (int n = 0; n <= bit_index; n++) begin
      p++;
      if ((p & (p - 1)) == 0) p++;
    end
    return p;
  endfunction

  function automatic logic [DATA_W-1:0] check_cover(input int check);
    logic [DATA_W-1:0] mask;
    for (int i = 0; i < DATA_W; i++) begin
      mask[i] = 1'((position(i) >> check) & 1);
    end
    return mask;
  endfunction

  function automatic logic [CHUNKS*CHUNK-1:0][SYNDROME_W-1:0] ext_syndromes();
    logic [CHUNKS*CHUNK-1:0][SYNDROME_W-1:0] table_out;
    for (int v = 0; v < CHUNKS * CHUNK; v++) begin
      table_out[v] = SYNDROME_W'(position(DATA_W - CHUNKS * CHUNK + v));
    end
    return table_out;
  endfunction

  // ===========================================================================
  // Input registers
  // ===========================================================================

  bw_init_t              init_q;
  logic                  op_go_q;
  logic                  op_we_q;
  logic     [    AW-1:0] op_addr_q;
  logic     [CODE_W-1:0] op_code_q;
  logic     [STRIDE-1:0] stride_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q  <= '0;
      op_go_q <= 1'b0;
    end else begin
      init_q  <= init_i;
      op_go_q <= op_go_i;
    end
  end

  always_ff @(posedge clk) begin
    op_we_q   <= op_we_i;
    op_addr_q <= op_addr_i;
    op_code_q <= op_code_i;
    stride_q  <= stride_i;
  end

  // ===========================================================================
  // Key selects, registered beside the read
  // ===========================================================================

  logic [CHUNKS*CHUNK-1:0] ext_pos_dec;
  logic [      CHUNKS-1:0] ext_chunk_dec;
  logic [       CHUNK-1:0] ext_below_dec;

  always_ff @(posedge clk) begin
    ext_pos_dec   <= (CHUNKS * CHUNK)'(1) << stride_q;
    ext_chunk_dec <= CHUNKS'(1) << stride_q[STRIDE-1:CHUNK_AW];
    ext_below_dec <= bw_lpm_pkg::below_mask(stride_q[CHUNK_AW-1:0]);
  end

  // ===========================================================================
  // Read flags
  // ===========================================================================

  logic           access;
  logic [LAT-1:0] rd_line;
  logic           rd_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_line <= '0;
    end else begin
      rd_line[0] <= access && !(op_go_q && op_we_q) && !init_q.active;
      for (int s = 1; s < LAT; s++) begin
        rd_line[s] <= rd_line[s-1];
      end
    end
  end

  assign rd_valid = rd_line[LAT-1];

  // ===========================================================================
  // SECDED of the walk word
  // ===========================================================================

  logic [CODE_W-1:0] rcode;
  logic [DATA_W-1:0] dec_word;
  logic              dec_sbe;
  logic              dec_dbe;
  logic [DATA_W-1:0] word;
  logic              sbe;
  logic              dbe;

  bw_secded_dec #(
      .K(DATA_W)
  ) u_dec (
      .code(rcode),
      .data(dec_word),
      .sbe (dec_sbe),
      .dbe (dec_dbe)
  );

  if (ECC_STAGE) begin : g_ecc_stage
    always_ff @(posedge clk) begin
      word <= dec_word;
      sbe  <= dec_sbe;
      dbe  <= dec_dbe;
    end
  end else begin : g_ecc_direct
    assign word = dec_word;
    assign sbe  = dec_sbe;
    assign dbe  = dec_dbe;
  end

  // ===========================================================================
  // Decode
  // ===========================================================================

  logic          walk_next;
  logic [AW-1:0] next_addr;

  if (LEVEL == 0) begin : g_root
    root_walk_t root;

    assign root      = root_walk_t'(word);
    assign walk_next = rd_valid && !dbe && root.child_v;
    assign next_addr = root.child[AW-1:0];
  end else if (!LOCAL_RANK) begin : g_node
    node_walk_t             node;
    logic                   child;
    logic       [CHUNK-1:0] ext_bits;
    logic       [   AW-1:0] ext_base;

    assign node = node_walk_t'(word);
    assign child = |(node.ext_bmp & ext_pos_dec);
    assign walk_next = rd_valid && !dbe && child;
    assign ext_bits = bw_lpm_pkg::chunk_of(node.ext_bmp, ext_chunk_dec) & ext_below_dec;
    assign ext_base = node.child_base[AW-1:0] + AW'(bw_lpm_pkg::count_of(
        node.ext_cnt, ext_chunk_dec
    ));
    assign next_addr = ext_base + AW'(ones(ext_bits));
  end

  // ===========================================================================
  // Walk array, next address into one copy per tile group
  // ===========================================================================

  assign access = op_go_q || walk_next;

  if (!LOCAL_RANK) begin : g_wrapper
    bw_sram_1rw #(
        .DEPTH      (DEPTH),
        .WIDTH      (CODE_W),
        .COLS       (1),
        .BD_ID      (BANK),
        .ADDR_STAGES(1),
        .READ_STAGES(READ_STAGES)
    ) u_sram (
        .clk      (clk),
        .rst_n    (rst_n),
        .en       (access),
        .we       (op_go_q && op_we_q),
        .addr     (op_go_q ? op_addr_q : next_addr),
        .wdata    (op_code_q),
        .rdata    (rcode),
        .clear    (init_q.active),
        .clear_row(init_q.row)
    );
  end else if (LOCAL_OK) begin : g_local
    // =========================================================================
    // Rank add beside each tile group
    // =========================================================================

    // A geometry of one group has no group field in the address, so this
    // block is built only where it applies and g_bad_local reports the rest.

    // Software keeps the children of a node inside one macro tile, so the
    // tile and its group come from child_base alone and the rank add only
    // forms the row. Each group registers the masked chunk, the chunk count
    // and the base, and adds them in the cycle that drives its macros.
    node_walk_t                          node;
    logic                                child;
    logic       [ CHUNK-1:0]             rank_bits;
    logic       [ CNT_W-1:0]             rank_count;
    logic       [    AW-1:0]             rank_base;
    logic       [    AW-1:0]             group_addr  [       GROUPS];
    logic       [GROUPS-1:0]             group_go;
    logic       [GROUPS-1:0][CODE_W-1:0] group_rcode;
    logic       [GROUPS-1:0]             group_sel   [READ_STAGES+1];
    logic       [CODE_W-1:0]             cross_code;
    logic       [   LAT-1:0]             stop_line;

    assign node = node_walk_t'(word);

    if (RAW_CHILD) begin : g_raw_child
      // The child bit is taken from the raw bitmap and flipped where the
      // syndrome names it, so that it skips the correction of the whole
      // word. The syndrome of bit v is looked up a cycle ahead with the key
      // selects.
      localparam int EXT_LOW = DATA_W - CHUNKS * CHUNK;
      localparam logic [CHUNKS*CHUNK-1:0][SYNDROME_W-1:0] EXT_SYNDROME = ext_syndromes();

      logic [SYNDROME_W-1:0] ext_syndrome_dec;
      logic [SYNDROME_W-1:0] syndrome;
      logic                  parity_error;
      logic                  child_raw;

      always_ff @(posedge clk) begin
        ext_syndrome_dec <= EXT_SYNDROME[stride_q];
      end

      for (genvar j = 0; j < SYNDROME_W; j++) begin : g_syndrome
        localparam logic [DATA_W-1:0] COVER = check_cover(j);

        assign syndrome[j] = rcode[DATA_W+j] ^ (^(rcode[DATA_W-1:0] & COVER));
      end

      assign parity_error = ^rcode;
      assign child_raw    = |(rcode[EXT_LOW+:CHUNKS*CHUNK] & ext_pos_dec);
      assign child        = child_raw ^ (parity_error && syndrome == ext_syndrome_dec);
    end else begin : g_corrected_child
      // corrected word, as bw_lpm_stage takes it
      assign child = |(node.ext_bmp & ext_pos_dec);
    end

    // The uncorrectable flag stops the walk one level late, so that it stays
    // off the group enables. The level after a bad word is still read at the
    // address decoded from it, and its own decode ends the walk.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stop_line <= '0;
      end else begin
        stop_line[0] <= walk_next && !op_go_q && dbe;
        for (int s = 1; s < LAT; s++) begin
          stop_line[s] <= stop_line[s-1];
        end
      end
    end

    assign walk_next = rd_valid && child && !stop_line[LAT-1];
    assign rank_bits = op_go_q ? '0 : bw_lpm_pkg::chunk_of(
        node.ext_bmp, ext_chunk_dec
    ) & ext_below_dec;
    assign rank_count = op_go_q ? '0 : bw_lpm_pkg::count_of(node.ext_cnt, ext_chunk_dec);
    assign rank_base = op_go_q ? op_addr_q : node.child_base[AW-1:0];

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      logic                    go_q;
      logic                    we_q;
      logic [       CHUNK-1:0] bits_q;
      logic [       CNT_W-1:0] count_q;
      logic [       ROW_W-1:0] row_q;
      logic [TILE_GROUP_W-1:0] tile_q;
      logic [      CODE_W-1:0] code_q;
      logic [       ROW_W-1:0] row;

      (* keep *)
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          go_q <= 1'b0;
        end else begin
          go_q <= access && rank_base[AW-1-:GROUP_AW] == GROUP_AW'(g);
        end
      end

      (* keep *)
      always_ff @(posedge clk) begin
        we_q    <= op_go_q && op_we_q;
        bits_q  <= rank_bits;
        count_q <= rank_count;
        row_q   <= rank_base[ROW_W-1:0];
        tile_q  <= rank_base[ROW_W+:TILE_GROUP_W];
        code_q  <= op_code_q;
      end

      assign row           = row_q + ROW_W'(count_q) + ROW_W'(ones(bits_q));
      assign group_go[g]   = go_q;
      assign group_addr[g] = {GROUP_AW'(g), tile_q, row};

      bw_sram_1rw #(
          .DEPTH      (GROUP_TILES << ROW_W),
          .WIDTH      (CODE_W),
          .COLS       (1),
          .BD_ID      (BANK),
          .ADDR_STAGES(0),
          .READ_STAGES(READ_STAGES)
      ) u_sram (
          .clk      (clk),
          .rst_n    (rst_n),
          .en       (go_q),
          .we       (we_q),
          .addr     ({tile_q, row}),
          .wdata    (code_q),
          .rdata    (group_rcode[g]),
          .clear    (init_q.active),
          .clear_row(init_q.row)
      );
    end

    // Group read flags along the read stages of the wrappers
    assign group_sel[0] = group_go;

    for (genvar s = 0; s < READ_STAGES; s++) begin : g_sel_stage
      always_ff @(posedge clk) begin
        if (|group_sel[s]) begin
          group_sel[s+1] <= group_sel[s];
        end
      end
    end

    // Mux across groups, one copy of the group read flags per macro column
    for (genvar c = 0; c < MACRO_COLS; c++) begin : g_cross_col
      localparam int LOW = c * MACRO_W;
      localparam int BITS = (CODE_W - LOW < MACRO_W) ? CODE_W - LOW : MACRO_W;

      logic [GROUPS-1:0] group_rd_q;
      logic [  BITS-1:0] picked;

      (* keep *)
      always_ff @(posedge clk) begin
        if (|group_sel[READ_STAGES]) begin
          group_rd_q <= group_sel[READ_STAGES];
        end
      end

      always_comb begin
        picked = '0;
        for (int g = 0; g < GROUPS; g++) begin
          if (group_rd_q[g]) begin
            picked = picked | group_rcode[g][LOW+:BITS];
          end
        end
      end

      assign cross_code[LOW+:BITS] = picked;
    end

    // Read stage after the mux across groups
    if (CROSS_STAGE) begin : g_cross_stage
      logic [CODE_W-1:0] cross_code_q;

      always_ff @(posedge clk) begin
        if (rd_line[LAT-2]) begin
          cross_code_q <= cross_code;
        end
      end

      assign rcode = cross_code_q;
    end else begin : g_cross_direct
      assign rcode = cross_code;
    end

    // The next address of the loop's output register
    always_comb begin
      next_addr = '0;
      for (int g = 0; g < GROUPS; g++) begin
        if (group_go[g]) begin
          next_addr = next_addr | group_addr[g];
        end
      end
    end
  end

  // ===========================================================================
  // Output registers
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_o <= 1'b0;
      sbe_o  <= 1'b0;
      dbe_o  <= 1'b0;
    end else begin
      walk_o <= walk_next;
      sbe_o  <= rd_valid && sbe;
      dbe_o  <= rd_valid && dbe;
    end
  end

  always_ff @(posedge clk) begin
    addr_o <= next_addr;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  if (DATA_W != ((LEVEL == 0) ? $bits(root_walk_t) : $bits(node_walk_t))) begin : g_bad_width
    $error("bw_lpm_pnr_walk: walk word of %0d bits", DATA_W);
  end

  if (CYCLES < 2 || CYCLES > 5) begin : g_bad_cycles
    $error("bw_lpm_pnr_walk: %0d cycles a level, only 2 to 5 are built", CYCLES);
  end

  if (!RAW_CHILD && !LOCAL_RANK) begin : g_bad_child
    $error("bw_lpm_pnr_walk: only the local rank add has a choice of child bit");
  end

  if (LOCAL_RANK && !LOCAL_OK) begin : g_bad_local
    $error("bw_lpm_pnr_walk: the local rank add needs a node level, groups and 2 to 4 cycles");
  end

  // Elaboration report for syn/bank_floorplan.py
`ifdef BW_SRAM_REPORT
  $info("bw_lpm_pnr_walk bank %0d rows %0d data %0d cols 1 wrappers %0d", BANK, DEPTH, DATA_W,
        LOCAL_RANK ? GROUPS : 1);
`endif

endmodule
