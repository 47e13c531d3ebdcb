// =============================================================================
// bw_lpm_stage.sv : one tree-bitmap node stage of the LPM walk
// =============================================================================

module bw_lpm_stage #(
    parameter  int  STAGE    = 1,
    parameter  int  DEPTH    = 2048,
    parameter  type mop_t    = bw_pkg::bw_mop_t,
    parameter  type rd_ret_t = bw_pkg::bw_rd_ret_t,
    localparam int  AW       = $clog2(DEPTH)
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

    // access cycle
    input bw_pkg::bw_slot_t                     slot_i,
    input logic                                 walk_i,
    input logic             [           AW-1:0] addr_i,
    input logic                                 ipv6_i,
    input logic             [            127:0] dst_i,
    input logic                                 best_v_i,
    input logic             [bw_pkg::PTR_W-1:0] best_i,
    input bw_pkg::bw_err_t                      err_i,

    // decode cycle
    output bw_pkg::bw_slot_t                     slot_o,
    output logic                                 walk_o,
    output logic             [bw_pkg::PTR_W-1:0] addr_o,
    output logic                                 ipv6_o,
    output logic             [            127:0] dst_o,
    output logic                                 best_v_o,
    output logic             [bw_pkg::PTR_W-1:0] best_o,
    output bw_pkg::bw_err_t                      err_o
);

  import bw_pkg::*;

  localparam int STRIDE = 8;
  localparam int CHUNK = 32;
  localparam int CHUNKS = 8;
  localparam int CHUNK_AW = $clog2(CHUNK);
  localparam int V4_STAGES = 3;
  localparam int NODE_W = $bits(bw_lpm_node_t);
  localparam logic [BANK_W-1:0] BANK = bk_lpm_node(STAGE);
  localparam bit LAST_V4 = (STAGE >= V4_STAGES);
  localparam bit LAST_V6 = (STAGE >= LPM_STAGES);
  localparam int LAT = tbl_lat(int'(BANK), DEPTH, NODE_W, 1);
  localparam bw_stages_t ST = tbl_stages(int'(BANK), DEPTH, NODE_W, 1);
  localparam int LEVEL_LAT = lpm_level_lat(int'(BANK), DEPTH, NODE_W);

  localparam int INT_W = CHUNKS * CHUNK - 1;
  localparam int CNT_W = 8;
  localparam int OFFSET_W = CNT_W + 1;

  function automatic logic [CHUNK-1:0] below_mask(input logic [CHUNK_AW-1:0] offset);
    return ~({CHUNK{1'b1}} << offset);
  endfunction

  function automatic logic [CHUNK_AW:0] ones(input logic [CHUNK-1:0] bits);
    logic [CHUNK_AW:0] count;
    count = '0;
    for (int i = 0; i < CHUNK; i++) begin
      count = count + (CHUNK_AW + 1)'(bits[i]);
    end
    return count;
  endfunction

  function automatic logic [CHUNK-1:0] chunk_of(input logic [CHUNKS*CHUNK-1:0] bits,
                                                input logic [CHUNKS-1:0] select);
    logic [CHUNK-1:0] chunk;
    chunk = '0;
    for (int c = 0; c < CHUNKS; c++) begin
      chunk = chunk | (bits[c*CHUNK+:CHUNK] & {CHUNK{select[c]}});
    end
    return chunk;
  endfunction

  function automatic logic [CNT_W-1:0] count_of(input logic [CHUNKS-1:0][CNT_W-1:0] counts,
                                                input logic [CHUNKS-1:0] select);
    logic [CNT_W-1:0] count;
    count = '0;
    for (int c = 0; c < CHUNKS; c++) begin
      count = count | (counts[c] & {CNT_W{select[c]}});
    end
    return count;
  endfunction

  // ===========================================================================
  // Node bank
  // ===========================================================================

  logic                   mnt_go;
  logic [0:0][NODE_W-1:0] rdata;
  logic [0:0]             rd_sbe;
  logic [0:0]             rd_dbe;
  logic                   unused_sbe;

  assign mnt_go     = slot_i.maint && slot_i.mask[BANK];
  assign unused_sbe = rd_sbe[0];

  bw_tbl_bank #(
      .BANK    (int'(BANK)),
      .DEPTH   (DEPTH),
      .DATA_W  (NODE_W),
      .mop_t   (mop_t),
      .rd_ret_t(rd_ret_t)
  ) u_bank (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_i    (init_i),
      .mop_i     (mop_i),
      .mnt_go_i  (mnt_go),
      .lk_en_i   (walk_i),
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
  // Walk state to the decode cycle
  // ===========================================================================

  typedef struct packed {
    bw_slot_t slot;
    logic     walk;
    logic     best_v;
    bw_err_t  err;
  } ctrl_t;

  typedef struct packed {
    logic             ipv6;
    logic [127:0]     dst;
    logic [PTR_W-1:0] best;
  } carry_t;

  ctrl_t  ctrl_line [LEVEL_LAT];
  carry_t carry_in;
  carry_t carry_pre;

  // slot and key beside the bank read, up to the decode cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < LEVEL_LAT; i++) begin
        ctrl_line[i] <= '0;
      end
    end else begin
      ctrl_line[0] <= '{slot: slot_i, walk: walk_i, best_v: best_v_i, err: err_i};
      for (int i = 1; i < LEVEL_LAT; i++) begin
        ctrl_line[i] <= ctrl_line[i-1];
      end
    end
  end

  assign carry_in = '{ipv6: ipv6_i, dst: dst_i, best: best_i};

  bw_delay #(
      .data_t(carry_t),
      .CYCLES(LEVEL_LAT - 1)
  ) u_carry (
      .clk (clk),
      .din (carry_in),
      .dout(carry_pre)
  );

  // ===========================================================================
  // Decode cycle registers
  // ===========================================================================

  bw_slot_t                 slot_dec;
  logic                     walk_dec;
  logic                     dbe_dec;
  logic                     best_v_dec;
  bw_err_t                  err_dec;
  logic                     ipv6_dec;
  logic         [    127:0] dst_dec;
  logic         [PTR_W-1:0] best_dec;
  bw_lpm_node_t             node_dec;

  assign slot_dec   = ctrl_line[LEVEL_LAT-1].slot;
  assign walk_dec   = ctrl_line[LEVEL_LAT-1].walk;
  assign best_v_dec = ctrl_line[LEVEL_LAT-1].best_v;
  assign err_dec    = ctrl_line[LEVEL_LAT-1].err;

  always_ff @(posedge clk) begin
    ipv6_dec <= carry_pre.ipv6;
    dst_dec  <= carry_pre.dst;
    best_dec <= carry_pre.best;
  end

  // A bank with a correction stage holds the word in that register, which
  // serves as the node register of the decode cycle.
  if (ST.ecc) begin : g_node_corrected
    assign dbe_dec  = rd_dbe[0];
    assign node_dec = bw_lpm_node_t'(rdata[0]);
  end else begin : g_node_register
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dbe_dec <= 1'b0;
      end else begin
        dbe_dec <= rd_dbe[0];
      end
    end

    always_ff @(posedge clk) begin
      node_dec <= bw_lpm_node_t'(rdata[0]);
    end
  end

  // ===========================================================================
  // Key selects, cycle before the decode
  // ===========================================================================

  // The selects depend on the key only, so they are decoded a cycle ahead and
  // registered beside the node word. The decode cycle then starts from the
  // node bits and these one-hot selects and masks.
  logic [      STRIDE-1:0] stride_pre;
  logic [      STRIDE-1:0] prefix_index  [STRIDE];
  logic [       INT_W-1:0] cand_pos;
  logic [      CHUNKS-1:0] cand_chunk    [STRIDE];
  logic [       CHUNK-1:0] cand_below    [STRIDE];
  logic [CHUNKS*CHUNK-1:0] ext_pos;
  logic [      CHUNKS-1:0] ext_chunk;
  logic [       CHUNK-1:0] ext_below;

  logic [       INT_W-1:0] cand_pos_dec;
  logic [      CHUNKS-1:0] cand_chunk_dec[STRIDE];
  logic [       CHUNK-1:0] cand_below_dec[STRIDE];
  logic [CHUNKS*CHUNK-1:0] ext_pos_dec;
  logic [      CHUNKS-1:0] ext_chunk_dec;
  logic [       CHUNK-1:0] ext_below_dec;

  assign stride_pre = carry_pre.dst[127-STRIDE*STAGE-:STRIDE];

  // Prefix candidates, one per relative length
  always_comb begin
    for (int l = 0; l < STRIDE; l++) begin
      prefix_index[l] = STRIDE'((1 << l) - 1) + STRIDE'(int'(stride_pre) >> (STRIDE - l));
    end
  end

  // Candidate position, chunk and below-mask
  always_comb begin
    cand_pos = '0;
    for (int l = 0; l < STRIDE; l++) begin
      cand_pos[prefix_index[l]] = 1'b1;
      cand_chunk[l]             = CHUNKS'(1) << prefix_index[l][STRIDE-1:CHUNK_AW];
      cand_below[l]             = below_mask(prefix_index[l][CHUNK_AW-1:0]);
    end
  end

  // Child position, chunk and below-mask
  assign ext_pos   = (CHUNKS * CHUNK)'(1) << stride_pre;
  assign ext_chunk = CHUNKS'(1) << stride_pre[STRIDE-1:CHUNK_AW];
  assign ext_below = below_mask(stride_pre[CHUNK_AW-1:0]);

  always_ff @(posedge clk) begin
    cand_pos_dec   <= cand_pos;
    cand_chunk_dec <= cand_chunk;
    cand_below_dec <= cand_below;
    ext_pos_dec    <= ext_pos;
    ext_chunk_dec  <= ext_chunk;
    ext_below_dec  <= ext_below;
  end

  // ===========================================================================
  // Decode
  // ===========================================================================

  logic                    node_ok;
  logic [CHUNKS*CHUNK-1:0] int_bits;
  logic [      STRIDE-1:0] len_hit;
  logic [      STRIDE-1:0] len_last;
  logic [       CHUNK-1:0] len_bits      [STRIDE];
  logic [       CNT_W-1:0] len_count     [STRIDE];
  logic [      CHUNK_AW:0] len_ones      [STRIDE];
  logic [    OFFSET_W-1:0] len_offset    [STRIDE];
  logic                    prefix_hit;
  logic [    OFFSET_W-1:0] prefix_offset;
  logic [       PTR_W-1:0] prefix_res;
  logic [       CHUNK-1:0] ext_bits;
  logic [       PTR_W-1:0] ext_base;
  logic                    child;

  assign node_ok  = walk_dec && !dbe_dec;
  assign int_bits = {1'b0, node_dec.int_bmp};

  // Every candidate is counted at once, and the longest hit only selects its
  // offset, so the popcount is off the select path.
  for (genvar l = 0; l < STRIDE; l++) begin : g_len
    localparam int FIRST = (1 << l) - 1;
    localparam int SPAN = 1 << l;
    localparam logic [STRIDE-1:0] LONGER = ~STRIDE'((2 << l) - 1);

    assign len_hit[l]    = |(node_dec.int_bmp[FIRST+:SPAN] & cand_pos_dec[FIRST+:SPAN]);
    assign len_last[l]   = len_hit[l] && !(|(len_hit & LONGER));
    assign len_bits[l]   = chunk_of(int_bits, cand_chunk_dec[l]) & cand_below_dec[l];
    assign len_count[l]  = count_of(node_dec.int_cnt, cand_chunk_dec[l]);
    assign len_ones[l]   = ones(len_bits[l]);
    assign len_offset[l] = OFFSET_W'(len_count[l]) + OFFSET_W'(len_ones[l]);
  end

  // Longest prefix on the node
  always_comb begin
    prefix_offset = '0;
    for (int l = 0; l < STRIDE; l++) begin
      prefix_offset = prefix_offset | (len_offset[l] & {OFFSET_W{len_last[l]}});
    end
  end

  assign prefix_hit = |len_hit;
  assign prefix_res = node_dec.res_base + PTR_W'(prefix_offset);

  // Child for this stride value
  assign child      = |(node_dec.ext_bmp & ext_pos_dec);
  assign ext_bits   = chunk_of(node_dec.ext_bmp, ext_chunk_dec) & ext_below_dec;
  assign ext_base   = node_dec.child_base + PTR_W'(count_of(node_dec.ext_cnt, ext_chunk_dec));

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign slot_o     = slot_dec;
  assign ipv6_o     = ipv6_dec;
  assign dst_o      = dst_dec;
  assign walk_o     = node_ok && child && (ipv6_dec ? !LAST_V6 : !LAST_V4);
  assign addr_o     = ext_base + PTR_W'(ones(ext_bits));
  assign best_v_o   = best_v_dec || (node_ok && prefix_hit);
  assign best_o     = (node_ok && prefix_hit) ? prefix_res : best_dec;

  always_comb begin
    err_o = err_dec;
    if (walk_dec && dbe_dec) begin
      err_o.dbe  = 1'b1;
      err_o.bank = BANK;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  property p_walk_on_header;
    @(posedge clk) disable iff (!rst_n) walk_i |-> slot_i.hdr;
  endproperty
  a_walk_on_header :
  assert property (p_walk_on_header);

  property p_best_on_header;
    @(posedge clk) disable iff (!rst_n) best_v_i |-> slot_i.hdr;
  endproperty
  a_best_on_header :
  assert property (p_best_on_header);

  // the walk ends at the first uncorrectable word
  property p_walk_clean;
    @(posedge clk) disable iff (!rst_n) walk_dec |-> !err_dec.dbe;
  endproperty
  a_walk_clean :
  assert property (p_walk_clean);

  // a word with an error belongs to the slot beside it
  logic mnt_rd;
  logic walk_rd;

  assign mnt_rd  = ctrl_line[LAT-1].slot.maint && ctrl_line[LAT-1].slot.mask[BANK];
  assign walk_rd = ctrl_line[LAT-1].walk;

  property p_read_aligned;
    @(posedge clk) disable iff (!rst_n) (rd_sbe[0] || rd_dbe[0]) |-> (walk_rd || mnt_rd);
  endproperty
  a_read_aligned :
  assert property (p_read_aligned);

  property p_v4_depth;
    @(posedge clk) disable iff (!rst_n) (walk_o && !ipv6_dec) |-> (STAGE < V4_STAGES);
  endproperty
  a_v4_depth :
  assert property (p_v4_depth);
`endif

endmodule
