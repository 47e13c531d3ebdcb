// =============================================================================
// bw_pkg.sv : shared types, configuration and constants
// =============================================================================

package bw_pkg;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  typedef struct packed {
    int unsigned ports;            // ingress ports
    int unsigned vrf_bits;         // log2 of VRF count
    int unsigned acl_tables;       // ACL tables selectable by profile
    int unsigned acl_rules;        // rated rule count
    int unsigned acl_node_aw;      // node bank address width, per level
    int unsigned acl_hash_aw;      // hash bank address width, per level
    int unsigned acl_leaf_aw;      // leaf bank address width
    int unsigned acl_desc_aw;      // hash descriptors per level and version, log2
    int unsigned em_entries;       // rated entries, host plus flow
    int unsigned em_host_aw;       // host buckets per choice bank, log2
    int unsigned em_flow_aw;       // flow buckets per choice bank, log2
    int unsigned em_stash;         // stash entries per table
    int unsigned ecmp_groups;      // ECMP groups
    int unsigned ecmp_members;     // member entries per group (4 to 32)
    int unsigned lpm_n1_aw;        // IPv4 arrays of stage 1, address width
    int unsigned lpm_n2_aw;        // IPv4 arrays of stage 2
    int unsigned lpm_n3_aw;        // IPv4 prefix array of stage 3
    int unsigned lpm_deep_aw;      // IPv6 arrays of stages 1 to 15
    int unsigned lpm_res_aw;       // result array
    int unsigned res_fifo_depth;   // result FIFO entries and credits
    int unsigned cmd_queue_depth;  // command queue, 128-bit words
    int unsigned rb_queue_depth;   // read-back queue, 128-bit words
  } bw_cfg_t;

  // verilog_format: off
  localparam bw_cfg_t BW_CFG_MIN = '{
    ports:           64,
    vrf_bits:        8,
    acl_tables:      16,
    acl_rules:       512,
    acl_node_aw:     10,
    acl_hash_aw:     10,
    acl_leaf_aw:     10,
    acl_desc_aw:     4,
    em_entries:      1024,
    em_host_aw:      7,
    em_flow_aw:      7,
    em_stash:        4,
    ecmp_groups:     1024,
    ecmp_members:    4,
    lpm_n1_aw:       11,
    lpm_n2_aw:       12,
    lpm_n3_aw:       12,
    lpm_deep_aw:     10,
    lpm_res_aw:      13,
    res_fifo_depth:  128,
    cmd_queue_depth: 64,
    rb_queue_depth:  32
  };

  localparam bw_cfg_t BW_CFG_DEFAULT = '{
    ports:           64,
    vrf_bits:        8,
    acl_tables:      16,
    acl_rules:       2048,
    acl_node_aw:     12,
    acl_hash_aw:     12,
    acl_leaf_aw:     12,
    acl_desc_aw:     5,
    em_entries:      8192,
    em_host_aw:      10,
    em_flow_aw:      10,
    em_stash:        4,
    ecmp_groups:     1024,
    ecmp_members:    16,
    lpm_n1_aw:       14,
    lpm_n2_aw:       15,
    lpm_n3_aw:       15,
    lpm_deep_aw:     12,
    lpm_res_aw:      16,
    res_fifo_depth:  128,
    cmd_queue_depth: 64,
    rb_queue_depth:  32
  };

  localparam bw_cfg_t BW_CFG_MAX = '{
    ports:           64,
    vrf_bits:        8,
    acl_tables:      16,
    acl_rules:       4096,
    acl_node_aw:     13,
    acl_hash_aw:     13,
    acl_leaf_aw:     14,
    acl_desc_aw:     5,
    em_entries:      16384,
    em_host_aw:      11,
    em_flow_aw:      11,
    em_stash:        4,
    ecmp_groups:     1024,
    ecmp_members:    32,
    lpm_n1_aw:       16,
    lpm_n2_aw:       16,
    lpm_n3_aw:       16,
    lpm_deep_aw:     14,
    lpm_res_aw:      17,
    res_fifo_depth:  128,
    cmd_queue_depth: 64,
    rb_queue_depth:  32
  };
  // verilog_format: on

  // build selection, set with +define+BW_CONFIG=<name>
`ifndef BW_CONFIG
  `define BW_CONFIG BW_CFG_DEFAULT
`endif
  localparam bw_cfg_t BW_CFG_BUILD = `BW_CONFIG;

  // ===========================================================================
  // Fixed widths
  // ===========================================================================

  // verilog_format: off
  localparam int HDR_BYTES   = 128;
  localparam int HDR_W       = HDR_BYTES * 8;
  localparam int PORT_W      = 6;
  localparam int PKT_LEN_W   = 16;
  localparam int MAC_ERR_W   = 4;
  localparam int TUSER_W     = MAC_ERR_W + PKT_LEN_W + PORT_W;
  localparam int VRF_W       = 8;
  localparam int NH_W        = 16;
  localparam int GROUP_W     = 10;
  localparam int MEMBER_W    = 5;
  localparam int RULE_W      = 12;
  localparam int QOS_W       = 3;
  localparam int EPOCH_W     = 16;
  localparam int HASH_W      = 32;
  localparam int TKEY_BYTES  = 40;
  localparam int TKEY_W      = TKEY_BYTES * 8;
  localparam int BANKS       = 84;
  localparam int BANK_W      = 7;
  localparam int ADDR_W      = 20;
  localparam int CMD_W       = 128;
  localparam int AXIL_AW     = 12;   // register port byte address
  localparam int WORD_BEATS  = 6;
  localparam int WORD_W      = WORD_BEATS * CMD_W;
  localparam int PTR_W       = 20;
  localparam int INIT_ROW_W  = 11;
  localparam int ACL_TBL_W   = 4;
  localparam int ACL_LEVELS  = 8;
  localparam int ACL_SLOTS   = 8;
  localparam int ACL_DESC_AW = 5;    // widest descriptor index of any build
  localparam int LPM_STAGES  = 15;
  localparam int ECMP_STAGES = 4;
  localparam int ECMP_PER_STAGE = 8;
  localparam int EXC_W       = 5;
  // verilog_format: on

  // ===========================================================================
  // Pipeline latencies, in cycles from a unit's input register to its output
  // ===========================================================================

  // verilog_format: off
  localparam int LAT_ADMIT = 1;
  localparam int LAT_PARSE = 10;
  localparam int LAT_FINAL = 1;
  // verilog_format: on

  // ===========================================================================
  // Table banks
  // ===========================================================================

  // The trie keeps the walk words of level 0 and stages 1 to 15 in banks 2 to
  // 17 and their prefix words in banks 54 to 69, so the bank numbers of the
  // other tables stay where they were before the split. Stages 1 to 3 hold
  // IPv4 nodes in those banks and IPv6 nodes in banks 70 to 75. The IPv4
  // walk array of stage 3 (bank 5) and the walk array of stage 15 (bank 17)
  // are left out, because the last walk level of a family has no children.
  typedef enum logic [BANK_W-1:0] {
    BK_PROFILE   = 7'd0,
    BK_VRF       = 7'd1,
    BK_LPM_L0    = 7'd2,   // level-0 walk words
    BK_LPM_N1    = 7'd3,   // walk words of stages 1 to 15 are 3 to 17
    BK_LPM_RES   = 7'd18,
    BK_EM_H0     = 7'd19,
    BK_EM_H1     = 7'd20,
    BK_EM_F0     = 7'd21,
    BK_EM_F1     = 7'd22,
    BK_EM_HSTASH = 7'd23,
    BK_EM_FSTASH = 7'd24,
    BK_ACL_ROOT  = 7'd25,
    BK_ACL_NODE0 = 7'd26,  // node banks of levels 0 to 7 are 26 to 33
    BK_ACL_HASH0 = 7'd34,  // hash banks of levels 0 to 7 are 34 to 41
    BK_ACL_LEAF0 = 7'd42,  // leaf banks of slots 0 to 7 are 42 to 49
    BK_ECMP0     = 7'd50,  // member banks of stages 0 to 3 are 50 to 53
    BK_LPM_L0P   = 7'd54,  // level-0 prefix words
    BK_LPM_P1    = 7'd55,  // prefix words of stages 1 to 15 are 55 to 69
    BK_LPM_V6N1  = 7'd70,  // IPv6 walk words of stages 1 to 3 are 70 to 72
    BK_LPM_V6P1  = 7'd73,  // IPv6 prefix words of stages 1 to 3 are 73 to 75
    BK_ACL_DESC0 = 7'd76,  // hash descriptors of levels 0 to 7 are 76 to 83
    BK_NONE      = 7'd127
  } bw_bank_e;

  localparam int NUM_BANKS = 84;
  localparam int LPM_V6_SHALLOW = 3;  // stages with IPv6 arrays of their own
  localparam int LPM_V4_STAGES = 3;  // an IPv4 walk ends at this stage

  // Walk array of stage 1 to 15 of a family. Stages 4 to 15 are IPv6 only
  // and keep the bank numbers 6 to 17.
  function automatic logic [BANK_W-1:0] bk_lpm_node(input int stage, input logic ipv6);
    if (ipv6 && stage <= LPM_V6_SHALLOW) return BANK_W'(int'(BK_LPM_V6N1) + stage - 1);
    return BANK_W'(int'(BK_LPM_N1) + stage - 1);
  endfunction

  // prefix array of stage 1 to 15 of a family
  function automatic logic [BANK_W-1:0] bk_lpm_pfx(input int stage, input logic ipv6);
    if (ipv6 && stage <= LPM_V6_SHALLOW) return BANK_W'(int'(BK_LPM_V6P1) + stage - 1);
    return BANK_W'(int'(BK_LPM_P1) + stage - 1);
  endfunction

  // walk arrays of level 0 and stages 1 to 15, both families, present or not
  function automatic logic is_lpm_walk_bank(input int bank);
    return (bank >= int'(BK_LPM_L0) && bank < int'(BK_LPM_RES)) ||
        (bank >= int'(BK_LPM_V6N1) && bank < int'(BK_LPM_V6P1));
  endfunction

  function automatic logic is_lpm_pfx_bank(input int bank);
    return (bank >= int'(BK_LPM_L0P) && bank <= int'(BK_LPM_P1) + LPM_STAGES - 1) ||
        (bank >= int'(BK_LPM_V6P1) && bank < int'(BK_ACL_DESC0));
  endfunction

  // IPv6 arrays of stages 1 to 3, walk and prefix
  function automatic logic is_lpm_v6_shallow_bank(input int bank);
    return bank >= int'(BK_LPM_V6N1) && bank < int'(BK_ACL_DESC0);
  endfunction

  // the walk arrays that no build has: IPv4 stage 3 and stage 15
  function automatic logic is_lpm_absent_bank(input int bank);
    return bank == int'(BK_LPM_N1) + 2 || bank == int'(BK_LPM_N1) + LPM_STAGES - 1;
  endfunction

  function automatic logic [BANK_W-1:0] bk_acl_node(input int level);
    return BANK_W'(int'(BK_ACL_NODE0) + level);
  endfunction

  function automatic logic [BANK_W-1:0] bk_acl_hash(input int level);
    return BANK_W'(int'(BK_ACL_HASH0) + level);
  endfunction

  function automatic logic [BANK_W-1:0] bk_acl_desc(input int level);
    return BANK_W'(int'(BK_ACL_DESC0) + level);
  endfunction

  function automatic logic [BANK_W-1:0] bk_acl_leaf(input int slot);
    return BANK_W'(int'(BK_ACL_LEAF0) + slot);
  endfunction

  function automatic logic [BANK_W-1:0] bk_ecmp(input int stage);
    return BANK_W'(int'(BK_ECMP0) + stage);
  endfunction

  // ===========================================================================
  // Actions, route sources and exception codes
  // ===========================================================================

  typedef enum logic [2:0] {
    ACT_PERMIT   = 3'd0,
    ACT_DENY     = 3'd1,
    ACT_PUNT     = 3'd2,
    ACT_MIRROR   = 3'd3,
    ACT_REDIRECT = 3'd4
  } bw_action_e;

  typedef enum logic [2:0] {
    SRC_NONE    = 3'd0,
    SRC_FLOW    = 3'd1,
    SRC_HOST    = 3'd2,
    SRC_LPM     = 3'd3,
    SRC_DEFAULT = 3'd4
  } bw_route_src_e;

  typedef enum logic [EXC_W-1:0] {
    EXC_NONE      = 5'd0,
    EXC_MAC       = 5'd1,   // MAC error flag in tuser
    EXC_TRUNC     = 5'd2,   // needed header past the present bytes
    EXC_KEEP      = 5'd3,   // tkeep not contiguous from byte 0, or disagrees with length
    EXC_IHL       = 5'd4,   // IPv4 IHL below 5
    EXC_IPV4_LEN  = 5'd5,   // IPv4 total length contradicts the header
    EXC_IPV6_LEN  = 5'd6,   // IPv6 payload length contradicts the header
    EXC_UDP_LEN   = 5'd7,   // UDP length contradicts the header
    EXC_TCP_DOFF  = 5'd8,   // TCP data offset below 5 or past the datagram
    EXC_EXT_LEN   = 5'd9,   // extension header length past the datagram
    EXC_EXT_CHAIN = 5'd10,  // fifth IPv6 extension header
    EXC_ETYPE     = 5'd11,  // unknown ethertype
    EXC_IP_VER    = 5'd12,  // IP version disagrees with the ethertype
    EXC_ECC       = 5'd16   // uncorrectable table error
  } bw_exc_e;

  // ===========================================================================
  // Header beat and slot
  // ===========================================================================

  typedef struct packed {
    logic [MAC_ERR_W-1:0] mac_err;
    logic [PKT_LEN_W-1:0] pkt_len;
    logic [PORT_W-1:0]    port;
  } bw_tuser_t;

  typedef struct packed {
    logic [HDR_W-1:0]     data;  // packet byte i in data[8i+7:8i]
    logic [HDR_BYTES-1:0] keep;
    bw_tuser_t            user;
  } bw_beat_t;

  typedef struct packed {
    logic             hdr;      // header lookup
    logic             maint;    // maintenance slot
    logic             version;  // table version of a header
    logic [BANKS-1:0] mask;     // banks with an operation bound to this slot
  } bw_slot_t;

  // ===========================================================================
  // Parse result
  // ===========================================================================

  typedef struct packed {
    logic         dmac_v;
    logic [47:0]  dmac;
    logic         smac_v;
    logic [47:0]  smac;
    logic         vlan0_v;      // first tag (802.1ad or 802.1Q)
    logic [15:0]  vlan0_tci;
    logic         vlan1_v;      // second tag (802.1Q)
    logic [15:0]  vlan1_tci;
    logic         etype_v;      // ethertype after the tags
    logic [15:0]  etype;
    logic         ipv4;         // L3 is IPv4 and its base header was parsed
    logic         ipv6;         // L3 is IPv6 and its base header was parsed
    logic         src_v;
    logic [127:0] src;          // IPv4 address in bits 127:96, zero below
    logic         dst_v;
    logic [127:0] dst;
    logic         proto_v;      // upper-layer protocol reached by the walk
    logic [7:0]   proto;
    logic         dscp_v;
    logic [5:0]   dscp;
    logic         ttl_v;        // TTL or hop limit
    logic [7:0]   ttl;
    logic         frag_v;       // fragment fields below are meaningful
    logic         is_frag;      // MF set or offset nonzero, or IPv6 fragment header
    logic [12:0]  frag_off;
    logic         frag_mf;
    logic [2:0]   ext_count;    // IPv6 extension headers walked
    logic         sport_v;
    logic [15:0]  sport;
    logic         dport_v;
    logic [15:0]  dport;
    logic         tcp_flags_v;
    logic [7:0]   tcp_flags;
    logic         icmp_v;
    logic [7:0]   icmp_type;
    logic [7:0]   icmp_code;
  } bw_fields_t;

  typedef struct packed {
    bw_fields_t           outer;
    logic                 vxlan_v;
    logic [23:0]          vni;
    bw_fields_t           inner;
    logic [EXC_W-1:0]     outer_exc;
    logic [EXC_W-1:0]     inner_exc;
    logic [3:0]           steps;      // walk steps used
    logic [PORT_W-1:0]    port;
    logic [PKT_LEN_W-1:0] pkt_len;
  } bw_parse_t;

  // ===========================================================================
  // Routes and table words
  // ===========================================================================

  typedef struct packed {
    logic            valid;
    logic            is_group;  // id is an ECMP group, else a next hop
    logic [NH_W-1:0] id;
  } bw_route_t;

  // per-port profile, address {version, port}
  typedef struct packed {
    logic [VRF_W-1:0]     vrf;
    logic                 inner_key;   // key on the VXLAN inner headers
    logic                 acl_en;
    logic [ACL_TBL_W-1:0] acl_table;
    logic [2:0]           exc_action;  // action for an applied exception
    logic [2:0]           def_action;  // action when no ACL rule matches
    logic [QOS_W-1:0]     def_qos;
    logic [NH_W-1:0]      def_nh;      // next hop of a default redirect
    logic                 sym_hash;
  } bw_profile_t;

  // VRF table, address {version, vrf}
  typedef struct packed {
    bw_route_t v4_default;
    bw_route_t v6_default;
  } bw_vrf_word_t;

  // LPM level-0 walk word, address {version, family, vrf, dst[127:120]}
  typedef struct packed {
    logic             child_v;
    logic [PTR_W-1:0] child;    // stage-1 node row
  } bw_lpm_l0_walk_t;

  // LPM level-0 prefix word, same address in its own array
  typedef struct packed {
    logic             best_v;    // a prefix of length 0 to 8 covers this entry
    logic [PTR_W-1:0] best_res;  // its result-array index
  } bw_lpm_l0_pfx_t;

  // LPM tree-bitmap node of stages 1 to 15, walk word
  typedef struct packed {
    logic [255:0]     ext_bmp;     // child for stride value v at bit v
    logic [7:0][7:0]  ext_cnt;     // set bits of ext_bmp below chunk c (32 bits a chunk)
    logic [PTR_W-1:0] child_base;
  } bw_lpm_walk_t;

  // prefix word of the same node, same row in its own array
  typedef struct packed {
    logic [254:0]     int_bmp;   // prefix of relative length l, value v at bit 2^l-1+v
    logic [7:0][7:0]  int_cnt;   // set bits of int_bmp below chunk c
    logic [PTR_W-1:0] res_base;
  } bw_lpm_pfx_t;

  typedef bw_route_t bw_lpm_res_word_t;

  // EM host entry, one way of a bucket
  typedef struct packed {
    logic [1:0]       live;   // visible in version v when live[v]
    logic [VRF_W-1:0] vrf;
    logic             ipv6;
    logic [127:0]     dst;
    bw_route_t        route;
  } bw_em_host_t;

  // EM flow entry, one way of a bucket
  typedef struct packed {
    logic [1:0]       live;
    logic [VRF_W-1:0] vrf;
    logic             ipv6;
    logic [127:0]     src;
    logic [127:0]     dst;
    logic [15:0]      sport;
    logic [15:0]      dport;
    logic [7:0]       proto;
    bw_route_t        route;
  } bw_em_flow_t;

  localparam int EM_WAYS = 4;

  // ECMP member entry and bank word, address {version, group}
  typedef struct packed {
    logic            valid;
    logic [NH_W-1:0] nh;
    logic [7:0]      replica;
  } bw_member_t;

  typedef bw_member_t [ECMP_PER_STAGE-1:0] bw_member_word_t;

  // ===========================================================================
  // ACL key, graph and rules
  // ===========================================================================

  typedef enum logic [3:0] {
    AF_SRC      = 4'd0,
    AF_DST      = 4'd1,
    AF_SPORT    = 4'd2,  // ICMP type for ICMP and ICMPv6
    AF_DPORT    = 4'd3,  // ICMP code for ICMP and ICMPv6
    AF_PROTO    = 4'd4,
    AF_DSCP     = 4'd5,
    AF_TCPFLAGS = 4'd6,
    AF_INPORT   = 4'd7,
    AF_FLAGS    = 4'd8   // {ipv6, is_frag}
  } bw_acl_field_e;

  localparam int ACL_FIELDS = 9;

  typedef struct packed {
    logic [ACL_FIELDS-1:0] v;          // valid bit per field, indexed by bw_acl_field_e
    logic [127:0]          src;
    logic [127:0]          dst;
    logic [15:0]           sport;
    logic [15:0]           dport;
    logic [7:0]            proto;
    logic [5:0]            dscp;
    logic [7:0]            tcp_flags;
    logic [5:0]            inport;
    logic [1:0]            flags;
  } bw_acl_key_t;

  typedef enum logic [1:0] {
    PRED_PREFIX = 2'd0,  // top arg bits of the field equal value
    PRED_RANGE  = 2'd1,  // value <= field <= arg
    PRED_EXACT  = 2'd2   // field equals value
  } bw_pred_op_e;

  typedef struct packed {
    logic [3:0]   field;
    logic [1:0]   op;
    logic [127:0] value;  // right-aligned for fields narrower than 128 bits
    logic [15:0]  arg;    // prefix length or range upper bound
  } bw_pred_t;

  // A pointer to a hash node names the node's hash descriptor, so that the
  // hash row is formed while the node word is read.
  typedef struct packed {
    logic                   valid;
    logic                   leaf;   // idx names a leaf, else a node of the next level
    logic                   hash;   // the node is a hash node with descriptor desc
    logic [ACL_DESC_AW-1:0] desc;   // descriptor of the level, address {version, desc}
    logic [PTR_W-3:0]       idx;
  } bw_acl_ptr_t;

  // Hash descriptor of one hash node, in the descriptor table of its level
  // (flops, SECDED of its own). The node looks up field in the hash bank at
  // base + (mix(crc(value) ^ seed) & (2^bits - 1)).
  typedef struct packed {
    logic [3:0]  field;
    logic [4:0]  bits;
    logic [15:0] base;
    logic [31:0] seed;
  } bw_acl_desc_t;

  typedef enum logic [1:0] {
    NODE_BIN  = 2'd0,  // child[p0]
    NODE_QUAD = 2'd1,  // child[{p0, p1}]
    NODE_HASH = 2'd2   // entry child on a hit, child[0] on a miss
  } bw_node_kind_e;

  // ACL graph node, levels 0 to 7. A hash node takes its hash parameters
  // from the descriptor that its pointer names.
  typedef struct packed {
    logic [1:0]        kind;
    bw_pred_t          pred0;
    bw_pred_t          pred1;
    bw_acl_ptr_t [3:0] child;
  } bw_acl_node_t;

  typedef struct packed {
    logic             valid;
    logic [PTR_W-1:0] owner;  // node index of the owning hash node
    logic [127:0]     value;
    bw_acl_ptr_t      child;
  } bw_acl_hash_t;

  typedef struct packed {
    logic         care;
    logic [7:0]   len;
    logic [127:0] value;
  } bw_rc_addr_t;

  typedef struct packed {
    logic        care;
    logic [15:0] lo;
    logic [15:0] hi;
  } bw_rc_range_t;

  typedef struct packed {
    logic       care;
    logic [7:0] value;
    logic [7:0] mask;
  } bw_rc_mask8_t;

  // one rule in a leaf slot
  typedef struct packed {
    logic              valid;
    logic [RULE_W-1:0] rule;
    logic [2:0]        action;
    logic [QOS_W-1:0]  qos;
    logic [NH_W-1:0]   nh;         // redirect target
    bw_rc_addr_t       src;
    bw_rc_addr_t       dst;
    bw_rc_range_t      sport;
    bw_rc_range_t      dport;
    bw_rc_mask8_t      proto;
    bw_rc_mask8_t      dscp;       // low six bits used
    bw_rc_mask8_t      tcp_flags;
    bw_rc_mask8_t      inport;     // low six bits used
    bw_rc_mask8_t      flags;      // low two bits used
  } bw_acl_rule_t;

  // slot result that enters the priority select
  typedef struct packed {
    logic              match;
    logic [RULE_W-1:0] rule;
    logic [2:0]        action;
    logic [QOS_W-1:0]  qos;
    logic [NH_W-1:0]   nh;
  } bw_acl_cand_t;

  // ===========================================================================
  // Key bundle and branch results
  // ===========================================================================

  typedef struct packed {
    logic             valid;
    logic             ipv6;
    logic [VRF_W-1:0] vrf;
    logic [127:0]     dst;
  } bw_route_key_t;

  typedef struct packed {
    logic             valid;
    logic [VRF_W-1:0] vrf;
    logic             ipv6;
    logic [127:0]     src;
    logic [127:0]     dst;
    logic [15:0]      sport;
    logic [15:0]      dport;
    logic [7:0]       proto;
  } bw_flow_key_t;

  localparam int EM_HASH_W = 16;

  // travels beside the lookups from key build to final resolution
  typedef struct packed {
    logic [PORT_W-1:0]  port;
    logic [EPOCH_W-1:0] epoch;
    logic [EXC_W-1:0]   exc;          // applied parse exception
    logic               exc_inner;
    logic               kb_dbe;       // uncorrectable profile or VRF word
    logic [BANK_W-1:0]  kb_dbe_bank;
    logic [2:0]         exc_action;
    logic [2:0]         def_action;
    logic [QOS_W-1:0]   def_qos;
    logic [NH_W-1:0]    def_nh;
    bw_route_t          vrf_default;
    logic [HASH_W-1:0]  hash;
  } bw_meta_t;

  typedef struct packed {
    bw_meta_t             meta;
    bw_route_key_t        route_key;
    bw_route_key_t        host_key;   // same layout as the route key
    logic [EM_HASH_W-1:0] host_h0;
    logic [EM_HASH_W-1:0] host_h1;
    bw_flow_key_t         flow_key;
    logic [EM_HASH_W-1:0] flow_h0;
    logic [EM_HASH_W-1:0] flow_h1;
    logic                 acl_valid;  // run the ACL for this header
    logic [ACL_TBL_W-1:0] acl_table;
    bw_acl_key_t          acl_key;
  } bw_keys_t;

  typedef struct packed {
    logic              dbe;
    logic [BANK_W-1:0] bank;  // lowest bank with an uncorrectable word
  } bw_err_t;

  typedef struct packed {
    logic      hit;
    bw_route_t route;
    bw_err_t   err;
  } bw_lpm_out_t;

  typedef struct packed {
    logic      host_hit;
    bw_route_t host_route;
    logic      flow_hit;
    bw_route_t flow_route;
    bw_err_t   err;
  } bw_em_out_t;

  typedef struct packed {
    logic             leaf_v;
    logic [PTR_W-3:0] leaf;
    bw_acl_key_t      key;
    bw_err_t          err;
  } bw_walk_out_t;

  typedef struct packed {
    logic              hit;
    logic [RULE_W-1:0] rule;
    logic [2:0]        action;
    logic [QOS_W-1:0]  qos;
    logic [NH_W-1:0]   nh;
    bw_err_t           err;
  } bw_acl_out_t;

  typedef struct packed {
    bw_route_t  route;
    logic [2:0] src;
    bw_err_t    err;
  } bw_route_sel_t;

  typedef struct packed {
    logic [2:0]          src;
    logic                nh_v;
    logic [NH_W-1:0]     nh;
    logic                ecmp_v;
    logic [GROUP_W-1:0]  group;
    logic [MEMBER_W-1:0] member;
    bw_err_t             err;
  } bw_ecmp_out_t;

  // ===========================================================================
  // Result
  // ===========================================================================

  localparam int RES_W = 128;

  typedef struct packed {
    logic [5:0]          rsvd;
    logic [EPOCH_W-1:0]  epoch;
    logic [HASH_W-1:0]   hash;
    logic [EXC_W-1:0]    exc;
    logic                exc_inner;
    logic [BANK_W-1:0]   ecc_bank;
    logic                rule_v;
    logic [RULE_W-1:0]   rule;
    logic [2:0]          route_src;
    logic                ecmp_v;
    logic [GROUP_W-1:0]  group;
    logic [MEMBER_W-1:0] member;
    logic                nh_v;
    logic [NH_W-1:0]     nh;
    logic [QOS_W-1:0]    qos;
    logic [2:0]          action;
    logic [PORT_W-1:0]   port;
  } bw_result_t;

  // ===========================================================================
  // Maintenance operations
  // ===========================================================================

  typedef enum logic [1:0] {
    MOP_WRITE = 2'd0,
    MOP_READ  = 2'd1,
    MOP_SCRUB = 2'd2,  // read for the scrubber
    MOP_MOVE  = 2'd3   // read for an EM move
  } bw_mop_kind_e;

  typedef struct packed {
    logic              valid;
    logic [1:0]        kind;
    logic [BANK_W-1:0] bank;
    logic [ADDR_W-1:0] addr;
    logic              poison;  // write check bits that decode as uncorrectable
    logic [WORD_W-1:0] data;
  } bw_mop_t;

  typedef struct packed {
    logic              valid;
    logic [1:0]        kind;
    logic [BANK_W-1:0] bank;
    logic [ADDR_W-1:0] addr;
    logic              sbe;
    logic              dbe;
    logic [WORD_W-1:0] data;   // corrected word
  } bw_rd_ret_t;

  typedef struct packed {
    logic                  active;
    logic [INIT_ROW_W-1:0] row;
  } bw_init_t;

  // one per unit and cycle; counters take every bit, the log takes the address
  typedef struct packed {
    logic [BANKS-1:0]  sbe;
    logic [BANKS-1:0]  dbe;
    logic [BANK_W-1:0] bank;  // lowest bank with an error this cycle
    logic [ADDR_W-1:0] addr;
  } bw_ecc_evt_t;

  // ===========================================================================
  // Scrubber, status and event records
  // ===========================================================================

  typedef struct packed {
    logic              valid;
    logic [BANK_W-1:0] bank;
    logic [ADDR_W-1:0] addr;
  } bw_scrub_rd_t;

  typedef struct packed {
    logic              valid;
    logic [BANK_W-1:0] bank;
    logic [ADDR_W-1:0] addr;
    logic [WORD_W-1:0] data;
  } bw_scrub_wb_t;

  // scrub walk position, read and set through the registers
  typedef struct packed {
    logic [BANK_W-1:0] bank;
    logic [ADDR_W-1:0] addr;
  } bw_scrub_pos_t;

  typedef struct packed {
    logic        drain_pending;
    logic [7:0]  queue_level;    // command queue words in use
    logic [7:0]  rb_level;       // read-back words waiting
    logic [31:0] seq_done;       // tag of the last completed marker
    logic [7:0]  cmd_err_code;   // reason of the last dropped command
    logic [31:0] drain_count;    // completed drains
    logic [31:0] drain_wait;     // cycles a command waited on a drain
    logic [31:0] writes;         // table writes executed
  } bw_upd_status_t;

  typedef struct packed {
    logic drain_done;
    logic cmd_err;
    logic seq_done;
  } bw_upd_evt_t;

  typedef struct packed {
    logic              valid;
    logic              dbe;
    logic [BANK_W-1:0] bank;
    logic [ADDR_W-1:0] addr;
  } bw_err_log_t;

  typedef struct packed {
    bw_err_log_t   head;          // oldest log entry
    logic [7:0]    level;         // entries waiting
    logic          overflow;      // an entry was lost since the last read
    logic [31:0]   scrub_passes;  // completed scrub passes
    bw_scrub_pos_t scrub_pos;     // word the scrubber reads next
  } bw_ecc_status_t;

  typedef struct packed {
    logic sbe;
    logic dbe;
    logic scrub_fixed;
  } bw_ecc_irq_t;

  // one per result, from final resolution to the counters
  typedef struct packed {
    logic              valid;
    logic [EXC_W-1:0]  exc;
    logic              rule_hit;  // counts toward the rule's hit counter
    logic [RULE_W-1:0] rule;
    logic [2:0]        action;
  } bw_stat_evt_t;

  // ===========================================================================
  // Command words
  // ===========================================================================

  typedef enum logic [7:0] {
    OP_NOP    = 8'h00,
    OP_WRITE  = 8'h01,
    OP_READ   = 8'h02,
    OP_COMMIT = 8'h03,
    OP_MARK   = 8'h04,
    OP_MOVE   = 8'h05
  } bw_opcode_e;

  typedef struct packed {
    logic [7:0]        opcode;
    logic [BANK_W-1:0] bank;
    logic              rsvd0;
    logic [ADDR_W-1:0] addr;
    logic [3:0]        len;     // data words that follow
    logic [BANK_W-1:0] bank2;   // move destination bank
    logic              rsvd1;
    logic [ADDR_W-1:0] addr2;   // move destination address
    logic [27:0]       rsvd2;
    logic [31:0]       tag;     // sequence marker value
  } bw_cmd_hdr_t;

  // ===========================================================================
  // Bank word widths and data words per command
  // ===========================================================================

  function automatic int bank_width(input logic [BANK_W-1:0] bank);
    if (bank == BK_PROFILE) return $bits(bw_profile_t);
    if (bank == BK_VRF) return $bits(bw_vrf_word_t);
    if (bank == BK_LPM_L0) return $bits(bw_lpm_l0_walk_t);
    if (bank >= BK_LPM_N1 && bank < BK_LPM_RES) return $bits(bw_lpm_walk_t);
    if (bank == BK_LPM_L0P) return $bits(bw_lpm_l0_pfx_t);
    if (bank > BK_LPM_L0P && int'(bank) < int'(BK_LPM_P1) + LPM_STAGES) return $bits(bw_lpm_pfx_t);
    if (bank == BK_LPM_RES) return $bits(bw_lpm_res_word_t);
    if (bank == BK_EM_H0 || bank == BK_EM_H1 || bank == BK_EM_HSTASH) return $bits(bw_em_host_t);
    if (bank == BK_EM_F0 || bank == BK_EM_F1 || bank == BK_EM_FSTASH) return $bits(bw_em_flow_t);
    if (bank == BK_ACL_ROOT) return $bits(bw_acl_ptr_t);
    if (bank >= BK_ACL_NODE0 && bank < BK_ACL_HASH0) return $bits(bw_acl_node_t);
    if (bank >= BK_ACL_HASH0 && bank < BK_ACL_LEAF0) return $bits(bw_acl_hash_t);
    if (bank >= BK_ACL_LEAF0 && bank < BK_ECMP0) return $bits(bw_acl_rule_t);
    if (bank >= BK_LPM_V6N1 && bank < BK_LPM_V6P1) return $bits(bw_lpm_walk_t);
    if (bank >= BK_LPM_V6P1 && bank < BK_ACL_DESC0) return $bits(bw_lpm_pfx_t);
    if (int'(bank) >= int'(BK_ACL_DESC0) && int'(bank) < int'(BK_ACL_DESC0) + ACL_LEVELS)
      return $bits(bw_acl_desc_t);
    if (int'(bank) >= int'(BK_ECMP0) && int'(bank) < int'(BK_ECMP0) + ECMP_STAGES)
      return $bits(bw_member_word_t);
    return 0;
  endfunction

  function automatic int bank_beats(input logic [BANK_W-1:0] bank);
    return (bank_width(bank) + CMD_W - 1) / CMD_W;
  endfunction

  // ===========================================================================
  // RAM macro choice
  // ===========================================================================

  // kinds 0 to 3 are 256 rows of 32, 64, 128 and 256 bits, kind 4 is 2048x39
  localparam int SRAM_KINDS = 5;
  localparam int SRAM_MAX_TILES = 32;
  localparam int SRAM_FLOP_BITS = 4096;  // arrays up to this size stay in flops

  function automatic int sram_rows(input int kind);
    return (kind == 4) ? 2048 : 256;
  endfunction

  function automatic int sram_bits(input int kind);
    case (kind)
      0:       return 32;
      1:       return 64;
      2:       return 128;
      3:       return 256;
      default: return 39;
    endcase
  endfunction

  function automatic int sram_tiles(input int kind, input int depth);
    return (depth + sram_rows(kind) - 1) / sram_rows(kind);
  endfunction

  function automatic int sram_macros(input int kind, input int depth, input int width,
                                     input int cols);
    return sram_tiles(kind, depth) * cols *
        ((width / cols + sram_bits(kind) - 1) / sram_bits(kind));
  endfunction

  // Fewest macros with at most SRAM_MAX_TILES tiles, then fewest macro bits.
  // An array too deep for every kind takes the fewest tiles instead.
  function automatic int sram_kind(input int depth, input int width, input int cols);
    int best;
    int over;
    int macros;
    int bits;
    int best_over;
    int best_macros;
    int best_bits;
    best        = 0;
    best_over   = 0;
    best_macros = 0;
    best_bits   = 0;
    for (int k = 0; k < SRAM_KINDS; k++) begin
      over   = (sram_tiles(k, depth) > SRAM_MAX_TILES) ? sram_tiles(k, depth) : 0;
      macros = sram_macros(k, depth, width, cols);
      bits   = macros * sram_rows(k) * sram_bits(k);
      if (k == 0 || over < best_over || (over == best_over && (macros < best_macros ||
          (macros == best_macros && bits < best_bits)))) begin
        best        = k;
        best_over   = over;
        best_macros = macros;
        best_bits   = bits;
      end
    end
    return best;
  endfunction

  function automatic int sram_tile_depth(input int depth, input int width, input int cols);
    return sram_rows(sram_kind(depth, width, cols));
  endfunction

  // ===========================================================================
  // Rank add of a trie walk address
  // ===========================================================================

  function automatic logic [6:0] popcount64(input logic [63:0] bits);
    logic [63:0] x;
    x = bits - ((bits >> 1) & 64'h5555_5555_5555_5555);
    x = (x & 64'h3333_3333_3333_3333) + ((x >> 2) & 64'h3333_3333_3333_3333);
    x = (x + (x >> 4)) & 64'h0f0f_0f0f_0f0f_0f0f;
    x = x + (x >> 8);
    x = x + (x >> 16);
    x = x + (x >> 32);
    return x[6:0];
  endfunction

  // The offset is added to the low row_bits bits of the base and never carries
  // into the bits above, which select the macro tile. Software keeps the
  // children of a node inside one tile, so the add can sit beside each tile
  // group after the address stage.
  function automatic logic [ADDR_W-1:0] rank_row(input logic [ADDR_W-1:0] base, input int row_bits,
                                                 input logic [63:0] bits, input logic [15:0] count);
    logic [ADDR_W-1:0] mask;
    logic [ADDR_W-1:0] sum;
    mask = (ADDR_W'(1) << row_bits) - ADDR_W'(1);
    sum  = base + ADDR_W'(count) + ADDR_W'(popcount64(bits));
    return (base & ~mask) | (sum & mask);
  endfunction

  // ===========================================================================
  // SECDED sizing
  // ===========================================================================

  function automatic int secded_r(input int k);
    int r;
    r = 1;
    while ((1 << r) < k + r + 1) r++;
    return r;
  endfunction

  function automatic int secded_w(input int k);
    return k + secded_r(k) + 1;
  endfunction

  // Rows of one macro tile of a one-column array of width-bit words stored
  // with their SECDED bits. An array shallower than the macro is one tile
  // of its own depth.
  function automatic int secded_tile_rows(input int depth, input int width);
    int tile;
    tile = sram_tile_depth(depth, secded_w(width), 1);
    return (tile < depth) ? tile : depth;
  endfunction

  // ===========================================================================
  // Bank access stages
  // ===========================================================================

  // Registers added to a table bank beyond its one-cycle read: address
  // stages on the way to the macros, read stages on the way back, and a
  // cycle of its own for SECDED correction.
  typedef struct packed {
    logic [1:0] addr;
    logic [1:0] read;
    logic       ecc;
  } bw_stages_t;

  localparam bw_stages_t NO_STAGES = '{addr: 2'd0, read: 2'd0, ecc: 1'b0};

  // Stage counts from the placed figures of each bank size at BW_CFG_MAX
  // (implementation section 6.1.4). The address and write data need a stage
  // once a bank of at least 48 macros is two or more macros wide, the read
  // once it has 96 macros or 64 tiles, and correction its own cycle from 256
  // macros. The 576-macro banks fail by about twice the period, so they take
  // two of each. A bank kept in flops has none.
  function automatic bw_stages_t geometry_stages(input int depth, input int width, input int cols);
    int         kind;
    int         macros;
    int         tiles;
    bw_stages_t st;
    kind   = sram_kind(depth, width, cols);
    macros = sram_macros(kind, depth, width, cols);
    tiles  = sram_tiles(kind, depth);
    st     = NO_STAGES;
    if (depth * width <= SRAM_FLOP_BITS) return st;
    if (macros >= 512) return '{addr: 2'd2, read: 2'd2, ecc: 1'b1};
    if (macros >= 48 && macros >= 2 * tiles) st.addr = 2'd1;
    if (macros >= 96 || tiles >= 64) st.read = 2'd1;
    if (macros >= 256) st.ecc = 1'b1;
    return st;
  endfunction

  // Chosen small banks of the stage test build (+define+BW_STAGE_TEST), so
  // that proofs and random tests see banks with one and two extra stages.
  function automatic bw_stages_t test_stages(input int bank);
    case (bank)
      int'(BK_PROFILE):       return '{addr: 2'd1, read: 2'd0, ecc: 1'b0};
      int'(BK_VRF):           return '{addr: 2'd0, read: 2'd1, ecc: 1'b1};
      int'(BK_LPM_L0):        return '{addr: 2'd1, read: 2'd1, ecc: 1'b0};
      int'(BK_LPM_N1) + 1:    return '{addr: 2'd2, read: 2'd0, ecc: 1'b0};
      int'(BK_LPM_N1) + 4:    return '{addr: 2'd0, read: 2'd1, ecc: 1'b0};
      int'(BK_LPM_RES):       return '{addr: 2'd1, read: 2'd0, ecc: 1'b1};
      int'(BK_LPM_L0P):       return '{addr: 2'd0, read: 2'd0, ecc: 1'b1};
      int'(BK_LPM_P1) + 1:    return '{addr: 2'd2, read: 2'd1, ecc: 1'b0};
      int'(BK_LPM_P1) + 2:    return '{addr: 2'd1, read: 2'd1, ecc: 1'b1};
      int'(BK_LPM_P1):        return '{addr: 2'd0, read: 2'd2, ecc: 1'b1};
      int'(BK_LPM_V6N1):      return '{addr: 2'd1, read: 2'd1, ecc: 1'b0};
      int'(BK_LPM_V6N1) + 2:  return '{addr: 2'd2, read: 2'd0, ecc: 1'b1};
      int'(BK_LPM_V6P1):      return '{addr: 2'd0, read: 2'd1, ecc: 1'b1};
      int'(BK_LPM_V6P1) + 1:  return '{addr: 2'd2, read: 2'd2, ecc: 1'b0};
      int'(BK_EM_H0):         return '{addr: 2'd1, read: 2'd1, ecc: 1'b0};
      int'(BK_EM_H1):         return '{addr: 2'd1, read: 2'd1, ecc: 1'b0};
      int'(BK_EM_F0):         return '{addr: 2'd0, read: 2'd1, ecc: 1'b0};
      int'(BK_EM_F1):         return '{addr: 2'd0, read: 2'd1, ecc: 1'b0};
      int'(BK_ACL_ROOT):      return '{addr: 2'd1, read: 2'd0, ecc: 1'b0};
      int'(BK_ACL_NODE0) + 1: return '{addr: 2'd1, read: 2'd1, ecc: 1'b0};
      int'(BK_ACL_HASH0) + 2: return '{addr: 2'd0, read: 2'd2, ecc: 1'b0};
      int'(BK_LPM_V6N1) + 1:  return '{addr: 2'd2, read: 2'd0, ecc: 1'b0};
      int'(BK_ACL_DESC0) + 1: return '{addr: 2'd1, read: 2'd0, ecc: 1'b0};
      default:                ;
    endcase
    if (bank >= int'(BK_ACL_LEAF0) && bank < int'(BK_ECMP0))
      return '{addr: 2'd0, read: 2'd1, ecc: 1'b1};
    if (bank >= int'(BK_ECMP0) && bank < int'(BK_ECMP0) + ECMP_STAGES)
      return '{addr: 2'd1, read: 2'd0, ecc: 1'b0};
    // an unused id gives the bank testbench every stage at once
    if (bank == int'(BK_NONE) - 1) return '{addr: 2'd2, read: 2'd2, ecc: 1'b1};
    return NO_STAGES;
  endfunction

  // The leaf banks with a read stage (104 macros at BW_CFG_MAX) still fail
  // from the group select through the mux across groups and SECDED
  // (implementation section 6.1.4), so they register the mux output in a
  // second read stage. The ACL branch of that build ends ten cycles ahead
  // of the ECMP branch and absorbs the cycle. A leaf bank in macros without
  // a read stage takes the correction register instead, because its word
  // and flags otherwise leave the bank's layout straight from SECDED, which
  // missed the period by 406 ps at BW_CFG_MIN (implementation section 7).
  function automatic bw_stages_t acl_leaf_stages(input int bank, input bw_stages_t st,
                                                 input bit in_macros);
    bw_stages_t leaf;
    leaf = st;
    if (bank >= int'(BK_ACL_LEAF0) && bank < int'(BK_ECMP0)) begin
      if (st.read == 2'd1) leaf.read = 2'd2;
      else if (st.read == 2'd0 && in_macros) leaf.ecc = 1'b1;
    end
    return leaf;
  endfunction

  // Trie walk and prefix arrays (implementation section 6.1.6.4). A node walk
  // array is decoded in the cycle its word arrives and its rank add sits
  // after the address stage, so every trie array has that stage, also when
  // it is kept in flops. The IPv4 prefix arrays of 256 macros and more take
  // a third read stage from the IPv4 walk's spare cycles, so that the
  // register ahead of SECDED can sit beside the decoder instead of at the
  // mux across groups.
  localparam bw_stages_t LPM_A1 = '{addr: 2'd1, read: 2'd0, ecc: 1'b0};

  // node walk arrays of stages 1 to 15
  function automatic bw_stages_t lpm_node_walk_stages(input int macros);
    if (macros >= 256) return '{addr: 2'd1, read: 2'd2, ecc: 1'b1};
    return LPM_A1;
  endfunction

  function automatic bw_stages_t lpm_array_stages(input int bank, input int depth,
                                                  input int data_w);
    int         kind;
    int         macros;
    int         tiles;
    bw_stages_t st;
    kind   = sram_kind(depth, secded_w(data_w), 1);
    macros = sram_macros(kind, depth, secded_w(data_w), 1);
    tiles  = sram_tiles(kind, depth);
    st     = LPM_A1;
    if (bank == int'(BK_LPM_L0)) begin
      if (tiles >= 64) st.read = 2'd1;
    end else if (is_lpm_walk_bank(bank)) begin
      st = lpm_node_walk_stages(macros);
    end else if (macros >= 256) begin
      st = '{addr: 2'd1, read: 2'd3, ecc: 1'b1};
    end else if (macros >= 48 || tiles >= 64) begin
      st.read = 2'd1;
    end
    return st;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // Stages of one bank given its RAM wrapper's geometry. Banks that one
  // lookup reads in the same cycle have the same geometry, so they match.
  // The stage test build keeps its chosen stages on every bank that the
  // geometry rule leaves without one, trie arrays included.
  function automatic bw_stages_t tbl_stages(input int bank, input int depth, input int data_w,
                                            input int cols);
    bw_stages_t st;
    st = geometry_stages(depth, cols * secded_w(data_w), cols);
`ifdef BW_STAGE_TEST
    if (st == NO_STAGES) return test_stages(bank);
`endif
    st = acl_leaf_stages(bank, st, depth * cols * secded_w(data_w) > SRAM_FLOP_BITS);
    if (is_lpm_walk_bank(bank) || is_lpm_pfx_bank(bank)) begin
      st = lpm_array_stages(bank, depth, data_w);
    end
    return st;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // cycles from a bank access to its corrected word
  function automatic int tbl_lat(input int bank, input int depth, input int data_w, input int cols);
    bw_stages_t st;
    st = tbl_stages(bank, depth, data_w, cols);
    return 1 + int'(st.addr) + int'(st.read) + int'(st.ecc);
  endfunction

  // ===========================================================================
  // Unit latencies of a build, from the bank access latencies
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  // A prefix word is decoded a cycle after it arrives, or straight from the
  // correction register of a bank that has one.
  function automatic int lpm_pfx_lat(input int bank, input int depth, input int data_w);
    bw_stages_t st;
    st = tbl_stages(bank, depth, data_w, 1);
    return tbl_lat(bank, depth, data_w, 1) + (st.ecc ? 0 : 1);
  endfunction

  // Field select and hash partial sums, then fold and mix. The profile and VRF
  // words are read during the parse and take no key build cycle.
  function automatic int lat_key(input bw_cfg_t cfg);
    return 2;
  endfunction

  // last trie stage of a family, whose walk array is left out
  function automatic int lpm_last_stage(input logic ipv6);
    return ipv6 ? LPM_STAGES : LPM_V4_STAGES;
  endfunction

  // walk and prefix arrays of trie level 0 to 15 of a family
  function automatic int lpm_walk_bank(input int level, input logic ipv6);
    if (level == 0) return int'(BK_LPM_L0);
    return int'(bk_lpm_node(level, ipv6));
  endfunction

  function automatic int lpm_pfx_bank(input int level, input logic ipv6);
    if (level == 0) return int'(BK_LPM_L0P);
    return int'(bk_lpm_pfx(level, ipv6));
  endfunction

  // Cycles from the access of a walk word to that of the next level, which
  // the decode addresses in the cycle the word arrives. The last stage of a
  // family has no walk array, and its walk ends at the access.
  function automatic int lpm_walk_cycles(input bw_cfg_t cfg, input int level, input logic ipv6);
    int bank;
    if (level >= lpm_last_stage(ipv6)) return 0;
    bank = lpm_walk_bank(level, ipv6);
    return tbl_lat(bank, bank_ram_rows(cfg, bank), bank_width(BANK_W'(bank)), 1);
  endfunction

  // cycles from the access of a prefix word to its match cycle
  function automatic int lpm_pfx_cycles(input bw_cfg_t cfg, input int level, input logic ipv6);
    int bank;
    bank = lpm_pfx_bank(level, ipv6);
    return lpm_pfx_lat(bank, bank_ram_rows(cfg, bank), bank_width(BANK_W'(bank)));
  endfunction

  // Rows of one macro tile of a trie array, the span of the rank add. The
  // walk and prefix arrays of a stage are read at the row after the same
  // add, so their tiles must have the same rows.
  function automatic int lpm_tile_rows(input int depth, input int width);
    return secded_tile_rows(depth, width);
  endfunction

  // access cycle of a level of a family, counted from the level-0 access
  function automatic int lpm_access_cycle(input bw_cfg_t cfg, input int level, input logic ipv6);
    int cycle;
    cycle = 0;
    for (int k = 0; k < level; k++) begin
      cycle += lpm_walk_cycles(cfg, k, ipv6);
    end
    return cycle;
  endfunction

  // The best match of a walk travels this many cycles behind it. The match
  // of a level is taken in the cycle its walk decodes plus the lag, so the
  // lag covers the slowest prefix array relative to its own walk array.
  function automatic int lpm_lag(input bw_cfg_t cfg, input logic ipv6);
    int lag;
    lag = 0;
    for (int level = 0; level <= lpm_last_stage(ipv6); level++) begin
      if (lpm_pfx_cycles(cfg, level, ipv6) - lpm_walk_cycles(cfg, level, ipv6) > lag) begin
        lag = lpm_pfx_cycles(cfg, level, ipv6) - lpm_walk_cycles(cfg, level, ipv6);
      end
    end
    return lag;
  endfunction

  // cycle in which the best match of a walk is complete
  function automatic int lpm_walk_done(input bw_cfg_t cfg, input logic ipv6);
    return lpm_access_cycle(cfg, lpm_last_stage(ipv6), ipv6) + lpm_lag(cfg, ipv6);
  endfunction

  // Both walks meet in this cycle, the access of the result array
  function automatic int lpm_meet(input bw_cfg_t cfg);
    return (lpm_walk_done(cfg, 1'b1) > lpm_walk_done(cfg, 1'b0)) ? lpm_walk_done(cfg, 1'b1) :
        lpm_walk_done(cfg, 1'b0);
  endfunction

  // cycles the match and error state of a walk wait for the other walk
  function automatic int lpm_meet_wait(input bw_cfg_t cfg, input logic ipv6);
    return lpm_meet(cfg) - lpm_walk_done(cfg, ipv6);
  endfunction

  // the meeting cycle, then the result read and the output register
  function automatic int lat_lpm(input bw_cfg_t cfg);
    return lpm_meet(cfg) + tbl_lat(int'(BK_LPM_RES), bank_ram_rows(cfg, int'(BK_LPM_RES)),
                                   bank_width(BK_LPM_RES), 1) + 1;
  endfunction

  function automatic int lat_ecmp(input bw_cfg_t cfg);
    int stages;
    int leaves;
    int levels;
    int bank;
    int slowest;
    stages  = (int'(cfg.ecmp_members) + ECMP_PER_STAGE - 1) / ECMP_PER_STAGE;
    leaves  = (stages > 1) ? stages * ECMP_PER_STAGE : int'(cfg.ecmp_members);
    levels  = (leaves > 2) ? $clog2(leaves) : 1;
    slowest = 0;
    for (int k = 0; k < stages; k++) begin
      bank    = tbl_lat(int'(bk_ecmp(k)), 2 * int'(cfg.ecmp_groups), $bits(bw_member_word_t), 1);
      slowest = (bank > slowest) ? bank : slowest;
    end
    // member banks, read register, two score cycles, then the maximum
    // tree at two levels a cycle
    return slowest + 1 + 2 + (levels + 1) / 2;
  endfunction

  // Cycles of ACL level k, node access to the next level's. The node word is
  // registered, its predicates are registered, and the child is selected. The
  // hash descriptor is read beside the node, and the row is formed and
  // registered in the cycle its corrected word arrives, so the hash read can
  // start L_D + 1 cycles after the node read and overlap it.
  function automatic int acl_level_cycles(input bw_cfg_t cfg, input int level);
    int node_lat;
    int hash_lat;
    int desc_lat;
    int bank;
    bank     = int'(bk_acl_node(level));
    node_lat = tbl_lat(bank, bank_ram_rows(cfg, bank), bank_width(BANK_W'(bank)), 1);
    bank     = int'(bk_acl_hash(level));
    hash_lat = tbl_lat(bank, bank_ram_rows(cfg, bank), bank_width(BANK_W'(bank)), 1);
    bank     = int'(bk_acl_desc(level));
    desc_lat = tbl_lat(bank, bank_ram_rows(cfg, bank), bank_width(BANK_W'(bank)), 1);
    return (node_lat + 2 > desc_lat + hash_lat + 2) ? node_lat + 2 : desc_lat + hash_lat + 2;
  endfunction

  // Root read and pointer register, then the eight levels, then the output
  // register. The root is read beside the parse result at t_key, and the
  // keys join at the level-0 node read.
  function automatic int lat_acl_walk(input bw_cfg_t cfg);
    int cycles;
    int bank;
    bank = int'(BK_ACL_ROOT);
    cycles = 2 +
        tbl_lat(bank, bank_ram_rows(cfg, bank), bank_width(BANK_W'(bank)), bank_ram_cols(bank));
    for (int k = 0; k < ACL_LEVELS; k++) begin
      cycles += acl_level_cycles(cfg, k);
    end
    return cycles;
  endfunction

  // The slot banks of a leaf are read in one cycle and share the largest
  // latency of the group. Compares and three select rounds follow.
  function automatic int lat_acl_bucket(input bw_cfg_t cfg);
    int lat;
    int slot_lat;
    int bank;
    lat = 1;
    for (int j = 0; j < ACL_SLOTS; j++) begin
      bank = int'(bk_acl_leaf(j));
      slot_lat =
          tbl_lat(bank, bank_ram_rows(cfg, bank), bank_width(BANK_W'(bank)), bank_ram_cols(bank));
      if (slot_lat > lat) lat = slot_lat;
    end
    return lat + 5;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // cycle of each pipeline point, counted from the input register
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int t_key(input bw_cfg_t cfg);
    return LAT_ADMIT + LAT_PARSE;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // route key, registered once after the parse result
  function automatic int t_lpm(input bw_cfg_t cfg);
    return t_key(cfg) + 1;
  endfunction

  function automatic int t_lookup(input bw_cfg_t cfg);
    return t_key(cfg) + lat_key(cfg);
  endfunction

  // LPM result
  function automatic int t_route(input bw_cfg_t cfg);
    return t_lpm(cfg) + lat_lpm(cfg);
  endfunction

  // The EM branch, keyed a cycle later, times its tail to end here, a cycle
  // ahead of the LPM, so that route selection can settle all but the LPM hit
  function automatic int t_em(input bw_cfg_t cfg);
    return t_route(cfg) - 1;
  endfunction

  // ECMP reads its member banks in the cycle of the LPM result
  function automatic int t_ecmp(input bw_cfg_t cfg);
    return t_route(cfg);
  endfunction

  // final resolution waits for the later of the ECMP and ACL branches
  function automatic int t_final(input bw_cfg_t cfg);
    int acl_done;
    acl_done = t_key(cfg) + lat_acl_walk(cfg) + lat_acl_bucket(cfg);
    return (t_ecmp(cfg) + lat_ecmp(cfg) > acl_done) ? t_ecmp(cfg) + lat_ecmp(cfg) : acl_done;
  endfunction

  function automatic int t_bucket(input bw_cfg_t cfg);
    return t_key(cfg) + lat_acl_walk(cfg);
  endfunction

  function automatic int t_acl_done(input bw_cfg_t cfg);
    return t_bucket(cfg) + lat_acl_bucket(cfg);
  endfunction

  // The ACL part of the block latency, the cycle of m_res_tvalid if the ACL
  // result were the last to arrive, must stay within the block limit by
  // itself at every build.
  localparam int LAT_BLOCK_LIMIT = 64;

  function automatic int lat_acl_branch(input bw_cfg_t cfg);
    return t_acl_done(cfg) + 2;
  endfunction

  // ===========================================================================
  // Bank geometry and initialization length
  // ===========================================================================

  // rows of a bank's RAM wrapper, zero for the stashes and absent banks
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int bank_ram_rows(input bw_cfg_t cfg, input int bank);
    int stages;
    stages = (int'(cfg.ecmp_members) + ECMP_PER_STAGE - 1) / ECMP_PER_STAGE;
    if (bank == int'(BK_PROFILE)) return 2 * cfg.ports;
    if (bank == int'(BK_VRF)) return 2 << cfg.vrf_bits;
    if (is_lpm_absent_bank(bank)) return 0;
    if (is_lpm_v6_shallow_bank(bank)) return 1 << cfg.lpm_deep_aw;
    if (bank >= int'(BK_ACL_DESC0) && bank < int'(BK_ACL_DESC0) + ACL_LEVELS)
      return 2 << cfg.acl_desc_aw;
    if (bank == int'(BK_LPM_L0) || bank == int'(BK_LPM_L0P)) return 1 << (2 + cfg.vrf_bits + 8);
    if (bank == int'(BK_LPM_N1) || bank == int'(BK_LPM_P1)) return 1 << cfg.lpm_n1_aw;
    if (bank == int'(BK_LPM_N1) + 1 || bank == int'(BK_LPM_P1) + 1) return 1 << cfg.lpm_n2_aw;
    if (bank == int'(BK_LPM_N1) + 2 || bank == int'(BK_LPM_P1) + 2) return 1 << cfg.lpm_n3_aw;
    if (bank > int'(BK_LPM_N1) + 2 && bank < int'(BK_LPM_RES)) return 1 << cfg.lpm_deep_aw;
    if (bank > int'(BK_LPM_P1) + 2 && bank < int'(BK_LPM_P1) + LPM_STAGES)
      return 1 << cfg.lpm_deep_aw;
    if (bank == int'(BK_LPM_RES)) return 1 << cfg.lpm_res_aw;
    if (bank == int'(BK_EM_H0) || bank == int'(BK_EM_H1)) return 1 << cfg.em_host_aw;
    if (bank == int'(BK_EM_F0) || bank == int'(BK_EM_F1)) return 1 << cfg.em_flow_aw;
    if (bank == int'(BK_ACL_ROOT)) return 2 * cfg.acl_tables;
    if (bank >= int'(BK_ACL_NODE0) && bank < int'(BK_ACL_HASH0)) return 1 << cfg.acl_node_aw;
    if (bank >= int'(BK_ACL_HASH0) && bank < int'(BK_ACL_LEAF0)) return 1 << cfg.acl_hash_aw;
    if (bank >= int'(BK_ACL_LEAF0) && bank < int'(BK_ECMP0)) return 1 << cfg.acl_leaf_aw;
    if (bank >= int'(BK_ECMP0) && bank < int'(BK_ECMP0) + stages) return 2 * cfg.ecmp_groups;
    return 0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int bank_ram_cols(input int bank);
    if (bank >= int'(BK_EM_H0) && bank <= int'(BK_EM_F1)) return EM_WAYS;
    return 1;
  endfunction

  // Operation addresses of a bank, zero for a bank the build leaves out. EM
  // choice banks count {bucket, way} addresses and the stashes their entries.
  function automatic int unsigned bank_op_depth(input bw_cfg_t cfg, input int bank);
    if (bank == int'(BK_EM_HSTASH) || bank == int'(BK_EM_FSTASH)) return cfg.em_stash;
    return bank_ram_rows(cfg, bank) * bank_ram_cols(bank);
  endfunction

  // The sweep clears one row of every tile per cycle, so it lasts as long as
  // the deepest tile of the build.
  function automatic int init_rows(input bw_cfg_t cfg);
    int rows;
    int cols;
    int width;
    int deepest;
    deepest = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      rows  = bank_ram_rows(cfg, b);
      cols  = bank_ram_cols(b);
      width = cols * secded_w(bank_width(BANK_W'(b)));
      if (rows > 0 && sram_tile_depth(rows, width, cols) > deepest) begin
        deepest = sram_tile_depth(rows, width, cols);
      end
    end
    return deepest;
  endfunction

  // ===========================================================================
  // Hash functions shared by key build and the tables
  // ===========================================================================

  localparam logic [31:0] CRC_POLY_H0 = 32'h04C1_1DB7;
  localparam logic [31:0] CRC_POLY_H1 = 32'h1EDC_6F41;
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam int MOP_FIFO_DEPTH = 4;

  // MSB-first shift register, no reflection, no final inversion
  function automatic logic [31:0] crc32_bits(input logic [31:0] poly, input logic [31:0] init,
                                             input logic [511:0] bits, input int n);
    logic [31:0] crc;
    logic        fb;
    crc = init;
    for (int i = 511; i >= 0; i--) begin
      if (i < n) begin
        fb  = crc[31] ^ bits[i];
        crc = {crc[30:0], 1'b0} ^ (fb ? poly : 32'h0);
      end
    end
    return crc;
  endfunction

endpackage
