// =============================================================================
// bw_lpm_stage.sv : one tree-bitmap node stage of the LPM walk
// =============================================================================

module bw_lpm_stage #(
    parameter  int  STAGE    = 1,
    parameter  bit  IPV6     = 1'b0,
    parameter  bit  WALK     = 1'b1,                 // the stage has a walk array
    parameter  int  DEPTH    = 2048,
    parameter  int  LAG      = 0,
    parameter  type mop_t    = bw_pkg::bw_mop_t,
    parameter  type rd_ret_t = bw_pkg::bw_rd_ret_t,
    localparam int  AW       = $clog2(DEPTH)
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  bw_pkg::bw_init_t                      init_i,
    input  mop_t                                  mop_i,
    output logic                                  walk_done_o,
    output rd_ret_t                               walk_rd_ret_o,
    output logic                                  walk_err_sbe_o,
    output logic                                  walk_err_dbe_o,
    output logic             [bw_pkg::ADDR_W-1:0] walk_err_addr_o,
    output logic                                  prefix_done_o,
    output rd_ret_t                               prefix_rd_ret_o,
    output logic                                  prefix_err_sbe_o,
    output logic                                  prefix_err_dbe_o,
    output logic             [bw_pkg::ADDR_W-1:0] prefix_err_addr_o,

    // access cycle
    input bw_pkg::bw_slot_t                         slot_i,
    input logic                                     walk_i,
    input logic             [               AW-1:0] addr_i,
    input logic             [bw_lpm_pkg::CNT_W-1:0] rank_count_i,
    input logic             [bw_lpm_pkg::CHUNK-1:0] rank_bits_i,
    input logic                                     ipv6_i,
    input logic             [                127:0] dst_i,
    input bw_pkg::bw_err_t                          err_i,
    input logic             [bw_lpm_pkg::TAG_W-1:0] tag_i,

    // best match, LAG cycles after the access
    input logic                                    best_v_i,
    input logic            [    bw_pkg::PTR_W-1:0] best_i,
    input bw_pkg::bw_err_t                         best_err_i,
    input logic            [bw_lpm_pkg::TAG_W-1:0] best_tag_i,

    // decode cycle
    output bw_pkg::bw_slot_t                         slot_o,
    output logic                                     walk_o,
    output logic             [    bw_pkg::PTR_W-1:0] addr_o,
    output logic             [bw_lpm_pkg::CNT_W-1:0] rank_count_o,
    output logic             [bw_lpm_pkg::CHUNK-1:0] rank_bits_o,
    output logic                                     ipv6_o,
    output logic             [                127:0] dst_o,
    output bw_pkg::bw_err_t                          err_o,
    output logic             [bw_lpm_pkg::TAG_W-1:0] tag_o,

    // merge cycle, LAG cycles after the decode
    output logic                                    best_v_o,
    output logic            [    bw_pkg::PTR_W-1:0] best_o,
    output bw_pkg::bw_err_t                         best_err_o,
    output logic            [bw_lpm_pkg::TAG_W-1:0] best_tag_o
);

  import bw_pkg::*;
  import bw_lpm_pkg::*;

  localparam int NODE_W = $bits(bw_lpm_walk_t);
  localparam int PREFIX_W = $bits(bw_lpm_pfx_t);
  localparam int LK_W = AW + CNT_W + CHUNK;
  localparam logic [BANK_W-1:0] BANK = bk_lpm_node(STAGE, IPV6);
  localparam logic [BANK_W-1:0] PREFIX_BANK = bk_lpm_pfx(STAGE, IPV6);
  localparam logic [BANK_W-1:0] PREV_BANK = BANK_W'(lpm_walk_bank(STAGE - 1, IPV6));
  localparam int CYCLES = WALK ? tbl_lat(int'(BANK), DEPTH, NODE_W, 1) : 0;

  logic [LK_W-1:0] lookup;

  assign lookup = {rank_bits_i, rank_count_i, addr_i};

  // ===========================================================================
  // Prefix bank and best match
  // ===========================================================================

  logic prefix_go;

  assign prefix_go = slot_i.maint && slot_i.mask[PREFIX_BANK];

  bw_lpm_stage_prefix #(
      .STAGE      (STAGE),
      .IPV6       (IPV6),
      .DEPTH      (DEPTH),
      .WALK_CYCLES(CYCLES),
      .LAG        (LAG),
      .mop_t      (mop_t),
      .rd_ret_t   (rd_ret_t)
  ) u_prefix (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_i    (init_i),
      .mop_i     (mop_i),
      .done_o    (prefix_done_o),
      .rd_ret_o  (prefix_rd_ret_o),
      .err_sbe_o (prefix_err_sbe_o),
      .err_dbe_o (prefix_err_dbe_o),
      .err_addr_o(prefix_err_addr_o),
      .mnt_go_i  (prefix_go),
      .rd_i      (walk_i),
      .addr_i    (lookup),
      .stride_i  (dst_i[127-STRIDE*STAGE-:STRIDE]),
      .tag_i     (tag_i),
      .best_v_i  (best_v_i),
      .best_i    (best_i),
      .err_i     (best_err_i),
      .best_tag_i(best_tag_i),
      .best_v_o  (best_v_o),
      .best_o    (best_o),
      .err_o     (best_err_o),
      .best_tag_o(best_tag_o)
  );

  if (WALK) begin : g_walk
    // =========================================================================
    // Walk bank
    // =========================================================================

    logic                   mnt_go;
    logic [0:0][NODE_W-1:0] rdata;
    logic [0:0]             rd_sbe;
    logic [0:0]             rd_dbe;
    logic                   unused_sbe;

    assign mnt_go     = slot_i.maint && slot_i.mask[BANK];
    assign unused_sbe = rd_sbe[0];

    bw_tbl_bank #(
        .BANK       (int'(BANK)),
        .DEPTH      (DEPTH),
        .DATA_W     (NODE_W),
        .mop_t      (mop_t),
        .rd_ret_t   (rd_ret_t),
        .RANK_CNT_W (CNT_W),
        .RANK_BITS_W(CHUNK)
    ) u_bank (
        .clk       (clk),
        .rst_n     (rst_n),
        .init_i    (init_i),
        .mop_i     (mop_i),
        .mnt_go_i  (mnt_go),
        .lk_en_i   (walk_i),
        .lk_addr_i (lookup),
        .rdata_o   (rdata),
        .sbe_o     (rd_sbe),
        .dbe_o     (rd_dbe),
        .done_o    (walk_done_o),
        .rd_ret_o  (walk_rd_ret_o),
        .err_sbe_o (walk_err_sbe_o),
        .err_dbe_o (walk_err_dbe_o),
        .err_addr_o(walk_err_addr_o)
    );

    // =========================================================================
    // Walk state to the decode cycle
    // =========================================================================

    typedef struct packed {
      bw_slot_t         slot;
      logic             walk;
      bw_err_t          err;
      logic [TAG_W-1:0] tag;
    } ctrl_t;

    typedef struct packed {
      logic         ipv6;
      logic [127:0] dst;
    } carry_t;

    ctrl_t  ctrl_line [CYCLES];
    carry_t carry_in;
    carry_t carry_pre;

    // slot and key beside the bank read, up to the decode cycle
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int i = 0; i < CYCLES; i++) begin
          ctrl_line[i] <= '0;
        end
      end else begin
        ctrl_line[0] <= '{slot: slot_i, walk: walk_i, err: err_i, tag: tag_i};
        for (int i = 1; i < CYCLES; i++) begin
          ctrl_line[i] <= ctrl_line[i-1];
        end
      end
    end

    assign carry_in = '{ipv6: ipv6_i, dst: dst_i};

    bw_delay #(
        .data_t(carry_t),
        .CYCLES(CYCLES - 1)
    ) u_carry (
        .clk (clk),
        .din (carry_in),
        .dout(carry_pre)
    );

    // =========================================================================
    // Decode cycle
    // =========================================================================

    // The word is decoded in the cycle it leaves the bank, from the SECDED
    // decoder or the correction register, so that the next address reaches
    // the address stage of the next level in the same cycle. The child bit
    // comes from the corrected word.
    bw_slot_t             slot_dec;
    logic                 walk_dec;
    logic                 dbe_dec;
    bw_err_t              err_dec;
    logic                 ipv6_dec;
    logic         [127:0] dst_dec;
    bw_lpm_walk_t         node_dec;

    assign slot_dec = ctrl_line[CYCLES-1].slot;
    assign walk_dec = ctrl_line[CYCLES-1].walk;
    assign err_dec  = ctrl_line[CYCLES-1].err;
    assign dbe_dec  = rd_dbe[0];
    assign node_dec = bw_lpm_walk_t'(rdata[0]);

    always_ff @(posedge clk) begin
      ipv6_dec <= carry_pre.ipv6;
      dst_dec  <= carry_pre.dst;
    end

    // =========================================================================
    // Child selects, cycle before the decode
    // =========================================================================

    logic [      STRIDE-1:0] stride_pre;
    logic [CHUNKS*CHUNK-1:0] ext_pos;
    logic [      CHUNKS-1:0] ext_chunk;
    logic [       CHUNK-1:0] ext_below;
    logic [CHUNKS*CHUNK-1:0] ext_pos_dec;
    logic [      CHUNKS-1:0] ext_chunk_dec;
    logic [       CHUNK-1:0] ext_below_dec;

    assign stride_pre = carry_pre.dst[127-STRIDE*STAGE-:STRIDE];
    assign ext_pos    = (CHUNKS * CHUNK)'(1) << stride_pre;
    assign ext_chunk  = CHUNKS'(1) << stride_pre[STRIDE-1:CHUNK_AW];
    assign ext_below  = below_mask(stride_pre[CHUNK_AW-1:0]);

    always_ff @(posedge clk) begin
      ext_pos_dec   <= ext_pos;
      ext_chunk_dec <= ext_chunk;
      ext_below_dec <= ext_below;
    end

    // =========================================================================
    // Decode
    // =========================================================================

    // The bank adds the count and the set bits below v to the child row
    // inside its tile. The walk goes on past an uncorrectable word for one
    // level and stops at the next decode, which sees the error in err_dec.
    logic child;

    assign child        = |(node_dec.ext_bmp & ext_pos_dec);
    assign rank_bits_o  = chunk_of(node_dec.ext_bmp, ext_chunk_dec) & ext_below_dec;
    assign rank_count_o = count_of(node_dec.ext_cnt, ext_chunk_dec);

    // =========================================================================
    // Outputs
    // =========================================================================

    assign slot_o       = slot_dec;
    assign ipv6_o       = ipv6_dec;
    assign dst_o        = dst_dec;
    assign walk_o       = walk_dec && !err_dec.dbe && child;
    assign addr_o       = node_dec.child_base;

    // the shallowest uncorrectable walk word names the bank
    always_comb begin
      err_o = err_dec;
      if (walk_dec && dbe_dec && !err_dec.dbe) begin
        err_o.dbe  = 1'b1;
        err_o.bank = BANK;
      end
    end

    // The tag only feeds the assertions, so synthesis ties the output off
    // and drops the tag registers.
`ifndef SYNTHESIS
    assign tag_o = ctrl_line[CYCLES-1].tag;
`else
    assign tag_o = '0;
`endif

`ifndef SYNTHESIS
    // no walk leaves a stage whose incoming error is uncorrectable
    property p_walk_stops;
      @(posedge clk) disable iff (!rst_n) walk_o |-> !err_dec.dbe;
    endproperty
    a_walk_stops :
    assert property (p_walk_stops);

    // a word with an error belongs to the slot beside it
    logic mnt_rd;
    logic walk_rd;

    assign mnt_rd  = ctrl_line[CYCLES-1].slot.maint && ctrl_line[CYCLES-1].slot.mask[BANK];
    assign walk_rd = ctrl_line[CYCLES-1].walk;

    property p_read_aligned;
      @(posedge clk) disable iff (!rst_n) (rd_sbe[0] || rd_dbe[0]) |-> (walk_rd || mnt_rd);
    endproperty
    a_read_aligned :
    assert property (p_read_aligned);
`endif
  end else begin : g_prefix_only
    // =========================================================================
    // No walk array: the walk ends at the access of this stage
    // =========================================================================

    assign walk_done_o     = 1'b0;
    assign walk_rd_ret_o   = '0;
    assign walk_err_sbe_o  = 1'b0;
    assign walk_err_dbe_o  = 1'b0;
    assign walk_err_addr_o = '0;

    assign slot_o          = slot_i;
    assign walk_o          = 1'b0;
    assign addr_o          = '0;
    assign rank_count_o    = '0;
    assign rank_bits_o     = '0;
    assign ipv6_o          = ipv6_i;
    assign dst_o           = dst_i;
    assign err_o           = err_i;
    assign tag_o           = tag_i;
  end

  // ===========================================================================
  // Parameter checks
  // ===========================================================================

  if (WALK && lpm_tile_rows(DEPTH, NODE_W) != lpm_tile_rows(DEPTH, PREFIX_W)) begin : g_tile_check
    $error(
        "bw_lpm_stage: stage %0d walk tiles of %0d rows, prefix tiles of %0d rows",
        STAGE,
        lpm_tile_rows(
            DEPTH, NODE_W
        ),
        lpm_tile_rows(
            DEPTH, PREFIX_W
        )
    );
  end

  if (WALK != (STAGE < lpm_last_stage(IPV6))) begin : g_walk_check
    $error("bw_lpm_stage: stage %0d of family %0d has the wrong arrays", STAGE, IPV6);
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

  // every walk of the stage belongs to its family
  property p_walk_family;
    @(posedge clk) disable iff (!rst_n) walk_i |-> (ipv6_i == IPV6);
  endproperty
  a_walk_family :
  assert property (p_walk_family);

  // a walk reaches at most one level past an uncorrectable walk word
  property p_walk_one_past;
    @(posedge clk) disable iff (!rst_n) (walk_i && err_i.dbe) |-> (err_i.bank == PREV_BANK);
  endproperty
  a_walk_one_past :
  assert property (p_walk_one_past);

  // an IPv4 walk ends at stage V4_STAGES
  if (STAGE > V4_STAGES) begin : g_v6_only
    property p_v4_depth;
      @(posedge clk) disable iff (!rst_n) walk_i |-> ipv6_i;
    endproperty
    a_v4_depth :
    assert property (p_v4_depth);
  end
`endif

endmodule
