// =============================================================================
// bw_acl_bucket.sv : leaf rule compare and priority select
// =============================================================================

module bw_acl_bucket #(
    parameter bw_pkg::bw_cfg_t CFG        = bw_pkg::BW_CFG_DEFAULT,
    parameter type             walk_out_t = bw_pkg::bw_walk_out_t,
    parameter type             acl_out_t  = bw_pkg::bw_acl_out_t,
    parameter type             mop_t      = bw_pkg::bw_mop_t,
    parameter type             rd_ret_t   = bw_pkg::bw_rd_ret_t
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  bw_pkg::bw_init_t                        init_i,
    input  mop_t                                    mop_i,
    output logic                [bw_pkg::BANKS-1:0] done_o,
    output rd_ret_t                                 rd_ret_o,
    output bw_pkg::bw_ecc_evt_t                     ecc_evt_o,
    input  bw_pkg::bw_slot_t                        slot_i,
    input  walk_out_t                               walk_i,
    output acl_out_t                                acl_o
);

  import bw_pkg::*;

  localparam int LEAF_AW = CFG.acl_leaf_aw;
  localparam int RULE_BITS = $bits(bw_acl_rule_t);
  localparam int LEAF_LAT = tbl_lat(int'(bk_acl_leaf(0)), 2 ** LEAF_AW, RULE_BITS, 1);

  // rule read, compares, three select rounds into the output register
  localparam int BUCKET_CYCLES = LEAF_LAT + 5;

  localparam int RET_W = $bits(rd_ret_t);
  localparam int RET_PARTS = 3;
  localparam int RET_PART_W = (RET_W + RET_PARTS - 1) / RET_PARTS;

  // ===========================================================================
  // Priority
  // ===========================================================================

  // lower slot wins a tie
  function automatic bw_acl_cand_t pick(input bw_acl_cand_t low, input bw_acl_cand_t high);
    if (high.match && (!low.match || (high.rule < low.rule))) begin
      return high;
    end
    return low;
  endfunction

  // ===========================================================================
  // Leaf banks
  // ===========================================================================

  logic                                   leaf_rd;
  logic    [ACL_SLOTS-1:0][RULE_BITS-1:0] rule_data;
  logic    [ACL_SLOTS-1:0]                rule_sbe;
  logic    [ACL_SLOTS-1:0]                rule_dbe;
  logic    [ACL_SLOTS-1:0]                bank_done;
  rd_ret_t [ACL_SLOTS-1:0]                bank_ret;
  logic    [ACL_SLOTS-1:0]                bank_err_sbe;
  logic    [ACL_SLOTS-1:0]                bank_err_dbe;
  logic    [ACL_SLOTS-1:0][   ADDR_W-1:0] bank_err_addr;

  assign leaf_rd = slot_i.hdr && walk_i.leaf_v && !init_i.active;

  for (genvar j = 0; j < ACL_SLOTS; j++) begin : g_bank
    bw_tbl_bank #(
        .BANK    (int'(bk_acl_leaf(j))),
        .DEPTH   (2 ** LEAF_AW),
        .DATA_W  (RULE_BITS),
        .COLS    (1),
        .mop_t   (mop_t),
        .rd_ret_t(rd_ret_t)
    ) u_bank (
        .clk       (clk),
        .rst_n     (rst_n),
        .init_i    (init_i),
        .mop_i     (mop_i),
        .mnt_go_i  (slot_i.maint && slot_i.mask[bk_acl_leaf(j)]),
        .lk_en_i   (leaf_rd),
        .lk_addr_i (walk_i.leaf[LEAF_AW-1:0]),
        .rdata_o   (rule_data[j]),
        .sbe_o     (rule_sbe[j]),
        .dbe_o     (rule_dbe[j]),
        .done_o    (bank_done[j]),
        .rd_ret_o  (bank_ret[j]),
        .err_sbe_o (bank_err_sbe[j]),
        .err_dbe_o (bank_err_dbe[j]),
        .err_addr_o(bank_err_addr[j])
    );
  end

  // ===========================================================================
  // Rule read with ECC
  // ===========================================================================

  typedef struct packed {
    logic    hdr;
    logic    rd;
    bw_err_t err;
  } leaf_side_t;

  leaf_side_t [LEAF_LAT-1:0] leaf_side;
  logic                      hdr_r;
  logic                      leaf_rd_r;
  bw_err_t                   err_r;
  bw_err_t                   leaf_err;

  // lookup state beside the leaf bank access
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leaf_side <= '0;
    end else begin
      leaf_side[0].hdr <= slot_i.hdr;
      leaf_side[0].rd  <= leaf_rd;
      leaf_side[0].err <= slot_i.hdr ? walk_i.err : '0;
      for (int i = 1; i < LEAF_LAT; i++) begin
        leaf_side[i] <= leaf_side[i-1];
      end
    end
  end

  assign hdr_r     = leaf_side[LEAF_LAT-1].hdr;
  assign leaf_rd_r = leaf_side[LEAF_LAT-1].rd;
  assign err_r     = leaf_side[LEAF_LAT-1].err;

  // Walk banks are numbered below the leaf banks, so a walk error stands.
  always_comb begin
    leaf_err = err_r;
    if (!err_r.dbe) begin
      for (int j = ACL_SLOTS - 1; j >= 0; j--) begin
        if (leaf_rd_r && rule_dbe[j]) begin
          leaf_err.dbe  = 1'b1;
          leaf_err.bank = bk_acl_leaf(j);
        end
      end
    end
  end

  logic        hdr_c;
  bw_err_t     err_c;
  bw_acl_key_t key_c;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_c <= 1'b0;
      err_c <= '0;
    end else begin
      hdr_c <= hdr_r;
      err_c <= leaf_err;
    end
  end

  // The key line is a module of its own, so that the eight compares take
  // the key from one register outside the unit's own logic.
  bw_acl_bucket_key #(
      .CFG(CFG)
  ) u_key (
      .clk  (clk),
      .key_i(walk_i.key),
      .key_o(key_c)
  );

  // ===========================================================================
  // Field compare
  // ===========================================================================

  logic                         hdr_f;
  bw_err_t                      err_f;
  bw_acl_cand_t [ACL_SLOTS-1:0] slot_cand;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_f <= 1'b0;
      err_f <= '0;
    end else begin
      hdr_f <= hdr_c;
      err_f <= err_c;
    end
  end

  for (genvar j = 0; j < ACL_SLOTS; j++) begin : g_slot
    bw_acl_match u_match (
        .clk   (clk),
        .rst_n (rst_n),
        .rd_i  (leaf_rd_r),
        .dbe_i (rule_dbe[j]),
        .rule_i(rule_data[j]),
        .key_i (key_c),
        .cand_o(slot_cand[j])
    );
  end

  // ===========================================================================
  // First round
  // ===========================================================================

  logic                           hdr_1;
  bw_err_t                        err_1;
  bw_acl_cand_t [ACL_SLOTS/2-1:0] cand_1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_1 <= 1'b0;
      err_1 <= '0;
    end else begin
      hdr_1 <= hdr_f;
      err_1 <= err_f;
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < ACL_SLOTS / 2; j++) begin
      cand_1[j] <= pick(slot_cand[2*j], slot_cand[2*j+1]);
    end
  end

  // ===========================================================================
  // Second round
  // ===========================================================================

  logic                           hdr_2;
  bw_err_t                        err_2;
  bw_acl_cand_t [ACL_SLOTS/4-1:0] cand_2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_2 <= 1'b0;
      err_2 <= '0;
    end else begin
      hdr_2 <= hdr_1;
      err_2 <= err_1;
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < ACL_SLOTS / 4; j++) begin
      cand_2[j] <= pick(cand_1[2*j], cand_1[2*j+1]);
    end
  end

  // ===========================================================================
  // Final round and output
  // ===========================================================================

  bw_acl_cand_t best;

  assign best = pick(cand_2[0], cand_2[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acl_o <= '0;
    end else begin
      acl_o <= '0;
      if (hdr_2) begin
        acl_o.err <= err_2;
        if (best.match) begin
          acl_o.hit    <= 1'b1;
          acl_o.rule   <= best.rule;
          acl_o.action <= best.action;
          acl_o.qos    <= best.qos;
          acl_o.nh     <= best.nh;
        end
      end
    end
  end

  // ===========================================================================
  // Maintenance and error events
  // ===========================================================================

  always_comb begin
    done_o = '0;
    for (int j = 0; j < ACL_SLOTS; j++) begin
      done_o[bk_acl_leaf(j)] = bank_done[j];
    end
  end

  // The returns are merged in RET_PARTS bit slices, each in a module of its
  // own, so that no layout of the unit takes every bank's full return.
  logic [           ACL_SLOTS-1:0][RET_PARTS*RET_PART_W-1:0]                 ret_source;
  logic [           RET_PARTS-1:0][           ACL_SLOTS-1:0][RET_PART_W-1:0] ret_slice;
  logic [RET_PARTS*RET_PART_W-1:0]                                           ret_merged;

  always_comb begin
    for (int j = 0; j < ACL_SLOTS; j++) begin
      ret_source[j] = (RET_PARTS * RET_PART_W)'(bank_ret[j]);
    end
    for (int p = 0; p < RET_PARTS; p++) begin
      for (int j = 0; j < ACL_SLOTS; j++) begin
        ret_slice[p][j] = ret_source[j][p*RET_PART_W+:RET_PART_W];
      end
    end
  end

  for (genvar p = 0; p < RET_PARTS; p++) begin : g_ret
    bw_acl_bucket_ret #(
        .rd_ret_t(rd_ret_t),
        .PARTS   (RET_PARTS)
    ) u_ret (
        .ret_i(ret_slice[p]),
        .ret_o(ret_merged[p*RET_PART_W+:RET_PART_W])
    );
  end

  assign rd_ret_o = ret_merged[RET_W-1:0];

  if (RET_PARTS * RET_PART_W > RET_W) begin : g_ret_pad
    logic unused_ret_pad;
    assign unused_ret_pad = ^ret_merged[RET_PARTS*RET_PART_W-1:RET_W];
  end

  bw_ecc_evt_t                 evt;
  logic        [ACL_SLOTS-1:0] evt_named;

  // uncorrectable banks first
  assign evt_named = (|bank_err_dbe) ? bank_err_dbe : bank_err_sbe;

  always_comb begin
    evt = '0;
    for (int j = ACL_SLOTS - 1; j >= 0; j--) begin
      evt.sbe[bk_acl_leaf(j)] = bank_err_sbe[j];
      evt.dbe[bk_acl_leaf(j)] = bank_err_dbe[j];
      if (evt_named[j]) begin
        evt.bank = bk_acl_leaf(j);
        evt.addr = bank_err_addr[j];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_evt_o <= '0;
    end else begin
      ecc_evt_o <= evt;
    end
  end

  // corrected silently, reported through the bank error events
  logic unused_sbe;
  assign unused_sbe = ^rule_sbe;

  logic unused_version;
  assign unused_version = slot_i.version;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The eight slot banks are read in one cycle, so their words must return in one cycle.
  initial begin
    for (int j = 0; j < ACL_SLOTS; j++) begin
      assert (tbl_lat(int'(bk_acl_leaf(j)), 2 ** LEAF_AW, RULE_BITS, 1) == LEAF_LAT)
      else $fatal(1, "bw_acl_bucket: leaf bank %0d has its own latency", j);
    end
    assert (BUCKET_CYCLES == lat_acl_bucket(CFG))
    else
      $fatal(
          1,
          "bw_acl_bucket: %0d cycles against lat_acl_bucket %0d",
          BUCKET_CYCLES,
          lat_acl_bucket(
              CFG
          )
      );
  end

  property p_slot_kind;
    @(posedge clk) disable iff (!rst_n) !(slot_i.hdr && slot_i.maint);
  endproperty
  a_slot_kind :
  assert property (p_slot_kind);

  property p_leaf_needs_header;
    @(posedge clk) disable iff (!rst_n) walk_i.leaf_v |-> slot_i.hdr;
  endproperty
  a_leaf_needs_header :
  assert property (p_leaf_needs_header);

  // the walk stops at an uncorrectable word, so it never names a leaf with one
  property p_walk_err_no_leaf;
    @(posedge clk) disable iff (!rst_n) walk_i.err.dbe |-> !walk_i.leaf_v;
  endproperty
  a_walk_err_no_leaf :
  assert property (p_walk_err_no_leaf);

  property p_header_delay;
    @(posedge clk) disable iff (!rst_n) ##(BUCKET_CYCLES-1) hdr_2 == $past(
        slot_i.hdr, BUCKET_CYCLES - 1
    );
  endproperty
  a_header_delay :
  assert property (p_header_delay);

  property p_hit_needs_header;
    @(posedge clk) disable iff (!rst_n) acl_o.hit |-> $past(
        hdr_2
    );
  endproperty
  a_hit_needs_header :
  assert property (p_hit_needs_header);
`endif

endmodule
