// =============================================================================
// bw_lpm_stage_prefix.sv : prefix array and best match of one trie stage
// =============================================================================

module bw_lpm_stage_prefix #(
    parameter  int  STAGE       = 1,
    parameter  bit  IPV6        = 1'b0,
    parameter  int  DEPTH       = 2048,
    parameter  int  WALK_CYCLES = 2,
    parameter  int  LAG         = 0,
    parameter  type mop_t       = bw_pkg::bw_mop_t,
    parameter  type rd_ret_t    = bw_pkg::bw_rd_ret_t,
    localparam int  AW          = $clog2(DEPTH),
    localparam int  LK_W        = AW + bw_lpm_pkg::CNT_W + bw_lpm_pkg::CHUNK
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  bw_pkg::bw_init_t                      init_i,
    input  mop_t                                  mop_i,
    output logic                                  done_o,
    output rd_ret_t                               rd_ret_o,
    output logic                                  err_sbe_o,
    output logic                                  err_dbe_o,
    output logic             [bw_pkg::ADDR_W-1:0] err_addr_o,

    // access cycle of the stage
    input logic                          mnt_go_i,
    input logic                          rd_i,
    input logic [              LK_W-1:0] addr_i,    // {rank bits, rank count, row}
    input logic [bw_lpm_pkg::STRIDE-1:0] stride_i,
    input logic [ bw_lpm_pkg::TAG_W-1:0] tag_i,

    // best match, LAG cycles after the access
    input logic                                    best_v_i,
    input logic            [    bw_pkg::PTR_W-1:0] best_i,
    input bw_pkg::bw_err_t                         err_i,
    input logic            [bw_lpm_pkg::TAG_W-1:0] best_tag_i,

    // merge cycle, LAG cycles after the walk decode
    output logic                                    best_v_o,
    output logic            [    bw_pkg::PTR_W-1:0] best_o,
    output bw_pkg::bw_err_t                         err_o,
    output logic            [bw_lpm_pkg::TAG_W-1:0] best_tag_o
);

  import bw_pkg::*;
  import bw_lpm_pkg::*;

  localparam logic [BANK_W-1:0] BANK = bk_lpm_pfx(STAGE, IPV6);
  localparam int PREFIX_W = $bits(bw_lpm_pfx_t);
  localparam int LAT = tbl_lat(int'(BANK), DEPTH, PREFIX_W, 1);
  localparam bw_stages_t ST = tbl_stages(int'(BANK), DEPTH, PREFIX_W, 1);
  localparam int CYCLES = lpm_pfx_lat(int'(BANK), DEPTH, PREFIX_W);
  localparam int HOLD = WALK_CYCLES + LAG - CYCLES;

  // ===========================================================================
  // Prefix bank
  // ===========================================================================

  logic [0:0][PREFIX_W-1:0] rdata;
  logic [0:0]               rd_sbe;
  logic [0:0]               rd_dbe;
  logic                     unused_sbe;

  assign unused_sbe = rd_sbe[0];

  bw_tbl_bank #(
      .BANK       (int'(BANK)),
      .DEPTH      (DEPTH),
      .DATA_W     (PREFIX_W),
      .mop_t      (mop_t),
      .rd_ret_t   (rd_ret_t),
      .RANK_CNT_W (CNT_W),
      .RANK_BITS_W(CHUNK)
  ) u_bank (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_i    (init_i),
      .mop_i     (mop_i),
      .mnt_go_i  (mnt_go_i),
      .lk_en_i   (rd_i),
      .lk_addr_i (addr_i),
      .rdata_o   (rdata),
      .sbe_o     (rd_sbe),
      .dbe_o     (rd_dbe),
      .done_o    (done_o),
      .rd_ret_o  (rd_ret_o),
      .err_sbe_o (err_sbe_o),
      .err_dbe_o (err_dbe_o),
      .err_addr_o(err_addr_o)
  );

  // ===========================================================================
  // Read to the decode cycle
  // ===========================================================================

  typedef struct packed {
    logic             rd;
    logic             mnt;
    logic [TAG_W-1:0] tag;
  } access_t;

  access_t              access_line[CYCLES];
  logic    [STRIDE-1:0] stride_pre;
  logic                 rd_dec;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < CYCLES; i++) begin
        access_line[i] <= '0;
      end
    end else begin
      access_line[0] <= '{rd: rd_i, mnt: mnt_go_i, tag: tag_i};
      for (int i = 1; i < CYCLES; i++) begin
        access_line[i] <= access_line[i-1];
      end
    end
  end

  bw_delay #(
      .data_t(logic [STRIDE-1:0]),
      .CYCLES(CYCLES - 1)
  ) u_stride (
      .clk (clk),
      .din (stride_i),
      .dout(stride_pre)
  );

  assign rd_dec = access_line[CYCLES-1].rd;

  // Word register, or the correction stage where the bank has one
  logic        dbe_dec;
  bw_lpm_pfx_t word_dec;

  if (ST.ecc) begin : g_word_corrected
    assign dbe_dec  = rd_dbe[0];
    assign word_dec = bw_lpm_pfx_t'(rdata[0]);
  end else begin : g_word_register
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dbe_dec <= 1'b0;
      end else begin
        dbe_dec <= rd_dbe[0];
      end
    end

    always_ff @(posedge clk) begin
      word_dec <= bw_lpm_pfx_t'(rdata[0]);
    end
  end

  // ===========================================================================
  // Candidate selects, cycle before the decode
  // ===========================================================================

  logic [STRIDE-1:0] prefix_index  [STRIDE];
  logic [ INT_W-1:0] cand_pos;
  logic [CHUNKS-1:0] cand_chunk    [STRIDE];
  logic [ CHUNK-1:0] cand_below    [STRIDE];
  logic [ INT_W-1:0] cand_pos_dec;
  logic [CHUNKS-1:0] cand_chunk_dec[STRIDE];
  logic [ CHUNK-1:0] cand_below_dec[STRIDE];

  // one candidate per relative length
  always_comb begin
    for (int l = 0; l < STRIDE; l++) begin
      prefix_index[l] = STRIDE'((1 << l) - 1) + STRIDE'(int'(stride_pre) >> (STRIDE - l));
    end
  end

  always_comb begin
    cand_pos = '0;
    for (int l = 0; l < STRIDE; l++) begin
      cand_pos[prefix_index[l]] = 1'b1;
      cand_chunk[l]             = CHUNKS'(1) << prefix_index[l][STRIDE-1:CHUNK_AW];
      cand_below[l]             = below_mask(prefix_index[l][CHUNK_AW-1:0]);
    end
  end

  always_ff @(posedge clk) begin
    cand_pos_dec   <= cand_pos;
    cand_chunk_dec <= cand_chunk;
    cand_below_dec <= cand_below;
  end

  // ===========================================================================
  // Decode
  // ===========================================================================

  logic [CHUNKS*CHUNK-1:0] int_bits;
  logic [      STRIDE-1:0] len_hit;
  logic [      STRIDE-1:0] len_last;
  logic [       CHUNK-1:0] len_bits  [STRIDE];
  logic [       CNT_W-1:0] len_count [STRIDE];
  logic [      CHUNK_AW:0] len_ones  [STRIDE];
  logic [    OFFSET_W-1:0] len_offset[STRIDE];
  logic [    OFFSET_W-1:0] offset;
  logic                    hit_dec;
  logic                    err_dec;
  logic [       PTR_W-1:0] res_dec;

  assign int_bits = {1'b0, word_dec.int_bmp};

  // Every candidate is counted at once, and the longest hit only selects its
  // offset, so the popcount is off the select path.
  for (genvar l = 0; l < STRIDE; l++) begin : g_len
    localparam int FIRST = (1 << l) - 1;
    localparam int SPAN = 1 << l;
    localparam logic [STRIDE-1:0] LONGER = ~STRIDE'((2 << l) - 1);

    assign len_hit[l]    = |(word_dec.int_bmp[FIRST+:SPAN] & cand_pos_dec[FIRST+:SPAN]);
    assign len_last[l]   = len_hit[l] && !(|(len_hit & LONGER));
    assign len_bits[l]   = chunk_of(int_bits, cand_chunk_dec[l]) & cand_below_dec[l];
    assign len_count[l]  = count_of(word_dec.int_cnt, cand_chunk_dec[l]);
    assign len_ones[l]   = ones(len_bits[l]);
    assign len_offset[l] = OFFSET_W'(len_count[l]) + OFFSET_W'(len_ones[l]);
  end

  // longest prefix of the node
  always_comb begin
    offset = '0;
    for (int l = 0; l < STRIDE; l++) begin
      offset = offset | (len_offset[l] & {OFFSET_W{len_last[l]}});
    end
  end

  assign hit_dec = rd_dec && !dbe_dec && (|len_hit);
  assign err_dec = rd_dec && dbe_dec;
  assign res_dec = word_dec.res_base + PTR_W'(offset);

  // ===========================================================================
  // Match to the merge cycle
  // ===========================================================================

  typedef struct packed {
    logic             rd;
    logic             hit;
    logic             dbe;
    logic [TAG_W-1:0] tag;
  } match_t;

  match_t             match_dec;
  match_t             match;
  logic   [PTR_W-1:0] match_res;

  assign match_dec = '{rd: rd_dec, hit: hit_dec, dbe: err_dec, tag: access_line[CYCLES-1].tag};

  if (HOLD == 0) begin : g_match_now
    assign match     = match_dec;
    assign match_res = res_dec;
  end else begin : g_match_hold
    match_t hold_line[HOLD];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int i = 0; i < HOLD; i++) begin
          hold_line[i] <= '0;
        end
      end else begin
        hold_line[0] <= match_dec;
        for (int i = 1; i < HOLD; i++) begin
          hold_line[i] <= hold_line[i-1];
        end
      end
    end

    bw_delay #(
        .data_t(logic [PTR_W-1:0]),
        .CYCLES(HOLD)
    ) u_hold_res (
        .clk (clk),
        .din (res_dec),
        .dout(match_res)
    );

    assign match = hold_line[HOLD-1];
  end

  // ===========================================================================
  // Best match of the shallower levels
  // ===========================================================================

  typedef struct packed {
    logic             best_v;
    bw_err_t          err;
    logic [TAG_W-1:0] tag;
  } best_ctrl_t;

  logic    [PTR_W-1:0] best_in;
  logic                best_v_in;
  bw_err_t             err_in;
  logic    [TAG_W-1:0] tag_in;

  // A stage without a walk array ends its walk at the access, so the best
  // match of the shallower levels merges as it arrives.
  if (WALK_CYCLES == 0) begin : g_best_now
    assign best_in   = best_i;
    assign best_v_in = best_v_i;
    assign err_in    = err_i;
    assign tag_in    = best_tag_i;
  end else begin : g_best_wait
    best_ctrl_t best_line[WALK_CYCLES];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int i = 0; i < WALK_CYCLES; i++) begin
          best_line[i] <= '0;
        end
      end else begin
        best_line[0] <= '{best_v: best_v_i, err: err_i, tag: best_tag_i};
        for (int i = 1; i < WALK_CYCLES; i++) begin
          best_line[i] <= best_line[i-1];
        end
      end
    end

    bw_delay #(
        .data_t(logic [PTR_W-1:0]),
        .CYCLES(WALK_CYCLES)
    ) u_best (
        .clk (clk),
        .din (best_i),
        .dout(best_in)
    );

    assign best_v_in = best_line[WALK_CYCLES-1].best_v;
    assign err_in    = best_line[WALK_CYCLES-1].err;
    assign tag_in    = best_line[WALK_CYCLES-1].tag;
  end

  // ===========================================================================
  // Merge
  // ===========================================================================

  assign best_v_o = best_v_in || match.hit;
  assign best_o   = match.hit ? match_res : best_in;

  // the shallowest uncorrectable prefix word names the bank
  always_comb begin
    err_o = err_in;
    if (match.dbe && !err_in.dbe) begin
      err_o.dbe  = 1'b1;
      err_o.bank = BANK;
    end
  end

  // ===========================================================================
  // Lookup tags
  // ===========================================================================

  // The tags only feed the assertions, so synthesis ties the output off and
  // drops the tag registers.
`ifndef SYNTHESIS
  assign best_tag_o = tag_in;
`else
  assign best_tag_o = '0;
`endif

  // ===========================================================================
  // Parameter checks
  // ===========================================================================

  if (HOLD < 0) begin : g_hold_check
    $error("bw_lpm_stage_prefix: stage %0d decodes %0d cycles after its merge", STAGE, -HOLD);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // a match merges into the best match of its own lookup
  property p_match_own_lookup;
    @(posedge clk) disable iff (!rst_n) match.rd |-> (match.tag == best_tag_o);
  endproperty
  a_match_own_lookup :
  assert property (p_match_own_lookup);

  // a word with an error belongs to the access beside it
  property p_read_aligned;
    @(posedge clk) disable iff (!rst_n) (rd_sbe[0] || rd_dbe[0]) |->
        (access_line[LAT-1].rd || access_line[LAT-1].mnt);
  endproperty
  a_read_aligned :
  assert property (p_read_aligned);

`endif

endmodule
