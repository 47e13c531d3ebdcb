// =============================================================================
// tb_key_build.sv : key build unit testbench
// =============================================================================

module tb_key_build;

  import bw_pkg::*;

  localparam bw_cfg_t CFG = BW_CFG_MIN;
  localparam int PROFILE_ROWS = bank_ram_rows(CFG, int'(BK_PROFILE));
  localparam int VRF_ROWS = bank_ram_rows(CFG, int'(BK_VRF));
  localparam int KEY_CYCLES = LAT_PARSE + lat_key(CFG);
  localparam int LPM_CYCLES = LAT_PARSE + t_lpm(CFG) - t_key(CFG);
  localparam int PORT_AW = $clog2(CFG.ports);
  localparam int WATCHDOG = 400000;
  localparam int PROFILE_CODE = secded_w($bits(bw_profile_t));
  localparam int VRF_CODE = secded_w($bits(bw_vrf_word_t));

  localparam logic [TKEY_W-1:0] MS_KEY_BYTES =
    320'h6d5a56da255b0ec24167253d43a38fb0d0ca2bcbae7b30b477cb2da38030f20c6a42b73bbeac01fa;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  bw_init_t                  init;
  bw_mop_t                   mop;
  logic        [  BANKS-1:0] done;
  bw_rd_ret_t                rd_ret;
  bw_ecc_evt_t               ecc_evt;
  logic        [ TKEY_W-1:0] tkey;
  logic        [EPOCH_W-1:0] epoch;
  bw_slot_t                  adm_slot;
  bw_parse_t                 adm_parse;
  logic        [EPOCH_W-1:0] adm_epoch;
  bw_slot_t                  slot_in;
  bw_parse_t                 parse;
  bw_slot_t                  lpm_slot_out;
  bw_profile_t               profile_out;
  bw_route_key_t             lpm_key;
  bw_slot_t                  slot_out;
  bw_keys_t                  keys;
  int                        cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // The parser's place: the slot reaches the unit twice, at admission with
  // its port and LAT_PARSE cycles later with the parse result.
  typedef struct packed {
    bw_slot_t            slot;
    bw_parse_t           parse;
    logic [EPOCH_W-1:0]  epoch;
  } parse_stage_t;

  parse_stage_t parse_line[LAT_PARSE];

  initial begin
    foreach (parse_line[i]) parse_line[i] = '0;
  end

  always @(posedge clk) begin
    for (int i = LAT_PARSE - 1; i > 0; i--) parse_line[i] <= parse_line[i-1];
    parse_line[0] <= '{slot: adm_slot, parse: adm_parse, epoch: adm_epoch};
  end

  assign slot_in = parse_line[LAT_PARSE-1].slot;
  assign parse   = parse_line[LAT_PARSE-1].parse;
  assign epoch   = parse_line[LAT_PARSE-1].epoch;

  bw_key_build #(
      .CFG     (CFG),
      .parse_t (bw_parse_t),
      .keys_t     (bw_keys_t),
      .route_key_t(bw_route_key_t),
      .mop_t      (bw_mop_t),
      .rd_ret_t   (bw_rd_ret_t)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_i   (init),
      .mop_i    (mop),
      .done_o   (done),
      .rd_ret_o (rd_ret),
      .ecc_evt_o(ecc_evt),
      .tkey_i    (tkey),
      .adm_slot_i(adm_slot),
      .adm_port_i(adm_parse.port),
      .epoch_i   (epoch),
      .slot_i    (slot_in),
      .parse_i   (parse),
      .profile_o (profile_out),
      .lpm_slot_o(lpm_slot_out),
      .lpm_key_o (lpm_key),
      .slot_o    (slot_out),
      .keys_o    (keys)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  typedef enum int {
    CHECK_ALL,
    CHECK_NO_DEFAULT,
    CHECK_DBE_ONLY
  } check_e;

  typedef struct {
    bw_keys_t    keys;
    bw_profile_t profile;
    check_e      check;
    int       tag;
    int       cycle;
  } expect_t;

  typedef struct {
    logic [1:0]        kind;
    logic [ADDR_W-1:0] addr;
    logic [WORD_W-1:0] data;
  } op_t;

  op_t        profile_ops       [$];
  op_t        vrf_ops           [$];
  expect_t    expect_q          [$];
  expect_t    route_q           [$];
  expect_t    profile_q         [$];
  bw_rd_ret_t ret_q             [$];
  int         errors;
  int         checked;
  int         profile_exec;
  int         vrf_exec;
  int         profile_done_seen;
  int         vrf_done_seen;
  int         profile_pushed;
  int         vrf_pushed;
  int         tag_count;
  bit         read_busy;

  // bit-serial CRC-32, MSB first, preset and no final inversion
  function automatic logic [31:0] crc_model(input logic [31:0] poly, input bit stream[$]);
    /* verilator no_inline_task */
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (stream[i]) begin
      if (crc[31] != stream[i]) begin
        crc = (crc << 1) ^ poly;
      end else begin
        crc = crc << 1;
      end
    end
    return crc;
  endfunction

  // bucket mix of function func, four rounds of key, S-box and bit move
  function automatic logic [31:0] mix_model(input int func, input logic [31:0] x);
    /* verilator no_inline_task */
    logic [ 3:0] sbox [16];
    logic [31:0] keys [16];
    logic [31:0] moved;
    sbox = '{4'hC, 4'h5, 4'h6, 4'hB, 4'h9, 4'h0, 4'hA, 4'hD,
             4'h3, 4'hE, 4'hF, 4'h8, 4'h4, 4'h7, 4'h1, 4'h2};
    keys = '{32'h243F6A88, 32'h85A308D3, 32'h13198A2E, 32'h03707344,
             32'hA4093822, 32'h299F31D0, 32'h082EFA98, 32'hEC4E6C89,
             32'h452821E6, 32'h38D01377, 32'hBE5466CF, 32'h34E90C6C,
             32'hC0AC29B7, 32'hC97C50DD, 32'h3F84D5B5, 32'hB5470917};
    for (int r = 0; r < 4; r++) begin
      x = x ^ keys[4*func+r];
      for (int k = 0; k < 8; k++) begin
        x[4*k+:4] = sbox[x[4*k+:4]];
      end
      moved[31] = x[31];
      for (int i = 0; i < 31; i++) begin
        moved[(8*i)%31] = x[i];
      end
      x = moved;
    end
    return x;
  endfunction

  function automatic void push_bits(ref bit stream[$], input logic [127:0] value, input int width);
    /* verilator no_inline_task */
    for (int i = width - 1; i >= 0; i--) begin
      stream.push_back(value[i]);
    end
  endfunction

  function automatic int profile_row(input logic version, input logic [PORT_W-1:0] port);
    return int'({version, port[PORT_AW-1:0]});
  endfunction

  // tables as the model sees them, updated in slot order
  class key_model;
    bw_profile_t               profile_mem[PROFILE_ROWS];
    bw_vrf_word_t              vrf_mem    [    VRF_ROWS];
    bit                        profile_bad[PROFILE_ROWS];
    bit                        vrf_bad    [    VRF_ROWS];
    logic         [TKEY_W-1:0] tkey;

    function new();
      foreach (profile_mem[i]) begin
        profile_mem[i] = '0;
        profile_bad[i] = 1'b0;
      end
      foreach (vrf_mem[i]) begin
        vrf_mem[i] = '0;
        vrf_bad[i] = 1'b0;
      end
      tkey = '0;
    endfunction

    // key bit m of the stream, key byte 0 first and its MSB first
    function bit key_bit(input int m);
      return tkey[8*(m/8)+7-(m%8)];
    endfunction

    function logic [31:0] rss_model(input bw_fields_t f, input bit sym);
      logic [  7:0] bytes  [$];
      logic [127:0] a;
      logic [127:0] b;
      logic [ 15:0] pa;
      logic [ 15:0] pb;
      logic [ 31:0] result;
      logic [ 31:0] window;
      int           length;
      if (!f.ipv4 && !f.ipv6) begin
        return 32'h0;
      end
      a  = f.src;
      b  = f.dst;
      pa = f.sport;
      pb = f.dport;
      if (sym && ((a > b) || ((a == b) && (pa > pb)))) begin
        a  = f.dst;
        b  = f.src;
        pa = f.dport;
        pb = f.sport;
      end
      length = f.ipv6 ? 16 : 4;
      for (int i = 0; i < length; i++) bytes.push_back(a[127-8*i-:8]);
      for (int i = 0; i < length; i++) bytes.push_back(b[127-8*i-:8]);
      if (f.sport_v && f.dport_v && f.proto_v && (f.proto == 8'd6 || f.proto == 8'd17)) begin
        bytes.push_back(pa[15:8]);
        bytes.push_back(pa[7:0]);
        bytes.push_back(pb[15:8]);
        bytes.push_back(pb[7:0]);
      end
      result = 32'h0;
      for (int i = 0; i < 8 * bytes.size(); i++) begin
        if (bytes[i/8][7-(i%8)]) begin
          for (int j = 0; j < 32; j++) begin
            window[31-j] = key_bit(i + j);
          end
          result ^= window;
        end
      end
      return result;
    endfunction

    function bw_keys_t keys_model(input bw_parse_t p, input logic [EPOCH_W-1:0] e,
                                  input logic version);
      bw_keys_t            k;
      bw_profile_t         prof;
      bw_vrf_word_t        word;
      bw_fields_t          f;
      bit                  use_inner;
      bit                  ip;
      bit                  live;
      bit                  stream    [$];
      logic         [31:0] crc;

      prof      = profile_mem[profile_row(version, p.port)];
      use_inner = prof.inner_key && p.vxlan_v;
      f         = use_inner ? p.inner : p.outer;
      ip        = f.ipv4 || f.ipv6;
      k         = '0;

      if (p.outer_exc != 0) begin
        k.meta.exc = p.outer_exc;
      end else if (use_inner && p.inner_exc != 0) begin
        k.meta.exc       = p.inner_exc;
        k.meta.exc_inner = 1'b1;
      end
      live              = (k.meta.exc == 0);

      k.meta.port       = p.port;
      k.meta.epoch      = e;
      k.meta.exc_action = prof.exc_action;
      k.meta.def_action = prof.def_action;
      k.meta.def_qos    = prof.def_qos;
      k.meta.def_nh     = prof.def_nh;
      if (live && ip) begin
        word = vrf_mem[int'({version, prof.vrf[CFG.vrf_bits-1:0]})];
        k.meta.vrf_default = f.ipv4 ? word.v4_default : word.v6_default;
      end
      k.meta.hash       = rss_model(f, prof.sym_hash);

      k.route_key.valid = live && f.dst_v && ip;
      k.route_key.ipv6  = f.ipv6;
      k.route_key.vrf   = prof.vrf;
      k.route_key.dst   = f.dst;
      k.host_key        = k.route_key;

      k.flow_key.valid  = live && f.src_v && f.dst_v && f.sport_v && f.dport_v && f.proto_v;
      k.flow_key.vrf    = prof.vrf;
      k.flow_key.ipv6   = f.ipv6;
      k.flow_key.src    = f.src;
      k.flow_key.dst    = f.dst;
      k.flow_key.sport  = f.sport;
      k.flow_key.dport  = f.dport;
      k.flow_key.proto  = f.proto;

      // host key {vrf, ipv6, dst}, 137 bits
      stream.delete();
      push_bits(stream, 128'(prof.vrf), 8);
      push_bits(stream, 128'(f.ipv6), 1);
      push_bits(stream, f.dst, 128);
      crc       = mix_model(0, crc_model(CRC_POLY_H0, stream));
      k.host_h0 = crc[EM_HASH_W-1:0];
      crc       = mix_model(1, crc_model(CRC_POLY_H1, stream));
      k.host_h1 = crc[EM_HASH_W-1:0];

      // flow key {vrf, ipv6, src, dst, sport, dport, proto}
      stream.delete();
      push_bits(stream, 128'(prof.vrf), 8);
      push_bits(stream, 128'(f.ipv6), 1);
      push_bits(stream, f.src, 128);
      push_bits(stream, f.dst, 128);
      push_bits(stream, 128'(f.sport), 16);
      push_bits(stream, 128'(f.dport), 16);
      push_bits(stream, 128'(f.proto), 8);
      crc                 = mix_model(2, crc_model(CRC_POLY_H0, stream));
      k.flow_h0           = crc[EM_HASH_W-1:0];
      crc                 = mix_model(3, crc_model(CRC_POLY_H1, stream));
      k.flow_h1           = crc[EM_HASH_W-1:0];

      k.acl_valid         = live && prof.acl_en;
      k.acl_table         = prof.acl_table;

      k.acl_key.src       = f.src;
      k.acl_key.dst       = f.dst;
      k.acl_key.v[AF_SRC] = f.src_v;
      k.acl_key.v[AF_DST] = f.dst_v;
      if (f.icmp_v) begin
        k.acl_key.sport = {8'h0, f.icmp_type};
        k.acl_key.dport = {8'h0, f.icmp_code};
        k.acl_key.v[AF_SPORT] = 1'b1;
        k.acl_key.v[AF_DPORT] = 1'b1;
      end else begin
        k.acl_key.sport = f.sport;
        k.acl_key.dport = f.dport;
        k.acl_key.v[AF_SPORT] = f.sport_v;
        k.acl_key.v[AF_DPORT] = f.dport_v;
      end
      k.acl_key.proto          = f.proto;
      k.acl_key.v[AF_PROTO]    = f.proto_v;
      k.acl_key.dscp           = f.dscp;
      k.acl_key.v[AF_DSCP]     = f.dscp_v;
      k.acl_key.tcp_flags      = f.tcp_flags;
      k.acl_key.v[AF_TCPFLAGS] = f.tcp_flags_v;
      k.acl_key.inport         = p.port;
      k.acl_key.v[AF_INPORT]   = 1'b1;
      k.acl_key.flags          = {f.ipv6, f.is_frag};
      k.acl_key.v[AF_FLAGS]    = ip;

      // uncorrectable words on the header's path
      if (profile_bad[profile_row(version, p.port)]) begin
        k.meta.kb_dbe      = 1'b1;
        k.meta.kb_dbe_bank = BK_PROFILE;
      end else if (vrf_bad[int'({version, prof.vrf[CFG.vrf_bits-1:0]})]) begin
        k.meta.kb_dbe      = 1'b1;
        k.meta.kb_dbe_bank = BK_VRF;
      end
      return k;
    endfunction
  endclass

  key_model model;

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================

  function automatic logic [127:0] random_addr(input bit v4);
    /* verilator no_inline_task */
    logic [127:0] a;
    a = {$urandom(), $urandom(), $urandom(), $urandom()};
    if (v4) begin
      a[95:0] = '0;
    end
    return a;
  endfunction

  function automatic bw_fields_t random_fields();
    /* verilator no_inline_task */
    logic       [$bits(bw_fields_t)-1:0] raw;
    bw_fields_t                          f;
    int                                  family;
    int                                  choice;
    raw = '0;
    for (int i = 0; i < $bits(bw_fields_t) / 32 + 1; i++) begin
      raw = (raw << 32) | $bits(raw)'($urandom());
    end
    f = bw_fields_t'(raw);

    family = $urandom_range(9);
    f.ipv4 = (family < 4);
    f.ipv6 = (family >= 4) && (family < 8);
    f.src = random_addr(f.ipv4);
    f.dst = random_addr(f.ipv4);
    if ($urandom_range(7) == 0) f.dst = f.src;
    f.src_v = ($urandom_range(9) != 0);
    f.dst_v = ($urandom_range(9) != 0);

    choice  = $urandom_range(5);
    case (choice)
      0, 1: f.proto = 8'd6;
      2: f.proto = 8'd17;
      3: f.proto = f.ipv6 ? 8'd58 : 8'd1;
      default: f.proto = 8'($urandom());
    endcase
    f.proto_v = ($urandom_range(9) != 0);
    f.sport_v = (f.proto == 6 || f.proto == 17) ?
        ($urandom_range(7) != 0) : ($urandom_range(7) == 0);
    f.dport_v = (f.proto == 6 || f.proto == 17) ?
        ($urandom_range(7) != 0) : ($urandom_range(7) == 0);
    f.icmp_v = (f.proto == 1 || f.proto == 58) ? ($urandom_range(7) != 0) : 1'b0;
    if ($urandom_range(5) == 0) f.dport = f.sport;
    return f;
  endfunction

  function automatic bw_parse_t random_parse();
    /* verilator no_inline_task */
    logic      [$bits(bw_parse_t)-1:0] raw;
    bw_parse_t                         p;
    raw = '0;
    for (int i = 0; i < $bits(bw_parse_t) / 32 + 1; i++) begin
      raw = (raw << 32) | $bits(raw)'($urandom());
    end
    p           = bw_parse_t'(raw);
    p.outer     = random_fields();
    p.inner     = random_fields();
    p.vxlan_v   = ($urandom_range(1) == 0);
    p.outer_exc = ($urandom_range(7) == 0) ? EXC_W'($urandom_range(1, 31)) : '0;
    p.inner_exc = ($urandom_range(5) == 0) ? EXC_W'($urandom_range(1, 31)) : '0;
    return p;
  endfunction

  function automatic bw_profile_t random_profile();
    /* verilator no_inline_task */
    bw_profile_t prof;
    prof = bw_profile_t'({$urandom(), $urandom()});
    return prof;
  endfunction

  function automatic bw_vrf_word_t random_vrf_word();
    /* verilator no_inline_task */
    bw_vrf_word_t word;
    word = bw_vrf_word_t'({$urandom(), $urandom()});
    return word;
  endfunction

  // ===========================================================================
  // Cycle driver
  // ===========================================================================

  // One slot and one operation a cycle. A slot uses only operations pushed in
  // earlier cycles, and the model applies them in slot order.
  task automatic step(input bw_slot_t s, input bw_parse_t p, input logic [EPOCH_W-1:0] e,
                      input bw_mop_t m, input check_e check = CHECK_ALL);
    expect_t x;
    op_t     op;
    adm_slot  = s;
    adm_parse = p;
    adm_epoch = e;
    mop       = m;
    if (s.maint && s.mask[BK_PROFILE]) begin
      op = profile_ops.pop_front();
      profile_exec++;
      if (op.kind == MOP_WRITE) begin
        model.profile_mem[op.addr] = bw_profile_t'(op.data[$bits(bw_profile_t)-1:0]);
        model.profile_bad[op.addr] = 1'b0;
      end else begin
        ret_q.push_back('{valid: 1'b1, kind: op.kind, bank: BK_PROFILE, addr: op.addr,
                        sbe: 1'b0, dbe: 1'b0, data: WORD_W'(model.profile_mem[op.addr])});
      end
    end
    if (s.maint && s.mask[BK_VRF]) begin
      op = vrf_ops.pop_front();
      vrf_exec++;
      if (op.kind == MOP_WRITE) begin
        model.vrf_mem[op.addr] = bw_vrf_word_t'(op.data[$bits(bw_vrf_word_t)-1:0]);
        model.vrf_bad[op.addr] = 1'b0;
      end else begin
        ret_q.push_back('{valid: 1'b1, kind: op.kind, bank: BK_VRF, addr: op.addr, sbe: 1'b0,
                        dbe: 1'b0, data: WORD_W'(model.vrf_mem[op.addr])});
      end
    end
    if (s.hdr) begin
      x.keys    = model.keys_model(p, e, s.version);
      x.profile = model.profile_mem[profile_row(s.version, p.port)];
      x.check   = check;
      x.tag     = tag_count++;
      x.cycle   = cycle;
      expect_q.push_back(x);
      route_q.push_back(x);
      profile_q.push_back(x);
    end
    if (m.valid && m.bank == BK_PROFILE) begin
      profile_ops.push_back('{kind: m.kind, addr: m.addr, data: m.data});
      profile_pushed++;
    end
    if (m.valid && m.bank == BK_VRF) begin
      vrf_ops.push_back('{kind: m.kind, addr: m.addr, data: m.data});
      vrf_pushed++;
    end
    @(posedge clk);
    #1;
  endtask

  function automatic bw_slot_t header_slot(input logic version);
    /* verilator no_inline_task */
    bw_slot_t s;
    s         = '0;
    s.hdr     = 1'b1;
    s.version = version;
    return s;
  endfunction

  function automatic bw_slot_t maint_slot(input bit profile, input bit vrf);
    /* verilator no_inline_task */
    bw_slot_t s;
    s                  = '0;
    s.maint            = 1'b1;
    s.mask[BK_PROFILE] = profile;
    s.mask[BK_VRF]     = vrf;
    return s;
  endfunction

  function automatic bw_mop_t write_op(input logic [BANK_W-1:0] bank, input int addr,
                                       input logic [WORD_W-1:0] data);
    /* verilator no_inline_task */
    bw_mop_t m;
    m       = '0;
    m.valid = 1'b1;
    m.kind  = MOP_WRITE;
    m.bank  = bank;
    m.addr  = ADDR_W'(addr);
    m.data  = data;
    return m;
  endfunction

  task automatic idle(input int cycles);
    repeat (cycles) step('0, random_parse(), '0, '0);
  endtask

  task automatic write_profile(input int row, input bw_profile_t prof);
    step('0, random_parse(), '0, write_op(BK_PROFILE, row, WORD_W'(prof)));
    step(maint_slot(1'b1, 1'b0), random_parse(), '0, '0);
  endtask

  task automatic write_vrf(input int row, input bw_vrf_word_t word);
    step('0, random_parse(), '0, write_op(BK_VRF, row, WORD_W'(word)));
    step(maint_slot(1'b0, 1'b1), random_parse(), '0, '0);
  endtask

  task automatic drain();
    int guard;
    guard = 0;
    while ((expect_q.size() != 0 || ret_q.size() != 0) && guard < 100) begin
      idle(1);
      guard++;
    end
    idle(4);
  endtask

  // ===========================================================================
  // Output checks
  // ===========================================================================

  function automatic int report(input string what, input int tag, input logic [511:0] got,
                                input logic [511:0] want);
    /* verilator no_inline_task */
    $error("header %0d: %s got %0h want %0h", tag, what, got, want);
    return 1;
  endfunction

  function automatic int compare(input bw_keys_t got, input expect_t x);
    /* verilator no_inline_task */
    bw_keys_t want;
    int       errors;
    errors = 0;
    want   = x.keys;
    if (got.meta.kb_dbe != want.meta.kb_dbe || got.meta.kb_dbe_bank != want.meta.kb_dbe_bank) begin
      errors += report(
          "kb_dbe",
          x.tag,
          {
            got.meta.kb_dbe, got.meta.kb_dbe_bank
          },
          {
            want.meta.kb_dbe, want.meta.kb_dbe_bank
          }
      );
    end
    if (x.check == CHECK_DBE_ONLY) begin
      return errors;
    end
    if (x.check == CHECK_NO_DEFAULT) begin
      got.meta.vrf_default  = '0;
      want.meta.vrf_default = '0;
    end
    if (got.meta != want.meta) begin
      if (got.meta.hash != want.meta.hash)
        errors += report("hash", x.tag, got.meta.hash, want.meta.hash);
      errors += report("meta", x.tag, got.meta, want.meta);
    end
    if (got.route_key != want.route_key)
      errors += report("route_key", x.tag, got.route_key, want.route_key);
    if (got.host_key != want.host_key)
      errors += report("host_key", x.tag, got.host_key, want.host_key);
    if (got.flow_key != want.flow_key)
      errors += report("flow_key", x.tag, got.flow_key, want.flow_key);
    if ({got.host_h0, got.host_h1} != {want.host_h0, want.host_h1}) begin
      errors +=
          report("host hash", x.tag, {got.host_h0, got.host_h1}, {want.host_h0, want.host_h1});
    end
    if ({got.flow_h0, got.flow_h1} != {want.flow_h0, want.flow_h1}) begin
      errors +=
          report("flow hash", x.tag, {got.flow_h0, got.flow_h1}, {want.flow_h0, want.flow_h1});
    end
    if ({got.acl_valid, got.acl_table} != {want.acl_valid, want.acl_table}) begin
      errors += report("acl_valid/table", x.tag, {got.acl_valid, got.acl_table},
                       {want.acl_valid, want.acl_table});
    end
    if (got.acl_key != want.acl_key) errors += report("acl_key", x.tag, got.acl_key, want.acl_key);
    return errors;
  endfunction

  bw_keys_t last_keys;

  always @(posedge clk) begin
    if (rst_n) begin
      if (slot_out.hdr) begin
        if (expect_q.size() == 0) begin
          errors++;
          $error("header out with nothing expected");
        end else begin
          if (cycle != expect_q[0].cycle + KEY_CYCLES) begin
            errors++;
            $error("header %0d: keys after %0d cycles, want %0d", expect_q[0].tag,
                   cycle - expect_q[0].cycle, KEY_CYCLES);
          end
          errors += compare(keys, expect_q.pop_front());
          last_keys = keys;
          checked++;
        end
      end
      // the profile word leaves beside the parse result for the ACL root read
      if (slot_in.hdr) begin
        if (profile_q.size() == 0) begin
          errors++;
          $error("parse result with no header expected");
        end else begin
          if (!(profile_q[0].keys.meta.kb_dbe && profile_q[0].keys.meta.kb_dbe_bank == BK_PROFILE)
              && profile_out != profile_q[0].profile) begin
            errors += report("profile", profile_q[0].tag, profile_out, profile_q[0].profile);
          end
          void'(profile_q.pop_front());
        end
      end
      if (lpm_slot_out.hdr) begin
        if (route_q.size() == 0) begin
          errors++;
          $error("LPM key out with nothing expected");
        end else begin
          if (cycle != route_q[0].cycle + LPM_CYCLES) begin
            errors++;
            $error("header %0d: route key after %0d cycles, want %0d", route_q[0].tag,
                   cycle - route_q[0].cycle, LPM_CYCLES);
          end
          if (route_q[0].check != CHECK_DBE_ONLY
              && lpm_key != route_q[0].keys.route_key) begin
            errors += report("early route_key", route_q[0].tag, lpm_key,
                             route_q[0].keys.route_key);
          end
          void'(route_q.pop_front());
        end
      end
      if (rd_ret.valid) begin
        if (ret_q.size() == 0) begin
          errors++;
          $error("read return with nothing expected");
        end else if (rd_ret != ret_q[0]) begin
          errors++;
          $error("read return bank %0d addr %0h data %0h, want bank %0d addr %0h data %0h",
                 rd_ret.bank, rd_ret.addr, rd_ret.data[63:0], ret_q[0].bank, ret_q[0].addr,
                 ret_q[0].data[63:0]);
          void'(ret_q.pop_front());
        end else begin
          void'(ret_q.pop_front());
        end
        read_busy = 1'b0;
      end
      profile_done_seen += int'(done[BK_PROFILE]);
      vrf_done_seen += int'(done[BK_VRF]);
      if (done & ~(BANKS'(1) << BK_PROFILE | BANKS'(1) << BK_VRF)) begin
        errors++;
        $error("done on a foreign bank %0h", done);
      end
    end
  end

  // ECC event log
  int sbe_events[2];
  int dbe_events[2];
  logic [ADDR_W-1:0] evt_addr;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < 2; b++) begin
        sbe_events[b] += int'(ecc_evt.sbe[b]);
        dbe_events[b] += int'(ecc_evt.dbe[b]);
      end
      if (ecc_evt.sbe != '0 || ecc_evt.dbe != '0) begin
        evt_addr = ecc_evt.addr;
        // uncorrectable bank first, else the lowest correctable one
        if ((ecc_evt.dbe[BK_PROFILE] || (ecc_evt.sbe[BK_PROFILE] && !ecc_evt.dbe[BK_VRF])) !=
            (ecc_evt.bank == BK_PROFILE)) begin
          errors++;
          $error("ecc event names bank %0d against the uncorrectable-first rule", ecc_evt.bank);
        end
      end
    end
  end

  // ===========================================================================
  // Tests
  // ===========================================================================

  // Published verification vectors of the Microsoft RSS verification suite.
  // The first IPv6 row of the published table shows its two addresses under
  // each other's column; the source and destination below give its hashes.
  typedef struct {
    bit           v6;
    logic [127:0] src;
    logic [15:0]  sport;
    logic [127:0] dst;
    logic [15:0]  dport;
    logic [31:0]  hash_ip;
    logic [31:0]  hash_tcp;
  } rss_vector_t;

  rss_vector_t vectors[8];

  initial begin
    vectors[0] = '{
        0,
        {32'h4209_95bb, 96'h0},
        16'd2794,
        {32'ha18e_6450, 96'h0},
        16'd1766,
        32'h323e8fc2,
        32'h51ccc178
    };
    vectors[1] = '{
        0,
        {32'hc75c_6f02, 96'h0},
        16'd14230,
        {32'h4145_8c53, 96'h0},
        16'd4739,
        32'hd718262a,
        32'hc626b0ea
    };
    vectors[2] = '{
        0,
        {32'h1813_c65f, 96'h0},
        16'd12898,
        {32'h0c16_cfb8, 96'h0},
        16'd38024,
        32'hd2d0a5de,
        32'h5c2b394a
    };
    vectors[3] = '{
        0,
        {32'h261b_cd1e, 96'h0},
        16'd48228,
        {32'hd18e_a306, 96'h0},
        16'd2217,
        32'h82989176,
        32'hafc7327f
    };
    vectors[4] = '{
        0,
        {32'h9927_a3bf, 96'h0},
        16'd44251,
        {32'hcabc_7f02, 96'h0},
        16'd1303,
        32'h5d1809c5,
        32'h10e828a2
    };
    vectors[5] = '{
        1,
        128'h3ffe_2501_0200_1fff_0000_0000_0000_0007,
        16'd2794,
        128'h3ffe_2501_0200_0003_0000_0000_0000_0001,
        16'd1766,
        32'h2cc18cd5,
        32'h40207d3d
    };
    vectors[6] = '{
        1,
        128'h3ffe_0501_0008_0000_0260_97ff_fe40_efab,
        16'd14230,
        128'hff02_0000_0000_0000_0000_0000_0000_0001,
        16'd4739,
        32'h0f0c461c,
        32'hdde51bbf
    };
    vectors[7] = '{
        1,
        128'h3ffe_1900_4545_0003_0200_f8ff_fe21_67cf,
        16'd44251,
        128'hfe80_0000_0000_0000_0200_f8ff_fe21_67cf,
        16'd38024,
        32'h4b61e985,
        32'h02d1feef
    };
  end

  function automatic bw_parse_t vector_parse(input rss_vector_t v, input bit ports,
                                             input bit reverse, input logic [PORT_W-1:0] port);
    /* verilator no_inline_task */
    bw_parse_t p;
    p               = random_parse();
    p.outer_exc     = '0;
    p.inner_exc     = '0;
    p.vxlan_v       = 1'b0;
    p.port          = port;
    p.outer.ipv4    = !v.v6;
    p.outer.ipv6    = v.v6;
    p.outer.src_v   = 1'b1;
    p.outer.dst_v   = 1'b1;
    p.outer.src     = reverse ? v.dst : v.src;
    p.outer.dst     = reverse ? v.src : v.dst;
    p.outer.proto_v = 1'b1;
    p.outer.proto   = ports ? 8'd6 : 8'd47;
    p.outer.sport_v = ports;
    p.outer.dport_v = ports;
    p.outer.sport   = reverse ? v.dport : v.sport;
    p.outer.dport   = reverse ? v.sport : v.dport;
    p.outer.icmp_v  = 1'b0;
    return p;
  endfunction

  task automatic test_rss();
    bw_profile_t prof;
    logic [31:0] hashes[$];
    logic [31:0] want;

    prof = '0;
    prof.acl_en = 1'b1;
    write_profile(profile_row(1'b0, 6'd5), prof);
    prof.sym_hash = 1'b1;
    write_profile(profile_row(1'b0, 6'd6), prof);
    idle(2);

    // plain hash against the published values
    foreach (vectors[i]) begin
      for (int ports = 0; ports < 2; ports++) begin
        step(header_slot(1'b0), vector_parse(vectors[i], ports[0], 1'b0, 6'd5), 16'(i), '0);
        drain();
        want = ports ? vectors[i].hash_tcp : vectors[i].hash_ip;
        if (last_keys.meta.hash != want) begin
          errors++;
          $error("vector %0d ports %0d: hash %08h, published %08h", i, ports, last_keys.meta.hash,
                 want);
        end
      end
    end

    // symmetric option, both directions alike
    foreach (vectors[i]) begin
      for (int ports = 0; ports < 2; ports++) begin
        hashes.delete();
        for (int reverse = 0; reverse < 2; reverse++) begin
          step(header_slot(1'b0), vector_parse(vectors[i], ports[0], reverse[0], 6'd6), '0, '0);
          drain();
          hashes.push_back(last_keys.meta.hash);
        end
        want = ports ? vectors[i].hash_tcp : vectors[i].hash_ip;
        if (hashes[0] != hashes[1]) begin
          errors++;
          $error("vector %0d ports %0d: symmetric hashes differ %08h %08h", i, ports, hashes[0],
                 hashes[1]);
        end
        if (vectors[i].src < vectors[i].dst && hashes[0] != want) begin
          errors++;
          $error("vector %0d ports %0d: symmetric hash %08h, published %08h", i, ports, hashes[0],
                 want);
        end
      end
    end
  endtask

  // Known values of the bucket mix and of the four hashes, printed by
  // dv/unit/key_build/mix_vectors.py, which computes the CRC and the mix in
  // Python from Key Build section 7.2.
  typedef struct packed {
    logic [1:0]  func;
    logic [31:0] x;
    logic [31:0] mixed;
  } mix_vector_t;

  typedef struct packed {
    logic [7:0]           vrf;
    logic                 ipv6;
    logic [127:0]         src;
    logic [127:0]         dst;
    logic [15:0]          sport;
    logic [15:0]          dport;
    logic [7:0]           proto;
    logic [EM_HASH_W-1:0] host_h0;
    logic [EM_HASH_W-1:0] host_h1;
    logic [EM_HASH_W-1:0] flow_h0;
    logic [EM_HASH_W-1:0] flow_h1;
  } key_vector_t;

  localparam mix_vector_t MIX_VECTORS[24] = '{
      '{0, 32'h00000000, 32'hDCA6A3DF},
      '{0, 32'hFFFFFFFF, 32'h8C42C83D},
      '{0, 32'h00000001, 32'hEBA8E3A7},
      '{0, 32'h80000000, 32'h28B5E178},
      '{0, 32'h12345678, 32'hD9BC0927},
      '{0, 32'hDEADBEEF, 32'hAB93948C},
      '{1, 32'h00000000, 32'h3FF7F77A},
      '{1, 32'hFFFFFFFF, 32'hAD11B32C},
      '{1, 32'h00000001, 32'h49B2F65D},
      '{1, 32'h80000000, 32'hD459EF22},
      '{1, 32'h12345678, 32'h3FA5CA17},
      '{1, 32'hDEADBEEF, 32'hAA4F5B16},
      '{2, 32'h00000000, 32'h17B74772},
      '{2, 32'hFFFFFFFF, 32'hC7BB2910},
      '{2, 32'h00000001, 32'h419897C9},
      '{2, 32'h80000000, 32'h1CBBE62D},
      '{2, 32'h12345678, 32'h5B859B21},
      '{2, 32'hDEADBEEF, 32'hFFFB66A7},
      '{3, 32'h00000000, 32'hF21AB53F},
      '{3, 32'hFFFFFFFF, 32'hA6CD1A07},
      '{3, 32'h00000001, 32'hB84CCA41},
      '{3, 32'h80000000, 32'h12388C94},
      '{3, 32'h12345678, 32'hCB7DA3F2},
      '{3, 32'hDEADBEEF, 32'h34EBEC8E}
  };

  localparam key_vector_t KEY_VECTORS[5] = '{
      '{8'h00, 1'b0, 128'hC0A8010A000000000000000000000000, 128'h0A000001000000000000000000000000,
        16'd12345, 16'd80, 8'd6, 16'h7C5A, 16'h5868, 16'h1097, 16'hBCAE},
      '{8'h00, 1'b0, 128'hC0A8010B000000000000000000000000, 128'h0A000002000000000000000000000000,
        16'd12345, 16'd80, 8'd6, 16'h6020, 16'h8ED4, 16'hFA89, 16'h2B7B},
      '{8'h11, 1'b1, 128'hFE800000000000000000000000000001, 128'h20010DB8000000000000000000000001,
        16'd443, 16'd51000, 8'd17, 16'h0C4C, 16'hDEFE, 16'h9339, 16'hF148},
      '{8'hFF, 1'b0, 128'h00000000000000000000000000000000, 128'h00000000000000000000000000000000,
        16'd0, 16'd0, 8'd0, 16'hA004, 16'hD0C2, 16'h9BF2, 16'hEC7D},
      '{8'h80, 1'b1, 128'h20010DB8000100000000000000000020, 128'h20010DB8FFFF00000000000000000003,
        16'd53, 16'd53, 8'd17, 16'hDD69, 16'h8623, 16'h855A, 16'hE66C}
  };

  task automatic test_mix();
    bw_profile_t prof;
    bw_parse_t   p;
    logic [31:0] got;
    key_vector_t v;

    // the model's mix against the known words
    foreach (MIX_VECTORS[i]) begin
      got = mix_model(int'(MIX_VECTORS[i].func), MIX_VECTORS[i].x);
      if (got != MIX_VECTORS[i].mixed) begin
        errors++;
        $error("mix %0d of %08h: model %08h, known %08h", MIX_VECTORS[i].func, MIX_VECTORS[i].x,
               got, MIX_VECTORS[i].mixed);
      end
    end

    // the unit's hashes against the known values, one port a key
    foreach (KEY_VECTORS[i]) begin
      prof     = '0;
      prof.vrf = KEY_VECTORS[i].vrf;
      write_profile(profile_row(1'b0, PORT_W'(i + 1)), prof);
    end
    idle(2);
    foreach (KEY_VECTORS[i]) begin
      v               = KEY_VECTORS[i];
      p               = random_parse();
      p.outer_exc     = '0;
      p.vxlan_v       = 1'b0;
      p.port          = PORT_W'(i + 1);
      p.outer.ipv4    = !v.ipv6;
      p.outer.ipv6    = v.ipv6;
      p.outer.src_v   = 1'b1;
      p.outer.dst_v   = 1'b1;
      p.outer.sport_v = 1'b1;
      p.outer.dport_v = 1'b1;
      p.outer.proto_v = 1'b1;
      p.outer.src     = v.src;
      p.outer.dst     = v.dst;
      p.outer.sport   = v.sport;
      p.outer.dport   = v.dport;
      p.outer.proto   = v.proto;
      step(header_slot(1'b0), p, 16'(i), '0);
      drain();
      if ({last_keys.host_h0, last_keys.host_h1, last_keys.flow_h0, last_keys.flow_h1}
          != {v.host_h0, v.host_h1, v.flow_h0, v.flow_h1}) begin
        errors++;
        $error("key %0d: hashes %04h %04h %04h %04h, known %04h %04h %04h %04h", i,
               last_keys.host_h0, last_keys.host_h1, last_keys.flow_h0, last_keys.flow_h1,
               v.host_h0, v.host_h1, v.flow_h0, v.flow_h1);
      end
    end
  endtask

  // Random slots: headers of both versions, bubbles, and maintenance writes and
  // reads of both banks bound to slots in any combination.
  task automatic test_random(input int slots, input int write_pct);
    bw_slot_t s;
    bw_mop_t  m;
    int       kind;
    bit       use_profile;
    bit       use_vrf;

    // start from a few programmed rows so that lookups see varied profiles
    for (int i = 0; i < 64; i++) begin
      write_profile($urandom_range(PROFILE_ROWS - 1), random_profile());
      write_vrf($urandom_range(VRF_ROWS - 1), random_vrf_word());
    end

    for (int n = 0; n < slots; n++) begin
      s = '0;
      m = '0;
      kind = $urandom_range(99);
      if (kind < 10) begin
        s = '0;
      end else if (kind < 10 + write_pct) begin
        use_profile = (profile_ops.size() != 0) && ($urandom_range(2) != 0);
        use_vrf     = (vrf_ops.size() != 0) && ($urandom_range(2) != 0);
        s           = maint_slot(use_profile, use_vrf);
        if (!use_profile && !use_vrf) s = '0;
      end else begin
        s = header_slot($urandom_range(1));
      end

      // operations for later slots, at most one read in flight
      if ($urandom_range(3) == 0) begin
        m = write_op($urandom_range(1) ? BK_PROFILE : BK_VRF, 0, '0);
        if (m.bank == BK_PROFILE) begin
          m.addr = ADDR_W'($urandom_range(PROFILE_ROWS - 1));
          m.data = WORD_W'(random_profile());
        end else begin
          m.addr = ADDR_W'($urandom_range(VRF_ROWS - 1));
          m.data = WORD_W'(random_vrf_word());
        end
        if (!read_busy && $urandom_range(4) == 0) begin
          m.kind    = $urandom_range(1) ? MOP_READ : MOP_SCRUB;
          read_busy = 1'b1;
        end
        // A bank executes an operation some cycles after its slot, so the
        // operation FIFO is limited by the done pulses, not by the model.
        if ((m.bank == BK_PROFILE && profile_ops.size() >= 3)
            || (m.bank == BK_VRF && vrf_ops.size() >= 3)
            || (m.bank == BK_PROFILE && profile_pushed - profile_done_seen >= MOP_FIFO_DEPTH)
            || (m.bank == BK_VRF && vrf_pushed - vrf_done_seen >= MOP_FIFO_DEPTH)
            || (m.kind != MOP_WRITE && (profile_ops.size() + vrf_ops.size() != 0))) begin
          if (m.kind != MOP_WRITE) read_busy = 1'b0;
          m = '0;
        end
      end
      step(s, random_parse(), EPOCH_W'($urandom()), m);
    end

    // flush remaining operations
    while (profile_ops.size() != 0 || vrf_ops.size() != 0) begin
      step(maint_slot(profile_ops.size() != 0, vrf_ops.size() != 0), random_parse(), '0, '0);
    end
  endtask

  // Bit flips through the SRAM backdoor: one flip is corrected silently, two
  // make the header report the bank.
  task automatic flip(input int bank, input int row, input int bit0, input int bit1);
    @(negedge clk);
    bw_sim_pkg::flip_id = bank;
    bw_sim_pkg::flip_row = row;
    bw_sim_pkg::flip_mask = '0;
    bw_sim_pkg::flip_mask[bit0] = 1'b1;
    if (bit1 >= 0) bw_sim_pkg::flip_mask[bit1] = 1'b1;
    bw_sim_pkg::flip_req = 1'b1;
    @(negedge clk);
    bw_sim_pkg::flip_req = 1'b0;
    @(posedge clk);
    #1;
  endtask

  task automatic test_ecc();
    bw_profile_t  prof;
    bw_vrf_word_t word;
    bw_parse_t    p;
    int           prow;
    int           vrow;

    prof                  = random_profile();
    prof.vrf              = 8'd17;
    prof.inner_key        = 1'b0;
    prow                  = profile_row(1'b1, 6'd9);
    vrow                  = int'({1'b1, 8'd17});
    word                  = random_vrf_word();
    word.v4_default.valid = 1'b1;
    word.v6_default.valid = 1'b1;
    write_profile(prow, prof);
    write_vrf(vrow, word);
    idle(4);

    p            = random_parse();
    p.port       = 6'd9;
    p.outer_exc  = '0;
    p.outer.ipv4 = 1'b1;
    p.outer.ipv6 = 1'b0;

    // single-bit errors are corrected and logged
    flip(BK_PROFILE, prow, 3, -1);
    flip(BK_VRF, vrow, VRF_CODE - 1, -1);
    step(header_slot(1'b1), p, 16'h1234, '0);
    drain();
    if (sbe_events[BK_PROFILE] != 1 || sbe_events[BK_VRF] != 1 || dbe_events[0] + dbe_events[1] != 0) begin
      errors++;
      $error("single-bit events: profile %0d vrf %0d dbe %0d", sbe_events[BK_PROFILE],
             sbe_events[BK_VRF], dbe_events[0] + dbe_events[1]);
    end

    // VRF word uncorrectable, profile intact; undo the single flips first
    flip(BK_PROFILE, prow, 3, -1);
    flip(BK_VRF, vrow, VRF_CODE - 1, -1);
    flip(BK_VRF, vrow, 0, 7);
    model.vrf_bad[vrow] = 1'b1;
    step(header_slot(1'b1), p, 16'h1235, '0, CHECK_NO_DEFAULT);
    drain();
    if (dbe_events[BK_VRF] != 1 || evt_addr != ADDR_W'(vrow)) begin
      errors++;
      $error("VRF dbe event count %0d addr %0h", dbe_events[BK_VRF], evt_addr);
    end

    // every header reads its VRF word, with an applied exception or no IP layer
    p.outer_exc = EXC_W'(EXC_TRUNC);
    step(header_slot(1'b1), p, 16'h1236, '0, CHECK_NO_DEFAULT);
    p.outer_exc  = '0;
    p.outer.ipv4 = 1'b0;
    step(header_slot(1'b1), p, 16'h1237, '0, CHECK_NO_DEFAULT);
    p.outer.ipv4 = 1'b1;
    drain();
    if (dbe_events[BK_VRF] != 3) begin
      errors++;
      $error("VRF dbe event count %0d", dbe_events[BK_VRF]);
    end

    // profile uncorrectable as well: the lower bank is reported
    flip(BK_PROFILE, prow, 1, PROFILE_CODE - 2);
    model.profile_bad[prow] = 1'b1;
    step(header_slot(1'b1), p, 16'h1238, '0, CHECK_DBE_ONLY);
    drain();
    if (dbe_events[BK_PROFILE] != 1) begin
      errors++;
      $error("profile dbe event count %0d", dbe_events[BK_PROFILE]);
    end

    // rewriting both words clears the errors
    write_profile(prow, prof);
    write_vrf(vrow, word);
    step(header_slot(1'b1), p, 16'h1239, '0);
    drain();
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int    seed;
    string test;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "random";
    void'($urandom(seed));

    errors    = 0;
    checked   = 0;
    tag_count = 0;
    read_busy = 1'b0;
    profile_pushed = 0;
    vrf_pushed = 0;
    init      = '0;
    mop       = '0;
    adm_slot  = '0;
    adm_parse = '0;
    adm_epoch = '0;
    tkey      = '0;
    for (int i = 0; i < TKEY_BYTES; i++) begin
      tkey[8*i+:8] = MS_KEY_BYTES[TKEY_W-1-8*i-:8];
    end
    if ($test$plusargs("random_key")) begin
      for (int i = 0; i < TKEY_W / 32; i++) tkey[32*i+:32] = $urandom();
    end
    model      = new();
    model.tkey = tkey;

    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(posedge clk);
    #1;

    // clear the macros as the ECC unit does after reset
    for (int r = 0; r < init_rows(CFG); r++) begin
      init.active = 1'b1;
      init.row    = INIT_ROW_W'(r);
      @(posedge clk);
      #1;
    end
    init = '0;
    idle(2);

    case (test)
      "rss":    test_rss();
      "mix":    test_mix();
      "random": test_random(20000, 15);
      "ecc":    test_ecc();
      default:  $fatal(1, "unknown test %s", test);
    endcase
    drain();

    if (expect_q.size() != 0 || route_q.size() != 0 || ret_q.size() != 0) begin
      errors++;
      $error("%0d headers, %0d route keys and %0d read returns missing", expect_q.size(),
             route_q.size(), ret_q.size());
    end
    if (profile_done_seen != profile_exec || vrf_done_seen != vrf_exec) begin
      errors++;
      $error("done pulses %0d/%0d, operations %0d/%0d", profile_done_seen, vrf_done_seen,
             profile_exec, vrf_exec);
    end
    if (checked == 0) begin
      errors++;
      $error("no header checked");
    end
    $display("%s: %0d headers checked, %0d profile and %0d VRF operations", test, checked,
             profile_exec, vrf_exec);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
