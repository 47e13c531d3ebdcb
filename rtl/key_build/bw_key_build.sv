// =============================================================================
// bw_key_build.sv : profiles, VRF table, lookup keys and hashes
// =============================================================================

module bw_key_build #(
    parameter bw_pkg::bw_cfg_t CFG         = bw_pkg::BW_CFG_DEFAULT,
    parameter type             parse_t     = bw_pkg::bw_parse_t,
    parameter type             keys_t      = bw_pkg::bw_keys_t,
    parameter type             route_key_t = bw_pkg::bw_route_key_t,
    parameter type             mop_t       = bw_pkg::bw_mop_t,
    parameter type             rd_ret_t    = bw_pkg::bw_rd_ret_t
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  bw_pkg::bw_init_t                          init_i,
    input  mop_t                                      mop_i,
    output logic                [  bw_pkg::BANKS-1:0] done_o,
    output rd_ret_t                                   rd_ret_o,
    output bw_pkg::bw_ecc_evt_t                       ecc_evt_o,
    input  logic                [ bw_pkg::TKEY_W-1:0] tkey_i,
    input  bw_pkg::bw_slot_t                          adm_slot_i,
    input  logic                [ bw_pkg::PORT_W-1:0] adm_port_i,
    input  logic                [bw_pkg::EPOCH_W-1:0] epoch_i,
    input  bw_pkg::bw_slot_t                          slot_i,
    input  parse_t                                    parse_i,
    output bw_pkg::bw_profile_t                       profile_o,
    output bw_pkg::bw_slot_t                          lpm_slot_o,
    output route_key_t                                lpm_key_o,
    output bw_pkg::bw_slot_t                          slot_o,
    output keys_t                                     keys_o
);

  import bw_pkg::*;

  localparam int PORT_AW = $clog2(CFG.ports);
  localparam int PROFILE_ROWS = bank_ram_rows(CFG, int'(BK_PROFILE));
  localparam int PROFILE_WORD_W = bank_width(BK_PROFILE);
  localparam int PROFILE_LAT = tbl_lat(int'(BK_PROFILE), PROFILE_ROWS, PROFILE_WORD_W, 1);
  localparam int VRF_AW = CFG.vrf_bits;
  localparam int VRF_ROWS = bank_ram_rows(CFG, int'(BK_VRF));
  localparam int VRF_WORD_W = bank_width(BK_VRF);
  localparam int VRF_LAT = tbl_lat(int'(BK_VRF), VRF_ROWS, VRF_WORD_W, 1);
  localparam int TABLE_HOLD = LAT_PARSE - PROFILE_LAT - VRF_LAT - 1;
  localparam int CHUNK = 64;
  localparam int HOST_BITS = 137;

  localparam int FLOW_BITS = 305;
  localparam int RSS_BITS = 288;
  localparam int RSS_KEY_W = RSS_BITS + HASH_W - 1;
  localparam logic [7:0] PROTO_TCP = 8'd6;
  localparam logic [7:0] PROTO_UDP = 8'd17;

  // ===========================================================================
  // Layer fields used by the keys
  // ===========================================================================

  typedef struct packed {
    logic         ipv4;
    logic         ipv6;
    logic         src_v;
    logic [127:0] src;
    logic         dst_v;
    logic [127:0] dst;
    logic         proto_v;
    logic [7:0]   proto;
    logic         dscp_v;
    logic [5:0]   dscp;
    logic         is_frag;
    logic         sport_v;
    logic [15:0]  sport;
    logic         dport_v;
    logic [15:0]  dport;
    logic         tcp_flags_v;
    logic [7:0]   tcp_flags;
    logic         icmp_v;
    logic [7:0]   icmp_type;
    logic [7:0]   icmp_code;
  } layer_t;

  // link-layer fields, TTL and fragment details feed no key
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic layer_t layer_of(input bw_fields_t fields);
    layer_t layer;
    layer.ipv4        = fields.ipv4;
    layer.ipv6        = fields.ipv6;
    layer.src_v       = fields.src_v;
    layer.src         = fields.src;
    layer.dst_v       = fields.dst_v;
    layer.dst         = fields.dst;
    layer.proto_v     = fields.proto_v;
    layer.proto       = fields.proto;
    layer.dscp_v      = fields.dscp_v;
    layer.dscp        = fields.dscp;
    layer.is_frag     = fields.is_frag;
    layer.sport_v     = fields.sport_v;
    layer.sport       = fields.sport;
    layer.dport_v     = fields.dport_v;
    layer.dport       = fields.dport;
    layer.tcp_flags_v = fields.tcp_flags_v;
    layer.tcp_flags   = fields.tcp_flags;
    layer.icmp_v      = fields.icmp_v;
    layer.icmp_type   = fields.icmp_type;
    layer.icmp_code   = fields.icmp_code;
    return layer;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // source above destination, so the symmetric hash swaps them
  function automatic logic reversed(input logic [127:0] src, input logic [127:0] dst,
                                    input logic [15:0] sport, input logic [15:0] dport);
    return (src > dst) || ((src == dst) && (sport > dport));
  endfunction

  // ===========================================================================
  // Profile bank, read at admission
  // ===========================================================================

  logic             profile_go;
  logic             profile_lk;
  logic [PORT_AW:0] profile_addr;
  logic             unused_port;

  // the profile row needs only the low port bits
  assign unused_port  = ^adm_port_i;

  assign profile_go   = adm_slot_i.maint && adm_slot_i.mask[BK_PROFILE];
  assign profile_lk   = adm_slot_i.hdr;
  assign profile_addr = {adm_slot_i.version, adm_port_i[PORT_AW-1:0]};

  logic    [       0:0][PROFILE_WORD_W-1:0] profile_rdata;
  logic    [       0:0]                     profile_sbe;
  logic    [       0:0]                     profile_dbe;
  logic                                     profile_done;
  rd_ret_t                                  profile_ret;
  logic                                     profile_err_sbe;
  logic                                     profile_err_dbe;
  logic    [ADDR_W-1:0]                     profile_err_addr;
  logic                                     unused_profile_sbe;

  assign unused_profile_sbe = profile_sbe[0];

  bw_tbl_bank #(
      .BANK    (int'(BK_PROFILE)),
      .DEPTH   (PROFILE_ROWS),
      .DATA_W  (PROFILE_WORD_W),
      .mop_t   (mop_t),
      .rd_ret_t(rd_ret_t)
  ) u_profile (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_i    (init_i),
      .mop_i     (mop_i),
      .mnt_go_i  (profile_go),
      .lk_en_i   (profile_lk),
      .lk_addr_i (profile_addr),
      .rdata_o   (profile_rdata),
      .sbe_o     (profile_sbe),
      .dbe_o     (profile_dbe),
      .done_o    (profile_done),
      .rd_ret_o  (profile_ret),
      .err_sbe_o (profile_err_sbe),
      .err_dbe_o (profile_err_dbe),
      .err_addr_o(profile_err_addr)
  );

  // ===========================================================================
  // Profile word register
  // ===========================================================================

  typedef struct packed {
    bw_profile_t  profile;
    logic         profile_dbe;
    bw_vrf_word_t vrf_word;
    logic         vrf_dbe;
  } table_t;

  bw_slot_t    profile_slot;
  bw_slot_t    vrf_slot;
  bw_profile_t profile_q;
  logic        profile_dbe_q;

  bw_slot_delay #(
      .CYCLES(PROFILE_LAT)
  ) u_profile_slot (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (adm_slot_i),
      .dout (profile_slot)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vrf_slot      <= '0;
      profile_dbe_q <= 1'b0;
    end else begin
      vrf_slot      <= profile_slot;
      profile_dbe_q <= profile_slot.hdr && profile_dbe[0];
    end
  end

  always_ff @(posedge clk) begin
    profile_q <= bw_profile_t'(profile_rdata[0]);
  end

  // ===========================================================================
  // VRF bank, read after the profile
  // ===========================================================================

  logic            vrf_go;
  logic            vrf_lk;
  logic [VRF_AW:0] vrf_addr;

  assign vrf_go   = vrf_slot.maint && vrf_slot.mask[BK_VRF];
  assign vrf_lk   = vrf_slot.hdr;
  assign vrf_addr = {vrf_slot.version, profile_q.vrf[VRF_AW-1:0]};

  logic    [       0:0][VRF_WORD_W-1:0] vrf_rdata;
  logic    [       0:0]                 vrf_sbe;
  logic    [       0:0]                 vrf_dbe;
  logic                                 vrf_done;
  rd_ret_t                              vrf_ret;
  logic                                 vrf_err_sbe;
  logic                                 vrf_err_dbe;
  logic    [ADDR_W-1:0]                 vrf_err_addr;
  logic                                 unused_vrf_sbe;

  assign unused_vrf_sbe = vrf_sbe[0];

  bw_tbl_bank #(
      .BANK    (int'(BK_VRF)),
      .DEPTH   (VRF_ROWS),
      .DATA_W  (VRF_WORD_W),
      .mop_t   (mop_t),
      .rd_ret_t(rd_ret_t)
  ) u_vrf (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_i    (init_i),
      .mop_i     (mop_i),
      .mnt_go_i  (vrf_go),
      .lk_en_i   (vrf_lk),
      .lk_addr_i (vrf_addr),
      .rdata_o   (vrf_rdata),
      .sbe_o     (vrf_sbe),
      .dbe_o     (vrf_dbe),
      .done_o    (vrf_done),
      .rd_ret_o  (vrf_ret),
      .err_sbe_o (vrf_err_sbe),
      .err_dbe_o (vrf_err_dbe),
      .err_addr_o(vrf_err_addr)
  );

  // ===========================================================================
  // Table words held for the parse result
  // ===========================================================================

  logic        [VRF_LAT-1:0] vrf_hdr_line;
  bw_profile_t               profile_at_vrf;
  logic                      profile_dbe_at_vrf;
  table_t                    table_d;
  table_t                    table_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vrf_hdr_line <= '0;
    end else begin
      vrf_hdr_line[0] <= vrf_slot.hdr;
      for (int s = 1; s < VRF_LAT; s++) begin
        vrf_hdr_line[s] <= vrf_hdr_line[s-1];
      end
    end
  end

  bw_delay #(
      .data_t(logic [PROFILE_WORD_W:0]),
      .CYCLES(VRF_LAT)
  ) u_profile_hold (
      .clk (clk),
      .din ({profile_q, profile_dbe_q}),
      .dout({profile_at_vrf, profile_dbe_at_vrf})
  );

  assign table_d.profile     = profile_at_vrf;
  assign table_d.profile_dbe = profile_dbe_at_vrf;
  assign table_d.vrf_word    = bw_vrf_word_t'(vrf_rdata[0]);
  assign table_d.vrf_dbe     = vrf_hdr_line[VRF_LAT-1] && vrf_dbe[0];

  bw_delay #(
      .data_t(table_t),
      .CYCLES(TABLE_HOLD)
  ) u_table_hold (
      .clk (clk),
      .din (table_d),
      .dout(table_q)
  );

  // The ACL root needs only the table of the profile, so the ACL walk reads
  // it beside the parse result, ahead of the keys.
  assign profile_o = table_q.profile;

  // ===========================================================================
  // Stage 0: layer select, exception, keys, default route
  // ===========================================================================

  bw_profile_t              profile;
  bw_vrf_word_t             vrf_word;
  layer_t                   outer;
  layer_t                   inner_fields;
  logic                     inner;
  layer_t                   sel;
  logic         [EXC_W-1:0] exc;
  logic                     exc_inner;
  logic                     has_ip;
  logic                     key_ok;
  logic                     default_ok;
  logic                     swap_outer;
  logic                     swap_inner;
  logic                     swap;
  logic                     unused_parse;
  keys_t                    keys_d;

  // the parser's walk count, length and VXLAN VNI are not keyed on
  assign unused_parse = ^{parse_i.vni, parse_i.steps, parse_i.pkt_len};

  assign profile = table_q.profile;
  assign vrf_word = table_q.vrf_word;
  assign outer = layer_of(parse_i.outer);
  assign inner_fields = layer_of(parse_i.inner);
  assign inner = profile.inner_key && parse_i.vxlan_v;
  assign sel = inner ? inner_fields : outer;
  assign has_ip = sel.ipv4 || sel.ipv6;

  // Compare both field sets and select afterwards. The 128-bit comparison is
  // the longest path of the stage, so it must not wait for the select.
  assign swap_outer = reversed(outer.src, outer.dst, outer.sport, outer.dport);
  assign swap_inner = reversed(
      inner_fields.src, inner_fields.dst, inner_fields.sport, inner_fields.dport
  );
  assign swap = profile.sym_hash && (inner ? swap_inner : swap_outer);

  // applied exception
  always_comb begin
    exc       = '0;
    exc_inner = 1'b0;
    if (parse_i.outer_exc != '0) begin
      exc = parse_i.outer_exc;
    end else if (inner && (parse_i.inner_exc != '0)) begin
      exc       = parse_i.inner_exc;
      exc_inner = 1'b1;
    end
  end

  assign key_ok     = slot_i.hdr && (exc == '0);
  assign default_ok = key_ok && has_ip;

  // key bundle
  always_comb begin
    keys_d                 = '0;

    keys_d.meta.port       = parse_i.port;
    keys_d.meta.epoch      = epoch_i;
    keys_d.meta.exc        = exc;
    keys_d.meta.exc_inner  = exc_inner;
    keys_d.meta.exc_action = profile.exc_action;
    keys_d.meta.def_action = profile.def_action;
    keys_d.meta.def_qos    = profile.def_qos;
    keys_d.meta.def_nh     = profile.def_nh;

    if (default_ok) begin
      keys_d.meta.vrf_default = sel.ipv6 ? vrf_word.v6_default : vrf_word.v4_default;
    end

    // the profile bank is named first when both words are uncorrectable
    keys_d.meta.kb_dbe = slot_i.hdr && (table_q.profile_dbe || table_q.vrf_dbe);
    if (table_q.profile_dbe) begin
      keys_d.meta.kb_dbe_bank = BK_PROFILE;
    end else if (table_q.vrf_dbe) begin
      keys_d.meta.kb_dbe_bank = BK_VRF;
    end

    keys_d.route_key.valid = key_ok && sel.dst_v && has_ip;
    keys_d.route_key.ipv6 = sel.ipv6;
    keys_d.route_key.vrf = profile.vrf;
    keys_d.route_key.dst = sel.dst;
    keys_d.host_key = keys_d.route_key;

    keys_d.flow_key.valid = key_ok && sel.src_v && sel.dst_v && sel.sport_v && sel.dport_v
                            && sel.proto_v;
    keys_d.flow_key.vrf = profile.vrf;
    keys_d.flow_key.ipv6 = sel.ipv6;
    keys_d.flow_key.src = sel.src;
    keys_d.flow_key.dst = sel.dst;
    keys_d.flow_key.sport = sel.sport;
    keys_d.flow_key.dport = sel.dport;
    keys_d.flow_key.proto = sel.proto;

    keys_d.acl_valid = key_ok && profile.acl_en;
    keys_d.acl_table = profile.acl_table;

    keys_d.acl_key.v[AF_SRC] = sel.src_v;
    keys_d.acl_key.src = sel.src;
    keys_d.acl_key.v[AF_DST] = sel.dst_v;
    keys_d.acl_key.dst = sel.dst;
    if (sel.icmp_v) begin
      keys_d.acl_key.v[AF_SPORT] = 1'b1;
      keys_d.acl_key.sport       = {8'h00, sel.icmp_type};
      keys_d.acl_key.v[AF_DPORT] = 1'b1;
      keys_d.acl_key.dport       = {8'h00, sel.icmp_code};
    end else begin
      keys_d.acl_key.v[AF_SPORT] = sel.sport_v;
      keys_d.acl_key.sport       = sel.sport;
      keys_d.acl_key.v[AF_DPORT] = sel.dport_v;
      keys_d.acl_key.dport       = sel.dport;
    end
    keys_d.acl_key.v[AF_PROTO]    = sel.proto_v;
    keys_d.acl_key.proto          = sel.proto;
    keys_d.acl_key.v[AF_DSCP]     = sel.dscp_v;
    keys_d.acl_key.dscp           = sel.dscp;
    keys_d.acl_key.v[AF_TCPFLAGS] = sel.tcp_flags_v;
    keys_d.acl_key.tcp_flags      = sel.tcp_flags;
    keys_d.acl_key.v[AF_INPORT]   = 1'b1;
    keys_d.acl_key.inport         = parse_i.port;
    keys_d.acl_key.v[AF_FLAGS]    = has_ip;
    keys_d.acl_key.flags          = {sel.ipv6, sel.is_frag};
  end

  // ===========================================================================
  // Hash inputs
  // ===========================================================================

  logic [        127:0] rss_src;
  logic [        127:0] rss_dst;
  logic [         15:0] rss_sport;
  logic [         15:0] rss_dport;
  logic                 rss_l4;
  logic [         31:0] rss_ports;
  logic [ RSS_BITS-1:0] rss_data;
  logic [   TKEY_W-1:0] rss_key;
  logic                 unused_rss_key;
  logic [HOST_BITS-1:0] host_data;
  logic [FLOW_BITS-1:0] flow_data;

  assign rss_src = swap ? sel.dst : sel.src;
  assign rss_dst = swap ? sel.src : sel.dst;
  assign rss_sport = swap ? sel.dport : sel.sport;
  assign rss_dport = swap ? sel.sport : sel.dport;
  assign rss_l4    = sel.sport_v && sel.dport_v && sel.proto_v
                     && ((sel.proto == PROTO_TCP) || (sel.proto == PROTO_UDP));
  assign rss_ports = rss_l4 ? {rss_sport, rss_dport} : '0;

  always_comb begin
    rss_data = '0;
    if (sel.ipv6) begin
      rss_data = {rss_src, rss_dst, rss_ports};
    end else if (sel.ipv4) begin
      rss_data[RSS_BITS-1-:96] = {rss_src[127:96], rss_dst[127:96], rss_ports};
    end
  end

  // key byte 0 leads the bit stream
  for (genvar k = 0; k < TKEY_BYTES; k++) begin : g_rss_key
    assign rss_key[TKEY_W-1-8*k-:8] = tkey_i[8*k+:8];
  end

  // the last key bit would only meet a 289th input bit
  assign unused_rss_key = rss_key[0];

  assign host_data = {profile.vrf, sel.ipv6, sel.dst};
  assign flow_data = FLOW_BITS'({
    profile.vrf, sel.ipv6, sel.src, sel.dst, sel.sport, sel.dport, sel.proto
  });

  // ===========================================================================
  // Hash networks, stage 0 partial sums, stage 1 fold and bucket mix
  // ===========================================================================

  logic [   HASH_W-1:0] rss_hash;
  logic [EM_HASH_W-1:0] host_h0;
  logic [EM_HASH_W-1:0] host_h1;
  logic [EM_HASH_W-1:0] flow_h0;
  logic [EM_HASH_W-1:0] flow_h1;

  bw_key_toeplitz #(
      .IN_W (RSS_BITS),
      .OUT_W(HASH_W),
      .CHUNK(CHUNK)
  ) u_rss (
      .clk   (clk),
      .data_i(rss_data),
      .key_i (rss_key[TKEY_W-1-:RSS_KEY_W]),
      .hash_o(rss_hash)
  );

  bw_key_crc #(
      .POLY (CRC_POLY_H0),
      .INIT (CRC_INIT),
      .N    (HOST_BITS),
      .FUNC (0),
      .OUT_W(EM_HASH_W),
      .CHUNK(CHUNK)
  ) u_host_h0 (
      .clk   (clk),
      .data_i(host_data),
      .hash_o(host_h0)
  );

  bw_key_crc #(
      .POLY (CRC_POLY_H1),
      .INIT (CRC_INIT),
      .N    (HOST_BITS),
      .FUNC (1),
      .OUT_W(EM_HASH_W),
      .CHUNK(CHUNK)
  ) u_host_h1 (
      .clk   (clk),
      .data_i(host_data),
      .hash_o(host_h1)
  );

  bw_key_crc #(
      .POLY (CRC_POLY_H0),
      .INIT (CRC_INIT),
      .N    (FLOW_BITS),
      .FUNC (2),
      .OUT_W(EM_HASH_W),
      .CHUNK(CHUNK)
  ) u_flow_h0 (
      .clk   (clk),
      .data_i(flow_data),
      .hash_o(flow_h0)
  );

  bw_key_crc #(
      .POLY (CRC_POLY_H1),
      .INIT (CRC_INIT),
      .N    (FLOW_BITS),
      .FUNC (3),
      .OUT_W(EM_HASH_W),
      .CHUNK(CHUNK)
  ) u_flow_h1 (
      .clk   (clk),
      .data_i(flow_data),
      .hash_o(flow_h1)
  );

  // ===========================================================================
  // Stage 1 registers, route key for the LPM
  // ===========================================================================

  bw_slot_t s1_slot;
  keys_t    s1_keys;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_slot <= '0;
    end else begin
      s1_slot <= slot_i;
    end
  end

  always_ff @(posedge clk) begin
    s1_keys <= keys_d;
  end

  // the LPM needs no hash, so it starts a cycle early
  assign lpm_slot_o = s1_slot;
  assign lpm_key_o  = s1_keys.route_key;

  // ===========================================================================
  // Stage 1: fold and mix, output registers
  // ===========================================================================

  bw_slot_t s2_slot;
  keys_t    keys_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_slot <= '0;
    end else begin
      s2_slot <= s1_slot;
    end
  end

  always_ff @(posedge clk) begin
    keys_q           <= s1_keys;
    keys_q.host_h0   <= host_h0;
    keys_q.host_h1   <= host_h1;
    keys_q.flow_h0   <= flow_h0;
    keys_q.flow_h1   <= flow_h1;
    keys_q.meta.hash <= rss_hash;
  end

  assign slot_o = s2_slot;
  assign keys_o = keys_q;

  // ===========================================================================
  // Maintenance and ECC reporting
  // ===========================================================================

  always_comb begin
    done_o             = '0;
    done_o[BK_PROFILE] = profile_done;
    done_o[BK_VRF]     = vrf_done;
  end

  // Read return of the two banks. The valid select is kept although a bank
  // return register already drives zero while its valid bit is low.
  always_comb begin
    rd_ret_o = '0;
    if (profile_ret.valid) begin
      rd_ret_o = profile_ret;
    end else if (vrf_ret.valid) begin
      rd_ret_o = vrf_ret;
    end
  end

  bw_ecc_evt_t ecc_evt_d;

  always_comb begin
    ecc_evt_d                 = '0;
    ecc_evt_d.sbe[BK_PROFILE] = profile_err_sbe;
    ecc_evt_d.dbe[BK_PROFILE] = profile_err_dbe;
    ecc_evt_d.sbe[BK_VRF]     = vrf_err_sbe;
    ecc_evt_d.dbe[BK_VRF]     = vrf_err_dbe;
    // uncorrectable banks first
    if (profile_err_dbe || (profile_err_sbe && !vrf_err_dbe)) begin
      ecc_evt_d.bank = BK_PROFILE;
      ecc_evt_d.addr = profile_err_addr;
    end else begin
      ecc_evt_d.bank = BK_VRF;
      ecc_evt_d.addr = vrf_err_addr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_evt_o <= '0;
    end else begin
      ecc_evt_o <= ecc_evt_d;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert ((1 << PORT_AW) == CFG.ports)
    else $fatal(1, "bw_key_build: port count %0d is not a power of two", CFG.ports);
    assert (TABLE_HOLD >= 1)
    else
      $fatal(
          1,
          "bw_key_build: profile %0d and VRF %0d cycles do not fit the parse",
          PROFILE_LAT,
          VRF_LAT
      );
    assert (PROFILE_WORD_W == $bits(bw_profile_t) && VRF_WORD_W == $bits(bw_vrf_word_t))
    else $fatal(1, "bw_key_build: bank widths differ from the table words");
    assert (lat_key(CFG) == 2 && t_lpm(CFG) == t_key(CFG) + 1)
    else
      $fatal(
          1, "bw_key_build: lat_key %0d or t_lpm %0d against the pipeline", lat_key(CFG), t_lpm(CFG)
      );
  end

  property p_slot_kind;
    @(posedge clk) disable iff (!rst_n) !(adm_slot_i.hdr && adm_slot_i.maint);
  endproperty
  a_slot_kind :
  assert property (p_slot_kind);

  // The parse result must belong to the slot whose tables were read. The
  // check keeps its own reset copy of the admitted slots, because $past
  // would reach back before reset.
  bw_slot_t adm_line[LAT_PARSE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < LAT_PARSE; i++) begin
        adm_line[i] <= '0;
      end
    end else begin
      adm_line[0] <= adm_slot_i;
      for (int i = 1; i < LAT_PARSE; i++) begin
        adm_line[i] <= adm_line[i-1];
      end
    end
  end

  property p_slot_follows;
    @(posedge clk) disable iff (!rst_n) slot_i == adm_line[LAT_PARSE-1];
  endproperty
  a_slot_follows :
  assert property (p_slot_follows);

  property p_route_key_early;
    @(posedge clk) disable iff (!rst_n) slot_o.hdr |-> keys_o.route_key == $past(
        lpm_key_o
    );
  endproperty
  a_route_key_early :
  assert property (p_route_key_early);

  property p_exception_kills_keys;
    @(posedge clk) disable iff (!rst_n)
      slot_o.hdr && (keys_o.meta.exc != '0) |->
        !keys_o.acl_valid && !keys_o.route_key.valid && !keys_o.host_key.valid
        && !keys_o.flow_key.valid && !keys_o.meta.vrf_default.valid;
  endproperty
  a_exception_kills_keys :
  assert property (p_exception_kills_keys);

  property p_keys_need_header;
    @(posedge clk) disable iff (!rst_n)
      !slot_o.hdr |-> !keys_o.acl_valid && !keys_o.route_key.valid && !keys_o.flow_key.valid;
  endproperty
  a_keys_need_header :
  assert property (p_keys_need_header);

  property p_acl_profile_early;
    @(posedge clk) disable iff (!rst_n) keys_o.acl_valid |-> $past(
        profile_o.acl_en, 2
    ) && $past(
        profile_o.acl_table, 2
    ) == keys_o.acl_table;
  endproperty
  a_acl_profile_early :
  assert property (p_acl_profile_early);

  property p_dbe_bank;
    @(posedge clk) disable iff (!rst_n)
      slot_o.hdr && keys_o.meta.kb_dbe |->
        keys_o.meta.kb_dbe_bank inside {BK_PROFILE, BK_VRF};
  endproperty
  a_dbe_bank :
  assert property (p_dbe_bank);
`endif

endmodule
