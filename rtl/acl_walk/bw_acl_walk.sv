// =============================================================================
// bw_acl_walk.sv : level-pipelined ACL decision graph
// =============================================================================

module bw_acl_walk #(
    parameter bw_pkg::bw_cfg_t CFG        = bw_pkg::BW_CFG_DEFAULT,
    parameter type             keys_t     = bw_pkg::bw_keys_t,
    parameter type             walk_out_t = bw_pkg::bw_walk_out_t,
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
    input  bw_pkg::bw_profile_t                     profile_i,
    input  keys_t                                   keys_i,
    output bw_pkg::bw_slot_t                        slot_o,
    output walk_out_t                               walk_o
);

  import bw_pkg::*;

  localparam int TABLE_AW = $clog2(CFG.acl_tables);
  localparam int ROOT_ROWS = 2 * CFG.acl_tables;
  localparam int PTR_BITS = $bits(bw_acl_ptr_t);

  localparam int ROOT_LAT = tbl_lat(int'(BK_ACL_ROOT), ROOT_ROWS, PTR_BITS, 1);

  // keys_i follows slot_i by the key build cycles and joins at level 0
  localparam int KEY_LAG = t_lookup(CFG) - t_key(CFG);
  localparam int KEY_WAIT = ROOT_LAT + 1 - KEY_LAG;

  // Root read and pointer register, then per level the node path or the
  // descriptor, row and hash path, whichever is longer, as in bw_acl_level,
  // then the output register.
  function automatic int walk_cycles();
    int cycles;
    int node_path;
    int hash_path;
    cycles = ROOT_LAT + 2;
    for (int k = 0; k < ACL_LEVELS; k++) begin
      node_path = tbl_lat(int'(bk_acl_node(k)), 2 ** CFG.acl_node_aw, $bits(bw_acl_node_t), 1) + 2;
      hash_path = tbl_lat(int'(bk_acl_desc(k)), 2 << CFG.acl_desc_aw, $bits(bw_acl_desc_t), 1) +
          tbl_lat(int'(bk_acl_hash(k)), 2 ** CFG.acl_hash_aw, $bits(bw_acl_hash_t), 1) + 2;
      cycles += (node_path > hash_path) ? node_path : hash_path;
    end
    return cycles;
  endfunction

  localparam int WALK_CYCLES = walk_cycles();
  localparam int BRANCH_LAT = lat_acl_branch(CFG);

  localparam int RET_W = $bits(rd_ret_t);
  localparam int RET_PARTS = 3;
  localparam int RET_PART_W = (RET_W + RET_PARTS - 1) / RET_PARTS;

  // ===========================================================================
  // Root bank
  // ===========================================================================

  // The root is read beside the parse result, before the exception check of
  // the key build is known, so a header on an ACL-enabled profile reads it
  // even if its lookup is later dropped. acl_valid joins at level 0 and
  // removes the pointer, the error and the bank events of such a header.
  logic                   root_rd;
  logic    [  TABLE_AW:0] root_row;
  logic    [PTR_BITS-1:0] root_data;
  logic                   root_sbe;
  logic                   root_dbe;
  logic                   root_done;
  rd_ret_t                root_ret;
  logic                   root_err_sbe;
  logic                   root_err_dbe;
  logic    [  ADDR_W-1:0] root_err_addr;

  assign root_rd  = slot_i.hdr && profile_i.acl_en && !init_i.active;
  assign root_row = {slot_i.version, profile_i.acl_table[TABLE_AW-1:0]};

  bw_tbl_bank #(
      .BANK    (int'(BK_ACL_ROOT)),
      .DEPTH   (ROOT_ROWS),
      .DATA_W  (PTR_BITS),
      .COLS    (1),
      .mop_t   (mop_t),
      .rd_ret_t(rd_ret_t)
  ) u_root_bank (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_i    (init_i),
      .mop_i     (mop_i),
      .mnt_go_i  (slot_i.maint && slot_i.mask[BK_ACL_ROOT]),
      .lk_en_i   (root_rd),
      .lk_addr_i (root_row),
      .rdata_o   (root_data),
      .sbe_o     (root_sbe),
      .dbe_o     (root_dbe),
      .done_o    (root_done),
      .rd_ret_o  (root_ret),
      .err_sbe_o (root_err_sbe),
      .err_dbe_o (root_err_dbe),
      .err_addr_o(root_err_addr)
  );

  // ===========================================================================
  // Root read with ECC
  // ===========================================================================

  typedef struct packed {
    bw_slot_t slot;
    logic     rd;
  } root_side_t;

  root_side_t [ROOT_LAT-1:0] root_side;
  bw_slot_t                  slot_r;
  logic                      root_rd_r;
  logic                      root_bad;

  // lookup state beside the root bank access
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_side <= '0;
    end else begin
      root_side[0].slot <= slot_i;
      root_side[0].rd   <= root_rd;
      for (int i = 1; i < ROOT_LAT; i++) begin
        root_side[i] <= root_side[i-1];
      end
    end
  end

  assign slot_r    = root_side[ROOT_LAT-1].slot;
  assign root_rd_r = root_side[ROOT_LAT-1].rd;

  assign root_bad  = root_rd_r && root_dbe;

  // ===========================================================================
  // Root pointer register
  // ===========================================================================

  // The corrected root word is registered before it addresses the level-0
  // node bank, so the root decoder and the node address are timed apart.
  bw_slot_t    root_slot_q;
  logic        root_rd_q;
  bw_err_t     root_err_q;
  bw_acl_ptr_t root_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_slot_q <= '0;
      root_rd_q   <= 1'b0;
      root_err_q  <= '0;
      root_ptr_q  <= '0;
    end else begin
      root_slot_q     <= slot_r;
      root_rd_q       <= root_rd_r;
      root_err_q.dbe  <= root_bad;
      root_err_q.bank <= root_bad ? BK_ACL_ROOT : '0;
      root_ptr_q      <= (root_rd_r && !root_bad) ? bw_acl_ptr_t'(root_data) : '0;
    end
  end

  // ===========================================================================
  // Key join
  // ===========================================================================

  logic        [KEY_WAIT:0] valid_line;
  logic                     acl_valid_j;
  bw_acl_key_t              key_j;
  bw_acl_ptr_t              root_ptr_j;
  bw_err_t                  root_err_j;

  assign valid_line[0] = keys_i.acl_valid;

  if (KEY_WAIT > 0) begin : g_valid_wait
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_line[KEY_WAIT:1] <= '0;
      end else begin
        for (int i = 1; i <= KEY_WAIT; i++) begin
          valid_line[i] <= valid_line[i-1];
        end
      end
    end
  end

  bw_delay #(
      .data_t(bw_acl_key_t),
      .CYCLES(KEY_WAIT)
  ) u_key_wait (
      .clk (clk),
      .din (keys_i.acl_key),
      .dout(key_j)
  );

  assign acl_valid_j = valid_line[KEY_WAIT];
  assign root_err_j  = acl_valid_j ? root_err_q : '0;

  // Only the valid bit is gated, so the level-0 node address still comes
  // straight from the pointer register.
  always_comb begin
    root_ptr_j       = root_ptr_q;
    root_ptr_j.valid = root_ptr_q.valid && acl_valid_j;
  end

  // ===========================================================================
  // Levels
  // ===========================================================================

  bw_slot_t    [  ACL_LEVELS:0]             level_slot;
  bw_acl_key_t [  ACL_LEVELS:0]             level_key;
  bw_err_t     [  ACL_LEVELS:0]             level_err;
  bw_acl_ptr_t [  ACL_LEVELS:0]             level_ptr;

  logic        [ACL_LEVELS-1:0]             node_done;
  logic        [ACL_LEVELS-1:0]             hash_done;
  logic        [ACL_LEVELS-1:0]             desc_done;
  rd_ret_t     [ACL_LEVELS-1:0]             level_ret;
  logic        [ACL_LEVELS-1:0]             node_err_sbe;
  logic        [ACL_LEVELS-1:0]             node_err_dbe;
  logic        [ACL_LEVELS-1:0][ADDR_W-1:0] node_err_addr;
  logic        [ACL_LEVELS-1:0]             hash_err_sbe;
  logic        [ACL_LEVELS-1:0]             hash_err_dbe;
  logic        [ACL_LEVELS-1:0][ADDR_W-1:0] hash_err_addr;
  logic        [ACL_LEVELS-1:0]             desc_err_sbe;
  logic        [ACL_LEVELS-1:0]             desc_err_dbe;
  logic        [ACL_LEVELS-1:0][ADDR_W-1:0] desc_err_addr;

  assign level_slot[0] = root_slot_q;
  assign level_key[0]  = key_j;
  assign level_err[0]  = root_err_j;
  assign level_ptr[0]  = root_ptr_j;

  for (genvar k = 0; k < ACL_LEVELS; k++) begin : g_level
    bw_acl_level #(
        .CFG     (CFG),
        .LEVEL   (k),
        .mop_t   (mop_t),
        .rd_ret_t(rd_ret_t)
    ) u_level (
        .clk            (clk),
        .rst_n          (rst_n),
        .init_i         (init_i),
        .mop_i          (mop_i),
        .node_done_o    (node_done[k]),
        .hash_done_o    (hash_done[k]),
        .desc_done_o    (desc_done[k]),
        .rd_ret_o       (level_ret[k]),
        .node_sbe_o     (node_err_sbe[k]),
        .node_dbe_o     (node_err_dbe[k]),
        .node_err_addr_o(node_err_addr[k]),
        .hash_sbe_o     (hash_err_sbe[k]),
        .hash_dbe_o     (hash_err_dbe[k]),
        .hash_err_addr_o(hash_err_addr[k]),
        .desc_sbe_o     (desc_err_sbe[k]),
        .desc_dbe_o     (desc_err_dbe[k]),
        .desc_err_addr_o(desc_err_addr[k]),
        .slot_i         (level_slot[k]),
        .key_i          (level_key[k]),
        .err_i          (level_err[k]),
        .ptr_i          (level_ptr[k]),
        .slot_o         (level_slot[k+1]),
        .key_o          (level_key[k+1]),
        .err_o          (level_err[k+1]),
        .ptr_o          (level_ptr[k+1])
    );
  end

  // ===========================================================================
  // Output
  // ===========================================================================

  bw_acl_ptr_t             last_ptr;
  logic                    last_hdr;
  logic                    leaf_v_q;
  bw_err_t                 err_q;
  logic        [PTR_W-3:0] leaf_q;
  bw_acl_key_t             key_q;

  // a node pointer that survives the last level is treated as no leaf
  assign last_ptr = level_ptr[ACL_LEVELS];
  assign last_hdr = level_slot[ACL_LEVELS].hdr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_o   <= '0;
      leaf_v_q <= 1'b0;
      err_q    <= '0;
    end else begin
      slot_o   <= level_slot[ACL_LEVELS];
      leaf_v_q <= last_hdr && last_ptr.valid && last_ptr.leaf;
      err_q    <= last_hdr ? level_err[ACL_LEVELS] : '0;
    end
  end

  always_ff @(posedge clk) begin
    leaf_q <= last_ptr.idx;
    key_q  <= level_key[ACL_LEVELS];
  end

  always_comb begin
    walk_o        = '0;
    walk_o.leaf_v = leaf_v_q;
    walk_o.leaf   = leaf_q;
    walk_o.key    = key_q;
    walk_o.err    = err_q;
  end

  // ===========================================================================
  // Maintenance and error events
  // ===========================================================================

  always_comb begin
    done_o              = '0;
    done_o[BK_ACL_ROOT] = root_done;
    for (int k = 0; k < ACL_LEVELS; k++) begin
      done_o[bk_acl_node(k)] = node_done[k];
      done_o[bk_acl_hash(k)] = hash_done[k];
      done_o[bk_acl_desc(k)] = desc_done[k];
    end
  end

  // The returns are merged in RET_PARTS bit slices, each in a module of its
  // own, so that no layout of the unit takes every bank's full return.
  logic [            ACL_LEVELS:0][RET_PARTS*RET_PART_W-1:0]                 ret_source;
  logic [           RET_PARTS-1:0][            ACL_LEVELS:0][RET_PART_W-1:0] ret_slice;
  logic [RET_PARTS*RET_PART_W-1:0]                                           ret_merged;

  always_comb begin
    ret_source[0] = (RET_PARTS * RET_PART_W)'(root_ret);
    for (int k = 0; k < ACL_LEVELS; k++) begin
      ret_source[k+1] = (RET_PARTS * RET_PART_W)'(level_ret[k]);
    end
    for (int p = 0; p < RET_PARTS; p++) begin
      for (int s = 0; s <= ACL_LEVELS; s++) begin
        ret_slice[p][s] = ret_source[s][p*RET_PART_W+:RET_PART_W];
      end
    end
  end

  for (genvar p = 0; p < RET_PARTS; p++) begin : g_ret
    bw_acl_walk_ret #(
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

  bw_ecc_evt_t                  evt;
  logic                         root_evt_kept;
  logic                         root_evt_sbe;
  logic                         root_evt_dbe;
  logic                         evt_any_dbe;
  logic                         root_named;
  logic        [ACL_LEVELS-1:0] node_named;
  logic        [ACL_LEVELS-1:0] hash_named;
  logic        [ACL_LEVELS-1:0] desc_named;

  // A root event arrives with the pointer register, so a lookup dropped at
  // the key join reports nothing. Maintenance reads always report.
  assign root_evt_kept = !root_rd_q || acl_valid_j;
  assign root_evt_sbe  = root_err_sbe && root_evt_kept;
  assign root_evt_dbe  = root_err_dbe && root_evt_kept;

  // uncorrectable banks first
  assign evt_any_dbe   = root_evt_dbe || (|node_err_dbe) || (|hash_err_dbe) || (|desc_err_dbe);
  assign root_named    = evt_any_dbe ? root_evt_dbe : root_evt_sbe;
  assign node_named    = evt_any_dbe ? node_err_dbe : node_err_sbe;
  assign hash_named    = evt_any_dbe ? hash_err_dbe : hash_err_sbe;
  assign desc_named    = evt_any_dbe ? desc_err_dbe : desc_err_sbe;

  // root, node, hash, then descriptor banks is ascending bank order
  always_comb begin
    evt                  = '0;
    evt.sbe[BK_ACL_ROOT] = root_evt_sbe;
    evt.dbe[BK_ACL_ROOT] = root_evt_dbe;
    for (int k = 0; k < ACL_LEVELS; k++) begin
      evt.sbe[bk_acl_node(k)] = node_err_sbe[k];
      evt.dbe[bk_acl_node(k)] = node_err_dbe[k];
      evt.sbe[bk_acl_hash(k)] = hash_err_sbe[k];
      evt.dbe[bk_acl_hash(k)] = hash_err_dbe[k];
      evt.sbe[bk_acl_desc(k)] = desc_err_sbe[k];
      evt.dbe[bk_acl_desc(k)] = desc_err_dbe[k];
    end
    for (int k = ACL_LEVELS - 1; k >= 0; k--) begin
      if (desc_named[k]) begin
        evt.bank = bk_acl_desc(k);
        evt.addr = desc_err_addr[k];
      end
    end
    for (int k = ACL_LEVELS - 1; k >= 0; k--) begin
      if (hash_named[k]) begin
        evt.bank = bk_acl_hash(k);
        evt.addr = hash_err_addr[k];
      end
    end
    for (int k = ACL_LEVELS - 1; k >= 0; k--) begin
      if (node_named[k]) begin
        evt.bank = bk_acl_node(k);
        evt.addr = node_err_addr[k];
      end
    end
    if (root_named) begin
      evt.bank = BK_ACL_ROOT;
      evt.addr = root_err_addr;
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
  logic unused_root_sbe;
  assign unused_root_sbe = root_sbe;

  // a hash flag and descriptor on the last pointer steer nothing
  logic unused_last;
  assign unused_last = ^{last_ptr.hash, last_ptr.desc};

  // the bundle carries the keys of every lookup
  logic unused_keys;
  assign unused_keys = ^keys_i;

  logic unused_profile;
  assign unused_profile = ^profile_i;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The ACL branch alone must fit the block limit at every build, so this
  // check holds in synthesis and layout too.
  if (BRANCH_LAT > LAT_BLOCK_LIMIT) begin : g_branch_limit
    $error(
        "bw_acl_walk: ACL branch of %0d cycles over the limit of %0d", BRANCH_LAT, LAT_BLOCK_LIMIT
    );
  end

`ifndef SYNTHESIS
  if (WALK_CYCLES != lat_acl_walk(CFG)) begin : g_cycles_check
    $error("bw_acl_walk: %0d cycles against lat_acl_walk %0d", WALK_CYCLES, lat_acl_walk(CFG));
  end

  if (KEY_WAIT < 0) begin : g_key_check
    $error("bw_acl_walk: keys arrive %0d cycles after the level-0 node read", -KEY_WAIT);
  end

  if (ROOT_ROWS != 2 ** (TABLE_AW + 1)) begin : g_table_check
    $error("bw_acl_walk: acl_tables %0d is not a power of two", CFG.acl_tables);
  end

  property p_slot_kind;
    @(posedge clk) disable iff (!rst_n) !(slot_i.hdr && slot_i.maint);
  endproperty
  a_slot_kind :
  assert property (p_slot_kind);

  property p_leaf_needs_header;
    @(posedge clk) disable iff (!rst_n) leaf_v_q |-> slot_o.hdr && !err_q.dbe;
  endproperty
  a_leaf_needs_header :
  assert property (p_leaf_needs_header);

  property p_root_on_table;
    @(posedge clk) disable iff (!rst_n) root_rd |-> int'(profile_i.acl_table) < CFG.acl_tables;
  endproperty
  a_root_on_table :
  assert property (p_root_on_table);

  // a lookup that joins at level 0 must have read its root
  property p_valid_read_root;
    @(posedge clk) disable iff (!rst_n) acl_valid_j |-> root_rd_q && root_slot_q.hdr;
  endproperty
  a_valid_read_root :
  assert property (p_valid_read_root);
`endif

endmodule
