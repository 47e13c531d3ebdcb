// =============================================================================
// bw_acl_level.sv : one ACL graph level with node and hash banks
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
    output rd_ret_t                                  rd_ret_o,
    output logic                                     node_sbe_o,
    output logic                                     node_dbe_o,
    output logic                [bw_pkg::ADDR_W-1:0] node_err_addr_o,
    output logic                                     hash_sbe_o,
    output logic                                     hash_dbe_o,
    output logic                [bw_pkg::ADDR_W-1:0] hash_err_addr_o,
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
  localparam int NODE_BITS = $bits(bw_acl_node_t);
  localparam int ENTRY_BITS = $bits(bw_acl_hash_t);
  localparam int VALUE_W = 128;
  localparam int CRC_W = 32;
  localparam logic [BANK_W-1:0] NODE_BANK = bk_acl_node(LEVEL);
  localparam logic [BANK_W-1:0] HASH_BANK = bk_acl_hash(LEVEL);
  localparam int NODE_LAT = tbl_lat(int'(NODE_BANK), 2 ** NODE_AW, NODE_BITS, 1);
  localparam int HASH_LAT = tbl_lat(int'(HASH_BANK), 2 ** HASH_AW, ENTRY_BITS, 1);
  localparam int PERIOD = NODE_LAT + HASH_LAT + 2;

  typedef logic [CRC_W-1:0][VALUE_W-1:0] data_matrix_t;
  typedef logic [CRC_W-1:0][CRC_W-1:0] seed_matrix_t;

  // ===========================================================================
  // Hash matrices
  // ===========================================================================

  // The CRC is linear in the seed and the data, so each output bit is the
  // parity of a constant selection of seed bits and of data bits.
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

  function automatic seed_matrix_t crc_seed_matrix();
    seed_matrix_t             matrix;
    logic         [CRC_W-1:0] column;
    for (int i = 0; i < CRC_W; i++) begin
      column = crc32_bits(CRC_POLY_H0, CRC_W'(1) << i, '0, VALUE_W);
      for (int j = 0; j < CRC_W; j++) begin
        matrix[j][i] = column[j];
      end
    end
    return matrix;
  endfunction

  localparam data_matrix_t CRC_DATA = crc_data_matrix();
  localparam seed_matrix_t CRC_SEED = crc_seed_matrix();

  function automatic logic [CRC_W-1:0] crc_data(input logic [VALUE_W-1:0] value);
    logic [CRC_W-1:0] crc;
    for (int j = 0; j < CRC_W; j++) begin
      crc[j] = ^(value & CRC_DATA[j]);
    end
    return crc;
  endfunction

  function automatic logic [CRC_W-1:0] crc_seed(input logic [CRC_W-1:0] seed);
    logic [CRC_W-1:0] crc;
    for (int j = 0; j < CRC_W; j++) begin
      crc[j] = ^(seed & CRC_SEED[j]);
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
  // Node bank
  // ===========================================================================

  logic                         node_rd;
  logic         [NODE_BITS-1:0] node_data;
  logic                         node_sbe;
  logic                         node_dbe;
  rd_ret_t                      node_ret;
  bw_acl_node_t                 node_word;

  assign node_rd = slot_i.hdr && ptr_i.valid && !ptr_i.leaf && !init_i.active;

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

  assign node_word = bw_acl_node_t'(node_data);

  // ===========================================================================
  // Node read with ECC
  // ===========================================================================

  typedef struct packed {
    bw_slot_t    slot;
    bw_err_t     err;
    bw_acl_ptr_t ptr;
    logic        walk;
  } node_side_t;

  node_side_t  [NODE_LAT-1:0] node_side;
  bw_slot_t                   slot_n;
  bw_acl_key_t                key_n;
  bw_err_t                    err_n;
  bw_acl_ptr_t                ptr_n;
  logic                       walk_n;
  logic                       node_bad;

  // lookup state beside the node bank access
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_side <= '0;
    end else begin
      node_side[0].slot <= slot_i;
      node_side[0].err  <= slot_i.hdr ? err_i : '0;
      node_side[0].ptr  <= slot_i.hdr ? ptr_i : '0;
      node_side[0].walk <= node_rd;
      for (int i = 1; i < NODE_LAT; i++) begin
        node_side[i] <= node_side[i-1];
      end
    end
  end

  bw_delay #(
      .data_t(bw_acl_key_t),
      .CYCLES(NODE_LAT)
  ) u_node_key (
      .clk (clk),
      .din (key_i),
      .dout(key_n)
  );

  assign slot_n   = node_side[NODE_LAT-1].slot;
  assign err_n    = node_side[NODE_LAT-1].err;
  assign ptr_n    = node_side[NODE_LAT-1].ptr;
  assign walk_n   = node_side[NODE_LAT-1].walk;

  // a damaged node ends the walk, so its children are never followed
  assign node_bad = walk_n && node_dbe;

  bw_slot_t                                 slot_p;
  bw_acl_key_t                              key_p;
  logic         [ACL_FIELDS-1:0][CRC_W-1:0] field_crc_p;
  bw_err_t                                  err_p;
  bw_acl_ptr_t                              ptr_p;
  logic                                     walk_p;
  bw_acl_node_t                             node_p;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_p <= '0;
      err_p  <= '0;
      ptr_p  <= '0;
      walk_p <= 1'b0;
    end else begin
      slot_p <= slot_n;
      err_p  <= err_merge(err_n, node_bad, NODE_BANK);
      ptr_p  <= node_bad ? '0 : ptr_n;
      walk_p <= walk_n && !node_bad;
    end
  end

  // The key-field CRC terms need only the key, so they are formed beside
  // the node read to keep the hash index cycle short.
  always_ff @(posedge clk) begin
    key_p  <= key_n;
    node_p <= node_word;
    for (int f = 0; f < ACL_FIELDS; f++) begin
      field_crc_p[f] <= crc_data(field_value(key_n, 4'(f)));
    end
  end

  // ===========================================================================
  // Predicate evaluation
  // ===========================================================================

  logic pred0_true;
  logic pred1_true;

  assign pred0_true = pred_true(node_p.pred0, key_p);
  assign pred1_true = pred_true(node_p.pred1, key_p);

  // ===========================================================================
  // Hash index and hash bank
  // ===========================================================================

  logic [  CRC_W-1:0] hash_crc;
  logic [  CRC_W-1:0] hash_mask;
  logic [HASH_AW-1:0] hash_row;
  logic               hash_rd;
  logic [VALUE_W-1:0] hash_value;

  assign hash_crc = crc_seed(
      node_p.hash_seed
  ) ^ ((int'(node_p.pred0.field) < ACL_FIELDS) ? field_crc_p[node_p.pred0.field] : '0);
  assign hash_mask = ~({CRC_W{1'b1}} << node_p.hash_bits);
  assign hash_row = node_p.hash_base[HASH_AW-1:0] + HASH_AW'(hash_crc & hash_mask);
  assign hash_rd = walk_p && (node_p.kind == NODE_HASH) && field_valid(key_p, node_p.pred0.field);
  assign hash_value = field_value(key_p, node_p.pred0.field);

  logic         [ENTRY_BITS-1:0] entry_data;
  logic                          entry_sbe;
  logic                          entry_dbe;
  rd_ret_t                       hash_ret;
  bw_acl_hash_t                  entry_word;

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
      .mnt_go_i  (slot_p.maint && slot_p.mask[HASH_BANK]),
      .lk_en_i   (hash_rd),
      .lk_addr_i (hash_row),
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
  assign rd_ret_o   = node_ret | hash_ret;

  // ===========================================================================
  // Hash read with ECC
  // ===========================================================================

  typedef struct packed {
    bw_slot_t    slot;
    bw_err_t     err;
    bw_acl_ptr_t ptr;
    logic        walk;
    logic        hash_rd;
  } hash_side_t;

  typedef struct packed {
    bw_acl_key_t        key;
    logic [1:0]         kind;
    bw_acl_ptr_t [3:0]  child;
    logic               pred0;
    logic               pred1;
    logic [VALUE_W-1:0] value;
  } hash_data_t;

  hash_side_t  [HASH_LAT-1:0] hash_side;
  hash_data_t                 hash_data_p;
  hash_data_t                 hash_data_d;
  bw_slot_t                   slot_d;
  bw_acl_key_t                key_d;
  bw_err_t                    err_d;
  bw_acl_ptr_t                ptr_d;
  logic                       walk_d;
  logic        [         1:0] kind_d;
  bw_acl_ptr_t [         3:0] child_d;
  logic                       pred0_d;
  logic                       pred1_d;
  logic                       hash_rd_d;
  logic        [ VALUE_W-1:0] value_d;

  // lookup state beside the hash bank access
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hash_side <= '0;
    end else begin
      hash_side[0].slot    <= slot_p;
      hash_side[0].err     <= err_p;
      hash_side[0].ptr     <= ptr_p;
      hash_side[0].walk    <= walk_p;
      hash_side[0].hash_rd <= hash_rd;
      for (int i = 1; i < HASH_LAT; i++) begin
        hash_side[i] <= hash_side[i-1];
      end
    end
  end

  assign slot_d            = hash_side[HASH_LAT-1].slot;
  assign err_d             = hash_side[HASH_LAT-1].err;
  assign ptr_d             = hash_side[HASH_LAT-1].ptr;
  assign walk_d            = hash_side[HASH_LAT-1].walk;
  assign hash_rd_d         = hash_side[HASH_LAT-1].hash_rd;

  assign hash_data_p.key   = key_p;
  assign hash_data_p.kind  = node_p.kind;
  assign hash_data_p.child = node_p.child;
  assign hash_data_p.pred0 = pred0_true;
  assign hash_data_p.pred1 = pred1_true;
  assign hash_data_p.value = hash_value;

  bw_delay #(
      .data_t(hash_data_t),
      .CYCLES(HASH_LAT)
  ) u_hash_data (
      .clk (clk),
      .din (hash_data_p),
      .dout(hash_data_d)
  );

  assign key_d   = hash_data_d.key;
  assign kind_d  = hash_data_d.kind;
  assign child_d = hash_data_d.child;
  assign pred0_d = hash_data_d.pred0;
  assign pred1_d = hash_data_d.pred1;
  assign value_d = hash_data_d.value;

  logic entry_bad;

  assign entry_bad = hash_rd_d && entry_dbe;

  bw_slot_t                   slot_s;
  bw_acl_key_t                key_s;
  bw_err_t                    err_s;
  bw_acl_ptr_t                ptr_s;
  logic                       walk_s;
  logic         [        1:0] kind_s;
  bw_acl_ptr_t  [        3:0] child_s;
  logic                       pred0_s;
  logic                       pred1_s;
  logic                       hash_rd_s;
  logic         [VALUE_W-1:0] value_s;
  bw_acl_hash_t               entry_s;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_s    <= '0;
      err_s     <= '0;
      ptr_s     <= '0;
      walk_s    <= 1'b0;
      hash_rd_s <= 1'b0;
    end else begin
      slot_s    <= slot_d;
      err_s     <= err_merge(err_d, entry_bad, HASH_BANK);
      ptr_s     <= entry_bad ? '0 : ptr_d;
      walk_s    <= walk_d && !entry_bad;
      hash_rd_s <= hash_rd_d;
    end
  end

  always_ff @(posedge clk) begin
    key_s   <= key_d;
    kind_s  <= kind_d;
    child_s <= child_d;
    pred0_s <= pred0_d;
    pred1_s <= pred1_d;
    value_s <= value_d;
    entry_s <= entry_word;
  end

  // ===========================================================================
  // Entry compare and child select
  // ===========================================================================

  logic entry_hit;

  assign entry_hit = hash_rd_s && entry_s.valid && (entry_s.owner == PTR_W'(ptr_s.idx)) &&
                     (entry_s.value == value_s);

  always_comb begin
    ptr_o = ptr_s;
    if (walk_s) begin
      case (kind_s)
        NODE_BIN:  ptr_o = child_s[{1'b0, pred0_s}];
        NODE_QUAD: ptr_o = child_s[{pred0_s, pred1_s}];
        NODE_HASH: ptr_o = entry_hit ? entry_s.child : child_s[0];
        default:   ptr_o = '0;
      endcase
    end
  end

  assign slot_o = slot_s;
  assign key_o  = key_s;
  assign err_o  = err_s;

  // corrected silently, reported through the bank error events
  logic unused_sbe;
  assign unused_sbe = node_sbe ^ entry_sbe;

  logic unused_version;
  assign unused_version = slot_p.version;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  property p_slot_kind;
    @(posedge clk) disable iff (!rst_n) !(slot_i.hdr && slot_i.maint);
  endproperty
  a_slot_kind :
  assert property (p_slot_kind);

  property p_hash_after_node;
    @(posedge clk) disable iff (!rst_n) hash_rd |-> walk_p && slot_p.hdr;
  endproperty
  a_hash_after_node :
  assert property (p_hash_after_node);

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
`endif

endmodule
