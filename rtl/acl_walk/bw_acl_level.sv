// =============================================================================
// bw_acl_level.sv : one ACL graph level with node, descriptor and hash banks
// =============================================================================

// ptr_i arrives combinationally in the node access cycle and ptr_o leaves
// combinationally PERIOD cycles later, because the child select of one level
// is the node address of the next. Every other input and output is a register.
module bw_acl_level #(
    parameter bw_pkg::bw_cfg_t CFG      = bw_pkg::BW_CFG_DEFAULT,
    parameter int              LEVEL    = 0,
    parameter type             mop_t    = bw_pkg::bw_mop_t,
    parameter type             rd_ret_t = bw_pkg::bw_rd_ret_t
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  bw_pkg::bw_init_t                         init_i,
    input  mop_t                                     mop_i,
    output logic                                     node_done_o,
    output logic                                     hash_done_o,
    output logic                                     desc_done_o,
    output rd_ret_t                                  rd_ret_o,
    output logic                                     node_sbe_o,
    output logic                                     node_dbe_o,
    output logic                [bw_pkg::ADDR_W-1:0] node_err_addr_o,
    output logic                                     hash_sbe_o,
    output logic                                     hash_dbe_o,
    output logic                [bw_pkg::ADDR_W-1:0] hash_err_addr_o,
    output logic                                     desc_sbe_o,
    output logic                                     desc_dbe_o,
    output logic                [bw_pkg::ADDR_W-1:0] desc_err_addr_o,
    input  bw_pkg::bw_slot_t                         slot_i,
    input  bw_pkg::bw_acl_key_t                      key_i,
    input  bw_pkg::bw_err_t                          err_i,
    input  bw_pkg::bw_acl_ptr_t                      ptr_i,
    output bw_pkg::bw_slot_t                         slot_o,
    output bw_pkg::bw_acl_key_t                      key_o,
    output bw_pkg::bw_err_t                          err_o,
    output bw_pkg::bw_acl_ptr_t                      ptr_o
);

  import bw_pkg::*;

  localparam int NODE_AW = CFG.acl_node_aw;
  localparam int HASH_AW = CFG.acl_hash_aw;
  localparam int DESC_AW = CFG.acl_desc_aw;
  localparam int NODE_BITS = $bits(bw_acl_node_t);
  localparam int ENTRY_BITS = $bits(bw_acl_hash_t);
  localparam int DESC_BITS = $bits(bw_acl_desc_t);
  localparam int DESC_ROWS = 2 << DESC_AW;
  localparam int VALUE_W = 128;
  localparam int CRC_W = 32;
  localparam logic [BANK_W-1:0] NODE_BANK = bk_acl_node(LEVEL);
  localparam logic [BANK_W-1:0] HASH_BANK = bk_acl_hash(LEVEL);
  localparam logic [BANK_W-1:0] DESC_BANK = bk_acl_desc(LEVEL);
  localparam int NODE_LAT = tbl_lat(int'(NODE_BANK), 2 ** NODE_AW, NODE_BITS, 1);
  localparam int HASH_LAT = tbl_lat(int'(HASH_BANK), 2 ** HASH_AW, ENTRY_BITS, 1);
  localparam int DESC_LAT = tbl_lat(int'(DESC_BANK), DESC_ROWS, DESC_BITS, 1);

  // The row is registered a cycle after the descriptor arrives, and the
  // entry a cycle after the hash read. The node path needs its word, the
  // predicate register and the child select.
  localparam int ROW_CYCLES = DESC_LAT + 1;
  localparam int HASH_PATH = ROW_CYCLES + HASH_LAT + 1;
  localparam int NODE_PATH = NODE_LAT + 2;
  localparam int PERIOD = (NODE_PATH > HASH_PATH) ? NODE_PATH : HASH_PATH;

  // cycles after the node access: hash access, then the delays that bring
  // the row and the predicates to their cycles
  localparam int HASH_AT = PERIOD - HASH_LAT - 1;
  localparam int PRED_WAIT = PERIOD - NODE_PATH;

  typedef logic [CRC_W-1:0][VALUE_W-1:0] data_matrix_t;

  // ===========================================================================
  // Key-field CRC
  // ===========================================================================

  // The CRC with a zero initial register is linear in the data, so each
  // output bit is the parity of a constant selection of value bits.
  function automatic data_matrix_t crc_data_matrix();
    data_matrix_t             matrix;
    logic         [CRC_W-1:0] column;
    for (int i = 0; i < VALUE_W; i++) begin
      column = crc32_bits(CRC_POLY_H0, '0, 512'(1) << i, VALUE_W);
      for (int j = 0; j < CRC_W; j++) begin
        matrix[j][i] = column[j];
      end
    end
    return matrix;
  endfunction

  localparam data_matrix_t CRC_DATA = crc_data_matrix();

  function automatic logic [CRC_W-1:0] crc_data(input logic [VALUE_W-1:0] value);
    logic [CRC_W-1:0] crc;
    for (int j = 0; j < CRC_W; j++) begin
      crc[j] = ^(value & CRC_DATA[j]);
    end
    return crc;
  endfunction

  // ===========================================================================
  // Field access
  // ===========================================================================

  // Each helper takes the whole key and reads one field of it.
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic logic field_valid(input bw_acl_key_t key, input logic [3:0] field);
    return (int'(field) < ACL_FIELDS) && key.v[field];
  endfunction

  // right-aligned, zero-extended
  function automatic logic [VALUE_W-1:0] field_value(input bw_acl_key_t key,
                                                     input logic [3:0] field);
    case (field)
      AF_SRC:      return key.src;
      AF_DST:      return key.dst;
      AF_SPORT:    return VALUE_W'(key.sport);
      AF_DPORT:    return VALUE_W'(key.dport);
      AF_PROTO:    return VALUE_W'(key.proto);
      AF_DSCP:     return VALUE_W'(key.dscp);
      AF_TCPFLAGS: return VALUE_W'(key.tcp_flags);
      AF_INPORT:   return VALUE_W'(key.inport);
      AF_FLAGS:    return VALUE_W'(key.flags);
      default:     return '0;
    endcase
  endfunction

  // left-aligned, so a prefix always starts at bit 127
  function automatic logic [VALUE_W-1:0] field_left(input bw_acl_key_t key,
                                                    input logic [3:0] field);
    case (field)
      AF_SRC:      return key.src;
      AF_DST:      return key.dst;
      AF_SPORT:    return {key.sport, 112'b0};
      AF_DPORT:    return {key.dport, 112'b0};
      AF_PROTO:    return {key.proto, 120'b0};
      AF_DSCP:     return {key.dscp, 122'b0};
      AF_TCPFLAGS: return {key.tcp_flags, 120'b0};
      AF_INPORT:   return {key.inport, 122'b0};
      AF_FLAGS:    return {key.flags, 126'b0};
      default:     return '0;
    endcase
  endfunction

  function automatic logic [VALUE_W-1:0] value_left(input logic [VALUE_W-1:0] value,
                                                    input logic [3:0] field);
    case (field)
      AF_SRC, AF_DST:        return value;
      AF_SPORT, AF_DPORT:    return {value[15:0], 112'b0};
      AF_PROTO, AF_TCPFLAGS: return {value[7:0], 120'b0};
      AF_DSCP, AF_INPORT:    return {value[5:0], 122'b0};
      AF_FLAGS:              return {value[1:0], 126'b0};
      default:               return '0;
    endcase
  endfunction

  function automatic logic field_narrow(input logic [3:0] field);
    return (int'(field) < ACL_FIELDS) && (field != AF_SRC) && (field != AF_DST);
  endfunction

  // ===========================================================================
  // Predicate
  // ===========================================================================

  // Bits below the field width are zero on both sides after left alignment,
  // so a prefix length past the width compares the whole field.
  function automatic logic pred_true(input bw_pred_t pred, input bw_acl_key_t key);
    logic [VALUE_W-1:0] diff;
    logic [VALUE_W-1:0] prefix_mask;
    logic [VALUE_W-1:0] right;
    logic [       15:0] narrow;
    logic               in_range;
    logic               result;
    diff        = field_left(key, pred.field) ^ value_left(pred.value, pred.field);
    right       = field_value(key, pred.field);
    narrow      = right[15:0];
    prefix_mask = (pred.arg >= 16'(VALUE_W)) ? '1 : ~({VALUE_W{1'b1}} >> pred.arg);
    in_range    = field_narrow(pred.field) && (pred.value[15:0] <= narrow) && (narrow <= pred.arg);
    case (pred.op)
      PRED_PREFIX: result = ((diff & prefix_mask) == '0);
      PRED_RANGE:  result = in_range;
      PRED_EXACT:  result = (diff == '0);
      default:     result = 1'b0;
    endcase
    return result && field_valid(key, pred.field);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic bw_err_t err_merge(input bw_err_t err, input logic dbe,
                                        input logic [BANK_W-1:0] bank);
    bw_err_t merged;
    merged = err;
    if (dbe && (!err.dbe || bank < err.bank)) begin
      merged.dbe  = 1'b1;
      merged.bank = bank;
    end
    return merged;
  endfunction

  // ===========================================================================
  // Node and descriptor banks
  // ===========================================================================

  logic                         node_rd;
  logic                         desc_rd;
  logic         [NODE_BITS-1:0] node_data;
  logic                         node_sbe;
  logic                         node_dbe;
  rd_ret_t                      node_ret;
  bw_acl_node_t                 node_word;
  logic         [DESC_BITS-1:0] desc_data;
  logic                         desc_sbe;
  logic                         desc_dbe;
  rd_ret_t                      desc_ret;
  bw_acl_desc_t                 desc_word;

  assign node_rd = slot_i.hdr && ptr_i.valid && !ptr_i.leaf && !init_i.active;
  assign desc_rd = node_rd && ptr_i.hash;

  bw_tbl_bank #(
      .BANK    (int'(NODE_BANK)),
      .DEPTH   (2 ** NODE_AW),
      .DATA_W  (NODE_BITS),
      .COLS    (1),
      .mop_t   (mop_t),
      .rd_ret_t(rd_ret_t)
  ) u_node_bank (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_i    (init_i),
      .mop_i     (mop_i),
      .mnt_go_i  (slot_i.maint && slot_i.mask[NODE_BANK]),
      .lk_en_i   (node_rd),
      .lk_addr_i (ptr_i.idx[NODE_AW-1:0]),
      .rdata_o   (node_data),
      .sbe_o     (node_sbe),
      .dbe_o     (node_dbe),
      .done_o    (node_done_o),
      .rd_ret_o  (node_ret),
      .err_sbe_o (node_sbe_o),
      .err_dbe_o (node_dbe_o),
      .err_addr_o(node_err_addr_o)
  );

  bw_tbl_bank #(
      .BANK    (int'(DESC_BANK)),
      .DEPTH   (DESC_ROWS),
      .DATA_W  (DESC_BITS),
      .COLS    (1),
      .mop_t   (mop_t),
      .rd_ret_t(rd_ret_t)
  ) u_desc_bank (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_i    (init_i),
      .mop_i     (mop_i),
      .mnt_go_i  (slot_i.maint && slot_i.mask[DESC_BANK]),
      .lk_en_i   (desc_rd),
      .lk_addr_i ({slot_i.version, ptr_i.desc[DESC_AW-1:0]}),
      .rdata_o   (desc_data),
      .sbe_o     (desc_sbe),
      .dbe_o     (desc_dbe),
      .done_o    (desc_done_o),
      .rd_ret_o  (desc_ret),
      .err_sbe_o (desc_sbe_o),
      .err_dbe_o (desc_dbe_o),
      .err_addr_o(desc_err_addr_o)
  );

  assign node_word = bw_acl_node_t'(node_data);
  assign desc_word = bw_acl_desc_t'(desc_data);

  // ===========================================================================
  // Lookup state beside the accesses
  // ===========================================================================

  // Stage j holds the lookup in cycle j + 1 after its node access. The
  // damage flags join in the stage after their word arrives.
  typedef struct packed {
    bw_slot_t           slot;
    bw_err_t            err;
    bw_acl_ptr_t        ptr;
    logic               walk;      // node read for a header
    logic               desc_rd;
    logic               hash_rd;
    logic [3:0]         field;
    logic [HASH_AW-1:0] row;
    logic               desc_bad;
    logic               node_bad;
  } side_t;

  side_t [ PERIOD-2:0] side;
  logic                desc_bad;
  logic                node_bad;
  logic                hash_ok;
  logic  [HASH_AW-1:0] row;

  assign desc_bad = side[DESC_LAT-1].desc_rd && desc_dbe;
  assign node_bad = side[NODE_LAT-1].walk && node_dbe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side <= '0;
    end else begin
      side[0].slot     <= slot_i;
      side[0].err      <= slot_i.hdr ? err_i : '0;
      side[0].ptr      <= slot_i.hdr ? ptr_i : '0;
      side[0].walk     <= node_rd;
      side[0].desc_rd  <= desc_rd;
      side[0].hash_rd  <= 1'b0;
      side[0].field    <= '0;
      side[0].row      <= '0;
      side[0].desc_bad <= 1'b0;
      side[0].node_bad <= 1'b0;
      for (int j = 1; j <= PERIOD - 2; j++) begin
        side[j] <= side[j-1];
      end
      side[DESC_LAT].hash_rd  <= hash_ok;
      side[DESC_LAT].field    <= desc_word.field;
      side[DESC_LAT].row      <= row;
      side[DESC_LAT].desc_bad <= desc_bad;
      side[NODE_LAT].node_bad <= node_bad;
    end
  end

  // ===========================================================================
  // Hash row
  // ===========================================================================

  // The key is known at the node access, so the CRC of every field is
  // registered there and the descriptor only selects one of them.
  logic [ACL_FIELDS-1:0][CRC_W-1:0] field_crc;
  logic [ACL_FIELDS-1:0]            field_v;

  always_ff @(posedge clk) begin
    for (int f = 0; f < ACL_FIELDS; f++) begin
      field_crc[f] <= crc_data(field_value(key_i, 4'(f)));
    end
  end

  bw_delay #(
      .data_t(logic [ACL_FIELDS-1:0]),
      .CYCLES(DESC_LAT)
  ) u_field_v (
      .clk (clk),
      .din (key_i.v),
      .dout(field_v)
  );

  logic [ACL_FIELDS-1:0][CRC_W-1:0] crc_late;
  logic [     CRC_W-1:0]            crc_desc;
  logic [     CRC_W-1:0]            mix_in;
  logic [     CRC_W-1:0]            mixed;
  logic [     CRC_W-1:0]            row_mask;
  logic                             field_known;

  if (DESC_LAT > 1) begin : g_crc_wait
    bw_delay #(
        .data_t(logic [ACL_FIELDS-1:0][CRC_W-1:0]),
        .CYCLES(DESC_LAT - 1)
    ) u_crc_wait (
        .clk (clk),
        .din (field_crc),
        .dout(crc_late)
    );
  end else begin : g_crc_direct
    assign crc_late = field_crc;
  end

  assign field_known = int'(desc_word.field) < ACL_FIELDS;
  assign crc_desc    = field_known ? crc_late[desc_word.field] : '0;
  assign mix_in      = crc_desc ^ desc_word.seed;

  bw_key_mix #(
      .FUNC (0),
      .OUT_W(CRC_W)
  ) u_mix (
      .crc_i (mix_in),
      .hash_o(mixed)
  );

  assign row_mask = ~({CRC_W{1'b1}} << desc_word.bits);
  assign row = desc_word.base[HASH_AW-1:0] + HASH_AW'(mixed & row_mask);
  assign hash_ok = side[DESC_LAT-1].desc_rd && !desc_dbe && field_known && field_v[desc_word.field];

  // ===========================================================================
  // Node word and predicates
  // ===========================================================================

  bw_acl_key_t  key_p;
  bw_acl_node_t node_p;
  logic         walk_p;

  bw_delay #(
      .data_t(bw_acl_key_t),
      .CYCLES(NODE_LAT + 1)
  ) u_node_key (
      .clk (clk),
      .din (key_i),
      .dout(key_p)
  );

  always_ff @(posedge clk) begin
    node_p <= node_word;
  end

  // a damaged node ends the walk, so its children are never followed
  assign walk_p = side[NODE_LAT].walk && !side[NODE_LAT].node_bad;

  typedef struct packed {
    logic [1:0]        kind;
    bw_acl_ptr_t [3:0] child;
    logic              pred0;
    logic              pred1;
  } node_out_t;

  node_out_t node_q;
  node_out_t node_s;

  always_ff @(posedge clk) begin
    node_q.kind  <= node_p.kind;
    node_q.child <= node_p.child;
    node_q.pred0 <= pred_true(node_p.pred0, key_p);
    node_q.pred1 <= pred_true(node_p.pred1, key_p);
  end

  bw_delay #(
      .data_t(node_out_t),
      .CYCLES(PRED_WAIT)
  ) u_node_wait (
      .clk (clk),
      .din (node_q),
      .dout(node_s)
  );

  // ===========================================================================
  // Hash bank
  // ===========================================================================

  side_t                         side_h;
  logic         [ENTRY_BITS-1:0] entry_data;
  logic                          entry_sbe;
  logic                          entry_dbe;
  rd_ret_t                       hash_ret;
  bw_acl_hash_t                  entry_word;

  assign side_h = side[HASH_AT-1];

  bw_tbl_bank #(
      .BANK    (int'(HASH_BANK)),
      .DEPTH   (2 ** HASH_AW),
      .DATA_W  (ENTRY_BITS),
      .COLS    (1),
      .mop_t   (mop_t),
      .rd_ret_t(rd_ret_t)
  ) u_hash_bank (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_i    (init_i),
      .mop_i     (mop_i),
      .mnt_go_i  (side_h.slot.maint && side_h.slot.mask[HASH_BANK]),
      .lk_en_i   (side_h.hash_rd),
      .lk_addr_i (side_h.row),
      .rdata_o   (entry_data),
      .sbe_o     (entry_sbe),
      .dbe_o     (entry_dbe),
      .done_o    (hash_done_o),
      .rd_ret_o  (hash_ret),
      .err_sbe_o (hash_sbe_o),
      .err_dbe_o (hash_dbe_o),
      .err_addr_o(hash_err_addr_o)
  );

  assign entry_word = bw_acl_hash_t'(entry_data);
  assign rd_ret_o   = node_ret | desc_ret | hash_ret;

  // ===========================================================================
  // Entry register
  // ===========================================================================

  side_t                      side_e;
  bw_acl_key_t                key_e;
  logic                       entry_bad;
  logic                       any_bad;

  bw_slot_t                   slot_s;
  bw_acl_key_t                key_s;
  bw_err_t                    err_s;
  bw_acl_ptr_t                ptr_s;
  logic                       walk_s;
  logic                       hash_s;
  logic                       hash_rd_s;
  logic         [VALUE_W-1:0] value_s;
  bw_acl_hash_t               entry_s;

  assign side_e    = side[PERIOD-2];
  assign entry_bad = side_e.hash_rd && entry_dbe;
  assign any_bad   = side_e.desc_bad || side_e.node_bad || entry_bad;

  bw_delay #(
      .data_t(bw_acl_key_t),
      .CYCLES(PERIOD - NODE_LAT - 2)
  ) u_entry_key (
      .clk (clk),
      .din (key_p),
      .dout(key_e)
  );

  // The lowest damaged bank is named, so the order of the merges is free.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_s    <= '0;
      err_s     <= '0;
      ptr_s     <= '0;
      walk_s    <= 1'b0;
      hash_s    <= 1'b0;
      hash_rd_s <= 1'b0;
    end else begin
      slot_s <= side_e.slot;
      err_s <= err_merge(
          err_merge(
              err_merge(side_e.err, side_e.node_bad, NODE_BANK), entry_bad, HASH_BANK
          ),
          side_e.desc_bad,
          DESC_BANK
      );
      ptr_s <= any_bad ? '0 : side_e.ptr;
      walk_s <= side_e.walk && !any_bad;
      hash_s <= side_e.desc_rd && !any_bad;
      hash_rd_s <= side_e.hash_rd && !any_bad;
    end
  end

  always_ff @(posedge clk) begin
    key_s   <= key_e;
    value_s <= field_value(key_e, side_e.field);
    entry_s <= entry_word;
  end

  // ===========================================================================
  // Entry compare and child select
  // ===========================================================================

  // The node kind decides the select. A hash node reached by a pointer
  // without a descriptor reads no entry and takes its miss child, and the
  // entry read for another kind is checked but not used.
  logic entry_hit;

  assign entry_hit = hash_rd_s && entry_s.valid && (entry_s.owner == PTR_W'(ptr_s.idx)) &&
                     (entry_s.value == value_s);

  always_comb begin
    ptr_o = ptr_s;
    if (walk_s) begin
      case (node_s.kind)
        NODE_BIN:  ptr_o = node_s.child[{1'b0, node_s.pred0}];
        NODE_QUAD: ptr_o = node_s.child[{node_s.pred0, node_s.pred1}];
        NODE_HASH: ptr_o = entry_hit ? entry_s.child : node_s.child[0];
        default:   ptr_o = '0;
      endcase
    end
  end

  assign slot_o = slot_s;
  assign key_o  = key_s;
  assign err_o  = err_s;

  // corrected silently, reported through the bank error events
  logic unused_sbe;
  assign unused_sbe = node_sbe ^ entry_sbe ^ desc_sbe;

  // The hash access and the entry register each take part of the state.
  logic unused_side;
  assign unused_side = ^{side_h, side_e};

  // base bits above the hash bank's rows
  logic unused_desc;
  assign unused_desc = ^desc_word.base[15:HASH_AW];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  if (HASH_AT < ROW_CYCLES) begin : g_row_check
    $error("bw_acl_level: hash read at %0d before its row at %0d", HASH_AT, ROW_CYCLES);
  end

  if (PERIOD != acl_level_cycles(CFG, LEVEL)) begin : g_period_check
    $error(
        "bw_acl_level: %0d cycles against acl_level_cycles %0d",
        PERIOD,
        acl_level_cycles(
            CFG, LEVEL
        )
    );
  end

  property p_slot_kind;
    @(posedge clk) disable iff (!rst_n) !(slot_i.hdr && slot_i.maint);
  endproperty
  a_slot_kind :
  assert property (p_slot_kind);

  // the upper bit of a narrow descriptor index is zero
  property p_desc_range;
    @(posedge clk) disable iff (!rst_n) desc_rd |-> (int'(ptr_i.desc) >> DESC_AW) == 0;
  endproperty
  a_desc_range :
  assert property (p_desc_range);

  property p_hash_needs_desc;
    @(posedge clk) disable iff (!rst_n)
      side_h.hash_rd |-> side_h.desc_rd && side_h.walk && side_h.slot.hdr && !side_h.desc_bad;
  endproperty
  a_hash_needs_desc :
  assert property (p_hash_needs_desc);

  property p_hit_on_hash_node;
    @(posedge clk) disable iff (!rst_n) walk_s && entry_hit |-> node_s.kind == NODE_HASH && hash_s;
  endproperty
  a_hit_on_hash_node :
  assert property (p_hit_on_hash_node);

  property p_hash_node_without_desc;
    @(posedge clk) disable iff (!rst_n)
      walk_s && !hash_s && node_s.kind == NODE_HASH |-> ptr_o == node_s.child[0];
  endproperty
  a_hash_node_without_desc :
  assert property (p_hash_node_without_desc);

  property p_node_needs_header;
    @(posedge clk) disable iff (!rst_n)
      walk_p |-> side[NODE_LAT].slot.hdr && !side[NODE_LAT].err.dbe;
  endproperty
  a_node_needs_header :
  assert property (p_node_needs_header);

  property p_walk_needs_header;
    @(posedge clk) disable iff (!rst_n) walk_s |-> slot_s.hdr && !err_s.dbe;
  endproperty
  a_walk_needs_header :
  assert property (p_walk_needs_header);

  property p_slot_delay;
    @(posedge clk) disable iff (!rst_n) ##PERIOD slot_o == $past(
        slot_i, PERIOD
    );
  endproperty
  a_slot_delay :
  assert property (p_slot_delay);

  property p_stop_on_dbe;
    @(posedge clk) disable iff (!rst_n) err_s.dbe |-> !ptr_s.valid && !walk_s;
  endproperty
  a_stop_on_dbe :
  assert property (p_stop_on_dbe);

  property p_desc_dbe_punts;
    @(posedge clk) disable iff (!rst_n) desc_bad |=> ##(PERIOD-DESC_LAT-1) err_s.dbe;
  endproperty
  a_desc_dbe_punts :
  assert property (p_desc_dbe_punts);
`endif

endmodule
