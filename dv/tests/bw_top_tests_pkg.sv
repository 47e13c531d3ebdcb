// =============================================================================
// bw_top_tests_pkg.sv : top-level tests of bw_top
// =============================================================================

`timescale 1ps / 1ps

// Test classes mix int arithmetic with packed table fields.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off VARHIDDEN */
/* verilator lint_off DECLFILENAME */
package bw_top_tests_pkg;

  import bw_pkg::*;
  import bw_tb_pkg::*;

  typedef class bw_test_smoke;
  typedef class bw_test_random;
  typedef class bw_test_latency;
  typedef class bw_test_throughput;
  typedef class bw_test_commit;
  typedef class bw_test_acl_stall;
  typedef class bw_test_bulk;
  typedef class bw_test_fragment;
  typedef class bw_test_long_chain;
  typedef class bw_test_bad_inner;
  typedef class bw_test_vxlan_fragment;
  typedef class bw_test_vxlan_v6_first;
  typedef class bw_test_vxlan_frag_len;
  typedef class bw_test_vxlan_frag_cut;
  typedef class bw_test_vxlan_later_frag;
  typedef class bw_test_stacked;
  typedef class bw_test_deep_walk;
  typedef class bw_test_v4_v6;
  typedef class bw_test_ecmp_remove;
  typedef class bw_test_weighted;
  typedef class bw_test_ecc;
  typedef class bw_test_ecc_prefix;
  typedef class bw_test_ecc_walk;
  typedef class bw_test_cmd_errors;
  typedef class bw_test_reset_alone;
  typedef class bw_test_reset_mid;
  typedef class bw_test_reset_first;
  typedef class bw_test_em_move;
  typedef class bw_test_scrub_race;
  typedef class bw_test_em_capacity;
  typedef class bw_test_lpm_full;
  typedef class bw_test_exc_profiles;
  typedef class bw_test_rule_snap;
  typedef class bw_test_ecc_all;
  typedef class bw_test_ecc_order;
  typedef class bw_test_toeplitz_key;
  typedef class bw_test_stage_write;
  typedef class bw_test_readback_mixed;
  typedef class bw_test_readback_trie;
  typedef class bw_test_commit_writes;
  typedef class bw_test_scrub_load;
  typedef class bw_test_dst_window;
  typedef class bw_test_acl_desc;
  typedef class bw_test_readback_acl;
  typedef class bw_test_acl_hash_commit;
  typedef class bw_test_family_interleave;
  typedef class bw_test_family_commit;
  typedef class bw_test_ecc_log_empty;
  typedef class bw_test_cmd_error_order;
  typedef class bw_test_reg_reset;

  // Register offsets of the registers section
  localparam bit [11:0] R_ID             = 12'h000;
  localparam bit [11:0] R_CTRL           = 12'h020;
  localparam bit [11:0] R_STATUS         = 12'h024;
  localparam bit [11:0] R_EPOCH          = 12'h028;
  localparam bit [11:0] R_SEQ_DONE       = 12'h02C;
  localparam bit [11:0] R_CMD_ERR        = 12'h030;
  localparam bit [11:0] R_DRAIN_COUNT    = 12'h034;
  localparam bit [11:0] R_DRAIN_WAIT     = 12'h038;
  localparam bit [11:0] R_WRITES         = 12'h03C;
  localparam bit [11:0] R_IRQ_STATUS     = 12'h040;
  localparam bit [11:0] R_IRQ_ENABLE     = 12'h044;
  localparam bit [11:0] R_TOEPLITZ_KEY0  = 12'h080;
  localparam bit [11:0] R_MSLOT_LO       = 12'h110;
  localparam bit [11:0] R_ECC_LOG_HEAD   = 12'h200;
  localparam bit [11:0] R_ECC_LOG_STATUS = 12'h204;
  localparam bit [11:0] R_ECC_LOG_POP    = 12'h208;
  localparam bit [11:0] R_ECC_COUNT_SEL  = 12'h20C;
  localparam bit [11:0] R_ECC_COUNT      = 12'h210;
  localparam bit [11:0] R_SCRUB_PASSES   = 12'h214;
  localparam bit [11:0] R_SCRUB_POS      = 12'h218;
  localparam bit [11:0] R_RULE_SEL       = 12'h300;
  localparam bit [11:0] R_RULE_CNT_LO    = 12'h304;
  localparam bit [11:0] R_RULE_CNT_HI    = 12'h308;

  localparam bit [31:0] ID_VALUE = 32'h4257_4143;

  // IRQ_STATUS causes and the CMD_ERR code of an unknown opcode
  localparam bit [31:0] IRQ_CMD_ERR    = 32'h0000_0002;
  localparam bit [31:0] IRQ_ALL        = 32'h0000_007F;
  localparam int        CMD_ERR_OPCODE = 1;

  localparam string EM_HASH_VECTORS = "dv/tests/cases/em_hash_vectors.txt";

  // ===========================================================================
  // ACL rules
  // ===========================================================================

  // a valid rule with every field a wildcard
  function automatic bw_acl_rule_t acl_rule(int number, int action, int qos = 0, int nh = 0);
    bw_acl_rule_t r;
    r = '0;
    r.valid = 1'b1;
    r.rule = RULE_W'(number);
    r.action = 3'(action);
    r.qos = QOS_W'(qos);
    r.nh = NH_W'(nh);
    return r;
  endfunction

  // the rule with a prefix constraint on an address field
  function automatic bw_acl_rule_t acl_prefix(bw_acl_rule_t r, int field, bit [127:0] value, int len);
    bw_rc_addr_t a;
    a.care = 1'b1;
    a.len = 8'(len);
    a.value = prefix_bits(value, len);
    if (field == AF_SRC) r.src = a;
    else r.dst = a;
    return r;
  endfunction

  // the rule with a masked constraint on one of the narrow fields
  function automatic bw_acl_rule_t acl_masked(bw_acl_rule_t r, int field, int value, int mask);
    bw_rc_mask8_t m;
    m.care = 1'b1;
    m.value = 8'(value);
    m.mask = 8'(mask);
    case (field)
      AF_PROTO:    r.proto = m;
      AF_DSCP:     r.dscp = m;
      AF_TCPFLAGS: r.tcp_flags = m;
      AF_INPORT:   r.inport = m;
      default:     r.flags = m;
    endcase
    return r;
  endfunction

  // the rule with a port range
  function automatic bw_acl_rule_t acl_ports(bw_acl_rule_t r, int field, int low, int high);
    bw_rc_range_t g;
    g.care = 1'b1;
    g.lo = 16'(low);
    g.hi = 16'(high);
    if (field == AF_SPORT) r.sport = g;
    else r.dport = g;
    return r;
  endfunction

  // the rule with a constraint that one value of the field alone meets
  function automatic bw_acl_rule_t acl_pinned(bw_acl_rule_t r, int field, bit [127:0] value);
    case (field)
      AF_SRC, AF_DST:     return acl_prefix(r, field, value, 128);
      AF_SPORT, AF_DPORT: return acl_ports(r, field, int'(value[15:0]), int'(value[15:0]));
      default:            return acl_masked(r, field, int'(value[7:0]), 8'hFF);
    endcase
  endfunction

  // ===========================================================================
  // ACL table with a hash node on every level
  // ===========================================================================

  // The rules of level k pin the fields of levels 0 to k - 1 to the chain
  // values and their own field to other values, so that the builder makes a
  // hash node on field k of every level, each reached through the entry of
  // the chain value above it. A rule with no constraint lies under all of
  // them and is what a header off the chain finds. The chain key is an IPv4
  // TCP header, whose addresses are pinned as /128 values.
  class bw_acl_chain;
    localparam int SIDE = 3;   // rules off the chain on levels 0 to 6
    localparam int LAST = 9;   // rules of level 7, the chain value among them

    int         fields[ACL_LEVELS];
    bw_rng      rng;
    int         table_id;
    int         ports[$];      // ports on the table: the chain port, the side ports, one more
    bit [127:0] chain[ACL_LEVELS];
    bit [127:0] side[ACL_LEVELS][$];
    int         rules;

    function new(bw_rng rng);
      this.rng = rng;
      fields = '{AF_DST, AF_SRC, AF_PROTO, AF_SPORT, AF_DSCP, AF_INPORT, AF_TCPFLAGS, AF_DPORT};
    endfunction

    // a value of the field that is neither the chain value nor a side value
    function bit [127:0] other(int level);
      bit [127:0] value;
      int         found[$];
      do begin
        case (fields[level])
          AF_SRC, AF_DST: value = {rng.next32(), 96'h0};
          AF_PROTO:       value = 128'(rng.chance(50) ? 50 : 89);
          AF_DSCP:        value = 128'(rng.range(0, 63));
          AF_INPORT:      value = 128'(ports[$]);
          AF_TCPFLAGS:    value = 128'(rng.range(0, 255));
          default:        value = 128'(rng.range(1, 65535));
        endcase
        found = side[level].find_first_index(x) with (x == value);
      end while (value == chain[level] || found.size() != 0);
      return value;
    endfunction

    // the rules on table table_id of t, and every port of the list on it
    function void make(bw_tables t, bw_table_gen tgen, int table_id, int first_port);
      bw_acl_rule_t r;
      int           count;
      this.table_id = table_id;
      ports.delete();
      for (int p = first_port; p < first_port + SIDE + 2; p++) ports.push_back(p);
      chain = '{default: '0};
      chain[0] = {rng.next32(), 96'h0};
      chain[1] = {rng.next32(), 96'h0};
      chain[2] = 128'd6;
      chain[3] = 128'(rng.range(1024, 65535));
      chain[4] = 128'(rng.range(0, 63));
      chain[5] = 128'(ports[0]);
      chain[6] = 128'(rng.range(1, 255));
      chain[7] = 128'(rng.range(1, 65535));
      foreach (side[k]) side[k].delete();
      for (int k = 0; k < ACL_LEVELS; k++) begin
        count = k == ACL_LEVELS - 1 ? LAST - 1 : SIDE;
        for (int i = 0; i < count; i++) begin
          if (fields[k] == AF_PROTO) side[k].push_back(i == 0 ? 128'd17 : i == 1 ? 128'd47 : 128'd132);
          else if (fields[k] == AF_INPORT) side[k].push_back(128'(ports[1 + i]));
          else side[k].push_back(other(k));
        end
      end

      t.acl[table_id].delete();
      for (int k = 0; k < ACL_LEVELS; k++) begin
        foreach (side[k][i]) begin
          r = acl_rule(100 + 10 * k + i, tgen.random_action(), rng.range(0, 7), rng.range(1, 65535));
          for (int j = 0; j < k; j++) r = acl_pinned(r, fields[j], chain[j]);
          r = acl_pinned(r, fields[k], side[k][i]);
          t.acl[table_id].push_back(r);
        end
      end
      r = acl_rule(100 + 10 * ACL_LEVELS, tgen.random_action(), rng.range(0, 7), rng.range(1, 65535));
      foreach (chain[j]) r = acl_pinned(r, fields[j], chain[j]);
      t.acl[table_id].push_back(r);
      t.acl[table_id].push_back(acl_rule(4000, tgen.random_action(), rng.range(0, 7),
                                         rng.range(1, 65535)));
      rules = t.acl[table_id].size();
      foreach (ports[i]) begin
        t.profile[ports[i]].acl_en = 1'b1;
        t.profile[ports[i]].acl_table = ACL_TBL_W'(table_id);
        t.profile[ports[i]].inner_key = 1'b0;
      end
    endfunction

    // A header on the chain down to level depth, which there takes a side
    // value (way 0), a value of no rule (way 1) or, on the source port level,
    // no ports at all as a non-first fragment (way 2). Depth ACL_LEVELS
    // follows the whole chain.
    function bw_hdr_spec header(int depth, int way);
      bw_hdr_spec s;
      bit [127:0] value[ACL_LEVELS];
      value = chain;
      if (depth < ACL_LEVELS)
        value[depth] = way == 0 ? side[depth][rng.range(0, side[depth].size() - 1)] : other(depth);
      s = new();
      s.port = int'(value[5]);
      s.ipv6 = 1'b0;
      s.dst = value[0];
      s.src = value[1];
      s.proto = value[2][7:0];
      s.sport = value[3][15:0];
      s.dscp = value[4][5:0];
      s.tcp_flags = value[6][7:0];
      s.dport = value[7][15:0];
      s.payload = 16;
      if (way == 2 && depth == 3) begin
        s.sport = chain[3][15:0];
        s.frag_off = rng.range(1, 400);
        s.frag_mf = rng.chance(50);
      end
      return s;
    endfunction

    // a header of random depth and way
    function bw_hdr_spec any_header();
      int depth;
      int way;
      depth = rng.range(0, ACL_LEVELS);
      way = rng.range(0, 1);
      if (depth == 3 && rng.chance(30)) way = 2;
      return header(depth, way);
    endfunction
  endclass

  // Words of the stored graph of an ACL table that hold a pointer to a hash
  // node, as {bank, row} keys, and the level of the node each one names
  function automatic void hash_parents(bw_builder builder, bit version, int table_id,
                                       ref longint keys[$], ref int levels[$]);
    bw_acl_ptr_t  ptr;
    bw_acl_node_t node;
    bw_acl_hash_t entry;
    bw_acl_desc_t desc;
    bw_acl_ptr_t  todo[$];
    int           depth[$];
    int           level;
    int           bank;
    keys.delete();
    levels.delete();
    ptr = bw_acl_ptr_t'(builder.stored(BK_ACL_ROOT, int'({version, 4'(table_id)})));
    if (ptr.valid && !ptr.leaf && ptr.hash) begin
      keys.push_back(bw_builder::key(BK_ACL_ROOT, int'({version, 4'(table_id)})));
      levels.push_back(0);
    end
    todo.push_back(ptr);
    depth.push_back(0);
    while (todo.size() != 0) begin
      ptr = todo.pop_front();
      level = depth.pop_front();
      if (!ptr.valid || ptr.leaf || level >= ACL_LEVELS) continue;
      node = bw_acl_node_t'(builder.stored(int'(bk_acl_node(level)), int'(ptr.idx)));
      if (ptr.hash) begin
        bank = int'(bk_acl_hash(level));
        desc = bw_acl_desc_t'(builder.stored(int'(bk_acl_desc(level)),
                                             (int'(version) << BW_CFG_BUILD.acl_desc_aw) |
                                             int'(ptr.desc)));
        for (int row = int'(desc.base); row < int'(desc.base) + (1 << int'(desc.bits)); row++) begin
          entry = bw_acl_hash_t'(builder.stored(bank, row));
          if (!entry.valid || entry.owner != PTR_W'(ptr.idx)) continue;
          if (entry.child.valid && !entry.child.leaf && entry.child.hash) begin
            keys.push_back(bw_builder::key(bank, row));
            levels.push_back(level + 1);
          end
          todo.push_back(entry.child);
          depth.push_back(level + 1);
        end
      end
      for (int c = 0; c < 4; c++) begin
        if (c > 0 && ptr.hash) break;
        if (c > 1 && int'(node.kind) == NODE_BIN) break;
        if (node.child[c].valid && !node.child[c].leaf && node.child[c].hash) begin
          keys.push_back(bw_builder::key(int'(bk_acl_node(level)), int'(ptr.idx)));
          levels.push_back(level + 1);
        end
        todo.push_back(node.child[c]);
        depth.push_back(level + 1);
      end
    end
  endfunction

  // ===========================================================================
  // Base test
  // ===========================================================================

  class bw_top_test;
    string       name;
    bw_env       env;
    bw_table_gen tgen;
    bw_traffic   traffic;
    int          reset_errors;

    // name, environment and generators of a new test
    function void attach(string name, bw_env env);
      this.name = name;
      this.env = env;
      tgen = new(env.rng);
      traffic = new(env.rng, tgen);
      reset_errors = 0;
    endfunction

    static function bw_top_test create(string name, bw_env env);
      bw_top_test test;
      case (name)
        "smoke":             begin bw_test_smoke       t = new(); test = t; end
        "random":            begin bw_test_random      t = new(); test = t; end
        "latency":           begin bw_test_latency     t = new(); test = t; end
        "throughput":        begin bw_test_throughput  t = new(); test = t; end
        "commit_traffic":    begin bw_test_commit      t = new(); test = t; end
        "acl_commit_stall":  begin bw_test_acl_stall   t = new(); test = t; end
        "bulk_load":         begin bw_test_bulk        t = new(); test = t; end
        "fragment":          begin bw_test_fragment    t = new(); test = t; end
        "ipv6_long_chain":   begin bw_test_long_chain  t = new(); test = t; end
        "vxlan_bad_inner":   begin bw_test_bad_inner   t = new(); test = t; end
        "vxlan_first_fragment": begin bw_test_vxlan_fragment t = new(); test = t; end
        "vxlan_v6_first_fragment": begin bw_test_vxlan_v6_first t = new(); test = t; end
        "vxlan_fragment_inner_len": begin bw_test_vxlan_frag_len t = new(); test = t; end
        "vxlan_fragment_cut": begin bw_test_vxlan_frag_cut t = new(); test = t; end
        "vxlan_later_fragment": begin bw_test_vxlan_later_frag t = new(); test = t; end
        "stacked":           begin bw_test_stacked     t = new(); test = t; end
        "deep_walk":         begin bw_test_deep_walk   t = new(); test = t; end
        "v4_v6_host":        begin bw_test_v4_v6       t = new(); test = t; end
        "ecmp_remove":       begin bw_test_ecmp_remove t = new(); test = t; end
        "ecmp_weighted":     begin bw_test_weighted    t = new(); test = t; end
        "ecc":               begin bw_test_ecc         t = new(); test = t; end
        "ecc_trie_prefix":   begin bw_test_ecc_prefix  t = new(); test = t; end
        "ecc_trie_walk":     begin bw_test_ecc_walk    t = new(); test = t; end
        "cmd_errors":        begin bw_test_cmd_errors  t = new(); test = t; end
        "reset_alone":       begin bw_test_reset_alone t = new(); test = t; end
        "reset_mid_traffic": begin bw_test_reset_mid   t = new(); test = t; end
        "reset_first_cycle": begin bw_test_reset_first t = new(); test = t; end
        "em_move":           begin bw_test_em_move     t = new(); test = t; end
        "scrub_race":        begin bw_test_scrub_race  t = new(); test = t; end
        "em_capacity":       begin bw_test_em_capacity t = new(); test = t; end
        "lpm_full":          begin bw_test_lpm_full    t = new(); test = t; end
        "exc_profiles":      begin bw_test_exc_profiles t = new(); test = t; end
        "rule_snap":         begin bw_test_rule_snap   t = new(); test = t; end
        "ecc_all_banks":     begin bw_test_ecc_all     t = new(); test = t; end
        "ecc_log_order":     begin bw_test_ecc_order   t = new(); test = t; end
        "toeplitz_key":      begin bw_test_toeplitz_key t = new(); test = t; end
        "stage_write":       begin bw_test_stage_write t = new(); test = t; end
        "readback_mixed":    begin bw_test_readback_mixed t = new(); test = t; end
        "readback_trie":     begin bw_test_readback_trie t = new(); test = t; end
        "commit_writes":     begin bw_test_commit_writes t = new(); test = t; end
        "scrub_load":        begin bw_test_scrub_load  t = new(); test = t; end
        "dst_past_window":   begin bw_test_dst_window  t = new(); test = t; end
        "acl_desc_flips":    begin bw_test_acl_desc    t = new(); test = t; end
        "readback_acl":      begin bw_test_readback_acl t = new(); test = t; end
        "acl_hash_commit":   begin bw_test_acl_hash_commit t = new(); test = t; end
        "family_interleave": begin bw_test_family_interleave t = new(); test = t; end
        "family_commit":     begin bw_test_family_commit t = new(); test = t; end
        "ecc_log_empty":     begin bw_test_ecc_log_empty t = new(); test = t; end
        "cmd_error_order":   begin bw_test_cmd_error_order t = new(); test = t; end
        "reg_reset":         begin bw_test_reg_reset t = new(); test = t; end
        default:             test = null;
      endcase
      if (test != null) test.attach(name, env);
      return test;
    endfunction

    virtual task body();
    endtask

    task run();
      int value;
      if ($value$plusargs("gap=%d", value)) env.hdr.gap_pct = value;
      if ($value$plusargs("stall=%d", value)) env.mon.stall_pct = value;
      reset(16);
      env.start();
      env.wait_ready();
      body();
      env.finish(name);
    endtask

    // -------------------------------------------------------------------------
    // Reset with the port rule checked
    // -------------------------------------------------------------------------

    function bit any_ready();
      return env.vif.s_hdr_tready || env.vif.s_axi_awready || env.vif.s_axi_wready ||
             env.vif.s_axi_arready || env.vif.s_axil_awready || env.vif.s_axil_wready ||
             env.vif.s_axil_arready || env.vif.m_res_tvalid;
    endfunction

    task reset(int cycles, bit clear = 0);
      @(negedge env.vif.clk);
      env.vif.rst_n = 1'b0;
      env.drive_idle();
      if (clear) env.forget();
      repeat (cycles) begin
        @(posedge env.vif.clk);
        #1;
        check_quiet("in reset");
      end
      @(negedge env.vif.clk);
      env.vif.rst_n = 1'b1;
      repeat (2) begin
        @(posedge env.vif.clk);
        #1;
        check_quiet("after reset");
      end
    endtask

    // Reset with headers, results and commands in flight, and the model
    // cleared with the block
    task reset_in_traffic(bw_tables t);
      env.mon.stall_pct = 30;
      for (int i = 0; i < 600; i++) env.offer(traffic.next());
      void'(env.builder.build(tgen.mutate(t, 10)));
      env.send_commands();
      env.wait_cycles(env.rng.range(100, 400));
      env.watch_enable = 0;
      reset(3, 1'b1);
      env.watch_enable = 1;
      env.wait_ready();
    endtask

    function void check_quiet(string when);
      if (any_ready()) begin
        reset_errors++;
        fail($sformatf("a port is ready or m_res_tvalid is high %s at cycle %0d",
                       when, env.vif.cycle));
      end
    endfunction

    // -------------------------------------------------------------------------
    // Helpers
    // -------------------------------------------------------------------------

    // one failed check, counted with the read-back errors
    function void fail(string text);
      env.readback_errors++;
      $display("ERROR: %s", text);
    endfunction

    // Stop before any EM placement when the bucket hashes disagree with the
    // vectors, because every later EM miss would then be misleading.
    function void check_em_hash();
      if (bw_builder::em_vector_errors(EM_HASH_VECTORS) != 0)
        $fatal(1, "%s: EM bucket hashes disagree with %s", name, EM_HASH_VECTORS);
    endfunction

    // -------------------------------------------------------------------------
    // Tables
    // -------------------------------------------------------------------------

    // load a version and aim the random traffic at it
    task load_traffic(bw_tables t);
      env.load(t);
      traffic.t = t;
    endtask

    function bw_tables small_tables();
      return tgen.make(12, 6, 3, 5, 2);
    endfunction

    function bw_tables sized_tables();
      return tgen.make(300, 200, 120, 120, 40);
    endfunction

    function void ports_on_vrf(bw_tables t, int vrf, bit permit = 1'b0);
      for (int p = 0; p < 64; p++) begin
        t.profile[p].vrf = VRF_W'(vrf);
        if (permit) t.profile[p].def_action = ACT_PERMIT;
      end
    endfunction

    // ACL lookups of every port on one table, keyed on the outer header
    function void ports_on_acl(bw_tables t, int table_id);
      for (int p = 0; p < 64; p++) begin
        t.profile[p].acl_en = 1'b1;
        t.profile[p].acl_table = ACL_TBL_W'(table_id);
        t.profile[p].inner_key = 1'b0;
      end
    endfunction

    // outer key on even ports, inner key on odd ports
    function void inner_key_on_odd_ports(bw_tables t);
      for (int p = 0; p < 64; p++) t.profile[p].inner_key = p % 2;
    endfunction

    function bw_route_t nh_route(int id);
      bw_route_t route;
      route = '0;
      route.valid = 1'b1;
      route.id = NH_W'(id);
      return route;
    endfunction

    function bw_route_t group_route(int group);
      bw_route_t route;
      route = nh_route(group);
      route.is_group = 1'b1;
      return route;
    endfunction

    function bw_prefix_t route_prefix(int vrf, bit ipv6, int len, bit [127:0] addr,
                                      bw_route_t route);
      bw_prefix_t p;
      p.vrf = VRF_W'(vrf);
      p.ipv6 = ipv6;
      p.len = len;
      p.value = prefix_bits(addr, len);
      p.route = route;
      return p;
    endfunction

    // rule on a range of destination ports, every other field a wildcard
    function bw_acl_rule_t dport_rule(int rule, bw_action_e action, int low, int high);
      return acl_ports(acl_rule(rule, action), AF_DPORT, low, high);
    endfunction

    function bw_em_host_t host_route(int vrf, bit ipv6, bit [127:0] dst, int id);
      bw_em_host_t h;
      h = '0;
      h.vrf = VRF_W'(vrf);
      h.ipv6 = ipv6;
      h.dst = dst;
      h.route.valid = 1'b1;
      h.route.id = NH_W'(id);
      return h;
    endfunction

    // a random flow on the VRF and destination of a host entry
    function bw_em_flow_t flow_over(bw_em_host_t h);
      bw_em_flow_t f;
      f = tgen.random_flow();
      f.vrf = h.vrf;
      f.ipv6 = h.ipv6;
      f.dst = h.dst;
      f.src = tgen.random_addr(f.ipv6);
      return f;
    endfunction

    // every port on VRF 3 with permit, VRF 3 default routes 44 and 66
    function bw_tables vrf3_tables();
      bw_tables t;
      t = new();
      ports_on_vrf(t, 3, 1'b1);
      t.vrf_word[3].v4_default.valid = 1'b1;
      t.vrf_word[3].v4_default.id = 16'd44;
      t.vrf_word[3].v6_default.valid = 1'b1;
      t.vrf_word[3].v6_default.id = 16'd66;
      return t;
    endfunction

    // One prefix on every trie level of the family along one address, so
    // that a lookup of the address reads both words of every level
    function void deep_chain(bw_tables t, int vrf, bit ipv6, bit [127:0] dst);
      int len;
      for (int level = 0; level <= (ipv6 ? LPM_STAGES : 3); level++) begin
        len = (level == 0) ? env.rng.range(1, 8) : 8 * level + env.rng.range(level == 1 ? 1 : 0, 7);
        t.prefixes.push_back(route_prefix(vrf, ipv6, len, dst, nh_route(env.rng.range(1, 65535))));
      end
    endfunction

    // -------------------------------------------------------------------------
    // Headers
    // -------------------------------------------------------------------------

    task traffic_run(int count, int port = -1);
      for (int i = 0; i < count; i++) env.offer(traffic.next(port));
      env.drain_results();
    endtask

    function bw_hdr_spec plain(int port, bit ipv6, bit [127:0] src, bit [127:0] dst, int proto,
                               int sport, int dport);
      bw_hdr_spec s;
      s = new();
      s.port = port;
      s.ipv6 = ipv6;
      s.src = src;
      s.dst = dst;
      s.proto = 8'(proto);
      s.sport = 16'(sport);
      s.dport = 16'(dport);
      s.payload = 16;
      return s;
    endfunction

    // a random header made QinQ and IPv6 with four extension headers
    function bw_hdr_spec qinq_ipv6(int port);
      bw_hdr_spec s;
      s = traffic.next(port);
      s.vxlan = 1'b0;
      s.inner = null;
      s.fault = F_NONE;
      s.tags = 2;
      s.ipv6 = 1'b1;
      s.src = tgen.random_addr(1'b1);
      if (s.dst[95:0] == 0) s.dst = tgen.random_addr(1'b1);
      s.frag_off = 0;
      s.frag_mf = 0;
      s.long_len = 0;
      s.ext = '{0, 60, 43, 60};
      s.ext_len = '{0, 0, 0, 0};
      return s;
    endfunction
  endclass

  // ===========================================================================
  // Smoke and random
  // ===========================================================================

  class bw_test_smoke extends bw_top_test;
    virtual task body();
      bw_tables    t;
      bw_em_flow_t f;
      t = small_tables();
      // a flow override on top of a host route
      if (t.hosts.size() != 0) f = flow_over(t.hosts[0]);
      else f = tgen.random_flow();
      t.flows.push_back(f);
      load_traffic(t);
      env.hdr.gap_pct = 20;
      env.mon.stall_pct = 10;
      traffic_run(200);
    endtask
  endclass

  class bw_test_random extends bw_top_test;
    virtual task body();
      bw_tables t;
      bw_tables next;
      int       count;
      int       epoch;
      if (!$value$plusargs("headers=%d", count)) count = 3000;
      t = sized_tables();
      load_traffic(t);
      env.hdr.gap_pct = 30;
      env.mon.stall_pct = 25;
      for (int i = 0; i < count; i++) env.offer(traffic.next());

      // two commits under traffic
      env.wait_cycles(count / 3);
      next = tgen.mutate(t, 20);
      next.prefixes.delete(0);
      env.load(next);
      env.wait_cycles(count / 3);
      traffic.t = next;
      next = tgen.mutate(next, 20);
      next.acl[1].delete(0);
      env.load(next);
      env.drain_results();
    endtask
  endclass

  // ===========================================================================
  // Targets
  // ===========================================================================

  // ===========================================================================
  // Latency of the build by the specification
  // ===========================================================================

  // Access stages of a bank by the geometry rule of the implementation
  // document (section 6.1.4): an address stage from 48 macros when the bank
  // is two or more macros wide, a read stage from 96 macros or 64 tiles, a
  // correction stage from 256 macros, two of each from 512, none in flops.
  function automatic bw_stages_t spec_geometry_stages(int bank);
    /* verilator no_inline_task */
    int         depth;
    int         width;
    int         cols;
    int         kind;
    int         macros;
    int         tiles;
    bw_stages_t st;
    depth  = bank_ram_rows(BW_CFG_BUILD, bank);
    cols   = bank_ram_cols(bank);
    width  = cols * secded_w(bank_width(BANK_W'(bank)));
    kind   = sram_kind(depth, width, cols);
    macros = sram_macros(kind, depth, width, cols);
    tiles  = sram_tiles(kind, depth);
    st     = '{addr: 2'd0, read: 2'd0, ecc: 1'b0};
    if (depth * width <= SRAM_FLOP_BITS) return st;
    if (macros >= 512) return '{addr: 2'd2, read: 2'd2, ecc: 1'b1};
    if (macros >= 48 && macros >= 2 * tiles) st.addr = 2'd1;
    if (macros >= 96 || tiles >= 64) st.read = 2'd1;
    if (macros >= 256) st.ecc = 1'b1;
    return st;
  endfunction

  // Stages of a trie array (LPM specification, section 4.2). Every array has
  // the address stage. The level-0 walk array adds a read stage from 64
  // tiles, a node walk array a read and a correction stage from 256 macros,
  // and a prefix array a read stage from 48 macros or 64 tiles, or two read
  // stages and correction from 256 macros, three read stages for an IPv4
  // prefix array.
  function automatic bw_stages_t spec_trie_stages(int bank);
    /* verilator no_inline_task */
    int         depth;
    int         width;
    int         kind;
    int         macros;
    int         tiles;
    bw_stages_t st;
    depth  = bank_ram_rows(BW_CFG_BUILD, bank);
    width  = secded_w(bank_width(BANK_W'(bank)));
    kind   = sram_kind(depth, width, 1);
    macros = sram_macros(kind, depth, width, 1);
    tiles  = sram_tiles(kind, depth);
    st     = '{addr: 2'd1, read: 2'd0, ecc: 1'b0};
    if (bank == BK_LPM_L0) begin
      if (tiles >= 64) st.read = 2'd1;
    end else if (is_lpm_walk_bank(bank)) begin
      if (macros >= 256) st = '{addr: 2'd1, read: 2'd2, ecc: 1'b1};
    end else if (macros >= 256) begin
      st = '{addr: 2'd1, read: trie_family(bank) == 0 ? 2'd3 : 2'd2, ecc: 1'b1};
    end else if (macros >= 48 || tiles >= 64) begin
      st.read = 2'd1;
    end
    return st;
  endfunction

  function automatic int spec_bank_lat(int bank);
    /* verilator no_inline_task */
    bw_stages_t st;
    st = (is_lpm_walk_bank(bank) || is_lpm_pfx_bank(bank)) ? spec_trie_stages(bank) :
        spec_geometry_stages(bank);
    return 1 + int'(st.addr) + int'(st.read) + int'(st.ecc);
  endfunction

  // Level latency D(w) of a walk array. The last stage of a family has no
  // walk array, and its walk ends at the access.
  function automatic int spec_walk_cycles(int level, bit ipv6);
    /* verilator no_inline_task */
    if (level >= trie_last_stage(ipv6)) return 0;
    return spec_bank_lat(level == 0 ? int'(BK_LPM_L0) : trie_walk_bank(level, ipv6));
  endfunction

  // Level latency D(p) of a prefix array: LAT + 1, or LAT with correction
  function automatic int spec_pfx_cycles(int level, bit ipv6);
    /* verilator no_inline_task */
    int bank;
    bank = level == 0 ? int'(BK_LPM_L0P) : trie_pfx_bank(level, ipv6);
    return spec_bank_lat(bank) + (spec_trie_stages(bank).ecc ? 0 : 1);
  endfunction

  // access cycle A(w) of a level of a family, from the level-0 access
  function automatic int spec_trie_access(int level, bit ipv6);
    /* verilator no_inline_task */
    int cycle;
    cycle = 0;
    for (int k = 0; k < level; k++) cycle += spec_walk_cycles(k, ipv6);
    return cycle;
  endfunction

  // lag G of a family's best match behind its walk
  function automatic int spec_trie_lag(bit ipv6);
    /* verilator no_inline_task */
    int lag;
    lag = 0;
    for (int level = 0; level <= trie_last_stage(ipv6); level++)
      if (spec_pfx_cycles(level, ipv6) - spec_walk_cycles(level, ipv6) > lag)
        lag = spec_pfx_cycles(level, ipv6) - spec_walk_cycles(level, ipv6);
    return lag;
  endfunction

  // the two walks meet at the access of the result array
  function automatic int spec_trie_meet();
    /* verilator no_inline_task */
    int done[2];
    for (int f = 0; f < 2; f++)
      done[f] = spec_trie_access(trie_last_stage(f[0]), f[0]) + spec_trie_lag(f[0]);
    return done[0] > done[1] ? done[0] : done[1];
  endfunction

  function automatic int spec_lat_lpm();
    /* verilator no_inline_task */
    return spec_trie_meet() + spec_bank_lat(BK_LPM_RES) + 1;
  endfunction

  // L + 3 + T of the ECMP specification (section 5)
  function automatic int spec_lat_ecmp();
    /* verilator no_inline_task */
    int members;
    int stages;
    int leaves;
    int depth;
    int slowest;
    members = int'(BW_CFG_BUILD.ecmp_members);
    stages = (members + ECMP_PER_STAGE - 1) / ECMP_PER_STAGE;
    leaves = stages * (members < ECMP_PER_STAGE ? members : ECMP_PER_STAGE);
    depth = 1;
    while ((1 << depth) < leaves) depth++;
    slowest = 1;
    for (int k = 0; k < stages; k++)
      if (spec_bank_lat(bk_ecmp(k)) > slowest) slowest = spec_bank_lat(bk_ecmp(k));
    return slowest + 3 + (depth + 1) / 2;
  endfunction

  // Block latency: the route path ends at the ECMP result, and the later of
  // it and the ACL result sets final resolution.
  function automatic int spec_route_latency();
    /* verilator no_inline_task */
    return LAT_ADMIT + LAT_PARSE + 1 + spec_lat_lpm() + spec_lat_ecmp() + 2;
  endfunction

  function automatic int acl_branch_latency();
    /* verilator no_inline_task */
    return acl_branch_cycles();
  endfunction

  // Figures of the package, evaluated once at elaboration, so that the
  // simulator does not unroll the bank geometry functions at every call
  localparam int PKG_LAT_LPM = lat_lpm(BW_CFG_BUILD);
  localparam int PKG_LAT_ECMP = lat_ecmp(BW_CFG_BUILD);
  localparam int PKG_BLOCK = t_final(BW_CFG_BUILD) + 2;
  localparam int PKG_ACL_BRANCH = lat_acl_branch(BW_CFG_BUILD);

  class bw_test_latency extends bw_top_test;
    // The latency of the build is the later of the route path and the ACL
    // branch. Both must be within the limit on their own.
    task check_fixed(string when, int expected);
      $display("latency: %s, acceptance to m_res_tvalid %0d to %0d cycles, build figure %0d, limit 64",
               when, env.sb.lat_min, env.sb.lat_max, expected);
      if (env.sb.lat_count == 0) begin
        fail($sformatf("no result measured %s", when));
        return;
      end
      if (env.sb.lat_max > 64)
        fail($sformatf("latency %0d cycles exceeds 64 %s", env.sb.lat_max, when));
      if (env.sb.lat_min != env.sb.lat_max)
        fail($sformatf("latency varies from %0d to %0d cycles %s without backpressure",
                       env.sb.lat_min, env.sb.lat_max, when));
      if (env.sb.lat_min != expected || env.sb.lat_max != expected)
        fail($sformatf("latency %0d to %0d cycles %s, the build's figure is %0d",
                       env.sb.lat_min, env.sb.lat_max, when, expected));
    endtask

    // the terms of the route path, the trie walks first
    function int report_terms();
      int route;
      int acl;
      int expected;
      int listed;
      for (int f = 0; f < 2; f++) begin
        string levels;
        levels = "";
        for (int level = 0; level <= trie_last_stage(f[0]); level++)
          levels = {levels, $sformatf(" %0d/%0d", spec_walk_cycles(level, f[0]),
                                      spec_pfx_cycles(level, f[0]))};
        $display("latency: %s walk D(w)/D(p) of levels 0 to %0d:%s, last access %0d, lag %0d",
                 f ? "IPv6" : "IPv4", trie_last_stage(f[0]), levels,
                 spec_trie_access(trie_last_stage(f[0]), f[0]), spec_trie_lag(f[0]));
      end
      route = spec_route_latency();
      acl = acl_branch_latency();
      expected = route > acl ? route : acl;
      $display("latency: LAT_LPM %0d (bw_pkg %0d), LAT_ECMP %0d (bw_pkg %0d), route path %0d, ACL branch %0d, block %0d (bw_pkg %0d)",
               spec_lat_lpm(), PKG_LAT_LPM, spec_lat_ecmp(), PKG_LAT_ECMP,
               route, acl, expected, PKG_BLOCK);
      if (acl > 64) fail($sformatf("the ACL branch takes %0d cycles, above 64", acl));
      if (acl != PKG_ACL_BRANCH)
        fail($sformatf("the ACL branch takes %0d cycles by the bank latencies, bw_pkg gives %0d",
                       acl, PKG_ACL_BRANCH));
      if (route > 64) fail($sformatf("the route path takes %0d cycles, above 64", route));
      if (spec_lat_lpm() != PKG_LAT_LPM)
        fail($sformatf("bw_pkg gives LAT_LPM %0d, the specification %0d", PKG_LAT_LPM,
                       spec_lat_lpm()));
      if (spec_lat_ecmp() != PKG_LAT_ECMP)
        fail($sformatf("bw_pkg gives LAT_ECMP %0d, the specification %0d", PKG_LAT_ECMP,
                       spec_lat_ecmp()));
      // the figure of the interface specification's table, when given
      if ($value$plusargs("expect_latency=%d", listed) && listed != expected)
        fail($sformatf("the table figure %0d differs from the formula's %0d", listed, expected));
      return expected;
    endfunction

    virtual task body();
      bw_tables t;
      int       expected;
      expected = report_terms();
      t = small_tables();
      load_traffic(t);
      env.mon.stall_pct = 0;
      env.hdr.gap_pct = 0;
      // isolated headers, each into an empty result FIFO
      for (int i = 0; i < 100; i++) begin
        env.offer(traffic.next());
        env.drain_results();
      end
      check_fixed("isolated", expected);
      // back to back
      for (int i = 0; i < 300; i++) env.offer(traffic.next());
      env.drain_results();
      check_fixed("back to back", expected);

    endtask
  endclass

  // ===========================================================================
  // Scrub read return and walk cadence
  // ===========================================================================

  // Pipeline points and trie level access cycles of the build, taken once at
  // elaboration. Called in scrub_access, the package geometry functions were
  // inlined 62 times, some 160,000 lines of C++ in every whole-block build.
  localparam int SCRUB_T_KEY = t_key(BW_CFG_BUILD);
  localparam int SCRUB_T_LPM = t_lpm(BW_CFG_BUILD);
  localparam int SCRUB_T_LOOKUP = t_lookup(BW_CFG_BUILD);
  localparam int SCRUB_T_BUCKET = t_bucket(BW_CFG_BUILD);
  localparam int SCRUB_T_ECMP = t_ecmp(BW_CFG_BUILD);
  localparam int SCRUB_LPM_MEET = lpm_meet(BW_CFG_BUILD);

  typedef bit [1:0][LPM_STAGES:0][15:0] scrub_lpm_access_t;

  function automatic scrub_lpm_access_t scrub_lpm_access_table();
    scrub_lpm_access_t cycles;
    for (int family = 0; family < 2; family++) begin
      for (int level = 0; level <= LPM_STAGES; level++) begin
        cycles[family][level] = 16'(lpm_access_cycle(BW_CFG_BUILD, level, family[0]));
      end
    end
    return cycles;
  endfunction

  localparam scrub_lpm_access_t SCRUB_LPM_ACCESS = scrub_lpm_access_table();

  // lpm_access_cycle of the build, 0 below level 1
  function automatic int scrub_lpm_access(int level, bit ipv6);
    if (level <= 0) return 0;
    return int'(SCRUB_LPM_ACCESS[ipv6][level]);
  endfunction

  // Access cycle of a bank, counted from the cycle in which admission issues
  // the slot, from the pipeline points and bank latencies of the build.
  // scrub_access, scrub_return and bank_access are kept out of line: inlined,
  // each call carried a copy of the bank geometry functions.
  function automatic int scrub_access(int bank);
    /* verilator no_inline_task */
    int cycle;
    if (bank == BK_PROFILE) return LAT_ADMIT;
    if (bank == BK_VRF) return LAT_ADMIT + bank_access(BK_PROFILE) + 1;
    // a prefix array is accessed beside the walk array of its level and
    // family, and the result array where the two walks meet
    if (bank == BK_LPM_RES) return SCRUB_T_LPM + SCRUB_LPM_MEET;
    if (is_lpm_walk_bank(bank) || is_lpm_pfx_bank(bank)) begin
      cycle = trie_family(bank);
      return SCRUB_T_LPM + scrub_lpm_access(trie_level(bank), cycle == 1);
    end
    if (bank >= BK_EM_H0 && bank <= BK_EM_FSTASH) return SCRUB_T_LOOKUP;
    if (bank == BK_ACL_ROOT) return SCRUB_T_KEY;
    // a level reads its descriptor beside its node and its hash bank so that
    // the entry is corrected in time for the next level's read
    if ((bank >= BK_ACL_NODE0 && bank < BK_ACL_LEAF0) ||
        (bank >= BK_ACL_DESC0 && bank < BK_ACL_DESC0 + ACL_LEVELS)) begin
      cycle = SCRUB_T_KEY + bank_access(BK_ACL_ROOT) + 1;
      for (int k = 0; k < ACL_LEVELS; k++) begin
        if (bank == bk_acl_node(k) || bank == bk_acl_desc(k)) return cycle;
        cycle += acl_level_span(k);
        if (bank == bk_acl_hash(k)) return cycle - bank_access(bk_acl_hash(k)) - 1;
      end
    end
    if (bank >= BK_ACL_LEAF0 && bank < BK_ECMP0) return SCRUB_T_BUCKET;
    return SCRUB_T_ECMP;
  endfunction

  // Cycles of ACL level k from its node read to the next level's: the node
  // word, its predicates and the child select, or the descriptor, the hash
  // read and the entry compare, whichever is longer (ACL section 3.1).
  function automatic int acl_level_span(int level);
    int node;
    int hash;
    node = bank_access(bk_acl_node(level)) + 2;
    hash = bank_access(bk_acl_desc(level)) + bank_access(bk_acl_hash(level)) + 2;
    return node > hash ? node : hash;
  endfunction

  // Cycle of the ACL result's m_res_tvalid if it were the last to arrive,
  // from T_KEY and the bank latencies of the build (ACL section 3.1)
  function automatic int acl_branch_cycles();
    int walk;
    int leaf;
    walk = bank_access(BK_ACL_ROOT) + 2;
    for (int k = 0; k < ACL_LEVELS; k++) walk += acl_level_span(k);
    leaf = bank_access(bk_acl_leaf(0));
    for (int s = 1; s < ACL_SLOTS; s++)
      if (bank_access(bk_acl_leaf(s)) > leaf) leaf = bank_access(bk_acl_leaf(s));
    return t_key(BW_CFG_BUILD) + walk + leaf + 5 + 2;
  endfunction

  // cycles from the slot of a scrub read to its return on scrub_ret_i
  function automatic int scrub_return(int bank);
    /* verilator no_inline_task */
    return scrub_access(bank) + bank_access(bank) + 2;
  endfunction

  // one read of SCRUB_POS with the command queue level before it
  class bw_scrub_sample;
    longint pre;
    longint issued;
    longint answered;
    int     queue;
    int     word;
  endclass

  // registers read at one end of the admission span
  class bw_span_end;
    bit [31:0]      writes;
    bit [31:0]      status;
    bit [31:0]      epochs;
    bit [31:0]      passes;
    bit [31:0]      drain_wait;
    int             sent;
    int             found;
    longint         issued;
    longint         answered;
    bw_scrub_sample scrub;
  endclass

  // Words of a scrub pass are numbered across the banks, from bank 0 row 0.
  virtual class bw_scrub_test extends bw_top_test;
    // slot spacing at full header load, in cycles
    localparam int SLOT = 16;

    int starts[NUM_BANKS + 1];

    function new();
      starts[0] = 0;
      for (int b = 0; b < NUM_BANKS; b++) starts[b + 1] = starts[b] + bank_rows(b);
    endfunction

    function int pass_words();
      return starts[NUM_BANKS];
    endfunction

    function int bank_of(int word);
      int bank;
      bank = 0;
      while (bank < NUM_BANKS - 1 && word >= starts[bank + 1]) bank++;
      return bank;
    endfunction

    // word of a SCRUB_POS value, 0 for a position outside the banks
    function int position_word(bit [31:0] data);
      int bank;
      int addr;
      bank = int'(data[30:24]);
      addr = int'(data[19:0]);
      if (bank >= NUM_BANKS || addr >= bank_rows(bank)) begin
        fail($sformatf("SCRUB_POS bank %0d address %0d outside the banks", bank, addr));
        return 0;
      end
      return starts[bank] + addr;
    endfunction

    // cycles of a word from one read slot to the next
    pure virtual function int word_cost(int word);

    // Words that the walk must pass from word first with budget cycles, the
    // word under way at the start not counted
    function int needed_words(int first, longint budget);
      longint used;
      int     count;
      int     word;
      used = 0;
      count = 0;
      word = first;
      forever begin
        used += word_cost(word);
        if (used > budget) break;
        count++;
        word = word == pass_words() - 1 ? 0 : word + 1;
      end
      return count - 1;
    endfunction

    // Admission ratio of at least 15/16 over the span, both ends included
    function void check_admission(string label, int accepted, longint span);
      longint needed;
      needed = (15 * span + 15) / 16;
      if (16 * longint'(accepted) < 15 * span)
        fail($sformatf("%s: %0d headers admitted in %0d cycles, at least %0d needed for 15/16 (ratio %0.4f)",
                       label, accepted, span, needed, real'(accepted) / real'(span)));
    endfunction
  endclass

  class bw_test_throughput extends bw_scrub_test;
    bit     reg_busy;
    bit     running;
    bit     sampling;
    int     drains_seen;
    int     route_every;
    int     marker_bank[$];
    int     marker_row[$];
    bit     marked[int];
    bw_scrub_sample samples[$];

    // State shared with the forked processes of body(). Verilator 5.052 gives
    // a join_none process its own copy of a local that the process reads only
    // in a loop condition, so such state is kept out of locals.
    bw_span_end opening;
    bw_span_end closing;
    int         starved;

    function new();
      reg_busy = 0;
      running = 0;
      sampling = 0;
      drains_seen = 0;
    endfunction

    // -------------------------------------------------------------------------
    // Register port, shared by the drain poller and the span samples
    // -------------------------------------------------------------------------

    task reg_read(bit [11:0] addr, output bit [31:0] data, output longint issued,
                  output longint answered);
      bit [1:0] resp;
      while (reg_busy) @(posedge env.vif.clk);
      reg_busy = 1;
      issued = longint'(env.vif.cycle);
      env.axil.read(addr, data, resp);
      answered = longint'(env.vif.cycle);
      reg_busy = 0;
      if (resp != 2'b00) fail($sformatf("register 0x%03h read answered %0d", addr, resp));
    endtask

    task reg_write(bit [11:0] addr, bit [31:0] data);
      bit [1:0] resp;
      while (reg_busy) @(posedge env.vif.clk);
      reg_busy = 1;
      env.axil.write(addr, data, resp);
      reg_busy = 0;
      if (resp != 2'b00) fail($sformatf("register 0x%03h write answered %0d", addr, resp));
    endtask

    // Rows of a retired version go back to the free list once DRAIN_COUNT
    // shows its drain, and the epoch of later admissions is at least that count.
    task poll_drains();
      bit [31:0]      count;
      longint         issued;
      longint         answered;
      bw_scrub_sample sample;
      while (running) begin
        reg_read(R_DRAIN_COUNT, count, issued, answered);
        if (int'(count) > drains_seen) begin
          drains_seen = int'(count);
          env.builder.reclaim(drains_seen - 1);
          if (env.commits_known < drains_seen) env.commits_known = drains_seen;
        end
        if (sampling) begin
          sample_scrub(sample);
          samples.push_back(sample);
        end
        env.wait_cycles(16);
      end
    endtask

    // -------------------------------------------------------------------------
    // Versions and scrub markers
    // -------------------------------------------------------------------------

    // Every route_every-th version also changes the route of one prefix and
    // so rebuilds a trie in copy-on-write rows. The others change only EM
    // entries, group members and profiles, which all wait for a drain.
    virtual function bw_tables next_version(bw_tables base, int serial);
      bw_tables next;
      int       index;
      next = tgen.mutate(base, 4);
      if (route_every != 0 && serial % route_every == route_every - 1 &&
          next.prefixes.size() != 0) begin
        index = env.rng.range(0, next.prefixes.size() - 1);
        next.prefixes[index].route = tgen.random_route();
      end
      return next;
    endfunction

    // Single-bit errors in VRF and level-0 words of VRFs that no profile
    // selects. Only the scrubber reads them, so their count in ECC_COUNT shows
    // how far its walk got, and each one costs one scrub write-back.
    task plant_markers();
      bit used[int];
      marker_bank.delete();
      marker_row.delete();
      marked.delete();
      for (int p = 0; p < int'(BW_CFG_BUILD.ports); p++) used[int'(env.sb.versions[1].profile[p].vrf)] = 1;
      for (int row = 0; row < bank_rows(BK_VRF); row++) begin
        if (used.exists(row % 256)) continue;
        marker_bank.push_back(BK_VRF);
        marker_row.push_back(row);
      end
      for (int row = 0; row < 65536; row += 64) begin
        if (used.exists(row / 256)) continue;
        marker_bank.push_back(BK_LPM_L0);
        marker_row.push_back(row);
      end
      foreach (marker_row[i]) env.flip(marker_bank[i], marker_row[i], 1);
      foreach (marker_row[i]) marked[starts[marker_bank[i]] + marker_row[i]] = 1;
    endtask

    // correctable errors counted in the two marker banks
    task read_markers(output int found);
      bit [31:0] data;
      longint    stamp;
      found = 0;
      foreach (marker_bank[i]) begin
        if (i != 0 && marker_bank[i] == marker_bank[i - 1]) continue;
        reg_write(R_ECC_COUNT_SEL, marker_bank[i]);
        reg_read(R_ECC_COUNT, data, stamp, stamp);
        found += int'(data[15:0]);
      end
    endtask

    // -------------------------------------------------------------------------
    // Scrub position and the commands that can hold it
    // -------------------------------------------------------------------------

    // A command queued before the sample can still execute after it, so
    // the queue level is read ahead of the position.
    task sample_scrub(output bw_scrub_sample sample);
      bit [31:0] data;
      longint    stamp;
      sample = new();
      sample.pre = longint'(env.vif.cycle);
      reg_read(R_STATUS, data, stamp, stamp);
      sample.queue = int'(data[15:8]);
      reg_read(R_SCRUB_POS, data, sample.issued, sample.answered);
      sample.word = position_word(data);
    endtask

    // Registers at one end of the span. The scrub position samples of
    // poll_drains() run between the two scrub samples taken here.
    task read_span(output bw_span_end point, input bit opening_end);
      longint stamp;
      point = new();
      reg_read(R_WRITES, point.writes, point.issued, point.answered);
      point.sent = env.axi.writes_sent;
      reg_read(R_STATUS, point.status, stamp, stamp);
      reg_read(R_EPOCH, point.epochs, stamp, stamp);
      read_markers(point.found);
      reg_read(R_SCRUB_PASSES, point.passes, stamp, stamp);
      if (!opening_end) sampling = 0;
      sample_scrub(point.scrub);
      if (opening_end) sampling = 1;
      reg_read(R_DRAIN_WAIT, point.drain_wait, stamp, stamp);
    endtask

    // Longest time of a word from one read request to the next. Only a
    // marker word asks for a write-back.
    virtual function int word_cost(int word);
      int bank;
      bank = bank_of(word);
      return scrub_return(bank) + (marked.exists(word) ? 2 * SLOT : SLOT) + 2;
    endfunction

    // Longest stay of SCRUB_POS on a word. After a repaired word the read of
    // the next one waits for the slot of the write-back.
    function longint stay_limit(int word);
      int previous;
      previous = word == 0 ? pass_words() - 1 : word - 1;
      return scrub_return(bank_of(word)) + SLOT + 2 + (marked.exists(previous) ? SLOT - 1 : 0) +
          (marked.exists(word) ? 1 : 0);
    endfunction

    // Cycles that one command can take from a walk over words first to last
    // (ECC unit, section 4.3). A write costs its push cycle, and a slot more
    // in a bank of the walk. One that cancels the repair of a marker word
    // also costs the word again. A read or move holds the one read in flight.
    function int cost(bw_cmd_seen_t cmd, int first, int last);
      int word;
      int extra;
      if (cmd.bank >= NUM_BANKS || cmd.addr >= bank_rows(cmd.bank)) return 0;
      case (cmd.opcode)
        OP_WRITE: begin
          if (cmd.bank < bank_of(first) || cmd.bank > bank_of(last)) return 1;
          word = starts[cmd.bank] + cmd.addr;
          extra = word >= first && word <= last && marked.exists(word) ? word_cost(word) : 0;
          return SLOT + 1 + extra;
        end
        OP_READ: return SLOT + scrub_return(cmd.bank) + 1;
        OP_MOVE: begin
          extra = BK_EM_H0 <= bank_of(last) && BK_EM_FSTASH >= bank_of(first) ? 2 * (SLOT + 1) : 0;
          return SLOT + scrub_return(cmd.bank) + 3 + extra;
        end
        default: return 0;
      endcase
    endfunction

    // The commands taken between the two samples, and those still queued at
    // the first one, which are the last queue + 2 taken before it (one is
    // being executed and one may have dirtied the word being repaired).
    function longint allowance(bw_scrub_sample from, bw_scrub_sample upto, int first, int last);
      longint total;
      int     earlier;
      total = 0;
      earlier = 0;
      for (int i = env.axi.seen.size() - 1; i >= 0; i--) begin
        if (env.axi.seen[i].cycle > upto.answered) continue;
        if (env.axi.seen[i].cycle < from.pre) begin
          if (earlier == from.queue + 2) break;
          earlier++;
        end
        total += cost(env.axi.seen[i], first, last);
      end
      return total;
    endfunction

    // words of the pass behind the walk once this many markers were found
    function int walk_words(int found);
      if (found == 0) return 0;
      if (found > marker_row.size()) found = marker_row.size();
      return starts[marker_bank[found - 1]] + marker_row[found - 1] + 1;
    endfunction

    // the commands of one version in the order they are sent
    virtual function void order_commands();
    endfunction

    // -------------------------------------------------------------------------
    // Measurement
    // -------------------------------------------------------------------------

    virtual task body();
      bw_tables  t;
      bw_tables  next;
      int        count;
      int        epoch;
      int        built;
      bit [31:0] drains;
      longint    stamp;
      longint    span;
      longint    window;
      int        executed;
      int        scrub_writes;
      int        writes_before;
      int        needed;
      real       ratio;
      bw_scrub_sample first;
      bw_scrub_sample last;
      bw_scrub_sample chain[$];
      int        low;
      int        high;
      int        walked;
      longint    scrub_window;
      longint    scrub_allow;
      int        scrub_needed;
      int        run;
      longint    hold;
      longint    limit;
      longint    longest;
      longint    longest_limit;
      int        longest_word;
      int        holds_over;

      if (!$value$plusargs("headers=%d", count)) count = 20000;
      if (!$value$plusargs("route_every=%d", route_every)) route_every = 2;
      t = tgen.make(100, 60, 40, 40, 16);
      load_traffic(t);
      traffic.fault_pct = 2;
      env.hdr.gap_pct = 0;
      env.mon.stall_pct = 0;

      // scrubber on, with its markers ahead of it
      plant_markers();
      reg_write(R_CTRL, 32'h3);
      reg_read(R_DRAIN_COUNT, drains, stamp, stamp);
      drains_seen = int'(drains);

      // commands flow before the first header and until the last one
      env.axi.pace = 16;
      env.axi.log_on = 1;
      running = 1;
      built = 0;
      writes_before = env.builder.total_writes;
      starved = 0;
      fork
        poll_drains();
        while (running) begin
          @(posedge env.vif.clk);
          if (env.hdr.accepted != 0 && env.hdr.accepted < count && env.axi.cmds.size() == 0)
            starved++;
        end
      join_none
      fork
        begin
          while (env.hdr.accepted == 0) @(posedge env.vif.clk);
          read_span(opening, 1'b1);
        end
      join_none
      while (env.hdr.accepted < count) begin
        if (env.axi.cmds.size() < 48 && env.builder.epoch - drains_seen < 4) begin
          next = next_version(t, built);
          epoch = env.builder.build(next);
          if (env.builder.build_fail != 0) $fatal(1, "table builder failed on epoch %0d", epoch);
          env.sb.versions[epoch] = next;
          order_commands();
          env.send_commands();
          t = next;
          built++;
          if (built == 2) for (int i = 0; i < count; i++) env.offer(traffic.next());
        end else begin
          @(posedge env.vif.clk);
        end
      end
      read_span(closing, 1'b0);
      first = opening.scrub;
      last = closing.scrub;

      // finish the commands and the results
      env.drain_results();
      env.axi.wait_idle();
      running = 0;

      // The register samples bracket the admission span. The write window is
      // taken from the first issue to the last answer, the longest it can be.
      span = env.hdr.last_accept - env.hdr.first_accept + 1;
      window = closing.answered - opening.issued;
      if (window < span) window = span;
      ratio = real'(env.hdr.accepted) / real'(span);
      scrub_writes = closing.found - opening.found;
      executed = int'(closing.writes - opening.writes) - scrub_writes;
      needed = int'(window / 16) - 1;
      $display("throughput: cycles counted from the first to the last admission, both included");
      $display("throughput: %0d headers admitted in %0d cycles, ratio %0.4f (target 0.9375)",
               env.hdr.accepted, span, ratio);
      $display("throughput: %0d table writes executed in a %0d-cycle window, 1/%0.2f (target %0d, 1/16)",
               executed, window, executed > 0 ? real'(window) / executed : 0.0, needed);
      $display("throughput: %0d commits executed, %0d versions built, %0d rows held at the end",
               int'(closing.epochs - opening.epochs), built, env.builder.held_rows());
      $display("throughput: scrub %0d write-backs, walk past word %0d to %0d of %0d (first marker %0d), %0d passes",
               scrub_writes, walk_words(opening.found), walk_words(closing.found), pass_words(),
               walk_words(1), int'(closing.passes - opening.passes));
      $display("throughput: %0d table writes offered in %0d versions, head waited %0d cycles on drains",
               env.builder.total_writes - writes_before, built, closing.drain_wait - opening.drain_wait);
      $display("throughput: command port took %0d writes in the window, queue at %0d then %0d words, %0d cycles with no command waiting",
               closing.sent - opening.sent, int'(opening.status[15:8]), int'(closing.status[15:8]), starved);
      if (closing.found >= marker_row.size())
        $display("throughput: the walk passed every marker, progress is a lower bound");

      // Scrub walk. The words from the first position whose summed costs fit
      // in the window less the allowance of the commands must be passed, less
      // the word under way, and no position may stay longer than its limit
      // plus the allowance of the commands around it.
      walked = int'(closing.passes - opening.passes) * pass_words() + last.word - first.word;
      low = first.word;
      high = last.word;
      if (closing.passes != opening.passes) begin
        low = 0;
        high = pass_words() - 1;
      end
      scrub_window = last.issued - first.answered;
      scrub_allow = allowance(first, last, low, high);
      scrub_needed = needed_words(first.word, scrub_window - scrub_allow);

      // longest stay of the position, between the outer samples of a stay
      chain.push_back(first);
      foreach (samples[i])
        if (samples[i].answered > first.answered && samples[i].issued < last.issued) chain.push_back(samples[i]);
      chain.push_back(last);
      longest = 0;
      longest_limit = stay_limit(first.word);
      longest_word = first.word;
      holds_over = 0;
      run = 0;
      for (int i = 1; i <= chain.size(); i++) begin
        if (i < chain.size() && chain[i].word == chain[run].word) continue;
        if (i - 1 > run) begin
          hold = chain[i - 1].issued - chain[run].answered;
          limit = stay_limit(chain[run].word) +
              allowance(chain[run > 0 ? run - 1 : run], chain[i < chain.size() ? i : i - 1],
                        chain[run].word, chain[run].word);
          if (hold > longest) begin
            longest = hold;
            longest_limit = limit;
            longest_word = chain[run].word;
          end
          if (hold > limit) begin
            holds_over++;
            if (holds_over <= 5)
              $display("ERROR: scrub position stayed on word %0d for %0d cycles from cycle %0d, limit %0d",
                       chain[run].word, hold, chain[run].answered, limit);
          end
        end
        run = i;
      end
      for (int b = bank_of(low); b <= bank_of(high); b++)
        if (bank_rows(b) != 0)
          $display("throughput: scrub bound in bank %0d, return %0d cycles after the slot, clean word %0d, repaired word %0d",
                   b, scrub_return(b), scrub_return(b) + SLOT + 2, scrub_return(b) + 2 * SLOT + 2);
      $display("throughput: scrub walked %0d words (word %0d to %0d) in a %0d-cycle window, at least %0d needed, %0d cycles allowed to commands",
               walked, first.word, last.word, scrub_window, scrub_needed, scrub_allow);
      $display("throughput: scrub position sampled %0d times, longest stay %0d cycles on word %0d (limit %0d)",
               chain.size(), longest, longest_word, longest_limit);
      if (scrub_needed < 1) begin
        fail($sformatf("commands take %0d of the %0d-cycle window, so no scrub progress can be required",
                       scrub_allow, scrub_window));
      end else if (walked < scrub_needed) begin
        fail($sformatf("scrub walked %0d words in a %0d-cycle window, at least %0d needed",
                       walked, scrub_window, scrub_needed));
      end
      if (holds_over != 0) fail($sformatf("scrub position stayed too long %0d times", holds_over));
      check_admission("throughput", env.hdr.accepted, span);
      if (executed < needed)
        fail($sformatf("%0d table writes executed, at least %0d needed", executed, needed));
      if (int'(closing.epochs - opening.epochs) == 0) fail("no commit executed in the span");
    endtask
  endclass

  // ===========================================================================
  // Commits
  // ===========================================================================

  // every lookup differs between the versions, so a mixed lookup cannot pass
  function automatic bw_tables changed(bw_table_gen tgen, bw_tables base);
    bw_tables t;
    t = base.copy();
    foreach (t.prefixes[i]) t.prefixes[i].route.id = t.prefixes[i].route.is_group ?
        t.prefixes[i].route.id : t.prefixes[i].route.id ^ 16'h00FF;
    foreach (t.hosts[i]) t.hosts[i].route = tgen.random_route();
    foreach (t.flows[i]) t.flows[i].route = tgen.random_route();
    for (int p = 0; p < 64; p++) t.profile[p].def_qos = t.profile[p].def_qos + 3'd1;
    for (int k = 0; k < 3; k++) foreach (t.acl[k][i]) t.acl[k][i].qos = t.acl[k][i].qos + 3'd1;
    return t;
  endfunction

  class bw_test_commit extends bw_top_test;
    virtual task body();
      bw_tables t;
      bit       loading;
      t = tgen.make(80, 40, 30, 30, 8);
      load_traffic(t);
      env.hdr.gap_pct = 10;
      env.mon.stall_pct = 10;

      // A load writes over a thousand words, so headers are offered for as
      // long as the loads run instead of all at once.
      loading = 1;
      fork
        begin
          for (int k = 0; k < 4; k++) begin
            env.wait_cycles(150);
            t = changed(tgen, t);
            env.load(t);
          end
          loading = 0;
        end
        begin
          while (loading) begin
            if (env.hdr.queue.size() < 32) env.offer(traffic.next());
            @(posedge env.vif.clk);
          end
        end
      join
      env.drain_results();
      $display("commit_traffic: epochs seen in results %p", env.sb.epoch_seen);
      if (env.sb.epoch_seen.size() < 3)
        fail($sformatf("traffic spanned only %0d epochs", env.sb.epoch_seen.size()));
    endtask
  endclass

  class bw_test_acl_stall extends bw_top_test;
    virtual task body();
      bw_tables t;
      int       epoch;
      t = tgen.make(40, 20, 10, 40, 4);
      load_traffic(t);
      env.mon.stall_pct = 100;
      for (int i = 0; i < 400; i++) env.offer(traffic.next());
      env.wait_cycles(600);
      $display("acl_commit_stall: %0d headers admitted with m_res_tready low", env.hdr.accepted);
      t = t.copy();
      for (int k = 0; k < 3; k++) begin
        t.acl[k].delete(0);
        t.acl[k].push_back(tgen.random_rule(t, 1'b0));
        foreach (t.acl[k][i]) if (t.acl[k][i].action == ACT_PERMIT) t.acl[k][i].action = ACT_DENY;
      end
      env.commit_start(t, epoch);
      env.axi.wait_idle();
      env.wait_cycles(300);
      env.mon.stall_pct = 0;
      env.commit_finish(epoch);
      env.drain_results();
    endtask
  endclass

  class bw_test_bulk extends bw_top_test;
    // a sample of the rows that the builder wrote
    task check_sample(int count);
      int     banks[$];
      int     rows[$];
      longint keys[$];
      foreach (env.builder.shadow[k]) keys.push_back(k);
      for (int i = 0; i < count && keys.size() != 0; i++) begin
        longint k;
        k = keys[env.rng.range(0, keys.size() - 1)];
        banks.push_back(int'(k >> 32));
        rows.push_back(int'(k & 32'hFFFF_FFFF));
      end
      env.check_rows(banks, rows);
    endtask

    virtual task body();
      bw_tables   t;
      bit [127:0] addr;
      int         len;
      int         epoch;

      // idle input
      t = tgen.make(200, 100, 60, 60, 16);
      for (int i = 0; i < 20; i++) begin
        len = env.rng.range(100, 127);
        addr = tgen.random_addr(1'b1);
        t.prefixes.push_back(route_prefix(0, 1'b1, len, addr, tgen.random_route()));
      end
      load_traffic(t);
      check_sample(40);
      traffic_run(500);

      // full output backpressure while the next image loads
      env.mon.stall_pct = 100;
      for (int i = 0; i < 400; i++) env.offer(traffic.next());
      env.wait_cycles(400);
      t = tgen.make(200, 100, 60, 60, 16);
      env.commit_start(t, epoch);
      env.axi.wait_idle();
      check_sample(10);
      env.mon.stall_pct = 0;
      env.commit_finish(epoch);
      traffic.t = t;
      env.drain_results();
      check_sample(30);
      traffic_run(500);
    endtask
  endclass

  // ===========================================================================
  // Parse cases that change results
  // ===========================================================================

  class bw_test_fragment extends bw_top_test;
    virtual task body();
      bw_tables     t;
      bw_acl_rule_t r;
      bw_em_flow_t  f;
      bw_hdr_spec   s;
      bit [127:0]   src;
      bit [127:0]   dst;

      t = tgen.make(10, 4, 0, 0, 1);
      src = 128'h0A01_0203 << 96;
      dst = 128'hC0A8_0105 << 96;
      ports_on_vrf(t, 0, 1'b1);
      ports_on_acl(t, 0);
      // port-range rules, then a wildcard-port rule
      r = dport_rule(10, ACT_DENY, 0, 16'hFFFF);
      t.acl[0].push_back(r);
      r.rule = 11;
      r.dport = '0;
      r.sport.care = 1'b1;
      r.sport.lo = 1000;
      r.sport.hi = 2000;
      t.acl[0].push_back(r);
      r = '0;
      r.valid = 1'b1;
      r.rule = 20;
      r.action = ACT_MIRROR;
      r.qos = 5;
      r.dst.care = 1'b1;
      r.dst.len = 16;
      r.dst.value = dst;
      t.acl[0].push_back(r);
      // flow override whose ports equal the fragment payload bytes
      f = '0;
      f.vrf = 0;
      f.src = src;
      f.dst = dst;
      f.sport = 16'd1500;
      f.dport = 16'd80;
      f.proto = 8'd6;
      f.route.valid = 1'b1;
      f.route.id = 16'd4242;
      t.flows.push_back(f);
      env.load(t);

      for (int i = 0; i < 40; i++) begin
        s = plain(env.rng.range(0, 63), 1'b0, src, dst, 6, 1500, 80);
        case (i % 4)
          0: ;                                  // whole datagram: rule 10, flow override
          1: begin                              // first fragment
            s.frag_mf = 1'b1;
          end
          default: begin                        // non-first fragment, ports in the payload
            s.frag_off = env.rng.range(1, 500);
            s.frag_mf = i % 4 == 2;
            s.frag_head_v = 1'b1;
            s.frag_head = {16'd1500, 16'd80};
          end
        endcase
        env.offer(s);
      end
      env.drain_results();
    endtask
  endclass

  class bw_test_long_chain extends bw_top_test;
    virtual task body();
      bw_tables   t;
      bw_hdr_spec s;
      bit [127:0] dst;

      t = tgen.make(10, 4, 0, 0, 1);
      dst = 128'h2001_0db8_0000_0001_0000_0000_0000_0042;
      ports_on_vrf(t, 1);
      ports_on_acl(t, 2);
      t.acl[2].push_back(dport_rule(5, ACT_DENY, 443, 443));
      t.hosts.push_back(host_route(1, 1'b1, dst, 777));
      t.prefixes.push_back(route_prefix(1, 1'b1, 48, dst, nh_route(555)));
      env.load(t);

      for (int i = 0; i < 24; i++) begin
        s = plain(i, 1'b1, tgen.random_addr(1'b1), i % 2 ? dst : inside_prefix(dst), 6, 5000, 443);
        s.long_len = 600;
        s.payload = 200;
        if (i % 3 != 0) begin
          for (int k = 0; k < 4; k++) begin
            s.ext.push_back(k == 0 ? 0 : 60);
            s.ext_len.push_back(i % 3 == 1 ? 2 : 1);
          end
        end
        env.offer(s);
      end
      env.drain_results();
    endtask

    function bit [127:0] inside_prefix(bit [127:0] dst);
      return tgen.addr_in(dst, 48, 1'b1);
    endfunction
  endclass

  // Inner IPv6 destinations past byte 128 of the header window through the
  // whole block (Design Review Findings, finding 4). The inner IPv6 base
  // header starts at byte 84 plus 4 per tag (outer Ethernet 14, outer IPv6 40,
  // UDP 8, VXLAN 8, inner Ethernet 14), and its destination takes its bytes 24
  // to 39, so the destination ends at byte 124 plus 4 per tag. With QinQ
  // outside and one or two inner tags it ends at byte 136 or 140, past the
  // 128-byte window, and the packet continues past byte 128, so the walk stops
  // there without exception and the inner base header stays invalid (Header
  // Parser, section 5). Control headers with at most one tag end it at byte
  // 124 or 128, inside the window. Every port uses the inner key, and the VRF
  // holds a host route and a prefix of the destination, an IPv6 default route
  // for the addresses outside the prefix and ACL rules on the destination, the
  // ports and the family. The expected results are the model's; the test
  // counts the headers of each kind whose route key the model marks valid or
  // invalid and fails when either case falls below MIN_EACH.
  class bw_test_dst_window extends bw_top_test;
    localparam int MIN_EACH = 50;
    localparam int PREFIX_LEN = 32;   // inside the 4 destination bytes below byte 128
    localparam int TEST_VRF = 5;      // no VRF of the random tables

    function bw_hdr_spec tunnel(bit past, bit [127:0] dst);
      bw_hdr_spec s;
      bw_hdr_spec inner;
      int         pick;
      inner = new();
      inner.ipv6 = 1'b1;
      inner.src = tgen.random_addr(1'b1);
      inner.dst = dst;
      inner.proto = env.rng.chance(50) ? 8'd6 : 8'd17;
      inner.sport = 16'(env.rng.range(1024, 65535));
      inner.dport = env.rng.chance(50) ? 16'd443 : 16'(env.rng.range(1, 4000));
      inner.payload = env.rng.range(0, 24);
      s = plain(env.rng.range(0, 63), 1'b1, tgen.random_addr(1'b1), tgen.random_addr(1'b1), 17,
                env.rng.range(1024, 65535), 4789);
      if (past) begin
        s.tags = 2;
        inner.tags = env.rng.range(1, 2);
      end else begin
        pick = env.rng.range(0, 2);
        s.tags = pick == 1 ? 1 : 0;
        inner.tags = pick == 2 ? 1 : 0;
      end
      inner.port = s.port;
      s.vxlan = 1'b1;
      s.vni = 24'(env.rng.next32());
      s.inner = inner;
      return s;
    endfunction

    virtual task body();
      bw_tables     t;
      bw_em_host_t  h;
      bw_prefix_t   p;
      bw_hdr_spec   s;
      bw_hdr_item   item;
      bw_expect     e;
      bit [127:0]   dst;
      bit [127:0]   other;
      bit           past;
      int           pick;
      int           count;
      int           past_invalid;
      int           past_valid;
      int           inside_invalid;
      int           inside_valid;
      int           sources[int];

      if (!$value$plusargs("headers=%d", count)) count = 240;
      t = tgen.make(40, 20, 10, 10, 2);
      dst = tgen.random_addr(1'b1);
      for (int port = 0; port < 64; port++) begin
        t.profile[port].vrf = TEST_VRF;
        t.profile[port].inner_key = 1'b1;
        t.profile[port].acl_en = 1'b1;
        t.profile[port].acl_table = 3;
        t.profile[port].def_action = ACT_PERMIT;
      end
      t.vrf_word[TEST_VRF].v6_default.valid = 1'b1;
      t.vrf_word[TEST_VRF].v6_default.id = 16'd66;
      t.vrf_word[TEST_VRF].v4_default.valid = 1'b1;
      t.vrf_word[TEST_VRF].v4_default.id = 16'd44;
      h = '0;
      h.vrf = TEST_VRF;
      h.ipv6 = 1'b1;
      h.dst = dst;
      h.route.valid = 1'b1;
      h.route.id = 16'd777;
      t.hosts.push_back(h);
      p.vrf = TEST_VRF;
      p.ipv6 = 1'b1;
      p.len = PREFIX_LEN;
      p.value = prefix_bits(dst, PREFIX_LEN);
      p.route = '0;
      p.route.valid = 1'b1;
      p.route.id = 16'd555;
      t.prefixes.push_back(p);
      // a port rule, a destination rule and a family rule
      t.acl[3].delete();
      t.acl[3].push_back(acl_pinned(acl_rule(10, ACT_DENY), AF_DPORT, 128'd443));
      t.acl[3].push_back(acl_prefix(acl_rule(20, ACT_MIRROR, 5), AF_DST, dst, PREFIX_LEN));
      t.acl[3].push_back(acl_masked(acl_rule(30, ACT_PERMIT, 3), AF_FLAGS, 8'h02, 8'h02));
      env.load(t);
      env.hdr.gap_pct = 20;
      env.mon.stall_pct = 10;

      past_invalid = 0;
      past_valid = 0;
      inside_invalid = 0;
      inside_valid = 0;
      for (int i = 0; i < count; i++) begin
        past = i % 2 == 0;
        // the host route, another address of the prefix, or an address
        // outside it for the default route
        pick = env.rng.range(0, 99);
        if (pick < 40) begin
          other = dst;
        end else if (pick < 80) begin
          do other = tgen.addr_in(dst, PREFIX_LEN, 1'b1); while (other == dst);
        end else begin
          do other = tgen.random_addr(1'b1); while (prefix_match(other, dst, PREFIX_LEN));
        end
        s = tunnel(past, other);
        item = env.gen.make(s);
        item.serial = env.serial++;
        env.hdr.queue.push_back(item);
        // the model's route key, valid only with a valid destination
        e = env.sb.model.predict(item, t);
        if (!e.exc_applied) begin
          if (e.route_key_v) sources[int'(e.result.route_src)]++;
          if (past) begin
            if (e.route_key_v) past_valid++;
            else past_invalid++;
          end else begin
            if (e.route_key_v) inside_valid++;
            else inside_invalid++;
          end
        end
      end
      env.drain_results();

      $display("%s: past the window %0d invalid, %0d valid destinations; inside %0d invalid, %0d valid; route sources of the valid ones %p",
               name, past_invalid, past_valid, inside_invalid, inside_valid, sources);
      // A stimulus change must not drop either case unseen.
      if (past_invalid < MIN_EACH || inside_valid < MIN_EACH) begin
        env.readback_errors++;
        $display("ERROR: %0d headers past the window with an invalid destination and %0d inside it with a valid one, expected at least %0d of each",
                 past_invalid, inside_valid, MIN_EACH);
      end
    endtask
  endclass

  class bw_test_bad_inner extends bw_top_test;
    virtual task body();
      bw_tables   t;
      bw_hdr_spec s;
      bw_hdr_spec inner;
      t = tgen.make(20, 10, 5, 10, 2);
      inner_key_on_odd_ports(t);
      load_traffic(t);
      for (int i = 0; i < 60; i++) begin
        s = traffic.next(0);
        inner = new();
        traffic.fill(inner, 0);
        inner.fault = i % 3 == 0 ? F_IHL : i % 3 == 1 ? F_ETYPE : F_TCP_DOFF;
        inner.proto = 8'd6;
        inner.payload = 8;
        s = plain(0, 1'b0, tgen.random_addr(1'b0), tgen.random_addr(1'b0), 17, 3333, 4789);
        s.vxlan = 1'b1;
        s.vni = 24'(i);
        s.inner = inner;
        // the same header on an outer-key port and an inner-key port
        s.port = 2 * env.rng.range(0, 31);
        env.offer(s);
        s.port = s.port + 1;
        env.offer(s);
      end
      env.drain_results();
    endtask
  endclass

  // VXLAN behind an outer first fragment (IPv4 MF, or an IPv6 fragment
  // header with offset 0 and M set) whose UDP length and inner IP and UDP
  // lengths describe the whole datagram, on inner-key ports with ACL lookups.
  // Each such header is sent beside its twin with the M flag clear and every
  // length taken from the bytes, so the twin has the same layout and key. The
  // scoreboard checks every result against the model. The test also requires
  // that a first fragment takes no exception and gets the result of its twin,
  // with trailing bytes after the fragment or without, and that an inner IP
  // length one past the UDP payload end still raises IPV4_LEN or IPV6_LEN.
  class bw_test_vxlan_fragment extends bw_top_test;
    localparam int WHOLE_UDP = 1408;      // outer UDP length of the whole datagram
    localparam int TUNNEL = 8 + 8 + 14;   // UDP, VXLAN and inner Ethernet
    localparam int PAYLOAD = 6;
    localparam int TRAIL = 16;
    localparam int TEST_VRF = 5;
    localparam int TEST_TABLE = 3;
    localparam int PREFIX_LEN = 16;

    bit [127:0] host[2];
    bit [127:0] prefix[2];

    // inner flow carried by the tunnel headers of one round
    function bw_hdr_spec flow(bit ipv6, int proto);
      bw_hdr_spec f;
      bit [127:0] dst;
      dst = env.rng.chance(50) ? host[ipv6] : tgen.addr_in(prefix[ipv6], PREFIX_LEN, ipv6);
      f = plain(env.rng.range(0, 63), ipv6, tgen.random_addr(ipv6), dst, proto,
                env.rng.range(1024, 65535), env.rng.chance(50) ? 443 : env.rng.range(1, 4000));
      if (f.dport == 16'd4789) f.dport = 16'd4790;
      f.payload = PAYLOAD;
      return f;
    endfunction

    function bw_hdr_spec tunnel(bw_hdr_spec inner, bit outer_ipv6, bit first);
      bw_hdr_spec s;
      s = plain(inner.port, outer_ipv6, tgen.random_addr(outer_ipv6),
                tgen.random_addr(outer_ipv6), 17, 4000 + inner.port, 4789);
      s.payload = 0;
      s.vxlan = 1'b1;
      s.vni = 24'(inner.port + 100);
      s.inner = inner;
      s.frag_mf = first;
      if (outer_ipv6) begin
        s.ext.push_back(44);
        s.ext_len.push_back(0);
      end
      return s;
    endfunction

    // -------------------------------------------------------------------------
    // Byte edits, each followed by a new reference parse
    // -------------------------------------------------------------------------

    static function int get16(bw_hdr_item item, int offset);
      return (int'(item.beat.data[8*offset+:8]) << 8) | int'(item.beat.data[8*(offset+1)+:8]);
    endfunction

    static function void set16(bw_hdr_item item, int offset, int value);
      item.beat.data[8*offset+:8] = 8'(value >> 8);
      item.beat.data[8*(offset+1)+:8] = 8'(value);
    endfunction

    static function int udp_offset(bw_hdr_spec s);
      return 14 + (s.ipv6 ? 40 + 8 : 20);
    endfunction

    // first byte of the inner L4 header
    static function int inner_l4(bw_hdr_spec s);
      return udp_offset(s) + TUNNEL + (s.inner.ipv6 ? 40 : 20);
    endfunction

    // outer UDP, inner IP and inner UDP lengths of the whole datagram, the
    // inner IP length raised by excess
    function bw_hdr_item whole(bw_hdr_spec s, int excess);
      bw_hdr_item item;
      int         inner_l3;
      int         total;
      int         l3_payload;
      item = env.gen.make(s);
      inner_l3 = udp_offset(s) + TUNNEL;
      total = WHOLE_UDP - TUNNEL + excess;
      l3_payload = total - (s.inner.ipv6 ? 40 : 20);
      set16(item, udp_offset(s) + 4, WHOLE_UDP);
      if (s.inner.ipv6) set16(item, inner_l3 + 4, l3_payload);
      else set16(item, inner_l3 + 2, total);
      if (s.inner.proto == 8'd17) set16(item, inner_l4(s) + 4, l3_payload);
      item.parse = bw_ref_parser::parse(item.beat);
      return item;
    endfunction

    // bytes after the datagram end, a copy of the inner headers
    function void trail(bw_hdr_item item);
      int length;
      int inner_l3;
      length = int'(item.beat.user.pkt_len);
      inner_l3 = udp_offset(item.spec) + TUNNEL;
      for (int i = 0; i < TRAIL && length + i < 128; i++)
        item.beat.data[8*(length+i)+:8] = item.beat.data[8*(inner_l3+i)+:8];
      length += TRAIL;
      item.beat.user.pkt_len = PKT_LEN_W'(length);
      for (int i = 0; i < 128; i++) item.beat.keep[i] = i < length;
      item.present = length < 128 ? length : 128;
      item.parse = bw_ref_parser::parse(item.beat);
    endfunction

    // the outer datagram ends at the given byte, the rest of the frame trails
    function void end_at(bw_hdr_item item, int datagram_end);
      if (item.spec.ipv6) set16(item, 14 + 4, datagram_end - 14 - 40);
      else set16(item, 14 + 2, datagram_end - 14);
      item.parse = bw_ref_parser::parse(item.beat);
    endfunction

    // -------------------------------------------------------------------------
    // Result checks
    // -------------------------------------------------------------------------

    function bw_result_t result_of(bw_hdr_item item);
      bw_result_t r;
      if (!env.sb.kept.exists(item.serial)) begin
        fail($sformatf("%s: no result kept for header %0d", name, item.serial));
        return '0;
      end
      r = env.sb.kept[item.serial];
      r.epoch = '0;
      return r;
    endfunction

    function void expect_twin(string label, bw_hdr_item item, bw_hdr_item twin);
      bw_result_t got;
      bw_result_t want;
      got = result_of(item);
      want = result_of(twin);
      if (got.exc != '0)
        fail($sformatf("%s: %s header %0d took exception %0d (inner %0d)", name, label,
                       item.serial, got.exc, got.exc_inner));
      if (got != want) begin
        fail($sformatf("%s: %s header %0d differs from its twin %0d in %s", name, label,
                       item.serial, twin.serial, bw_scoreboard::field_names(got ^ want)));
        bw_scoreboard::show_result("  first fragment", got);
        bw_scoreboard::show_result("  twin          ", want);
      end
    endfunction

    function void expect_length_exc(bw_hdr_item item);
      bw_result_t got;
      int         code;
      got = result_of(item);
      code = item.spec.inner.ipv6 ? EXC_IPV6_LEN : EXC_IPV4_LEN;
      if (int'(got.exc) != code || !got.exc_inner)
        fail($sformatf("%s: inner IP length past the UDP payload end, header %0d: exception %0d inner %0d, expected %0d inner 1",
                       name, item.serial, got.exc, got.exc_inner, code));
    endfunction

    // -------------------------------------------------------------------------
    // Test
    // -------------------------------------------------------------------------

    virtual task body();
      bw_tables   t;
      bw_hdr_spec inner;
      bw_hdr_spec s;
      bw_hdr_item first;
      bw_hdr_item twin;
      bw_hdr_item item;
      bw_hdr_item firsts[$];
      bw_hdr_item twins[$];
      bw_hdr_item padded[$];
      bw_hdr_item padded_twins[$];
      bw_hdr_item past[$];
      bw_expect   e;
      int         rounds;
      int         cut;

      if (!$value$plusargs("rounds=%d", rounds)) rounds = 6;
      t = tgen.make(40, 20, 10, 10, 2);
      host[0] = tgen.random_addr(1'b0);
      host[1] = tgen.random_addr(1'b1);
      prefix[0] = tgen.random_addr(1'b0);
      prefix[1] = tgen.random_addr(1'b1);
      for (int port = 0; port < 64; port++) begin
        t.profile[port].vrf = TEST_VRF;
        t.profile[port].inner_key = 1'b1;
        t.profile[port].acl_en = 1'b1;
        t.profile[port].acl_table = TEST_TABLE;
        t.profile[port].def_action = ACT_PERMIT;
      end
      t.hosts.push_back(host_route(TEST_VRF, 1'b0, host[0], 701));
      t.hosts.push_back(host_route(TEST_VRF, 1'b1, host[1], 702));
      for (int ipv6 = 0; ipv6 < 2; ipv6++) begin
        t.prefixes.push_back(route_prefix(TEST_VRF, 1'(ipv6), PREFIX_LEN, host[ipv6],
                                          nh_route(500 + ipv6)));
        t.prefixes.push_back(route_prefix(TEST_VRF, 1'(ipv6), PREFIX_LEN, prefix[ipv6],
                                          nh_route(600 + ipv6)));
      end
      t.acl[TEST_TABLE].delete();
      t.acl[TEST_TABLE].push_back(dport_rule(10, ACT_DENY, 443, 443));
      for (int ipv6 = 0; ipv6 < 2; ipv6++) begin
        t.acl[TEST_TABLE].push_back(acl_prefix(acl_rule(20 + ipv6, ACT_MIRROR, 5), AF_DST,
                                               host[ipv6], PREFIX_LEN));
        t.acl[TEST_TABLE].push_back(acl_prefix(acl_rule(30 + ipv6, ACT_PERMIT, 3), AF_DST,
                                               prefix[ipv6], PREFIX_LEN));
      end
      env.load(t);
      env.sb.keep_results = 1;
      env.hdr.gap_pct = 20;
      env.mon.stall_pct = 10;

      for (int round = 0; round < rounds; round++) begin
        for (int shape = 0; shape < 8; shape++) begin
          bit outer_ipv6;
          bit inner_ipv6;
          bit visible;
          outer_ipv6 = shape[2];
          inner_ipv6 = shape[1];
          inner = flow(inner_ipv6, shape[0] ? 17 : 6);

          // the first fragment and its twin
          first = whole(tunnel(inner, outer_ipv6, 1'b1), 0);
          twin = env.gen.make(tunnel(inner, outer_ipv6, 1'b0));
          visible = inner_l4(first.spec) <= 128;
          if (shape == 0 && (int'(first.beat.user.pkt_len) != 110 || get16(first, 14 + 2) != 96))
            fail($sformatf("%s: IPv4 first fragment of %0d bytes and total length %0d, expected 110 and 96",
                           name, first.beat.user.pkt_len, get16(first, 14 + 2)));
          e = env.sb.model.predict(twin, t);
          if (e.exc_applied || (visible && !(e.result.rule_v && e.result.nh_v)))
            fail($sformatf("%s: twin %s reaches no route and rule in the model (%s)", name,
                           twin.spec.describe(), e.why));
          env.offer_item(first);
          env.offer_item(twin);
          firsts.push_back(first);
          twins.push_back(twin);

          // the same flow with no fragment header at all, for the scoreboard
          if (outer_ipv6) begin
            s = tunnel(inner, 1'b1, 1'b0);
            s.ext.delete();
            s.ext_len.delete();
            env.offer(s);
          end

          // The rest needs the inner IP header inside the window, which the
          // IPv6 base header behind an outer fragment header is not.
          if (!visible) continue;

          // inner IP length one past the UDP payload end
          item = whole(tunnel(inner, outer_ipv6, 1'b1), 1);
          if (item.parse.outer_exc != EXC_NONE ||
              int'(item.parse.inner_exc) != (inner_ipv6 ? EXC_IPV6_LEN : EXC_IPV4_LEN))
            fail($sformatf("%s: inner length past the UDP end parses as outer %0d inner %0d",
                           name, item.parse.outer_exc, item.parse.inner_exc));
          env.offer_item(item);
          past.push_back(item);

          // trailing bytes after the fragment
          if (inner_l4(first.spec) + 8 > 128) continue;
          item = whole(tunnel(inner, outer_ipv6, 1'b1), 0);
          trail(item);
          env.offer_item(item);
          padded.push_back(item);
          padded_twins.push_back(twin);

          // the fragment ending in the inner L4 header, its rest trailing
          item = whole(tunnel(inner, outer_ipv6, 1'b1), 0);
          cut = inner_l4(item.spec) + (round % 2 == 0 ? 0 : 6);
          end_at(item, cut);
          if (item.parse.outer_exc != EXC_NONE || item.parse.inner_exc != EXC_TRUNC)
            fail($sformatf("%s: fragment ending at byte %0d parses as outer %0d inner %0d",
                           name, cut, item.parse.outer_exc, item.parse.inner_exc));
          env.offer_item(item);
        end
      end
      env.drain_results();

      foreach (firsts[i]) expect_twin("first fragment", firsts[i], twins[i]);
      foreach (padded[i]) expect_twin("padded first fragment", padded[i], padded_twins[i]);
      foreach (past[i]) expect_length_exc(past[i]);
      $display("%s: %0d first fragments against their twins, %0d with trailing bytes, %0d with the inner length past the UDP end",
               name, firsts.size(), padded.size(), past.size());
    endtask
  endclass

  // ===========================================================================
  // Fragments around VXLAN
  // ===========================================================================

  // Tables, builders and byte edits of the fragment edge tests. Odd ports key
  // on the VXLAN inner headers and even ports on the outer ones, and every
  // header goes to one port of each, so an inner exception is applied on the
  // odd port alone. The scoreboard checks every result against the model.
  // Each test also checks the model's parse against the codes of the rule it
  // covers, and after the drain compares the results that the rule requires
  // to be equal and the exceptions it requires.
  class bw_test_frag_edge extends bw_top_test;
    localparam int WHOLE_UDP  = 1408;         // outer UDP length of the whole datagram
    localparam int TUNNEL     = 8 + 8 + 14;   // UDP, VXLAN and inner Ethernet
    localparam int TEST_VRF   = 6;
    localparam int TEST_TABLE = 4;
    localparam int PREFIX_LEN = 16;
    localparam int RULE_VXLAN = 10;

    // padding kinds
    localparam int PAD_FRAME  = 0;            // the frame bytes that follow
    localparam int PAD_MARK   = 1;            // 0xA0 to 0xAF
    localparam int PAD_COPY   = 2;            // a copy of the inner headers

    bw_tables   t;
    bit [127:0] host[2];
    bit [127:0] prefix[2];
    int         rounds;

    // results to compare after the drain
    bw_hdr_item same_a[$];
    bw_hdr_item same_b[$];
    string      same_label[$];
    bw_hdr_item exc_item[$];
    int         exc_code[$];
    bit         exc_inner[$];
    string      exc_label[$];

    // -------------------------------------------------------------------------
    // Tables
    // -------------------------------------------------------------------------

    task setup();
      if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;
      t = tgen.make(40, 20, 10, 10, 2);
      for (int v = 0; v < 2; v++) begin
        host[v] = tgen.random_addr(1'(v));
        prefix[v] = tgen.random_addr(1'(v));
      end
      for (int port = 0; port < 64; port++) begin
        t.profile[port].vrf = TEST_VRF;
        t.profile[port].inner_key = 1'(port % 2);
        t.profile[port].acl_en = 1'b1;
        t.profile[port].acl_table = TEST_TABLE;
        t.profile[port].def_action = ACT_PERMIT;
        t.profile[port].sym_hash = 1'b0;
      end
      t.vrf_word[TEST_VRF].v4_default = nh_route(44);
      t.vrf_word[TEST_VRF].v6_default = nh_route(66);

      // VXLAN port, inner service port, inner hosts, fragments, TCP
      t.acl[TEST_TABLE].delete();
      t.acl[TEST_TABLE].push_back(dport_rule(RULE_VXLAN, ACT_DENY, 4789, 4789));
      t.acl[TEST_TABLE].push_back(dport_rule(12, ACT_MIRROR, 443, 443));
      for (int v = 0; v < 2; v++) begin
        t.hosts.push_back(host_route(TEST_VRF, 1'(v), host[v], 701 + v));
        t.prefixes.push_back(route_prefix(TEST_VRF, 1'(v), PREFIX_LEN, prefix[v],
                                          nh_route(600 + v)));
        t.acl[TEST_TABLE].push_back(acl_prefix(acl_rule(20 + v, ACT_PERMIT, 3), AF_DST,
                                               host[v], PREFIX_LEN));
      end
      t.acl[TEST_TABLE].push_back(acl_masked(acl_rule(30, ACT_REDIRECT, 6, 900), AF_FLAGS,
                                             8'h01, 8'h01));
      t.acl[TEST_TABLE].push_back(acl_masked(acl_rule(40, ACT_MIRROR, 2), AF_PROTO, 8'd6,
                                             8'hFF));
      env.load(t);
      env.sb.keep_results = 1;
      env.hdr.gap_pct = 20;
      env.mon.stall_pct = 10;
    endtask

    // -------------------------------------------------------------------------
    // Headers
    // -------------------------------------------------------------------------

    // inner flow toward a host route or into a prefix
    function bw_hdr_spec flow(bit ipv6, int proto, int tags = 0);
      bw_hdr_spec f;
      bit [127:0] dst;
      dst = env.rng.chance(50) ? host[ipv6] : tgen.addr_in(prefix[ipv6], PREFIX_LEN, ipv6);
      f = plain(0, ipv6, tgen.random_addr(ipv6), dst, proto, env.rng.range(1024, 65535),
                env.rng.chance(50) ? 443 : env.rng.range(1, 4000));
      f.tags = tags;
      f.payload = 6;
      return f;
    endfunction

    // VXLAN tunnel of a flow, with a fragment header when the outer header
    // is IPv6, and MF or M set when first is set
    function bw_hdr_spec tunnel(bw_hdr_spec inner, bit outer_ipv6, bit first, int tags = 0);
      bw_hdr_spec s;
      s = plain(1, outer_ipv6, tgen.random_addr(outer_ipv6), tgen.random_addr(outer_ipv6), 17,
                env.rng.range(1024, 65535), 4789);
      s.tags = tags;
      s.payload = 0;
      s.vxlan = 1'b1;
      s.vni = 24'(env.rng.next32());
      s.inner = inner;
      s.frag_mf = first;
      if (outer_ipv6) begin
        s.ext.push_back(44);
        s.ext_len.push_back(0);
      end
      return s;
    endfunction

    // -------------------------------------------------------------------------
    // Offsets
    // -------------------------------------------------------------------------

    static function int l3_of(bw_hdr_spec s);
      return 14 + 4 * s.tags;
    endfunction

    // every extension header of these tests is a fragment header
    static function int udp_of(bw_hdr_spec s);
      return l3_of(s) + (s.ipv6 ? 40 + 8 * s.ext.size() : 20);
    endfunction

    static function int inner_l3_of(bw_hdr_spec s);
      return udp_of(s) + TUNNEL + 4 * s.inner.tags;
    endfunction

    static function int inner_l4_of(bw_hdr_spec s);
      return inner_l3_of(s) + (s.inner.ipv6 ? 40 : 20);
    endfunction

    static function int inner_l4_size(bw_hdr_spec s);
      return s.inner.proto == 8'd6 ? 20 : 8;
    endfunction

    // -------------------------------------------------------------------------
    // Byte edits, each followed by refresh
    // -------------------------------------------------------------------------

    static function int get8(bw_hdr_item item, int offset);
      return int'(item.beat.data[8*offset+:8]);
    endfunction

    static function void set8(bw_hdr_item item, int offset, int value);
      if (offset < 128) item.beat.data[8*offset+:8] = 8'(value);
    endfunction

    static function int get16(bw_hdr_item item, int offset);
      return (get8(item, offset) << 8) | get8(item, offset + 1);
    endfunction

    static function void set16(bw_hdr_item item, int offset, int value);
      set8(item, offset, value >> 8);
      set8(item, offset + 1, value);
    endfunction

    // pkt_len, keep and the reference parse after an edit
    static function void refresh(bw_hdr_item item, int pkt_len);
      int present;
      present = pkt_len < 128 ? pkt_len : 128;
      item.beat.user.pkt_len = PKT_LEN_W'(pkt_len);
      for (int i = 0; i < 128; i++) item.beat.keep[i] = i < present;
      item.present = present;
      item.parse = bw_ref_parser::parse(item.beat);
    endfunction

    static function bw_hdr_item copy(bw_hdr_item item);
      bw_hdr_item c;
      c = new();
      c.spec = item.spec;
      c.beat = item.beat;
      c.parse = item.parse;
      c.present = item.present;
      return c;
    endfunction

    // outer UDP length udp_len, and inner lengths that run to its end with
    // the inner IP length raised by excess
    function bw_hdr_item whole(bw_hdr_spec s, int udp_len = WHOLE_UDP, int excess = 0);
      bw_hdr_item item;
      int         total;
      int         l3_payload;
      item = env.gen.make(s);
      total = udp_of(s) + udp_len - inner_l3_of(s) + excess;
      l3_payload = total - (s.inner.ipv6 ? 40 : 20);
      set16(item, udp_of(s) + 4, udp_len);
      if (s.inner.ipv6) set16(item, inner_l3_of(s) + 4, l3_payload);
      else set16(item, inner_l3_of(s) + 2, total);
      if (s.inner.proto == 8'd17) set16(item, inner_l4_of(s) + 4, l3_payload);
      refresh(item, int'(item.beat.user.pkt_len));
      return item;
    endfunction

    // the outer datagram ends at byte stop
    static function void end_at(bw_hdr_item item, int stop);
      if (item.spec.ipv6) set16(item, l3_of(item.spec) + 4, stop - l3_of(item.spec) - 40);
      else set16(item, l3_of(item.spec) + 2, stop - l3_of(item.spec));
    endfunction

    // A copy whose outer datagram ends at byte stop, followed by count bytes
    // of padding of the given kind inside pkt_len. With beyond past 128 the
    // pkt_len is beyond and the padding fills the window.
    function bw_hdr_item cut(bw_hdr_item item, int stop, int count, int kind, int beyond = 0);
      bw_hdr_item c;
      int         from;
      c = copy(item);
      if (beyond > 128) count = 128 - stop;
      end_at(c, stop);
      from = inner_l3_of(c.spec);
      for (int i = 0; i < count && stop + i < 128; i++) begin
        case (kind)
          PAD_MARK: set8(c, stop + i, 8'hA0 + i % 16);
          PAD_COPY: set8(c, stop + i, get8(item, from + i));
          default: ;
        endcase
      end
      refresh(c, beyond > stop + count ? beyond : stop + count);
      return c;
    endfunction

    // -------------------------------------------------------------------------
    // Sending and checks
    // -------------------------------------------------------------------------

    function bw_hdr_item on_port(bw_hdr_item item, int port);
      bw_hdr_item c;
      c = copy(item);
      c.beat.user.port = PORT_W'(port);
      c.parse = bw_ref_parser::parse(c.beat);
      env.offer_item(c);
      return c;
    endfunction

    // the header on the inner-key port base + 1 and the outer-key port base
    function void send_pair(bw_hdr_item item, int base, output bw_hdr_item odd,
                            output bw_hdr_item even);
      even = on_port(item, base);
      odd = on_port(item, base + 1);
    endfunction

    function int any_base();
      return 2 * env.rng.range(0, 31);
    endfunction

    // The model's parse must give the codes of the rule under test.
    function bit expect_parse(string label, bw_hdr_item item, int outer_exc, int inner_exc);
      if (int'(item.parse.outer_exc) == outer_exc && int'(item.parse.inner_exc) == inner_exc)
        return 1'b1;
      fail($sformatf("%s: %s: model parses outer %0d inner %0d, expected %0d and %0d (%s pkt_len %0d)",
                     name, label, item.parse.outer_exc, item.parse.inner_exc, outer_exc,
                     inner_exc, item.spec.describe(), item.beat.user.pkt_len));
      return 1'b0;
    endfunction

    function void want_exc(string label, bw_hdr_item item, int code, bit inner);
      exc_item.push_back(item);
      exc_code.push_back(code);
      exc_inner.push_back(inner);
      exc_label.push_back(label);
    endfunction

    // both ports of a pair: the inner code on the inner-key port, the outer
    // code on both
    function void want_pair(string label, bw_hdr_item odd, bw_hdr_item even, int outer_exc,
                            int inner_exc);
      want_exc(label, odd, outer_exc != 0 ? outer_exc : inner_exc,
               outer_exc == 0 && inner_exc != 0);
      want_exc(label, even, outer_exc, 1'b0);
    endfunction

    function void want_same(string label, bw_hdr_item a, bw_hdr_item b);
      same_a.push_back(a);
      same_b.push_back(b);
      same_label.push_back(label);
    endfunction

    function bw_result_t result_of(bw_hdr_item item);
      bw_result_t r;
      if (!env.sb.kept.exists(item.serial)) begin
        fail($sformatf("%s: no result kept for header %0d", name, item.serial));
        return '0;
      end
      r = env.sb.kept[item.serial];
      r.epoch = '0;
      return r;
    endfunction

    function void check_kept();
      bw_result_t a;
      bw_result_t b;
      foreach (exc_item[i]) begin
        a = result_of(exc_item[i]);
        if (int'(a.exc) != exc_code[i] || a.exc_inner != exc_inner[i])
          fail($sformatf("%s: %s header %0d on port %0d: exception %0d inner %0d, expected %0d inner %0d",
                         name, exc_label[i], exc_item[i].serial, exc_item[i].beat.user.port,
                         a.exc, a.exc_inner, exc_code[i], exc_inner[i]));
      end
      foreach (same_a[i]) begin
        a = result_of(same_a[i]);
        b = result_of(same_b[i]);
        a.port = '0;
        b.port = '0;
        if (a != b) begin
          fail($sformatf("%s: %s: header %0d differs from header %0d in %s", name, same_label[i],
                         same_a[i].serial, same_b[i].serial, bw_scoreboard::field_names(a ^ b)));
          bw_scoreboard::show_result("  first ", a);
          bw_scoreboard::show_result("  second", b);
        end
      end
      $display("%s: %0d exceptions and %0d equal pairs checked", name, exc_item.size(),
               same_a.size());
    endfunction
  endclass

  // An outer IPv6 first fragment (fragment header with offset 0 and M set)
  // carrying VXLAN and an inner IPv6 header whose payload length describes
  // the whole inner packet. The inner base header then starts at byte 92
  // plus 4 per outer tag and ends past byte 128, so in a long fragment the
  // walk stops there without exception, and its payload length is never
  // checked, even when it runs past the UDP payload end. A fragment whose
  // datagram ends before the inner base header does raises TRUNC, also with
  // pkt_len past 128. The same inner IPv6 flow behind an outer IPv4 first
  // fragment lies inside the window and is classified on its inner key.
  class bw_test_vxlan_v6_first extends bw_test_frag_edge;
    virtual task body();
      bw_hdr_spec inner;
      bw_hdr_spec s;
      bw_hdr_item item;
      bw_hdr_item past;
      bw_hdr_item short_item;
      bw_hdr_item odd;
      bw_hdr_item even;
      bw_hdr_item odd_past;
      bw_hdr_item even_past;
      bw_expect   e;
      int         base;
      int         length;
      int         stops[$];
      int         beyond;

      setup();
      for (int round = 0; round < rounds; round++) begin
        for (int shape = 0; shape < 4; shape++) begin
          inner = flow(1'b1, shape[0] ? 17 : 6);
          s = tunnel(inner, 1'b1, 1'b1, shape[1]);
          base = any_base();

          // long fragment, datagram to pkt_len
          length = 1024 + 8 * env.rng.range(0, 40);
          item = whole(s);
          end_at(item, length);
          refresh(item, length);
          if (expect_parse("long IPv6 first fragment", item, EXC_NONE, EXC_NONE) &&
              !(item.parse.vxlan_v && item.parse.inner.etype_v && !item.parse.inner.ipv6 &&
                item.parse.outer.sport_v && item.parse.outer.is_frag))
            fail($sformatf("%s: long IPv6 first fragment: model keeps the inner IPv6 header or drops VXLAN",
                           name));
          send_pair(item, base, odd, even);
          want_pair("long IPv6 first fragment", odd, even, EXC_NONE, EXC_NONE);

          // inner payload length past the UDP payload end, header unread
          past = copy(item);
          set16(past, inner_l3_of(s) + 4, get16(item, inner_l3_of(s) + 4) + env.rng.range(1, 2000));
          refresh(past, length);
          void'(expect_parse("inner length past the UDP end behind byte 128", past, EXC_NONE,
                             EXC_NONE));
          send_pair(past, base, odd_past, even_past);
          want_pair("inner length past the UDP end behind byte 128", odd_past, even_past,
                    EXC_NONE, EXC_NONE);
          want_same("inner length past the UDP end behind byte 128", odd_past, odd);
          want_same("inner length past the UDP end behind byte 128", even_past, even);

          // datagram ends inside or at the end of the inner base header
          stops = '{inner_l3_of(s) + 20, 128, inner_l4_of(s) - 1, inner_l4_of(s),
                    inner_l4_of(s) + 4};
          foreach (stops[k]) begin
            beyond = stops[k] >= 128 || env.rng.chance(30) ? 200 + env.rng.range(0, 800) : 0;
            short_item = cut(item, stops[k], stops[k] < 128 ? 128 - stops[k] : 0, PAD_MARK,
                             beyond);
            void'(expect_parse($sformatf("IPv6 first fragment ending at byte %0d", stops[k]),
                               short_item, EXC_NONE,
                               stops[k] < inner_l4_of(s) ? EXC_TRUNC : EXC_NONE));
            send_pair(short_item, any_base(), odd, even);
            want_pair($sformatf("IPv6 first fragment ending at byte %0d", stops[k]), odd, even,
                      EXC_NONE, stops[k] < inner_l4_of(s) ? EXC_TRUNC : EXC_NONE);
          end

          // the flow behind an outer IPv4 first fragment, long and short
          s = tunnel(inner, 1'b0, 1'b1, shape[1]);
          item = whole(s);
          if (shape[0]) begin
            end_at(item, length);
            refresh(item, length);
          end
          void'(expect_parse("inner IPv6 behind an IPv4 first fragment", item, EXC_NONE,
                             EXC_NONE));
          item.beat.user.port = PORT_W'(base + 1);
          item.parse = bw_ref_parser::parse(item.beat);
          e = env.sb.model.predict(item, t);
          if (e.exc_applied || !e.route_key_v || e.result.route_src == SRC_NONE ||
              !item.parse.inner.sport_v)
            fail($sformatf("%s: inner IPv6 flow behind an IPv4 first fragment not classified in the model (%s)",
                           name, e.why));
          send_pair(item, base, odd, even);
          want_pair("inner IPv6 behind an IPv4 first fragment", odd, even, EXC_NONE, EXC_NONE);
        end
      end
      env.drain_results();
      check_kept();
    endtask
  endclass

  // Outer IPv4 and IPv6 first fragments whose inner IP length runs past the
  // outer UDP payload end raise IPV4_LEN or IPV6_LEN in the inner walk, which
  // only an inner-key port with the VXLAN I flag set applies. The UDP payload
  // end is that of the whole datagram, one just past this fragment, or one
  // inside it, and the inner length ends at it (no exception), one to
  // thousands of bytes past it, or, for IPv4, below the header. Some
  // fragments continue past byte 128 and some carry marked padding.
  class bw_test_vxlan_frag_len extends bw_test_frag_edge;
    virtual task body();
      bw_hdr_spec inner;
      bw_hdr_spec s;
      bw_hdr_item item;
      bw_hdr_item flagless;
      bw_hdr_item odd;
      bw_hdr_item even;
      int         udp_len;
      int         excess;
      int         code;
      int         pick;
      int         length;
      int         stop;
      string      label;
      string      place;

      setup();
      for (int round = 0; round < rounds; round++) begin
        for (int shape = 0; shape < 6; shape++) begin
          bit outer_ipv6;
          bit inner_ipv6;
          outer_ipv6 = shape >= 4;
          inner_ipv6 = shape < 4 && shape[1];
          inner = flow(inner_ipv6, shape[0] ? 17 : 6, round % 2);
          s = tunnel(inner, outer_ipv6, 1'b1);
          for (int variant = 0; variant < 6; variant++) begin
            // UDP payload end: whole datagram, past this fragment, inside it
            item = env.gen.make(s);
            length = int'(item.beat.user.pkt_len);
            pick = env.rng.range(0, 2);
            udp_len = pick == 0 ? WHOLE_UDP :
                      pick == 1 ? length - udp_of(s) + env.rng.range(1, 40) :
                      inner_l4_of(s) + inner_l4_size(s) - udp_of(s) + env.rng.range(0, 4);
            case (variant)
              0:       excess = 0;
              1:       excess = 1;
              2:       excess = env.rng.range(2, 64);
              3:       excess = env.rng.range(1000, 30000);
              default: excess = env.rng.range(1, 8);
            endcase
            item = whole(s, udp_len, excess);
            // below the IPv4 header
            if (variant == 5 && !inner_ipv6) begin
              set16(item, inner_l3_of(s) + 2, env.rng.range(0, 19));
              refresh(item, length);
            end
            code = excess == 0 ? EXC_NONE : inner_ipv6 ? EXC_IPV6_LEN : EXC_IPV4_LEN;

            // long fragment or marked padding
            stop = length;
            if (env.rng.chance(30)) begin
              stop = 400 + env.rng.range(0, 600);
              end_at(item, stop);
              refresh(item, stop);
            end else if (stop < 120 && env.rng.chance(50)) begin
              item = cut(item, stop, env.rng.range(1, 128 - stop), PAD_MARK);
            end

            if (pick == 0) place = "of the whole datagram";
            else if (pick == 1) place = "past the fragment";
            else place = "inside the fragment";
            label = $sformatf("%s first fragment, inner %s length %0d past a UDP end %s",
                              outer_ipv6 ? "IPv6" : "IPv4", inner_ipv6 ? "IPv6" : "IPv4",
                              excess, place);
            if (variant == 5 && !inner_ipv6)
              label = $sformatf("%s first fragment, inner IPv4 length below the header, UDP end %s",
                                outer_ipv6 ? "IPv6" : "IPv4", place);
            void'(expect_parse(label, item, EXC_NONE, code));
            send_pair(item, any_base(), odd, even);
            want_pair(label, odd, even, EXC_NONE, code);

            // I flag clear: no inner key, no inner exception applied
            if (code != EXC_NONE && variant == 1) begin
              flagless = copy(item);
              set8(flagless, udp_of(s) + 8, 8'h00);
              refresh(flagless, int'(item.beat.user.pkt_len));
              void'(expect_parse({label, ", I flag clear"}, flagless, EXC_NONE, code));
              send_pair(flagless, any_base(), odd, even);
              want_pair({label, ", I flag clear"}, odd, even, EXC_NONE, EXC_NONE);
              want_same({label, ", I flag clear"}, odd, even);
            end
          end
        end
      end
      env.drain_results();
      check_kept();
    endtask
  endclass

  // Outer first fragments whose datagram ends at every byte from the outer
  // UDP header to just past the inner L4 header, followed by padding inside
  // pkt_len: the rest of the frame, or marker bytes 0xA0 to 0xAF. A header
  // that crosses the datagram end raises TRUNC, in the outer walk up to the
  // VXLAN header and in the inner walk after it, and no byte past the end
  // supplies a field, so both paddings give one result. Some of the headers
  // have a pkt_len past 128.
  class bw_test_vxlan_frag_cut extends bw_test_frag_edge;
    virtual task body();
      bw_hdr_spec inner;
      bw_hdr_spec s;
      bw_hdr_item item;
      bw_hdr_item framed;
      bw_hdr_item marked;
      bw_hdr_item odd[2];
      bw_hdr_item even[2];
      int         last;
      int         beyond;
      int         count;
      int         base;
      int         outer_exc;
      int         inner_exc;
      string      label;

      setup();
      for (int round = 0; round < rounds; round++) begin
        for (int shape = 0; shape < 6; shape++) begin
          bit outer_ipv6;
          bit inner_ipv6;
          outer_ipv6 = shape >= 4;
          inner_ipv6 = shape < 4 && shape[1];
          inner = flow(inner_ipv6, shape[0] ? 17 : 6);
          s = tunnel(inner, outer_ipv6, 1'b1, round % 2 == 1 && !outer_ipv6);
          item = whole(s);
          last = inner_l4_of(s) + inner_l4_size(s) + 2;
          if (last > 127) last = 127;
          for (int stop = udp_of(s); stop <= last; stop++) begin
            count = env.rng.range(1, 128 - stop);
            beyond = env.rng.chance(20) ? 129 + env.rng.range(0, 1400) : 0;
            framed = cut(item, stop, count, PAD_FRAME, beyond);
            marked = cut(item, stop, count, PAD_MARK, beyond);
            outer_exc = stop < udp_of(s) + 16 ? EXC_TRUNC : EXC_NONE;
            inner_exc = outer_exc == EXC_NONE && stop < inner_l4_of(s) + inner_l4_size(s) ?
                        EXC_TRUNC : EXC_NONE;
            label = $sformatf("%s first fragment ending at byte %0d of %0d, inner %s %s",
                              outer_ipv6 ? "IPv6" : "IPv4", stop, last - 2,
                              inner_ipv6 ? "IPv6" : "IPv4", shape[0] ? "UDP" : "TCP");
            void'(expect_parse({label, ", frame padding"}, framed, outer_exc, inner_exc));
            void'(expect_parse({label, ", marked padding"}, marked, outer_exc, inner_exc));
            base = any_base();
            send_pair(framed, base, odd[0], even[0]);
            send_pair(marked, base, odd[1], even[1]);
            for (int k = 0; k < 2; k++)
              want_pair(label, odd[k], even[k], outer_exc, inner_exc);
            want_same({label, ", frame against marked padding"}, odd[0], odd[1]);
            want_same({label, ", frame against marked padding"}, even[0], even[1]);
          end
        end
      end
      env.drain_results();
      check_kept();
    endtask
  endclass

  // Non-first fragments, with MF set or clear and a nonzero offset, whose
  // payload holds the UDP, VXLAN and inner headers of a tunnel. The walk ends
  // after the IPv4 header or the IPv6 fragment header with proto valid and no
  // L4 field, no VXLAN and no L4 check, so broken lengths in the payload
  // raise nothing, the inner-key port uses the outer key, and the result
  // does not depend on the payload. An IPv6 fragment header whose next header
  // is an extension header leaves proto invalid. Two fragment headers in one
  // chain are also sent: the last one walked decides whether the UDP length
  // describes the whole datagram.
  class bw_test_vxlan_later_frag extends bw_test_frag_edge;
    // fragment word of the IPv4 header, or of fragment header k
    static function void set_frag(bw_hdr_item item, int offset, bit more, int k = 0);
      if (item.spec.ipv6)
        set16(item, l3_of(item.spec) + 40 + 8 * k + 2, (offset << 3) | int'(more));
      else set16(item, l3_of(item.spec) + 6, (int'(more) << 13) | offset);
    endfunction

    virtual task body();
      bw_hdr_spec inner;
      bw_hdr_spec s;
      bw_hdr_item item;
      bw_hdr_item other;
      bw_hdr_item odd;
      bw_hdr_item even;
      bw_hdr_item odd_other;
      bw_hdr_item even_other;
      bw_fields_t f;
      int         length;
      int         offset;
      int         base;
      int         outer_exc;
      string      label;

      setup();
      for (int round = 0; round < rounds; round++) begin
        for (int shape = 0; shape < 4; shape++) begin
          bit outer_ipv6;
          bit more;
          bit inner_ipv6;
          outer_ipv6 = shape[1];
          more = shape[0];
          inner_ipv6 = !outer_ipv6 && env.rng.chance(50);
          inner = flow(inner_ipv6, env.rng.chance(50) ? 17 : 6);
          s = tunnel(inner, outer_ipv6, 1'b0, round % 2);
          item = whole(s);
          length = int'(item.beat.user.pkt_len);
          offset = env.rng.range(1, 8191);
          set_frag(item, offset, more);
          refresh(item, length);
          label = $sformatf("%s fragment at offset %0d with more %0d",
                            outer_ipv6 ? "IPv6" : "IPv4", offset, more);
          f = item.parse.outer;
          if (expect_parse(label, item, EXC_NONE, EXC_NONE) &&
              (item.parse.vxlan_v || !f.proto_v || f.proto != 8'd17 || f.sport_v || f.dport_v ||
               !f.is_frag || int'(f.frag_off) != offset || f.frag_mf != more ||
               item.parse.inner != '0))
            fail($sformatf("%s: %s: model parses past the fragment header", name, label));
          base = any_base();
          send_pair(item, base, odd, even);
          want_pair(label, odd, even, EXC_NONE, EXC_NONE);
          want_same({label, ", inner-key against outer-key port"}, odd, even);

          // broken UDP length and inner IP header in the payload
          other = copy(item);
          set16(other, udp_of(s) + 4, 3);
          set8(other, inner_l3_of(s), inner_ipv6 ? 8'h45 : 8'h42);
          refresh(other, length);
          void'(expect_parse({label, ", broken payload"}, other, EXC_NONE, EXC_NONE));
          send_pair(other, base, odd_other, even_other);
          want_same({label, ", broken payload"}, odd_other, odd);
          want_same({label, ", broken payload"}, even_other, even);

          // marker bytes in place of the payload
          other = copy(item);
          for (int i = udp_of(s); i < 128 && i < length; i++) set8(other, i, 8'hA0 + i % 16);
          refresh(other, length);
          void'(expect_parse({label, ", marked payload"}, other, EXC_NONE, EXC_NONE));
          send_pair(other, base, odd_other, even_other);
          want_same({label, ", marked payload"}, odd_other, odd);
          want_same({label, ", marked payload"}, even_other, even);

          // fragment header followed by a destination options header
          if (outer_ipv6) begin
            other = copy(item);
            set8(other, l3_of(s) + 40, 60);
            refresh(other, length);
            if (expect_parse({label, ", next header 60"}, other, EXC_NONE, EXC_NONE) &&
                (other.parse.outer.proto_v || other.parse.outer.sport_v))
              fail($sformatf("%s: %s, next header 60: model keeps proto or ports", name, label));
            send_pair(other, any_base(), odd, even);
            want_pair({label, ", next header 60"}, odd, even, EXC_NONE, EXC_NONE);
          end
        end

        // two fragment headers, the last one walked deciding
        for (int order = 0; order < 3; order++) begin
          inner = flow(1'b0, 17);
          s = tunnel(inner, 1'b1, 1'b1);
          s.ext.push_back(44);
          s.ext_len.push_back(0);
          item = whole(s);
          length = int'(item.beat.user.pkt_len);
          offset = env.rng.range(1, 8191);
          case (order)
            0: begin
              set_frag(item, 0, 1'b1, 0);
              set_frag(item, 0, 1'b0, 1);
            end
            1: begin
              set_frag(item, 0, 1'b0, 0);
              set_frag(item, 0, 1'b1, 1);
            end
            default: begin
              set_frag(item, 0, 1'b1, 0);
              set_frag(item, offset, 1'b0, 1);
            end
          endcase
          refresh(item, length);
          outer_exc = order == 0 ? EXC_UDP_LEN : EXC_NONE;
          if (order == 0) label = "fragment headers M set then clear";
          else if (order == 1) label = "fragment headers M clear then set";
          else label = "fragment headers offset 0 then nonzero";
          void'(expect_parse(label, item, outer_exc, EXC_NONE));
          send_pair(item, any_base(), odd, even);
          want_pair(label, odd, even, outer_exc, EXC_NONE);
        end
      end
      env.drain_results();
      check_kept();
    endtask
  endclass

  class bw_test_stacked extends bw_top_test;
    virtual task body();
      bw_tables   t;
      bw_hdr_spec s;
      bw_hdr_spec inner;
      t = tgen.make(60, 30, 20, 30, 4);
      load_traffic(t);
      for (int i = 0; i < 80; i++) begin
        if (i % 2 == 0) begin
          // QinQ, IPv6, four extension headers, TCP
          s = qinq_ipv6(env.rng.range(0, 63));
          s.proto = 8'd6;
          s.ext_len[2] = 1;
        end else begin
          // QinQ, VXLAN over IPv4, inner TCP
          inner = new();
          traffic.fill(inner, -1);
          inner.proto = 8'd6;
          inner.tags = 0;
          s = plain(env.rng.range(0, 63), 1'b0, tgen.random_addr(1'b0), tgen.random_addr(1'b0),
                    17, 4000, 4789);
          s.tags = 2;
          s.vxlan = 1'b1;
          s.vni = 24'(i);
          s.inner = inner;
        end
        env.offer(s);
      end
      env.drain_results();
    endtask
  endclass

  // Headers whose walk reaches step 8 with a header of every kind there, and
  // seven-step chains beside them.
  class bw_test_deep_walk extends bw_top_test;
    function bw_hdr_spec tunnel(int port, bit outer_ipv6, bit inner_ipv6, int inner_ext);
      bw_hdr_spec s;
      bw_hdr_spec inner;
      int         pick;
      inner = new();
      traffic.fill(inner, -1);
      inner.ipv6 = inner_ipv6;
      inner.src = tgen.random_addr(inner_ipv6);
      if (inner_ipv6 && inner.dst[95:0] == 0) inner.dst = tgen.random_addr(1'b1);
      if (!inner_ipv6) inner.dst[95:0] = '0;
      pick = env.rng.range(0, 99);
      inner.proto = pick < 40 ? 8'd17 : pick < 75 ? 8'd6 : inner_ipv6 ? 8'd58 : 8'd1;
      if (inner.proto == 8'd17 && inner.dport == 16'd4789) inner.dport = 16'd4790;
      inner.tags = env.rng.chance(80) ? 0 : 1;
      inner.payload = env.rng.range(0, 24);
      inner.port = port;
      if (inner.proto == 8'd17 && env.rng.chance(15)) inner.fault = F_UDP_LEN;
      if (inner.proto == 8'd6 && env.rng.chance(15)) inner.fault = F_TCP_DOFF;
      for (int k = 0; k < inner_ext; k++) begin
        inner.ext.push_back(k == 0 && env.rng.chance(40) ? 0 : (env.rng.chance(50) ? 60 : 43));
        inner.ext_len.push_back(0);
      end

      s = plain(port, outer_ipv6, tgen.random_addr(outer_ipv6), tgen.random_addr(outer_ipv6), 17,
                env.rng.range(1024, 65535), 4789);
      s.tags = env.rng.range(0, 2);
      s.vxlan = 1'b1;
      s.vni = 24'(env.rng.next32());
      s.inner = inner;
      if (outer_ipv6) begin
        s.ext.push_back(env.rng.chance(50) ? 0 : 60);
        s.ext_len.push_back(0);
      end
      return s;
    endfunction

    virtual task body();
      bw_tables   t;
      bw_hdr_spec s;
      int         count;
      int         deep;
      if (!$value$plusargs("headers=%d", count)) count = 240;
      t = tgen.make(60, 30, 20, 30, 4);
      inner_key_on_odd_ports(t);
      load_traffic(t);
      env.hdr.gap_pct = 20;
      env.mon.stall_pct = 10;
      for (int i = 0; i < count; i++) begin
        case (i % 4)
          // IPv4 VXLAN, inner IPv6 and one extension header, inner L4 at step 8
          0: s = tunnel(env.rng.range(0, 63), 1'b0, 1'b1, 1);
          // the second inner extension header at step 8, its L4 left for a ninth
          1: s = tunnel(env.rng.range(0, 63), 1'b0, 1'b1, 2);
          // IPv6 and one extension header before VXLAN, inner IPv4 L4 at step 8
          2: s = tunnel(env.rng.range(0, 63), 1'b1, 1'b0, 0);
          // QinQ, IPv6, four extension headers, L4 at step 7
          default: begin
            s = qinq_ipv6(env.rng.range(0, 63));
            if (s.proto == 8'd1) s.proto = 8'd58;
          end
        endcase
        env.offer(s);
      end
      env.drain_results();

      // A generator change must not let the walks fall short of step 8 unseen.
      deep = env.sb.walk_steps.exists(8) ? env.sb.walk_steps[8] : 0;
      if (deep < count / 2)
        fail($sformatf("%0d of %0d headers reached parser step 8, expected at least half",
                       deep, count));
    endtask
  endclass

  // ===========================================================================
  // Lookups
  // ===========================================================================

  class bw_test_v4_v6 extends bw_top_test;
    virtual task body();
      bw_tables   t;
      bw_hdr_spec s;
      check_em_hash();
      t = vrf3_tables();
      t.hosts.push_back(host_route(3, 1'b0, 128'h0A00_0001 << 96, 10));
      // a second IPv4 entry (family bit 0) whose address bits are those of the
      // IPv6 address ::a00:1, so that only the family bit tells them apart
      t.hosts.push_back(host_route(3, 1'b0, 128'h0A00_0001, 11));
      env.load(t);
      for (int i = 0; i < 30; i++) begin
        case (i % 3)
          0: s = plain(i, 1'b0, 128'h0B00_0001 << 96, 128'h0A00_0001 << 96, 17, 1, 2);
          1: s = plain(i, 1'b1, 128'h1, 128'h0A00_0001, 17, 1, 2);
          default: s = plain(i, 1'b1, 128'h1, 128'h0A00_0001 << 96, 17, 1, 2);
        endcase
        env.offer(s);
      end
      env.drain_results();
    endtask
  endclass

  class bw_test_ecmp_remove extends bw_top_test;
    virtual task body();
      bw_tables   t;
      bw_tables   next;
      bw_member_t entry;
      bw_hdr_item items[$];
      bw_result_t first_pass[int];
      int         removed;
      int         moved;
      int         stayed;
      int         first;

      t = new();
      ports_on_vrf(t, 0, 1'b1);
      for (int i = 0; i < MEMBERS_MAX; i++) begin
        if (!bw_tables::member_present(i)) continue;
        entry.valid = 1'b1;
        entry.nh = NH_W'(100 + i);
        entry.replica = 8'd0;
        t.set_member(77, i, entry);
      end
      t.prefixes.push_back(route_prefix(0, 1'b0, 0, '0, group_route(77)));
      env.load(t);
      env.sb.keep_results = 1;

      for (int i = 0; i < 400; i++) begin
        bw_hdr_spec s;
        s = plain(env.rng.range(0, 63), 1'b0, tgen.random_addr(1'b0), tgen.random_addr(1'b0), 6,
                  env.rng.range(1024, 65535), env.rng.range(1, 1023));
        items.push_back(env.gen.make(s));
      end
      first = env.sb.checked;
      foreach (items[i]) env.offer_item(items[i]);
      env.drain_results();
      record(items, first_pass);

      // take one next hop out of the group
      next = t.copy();
      removed = 1;
      entry = next.member(77, removed);
      entry.valid = 1'b0;
      next.set_member(77, removed, entry);
      env.load(next);
      foreach (items[i]) env.offer_copy(items[i]);
      env.sb.keep_results = 1;
      env.drain_results();
      moved = 0;
      stayed = 0;
      foreach (items[i]) begin
        bw_result_t now;
        now = env.sb.kept[items[i].serial + items.size()];
        if (first_pass[i].nh == NH_W'(100 + removed)) begin
          moved++;
        end else if (now.member != first_pass[i].member || now.nh != first_pass[i].nh) begin
          fail($sformatf("header %0d moved from member %0d to %0d without its next hop leaving",
                         i, first_pass[i].member, now.member));
        end else begin
          stayed++;
        end
      end
      $display("ecmp_remove: %0d flows moved with the removed next hop, %0d stayed", moved, stayed);
    endtask

    task record(bw_hdr_item items[$], ref bw_result_t first_pass[int]);
      foreach (items[i]) first_pass[i] = env.sb.kept.exists(items[i].serial) ? env.sb.kept[items[i].serial] : '0;
    endtask
  endclass

  class bw_test_weighted extends bw_top_test;
    localparam int FLOWS = 4000;

    virtual task body();
      bw_tables   t;
      bw_member_t entry;
      int         count[int];
      int         slots;
      int         taken;
      real        share;
      real        expected;
      real        spread;
      t = new();
      ports_on_vrf(t, 0, 1'b1);
      slots = 0;
      for (int i = 0; i < MEMBERS_MAX; i++) begin
        if (!bw_tables::member_present(i)) continue;
        // next hop 900 takes three entries, the others one each
        entry.valid = 1'b1;
        entry.nh = slots < 3 ? 16'd900 : NH_W'(200 + slots);
        entry.replica = slots < 3 ? 8'(slots) : 8'd0;
        t.set_member(5, i, entry);
        slots++;
      end
      t.prefixes.push_back(route_prefix(0, 1'b1, 0, '0, group_route(5)));
      env.load(t);
      env.sb.keep_results = 1;
      for (int i = 0; i < FLOWS; i++)
        env.offer(plain(env.rng.range(0, 63), 1'b1, tgen.random_addr(1'b1),
                        tgen.random_addr(1'b1), 17, env.rng.range(1, 65535), 53));
      env.drain_results();
      foreach (env.sb.kept[i]) count[int'(env.sb.kept[i].nh)]++;
      taken = count.exists(900) ? count[900] : 0;

      // three of the entries must take 3/slots of the flows, binomial within 4 sigma
      share = 3.0 / real'(slots);
      expected = share * real'(FLOWS);
      spread = 4.0 * $sqrt(real'(FLOWS) * share * (1.0 - share));
      $display("ecmp_weighted: %0d entries, next hop 900 on three of them took %0d of %0d (%.1f %%), expected %.0f +- %.0f",
               slots, taken, env.sb.kept.size(), 100.0 * real'(taken) / real'(FLOWS), expected, spread);
      if (env.sb.kept.size() != FLOWS)
        fail($sformatf("%0d results kept for %0d flows", env.sb.kept.size(), FLOWS));
      if (real'(taken) < expected - spread || real'(taken) > expected + spread)
        fail($sformatf("next hop 900 took %0d flows, outside %.0f +- %.0f",
                       taken, expected, spread));
    endtask
  endclass

  class bw_test_ecc extends bw_top_test;
    task offer_key(bit ipv6, bit [127:0] dst, int count);
      for (int i = 0; i < count; i++)
        env.offer(plain(i, ipv6, ipv6 ? 128'h2001_0db8 << 96 : 128'h0101_0101 << 96, dst, 6, 10, 20));
    endtask

    function void path_of(bit ipv6, bit [127:0] dst, output int banks[$], output int rows[$]);
      bw_route_key_t k;
      k.valid = 1'b1;
      k.ipv6 = ipv6;
      k.vrf = 0;
      k.dst = dst;
      env.builder.lpm_path(env.builder.epoch[0], k, banks, rows);
    endfunction

    // Single-bit errors on the whole path are corrected. Then each word of
    // the path alone takes a double-bit error, walk and prefix words of every
    // level (the last stage has only its prefix word) and the result word,
    // and the headers on it must be punted.
    task sweep_path(string label, bit ipv6, bit [127:0] dst);
      int banks[$];
      int rows[$];
      int punts;
      path_of(ipv6, dst, banks, rows);
      $display("ecc: %s lookup path banks %p rows %p", label, banks, rows);
      if (banks.size() != 2 * (trie_last_stage(ipv6) + 1))
        fail($sformatf("%s: the path holds %0d words, not the words of every level and a result",
                       label, banks.size()));

      foreach (banks[i]) env.flip(banks[i], rows[i], 1);
      offer_key(ipv6, dst, 20);
      traffic_run(100);
      env.unflip_all();

      foreach (banks[i]) begin
        punts = env.sb.exceptions.exists(EXC_ECC) ? env.sb.exceptions[EXC_ECC] : 0;
        env.flip(banks[i], rows[i], 2);
        offer_key(ipv6, dst, 6);
        traffic_run(30);
        env.unflip_all();
        if (!env.sb.exceptions.exists(EXC_ECC) || env.sb.exceptions[EXC_ECC] < punts + 6)
          fail($sformatf("%s: a double-bit error in bank %0d row %0d punted fewer than 6 headers",
                         label, banks[i], rows[i]));
      end
    endtask

    function bw_tables vrf0_tables();
      bw_tables t;
      t = tgen.make(40, 10, 5, 10, 2);
      ports_on_vrf(t, 0);
      return t;
    endfunction

    // a prefix on every trie level along an IPv4 and a random IPv6 address
    task load_chains(bw_tables t, bit [127:0] dst, output bit [127:0] dst6);
      deep_chain(t, 0, 1'b0, dst);
      dst6 = tgen.random_addr(1'b1);
      deep_chain(t, 0, 1'b1, dst6);
      load_traffic(t);
    endtask

    virtual task body();
      bw_tables   t;
      bit [127:0] dst;
      bit [127:0] dst6;

      t = vrf0_tables();
      dst = 128'hC633_6401 << 96;
      t.prefixes.push_back(route_prefix(0, 1'b0, 24, dst, nh_route(1234)));
      load_chains(t, dst, dst6);

      sweep_path("IPv4", 1'b0, dst);
      sweep_path("IPv6", 1'b1, dst6);
      traffic_run(200);
    endtask
  endclass

  // A double-bit error in the prefix word of a level above the longest
  // match of a key punts the header with the bank of that prefix word. The
  // walk goes on to the deepest level, whose prefix word counts a
  // single-bit error, and the result word, which also holds one, is not read.
  class bw_test_ecc_prefix extends bw_test_ecc;
    // the walk word of a level is damaged instead of its prefix word
    bit at_walk;

    function new();
      at_walk = 1'b0;
    endfunction

    task count_of(int bank, output int sbe);
      int dbe;
      env.ecc_count(bank, sbe, dbe);
    endtask

    // One header on the key, with a double-bit error in path word damaged and
    // single-bit errors in path word counted and in the result word
    task punt_one(string label, bit ipv6, bit [127:0] dst, int banks[$], int rows[$], int damaged,
                  int counted);
      int         last;
      int         serial;
      int         count_before;
      int         count_after;
      int         res_before;
      int         res_after;
      bw_result_t r;
      string      damaged_kind;
      string      counted_kind;
      string      counted_place;

      damaged_kind = at_walk ? "walk" : "prefix";
      counted_kind = at_walk ? "prefix" : "deepest prefix";
      counted_place = at_walk ? "beside" : "behind";
      last = banks.size() - 1;
      count_of(banks[counted], count_before);
      count_of(BK_LPM_RES, res_before);
      env.flip(banks[damaged], rows[damaged], 2);
      env.flip(banks[counted], rows[counted], 1);
      env.flip(banks[last], rows[last], 1);
      serial = env.serial;
      offer_key(ipv6, dst, 1);
      while (env.sb.checked <= serial) @(posedge env.vif.clk);
      env.wait_cycles(20);
      count_of(banks[counted], count_after);
      count_of(BK_LPM_RES, res_after);
      env.unflip_all();

      r = env.sb.kept[serial];
      if (r.action != ACT_PUNT || r.exc != EXC_ECC || int'(r.ecc_bank) != banks[damaged])
        fail($sformatf("%s: %s bank %0d row %0d damaged, result action %0d exc %0d ecc_bank %0d",
                       label, damaged_kind, banks[damaged], rows[damaged], r.action, r.exc,
                       r.ecc_bank));
      if (count_after != count_before + 1)
        fail($sformatf("%s: the %s word of bank %0d %s the damaged %s word counted %0d single-bit errors, expected 1",
                       label, counted_kind, banks[counted], counted_place, damaged_kind,
                       count_after - count_before));
      if (res_after != res_before)
        fail($sformatf("%s: the result word was read behind the damaged %s word",
                       label, damaged_kind));
      $display("ecc_%s: %s: bank %0d row %0d, result action %0d exc %0d ecc_bank %0d", damaged_kind,
               label, banks[damaged], rows[damaged], r.action, r.exc, r.ecc_bank);
    endtask

    // The damaged word of every level above the deepest, walk words at even
    // and prefix words at odd path indices. The deepest level has only its
    // prefix word, which counts the single-bit error behind a damaged prefix
    // word. The walk word tests need the match at the last level.
    task punt(string label, bit ipv6, bit [127:0] dst);
      int banks[$];
      int rows[$];
      int last;
      int deepest;
      path_of(ipv6, dst, banks, rows);
      last = banks.size() - 1;
      deepest = last - 1;
      if (banks[last] != BK_LPM_RES || (at_walk && deepest != 2 * trie_last_stage(ipv6))) begin
        fail($sformatf("%s: the key has no match%s", label, at_walk ? " at the last stage" : ""));
        return;
      end
      for (int i = at_walk ? 0 : 1; i < deepest; i += 2)
        punt_one(label, ipv6, dst, banks, rows, i, at_walk ? i + 1 : deepest);
    endtask

    virtual task body();
      bw_tables   t;
      bit [127:0] dst;
      bit [127:0] dst6;

      env.sb.keep_results = 1;
      t = vrf0_tables();
      dst = tgen.random_addr(1'b0);
      load_chains(t, dst, dst6);
      traffic_run(100);
      punt("IPv4", 1'b0, dst);
      punt("IPv6", 1'b1, dst6);
      traffic_run(100);
    endtask
  endclass

  // A double-bit error in the walk word of a level above the longest match
  // of a key punts the header with the bank of that walk word. The prefix
  // word of that level is read beside it and counts a single-bit error, and
  // the result word, which also holds one, is not read. The levels below are
  // not checked, because the walk may read the next level at the row decoded
  // from the damaged word.
  class bw_test_ecc_walk extends bw_test_ecc_prefix;
    function new();
      at_walk = 1'b1;
    endfunction
  endclass

  // ===========================================================================
  // Command port errors
  // ===========================================================================

  class bw_test_cmd_errors extends bw_top_test;
    task expect_resp(string what, bit [1:0] got, bit [1:0] want);
      if (got != want) begin
        fail($sformatf("%s answered %0d, expected %0d", what, got, want));
      end else begin
        $display("cmd_errors: %s answered %0d", what, got);
      end
    endtask

    virtual task body();
      bw_tables   t;
      bit [127:0] words[$];
      int         opcodes[$];
      bit [1:0]   resp;
      int         banks[$];
      int         rows[$];
      bw_profile_t prof;

      t = small_tables();
      load_traffic(t);
      env.axi.wait_idle();

      // AXI errors: no side effect, SLVERR
      words = '{bw_cmd::header(OP_NOP, 0, 0, 0, 0)};
      env.axi.write_burst(16'h0000, words, opcodes, resp, 3'd3);
      expect_resp("write with awsize 3", resp, 2'b10);
      env.axi.write_burst(16'h2000, words, opcodes, resp);
      expect_resp("write outside the command window", resp, 2'b10);
      env.axi.write_burst(16'h0000, words, opcodes, resp, 3'd4, 2'd2);
      expect_resp("write with a WRAP burst", resp, 2'b10);
      env.axi.write_burst(16'h0000, words, opcodes, resp, 3'd4, 2'd1, 16'h00FF);
      expect_resp("write with partial strobes", resp, 2'b10);
      env.axi.read_burst(16'h1000, 1, words, resp, 3'd2);
      expect_resp("read with arsize 2", resp, 2'b10);
      env.axi.read_burst(16'h3000, 2, words, resp);
      expect_resp("read outside the read-back window", resp, 2'b10);

      // register port: an unmapped address answers SLVERR, ID is readable
      begin
        bit [31:0] data;
        env.axil.read(12'hFF0, data, resp);
        expect_resp("register read of an unmapped address", resp, 2'b10);
        env.axil.write(12'hFF0, 32'h1234_5678, resp);
        expect_resp("register write of an unmapped address", resp, 2'b10);
        env.axil.read(R_ID, data, resp);
        expect_resp("ID register read", resp, 2'b00);
        if (data != ID_VALUE) fail($sformatf("ID register reads %h", data));
      end

      // malformed commands, each followed by words that must not execute
      prof = t.profile[9];
      prof.def_qos = prof.def_qos + 3'd3;
      words.delete();
      words.push_back(bw_cmd::header(8'h7E, BK_PROFILE, 9, 0, 0));
      words.push_back(bw_cmd::header(OP_WRITE, 60, 9, 1, 0));
      words.push_back(128'(prof));
      words.push_back(bw_cmd::header(OP_WRITE, BK_PROFILE, bank_rows(BK_PROFILE) + 3, 1, 0));
      words.push_back(128'(prof));
      words.push_back(bw_cmd::header(OP_WRITE, BK_PROFILE, int'({~env.builder.epoch[0], 6'd9}),
                                     3, 0));
      words.push_back(128'(prof));
      words.push_back(128'(prof));
      words.push_back(128'(prof));
      if (bw_tables::member_stages() < ECMP_STAGES) begin
        words.push_back(bw_cmd::header(OP_WRITE, int'(bk_ecmp(ECMP_STAGES - 1)), 0, 2, 0));
        words.push_back('0);
        words.push_back('0);
      end

      // the left-out walk arrays, at row 0, which the arrays of the same
      // stage hold
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (!is_lpm_absent_bank(b)) continue;
        words.push_back(bw_cmd::header(OP_WRITE, b, 0, bank_beats(BANK_W'(b)), 0));
        for (int beat = 0; beat < bank_beats(BANK_W'(b)); beat++) words.push_back(~128'h0);
      end
      opcodes.delete();
      env.axi.write_burst(16'h0000, words, opcodes, resp);
      expect_resp("burst of malformed commands", resp, 2'b00);

      // nothing changed: rows read back as written and lookups unchanged
      banks = '{BK_PROFILE, BK_PROFILE, BK_PROFILE};
      rows = '{9, int'({~env.builder.epoch[0], 6'd9}), int'({env.builder.epoch[0], 6'd9})};
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (!is_lpm_absent_bank(b)) continue;
        banks.push_back(trie_pfx_bank(trie_level(b), trie_family(b) == 1));
        rows.push_back(0);
        if (trie_level(b) <= TRIE_V4_STAGES) begin
          banks.push_back(trie_walk_bank(trie_level(b), 1'b1));
          rows.push_back(0);
        end
      end
      env.check_rows(banks, rows);
      env.load(tgen.mutate(t, 3));
      traffic.t = env.sb.versions[env.builder.epoch];
      traffic_run(200);
    endtask
  endclass

  // ===========================================================================
  // Command errors in queue order
  // ===========================================================================

  // Malformed commands queued behind a command that waits are dropped,
  // counted and signalled only after it has executed: behind a READ that
  // finds the read-back queue full, and behind a COMMIT that waits for a drain.
  class bw_test_cmd_error_order extends bw_top_test;
    localparam int HOLD_CYCLES = 300;
    localparam int MALFORMED   = 2;
    localparam int UNKNOWN     = 8'h70;   // opcode of the first malformed command

    // shared with the interrupt watcher, so kept out of locals
    bit        watching;
    longint    irq_rise;

    bit [31:0] err_before;
    bit [31:0] seq_before;
    bit [31:0] tag;

    function new();
      watching = 0;
      irq_rise = -1;
    endfunction

    // first cycle of irq high while watched, with CMD_ERR the only cause enabled
    task watch_irq();
      forever begin
        @(posedge env.vif.clk);
        #1;
        if (watching && irq_rise < 0 && env.vif.irq) irq_rise = longint'(env.vif.cycle);
      end
    endtask

    task arm();
      env.reg_write(R_IRQ_STATUS, IRQ_ALL);
      env.reg_write(R_IRQ_ENABLE, IRQ_CMD_ERR);
      env.reg_read(R_CMD_ERR, err_before);
      env.reg_read(R_SEQ_DONE, seq_before);
      do tag = env.rng.next32(); while (tag == seq_before);
      irq_rise = -1;
      watching = 1;
    endtask

    // a command with an unknown opcode, len 1 and its data word
    function bw_cmd unknown(int opcode);
      bw_cmd cmd;
      cmd = new();
      cmd.opcode = opcode;
      cmd.words.push_back(bw_cmd::header(opcode, 0, 0, 1, 0));
      cmd.words.push_back(env.rng.bits128());
      return cmd;
    endfunction

    // the malformed commands, the marker and filler behind the commands built
    function void queue_behind(int filler);
      for (int i = 0; i < MALFORMED; i++) env.builder.out.push_back(unknown(UNKNOWN + i));
      env.builder.simple(OP_MARK, tag);
      repeat (filler) env.builder.simple(OP_NOP);
    endfunction

    task wait_rb_level(int words);
      bit [31:0] status;
      for (int polls = 0; polls < 1000; polls++) begin
        env.reg_read(R_STATUS, status);
        if (int'(status[23:16]) >= words) return;
        env.wait_cycles(8);
      end
      fail($sformatf("read-back queue at %0d words, %0d expected", status[23:16], words));
    endtask

    // nothing behind the waiting command dropped, signalled or completed
    task check_held(string label);
      bit [31:0] err;
      bit [31:0] status;
      bit [31:0] seq;
      env.reg_read(R_CMD_ERR, err);
      env.reg_read(R_IRQ_STATUS, status);
      env.reg_read(R_SEQ_DONE, seq);
      $display("cmd_error_order: %s waiting: CMD_ERR %h (%h before), IRQ_STATUS %h, SEQ_DONE %h",
               label, err, err_before, status, seq);
      if (err != err_before)
        fail($sformatf("%s waiting: CMD_ERR reads %h, %h before the commands behind it were queued",
                       label, err, err_before));
      if ((status & IRQ_CMD_ERR) != 0)
        fail($sformatf("%s waiting: IRQ_STATUS %h has the CMD_ERR cause", label, status));
      if (seq != seq_before)
        fail($sformatf("%s waiting: SEQ_DONE reads %h, the marker behind it completed", label,
                       seq));
      if (irq_rise >= 0)
        fail($sformatf("%s waiting: irq rose at cycle %0d", label, irq_rise));
    endtask

    // The malformed commands counted in full, after the cycle from which the
    // waiting command may execute and no later than the marker behind them
    task check_released(string label, longint released);
      bit [31:0] err;
      bit [31:0] status;
      bit [31:0] seq;
      longint    marked;
      marked = -1;
      for (int polls = 0; polls < 2000 && marked < 0; polls++) begin
        env.reg_read(R_SEQ_DONE, seq);
        if (seq == tag) marked = longint'(env.vif.cycle);
        else env.wait_cycles(8);
      end
      env.reg_read(R_CMD_ERR, err);
      env.reg_read(R_IRQ_STATUS, status);
      watching = 0;
      $display("cmd_error_order: %s released at cycle %0d: irq at cycle %0d, marker seen at cycle %0d, CMD_ERR %h, IRQ_STATUS %h",
               label, released, irq_rise, marked, err, status);
      if (marked < 0) fail($sformatf("%s: the marker behind the malformed commands never completed", label));
      if (int'(err[31:8]) != int'(err_before[31:8]) + MALFORMED || int'(err[7:0]) != CMD_ERR_OPCODE)
        fail($sformatf("%s: CMD_ERR reads %h, expected count %0d and code %0d", label, err,
                       int'(err_before[31:8]) + MALFORMED, CMD_ERR_OPCODE));
      if ((status & IRQ_CMD_ERR) == 0)
        fail($sformatf("%s: IRQ_STATUS %h without the CMD_ERR cause", label, status));
      if (irq_rise < 0)
        fail($sformatf("%s: irq never rose for the CMD_ERR cause", label));
      else if (irq_rise <= released)
        fail($sformatf("%s: irq rose at cycle %0d, before the %s could execute (cycle %0d)", label,
                       irq_rise, label, released));
      else if (marked >= 0 && irq_rise > marked)
        fail($sformatf("%s: the marker completed by cycle %0d, before irq rose at cycle %0d", label,
                       marked, irq_rise));
    endtask

    // Records of rows 0 to held - 1 fill the read-back queue, so the READ of
    // row held waits for room (Table Update section 4.4)
    task behind_read();
      int        bank;
      int        record;
      int        held;
      int        bound;
      int        sent;
      int        accepted;
      bit [31:0] status;
      longint    released;

      bank = BK_ACL_LEAF0;
      record = 1 + bank_beats(BANK_W'(bank));
      held = int'(BW_CFG_BUILD.rb_queue_depth) / record;
      arm();
      for (int row = 0; row < held; row++) env.builder.read(bank, row);
      env.send_commands();
      env.axi.wait_idle();
      wait_rb_level(held * record);

      env.builder.read(bank, held);
      queue_behind(int'(BW_CFG_BUILD.cmd_queue_depth) + 16);
      sent = env.axi.words_sent;
      env.send_commands();
      env.wait_cycles(HOLD_CYCLES);
      check_held("READ");

      // The queue words, the waiting READ and the command behind it, which
      // may have left the queue for its check, and not a word more
      accepted = env.axi.words_sent - sent;
      bound = int'(BW_CFG_BUILD.cmd_queue_depth) + 1 + (1 + 1);
      env.reg_read(R_STATUS, status);
      $display("cmd_error_order: READ waiting: %0d command words accepted (at most %0d), queue_level %0d, rb_level %0d",
               accepted, bound, status[15:8], status[23:16]);
      if (accepted > bound)
        fail($sformatf("READ waiting: the command port took %0d words, at most %0d fit", accepted,
                       bound));
      if (int'(status[23:16]) != held * record)
        fail($sformatf("READ waiting: rb_level %0d, expected %0d", status[23:16], held * record));

      released = longint'(env.vif.cycle);
      for (int row = 0; row <= held; row++) env.check_record(bank, row);
      check_released("READ", released);
      env.axi.wait_idle();
    endtask

    // A COMMIT that waits for the drain of the version that the COMMIT ahead
    // of it retires, under headers on every cycle. The drain lasts only while
    // that version's headers are in the pipeline, so the order is taken from
    // the result epochs: irq may rise only after the last header of the
    // first commit's epoch was admitted.
    task behind_commit(bw_tables first_tables, bw_tables second_tables);
      int        first;
      int        second;
      int        serial;
      bit [31:0] wait_before;
      bit [31:0] wait_after;
      longint    last_old;
      longint    first_new;

      env.hdr.gap_pct = 0;
      env.mon.stall_pct = 0;
      arm();
      env.reg_read(R_DRAIN_WAIT, wait_before);
      serial = env.serial;
      for (int i = 0; i < 800; i++) env.offer(traffic.next());
      while (env.hdr.queue.size() > 700) @(posedge env.vif.clk);

      first = env.builder.build(first_tables);
      env.sb.versions[first] = first_tables;
      second = env.builder.build(second_tables);
      env.sb.versions[second] = second_tables;
      queue_behind(0);
      env.send_commands();
      env.drain_results();
      env.axi.wait_idle();
      env.reg_read(R_DRAIN_WAIT, wait_after);

      last_old = -1;
      first_new = -1;
      for (int s = serial; s < env.serial; s++) begin
        if (int'(env.sb.kept[s].epoch) == first) last_old = env.sb.kept_cycle[s];
        if (int'(env.sb.kept[s].epoch) == second && first_new < 0) first_new = env.sb.kept_cycle[s];
      end
      $display("cmd_error_order: COMMIT of epoch %0d waited %0d cycles on the drain, last header of epoch %0d admitted at cycle %0d, first of epoch %0d at %0d",
               second, wait_after - wait_before, first, last_old, second, first_new);
      if (wait_after == wait_before) fail("the second COMMIT never waited for a drain");
      if (last_old < 0 || first_new < 0)
        fail($sformatf("no header admitted on both sides of the COMMIT of epoch %0d", second));
      check_released("COMMIT", last_old);

      env.wait_drained(second);
      env.commits_known = second;
      env.builder.reclaim(second - 1);
    endtask

    virtual task body();
      bw_tables t;
      bw_tables other;

      env.sb.keep_results = 1;
      t = small_tables();
      other = t.copy();
      other.profile[0].def_qos = other.profile[0].def_qos + 3'd1;

      // both versions written, so that the commits below need no table writes
      load_traffic(t);
      env.load(other);
      env.axi.wait_idle();

      fork
        watch_irq();
      join_none
      behind_read();
      behind_commit(t, other);
      env.reg_write(R_IRQ_ENABLE, 32'h0);
      traffic_run(200);
    endtask
  endclass

  // ===========================================================================
  // Reset
  // ===========================================================================

  class bw_test_reset_alone extends bw_top_test;
    localparam int INIT_CYCLES = 2048;
    localparam int SYNC_CYCLES = 2;

    virtual task body();
      bw_tables t;
      // nothing loaded: every header sees the cleared tables
      traffic.t = new();
      traffic_run(50);
      reset(5);
      env.forget();
      measure_init();
      env.wait_ready();
      t = small_tables();
      load_traffic(t);
      traffic_run(100);
    endtask

    // Initialization takes INIT_CYCLES (interface specification, section 10)
    // and starts behind the two cycles of the reset synchronizer (section 11),
    // so s_hdr_tready must be high at most their sum after the reset release.
    // Called right after reset(), whose two checked cycles are counted.
    task measure_init();
      int        cycles;
      int        answered;
      bit [31:0] early;
      bit [31:0] late;
      bit [1:0]  resp;

      cycles = SYNC_CYCLES;
      answered = -1;
      fork
        begin
          while (!env.vif.s_hdr_tready && cycles < 2 * INIT_CYCLES) begin
            @(posedge env.vif.clk);
            #1;
            cycles++;
          end
        end
        begin
          env.axil.read(R_STATUS, early, resp);
          answered = cycles;
        end
      join
      env.reg_read(R_STATUS, late);

      $display("reset: s_hdr_tready high %0d cycles after reset release, limit %0d (%0d of initialization and %0d of synchronizer)",
               cycles, INIT_CYCLES + SYNC_CYCLES, INIT_CYCLES, SYNC_CYCLES);
      $display("reset: STATUS %h answered %0d cycles after release, %h after s_hdr_tready", early,
               answered, late);
      if (!env.vif.s_hdr_tready || cycles > INIT_CYCLES + SYNC_CYCLES)
        fail($sformatf("initialization took %0d cycles, more than %0d",
                       cycles, INIT_CYCLES + SYNC_CYCLES));
      if (cycles < INIT_CYCLES)
        fail($sformatf("s_hdr_tready high %0d cycles after reset release, before %0d cycles of initialization",
                       cycles, INIT_CYCLES));

      // STATUS.init_done low during the sweep and high once headers are taken
      if (resp != 2'b00 || answered >= cycles || early[0])
        fail($sformatf("STATUS read during initialization: %h, response %0d, answered at cycle %0d of %0d",
                       early, resp, answered, cycles));
      if (!late[0]) fail("STATUS.init_done low after s_hdr_tready rose");
    endtask
  endclass

  class bw_test_reset_mid extends bw_top_test;
    virtual task body();
      bw_tables t;
      t = tgen.make(60, 30, 20, 20, 4);
      load_traffic(t);
      reset_in_traffic(t);
      $display("reset_mid_traffic: reset after %0d results", env.sb.checked);
      t = tgen.make(60, 30, 20, 20, 4);
      load_traffic(t);
      traffic_run(400);
    endtask
  endclass

  class bw_test_reset_first extends bw_top_test;
    virtual task body();
      bw_tables   t;
      bw_hdr_item item;
      bit [31:0]  data;
      bit [1:0]   resp;
      int         waited;
      bit         hdr_done;
      bit         aw_done;
      bit         w_done;
      bit         ar_done;
      bit         lite_aw_done;
      bit         lite_w_done;
      bit         lite_ar_done;

      t = small_tables();
      load_traffic(t);

      // every port requests in the first cycle after the reset ends
      env.watch_enable = 0;
      env.hdr.paused = 1;
      @(negedge env.vif.clk);
      env.vif.rst_n = 1'b0;
      env.drive_idle();
      env.forget();
      repeat (4) @(posedge env.vif.clk);
      item = env.gen.make(traffic.next());
      @(negedge env.vif.clk);
      env.vif.rst_n = 1'b1;
      env.vif.s_hdr_tvalid = 1'b1;
      env.vif.s_hdr_tdata = item.beat.data;
      env.vif.s_hdr_tkeep = item.beat.keep;
      env.vif.s_hdr_tuser = item.beat.user;
      env.vif.s_axi_awvalid = 1'b1;
      env.vif.s_axi_awaddr = 16'h0000;
      env.vif.s_axi_awlen = 8'd0;
      env.vif.s_axi_awsize = 3'd4;
      env.vif.s_axi_awburst = 2'd1;
      env.vif.s_axi_wvalid = 1'b1;
      env.vif.s_axi_wdata = bw_cmd::header(OP_NOP, 0, 0, 0, 0);
      env.vif.s_axi_wstrb = 16'hFFFF;
      env.vif.s_axi_wlast = 1'b1;
      env.vif.s_axi_arvalid = 1'b1;
      env.vif.s_axi_araddr = 16'h1000;
      env.vif.s_axi_arlen = 8'd0;
      env.vif.s_axi_arsize = 3'd4;
      env.vif.s_axi_arburst = 2'd1;
      env.vif.s_axil_awvalid = 1'b1;
      env.vif.s_axil_awaddr = R_ID;
      env.vif.s_axil_wvalid = 1'b1;
      env.vif.s_axil_wdata = '0;
      env.vif.s_axil_wstrb = 4'h0;
      env.vif.s_axil_arvalid = 1'b1;
      env.vif.s_axil_araddr = R_ID;
      env.vif.m_res_tready = 1'b1;
      env.vif.s_axi_bready = 1'b1;
      env.vif.s_axi_rready = 1'b1;
      env.vif.s_axil_bready = 1'b1;
      env.vif.s_axil_rready = 1'b1;
      repeat (2) begin
        @(posedge env.vif.clk);
        #1;
        check_quiet("in the two cycles after reset");
      end

      // every request completes, each valid held until its handshake
      waited = 0;
      while (waited < 3000 && (env.vif.s_hdr_tvalid || env.vif.s_axi_awvalid ||
                               env.vif.s_axi_wvalid || env.vif.s_axi_arvalid ||
                               env.vif.s_axil_awvalid || env.vif.s_axil_wvalid ||
                               env.vif.s_axil_arvalid)) begin
        @(posedge env.vif.clk);
        hdr_done = env.vif.s_hdr_tvalid && env.vif.s_hdr_tready;
        aw_done = env.vif.s_axi_awvalid && env.vif.s_axi_awready;
        w_done = env.vif.s_axi_wvalid && env.vif.s_axi_wready;
        ar_done = env.vif.s_axi_arvalid && env.vif.s_axi_arready;
        lite_aw_done = env.vif.s_axil_awvalid && env.vif.s_axil_awready;
        lite_w_done = env.vif.s_axil_wvalid && env.vif.s_axil_wready;
        lite_ar_done = env.vif.s_axil_arvalid && env.vif.s_axil_arready;
        if (hdr_done) begin
          item.serial = env.serial++;
          env.sb.admit(item, 0, 0, longint'(env.vif.cycle));
        end

        // Ready is sampled at the rising edge only. A ready seen at the
        // falling edge may be new in this cycle, before any handshake.
        @(negedge env.vif.clk);
        waited++;
        if (hdr_done) env.vif.s_hdr_tvalid = 1'b0;
        if (aw_done) env.vif.s_axi_awvalid = 1'b0;
        if (w_done) env.vif.s_axi_wvalid = 1'b0;
        if (ar_done) env.vif.s_axi_arvalid = 1'b0;
        if (lite_aw_done) env.vif.s_axil_awvalid = 1'b0;
        if (lite_w_done) env.vif.s_axil_wvalid = 1'b0;
        if (lite_ar_done) env.vif.s_axil_arvalid = 1'b0;
      end
      if (waited >= 3000) fail("a request made in the first cycle after reset was never accepted");
      env.watch_enable = 1;
      env.wait_cycles(200);
      @(negedge env.vif.clk);
      env.drive_idle();
      env.hdr.paused = 0;
      env.drain_results();
      env.axil.read(R_ID, data, resp);
      $display("reset_first_cycle: ID reads %h (resp %0d)", data, resp);
      if (data != ID_VALUE || resp != 2'b00)
        fail($sformatf("ID register reads %h with response %0d", data, resp));
      t = small_tables();
      load_traffic(t);
      traffic_run(100);
    endtask
  endclass

  // ===========================================================================
  // EM relocation and scrub races
  // ===========================================================================

  // EM slot helpers
  function automatic bit [WORD_W-1:0] em_key_bits(bit is_flow, bit [WORD_W-1:0] word);
    bw_em_host_t h;
    bw_em_flow_t f;
    if (is_flow) begin
      f = bw_em_flow_t'(word[$bits(bw_em_flow_t)-1:0]);
      f.live = '0;
      f.route = '0;
      return WORD_W'(f);
    end
    h = bw_em_host_t'(word[$bits(bw_em_host_t)-1:0]);
    h.live = '0;
    h.route = '0;
    return WORD_W'(h);
  endfunction

  // slot holding an entry
  function automatic void em_find(bw_builder builder, bit is_flow, bit [WORD_W-1:0] entry,
                                  output int bank, output int row);
    int place_bank;
    bank = -1;
    row = -1;
    for (int place = 0; place < 3; place++) begin
      place_bank = bw_em_placer::place_bank(is_flow, place);
      for (int a = 0; a < bank_rows(place_bank); a++) begin
        if (builder.stored(place_bank, a) == 0) continue;
        if (em_key_bits(is_flow, builder.stored(place_bank, a)) == em_key_bits(is_flow, entry)) begin
          bank = place_bank;
          row = a;
          return;
        end
      end
    end
  endfunction

  class bw_test_em_move extends bw_top_test;
    bw_tables t;
    int       touched_banks[$];
    int       touched_rows[$];

    // free slot in the other choice or the stash
    function void destination(bit is_flow, int bank, int row, bit to_stash, output int dst_bank,
                              output int dst_row);
      bit [WORD_W-1:0] word;
      int              choice;
      int              other;
      int              first;
      word = env.builder.stored(bank, row);
      choice = (bank == BK_EM_H0 || bank == BK_EM_F0) ? 0 : 1;
      other = bw_em_placer::place_bank(is_flow, 1 - choice);
      dst_bank = -1;
      dst_row = -1;
      if (!to_stash) begin
        first = bw_em_placer::bucket_of(is_flow, word, 1 - choice) * EM_WAYS;
        for (int w = 0; w < EM_WAYS; w++) begin
          if (env.builder.stored(other, first + w) == 0) begin
            dst_bank = other;
            dst_row = first + w;
            return;
          end
        end
      end
      other = bw_em_placer::place_bank(is_flow, 2);
      for (int s = 0; s < bank_rows(other); s++) begin
        if (other == bank && s == row) continue;
        if (env.builder.stored(other, s) == 0) begin
          dst_bank = other;
          dst_row = s;
          return;
        end
      end
    endfunction

    // The builder image follows each move, because check_rows and the free-slot search
    // read it.
    function void move(int bank, int row, int dst_bank, int dst_row);
      env.axi.cmds.push_back(bw_cmd::move(bank, row, dst_bank, dst_row));
      env.builder.shadow[bw_builder::key(dst_bank, dst_row)] = env.builder.stored(bank, row);
      env.builder.shadow[bw_builder::key(bank, row)] = '0;
      touched_banks.push_back(bank);
      touched_rows.push_back(row);
      touched_banks.push_back(dst_bank);
      touched_rows.push_back(dst_row);
      $display("em_move: bank %0d row %0d to bank %0d row %0d at cycle %0d", bank, row, dst_bank,
               dst_row, env.vif.cycle);
    endfunction

    task relocate(bit is_flow, bit [WORD_W-1:0] entry, bit to_stash);
      int bank;
      int row;
      int dst_bank;
      int dst_row;
      int banks[$];
      int rows[$];
      em_find(env.builder, is_flow, entry, bank, row);
      if (bank < 0) begin
        fail($sformatf("em_move: entry %h not found in the builder image", entry));
        return;
      end
      destination(is_flow, bank, row, to_stash, dst_bank, dst_row);
      if (dst_bank < 0) begin
        fail($sformatf("em_move: no free slot for bank %0d row %0d", bank, row));
        return;
      end

      // out, read back, and back again
      move(bank, row, dst_bank, dst_row);
      env.wait_cycles(env.rng.range(20, 120));
      banks = '{bank, dst_bank};
      rows = '{row, dst_row};
      env.check_rows(banks, rows);
      move(dst_bank, dst_row, bank, row);
      env.wait_cycles(env.rng.range(20, 120));
    endtask

    virtual task body();
      bw_em_flow_t f;
      bw_hdr_spec  specs[$];
      bit [31:0]   data;
      bit [1:0]    resp;

      check_em_hash();

      // tables
      t = vrf3_tables();
      for (int i = 0; i < 8; i++)
        t.hosts.push_back(host_route(3, i % 3 == 2, tgen.random_addr(i % 3 == 2), 100 + i));

      // flow override on host 0
      f = flow_over(t.hosts[0]);
      f.route.valid = 1'b1;
      f.route.is_group = 1'b0;
      f.route.id = 16'd500;
      t.flows.push_back(f);
      env.load(t);

      // headers for every key
      foreach (t.hosts[i])
        specs.push_back(plain(i, t.hosts[i].ipv6, tgen.random_addr(t.hosts[i].ipv6),
                              t.hosts[i].dst, 17, 1000 + i, 2000 + i));
      specs.push_back(plain(9, f.ipv6, f.src, f.dst, f.proto, f.sport, f.dport));
      env.hdr.gap_pct = 0;
      env.mon.stall_pct = 0;
      for (int i = 0; i < 12000; i++) env.offer(specs[i % specs.size()]);

      // moves under traffic
      env.wait_cycles(100);
      foreach (t.hosts[i]) relocate(1'b0, WORD_W'(t.hosts[i]), i % 2 == 1);
      relocate(1'b1, WORD_W'(f), 1'b0);
      relocate(1'b1, WORD_W'(f), 1'b1);
      env.axi.wait_idle();
      if (env.hdr.queue.size() == 0) fail("em_move: the header stream ended before the last move");
      env.drain_results();

      // slot read-back
      env.check_rows(touched_banks, touched_rows);
      for (int i = 0; i < 200; i++) env.offer(specs[i % specs.size()]);
      env.drain_results();

      // no move dropped
      env.axil.read(R_CMD_ERR, data, resp);
      if (resp != 2'b00 || data[31:8] != 0)
        fail($sformatf("CMD_ERR reads %h (response %0d) after the moves", data, resp));
    endtask
  endclass

  function automatic bit [31:0] scrub_position(int bank, int addr);
    return {1'b0, 7'(bank), 4'd0, 20'(addr)};
  endfunction

  // Outcomes of one race, in the order a growing offset must produce them
  typedef enum int {
    RACE_WRITE_FIRST  = 0,  // the software write precedes the scrub read
    RACE_CANCELLED    = 1,  // the write lands between the scrub read and its write-back
    RACE_WRITEBACK_FIRST = 2
  } race_e;

  // Software writes raced against the scrubber
  typedef enum int {
    RACE_MOVE       = 0,  // move of an EM entry out of the word
    RACE_EM_WRITE   = 1,  // rewrite of an EM entry with a new route
    RACE_NODE_WRITE = 2   // rewrite of a free trie node word
  } race_kind_e;

  class bw_test_scrub_race extends bw_test_em_move;
    // Offsets of the software write from the start of the scrub enable write
    localparam int FIRST_OFFSET = -12;
    localparam int LAST_OFFSET = 24;

    int marker_tag;
    int host;

    function new();
      marker_tag = 100;
    endfunction

    // The EM backdoor row is the bucket, with way w at bit w times the coded entry width.
    task flip_word(int bank, int row);
      int column;
      bit em_choice;
      em_choice = bank == BK_EM_H0 || bank == BK_EM_H1;
      column = em_choice ? (row % EM_WAYS) * secded_w($bits(bw_em_host_t)) : 0;
      @(negedge env.vif.clk);
      bw_sim_pkg::flip_id = bank;
      bw_sim_pkg::flip_row = em_choice ? row / EM_WAYS : row;
      bw_sim_pkg::flip_mask = '0;
      bw_sim_pkg::flip_mask[column+3] = 1'b1;
      bw_sim_pkg::flip_req = 1'b1;
      @(negedge env.vif.clk);
      bw_sim_pkg::flip_req = 1'b0;
    endtask

    // every command before the marker has executed in its bank
    task settle();
      bit [31:0] data;
      int        polls;
      marker_tag++;
      env.builder.simple(OP_MARK, 32'(marker_tag));
      env.send_commands();
      env.axi.wait_idle();
      data = '0;
      for (polls = 0; polls < 200 && data != 32'(marker_tag); polls++)
        env.reg_read(R_SEQ_DONE, data);
      if (data != 32'(marker_tag)) $fatal(1, "scrub_race: marker %0d never completed", marker_tag);
    endtask

    task ecc_sbe_count(int bank, output int count);
      bit [31:0] data;
      env.reg_write(R_ECC_COUNT_SEL, 32'(bank));
      env.wait_cycles(2);
      env.reg_read(R_ECC_COUNT, data);
      count = int'(data[15:0]);
    endtask

    function bit [WORD_W-1:0] fresh_word(int bank);
      bit [WORD_W-1:0] word;
      for (int i = 0; i < WORD_W; i += 128) word[i+:128] = env.rng.bits128();
      for (int b = bank_width(BANK_W'(bank)); b < WORD_W; b++) word[b] = 1'b0;
      return word;
    endfunction

    task lookups(bw_em_host_t h, int count);
      for (int i = 0; i < count; i++)
        env.offer(plain(i, h.ipv6, tgen.random_addr(h.ipv6), h.dst, 17, 1000 + i, 53));
      env.drain_results();
    endtask

    // One race. The scrubber is placed on the word with a single-bit error and
    // enabled for exactly one word, and the software write (a move of the
    // entry or a rewrite of the word) starts offset cycles after the enable
    // write starts. The outcome is read from the position, the SCRUB_FIXED
    // cause and the correctable count of the bank.
    task trial(race_kind_e kind, int bank, int row, int dst_bank, int dst_row, int offset,
               output race_e outcome);
      bit [31:0]       data;
      bit [31:0]       here;
      bit [31:0]       next;
      bit              fixed;
      int              sbe_before;
      int              sbe_after;
      int              sbe_retry;
      int              want_low;
      int              want_high;
      int              banks[$];
      int              rows[$];
      bit [WORD_W-1:0] word;
      bw_em_host_t     h;
      bit              is_move;

      is_move = kind == RACE_MOVE;
      here = scrub_position(bank, row);
      next = scrub_position(bank, row + 1);
      env.reg_write(R_CTRL, 32'h1);
      env.reg_write(R_IRQ_STATUS, 32'h20);
      ecc_sbe_count(bank, sbe_before);
      env.reg_write(R_SCRUB_POS, here);
      flip_word(bank, row);
      if (kind == RACE_EM_WRITE) begin
        word = env.builder.stored(bank, row);
        h = bw_em_host_t'(word[$bits(bw_em_host_t)-1:0]);
        h.route.id = NH_W'(1000 + offset - FIRST_OFFSET);
        word = WORD_W'(h);
      end else begin
        word = fresh_word(bank);
      end

      fork
        begin
          repeat (offset - FIRST_OFFSET) @(negedge env.vif.clk);
          if (is_move) begin
            move(bank, row, dst_bank, dst_row);
          end else begin
            env.builder.write(bank, row, word);
            env.send_commands();
          end
        end
        begin
          repeat (-FIRST_OFFSET) @(negedge env.vif.clk);
          env.reg_write(R_CTRL, 32'h3);
          env.reg_write(R_CTRL, 32'h1);
        end
      join
      settle();
      env.wait_cycles(100);
      if (kind == RACE_EM_WRITE) t.hosts[host].route.id = h.route.id;

      env.reg_read(R_IRQ_STATUS, data);
      fixed = data[5];
      env.reg_read(R_SCRUB_POS, data);
      ecc_sbe_count(bank, sbe_after);
      if (data == here && !fixed) begin
        outcome = RACE_CANCELLED;
      end else if (data == next && fixed) begin
        outcome = RACE_WRITEBACK_FIRST;
      end else if (data == next && !fixed) begin
        outcome = RACE_WRITE_FIRST;
      end else begin
        outcome = RACE_WRITE_FIRST;
        fail($sformatf("scrub_race: position %h with SCRUB_FIXED %0d after one word at %h",
                       data, fixed, here));
      end

      // Correctable reads: the scrub read unless the write came first, and
      // the move read of the flipped word unless the write-back came first.
      want_low = outcome == RACE_WRITE_FIRST ? 0 : 1;
      want_high = want_low;
      if (is_move) begin
        if (outcome == RACE_WRITE_FIRST || outcome == RACE_CANCELLED) want_low++;
        want_high = want_low + (outcome == RACE_WRITEBACK_FIRST);
      end
      if (sbe_after - sbe_before < want_low || sbe_after - sbe_before > want_high)
        fail($sformatf("scrub_race: offset %0d, %0d correctable reads of bank %0d, expected %0d to %0d",
                       offset, sbe_after - sbe_before, bank, want_low, want_high));

      // the cancelled repair is retried on the new word
      if (outcome == RACE_CANCELLED) begin
        env.reg_write(R_CTRL, 32'h3);
        env.reg_write(R_CTRL, 32'h1);
        env.wait_cycles(100);
        env.reg_read(R_SCRUB_POS, data);
        if (data != next)
          fail($sformatf("scrub_race: position %h after the retry, expected %h", data, next));
        env.reg_read(R_IRQ_STATUS, data);
        ecc_sbe_count(bank, sbe_retry);
        if (data[5] || sbe_retry != sbe_after)
          fail($sformatf("scrub_race: the retry found an error (SCRUB_FIXED %0d, count %0d to %0d)",
                         data[5], sbe_after, sbe_retry));
      end

      // the new content survives
      banks = '{bank};
      rows = '{row};
      if (is_move) begin
        banks.push_back(dst_bank);
        rows.push_back(dst_row);
      end
      env.check_rows(banks, rows);
      if (kind != RACE_NODE_WRITE) lookups(t.hosts[host], 4);
      if (is_move) begin
        move(dst_bank, dst_row, bank, row);
        settle();
      end
      $display("scrub_race: %s offset %0d outcome %0d", kind.name(), offset, int'(outcome));
    endtask

    // A move never lands between the scrub read and its write-back, because
    // its own read waits for the scrub read to return and its copy and delete
    // hold off scrub reads, so only the rewrites must produce every outcome.
    task sweep(race_kind_e kind, int bank, int row, int dst_bank, int dst_row);
      race_e outcome;
      race_e previous;
      int    seen[3];
      int    first_cancel;
      int    last_cancel;
      previous = RACE_WRITE_FIRST;
      seen = '{0, 0, 0};
      first_cancel = 0;
      last_cancel = 0;
      for (int offset = FIRST_OFFSET; offset <= LAST_OFFSET; offset++) begin
        trial(kind, bank, row, dst_bank, dst_row, offset, outcome);
        if (outcome < previous)
          fail($sformatf("scrub_race: outcome %0d at offset %0d follows outcome %0d",
                         outcome, offset, previous));
        if (outcome == RACE_CANCELLED && seen[RACE_CANCELLED] == 0) first_cancel = offset;
        if (outcome == RACE_CANCELLED) last_cancel = offset;
        seen[outcome]++;
        previous = outcome;
      end
      $display("scrub_race: %s of bank %0d row %0d: %0d offsets write first, %0d cancelled (%0d to %0d), %0d write-back first",
               kind.name(), bank, row, seen[0], seen[1], first_cancel, last_cancel, seen[2]);
      foreach (seen[k]) begin
        if (seen[k] == 0 && (kind != RACE_MOVE || k != RACE_CANCELLED))
          fail($sformatf("scrub_race: the %s sweep never produced outcome %0d", kind.name(), k));
      end
    endtask

    virtual task body();
      int        bank;
      int        row;
      int        dst_bank;
      int        dst_row;
      int        lpm_bank;
      int        lpm_row;
      bit [31:0] data;
      bit        logged[2];

      t = vrf3_tables();
      for (int i = 0; i < 4; i++)
        t.hosts.push_back(host_route(3, i % 2, tgen.random_addr(i % 2), 300 + i));
      env.load(t);
      env.hdr.gap_pct = 0;
      env.mon.stall_pct = 0;

      // an entry in a choice bank that is not the last word of its bank
      bank = -1;
      for (host = 0; host < t.hosts.size(); host++) begin
        em_find(env.builder, 1'b0, WORD_W'(t.hosts[host]), bank, row);
        if ((bank == BK_EM_H0 || bank == BK_EM_H1) && row + 1 < bank_rows(bank)) break;
      end
      if (host == t.hosts.size()) $fatal(1, "scrub_race: no host entry in a choice bank");
      destination(1'b0, bank, row, 1'b0, dst_bank, dst_row);
      if (dst_bank < 0) $fatal(1, "scrub_race: no free slot for the move");

      // a free trie node word
      lpm_bank = int'(BK_LPM_N1);
      lpm_row = bank_rows(lpm_bank) - 2;
      while (lpm_row > 0 && env.builder.stored(lpm_bank, lpm_row) != 0) lpm_row--;
      $display("scrub_race: entry bank %0d row %0d moves to bank %0d row %0d, free node bank %0d row %0d",
               bank, row, dst_bank, dst_row, lpm_bank, lpm_row);
      lookups(t.hosts[host], 8);

      sweep(RACE_MOVE, bank, row, dst_bank, dst_row);
      sweep(RACE_EM_WRITE, bank, row, -1, -1);
      sweep(RACE_NODE_WRITE, lpm_bank, lpm_row, -1, -1);
      lookups(t.hosts[host], 8);

      // both words in the error log as correctable
      logged = '{0, 0};
      for (int i = 0; i < 16; i++) begin
        env.reg_read(R_ECC_LOG_HEAD, data);
        if (!data[0]) break;
        if (!data[1] && int'(data[8:2]) == bank && int'(data[28:9]) == row) logged[0] = 1;
        if (!data[1] && int'(data[8:2]) == lpm_bank && int'(data[28:9]) == lpm_row) logged[1] = 1;
        env.reg_write(R_ECC_LOG_POP, 32'h1);
      end
      if (!logged[0] || !logged[1])
        fail($sformatf("scrub_race: log entries found for the entry %0d and the node %0d",
                       logged[0], logged[1]));
      env.reg_read(R_CMD_ERR, data);
      if (data[31:8] != 0) fail($sformatf("scrub_race: CMD_ERR reads %h", data));
    endtask
  endclass

  // ===========================================================================
  // Rule counter snapshot under an unbroken run of hits
  // ===========================================================================

  class bw_test_rule_snap extends bw_top_test;
    // Cycles from the RULE_SEL write response to ready, registers section 3.7
    localparam int SNAP_BOUND = 80;
    localparam int RULE_EARLY = 1001;
    localparam int RULE_EVERY = 2002;
    localparam int RULE_NEVER = 3003;

    bw_tables t;
    int       want[int];

    // one header, with its rule counted by the reference model
    function void send(int port, int dport);
      bw_hdr_item item;
      bw_expect   e;
      item = env.gen.make(plain(port, 1'b0, tgen.random_addr(1'b0), tgen.random_addr(1'b0), 17,
                                4000 + port, dport));
      env.offer_item(item);
      e = env.sb.model.predict(item, t);
      if (!e.result.rule_v) $fatal(1, "rule_snap: a header misses every rule");
      if (want.exists(int'(e.result.rule))) want[int'(e.result.rule)]++;
      else want[int'(e.result.rule)] = 1;
    endfunction

    // Snapshot of one rule. With wait_bound set, a single read is issued
    // SNAP_BOUND cycles after the write response, otherwise RULE_SEL is polled.
    task snapshot(int rule, bit wait_bound, output longint value, output int cycles);
      bit [31:0] data;
      bit [31:0] high;
      longint    start;
      env.reg_write(R_RULE_SEL, 32'(rule));
      start = longint'(env.vif.cycle);
      if (wait_bound) env.wait_cycles(SNAP_BOUND);
      env.reg_read(R_RULE_SEL, data);
      while (!wait_bound && !data[31] && longint'(env.vif.cycle) - start < 4 * SNAP_BOUND)
        env.reg_read(R_RULE_SEL, data);
      cycles = int'(longint'(env.vif.cycle) - start);
      if (!data[31])
        fail($sformatf("rule_snap: snapshot of rule %0d not ready after %0d cycles", rule, cycles));
      env.reg_read(R_RULE_CNT_LO, data);
      env.reg_read(R_RULE_CNT_HI, high);
      value = {high[15:0], data};
    endtask

    virtual task body();
      longint value;
      int     cycles;
      int     worst;
      int     rule;
      int     stalls;
      int     polled;
      bw_acl_rule_t r;

      // every port on ACL table 0: dport 53, anything, and a rule never hit
      t = vrf3_tables();
      ports_on_acl(t, 0);
      r = dport_rule(RULE_EARLY, ACT_PERMIT, 53, 53);
      t.acl[0].push_back(r);
      r.rule = RULE_W'(RULE_EVERY);
      r.dport = '0;
      t.acl[0].push_back(r);
      t.acl[0].push_back(dport_rule(RULE_NEVER, ACT_PERMIT, 9, 9));
      env.load(t);
      env.hdr.gap_pct = 0;
      env.mon.stall_pct = 0;

      // early hits, counted and drained
      for (int i = 0; i < 37; i++) send(i % 64, 53);
      env.drain_results();
      if (want[RULE_EARLY] != 37) $fatal(1, "rule_snap: the model counts %0d early hits", want[RULE_EARLY]);

      // Headers every cycle, each one hitting RULE_EVERY. Admission refusals
      // are counted to show that only maintenance slots interrupt the run.
      for (int i = 0; i < 9000; i++) send(i % 64, 80);
      env.wait_cycles(200);
      worst = 0;
      polled = 0;
      stalls = 0;
      fork
        begin
          while (env.hdr.queue.size() > 0) begin
            @(posedge env.vif.clk);
            if (env.vif.s_hdr_tvalid && !env.vif.s_hdr_tready) stalls++;
          end
        end
        begin
          for (int n = 0; n < 40; n++) begin
            rule = n % 4 == 3 ? RULE_NEVER : RULE_EARLY;
            // back to back requests: the second waits for the slot spacing
            if (n % 5 == 1) env.reg_write(R_RULE_SEL, 32'(RULE_NEVER));
            snapshot(rule, n % 2 == 1, value, cycles);
            if (env.hdr.queue.size() == 0)
              fail($sformatf("rule_snap: the header run ended before snapshot %0d", n));
            if (value != longint'(rule == RULE_EARLY ? want[RULE_EARLY] : 0))
              fail($sformatf("rule_snap: rule %0d snapshot %0d, reference %0d",
                             rule, value, rule == RULE_EARLY ? want[RULE_EARLY] : 0));
            if (n % 2 == 0) begin
              polled++;
              if (cycles > worst) worst = cycles;
            end
          end
        end
      join
      env.drain_results();
      $display("rule_snap: %0d polled snapshots, longest %0d cycles from the write response to a ready read (bound %0d plus the read)",
               polled, worst, SNAP_BOUND);
      $display("rule_snap: %0d cycles with a header refused during the run", stalls);

      // the counter of the rule hit every cycle, exact once traffic stops
      snapshot(RULE_EVERY, 1'b0, value, cycles);
      if (value != longint'(want[RULE_EVERY]))
        fail($sformatf("rule_snap: rule %0d snapshot %0d, reference %0d",
                       RULE_EVERY, value, want[RULE_EVERY]));
    endtask
  endclass

  // ===========================================================================
  // Capacity
  // ===========================================================================

  // next version of the tables, built by the builder without its EM part
  task automatic commit_placed(bw_env env, bw_tables full, output int epoch);
    bw_tables bare;
    bare = full.copy();
    bare.hosts.delete();
    bare.flows.delete();
    epoch = env.builder.build(bare);
    env.sb.versions[epoch] = full;
    if (env.builder.build_fail != 0) $fatal(1, "table builder failed on epoch %0d", epoch);
    env.builder.drain_probe();
    env.send_commands();
    env.commit_started = longint'(env.vif.cycle);
  endtask

  class bw_test_em_capacity extends bw_top_test;
    bw_tables    t;
    bw_em_placer placer[2];
    int          vrf_list[4];
    bit          loading;
    int          lookup_pct;

    // key pattern and host share of the new keys
    string           pattern;
    int              pattern_bits;
    int              host_pct;
    bit [WORD_W-1:0] group_base[2];
    int              group_bits[2][$];
    int              group_next[2];

    function new();
      vrf_list = '{3, 17, 100, 250};
      pattern = "random";
      pattern_bits = 8;
      host_pct = 50;
      group_next = '{-1, -1};
    endfunction

    function int port_of(int vrf);
      foreach (vrf_list[i]) if (vrf_list[i] == vrf) return i + 4 * env.rng.range(0, 15);
      return 0;
    endfunction

    function bw_route_t next_hop();
      bw_route_t route;
      route = '0;
      route.valid = 1'b1;
      route.id = NH_W'(env.rng.range(1, 65535));
      return route;
    endfunction

    function bit [15:0] any_port();
      bit [15:0] value;
      value = 16'(env.rng.range(1, 65535));
      if (value == 16'd4789) value = 16'd4790;
      return value;
    endfunction

    // ---------------------------------------------------------------------------
    // Patterned keys
    // ---------------------------------------------------------------------------

    // Keys of a group share every field except pattern_bits positions of the
    // span {dport, sport, src, dst} (host keys: dst only), counted from the
    // low bit of dst. An IPv4 address takes 32 positions, in bits 127:96.
    function int span_width(bit is_flow, bit ipv6);
      return is_flow ? 2 * (ipv6 ? 128 : 32) + 32 : (ipv6 ? 128 : 32);
    endfunction

    function bit [WORD_W-1:0] set_span_bit(bit is_flow, bit [WORD_W-1:0] word, int position,
                                           bit value);
      bw_em_host_t h;
      bw_em_flow_t f;
      int          addr_bits;
      int          low;
      if (!is_flow) begin
        h = bw_em_host_t'(word[$bits(bw_em_host_t)-1:0]);
        h.dst[(h.ipv6 ? 0 : 96)+position] = value;
        return WORD_W'(h);
      end
      f = bw_em_flow_t'(word[$bits(bw_em_flow_t)-1:0]);
      addr_bits = f.ipv6 ? 128 : 32;
      low = f.ipv6 ? 0 : 96;
      if (position < addr_bits) f.dst[low+position] = value;
      else if (position < 2 * addr_bits) f.src[low+position-addr_bits] = value;
      else if (position < 2 * addr_bits + 16) f.sport[position-2*addr_bits] = value;
      else f.dport[position-2*addr_bits-16] = value;
      return WORD_W'(f);
    endfunction

    // clustered: the low bits of one address or port, spread: positions at
    // an even pitch over the whole span from a random phase
    function void new_group(bit is_flow);
      bw_em_host_t h;
      bw_em_flow_t f;
      int          width;
      int          field_start;
      int          pitch;
      int          phase;
      if (is_flow) begin
        f = with_ports(random_flow());
        group_base[1] = WORD_W'(f);
        width = span_width(1'b1, f.ipv6);
      end else begin
        h = random_host();
        group_base[0] = WORD_W'(h);
        width = span_width(1'b0, h.ipv6);
      end

      group_bits[is_flow].delete();
      if (pattern == "clustered") begin
        field_start = 0;
        if (is_flow) begin
          case (env.rng.range(0, 3))
            0: field_start = 0;
            1: field_start = (width - 32) / 2;
            2: field_start = width - 32;
            default: field_start = width - 16;
          endcase
        end
        for (int i = 0; i < pattern_bits; i++) group_bits[is_flow].push_back(field_start + i);
      end else begin
        pitch = width / pattern_bits;
        phase = env.rng.range(0, pitch - 1);
        for (int i = 0; i < pattern_bits; i++) group_bits[is_flow].push_back(phase + i * pitch);
      end
      foreach (group_bits[is_flow][i])
        group_base[is_flow] = set_span_bit(is_flow, group_base[is_flow], group_bits[is_flow][i],
                                           1'b0);
      group_next[is_flow] = 0;
    endfunction

    // next member of the current group, a new group once it runs out
    function bit [WORD_W-1:0] pattern_key(bit is_flow, bit nv);
      bit [WORD_W-1:0] word;
      bw_em_flow_t     f;
      bit              usable;
      do begin
        if (group_next[is_flow] < 0 || group_next[is_flow] >= (1 << pattern_bits))
          new_group(is_flow);
        word = group_base[is_flow];
        foreach (group_bits[is_flow][i])
          word = set_span_bit(is_flow, word, group_bits[is_flow][i], group_next[is_flow][i]);
        group_next[is_flow]++;

        // port 0 and the VXLAN port are left out, as in the random keys
        usable = 1'b1;
        if (is_flow) begin
          f = bw_em_flow_t'(word[$bits(bw_em_flow_t)-1:0]);
          if (f.sport == 16'd0 || f.dport == 16'd0 || f.sport == 16'd4789 || f.dport == 16'd4789)
            usable = 1'b0;
        end
        word = live_key(is_flow, word, nv);
      end while (!usable || placer[is_flow].known(word));
      return word;
    endfunction

    // a key with a random next hop, live in version nv only
    function bit [WORD_W-1:0] live_key(bit is_flow, bit [WORD_W-1:0] word, bit nv);
      bw_em_host_t h;
      bw_em_flow_t f;
      if (is_flow) begin
        f = bw_em_flow_t'(word[$bits(bw_em_flow_t)-1:0]);
        f.route = next_hop();
        f.live = '0;
        f.live[nv] = 1'b1;
        return WORD_W'(f);
      end
      h = bw_em_host_t'(word[$bits(bw_em_host_t)-1:0]);
      h.route = next_hop();
      h.live = '0;
      h.live[nv] = 1'b1;
      return WORD_W'(h);
    endfunction

    // random VRF, family and addresses of a new key
    function bw_em_flow_t random_flow();
      bw_em_flow_t f;
      f = '0;
      f.vrf = VRF_W'(vrf_list[env.rng.range(0, 3)]);
      f.ipv6 = env.rng.chance(40);
      f.src = tgen.random_addr(f.ipv6);
      f.dst = tgen.random_addr(f.ipv6);
      return f;
    endfunction

    function bw_em_host_t random_host();
      bw_em_host_t h;
      h = '0;
      h.vrf = VRF_W'(vrf_list[env.rng.range(0, 3)]);
      h.ipv6 = env.rng.chance(40);
      h.dst = tgen.random_addr(h.ipv6);
      return h;
    endfunction

    function bw_em_flow_t with_ports(bw_em_flow_t f);
      f.sport = any_port();
      f.dport = any_port();
      f.proto = env.rng.chance(50) ? 8'd6 : 8'd17;
      return f;
    endfunction

    // a key that neither table holds yet, visible only in the next version
    function bit [WORD_W-1:0] new_key(bit is_flow, bit nv);
      bit [WORD_W-1:0] word;
      bw_em_host_t     h;
      bw_em_flow_t     f;
      int              id;
      if (pattern != "random") return pattern_key(is_flow, nv);
      do begin
        if (is_flow) begin
          f = random_flow();
          // some flows override a host route
          if (placer[0].entry_count() != 0 && env.rng.chance(20)) begin
            id = env.rng.range(0, placer[0].entry_count() - 1);
            h = bw_em_host_t'(placer[0].words[id][$bits(bw_em_host_t)-1:0]);
            f.vrf = h.vrf;
            f.ipv6 = h.ipv6;
            f.dst = h.dst;
          end
          word = WORD_W'(with_ports(f));
        end else begin
          word = WORD_W'(random_host());
        end
        word = live_key(is_flow, word, nv);
      end while (placer[is_flow].known(word));
      return word;
    endfunction

    // header for a stored key, a near miss or an absent key
    function bw_hdr_spec lookup(int id, bit is_flow, int kind);
      bw_em_host_t h;
      bw_em_flow_t f;
      bw_hdr_spec  s;
      if (is_flow) begin
        f = bw_em_flow_t'(placer[1].words[id][$bits(bw_em_flow_t)-1:0]);
        s = plain(port_of(int'(f.vrf)), f.ipv6, f.src, f.dst, int'(f.proto), int'(f.sport),
                  int'(f.dport));
        if (kind == 1) s.sport = f.sport == 16'hFFFF ? 16'd1 : f.sport + 16'd1;
        if (kind == 2) s.proto = f.proto == 8'd6 ? 8'd17 : 8'd6;
        return s;
      end
      h = bw_em_host_t'(placer[0].words[id][$bits(bw_em_host_t)-1:0]);
      s = plain(port_of(int'(h.vrf)), h.ipv6, tgen.random_addr(h.ipv6), h.dst,
                env.rng.chance(50) ? 6 : 17, int'(any_port()), int'(any_port()));
      if (kind == 1) s.dst[h.ipv6 ? 0 : 96] = ~h.dst[h.ipv6 ? 0 : 96];
      if (kind == 2) s.port = port_of(vrf_list[(int'(h.vrf) == vrf_list[0]) ? 1 : 0]);
      return s;
    endfunction

    function bw_hdr_spec random_lookup();
      int pick;
      int kind;
      bit is_flow;
      pick = env.rng.range(0, 99);
      is_flow = pick >= 45;
      kind = pick % 45 < 36 ? 0 : (pick % 2 == 0 ? 1 : 2);
      if (placer[is_flow].entry_count() == 0) is_flow = !is_flow;
      return lookup(env.rng.range(0, placer[is_flow].entry_count() - 1), is_flow, kind);
    endfunction

    task run_traffic();
      while (loading) begin
        if (env.hdr.queue.size() < 4 && env.rng.chance(lookup_pct) &&
            placer[0].entry_count() + placer[1].entry_count() != 0)
          env.offer(random_lookup());
        @(posedge env.vif.clk);
      end
    endtask

    function void sweep();
      for (int k = 0; k < 2; k++)
        for (int id = 0; id < placer[k].entry_count(); id++) env.offer(lookup(id, k, 0));
    endfunction

    function string load_text(int entries, int slots);
      return $sformatf("%0d entries, %0.1f percent of %0d slots", entries,
                       100.0 * entries / slots, slots);
    endfunction

    // buckets that the stored keys of a table can use in each choice
    function void show_reach(int k);
      bit used[2][int];
      foreach (placer[k].bucket0[i]) used[0][placer[k].bucket0[i]] = 1'b1;
      foreach (placer[k].bucket1[i]) used[1][placer[k].bucket1[i]] = 1'b1;
      $display("em_capacity: %s keys reach %0d of %0d choice-0 and %0d of %0d choice-1 buckets, %0d slots with the stash",
               k == 1 ? "flow" : "host", used[0].num(), placer[k].buckets, used[1].num(),
               placer[k].buckets, EM_WAYS * (used[0].num() + used[1].num()) + placer[k].rows[2]);
    endfunction

    // maintenance reads of stored entries and empty slots, against the placer image
    task check_image(int count);
      bit [127:0]      head;
      bit [127:0]      data[$];
      bit              ok;
      bit [WORD_W-1:0] want;
      bit [WORD_W-1:0] got;
      int              place;
      int              row;
      int              k;
      for (int i = 0; i < count; i++) begin
        k = i % 2;
        place = env.rng.range(0, 2);
        row = env.rng.range(0, placer[k].rows[place] - 1);
        if (i % 4 < 2 && placer[k].entry_count() != 0) begin
          int id;
          id = env.rng.range(0, placer[k].entry_count() - 1);
          place = placer[k].at_place[id];
          row = placer[k].at_row[id];
        end
        env.builder.read(placer[k].banks[place], row);
        env.send_commands();
        env.read_back(placer[k].banks[place], row, head, data, ok);
        want = placer[k].slot_word(place, row);
        got = bw_env::record_word(placer[k].banks[place], data);
        if (!ok || got != want || head[126:125] != 0)
          fail($sformatf("em_capacity: read-back bank %0d row %0d (flags %b)\n  expected %h\n  observed %h",
                         placer[k].banks[place], row, head[126:125], want, got));
      end
    endtask

    virtual task body();
      int          rated;
      int          batch;
      int          epoch;
      bit          nv;
      int          last[2][$];
      int          id;
      bit          failed;
      bit          rated_done;
      bit          stop_at_rated;
      int          entries;
      int          slots;
      int          round;
      int          fail_table;
      bit [WORD_W-1:0] word;
      bw_em_host_t h;
      bw_em_flow_t f;
      bit [31:0]   data;
      bit [1:0]    resp;
      longint      start_cycle;
      int          offered;

      check_em_hash();
      rated = int'(BW_CFG_BUILD.em_entries);
      if (!$value$plusargs("batch=%d", batch)) batch = rated / 16;
      if (!$value$plusargs("lookup_pct=%d", lookup_pct)) lookup_pct = 20;
      stop_at_rated = $test$plusargs("stop_at_rated");
      void'($value$plusargs("key_pattern=%s", pattern));
      void'($value$plusargs("pattern_bits=%d", pattern_bits));
      void'($value$plusargs("host_pct=%d", host_pct));
      if (pattern != "random" && pattern != "clustered" && pattern != "spread")
        $fatal(1, "em_capacity: unknown key pattern %s", pattern);
      if (pattern_bits < 1 || pattern_bits > 16)
        $fatal(1, "em_capacity: pattern_bits %0d outside 1 to 16", pattern_bits);
      if (host_pct < 0 || host_pct > 100)
        $fatal(1, "em_capacity: host_pct %0d outside 0 to 100", host_pct);

      // profiles and VRF defaults, no ACL
      t = new();
      for (int p = 0; p < 64; p++) begin
        t.profile[p].vrf = VRF_W'(vrf_list[p % 4]);
        t.profile[p].def_action = ACT_PERMIT;
      end
      foreach (vrf_list[i]) begin
        t.vrf_word[vrf_list[i]].v4_default.valid = 1'b1;
        t.vrf_word[vrf_list[i]].v4_default.id = NH_W'(40 + i);
        t.vrf_word[vrf_list[i]].v6_default.valid = 1'b1;
        t.vrf_word[vrf_list[i]].v6_default.id = NH_W'(60 + i);
      end
      env.load(t.copy());
      placer[0] = new(env.builder, env.rng, 1'b0);
      placer[1] = new(env.builder, env.rng, 1'b1);
      slots = placer[0].slots() + placer[1].slots();
      $display("em_capacity: rated %0d entries, host table %0d slots, flow table %0d slots, batch %0d",
               rated, placer[0].slots(), placer[1].slots(), batch);
      $display("em_capacity: %s keys%s, %0d percent host", pattern,
               pattern == "random" ? "" : $sformatf(" in groups of %0d bits", pattern_bits),
               host_pct);

      env.hdr.gap_pct = 0;
      env.mon.stall_pct = 5;
      loading = 1;
      start_cycle = longint'(env.vif.cycle);
      fork
        run_traffic();
      join_none

      // rounds: promote the last batch to both versions, place a new batch
      // in the next version only, then commit and wait for the drain
      failed = 0;
      rated_done = 0;
      round = 0;
      fail_table = -1;
      offered = 0;
      while (!failed && !(stop_at_rated && rated_done)) begin
        nv = ~env.builder.epoch[0];
        for (int k = 0; k < 2; k++) begin
          foreach (last[k][i]) placer[k].set_live(last[k][i], 2'b11);
          last[k].delete();
        end
        for (int n = 0; n < batch; n++) begin
          int k;
          k = (offered * host_pct) % 100 < host_pct ? 0 : 1;
          offered++;
          word = new_key(k, nv);
          id = placer[k].insert(word);
          if (id < 0) begin
            failed = 1;
            fail_table = k;
            break;
          end
          last[k].push_back(id);
          if (k == 1) t.flows.push_back(bw_em_flow_t'(word[$bits(bw_em_flow_t)-1:0]));
          else t.hosts.push_back(bw_em_host_t'(word[$bits(bw_em_host_t)-1:0]));
        end
        commit_placed(env, t.copy(), epoch);
        env.commit_finish(epoch);
        round++;
        entries = placer[0].entry_count() + placer[1].entry_count();
        $display("em_capacity: round %0d epoch %0d cycle %0d: %s, moves %0d, stash %0d+%0d",
                 round, epoch, env.vif.cycle, load_text(entries, slots),
                 placer[0].moves + placer[1].moves, placer[0].in_stash, placer[1].in_stash);
        if (!rated_done && entries >= rated) begin
          rated_done = 1;
          $display("em_capacity: rated load reached at cycle %0d: %s; every key looked up",
                   env.vif.cycle, load_text(entries, slots));
          for (int k = 0; k < 2; k++)
            $display("em_capacity: rated load, %s table %s, %0d in the stash",
                     k == 1 ? "flow" : "host",
                     load_text(placer[k].entry_count(), placer[k].slots()), placer[k].in_stash);
          sweep();
        end
      end

      entries = placer[0].entry_count() + placer[1].entry_count();
      if (failed) begin
        $display("em_capacity: first failed insertion (%s table) at %s",
                 fail_table == 1 ? "flow" : "host", load_text(entries, slots));
        for (int k = 0; k < 2; k++)
          $display("em_capacity: %s table %s, %0d in the stash, %0d moves (%0d MOVE commands, %0d write pairs), longest path %0d",
                   k == 1 ? "flow" : "host",
                   load_text(placer[k].entry_count(), placer[k].slots()), placer[k].in_stash,
                   placer[k].moves, placer[k].move_cmds, placer[k].move_pairs,
                   placer[k].longest_path);
        for (int k = 0; k < 2; k++) show_reach(k);
        if (placer[fail_table].last_capped)
          $display("em_capacity: the search for the failed key stopped at its limit of %0d slots",
                   placer[fail_table].bfs_limit);
        else
          $display("em_capacity: the search for the failed key closed over %0d full slots, whose keys have both buckets among them",
                   placer[fail_table].last_search);
        if (entries < rated)
          fail($sformatf("em_capacity: placement failed below the rated %0d entries", rated));
      end
      $display("em_capacity: %0d writes, %0d lookups checked so far, %0d cycles",
               placer[0].writes + placer[1].writes, env.sb.checked,
               longint'(env.vif.cycle) - start_cycle);

      // last lookups at the final load, then the image
      env.wait_cycles(2000);
      loading = 0;
      for (int i = 0; i < 2000; i++) env.offer(random_lookup());
      env.drain_results(400000);
      check_image(64);
      env.axil.read(R_CMD_ERR, data, resp);
      if (resp != 2'b00 || data[31:8] != 0)
        fail($sformatf("em_capacity: CMD_ERR reads %h (response %0d)", data, resp));
      $display("em_capacity: %0d cycles in all", longint'(env.vif.cycle) - start_cycle);
    endtask
  endclass

  class bw_test_lpm_full extends bw_top_test;
    bw_tables t;
    bw_tables pool;
    int       vrf_list[16];
    bit       running;
    int       lookup_pct;

    function new();
      foreach (vrf_list[i]) vrf_list[i] = 16 * i + 5;
    endfunction

    function int port_of(int vrf);
      foreach (vrf_list[i]) if (vrf_list[i] == vrf) return i + 16 * env.rng.range(0, 3);
      return 0;
    endfunction

    // length mix of the sizing table in the LPM section
    function int mixed_len(bit ipv6);
      int pick;
      pick = env.rng.range(0, 99);
      if (!ipv6) begin
        if (pick < 60) return 24;
        if (pick < 85) return env.rng.range(17, 23);
        if (pick < 95) return env.rng.range(9, 16);
        return env.rng.range(25, 31);
      end
      if (pick < 50) return 48;
      if (pick < 75) return env.rng.range(32, 47);
      if (pick < 90) return env.rng.range(49, 64);
      return env.rng.range(65, 127);
    endfunction

    function bw_prefix_t random_prefix(bit ipv6, int vrf);
      bw_prefix_t p;
      p.vrf = VRF_W'(vrf);
      p.ipv6 = ipv6;
      p.len = mixed_len(ipv6);
      p.value = prefix_bits(tgen.random_addr(ipv6), p.len);
      p.route = '0;
      p.route.valid = !env.rng.chance(2);
      p.route.id = NH_W'(env.rng.range(1, 65535));
      return p;
    endfunction

    static function string name_of(bw_prefix_t p);
      return $sformatf("%0d %0d %0d %h", p.vrf, p.ipv6, p.len, p.value);
    endfunction

    function bw_hdr_spec lookup();
      bw_prefix_t p;
      bw_hdr_spec s;
      bit         ipv6;
      int         vrf;
      if (env.rng.chance(80)) begin
        p = pool.prefixes[env.rng.range(0, pool.prefixes.size() - 1)];
        s = plain(port_of(int'(p.vrf)), p.ipv6, tgen.random_addr(p.ipv6),
                  tgen.addr_in(p.value, p.len, p.ipv6), 17, env.rng.range(1024, 65535), 53);
        return s;
      end
      ipv6 = env.rng.chance(20);
      vrf = vrf_list[env.rng.range(0, 15)];
      return plain(port_of(vrf), ipv6, tgen.random_addr(ipv6), tgen.random_addr(ipv6), 6,
                   env.rng.range(1024, 65535), 80);
    endfunction

    task run_traffic();
      while (running) begin
        if (env.hdr.queue.size() < 4 && env.rng.chance(lookup_pct)) env.offer(lookup());
        @(posedge env.vif.clk);
      end
    endtask

    function void report_rows(string when);
      string text;
      int    count;
      int    arrays[$];
      text = "";

      // Level 0 counts its written rows. A node array counts the rows its
      // stage has allocated, which both words of a node share.
      arrays = trie_arrays();
      arrays.push_back(BK_LPM_RES);
      foreach (arrays[i]) begin
        int b;
        int level;
        int alloc_bank;
        b = arrays[i];
        level = trie_level(b);
        count = 0;
        if (b == BK_LPM_L0 || b == BK_LPM_L0P) begin
          foreach (env.builder.shadow[k])
            if (int'(k >> 32) == b && env.builder.shadow[k] != 0) count++;
        end else begin
          alloc_bank = b == BK_LPM_RES ? b : trie_alloc_bank(level, trie_family(b) == 1);
          foreach (env.builder.used[alloc_bank][r]) if (env.builder.used[alloc_bank][r]) count++;
        end
        text = {text, $sformatf(" %0d:%0d/%0d", b, count, bank_rows(b))};
      end
      $display("lpm_full: rows in use %s (bank:used/rows)%s", when, text);
    endfunction

    virtual task body();
      bit         seen[string];
      bw_prefix_t p;
      bw_tables   next;
      int         epoch;
      int         target[2];
      int         changes;
      int         changed;
      int         index;
      int         count;
      int         kinds[3];
      longint     start_cycle;
      longint     load_cycles;

      if (!$value$plusargs("lookups=%d", count)) count = 2000;
      if (!$value$plusargs("lookup_pct=%d", lookup_pct)) lookup_pct = 1;
      target[0] = 32768;
      target[1] = 8192;

      // version one: every VRF carries its share of both families
      t = new();
      for (int port = 0; port < 64; port++) begin
        t.profile[port].vrf = VRF_W'(vrf_list[port % 16]);
        t.profile[port].def_action = ACT_PERMIT;
      end
      for (int i = 0; i < 16; i += 2) begin
        t.vrf_word[vrf_list[i]].v4_default.valid = 1'b1;
        t.vrf_word[vrf_list[i]].v4_default.id = NH_W'(900 + i);
      end
      for (int f = 0; f < 2; f++) begin
        for (int n = 0; n < target[f]; n++) begin
          do p = random_prefix(f, vrf_list[env.rng.range(0, 15)]);
          while (seen.exists(name_of(p)));
          seen[name_of(p)] = 1;
          t.prefixes.push_back(p);
        end
      end
      start_cycle = longint'(env.vif.cycle);
      env.load(t);
      load_cycles = longint'(env.vif.cycle) - start_cycle;
      $display("lpm_full: %0d IPv4 and %0d IPv6 prefixes loaded in %0d cycles, %0d table writes",
               target[0], target[1], load_cycles, env.builder.total_writes);
      report_rows("after version one");
      pool = t;
      traffic.t = t;
      env.hdr.gap_pct = 10;
      env.mon.stall_pct = 10;
      for (int i = 0; i < count; i++) env.offer(lookup());
      env.drain_results(400000);
      $display("lpm_full: %0d lookups checked on version one", env.sb.checked);

      // version two: about 4 percent of the prefixes change, in two VRFs so that
      // the copy-on-write tries of the others are kept
      next = t.copy();
      changes = (target[0] + target[1]) * 4 / 100;
      changed = 0;
      kinds = '{0, 0, 0};
      while (changed < changes) begin
        int vrf;
        vrf = vrf_list[env.rng.range(0, 1)];
        case (env.rng.range(0, 3))
          0, 1: begin
            index = env.rng.range(0, next.prefixes.size() - 1);
            if (int'(next.prefixes[index].vrf) != vrf) continue;
            next.prefixes[index].route.id = next.prefixes[index].route.id ^ 16'h5A5A;
            next.prefixes[index].route.valid = 1'b1;
            kinds[0]++;
          end
          2: begin
            index = env.rng.range(0, next.prefixes.size() - 1);
            if (int'(next.prefixes[index].vrf) != vrf) continue;
            next.prefixes.delete(index);
            kinds[1]++;
          end
          default: begin
            do p = random_prefix(env.rng.chance(20), vrf);
            while (seen.exists(name_of(p)));
            seen[name_of(p)] = 1;
            next.prefixes.push_back(p);
            kinds[2]++;
          end
        endcase
        changed++;
      end
      $display("lpm_full: version two changes %0d prefixes (%0d routes, %0d deleted, %0d added)",
               changed, kinds[0], kinds[1], kinds[2]);

      // pool of lookups over both versions, under traffic during the load
      pool = next.copy();
      foreach (t.prefixes[i]) if (env.rng.chance(10)) pool.prefixes.push_back(t.prefixes[i]);
      running = 1;
      fork
        run_traffic();
      join_none
      start_cycle = longint'(env.vif.cycle);
      env.commit_start(next, epoch);
      env.commit_finish(epoch);
      $display("lpm_full: version two committed and drained in %0d cycles, %0d table writes",
               longint'(env.vif.cycle) - start_cycle, env.builder.writes);
      report_rows("with both versions");
      running = 0;
      traffic.t = next;
      for (int i = 0; i < count; i++) env.offer(lookup());
      env.drain_results(400000);
      $display("lpm_full: %0d lookups checked in all, epochs seen %p", env.sb.checked,
               env.sb.epoch_seen);
      if (env.sb.epoch_seen.size() < 2)
        fail($sformatf("lpm_full: results spanned only %0d epochs", env.sb.epoch_seen.size()));
    endtask
  endclass

  // ===========================================================================
  // Exception codes on outer-key and inner-key profiles
  // ===========================================================================

  class bw_test_exc_profiles extends bw_top_test;
    localparam int OUTER_L3 = 14;
    localparam int OUTER_L4 = OUTER_L3 + 20;
    localparam int INNER_L2 = OUTER_L4 + 8 + 8;
    localparam int INNER_L3 = INNER_L2 + 14;

    bw_tables t;

    // header whose shape lets the fault apply
    function bw_hdr_spec shaped(int port, bw_fault_e fault);
      bw_hdr_spec s;
      bit         ipv6;
      ipv6 = fault == F_IPV6_LEN || fault == F_EXT_LEN || fault == F_EXT_CHAIN;
      s = plain(port, ipv6, tgen.random_addr(ipv6), tgen.random_addr(ipv6),
                fault == F_UDP_LEN ? 17 : 6, env.rng.range(1024, 65535), 80);
      if (fault == F_EXT_CHAIN) begin
        repeat (5) begin
          s.ext.push_back(60);
          s.ext_len.push_back(0);
        end
      end
      if (fault == F_EXT_LEN) begin
        s.ext.push_back(60);
        s.ext_len.push_back(0);
      end
      if (fault != F_EXT_LEN && fault != F_EXT_CHAIN) s.fault = fault;
      return s;
    endfunction

    // VXLAN over IPv4 carrying the inner header
    function bw_hdr_spec tunnel(int port, bw_hdr_spec inner);
      bw_hdr_spec s;
      s = plain(port, 1'b0, tgen.random_addr(1'b0), tgen.random_addr(1'b0), 17,
                env.rng.range(1024, 65535), 4789);
      s.payload = 0;
      s.vxlan = 1'b1;
      s.vni = 24'(env.rng.range(1, 4000));
      inner.port = port;
      s.inner = inner;
      return s;
    endfunction

    // The generator keeps extension lengths consistent, so the length byte
    // of the first extension header is raised here and the header re-parsed.
    function void send(bw_hdr_spec s, int ext_length_byte);
      bw_hdr_item item;
      item = env.gen.make(s);
      if (ext_length_byte >= 0) begin
        item.beat.data[8*ext_length_byte+:8] = 8'd200;
        item.parse = bw_ref_parser::parse(item.beat);
      end
      env.offer_item(item);
    endfunction

    virtual task body();
      bw_fault_e  outer_faults[$];
      bw_fault_e  inner_faults[$];
      bw_hdr_spec s;
      int         port;
      int         row;

      t = small_tables();
      inner_key_on_odd_ports(t);
      load_traffic(t);
      env.mon.stall_pct = 10;

      // outer header faults, on even (outer-key) and odd (inner-key) ports
      outer_faults = '{F_MAC, F_KEEP, F_IHL, F_IPV4_LEN, F_IPV6_LEN, F_UDP_LEN, F_TCP_DOFF,
                       F_EXT_LEN, F_EXT_CHAIN, F_ETYPE, F_IP_VER, F_TRUNC};
      foreach (outer_faults[f]) begin
        for (int i = 0; i < 12; i++) begin
          port = 2 * env.rng.range(0, 31) + i % 2;
          send(shaped(port, outer_faults[f]), outer_faults[f] == F_EXT_LEN ? 14 + 40 + 1 : -1);
        end
      end
      env.drain_results();

      // inner header faults, behind VXLAN on inner-key ports
      inner_faults = '{F_IHL, F_IPV4_LEN, F_IPV6_LEN, F_UDP_LEN, F_TCP_DOFF, F_EXT_LEN,
                       F_EXT_CHAIN, F_ETYPE, F_IP_VER, F_TRUNC};
      foreach (inner_faults[f]) begin
        for (int i = 0; i < 8; i++) begin
          port = 2 * env.rng.range(0, 31) + 1;
          s = tunnel(port, shaped(port, inner_faults[f]));
          if (inner_faults[f] == F_TRUNC) begin
            // the frame ends inside the inner TCP header, so the outer IPv4
            // length check fires first
            s.inner.fault = F_NONE;
            send_cut(s, 14 + 20 + 8 + 8 + 14 + 20 + env.rng.range(1, 12));
          end else begin
            send(s, inner_faults[f] == F_EXT_LEN ? 14 + 20 + 8 + 8 + 14 + 40 + 1 : -1);
          end
        end
      end
      env.drain_results();

      // inner headers cut off with the outer lengths consistent
      for (int i = 0; i < 30; i++) begin
        port = 2 * env.rng.range(0, 31) + 1;
        send_inner_trunc(port, i % 3);
      end
      env.drain_results();

      // uncorrectable profile word of one port of each kind
      for (int kind = 0; kind < 2; kind++) begin
        port = 40 + kind;
        row = int'({env.builder.epoch[0], 6'(port)});
        env.flip(BK_PROFILE, row, 2);
        for (int i = 0; i < 10; i++) env.offer(traffic.next(port));
        env.drain_results();
      end
    endtask

    // header cut to the given length, with tkeep and pkt_len agreeing
    function void send_cut(bw_hdr_spec s, int length);
      bw_hdr_item item;
      item = env.gen.make(s);
      item.beat.user.pkt_len = PKT_LEN_W'(length);
      for (int i = 0; i < 128; i++) item.beat.keep[i] = i < length;
      item.present = length;
      item.parse = bw_ref_parser::parse(item.beat);
      env.offer_item(item);
    endfunction

    // Inner TRUNC shapes. The inner IPv4 datagram ends at its own header
    // (shape 0) or inside the TCP header (shape 1), or the outer UDP and IPv4
    // lengths and the frame end inside the inner Ethernet or IPv4 header
    // (shape 2). The reference parser gives the expected result.
    function void send_inner_trunc(int port, int shape);
      bw_hdr_spec s;
      bw_hdr_spec inner;
      bw_hdr_item item;
      int         total;
      int         cut;

      inner = shaped(port, F_NONE);
      if (shape == 0) inner.fault = F_PAD_L4;
      s = tunnel(port, inner);
      item = env.gen.make(s);

      // inner IPv4 total length
      if (shape == 1) begin
        total = 20 + env.rng.range(1, 19);
        item.beat.data[8*(INNER_L3+2)+:8] = 8'(total >> 8);
        item.beat.data[8*(INNER_L3+3)+:8] = 8'(total);
      end

      // outer IPv4 total length, UDP length and frame end
      if (shape == 2) begin
        cut = env.rng.range(1, 14 + 19);
        total = INNER_L2 + cut - OUTER_L3;
        item.beat.data[8*(OUTER_L3+2)+:8] = 8'(total >> 8);
        item.beat.data[8*(OUTER_L3+3)+:8] = 8'(total);
        item.beat.data[8*(OUTER_L4+4)+:8] = 8'((total - 20) >> 8);
        item.beat.data[8*(OUTER_L4+5)+:8] = 8'(total - 20);
        item.beat.user.pkt_len = PKT_LEN_W'(INNER_L2 + cut);
        for (int i = 0; i < 128; i++) item.beat.keep[i] = i < INNER_L2 + cut;
        item.present = INNER_L2 + cut;
      end

      item.parse = bw_ref_parser::parse(item.beat);
      if (item.parse.outer_exc != EXC_NONE || item.parse.inner_exc != EXC_TRUNC)
        fail($sformatf("exc_profiles: inner TRUNC shape %0d parses as outer %0d inner %0d",
                       shape, item.parse.outer_exc, item.parse.inner_exc));
      env.offer_item(item);
    endfunction
  endclass

  // ===========================================================================
  // Bit flips in every bank kind
  // ===========================================================================

  class bw_test_ecc_all extends bw_top_test;
    localparam int HASH_TABLE = 15;
    localparam int HASH_PORT = 40;

    bw_tables    t;
    bw_hdr_item  pool[$];
    longint      pool_words[int][$];
    bw_acl_chain hash_chain;
    bit          version;
    int          chain_port;
    bit [127:0]  chain_dst[2];

    // -------------------------------------------------------------------------
    // Tables with a hash node on every ACL level
    // -------------------------------------------------------------------------

    virtual function void make_tables();
      t = tgen.make(150, 100, 60, 40, 24);
      hash_chain = new(env.rng);
      hash_chain.make(t, tgen, HASH_TABLE, HASH_PORT);

      // a path through every trie level of both families
      chain_port = 3;
      t.profile[chain_port].inner_key = 1'b0;
      for (int f = 0; f < 2; f++) begin
        chain_dst[f] = tgen.random_addr(1'(f));
        deep_chain(t, int'(t.profile[chain_port].vrf), 1'(f), chain_dst[f]);
      end
    endfunction

    // Loaded as one version. The hash nodes must be there, one on every
    // level, or the descriptor banks would go unread.
    task load_tables();
      longint keys[$];
      int     levels[$];
      env.load(t);
      version = env.builder.epoch[0];
      hash_parents(env.builder, version, HASH_TABLE, keys, levels);
      $display("ecc_all: epoch %0d, hash nodes of table %0d on levels %p", env.builder.epoch,
               HASH_TABLE, levels);
      for (int level = 0; level < ACL_LEVELS; level++)
        if (levels.find_first_index(x) with (x == level).size() == 0)
          fail($sformatf("the graph of table %0d has no hash node on level %0d", HASH_TABLE, level));
    endtask

    // -------------------------------------------------------------------------
    // Header pool with the words each header reads
    // -------------------------------------------------------------------------

    function void add_pool(bw_hdr_spec spec);
      bw_hdr_item  item;
      bw_expect    e;
      bw_ecc_read  list[$];
      bw_ecc_view  clean;
      bit          unknown;
      bit          upstream;
      int          index;
      longint      words[$];
      item = env.gen.make(spec);
      clean = new();
      e = env.sb.model.predict(item, t);
      bw_ecc_paths::reads(env.builder, version, t, e, clean, list, unknown, upstream);
      index = pool.size();
      pool.push_back(item);
      foreach (list[i])
        foreach (list[i].addrs[j]) words.push_back(bw_builder::key(list[i].bank, list[i].addrs[j]));
      pool_words[index] = words;
    endfunction

    function void make_pool(int count);
      bw_hdr_spec s;
      for (int i = 0; i < count; i++) add_pool(traffic.next());
      for (int i = 0; i < 8; i++) begin
        s = plain(chain_port, 1'(i % 2), tgen.random_addr(1'(i % 2)), chain_dst[i%2], 17,
                  env.rng.range(1, 65535), env.rng.range(1, 65535));
        add_pool(s);
      end
      for (int i = 0; i < count / 8; i++) add_pool(hash_chain.any_header());
      for (int i = 0; i < ACL_LEVELS; i++) add_pool(hash_chain.header(ACL_LEVELS, 0));
    endfunction

    function void offer_pool(int index);
      env.offer_copy(pool[index]);
    endfunction

    // Every offered header has its result checked, and its error events have
    // reached the counters.
    task quiesce();
      int waited;
      waited = 0;
      while (env.sb.checked < env.serial || env.hdr.queue.size() != 0) begin
        @(posedge env.vif.clk);
        waited++;
        if (waited > 400000) $fatal(1, "%0d results still missing", env.serial - env.sb.checked);
      end
      env.wait_cycles(20);
    endtask

    task read_one(int index);
      offer_pool(index);
      quiesce();
    endtask

    // a damaged word in place before the next header reads it
    task damage(int bank, int addr, int positions[$]);
      env.flip_word(bank, addr, positions);
      env.wait_cycles(10);
    endtask

    // the records of headers that named an uncorrectable word
    function void clear_named();
      env.sb.ecc_named.delete();
      env.sb.ecc_dbe_cycles.delete();
      env.sb.ecc_dbe_stages.delete();
      env.sb.ecc_dbe_read.delete();
    endfunction

    // records and log position at the start of a segment
    function void watch_start(output int log_first, output longint recent[$]);
      env.sb.ecc_either = 0;
      clear_named();
      env.sb.ecc_watch = 1;
      log_first = env.log_seen.size();
      recent = env.log_recent;
    endfunction

    // pool headers that read a word of one of the kinds
    function void readers(int kinds[$], output int found[$]);
      int match[$];
      found.delete();
      foreach (pool[i]) begin
        foreach (pool_words[i][j]) begin
          match = kinds.find_first_index(x) with (x == bw_env::bank_kind(int'(pool_words[i][j] >> 32)));
          if (match.size() != 0) begin
            found.push_back(i);
            break;
          end
        end
      end
    endfunction

    function longint word_of(int index, int kinds[$]);
      longint words[$];
      int     match[$];
      foreach (pool_words[index][j]) begin
        match = kinds.find_first_index(x) with (x == bw_env::bank_kind(int'(pool_words[index][j] >> 32)));
        if (match.size() != 0) words.push_back(pool_words[index][j]);
      end
      return words[env.rng.range(0, words.size() - 1)];
    endfunction

    // -------------------------------------------------------------------------
    // Checks after a step
    // -------------------------------------------------------------------------

    task settle(string label, output int entries);
      bit sbe_min;
      bit sbe_max;
      bit dbe_min;
      bit dbe_max;
      bit overflow;
      sbe_min = 0;
      sbe_max = 0;
      dbe_min = 0;
      dbe_max = 0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (env.sb.ecc_sbe_min[b] != 0) sbe_min = 1;
        if (env.sb.ecc_sbe_max[b] != 0 || env.sb.ecc_open[b]) sbe_max = 1;
        if (env.sb.ecc_dbe_min[b] != 0) dbe_min = 1;
        if (env.sb.ecc_dbe_max[b] != 0 || env.sb.ecc_open[b]) dbe_max = 1;
      end
      env.ecc_check_counts(label);
      env.ecc_drain_log(label, entries, overflow);
      env.ecc_check_irq(label, sbe_min, sbe_max, dbe_min, dbe_max);
    endtask

    function void expect_seen(string label, int bank, bit dbe);
      if ((dbe ? env.sb.ecc_dbe_min[bank] : env.sb.ecc_sbe_min[bank]) == 0)
        fail($sformatf("%s: the model has no %s read of bank %0d",
                       label, dbe ? "dbe" : "sbe", bank));
    endfunction

    task expect_log(string label, int entries, int want, longint key);
      if (entries != want || (want != 0 && env.log_seen[$] != key))
        fail($sformatf("%s: %0d log entries, expected %0d naming bank %0d address %0d",
                       label, entries, want, int'(key >> 32), int'(key & 32'hFFFF_FFFF)));
    endtask

    // one pool header on a damaged word of the bank, then the checks
    task read_step(string label, int index, int bank, bit dbe, output int entries);
      read_one(index);
      expect_seen(label, bank, dbe);
      settle(label, entries);
    endtask

    // A random pool header that reads a word of the kind, and that word
    function bit pick_reader(int kind, string label, output int index, output longint key);
      int kinds[$];
      int found[$];
      kinds = '{kind};
      readers(kinds, found);
      if (found.size() == 0) begin
        fail($sformatf("%s: no header of the pool reads such a word", label));
        return 1'b0;
      end
      index = found[env.rng.range(0, found.size() - 1)];
      key = word_of(index, kinds);
      return 1'b1;
    endfunction

    // -------------------------------------------------------------------------
    // Directed: one header on one damaged word of each kind
    // -------------------------------------------------------------------------

    task directed(int kind);
      int     index;
      longint key;
      string  label;
      label = {"directed ", ecc_kind_name(kind)};
      if (!pick_reader(kind, label, index, key)) return;
      directed_word(label, index, key);
    endtask

    // The same on a word of every walk and prefix array of the trie, those
    // of both families in stages 1 to 3
    task directed_trie();
      longint words[$];
      int     found[$];
      int     arrays[$];
      arrays = trie_arrays();
      foreach (arrays[n]) begin
        int bank;
        bank = arrays[n];
        begin
          found.delete();
          foreach (pool_words[i])
            foreach (pool_words[i][j])
              if (int'(pool_words[i][j] >> 32) == bank) begin
                found.push_back(i);
                words.push_back(pool_words[i][j]);
              end
          if (found.size() == 0) begin
            fail($sformatf("directed trie: no header of the pool reads bank %0d", bank));
            continue;
          end
          begin
            int pick;
            pick = env.rng.range(0, found.size() - 1);
            directed_word($sformatf("directed trie bank %0d", bank), found[pick], words[pick]);
          end
          words.delete();
        end
      end
    endtask

    // The descriptor word of the hash node of every ACL level
    task directed_acl_desc();
      longint words[$];
      int     found[$];
      int     bank;
      int     pick;
      for (int level = 0; level < ACL_LEVELS; level++) begin
        bank = int'(bk_acl_desc(level));
        found.delete();
        words.delete();
        foreach (pool_words[i])
          foreach (pool_words[i][j])
            if (int'(pool_words[i][j] >> 32) == bank) begin
              found.push_back(i);
              words.push_back(pool_words[i][j]);
            end
        if (found.size() == 0) begin
          fail($sformatf("directed descriptors: no header of the pool reads bank %0d", bank));
          continue;
        end
        pick = env.rng.range(0, found.size() - 1);
        directed_word($sformatf("directed descriptor bank %0d", bank), found[pick], words[pick]);
      end
    endtask

    task directed_word(string label, int index, longint key);
      int    bank;
      int    addr;
      int    first;
      int    second;
      int    entries;
      string step;

      bank = int'(key >> 32);
      addr = int'(key & 32'hFFFF_FFFF);
      first = env.rng.range(0, bw_env::code_width(bank) - 1);
      second = (first + env.rng.range(1, bw_env::code_width(bank) - 1)) % bw_env::code_width(bank);
      $display("ecc_all: %s: bank %0d address %0d bits %0d and %0d, header %0d", label, bank,
               addr, first, second, index);

      // corrected, logged once
      damage(bank, addr, '{first});
      step = {label, " single"};
      read_step(step, index, bank, 0, entries);
      expect_log(step, entries, 1, key);

      // counted, not logged again
      step = {label, " single again"};
      read_step(step, index, bank, 0, entries);
      expect_log(step, entries, 0, key);

      // uncorrectable at the same word, punted and logged again as uncorrectable
      damage(bank, addr, '{second});
      step = {label, " double"};
      read_step(step, index, bank, 1, entries);
      expect_log(step, entries, 1, key);
      if (entries != 0 && !env.log_seen_dbe[$])
        fail($sformatf("%s double: the entry is not marked uncorrectable", label));
      env.unflip_all();
    endtask

    // -------------------------------------------------------------------------
    // Two damaged words in one access
    // -------------------------------------------------------------------------

    // An uncorrectable word after the first word of a bucket row or stash, then
    // a correctable first word beside it. The second access still names the
    // uncorrectable word, which is remembered, so nothing enters the log.
    task two_words(int kind);
      int        index;
      int        bank;
      int        first_addr;
      int        later_addr;
      int        entries;
      longint    key;
      int        remembered[$];
      string     label;

      label = {"two words ", ecc_kind_name(kind)};
      if (!pick_reader(kind, label, index, key)) return;
      bank = int'(key >> 32);
      first_addr = (kind == ECC_KIND_HSTASH || kind == ECC_KIND_FSTASH) ? 0 :
                   int'(key & 32'hFFFF_FFFF) / EM_WAYS * EM_WAYS;
      later_addr = first_addr + env.rng.range(1, (kind == ECC_KIND_HSTASH || kind == ECC_KIND_FSTASH) ?
                                                 int'(BW_CFG_BUILD.em_stash) - 1 : EM_WAYS - 1);

      remembered = env.log_recent.find_first_index(x) with (
          x == bw_env::log_pair(1'b1, bw_builder::key(bank, later_addr)));
      damage(bank, later_addr, '{3, 9});
      read_step({label, " later double"}, index, bank, 1, entries);
      expect_log({label, " later double"}, entries, remembered.size() == 0 ? 1 : 0,
                 bw_builder::key(bank, later_addr));

      damage(bank, first_addr, '{5});
      read_step({label, " first single"}, index, bank, 1, entries);
      $display("ecc_all: %s: bank %0d double at %0d and single at %0d, %0d new log entries%s",
               label, bank, later_addr, first_addr, entries,
               entries != 0 && env.log_seen[$] == bw_builder::key(bank, first_addr) ?
               " naming the single" : "");
      expect_log({label, " first single"}, entries, 0, bw_builder::key(bank, later_addr));
      env.unflip_all();
    endtask

    // -------------------------------------------------------------------------
    // Log overflow
    // -------------------------------------------------------------------------

    task expect_status(string label, int level, bit overflow);
      bit [31:0] status;
      env.reg_read(R_ECC_LOG_STATUS, status);
      if (int'(status[7:0]) != level || status[8] != overflow)
        fail($sformatf("%s: ECC_LOG_STATUS level %0d overflow %0d, expected %0d and %0d",
                       label, status[7:0], status[8], level, overflow));
    endtask

    // Eighteen profile words, each read by one header, fill the log. The two
    // lost pairs are not remembered, so the first of them is logged after a pop.
    task overflow_phase();
      int        ports[$];
      int        index[$];
      int        match[$];
      longint    keys[$];
      bit [31:0] head;
      bit [31:0] status;
      int        entries;
      int        port;
      bit        lost;

      for (int i = 0; i < pool.size() && ports.size() < 18; i++) begin
        port = int'(pool[i].parse.port);
        match = ports.find_first_index(x) with (x == port);
        if (match.size() != 0 || port == 63) continue;
        ports.push_back(port);
        index.push_back(i);
        keys.push_back(bw_builder::key(BK_PROFILE, int'({version, 6'(port)})));
        env.flip_word(BK_PROFILE, int'({version, 6'(port)}),
                      '{env.rng.range(0, bw_env::code_width(BK_PROFILE) - 1)});
      end
      env.wait_cycles(10);
      foreach (index[i]) read_one(index[i]);
      expect_status("overflow full", 16, 1);
      env.reg_read(R_IRQ_STATUS, status);
      if (!status[6]) fail($sformatf("overflow: IRQ_STATUS %h without LOG_OVERFLOW", status));

      // one pop, then the first lost pair is offered again
      env.ecc_pop_log("overflow", head);
      if (env.log_seen[$] != keys[0])
        fail($sformatf("overflow: oldest entry %h, expected bank 0 address %0d",
                       head, int'(keys[0] & 32'hFFFF_FFFF)));
      expect_status("overflow popped", 15, 0);
      read_one(index[16]);
      expect_status("overflow refilled", 16, 0);
      read_one(index[17]);
      expect_status("overflow again", 16, 1);
      env.ecc_drain_log("overflow drain", entries, lost);
      if (entries != 16 || env.log_seen[$] != keys[16] ||
          env.log_seen[env.log_seen.size() - 16] != keys[1]) begin
        fail($sformatf("overflow: %0d entries after the pop, expected pairs 1 to 16", entries));
      end
      env.unflip_all();
      settle("overflow", entries);
    endtask

    // -------------------------------------------------------------------------
    // Scrubber
    // -------------------------------------------------------------------------

    // Words of the version not in use are read by the scrubber alone, so each
    // is counted exactly once. The word on the lookup path may be read before
    // or after its repair, so its reads are bounded, not counted.
    task scrub_phase();
      longint    singles[$];
      longint    scrubbed[$];
      longint    key;
      longint    path_key;
      int        kinds[$];
      int        found[$];
      int        index;
      int        polls;
      int        bank;
      int        addr;
      int        entries;
      int        row;
      int        sbe;
      int        dbe;
      bit [31:0] data;
      int        banks[$];
      int        rows[$];

      // words
      singles.push_back(bw_builder::key(BK_PROFILE, int'({~version, 6'(env.rng.range(0, 62))})));
      singles.push_back(bw_builder::key(BK_VRF, int'({~version, 8'(env.rng.range(0, 127))})));
      singles.push_back(bw_builder::key(BK_VRF, int'({~version, 8'(env.rng.range(128, 255))})));
      foreach (singles[i])
        env.flip_word(int'(singles[i] >> 32), int'(singles[i] & 32'hFFFF_FFFF),
                      '{env.rng.range(0, bw_env::code_width(int'(singles[i] >> 32)) - 1)});
      row = int'({~version, 8'(env.rng.range(0, 255))});
      while (bw_builder::key(BK_VRF, row) == singles[1] || bw_builder::key(BK_VRF, row) == singles[2])
        row = int'({~version, 8'(env.rng.range(0, 255))});
      env.flip_word(BK_VRF, row, '{0, bw_env::code_width(BK_VRF) - 1});
      kinds = '{ECC_KIND_PROFILE};
      readers(kinds, found);
      index = found[0];
      path_key = bw_builder::key(BK_PROFILE, int'({version, pool[index].parse.port}));
      env.flip_word(BK_PROFILE, int'(path_key & 32'hFFFF_FFFF), '{env.rng.range(0, bw_env::code_width(BK_PROFILE) - 1)});
      env.sb.ecc_record(path_key, ECC_SBE_OR_CLEAN, longint'(env.vif.cycle));

      // scrub reads of the words, one each
      foreach (singles[i]) begin
        env.sb.ecc_sbe_min[int'(singles[i] >> 32)]++;
        env.sb.ecc_sbe_max[int'(singles[i] >> 32)]++;
      end
      env.sb.ecc_dbe_min[BK_VRF]++;
      env.sb.ecc_dbe_max[BK_VRF]++;
      env.sb.ecc_sbe_min[BK_PROFILE]++;
      env.sb.ecc_sbe_max[BK_PROFILE]++;

      // scrubber on under traffic on the damaged profile
      env.reg_write(R_CTRL, 32'h3);
      for (int i = 0; i < 400; i++) offer_pool(i % 2 == 0 ? index : env.rng.range(0, pool.size() - 1));
      polls = 0;
      do begin
        env.wait_cycles(500);
        env.ecc_count(BK_VRF, sbe, dbe);
        polls++;
      end while ((sbe - env.count_sbe[BK_VRF] < 2 || dbe - env.count_dbe[BK_VRF] < 1) &&
                 polls < 2000);
      env.reg_write(R_CTRL, 32'h1);
      env.reg_read(R_SCRUB_PASSES, data);
      $display("ecc_all: scrubber past the VRF bank after %0d polls, %0d passes, cycle %0d", polls,
               data, env.vif.cycle);
      if (polls >= 2000) fail("scrub: the scrubber did not reach the damaged VRF words");
      quiesce();
      env.reg_read(R_IRQ_STATUS, data);
      if (!data[5]) fail($sformatf("scrub: IRQ_STATUS %h without SCRUB_FIXED", data));

      // repaired words are clean from here on
      env.wait_cycles(50);
      singles.push_back(path_key);
      foreach (singles[i]) begin
        env.sb.flip_bits.delete(singles[i]);
        env.sb.ecc_record(singles[i], ECC_CLEAN, longint'(env.vif.cycle));
      end
      settle("scrub", entries);
      scrubbed = singles;
      scrubbed[singles.size() - 1] = bw_builder::key(BK_VRF, row);
      foreach (scrubbed[i]) begin
        found.delete();
        for (int e = env.log_seen.size() - entries; e < env.log_seen.size(); e++)
          if (env.log_seen[e] == scrubbed[i]) found.push_back(e);
        if (found.size() != 1)
          fail($sformatf("scrub: bank %0d address %0d logged %0d times by the scrubber",
                         int'(scrubbed[i] >> 32), int'(scrubbed[i] & 32'hFFFF_FFFF), found.size()));
      end

      // a later read and the lookups see clean words
      foreach (singles[i]) begin
        banks.push_back(int'(singles[i] >> 32));
        rows.push_back(int'(singles[i] & 32'hFFFF_FFFF));
      end
      env.check_rows(banks, rows);
      for (int i = 0; i < 100; i++) offer_pool(index);
      quiesce();
      settle("after scrub", entries);
      if (entries != 0) fail($sformatf("after scrub: %0d log entries for repaired words", entries));
      env.unflip_all();
    endtask

    // -------------------------------------------------------------------------
    // Random flips under traffic
    // -------------------------------------------------------------------------

    // Every word that a header named while it was uncorrectable must be in the
    // log as uncorrectable, or remembered from before the segment. A missed
    // word is excused only when every header that named it had a neighbour
    // with an uncorrectable read at another stage and admitted at most one
    // flight time apart, because the two events may then have met in one
    // cycle, where the log takes one entry.
    task check_complete(string label, int first, longint recent[$], bit lost);
      int     required;
      int     excused;
      int     missed;
      int     shadowed;
      bit     found;
      bit     alone;
      bit     nearby;
      longint gap;
      bit [BANKS-1:0] others;
      required = 0;
      excused = 0;
      missed = 0;
      foreach (env.sb.ecc_named[k]) begin
        required++;
        found = 0;
        for (int e = first; e < env.log_seen.size(); e++)
          if (env.log_seen[e] == k && env.log_seen_dbe[e]) found = 1;
        foreach (recent[i]) if (recent[i] == bw_env::log_pair(1'b1, k)) found = 1;
        if (found || lost) continue;
        alone = 0;
        foreach (env.sb.ecc_named[k][i]) begin
          nearby = 0;
          foreach (env.sb.ecc_dbe_cycles[j]) begin
            gap = env.sb.ecc_dbe_cycles[j] - env.sb.ecc_named[k][i];
            others = env.sb.ecc_dbe_stages[j];
            others[bw_scoreboard::ecc_stage(int'(k >> 32))] = 1'b0;
            if (gap != 0 && gap >= -bw_scoreboard::FLIGHT && gap <= bw_scoreboard::FLIGHT && others != 0) nearby = 1;
          end
          if (!nearby) alone = 1;
        end
        if (alone) begin
          missed++;
          env.readback_errors++;
          if (missed <= 8)
            $display("ERROR: %s: bank %0d address %0d named uncorrectable by %0d headers (first admitted cycle %0d) and not logged",
                     label, int'(k >> 32), int'(k & 32'hFFFF_FFFF), env.sb.ecc_named[k].size(),
                     env.sb.ecc_named[k][0]);
        end else begin
          excused++;
          $display("%s: bank %0d address %0d not logged, every header naming it had an uncorrectable neighbour",
                   label, int'(k >> 32), int'(k & 32'hFFFF_FFFF));
        end
      end
      if (lost)
        $display("%s: log overflowed, completeness of %0d uncorrectable words not checked", label,
                 required);

      // words read uncorrectable only beside a lower uncorrectable word
      shadowed = 0;
      foreach (env.sb.ecc_dbe_read[k]) begin
        if (env.sb.ecc_named.exists(k)) continue;
        found = 0;
        for (int e = first; e < env.log_seen.size(); e++)
          if (env.log_seen[e] == k && env.log_seen_dbe[e]) found = 1;
        if (!found) shadowed++;
      end
      $display("ecc_all: %s: %0d uncorrectable words named, %0d missed, %0d excused, %0d read only behind a lower uncorrectable word and not logged",
               label, required, missed, excused, shadowed);
      env.sb.ecc_watch = 0;
      clear_named();
    endtask

    task segment(string label, int kinds[$], int headers, int flips, bit tail = 0);
      int     found[$];
      int     banks[$];
      longint key;
      int     bank;
      int     addr;
      int     count;
      int     positions[$];
      int     first;
      int     entries;
      bit     overflow;
      int     total_entries;
      int     index;
      int     kind[$];
      int     found_kind[$];
      int        log_first;
      longint    recent[$];
      bit        lost;
      bit        flipping;
      bit        popping;
      bit [31:0] status;
      int        gap;

      watch_start(log_first, recent);
      lost = 0;
      readers(kinds, found);
      for (int b = 0; b < NUM_BANKS; b++) begin
        int match[$];
        match = kinds.find_first_index(x) with (x == bw_env::bank_kind(b));
        if (match.size() != 0 && bank_rows(b) > 0) banks.push_back(b);
      end
      for (int i = 0; i < headers; i++) begin
        if (found.size() != 0 && env.rng.chance(60)) offer_pool(found[env.rng.range(0, found.size() - 1)]);
        else offer_pool(env.rng.range(0, pool.size() - 1));
      end

      // The model gives a header the words before and after its flight, so
      // flips lie further apart than a flight and a header sees at most one.
      gap = (bw_scoreboard::FLIGHT + 10 > 80) ? bw_scoreboard::FLIGHT + 10 : 80;
      total_entries = 0;
      flipping = 1;
      popping = 1;
      fork
        begin
          for (int f = 0; f < flips && env.hdr.queue.size() > 50; f++) begin
            if (tail && f == flips / 2) popping = 0;
            env.wait_cycles(env.rng.range(gap, gap + 220));

            // on a lookup path of one kind, or anywhere in the banks
            kind = '{kinds[env.rng.range(0, kinds.size() - 1)]};
            readers(kind, found_kind);
            if (found_kind.size() != 0 && env.rng.chance(70)) begin
              index = found_kind[env.rng.range(0, found_kind.size() - 1)];
              key = word_of(index, kind);
              for (int k = 0; k < 4; k++) offer_pool(index);
            end else begin
              bank = banks[env.rng.range(0, banks.size() - 1)];
              addr = env.rng.range(0, bank_rows(bank) - 1);
              if (bank == BK_PROFILE && addr % 64 == 63) addr--;
              key = bw_builder::key(bank, addr);
            end
            bank = int'(key >> 32);
            addr = int'(key & 32'hFFFF_FFFF);
            count = env.sb.flip_bits.exists(key) ? env.sb.flip_bits[key].size() : 0;
            positions.delete();
            if (count == 0 || (count == 1 && env.rng.chance(50))) begin
              do first = env.rng.range(0, bw_env::code_width(bank) - 1);
              while (count == 1 && env.sb.flip_bits[key][0] == first);
              positions.push_back(first);
              if (count == 0 && env.rng.chance(50))
                positions.push_back((first + env.rng.range(1, bw_env::code_width(bank) - 1)) %
                                    bw_env::code_width(bank));
            end else begin
              positions.push_back(env.sb.flip_bits[key][0]);
            end
            env.flip_word(bank, addr, positions);
          end
          quiesce();
          flipping = 0;
        end

        // Pops while the flips run, so that the log does not fill. With the
        // overflow tail they stop halfway, so that the log fills for certain.
        while (flipping) begin
          if (popping) begin
            env.ecc_drain_log(label, entries, overflow, 0);
            total_entries += entries;
            lost |= overflow;
          end
          env.wait_cycles(2);
        end
      join
      env.reg_read(R_ECC_LOG_STATUS, status);
      lost |= status[8];
      if (tail) begin
        if (!lost)
          fail($sformatf("%s: the log never overflowed, so its overflow rules were not exercised",
                         label));
        settle(label, entries);
        total_entries += entries;
        overflow_tail(label);
      end
      env.unflip_all();
      settle(label, entries);
      total_entries += entries;
      check_complete(label, log_first, recent, lost);
      $display("ecc_all: %s: %0d headers, %0d log entries, %0d headers in flight while a word on their path changed",
               label, headers, total_entries, env.sb.ecc_either);
    endtask

    // -------------------------------------------------------------------------
    // Profile words one at a time
    // -------------------------------------------------------------------------

    // Each profile word is damaged, read under traffic and repaired before the
    // next, so at most one damaged word is live and the log, which remembers
    // eight entries, cannot forget it. Every word named uncorrectable must
    // then be in the log, and the log must never overflow.
    task profile_words(string label, int words, int headers);
      int        kinds[$];
      int        found[$];
      int        index;
      int        bank;
      int        addr;
      int        first;
      int        second;
      int        entries;
      int        total_entries;
      int        log_first;
      longint    key;
      longint    recent[$];
      bit        overflow;
      bit        lost;
      bit        flipping;
      bit [31:0] status;

      watch_start(log_first, recent);
      lost = 0;
      total_entries = 0;
      kinds = '{ECC_KIND_PROFILE};
      readers(kinds, found);
      $display("ecc_all: %s: from cycle %0d", label, env.vif.cycle);

      flipping = 1;
      fork
        begin
          for (int w = 0; w < words; w++) begin

            // a word on a lookup path, or any row of the bank
            if (found.size() != 0 && env.rng.chance(80)) begin
              index = found[env.rng.range(0, found.size() - 1)];
              key = word_of(index, kinds);
            end else begin
              index = env.rng.range(0, pool.size() - 1);
              addr = env.rng.range(0, bank_rows(BK_PROFILE) - 1);
              if (addr % 64 == 63) addr--;
              key = bw_builder::key(BK_PROFILE, addr);
            end
            bank = int'(key >> 32);
            addr = int'(key & 32'hFFFF_FFFF);
            first = env.rng.range(0, bw_env::code_width(bank) - 1);
            second = (first + env.rng.range(1, bw_env::code_width(bank) - 1)) %
                     bw_env::code_width(bank);

            // flip, read
            if (env.rng.chance(25)) begin
              env.flip_word(bank, addr, '{first});
              for (int k = 0; k < 4; k++) offer_pool(index);
              for (int i = 0; i < headers; i++) offer_pool(env.rng.range(0, pool.size() - 1));
              quiesce();
              env.flip_word(bank, addr, '{second});
            end else if (env.rng.chance(80)) begin
              env.flip_word(bank, addr, '{first, second});
            end else begin
              env.flip_word(bank, addr, '{first});
            end
            for (int k = 0; k < 4; k++) offer_pool(index);
            for (int i = 0; i < headers; i++) offer_pool(env.rng.range(0, pool.size() - 1));
            quiesce();

            // repair
            env.unflip_all();
          end
          flipping = 0;
        end

        while (flipping) begin
          env.ecc_drain_log(label, entries, overflow, 0);
          total_entries += entries;
          lost |= overflow;
          env.wait_cycles(2);
        end
      join
      env.reg_read(R_ECC_LOG_STATUS, status);
      lost |= status[8];
      settle(label, entries);
      total_entries += entries;
      if (lost)
        fail($sformatf("%s: the log overflowed with at most one damaged profile word live", label));
      check_complete(label, log_first, recent, 1'b0);
      $display("ecc_all: %s: %0d words, %0d log entries", label, words, total_entries);
    endtask

    // After an overflow every damaged profile word that a header reads is
    // offered to the log again, one header at a time. Lost entries are not
    // remembered, so each word is logged unless its pair is among the last
    // eight entries that entered the log.
    task overflow_tail(string label);
      longint keys[$];
      int     readers_of[longint];
      int     found[$];
      int     entries;
      int     want;
      int     logged;
      int     read;
      bit     dbe;
      bit     overflow;

      foreach (env.sb.flip_bits[k])
        if (int'(k >> 32) == BK_PROFILE && env.sb.flip_bits[k].size() != 0) keys.push_back(k);
      foreach (pool_words[i])
        foreach (pool_words[i][j])
          if (int'(pool_words[i][j] >> 32) == BK_PROFILE && !readers_of.exists(pool_words[i][j]))
            readers_of[pool_words[i][j]] = i;
      logged = 0;
      read = 0;
      foreach (keys[i]) begin
        if (!readers_of.exists(keys[i])) continue;
        read++;
        dbe = env.sb.flip_bits[keys[i]].size() == 2;
        found = env.log_recent.find_first_index(x) with (x == bw_env::log_pair(dbe, keys[i]));
        want = found.size() == 0 ? 1 : 0;
        read_one(readers_of[keys[i]]);
        env.ecc_drain_log({label, " tail"}, entries, overflow);
        expect_log({label, " tail"}, entries, want, keys[i]);
        if (entries != 0 && env.log_seen_dbe[$] != dbe)
          fail($sformatf("%s tail: bank %0d address %0d logged with dbe %0d, expected %0d",
                         label, int'(keys[i] >> 32), int'(keys[i] & 32'hFFFF_FFFF),
                         env.log_seen_dbe[$], dbe));
        logged += entries;
      end
      settle({label, " tail"}, entries);
      $display("ecc_all: %s: %0d damaged profile words read again after the overflow, %0d logged",
               label, read, logged);
    endtask

    // -------------------------------------------------------------------------
    // Body
    // -------------------------------------------------------------------------

    // no count and no log entry before the first flip
    task clean_start();
      int entries;
      bit overflow;
      env.reg_write(R_IRQ_ENABLE, 32'h78);
      env.reg_write(R_IRQ_STATUS, 32'h7F);
      env.ecc_read_counts(env.count_sbe, env.count_dbe);
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (env.count_sbe[b] != 0 || env.count_dbe[b] != 0)
          fail($sformatf("bank %0d counts sbe %0d dbe %0d before any flip",
                         b, env.count_sbe[b], env.count_dbe[b]));
      end
      env.ecc_drain_log("start", entries, overflow);
      if (entries != 0) fail($sformatf("%0d log entries before any flip", entries));
    endtask

    virtual task body();
      int        headers;
      int        flips;
      int        entries;
      int        kinds[$];
      int        hits[ECC_KINDS];
      bit        overflow;

      if (!$value$plusargs("headers=%d", headers)) headers = 1500;
      if (!$value$plusargs("flips=%d", flips)) flips = 24;
      env.flip_trace = $test$plusargs("flip_trace");
      make_tables();
      load_tables();
      traffic.t = t;
      make_pool(600);
      env.hdr.gap_pct = 20;
      env.mon.stall_pct = 15;

      clean_start();
      for (int k = 0; k < ECC_KINDS; k++) directed(k);
      directed_trie();
      directed_acl_desc();
      two_words(ECC_KIND_EM_HOST);
      two_words(ECC_KIND_HSTASH);
      two_words(ECC_KIND_FSTASH);
      overflow_phase();
      scrub_phase();

      profile_words("PROFILE one word at a time", flips / 2, 60);
      kinds = '{ECC_KIND_PROFILE};
      segment("random PROFILE", kinds, headers, flips, 1'b1);
      kinds = '{ECC_KIND_VRF};
      segment("random VRF", kinds, headers, flips);
      kinds = '{ECC_KIND_LPM_L0, ECC_KIND_LPM_NODE, ECC_KIND_LPM_RES, ECC_KIND_LPM_L0P,
                ECC_KIND_LPM_PFX};
      segment("random LPM", kinds, headers, flips);
      kinds = '{ECC_KIND_EM_HOST, ECC_KIND_HSTASH};
      segment("random EM host", kinds, headers, flips);
      kinds = '{ECC_KIND_EM_FLOW, ECC_KIND_FSTASH};
      segment("random EM flow", kinds, headers, flips);
      kinds = '{ECC_KIND_ACL_ROOT, ECC_KIND_ACL_NODE, ECC_KIND_ACL_HASH, ECC_KIND_ACL_LEAF,
                ECC_KIND_ACL_DESC};
      segment("random ACL", kinds, headers, flips);
      kinds = '{ECC_KIND_ECMP};
      segment("random ECMP", kinds, headers, flips);

      // per kind figures
      foreach (hits[k]) hits[k] = 0;
      for (int b = 0; b < NUM_BANKS; b++) hits[bw_env::bank_kind(b)] += env.sb.ecc_hits[b];
      $display("ecc_all: kind       flips 1-bit 2-bit  damaged reads  log entries  counter checks");
      for (int k = 0; k < ECC_KINDS; k++)
        $display("ecc_all: %-10s %11d %5d %14d %12d %15d", ecc_kind_name(k), env.flips_single[k],
                 env.flips_double[k], hits[k], env.log_checked[k], env.counts_checked[k]);
      for (int level = 0; level < ACL_LEVELS; level++)
        if (env.sb.ecc_hits[bk_acl_desc(level)] == 0)
          fail($sformatf("no header read a damaged word of descriptor bank %0d", bk_acl_desc(level)));

      // every trie array of the build was read damaged, a left-out one never
      begin
        int    arrays[$];
        string text;
        arrays = trie_arrays();
        text = "";
        foreach (arrays[i]) begin
          text = {text, $sformatf(" %0d:%0d", arrays[i], env.sb.ecc_hits[arrays[i]])};
          if (env.sb.ecc_hits[arrays[i]] == 0)
            fail($sformatf("no header read a damaged word of trie array bank %0d", arrays[i]));
        end
        $display("ecc_all: damaged reads by trie array (bank:reads)%s", text);
        for (int b = 0; b < NUM_BANKS; b++)
          if (is_lpm_absent_bank(b) && env.sb.ecc_hits[b] != 0)
            fail($sformatf("%0d damaged reads of the left-out bank %0d", env.sb.ecc_hits[b], b));
      end
    endtask
  endclass

  // ===========================================================================
  // Flips in the hash descriptors and the pointers to hash nodes
  // ===========================================================================

  // The tables of top_ecc_all_banks and a table whose hash node lies under a
  // binary or quaternary node. Each word is swept under traffic: every code
  // bit flipped alone and restored, then pairs of bits, each state held for
  // longer than a flight so that the model gives every header one state.
  class bw_test_acl_desc extends bw_test_ecc_all;
    localparam int SPLIT_TABLE = 14;
    localparam int SPLIT_PORT = 48;
    localparam int SPLIT_PINNED = 10;
    localparam int SPLIT_LOOSE = 12;

    bit [127:0] split_dst[2];
    bit [15:0]  split_ports[$];
    int         positions;
    int         doubles;

    virtual function void make_tables();
      super.make_tables();
      split_table();
    endfunction

    // Ten rules on exact destination ports under one /16 and twelve rules on
    // /24s under another. No field qualifies for a hash on level 0, where
    // the ten port rules outnumber the others only below a split on the
    // destination.
    function void split_table();
      bit [127:0] dst;
      bit [15:0]  port;
      int         found[$];
      t.acl[SPLIT_TABLE].delete();
      split_dst[0] = {16'(env.rng.next32()), 112'h0};
      do split_dst[1] = {16'(env.rng.next32()), 112'h0}; while (split_dst[1] == split_dst[0]);
      split_ports.delete();
      for (int i = 0; i < SPLIT_PINNED; i++) begin
        do begin
          port = 16'(env.rng.range(1, 65535));
          found = split_ports.find_first_index(x) with (x == port);
        end while (found.size() != 0);
        split_ports.push_back(port);
        t.acl[SPLIT_TABLE].push_back(acl_pinned(acl_prefix(acl_rule(500 + i, tgen.random_action(),
            env.rng.range(0, 7), env.rng.range(1, 65535)), AF_DST, split_dst[0], 16), AF_DPORT,
            128'(port)));
      end
      for (int i = 0; i < SPLIT_LOOSE; i++) begin
        dst = split_dst[1];
        dst[111:104] = 8'(17 * i + 3);
        t.acl[SPLIT_TABLE].push_back(acl_prefix(acl_rule(600 + i, tgen.random_action(),
            env.rng.range(0, 7), env.rng.range(1, 65535)), AF_DST, dst, 24));
      end
      for (int p = SPLIT_PORT; p < SPLIT_PORT + 4; p++) begin
        t.profile[p].acl_en = 1'b1;
        t.profile[p].acl_table = ACL_TBL_W'(SPLIT_TABLE);
        t.profile[p].inner_key = 1'b0;
      end
    endfunction

    function bw_hdr_spec split_header();
      bit [127:0] dst;
      int         dport;
      dst = tgen.random_addr(1'b0);
      dport = env.rng.range(1, 65535);
      if (env.rng.chance(60)) begin
        dst[127:112] = split_dst[0][127:112];
        if (env.rng.chance(75)) dport = int'(split_ports[env.rng.range(0, SPLIT_PINNED - 1)]);
      end else begin
        dst[127:104] = {split_dst[1][127:112], 8'(17 * env.rng.range(0, SPLIT_LOOSE - 1) + 3)};
      end
      return plain(SPLIT_PORT + env.rng.range(0, 3), 1'b0, tgen.random_addr(1'b0), dst, 6,
                   env.rng.range(1024, 65535), dport);
    endfunction

    // pool headers that read one word
    function void word_readers(longint key, output int found[$]);
      int match[$];
      found.delete();
      foreach (pool_words[i]) begin
        match = pool_words[i].find_first_index(x) with (x == key);
        if (match.size() != 0) found.push_back(i);
      end
    endfunction

    // Every code bit of the word alone, or count of them at random, then
    // pairs of bits, under a stream of headers most of which read the word.
    // Single flips must leave every result unchanged, pairs must punt the
    // readers with the bank of the model, and the log must name the word
    // once for each kind.
    task sweep(string label, longint key, int count, int pairs);
      int        found[$];
      int        bits[$];
      int        bank;
      int        addr;
      int        width;
      int        gap;
      int        first;
      int        second;
      int        entries;
      int        want;
      int        log_first;
      int        remembered[$];
      longint    recent[$];
      bit        flowing;

      bank = int'(key >> 32);
      addr = int'(key & 32'hFFFF_FFFF);
      width = bw_env::code_width(bank);
      word_readers(key, found);
      if (found.size() == 0) begin
        fail($sformatf("%s: no header of the pool reads bank %0d address %0d", label, bank, addr));
        return;
      end
      for (int b = 0; b < width; b++) bits.push_back(b);
      bits.shuffle();
      if (count > 0 && count < width) bits = bits[0:count-1];
      $display("acl_desc: %s: bank %0d address %0d, %0d of %0d code bits alone, %0d pairs, %0d readers",
               label, bank, addr, bits.size(), width, pairs, found.size());

      watch_start(log_first, recent);
      gap = (bw_scoreboard::FLIGHT + 10 > 80) ? bw_scoreboard::FLIGHT + 10 : 80;
      flowing = 1;
      fork
        begin
          foreach (bits[i]) begin
            env.flip_word(bank, addr, '{bits[i]});
            env.wait_cycles(gap);
            env.flip_word(bank, addr, '{bits[i]});
            env.wait_cycles(gap);
          end
          for (int d = 0; d < pairs; d++) begin
            first = env.rng.range(0, width - 1);
            second = (first + env.rng.range(1, width - 1)) % width;
            env.flip_word(bank, addr, '{first, second});
            env.wait_cycles(gap);
            env.flip_word(bank, addr, '{first, second});
            env.wait_cycles(gap);
          end
          flowing = 0;
        end
        while (flowing) begin
          if (env.hdr.queue.size() < 6)
            offer_pool(env.rng.chance(75) ? found[env.rng.range(0, found.size() - 1)] :
                                            env.rng.range(0, pool.size() - 1));
          @(posedge env.vif.clk);
        end
      join
      quiesce();
      if (bits.size() != 0) expect_seen(label, bank, 0);
      if (pairs != 0) expect_seen(label, bank, 1);
      settle(label, entries);

      want = 0;
      remembered = recent.find_first_index(x) with (x == bw_env::log_pair(1'b0, key));
      if (bits.size() != 0 && remembered.size() == 0) want++;
      remembered = recent.find_first_index(x) with (x == bw_env::log_pair(1'b1, key));
      if (pairs != 0 && remembered.size() == 0) want++;
      if (entries != want)
        fail($sformatf("%s: %0d log entries, expected %0d for bank %0d address %0d", label,
                       entries, want, bank, addr));
      for (int e = env.log_seen.size() - entries; e < env.log_seen.size(); e++)
        if (env.log_seen[e] != key)
          fail($sformatf("%s: log entry names bank %0d address %0d", label,
                         int'(env.log_seen[e] >> 32), int'(env.log_seen[e] & 32'hFFFF_FFFF)));
      check_complete(label, log_first, recent, 1'b0);
      env.unflip_all();
    endtask

    virtual task body();
      longint keys[$];
      int     levels[$];
      longint split_keys[$];
      int     split_levels[$];
      longint words[$];
      int     kinds[$];
      int     headers;
      int     flips;
      int     nodes;
      int     bank;

      if (!$value$plusargs("positions=%d", positions)) positions = 0;
      if (!$value$plusargs("pairs=%d", doubles)) doubles = 6;
      if (!$value$plusargs("headers=%d", headers)) headers = 1500;
      if (!$value$plusargs("flips=%d", flips)) flips = 24;
      env.flip_trace = $test$plusargs("flip_trace");
      make_tables();
      load_tables();
      traffic.t = t;
      make_pool(300);
      for (int i = 0; i < 150; i++) add_pool(split_header());
      env.hdr.gap_pct = 20;
      env.mon.stall_pct = 15;
      clean_start();

      // descriptor of the hash node of every level, read by the whole chain
      for (int level = 0; level < ACL_LEVELS; level++) begin
        bank = int'(bk_acl_desc(level));
        words.delete();
        foreach (pool_words[i])
          foreach (pool_words[i][j])
            if (int'(pool_words[i][j] >> 32) == bank) begin
              words.push_back(pool_words[i][j]);
              break;
            end
        if (words.size() == 0) begin
          fail($sformatf("no header of the pool reads descriptor bank %0d", bank));
          continue;
        end
        sweep($sformatf("descriptor of level %0d", level), words[env.rng.range(0, words.size() - 1)],
              positions, doubles);
      end

      // The root names the level-0 hash node and a hash entry of each level
      // names the node below it. The root word is swept whole.
      hash_parents(env.builder, version, HASH_TABLE, keys, levels);
      foreach (keys[i]) begin
        if (levels[i] == 0)
          sweep("root naming the level-0 hash node", keys[i], 0, doubles);
        else if (levels[i] % 3 == 1)
          sweep($sformatf("hash entry naming the level-%0d hash node", levels[i]), keys[i],
                positions > 0 ? positions : 48, doubles);
      end

      // node words that name a hash node
      hash_parents(env.builder, version, SPLIT_TABLE, split_keys, split_levels);
      nodes = 0;
      foreach (split_keys[i]) begin
        if (bw_env::bank_kind(int'(split_keys[i] >> 32)) != ECC_KIND_ACL_NODE) continue;
        nodes++;
        if (nodes > 2) break;
        sweep($sformatf("node naming the level-%0d hash node", split_levels[i]), split_keys[i],
              positions > 0 ? positions : 48, doubles);
      end
      $display("acl_desc: table %0d has %0d hash nodes, on levels %p", SPLIT_TABLE,
               split_levels.size(), split_levels);
      if (nodes == 0)
        fail($sformatf("no binary or quaternary node of table %0d names a hash node", SPLIT_TABLE));

      // random flips in the descriptor banks, on lookup paths or anywhere
      kinds = '{ECC_KIND_ACL_DESC};
      segment("random ACL_DESC", kinds, headers, flips);
      $display("acl_desc: %0d single and %0d double flips in the descriptor banks",
               env.flips_single[ECC_KIND_ACL_DESC], env.flips_double[ECC_KIND_ACL_DESC]);
    endtask
  endclass

  // ===========================================================================
  // Read-back of the hash descriptors
  // ===========================================================================

  // Every descriptor row of both versions that the builder wrote, and the
  // hash entries and node words of the chain, read through the command port
  // under traffic.
  class bw_test_readback_acl extends bw_test_readback_mixed;
    virtual task body();
      bw_tables    t;
      bw_tables    next;
      bw_acl_chain hash_chain;
      int          rows[int][$];
      int          order_bank[$];
      int          order_row[$];
      int          mismatches;
      int          descriptors;

      t = sized_tables();
      hash_chain = new(env.rng);
      hash_chain.make(t, tgen, 15, 40);
      load_traffic(t);
      next = t.copy();
      hash_chain.make(next, tgen, 14, 48);
      load_traffic(next);
      env.hdr.gap_pct = 30;
      env.mon.stall_pct = 10;

      foreach (env.builder.shadow[k]) rows[int'(k >> 32)].push_back(int'(k & 32'hFFFF_FFFF));
      descriptors = 0;
      for (int level = 0; level < ACL_LEVELS; level++) begin
        if (!rows.exists(int'(bk_acl_desc(level)))) begin
          fail($sformatf("readback_acl: no descriptor written to bank %0d", bk_acl_desc(level)));
          continue;
        end
        foreach (rows[int'(bk_acl_desc(level))][i]) begin
          order_bank.push_back(int'(bk_acl_desc(level)));
          order_row.push_back(rows[int'(bk_acl_desc(level))][i]);
          descriptors++;
          if (rows.exists(int'(bk_acl_hash(level))) && i < rows[int'(bk_acl_hash(level))].size()) begin
            order_bank.push_back(int'(bk_acl_hash(level)));
            order_row.push_back(rows[int'(bk_acl_hash(level))][i]);
          end
          if (rows.exists(int'(bk_acl_node(level))) && i < rows[int'(bk_acl_node(level))].size()) begin
            order_bank.push_back(int'(bk_acl_node(level)));
            order_row.push_back(rows[int'(bk_acl_node(level))][i]);
          end
        end
      end
      read_back("readback_acl", order_bank, order_row, mismatches);
      $display("readback_acl: %0d reads, %0d of them descriptors of both versions, %0d wrong",
               order_bank.size(), descriptors, mismatches);
    endtask
  endclass

  // ===========================================================================
  // Commits under hash lookups
  // ===========================================================================

  // Headers on two hash chains flow without a pause while four versions are
  // committed. Each version builds one chain table again with new values, so
  // its hash nodes take new rows, seeds and descriptor indexes, while the
  // other chain's graph and descriptors carry over.
  class bw_test_acl_hash_commit extends bw_top_test;
    virtual task body();
      bw_tables    t;
      bw_tables    next;
      bw_acl_chain chains[2];
      bw_acl_chain fresh;
      int          headers;
      int          epochs[$];
      longint      keys[$];
      int          levels[$];

      if (!$value$plusargs("headers=%d", headers)) headers = 600;
      t = small_tables();
      foreach (chains[c]) begin
        chains[c] = new(env.rng);
        chains[c].make(t, tgen, 14 + c, 40 + 8 * c);
      end
      load_traffic(t);
      env.hdr.gap_pct = 10;
      env.mon.stall_pct = 10;

      for (int v = 0; v < 4; v++) begin
        for (int i = 0; i < headers; i++)
          env.offer(env.rng.chance(80) ? chains[env.rng.range(0, 1)].any_header() : traffic.next());
        env.wait_cycles(headers / 4);
        next = t.copy();
        fresh = new(env.rng);
        fresh.make(next, tgen, 14 + v % 2, 40 + 8 * (v % 2));
        chains[v % 2] = fresh;
        env.load(next);
        epochs.push_back(env.builder.epoch);
        for (int c = 0; c < 2; c++) begin
          hash_parents(env.builder, env.builder.epoch[0], 14 + c, keys, levels);
          if (keys.size() < ACL_LEVELS)
            fail($sformatf("epoch %0d: table %0d has %0d pointers to hash nodes, expected %0d",
                           env.builder.epoch, 14 + c, keys.size(), ACL_LEVELS));
        end
        t = next;
        traffic.t = t;
      end
      env.drain_results();
      $display("acl_hash_commit: epochs %p committed under traffic on hash chains", epochs);
    endtask
  endclass

  // ===========================================================================
  // Uncorrectable errors named before correctable ones
  // ===========================================================================

  class bw_test_ecc_order extends bw_test_ecc_all;
    int steps;

    function new();
      steps = 0;
    endfunction

    // -------------------------------------------------------------------------
    // Helpers
    // -------------------------------------------------------------------------

    // count changes of one bank since the last settle
    task expect_counts(string label, int bank, int sbe, int dbe);
      int got_sbe;
      int got_dbe;
      env.ecc_count(bank, got_sbe, got_dbe);
      got_sbe -= env.count_sbe[bank];
      got_dbe -= env.count_dbe[bank];
      if (got_sbe != sbe || got_dbe != dbe)
        fail($sformatf("%s: bank %0d counted sbe %0d dbe %0d, expected sbe %0d dbe %0d",
                       label, bank, got_sbe, got_dbe, sbe, dbe));
    endtask

    // lowest uncorrectable bank of a pool header in the reference model, -1 for none
    function int model_bank(int index);
      bw_expect   e;
      bw_ecc_read list[$];
      bw_ecc_view view;
      bit         unknown;
      bit         upstream;
      e = env.sb.model.predict(pool[index], t);
      view = env.sb.ecc_view(longint'(env.vif.cycle));
      bw_ecc_paths::reads(env.builder, version, t, e, view, list, unknown, upstream);
      return bw_ecc_paths::dbe_bank(list, view);
    endfunction

    // Send one pool header and check that it was punted with the bank that the
    // reference model gives, which must be the bank made uncorrectable.
    task send_punted(string label, int index, int bank);
      int         serial;
      int         want;
      bw_result_t r;
      want = model_bank(index);
      if (want != bank)
        fail($sformatf("%s: the reference model punts at bank %0d, the step expects %0d",
                       label, want, bank));
      serial = env.serial;
      read_one(index);
      if (!env.sb.kept.exists(serial)) begin
        fail($sformatf("%s: no result for header %0d", label, serial));
        return;
      end
      r = env.sb.kept[serial];
      if (r.action != ACT_PUNT || int'(r.exc) != int'(EXC_ECC) || int'(r.ecc_bank) != want)
        fail($sformatf("%s: result action %0d exc %0d ecc_bank %0d, expected punt, exc %0d, bank %0d",
                       label, r.action, r.exc, r.ecc_bank, EXC_ECC, want));
    endtask

    // the new log entries must be exactly the listed ones, oldest first
    function void expect_entries(string label, int entries, longint keys[$], bit kinds[$]);
      int  first;
      bit  bad;
      first = env.log_seen.size() - entries;
      bad = entries != keys.size();
      for (int i = 0; i < entries && !bad; i++)
        if (env.log_seen[first+i] != keys[i] || env.log_seen_dbe[first+i] != kinds[i]) bad = 1;
      if (bad) begin
        fail($sformatf("%s: %0d new log entries, expected %0d", label, entries, keys.size()));
        for (int i = 0; i < entries; i++)
          $display("  got      dbe %0d bank %0d address %0d", env.log_seen_dbe[first+i],
                   int'(env.log_seen[first+i] >> 32), int'(env.log_seen[first+i] & 32'hFFFF_FFFF));
        foreach (keys[i])
          $display("  expected dbe %0d bank %0d address %0d", kinds[i], int'(keys[i] >> 32),
                   int'(keys[i] & 32'hFFFF_FFFF));
      end
    endfunction

    // settle, then count new log entries, naming the word with the kind
    task expect_logged(string label, int count, longint word = 0, bit dbe = 0);
      int     entries;
      longint keys[$];
      bit     kinds[$];
      settle(label, entries);
      if (count != 0) begin
        keys.push_back(word);
        kinds.push_back(dbe);
      end
      expect_entries(label, entries, keys, kinds);
    endtask

    function bit live_at(int bank, int addr);
      bw_em_host_t entry;
      entry = bw_em_host_t'(env.builder.stored(bank, addr));
      return entry.live != 0;
    endfunction

    // pool header on the host choice-0 bucket with the most entries
    function int pick_bucket(output int base, output int used[$]);
      int best;
      int count;
      int addr;
      best = -1;
      used.delete();
      foreach (pool_words[i]) begin
        foreach (pool_words[i][j]) begin
          if (int'(pool_words[i][j] >> 32) != BK_EM_H0) continue;
          addr = int'(pool_words[i][j] & 32'hFFFF_FFFF);
          if (addr % EM_WAYS != 0) continue;
          count = 0;
          for (int w = 0; w < EM_WAYS; w++) count += int'(live_at(BK_EM_H0, addr + w));
          if (best < 0 || count > used.size()) begin
            best = i;
            base = addr;
            used.delete();
            for (int w = 0; w < EM_WAYS; w++) if (live_at(BK_EM_H0, addr + w)) used.push_back(addr + w);
          end
        end
      end
      return best;
    endfunction

    function int first_at(int index, int bank);
      foreach (pool_words[index][j])
        if (int'(pool_words[index][j] >> 32) == bank) return int'(pool_words[index][j] & 32'hFFFF_FFFF);
      return -1;
    endfunction

    function longint key(int bank, int addr);
      return bw_builder::key(bank, addr);
    endfunction

    // -------------------------------------------------------------------------
    // Steps
    // -------------------------------------------------------------------------

    // one correctable and one later uncorrectable entry of one bucket
    task bucket_step(int index, int base, int used[$], int low, int high);
      string label;
      label = "bucket";
      $display("ecc_order: %s: bank %0d bucket %0d holds %0d entries, single at %0d, double at %0d",
               label, BK_EM_H0, base / EM_WAYS, used.size(), low, high);
      env.flip_word(BK_EM_H0, low, '{4});
      env.flip_word(BK_EM_H0, high, '{2, 11});
      env.wait_cycles(10);
      send_punted(label, index, BK_EM_H0);
      expect_counts(label, BK_EM_H0, 1, 1);
      expect_logged(label, 1, key(BK_EM_H0, high), 1'b1);
      env.unflip_all();
      steps++;
    endtask

    // a correctable entry in a lower bank of the unit, an uncorrectable one in a higher
    task bank_step(int index, int low_bank, int low_addr, int high_bank, int high_addr);
      string label;
      label = $sformatf("banks %0d and %0d", low_bank, high_bank);
      $display("ecc_order: %s: single at bank %0d address %0d, double at bank %0d address %0d",
               label, low_bank, low_addr, high_bank, high_addr);
      env.flip_word(low_bank, low_addr, '{7});
      env.flip_word(high_bank, high_addr, '{1, 6});
      env.wait_cycles(10);
      send_punted(label, index, high_bank);
      expect_counts(label, low_bank, 1, 0);
      expect_counts(label, high_bank, 0, 1);
      expect_logged(label, 1, key(high_bank, high_addr), 1'b1);
      env.unflip_all();
      steps++;
    endtask

    // one word correctable, then uncorrectable, then read again in both states
    task kind_step(int index, int bank, int addr);
      string label;
      $display("ecc_order: word: bank %0d address %0d", bank, addr);

      label = "word correctable";
      damage(bank, addr, '{3});
      read_one(index);
      expect_counts(label, bank, 1, 0);
      expect_logged(label, 1, key(bank, addr), 1'b0);

      label = "word uncorrectable";
      damage(bank, addr, '{8});
      send_punted(label, index, bank);
      expect_counts(label, bank, 0, 1);
      expect_logged(label, 1, key(bank, addr), 1'b1);

      label = "word uncorrectable again";
      send_punted(label, index, bank);
      expect_counts(label, bank, 0, 1);
      expect_logged(label, 0);

      label = "word correctable again";
      damage(bank, addr, '{8});
      read_one(index);
      expect_counts(label, bank, 1, 0);
      expect_logged(label, 0);
      env.unflip_all();
      steps++;
    endtask

    // A correctable word in one unit and an uncorrectable word in another, on
    // every bank that the header reads outside the host table. The two events
    // leave their units in the same cycle at some offsets and in different
    // cycles at others, and the uncorrectable entry must be logged at every one.
    task source_sweep(int index);
      longint host[$];
      longint other[$];
      longint low;
      longint high;
      longint single_word;
      longint double_word;
      int     found[$];
      int     next;
      int     entries;
      int     first;
      int     met;
      int     tried;
      bit     bad;
      bit     saw_double;
      string  label;

      foreach (pool_words[index][j]) begin
        if (int'(pool_words[index][j] >> 32) == BK_EM_H0 || int'(pool_words[index][j] >> 32) == BK_EM_H1)
          host.push_back(pool_words[index][j]);
        else if (int'(pool_words[index][j] >> 32) < BK_EM_H0 || int'(pool_words[index][j] >> 32) > BK_EM_FSTASH)
          other.push_back(pool_words[index][j]);
      end
      next = 0;
      met = 0;
      tried = 0;
      foreach (other[i]) begin
        // a host word not remembered as uncorrectable
        for (int n = 0; n < host.size(); n++) begin
          found = env.log_recent.find_first_index(x) with (x == bw_env::log_pair(1'b1, host[next]));
          if (found.size() == 0) break;
          next = (next + 1) % host.size();
        end
        if (other[i] < host[next]) begin
          single_word = other[i];
          double_word = host[next];
        end else begin
          single_word = host[next];
          double_word = other[i];
        end
        found = env.log_recent.find_first_index(x) with (x == bw_env::log_pair(1'b1, double_word));
        if (found.size() != 0) continue;
        next = (next + 1) % host.size();
        label = $sformatf("sources, single at bank %0d address %0d, double at bank %0d address %0d",
                          int'(single_word >> 32), int'(single_word & 32'hFFFF_FFFF), int'(double_word >> 32),
                          int'(double_word & 32'hFFFF_FFFF));
        env.flip_word(int'(single_word >> 32), int'(single_word & 32'hFFFF_FFFF), '{0});
        env.flip_word(int'(double_word >> 32), int'(double_word & 32'hFFFF_FFFF), '{5, 9});
        env.wait_cycles(10);
        send_punted(label, index, int'(double_word >> 32));
        expect_counts(label, int'(single_word >> 32), 1, 0);
        expect_counts(label, int'(double_word >> 32), 0, 1);
        settle(label, entries);

        // the uncorrectable entry, and the correctable one unless both met in one cycle
        first = env.log_seen.size() - entries;
        bad = entries < 1 || entries > 2;
        saw_double = 0;
        for (int e = first; e < env.log_seen.size(); e++) begin
          if (env.log_seen[e] == double_word && env.log_seen_dbe[e]) saw_double = 1;
          else if (env.log_seen[e] != single_word || env.log_seen_dbe[e]) bad = 1;
        end
        if (bad || !saw_double) begin
          env.readback_errors++;
          if (saw_double)
            $display("ERROR: %s: %0d new log entries, one beside the uncorrectable word unexpected",
                     label, entries);
          else
            $display("ERROR: %s: %0d new log entries, the uncorrectable word not logged", label,
                     entries);
          for (int e = first; e < env.log_seen.size(); e++)
            $display("  got dbe %0d bank %0d address %0d", env.log_seen_dbe[e],
                     int'(env.log_seen[e] >> 32), int'(env.log_seen[e] & 32'hFFFF_FFFF));
        end
        if (entries == 1) met++;
        tried++;
        env.unflip_all();
      end
      $display("ecc_order: sources: %0d pairs, %0d logged the uncorrectable entry alone", tried, met);
      if (tried == 0) fail("sources: the header reads no bank outside the host table");
      steps++;
    endtask

    // -------------------------------------------------------------------------
    // Body
    // -------------------------------------------------------------------------

    virtual task body();
      int        index;
      int        base;
      int        used[$];
      int        free_way;
      int        low;
      int        high;
      int        host1;
      int        entries;
      int        widest;
      int        want_steps;
      int        banks[int];
      bit        overflow;

      make_tables();
      tgen.hosts(t, 400);
      load_tables();
      traffic.t = t;
      make_pool(300);
      env.sb.keep_results = 1;

      // clean start
      env.ecc_read_counts(env.count_sbe, env.count_dbe);
      env.ecc_drain_log("start", entries, overflow);
      if (entries != 0) fail($sformatf("%0d log entries before any flip", entries));

      index = pick_bucket(base, used);
      if (index < 0) $fatal(1, "no pool header reads a host bucket");
      host1 = first_at(index, BK_EM_H1);
      low = used.size() >= 2 ? used[0] : base;
      high = used.size() >= 2 ? used[used.size() - 1] : base + EM_WAYS - 1;
      bucket_step(index, base, used, low, high);

      free_way = base;
      while (free_way == low || free_way == high) free_way++;
      bank_step(index, BK_EM_H0, free_way, BK_EM_H1, host1 + 1);
      bank_step(index, BK_EM_H1, host1 + 2, BK_EM_HSTASH, 1);
      kind_step(index, BK_EM_H1, host1 + 3);

      // two member stages of one group, on builds with more than one
      if (bw_tables::member_stages() >= 2) begin
        index = -1;
        foreach (pool_words[i])
          if (index < 0 && first_at(i, int'(bk_ecmp(1))) >= 0) index = i;
        if (index < 0) begin
          fail("no pool header reads a group route");
        end else begin
          bank_step(index, int'(bk_ecmp(0)), first_at(index, int'(bk_ecmp(0))), int'(bk_ecmp(1)),
                    first_at(index, int'(bk_ecmp(1))));
        end
        want_steps = 6;
      end else begin
        $display("ecc_order: member stages: not run, the build has one member stage");
        want_steps = 5;
      end

      // the pool header on a host bucket that reads the most banks
      index = -1;
      widest = 0;
      foreach (pool_words[i]) begin
        banks.delete();
        foreach (pool_words[i][j]) banks[int'(pool_words[i][j] >> 32)] = 1;
        if (banks.exists(BK_EM_H0) && banks.size() > widest) begin
          widest = banks.size();
          index = i;
        end
      end
      $display("ecc_order: sources: header %0d reads %0d banks", index, widest);
      source_sweep(index);

      if (steps != want_steps) fail($sformatf("%0d of %0d steps ran", steps, want_steps));
    endtask
  endclass

  // ===========================================================================
  // Empty error log
  // ===========================================================================

  // ECC_LOG_HEAD reads zero whenever the log holds no entry: after each
  // reset, quiet or under traffic, and after the last pop. Every position of
  // the log takes an entry first, so that stale contents can show.
  class bw_test_ecc_log_empty extends bw_top_test;
    localparam int LOG_DEPTH = 16;
    localparam int QUIET_RESETS = 3;

    int next_port;

    function new();
      next_port = 0;
    endfunction

    task check_empty(string label);
      bit [31:0] head;
      bit [31:0] status;
      env.reg_read(R_ECC_LOG_STATUS, status);
      env.reg_read(R_ECC_LOG_HEAD, head);
      $display("ecc_log_empty: %s: ECC_LOG_HEAD %h ECC_LOG_STATUS %h", label, head, status);
      if (status[8:0] != 0)
        fail($sformatf("%s: ECC_LOG_STATUS %h, expected level 0 and no overflow", label, status));
      if (head != 0)
        fail($sformatf("%s: ECC_LOG_HEAD reads %h with the log empty, expected 00000000", label,
                       head));
    endtask

    // Errors in the profile words of count new ports, each read by one header
    // in turn, and the entries they leave in the log, oldest first
    task raise(int count, bit dbe, output bit [31:0] entries[$]);
      int        row;
      int        checked;
      bit [31:0] entry;
      entries.delete();
      for (int i = 0; i < count; i++) begin
        row = int'({env.builder.epoch[0], 6'(next_port)});
        env.flip(BK_PROFILE, row, dbe ? 2 : 1);
        // The result is awaited by the scoreboard count, because a header
        // held by the driver is in neither queue that drain_results watches.
        checked = env.sb.checked;
        env.offer(plain(next_port, 1'b0, tgen.random_addr(1'b0), tgen.random_addr(1'b0), 6,
                        env.rng.range(1024, 65535), 80));
        while (env.sb.checked == checked) @(posedge env.vif.clk);
        entry = '0;
        entry[0] = 1'b1;
        entry[1] = dbe;
        entry[8:2] = 7'(BK_PROFILE);
        entry[28:9] = 20'(row);
        entries.push_back(entry);
        next_port++;
      end
      env.wait_cycles(20);
      env.unflip_all();
    endtask

    // Pop every entry held, each compared with the one expected
    task pop_all(string label, bit [31:0] entries[$]);
      bit [31:0] head;
      bit [31:0] status;
      int        level;
      level = entries.size() > LOG_DEPTH ? LOG_DEPTH : entries.size();
      env.reg_read(R_ECC_LOG_STATUS, status);
      if (int'(status[7:0]) != level || status[8] != (entries.size() > LOG_DEPTH))
        fail($sformatf("%s: ECC_LOG_STATUS %h, expected level %0d overflow %0d", label, status,
                       level, entries.size() > LOG_DEPTH));
      for (int i = 0; i < level; i++) begin
        env.ecc_pop_log(label, head);
        if (head[28:0] != entries[i][28:0])
          fail($sformatf("%s: entry %0d reads %h, expected %h", label, i, head, entries[i]));
      end
      check_empty({label, ", last entry popped"});
    endtask

    virtual task body();
      bw_tables  t;
      bit [31:0] entries[$];

      env.flip_trace = $test$plusargs("flip_trace");
      check_empty("first reset");
      for (int i = 1; i <= QUIET_RESETS; i++) begin
        reset(env.rng.range(3, 40), 1'b1);
        env.wait_ready();
        check_empty($sformatf("quiet reset %0d", i));
      end

      // past overflow, so that every position has held an entry
      t = small_tables();
      load_traffic(t);
      raise(LOG_DEPTH + 4, 1'b0, entries);
      pop_all("correctable, overflow", entries);
      raise(3, 1'b1, entries);
      pop_all("uncorrectable", entries);

      // entries waiting in the log at a reset under traffic
      raise(5, 1'b0, entries);
      reset_in_traffic(t);
      check_empty("reset under traffic");

      t = small_tables();
      load_traffic(t);
      raise(2, 1'b1, entries);
      pop_all("after the reset", entries);
      traffic_run(200);
    endtask
  endclass

  // ===========================================================================
  // Register reset values after resets with full storage
  // ===========================================================================

  // Register Map section 2 gives the reset values. The identification,
  // version and Toeplitz key values are those of that table.
  class bw_test_reg_reset extends bw_top_test;
    localparam int RULE_A = 1001;
    localparam int RULE_B = 2002;
    bit [31:0] tkey_reset[10] = '{32'h6d5a56da, 32'h255b0ec2, 32'h4167253d, 32'h43a38fb0, 32'hd0ca2bcb,
                                  32'hae7b30b4, 32'h77cb2da3, 32'h8030f20c, 32'h6a42b73b, 32'hbeac01fa};

    task expect_reg(string label, bit [11:0] addr, bit [31:0] want, bit [31:0] mask = '1);
      bit [31:0] got;
      env.reg_read(addr, got);
      if ((got & mask) != (want & mask))
        fail($sformatf("%s: register %h reads %h, expected %h (mask %h)", label, addr, got, want, mask));
    endtask

    task check_all(string label);
      bit [127:0] words[$];
      bit [1:0]   resp;
      bit [31:0]  d;
      expect_reg(label, 12'h000, 32'h42574143);
      expect_reg(label, 12'h004, 32'h00010000);
      expect_reg(label, 12'h020, 32'h1);
      expect_reg(label, 12'h024, 32'h1);   // init_done after wait_ready
      for (int a = 'h028; a <= 'h044; a += 4) expect_reg(label, 12'(a), 0);
      for (int n = 0; n < 10; n++) expect_reg(label, 12'('h080 + 4 * n), tkey_reset[n]);
      for (int a = 'h100; a <= 'h114; a += 4) expect_reg(label, 12'(a), 0);
      for (int e = 0; e <= 16; e++) expect_reg(label, 12'('h180 + 4 * e), 0);
      for (int a = 'h200; a <= 'h218; a += 4) expect_reg(label, 12'(a), 0);
      for (int a = 'h300; a <= 'h308; a += 4) expect_reg(label, 12'(a), 0);
      // ECC_COUNT of every bank number
      for (int b = 0; b < 128; b++) begin
        env.reg_write(R_ECC_COUNT_SEL, 32'(b));
        expect_reg($sformatf("%s bank %0d", label, b), R_ECC_COUNT, 0);
      end
      env.reg_write(R_ECC_COUNT_SEL, 0);
      // empty read-back window
      env.axi.read_burst(16'h1000, 4, words, resp);
      if (resp != 2'b00) fail($sformatf("%s: empty read-back window answered %0d", label, resp));
      foreach (words[i]) if (words[i] != '0)
        fail($sformatf("%s: empty read-back beat %0d reads %h", label, i, words[i]));
      env.axi.read_burst(16'h0000, 2, words, resp);   // outside the window
      foreach (words[i]) if (words[i] != '0)
        fail($sformatf("%s: discarded read beat %0d reads %h", label, i, words[i]));
      // unknown register address reads zero
      begin
        bit [1:0] r;
        env.axil.read(12'h3F0, d, r);
        if (d != 0 || r != 2'b10) fail($sformatf("%s: unknown address %h resp %0d", label, d, r));
      end
      // snapshots of the rules hit before the reset read zero
      for (int i = 0; i < 3; i++) begin
        int rules[3];
        bit [31:0] lo, hi;
        rules = '{RULE_A, RULE_B, 7};
        env.reg_write(R_RULE_SEL, 32'(rules[i]));
        env.wait_cycles(100);
        env.reg_read(R_RULE_CNT_LO, lo);
        env.reg_read(R_RULE_CNT_HI, hi);
        if (!hi[31] || lo != 0 || hi[15:0] != 0)
          fail($sformatf("%s: rule %0d snapshot %h %h after reset", label, rules[i], hi, lo));
      end
      $display("reg_reset: %s checked", label);
    endtask

    task fill_storage();
      bw_tables t;
      bw_acl_rule_t r;
      bit [31:0] st;
      int waited;
      t = vrf3_tables();
      ports_on_acl(t, 0);
      t.acl[0].push_back(dport_rule(RULE_A, ACT_PERMIT, 53, 53));
      r = dport_rule(RULE_B, ACT_PERMIT, 0, 0);
      r.dport = '0;
      t.acl[0].push_back(r);
      load_traffic(t);
      for (int i = 0; i < 300; i++) env.offer(plain(i % 64, 1'b0, tgen.random_addr(1'b0),
                                                     tgen.random_addr(1'b0), 17, 4000 + i, i % 2 ? 53 : 80));
      env.drain_results();
      // read-back queue filled and left unread
      for (int i = 0; i < 12; i++) env.builder.read(BK_PROFILE, i);
      env.send_commands();
      waited = 0;
      do begin env.reg_read(R_STATUS, st); waited++; end while (st[23:16] < 24 && waited < 2000);
      if (st[23:16] < 24) fail($sformatf("read-back level %0d before the reset", st[23:16]));
      env.reg_write(R_IRQ_ENABLE, 32'h7F);
      env.reg_write(R_ECC_COUNT_SEL, 32'd3);
      env.reg_write(R_RULE_SEL, 32'(RULE_A));
      env.wait_cycles(100);
      env.reg_read(R_RULE_CNT_LO, st);
      if (st == 0) fail($sformatf("rule %0d not counted before the reset", RULE_A));
      env.reg_write(R_SCRUB_POS, 32'h0300_0005);
      env.reg_write(R_TOEPLITZ_KEY0, 32'h12345678);
    endtask

    virtual task body();
      check_all("first reset");
      for (int i = 0; i < 3; i++) begin
        fill_storage();
        reset(env.rng.range(3, 40), 1'b1);
        env.wait_ready();
        check_all($sformatf("reset %0d with full storage", i));
      end
    endtask
  endclass

  // ===========================================================================
  // Programmable Toeplitz key
  // ===========================================================================

  // The register map allows a key change only with no header in flight, so
  // each key is written on idle input, and the results of each phase are
  // checked against the key written before it.
  class bw_test_toeplitz_key extends bw_top_test;
    localparam int KEY_REGS = 10;

    bw_tables    t;
    bw_ref_model rss;
    bit [319:0]  key;
    int          headers;

    function new();
      rss = new();
    endfunction

    function bit [31:0] key_word(bit [319:0] value, int n);
      return value[319-32*n-:32];
    endfunction

    task check_key(string when);
      bit [31:0] data;
      for (int n = 0; n < KEY_REGS; n++) begin
        env.reg_read(R_TOEPLITZ_KEY0 + 12'(4 * n), data);
        if (data != key_word(key, n))
          fail($sformatf("TOEPLITZ_KEY%0d reads %h %s, expected %h",
                         n, data, when, key_word(key, n)));
      end
    endtask

    function bit [319:0] random_key();
      return {env.rng.bits128(), env.rng.bits128(), env.rng.next32(), env.rng.next32()};
    endfunction

    task write_key(bit [319:0] value);
      key = value;
      for (int n = 0; n < KEY_REGS; n++)
        env.reg_write(R_TOEPLITZ_KEY0 + 12'(4 * n), key_word(key, n));
    endtask

    // one register written with some byte strobes only
    task write_bytes(int n, bit [31:0] data, bit [3:0] strobe);
      bit [1:0]  resp;
      bit [31:0] word;
      env.axil.write(R_TOEPLITZ_KEY0 + 12'(4 * n), data, resp, strobe);
      if (resp != 2'b00) fail($sformatf("TOEPLITZ_KEY%0d write answered %0d", n, resp));
      word = key_word(key, n);
      for (int b = 0; b < 4; b++) if (strobe[b]) word[8*b+:8] = data[8*b+:8];
      key[319-32*n-:32] = word;
    endtask

    // every route an ECMP group and every group full, so that most results
    // take their member from the hash
    function bw_tables group_tables();
      bw_tables   tables;
      bw_route_t  route;
      bw_member_t entry;
      tables = tgen.make(60, 30, 10, 10, 8);
      route.valid = 1'b1;
      route.is_group = 1'b1;
      foreach (tables.prefixes[i]) begin
        route.id = NH_W'(tgen.groups[env.rng.range(0, tgen.groups.size() - 1)]);
        tables.prefixes[i].route = route;
      end
      foreach (tables.hosts[i]) begin
        route.id = NH_W'(tgen.groups[env.rng.range(0, tgen.groups.size() - 1)]);
        tables.hosts[i].route = route;
      end
      foreach (tgen.vrfs[i]) begin
        route.id = NH_W'(tgen.groups[env.rng.range(0, tgen.groups.size() - 1)]);
        tables.vrf_word[tgen.vrfs[i]].v4_default = route;
        route.id = NH_W'(tgen.groups[env.rng.range(0, tgen.groups.size() - 1)]);
        tables.vrf_word[tgen.vrfs[i]].v6_default = route;
      end
      foreach (tgen.groups[g]) begin
        for (int i = 0; i < MEMBERS_MAX; i++) begin
          if (!bw_tables::member_present(i)) continue;
          entry.valid = 1'b1;
          entry.nh = NH_W'(env.rng.range(1, 65535));
          entry.replica = 8'(env.rng.range(0, 3));
          tables.set_member(tgen.groups[g], i, entry);
        end
      end
      return tables;
    endfunction

    // Random headers against the current key. Each result is checked by the
    // scoreboard, and the results are also compared with the reset key, which
    // must move hashes and member choices when the key differs from it.
    task phase(string label, int count);
      bw_hdr_item items[$];
      bw_expect   e;
      bw_result_t got;
      int         group_results;
      int         hash_moved;
      int         member_moved;
      int         first;

      first = env.sb.checked;
      env.sb.keep_results = 1;
      for (int i = 0; i < count; i++) begin
        bw_hdr_item item;
        item = env.gen.make(traffic.next());
        env.offer_item(item);
        items.push_back(item);
      end
      env.drain_results();

      group_results = 0;
      hash_moved = 0;
      member_moved = 0;
      foreach (items[i]) begin
        if (!env.sb.kept.exists(items[i].serial)) begin
          fail($sformatf("no result kept for header %0d", items[i].serial));
          continue;
        end
        got = env.sb.kept[items[i].serial];
        e = rss.predict(items[i], t);
        if (got.ecmp_v && got.nh_v) group_results++;
        if (got.hash != e.result.hash) hash_moved++;
        if (got.ecmp_v && got.nh_v && got.member != e.result.member) member_moved++;
      end
      env.sb.kept.delete();
      $display("toeplitz_key: %s: key %h", label, key);
      $display("toeplitz_key: %s: %0d results checked, %0d from a group member, against the reset key %0d hashes and %0d members differ",
               label, env.sb.checked - first, group_results, hash_moved, member_moved);
      if (env.sb.checked - first != count || group_results == 0)
        fail($sformatf("%s: %0d of %0d results, %0d from a group member",
                       label, env.sb.checked - first, count, group_results));
      if (key != RSS_KEY && (hash_moved == 0 || member_moved == 0))
        fail($sformatf("%s: the new key changed no hash or no member choice", label));
    endtask

    virtual task body();
      int        n;
      bit [31:0] data;
      bit [3:0]  strobe;

      if (!$value$plusargs("headers=%d", headers)) headers = 1000;
      t = group_tables();
      load_traffic(t);
      env.hdr.gap_pct = 20;
      env.mon.stall_pct = 10;

      // reset key
      key = RSS_KEY;
      check_key("after reset");
      phase("reset key", headers / 4);

      // a random key, written with no header in flight
      write_key(random_key());
      check_key("after the first key");
      env.sb.model.set_key(key);
      phase("first key", headers);

      // a second key, one register of it through byte strobes
      write_key(random_key());
      n = env.rng.range(0, KEY_REGS - 1);
      data = env.rng.next32();
      strobe = 4'(env.rng.range(1, 14));
      write_bytes(n, data, strobe);
      $display("toeplitz_key: TOEPLITZ_KEY%0d written with %h under strobes %b", n, data, strobe);
      check_key("after the second key");
      env.sb.model.set_key(key);
      phase("second key", headers);

      // reset brings back the RSS key
      reset(5);
      env.forget();
      env.wait_ready();
      key = RSS_KEY;
      check_key("after the second reset");
      env.load(t);
      phase("reset key again", headers / 4);
    endtask
  endclass

  // ===========================================================================
  // Bank access stages
  // ===========================================================================

  // access cycles of a bank in this build, from its RAM geometry
  function automatic int bank_access(int bank);
    /* verilator no_inline_task */
    int rows;
    rows = bank_ram_rows(BW_CFG_BUILD, bank);
    if (rows == 0) return 1;
    return tbl_lat(bank, rows, bank_width(BANK_W'(bank)), bank_ram_cols(bank));
  endfunction

  class bw_test_stage_write extends bw_top_test;
    // shared with the stream watcher, which a forked process runs
    longint accepts[$];
    longint gaps[$];
    bit     watching;

    // Headers that all read one word are offered back to back while a write
    // to that word passes through its maintenance slot. With the scrubber
    // off and no other command queued, the slot is the only cycle in which
    // a waiting header is not accepted, so the headers on either side of it
    // are the last to see the old word and the first to see the new one.
    task write_between(string label, int bank, int addr, bit [WORD_W-1:0] word, bw_tables after,
                       bw_hdr_spec spec);
      bw_hdr_item items[$];
      bw_hdr_item item;
      bit [31:0]  slots[2];
      int         epoch;
      int         index;
      longint     slot;
      bw_tables   earlier;
      bw_expect   expect_a;
      bw_expect   expect_b;
      bw_expect   unchanged_b;
      bw_result_t got_a;
      bw_result_t got_b;

      epoch = env.builder.epoch;
      env.axi.wait_idle();
      env.reg_read(R_MSLOT_LO, slots[0]);

      // admissions and refused cycles of the stream
      accepts.delete();
      gaps.delete();
      watching = 1;
      fork
        while (watching) begin
          @(posedge env.vif.clk);
          if (env.vif.rst_n && env.vif.s_hdr_tvalid) begin
            if (env.vif.s_hdr_tready) begin
              accepts.push_back(longint'(env.vif.cycle));
            end else begin
              gaps.push_back(longint'(env.vif.cycle));
              if (gaps.size() == 1) env.sb.edit(epoch, longint'(env.vif.cycle), after);
            end
          end
        end
      join_none
      for (int i = 0; i < 200; i++) begin
        item = env.gen.make(spec);
        env.offer_item(item);
        items.push_back(item);
      end

      // the write goes in while headers keep arriving
      while (accepts.size() < 40) @(posedge env.vif.clk);
      env.builder.write(bank, addr, word, 1);
      env.send_commands();
      env.axi.wait_idle();
      env.drain_results();
      watching = 0;
      env.reg_read(R_MSLOT_LO, slots[1]);

      $display("stage_write: %s, bank %0d row %0d (%0d access cycles), %0d headers, refused cycles %p, %0d slots",
               label, bank, addr, bank_access(bank), accepts.size(), gaps, slots[1] - slots[0]);
      if (gaps.size() != 1 || slots[1] - slots[0] != 1) begin
        fail($sformatf("%s: %0d refused cycles and %0d maintenance slots for one write",
                       label, gaps.size(), slots[1] - slots[0]));
        return;
      end
      slot = gaps[0];
      index = 0;
      while (index < accepts.size() && accepts[index] < slot) index++;
      if (index == 0 || index >= accepts.size() || accepts[index - 1] != slot - 1 ||
          accepts[index] != slot + 1 || accepts.size() != items.size()) begin
        fail($sformatf("%s: the slot at cycle %0d is not between two adjacent admissions",
                       label, slot));
        return;
      end

      // header A before the slot, header B after it
      earlier = env.sb.tables_at(epoch, slot);
      expect_a = env.sb.model.predict(items[index - 1], earlier);
      expect_b = env.sb.model.predict(items[index], after);
      unchanged_b = env.sb.model.predict(items[index], earlier);
      if (((expect_b.result ^ unchanged_b.result) & expect_b.care) == 0)
        fail($sformatf("%s: the write does not change the result of the lookup", label));
      if (!env.sb.kept.exists(items[index - 1].serial) || !env.sb.kept.exists(items[index].serial)) begin
        fail($sformatf("%s: no result kept for the headers around the slot", label));
        return;
      end
      got_a = env.sb.kept[items[index - 1].serial];
      got_b = env.sb.kept[items[index].serial];
      bw_scoreboard::show_result($sformatf("stage_write: %s, A admitted %0d", label, slot - 1), got_a);
      bw_scoreboard::show_result($sformatf("stage_write: %s, B admitted %0d", label, slot + 1), got_b);
      if (((got_a ^ expect_a.result) & expect_a.care) != 0)
        fail($sformatf("%s: header A, admitted before the slot, does not see the old word", label));
      if (((got_b ^ expect_b.result) & expect_b.care) != 0)
        fail($sformatf("%s: header B, admitted after the slot, does not see the new word", label));
    endtask

    virtual task body();
      bw_tables        t;
      bw_tables        after;
      bw_em_host_t     h;
      bw_em_host_t     entry;
      bw_acl_rule_t    r;
      bw_acl_rule_t    leaf;
      bw_lpm_l0_walk_t l0_walk;
      bw_lpm_l0_pfx_t  l0_pfx;
      bit [WORD_W-1:0] word;
      int              epoch;
      int              bank;
      int              addr;
      int              found;

      env.sb.keep_results = 1;
      env.hdr.gap_pct = 0;
      env.mon.stall_pct = 0;

      // one /8 prefix, one host route and one ACL rule on dport 4000
      t = vrf3_tables();
      ports_on_acl(t, 0);
      t.prefixes.push_back(route_prefix(3, 1'b0, 8, 128'h0A << 120, nh_route(100)));
      h = host_route(3, 1'b0, 128'hC0A8_0707 << 96, 200);
      t.hosts.push_back(h);
      r = dport_rule(7, ACT_DENY, 4000, 4000);
      r.qos = 3'd2;
      t.acl[0].push_back(r);
      env.load(t);
      epoch = env.builder.epoch;

      // level 0: the prefix word of 10/8 cleared, so the VRF default applies
      addr = bw_builder::l0_addr(epoch[0], 1'b0, VRF_W'(3), 8'h0A);
      l0_walk = bw_lpm_l0_walk_t'(env.builder.stored(BK_LPM_L0, addr));
      l0_pfx = bw_lpm_l0_pfx_t'(env.builder.stored(BK_LPM_L0P, addr));
      if (!l0_pfx.best_v || l0_walk.child_v)
        fail("the level-0 row of 10.0.0.0/8 holds no result of its own");
      after = t.copy();
      after.prefixes.delete(0);
      write_between("level 0", BK_LPM_L0P, addr, '0, after,
                    plain(5, 1'b0, 128'h0B00_0001 << 96, 128'h0A01_0203 << 96, 17, 1000, 80));
      t = after;

      // EM host: the live entry rewritten with another route
      found = 0;
      foreach (env.builder.shadow[k]) begin
        if (int'(k >> 32) != BK_EM_H0 && int'(k >> 32) != BK_EM_H1 &&
            int'(k >> 32) != BK_EM_HSTASH) continue;
        entry = bw_em_host_t'(env.builder.shadow[k][$bits(bw_em_host_t)-1:0]);
        if (!entry.live[epoch[0]] || entry.vrf != h.vrf || entry.ipv6 != h.ipv6 || entry.dst != h.dst)
          continue;
        found++;
        bank = int'(k >> 32);
        addr = int'(k & 32'hFFFF_FFFF);
        word = env.builder.shadow[k];
      end
      if (found != 1 || bank == BK_EM_HSTASH) begin
        fail($sformatf("the host entry is in %0d places, last in bank %0d", found, bank));
      end else begin
        entry = bw_em_host_t'(word[$bits(bw_em_host_t)-1:0]);
        entry.route.id = 16'd201;
        word[$bits(bw_em_host_t)-1:0] = entry;
        after = t.copy();
        after.hosts[0].route.id = 16'd201;
        write_between("EM host", bank, addr, word, after,
                      plain(9, 1'b0, 128'h0B00_0002 << 96, h.dst, 17, 1000, 80));
        t = after;
      end

      // ACL leaf: the rule's only slot rewritten with another action
      found = 0;
      for (int s = 0; s < ACL_SLOTS; s++) begin
        foreach (env.builder.shadow[k]) begin
          if (int'(k >> 32) != int'(bk_acl_leaf(s))) continue;
          leaf = bw_acl_rule_t'(env.builder.shadow[k][$bits(bw_acl_rule_t)-1:0]);
          if (!leaf.valid || leaf.rule != r.rule) continue;
          found++;
          bank = int'(k >> 32);
          addr = int'(k & 32'hFFFF_FFFF);
          word = env.builder.shadow[k];
        end
      end
      if (found != 1) begin
        fail($sformatf("rule %0d is in %0d leaf words", r.rule, found));
      end else begin
        leaf = bw_acl_rule_t'(word[$bits(bw_acl_rule_t)-1:0]);
        leaf.action = ACT_PERMIT;
        leaf.qos = 3'd5;
        word[$bits(bw_acl_rule_t)-1:0] = leaf;
        after = t.copy();
        after.acl[0][0].action = ACT_PERMIT;
        after.acl[0][0].qos = 3'd5;
        write_between("ACL leaf", bank, addr, word, after,
                      plain(12, 1'b0, 128'h0B00_0003 << 96, 128'h0A01_0203 << 96, 6, 1000, 4000));
      end
    endtask
  endclass

  class bw_test_readback_mixed extends bw_top_test;
    bit reading;

    // Reads in the given order while headers are admitted. Records must come
    // back in command order with the words that were written.
    task read_back(string label, int order_bank[$], int order_row[$], output int mismatches);
      bit [127:0]      head;
      bit [127:0]      data[$];
      bit              ok;
      bit [WORD_W-1:0] want;
      bit [WORD_W-1:0] got;
      int              bank;
      int              row;

      foreach (order_bank[i]) env.builder.read(order_bank[i], order_row[i]);
      reading = 1;
      fork
        while (reading) begin
          if (env.hdr.queue.size() < 16) env.offer(traffic.next());
          @(posedge env.vif.clk);
        end
      join_none
      env.send_commands();
      mismatches = 0;
      foreach (order_bank[i]) begin
        env.read_record(head, data, ok);
        if (!ok) begin
          fail($sformatf("%s: read-back record %0d of %0d never came",
                         label, i, order_bank.size()));
          break;
        end
        bank = int'(head[119:113]);
        row = int'(head[111:92]);
        if (bank != order_bank[i] || row != order_row[i]) begin
          mismatches++;
          env.readback_errors++;
          if (mismatches <= 8)
            $display("ERROR: %s: record %0d is bank %0d row %0d, expected bank %0d row %0d", label, i,
                     bank, row, order_bank[i], order_row[i]);
          continue;
        end
        if (head[126] || head[125] || data.size() != bank_beats(BANK_W'(bank))) begin
          mismatches++;
          env.readback_errors++;
          if (mismatches <= 8)
            $display("ERROR: %s: record %0d of bank %0d row %0d: sbe %0d dbe %0d, %0d data words",
                     label, i, bank, row, head[126], head[125], data.size());
          continue;
        end
        want = env.builder.stored(bank, row);
        got = bw_env::record_word(bank, data);
        if (got != want) begin
          mismatches++;
          env.readback_errors++;
          if (mismatches <= 8)
            $display("ERROR: %s: read-back bank %0d row %0d\n  expected %h\n  observed %h", label,
                     bank, row, want, got);
        end
      end
      reading = 0;
      env.drain_results();
    endtask

    // Reads of banks with different access cycles, queued back to back and
    // alternating between the banks
    virtual task body();
      bw_tables t;
      int       banks[$];
      int       rows[int][$];
      int       order_bank[$];
      int       order_row[$];
      int       latencies[int];
      int       mismatches;
      int       per_bank;

      if (!$value$plusargs("reads_per_bank=%d", per_bank)) per_bank = 16;
      t = sized_tables();
      load_traffic(t);
      env.hdr.gap_pct = 30;
      env.mon.stall_pct = 10;

      banks = '{BK_LPM_L0, int'(bk_lpm_node(1, 1'b0)), BK_EM_H0, BK_PROFILE, int'(bk_ecmp(0)),
                BK_VRF, int'(bk_lpm_node(2, 1'b0)), BK_EM_F1, BK_LPM_RES, BK_ACL_ROOT,
                int'(bk_acl_leaf(0)), int'(bk_lpm_node(4, 1'b1)), BK_EM_H1, int'(bk_acl_node(1)),
                BK_LPM_L0P, int'(bk_lpm_pfx(1, 1'b0)), int'(bk_lpm_pfx(2, 1'b0)),
                int'(bk_lpm_pfx(4, 1'b1)), int'(bk_lpm_node(1, 1'b1)), int'(bk_lpm_pfx(3, 1'b0)),
                int'(bk_lpm_pfx(3, 1'b1))};
      foreach (env.builder.shadow[k]) rows[int'(k >> 32)].push_back(int'(k & 32'hFFFF_FFFF));
      foreach (banks[i]) begin
        latencies[bank_access(banks[i])] = 1;
        $display("readback_mixed: bank %0d, %0d access cycles, %0d words written", banks[i],
                 bank_access(banks[i]), rows.exists(banks[i]) ? rows[banks[i]].size() : 0);
      end
      if (latencies.size() < 2) fail("every bank read has the same access cycles in this build");

      // round robin over the banks, written words in random order
      foreach (banks[i]) if (rows.exists(banks[i])) rows[banks[i]].shuffle();
      for (int n = 0; n < per_bank; n++) begin
        foreach (banks[i]) begin
          if (!rows.exists(banks[i]) || rows[banks[i]].size() <= n) continue;
          order_bank.push_back(banks[i]);
          order_row.push_back(rows[banks[i]][n]);
        end
      end
      read_back("readback_mixed", order_bank, order_row, mismatches);
      $display("readback_mixed: %0d reads over %0d banks with %0d access latencies, %0d wrong",
               order_bank.size(), banks.size(), latencies.size(), mismatches);
    endtask
  endclass

  // Every walk and prefix array of the trie, those of both families in
  // stages 1 to 3, at rows that hold a node or a level-0 row, and the result
  // array, read through the command port under traffic. A walk word and the
  // prefix word of its row are read back to back. The last stage of a family
  // has only its prefix array.
  class bw_test_readback_trie extends bw_test_readback_mixed;
    virtual task body();
      bw_tables t;
      int       rows[int][$];
      int       order_bank[$];
      int       order_row[$];
      int       read_banks[int];
      int       arrays[$];
      int       mismatches;
      int       per_level;

      if (!$value$plusargs("reads_per_bank=%d", per_level)) per_level = 6;
      t = sized_tables();
      for (int f = 0; f < 2; f++)
        for (int n = 0; n < 3; n++)
          deep_chain(t, int'(t.profile[n].vrf), 1'(f), tgen.random_addr(1'(f)));
      load_traffic(t);
      env.hdr.gap_pct = 30;
      env.mon.stall_pct = 10;

      foreach (env.builder.shadow[k]) rows[int'(k >> 32)].push_back(int'(k & 32'hFFFF_FFFF));

      // rows of level 0 and of every node stage of each family
      for (int level = 0; level <= LPM_STAGES; level++) begin
        for (int f = 0; f < 2; f++) begin
          int walk;
          int pfx;
          int key_bank;
          if (level == 0 && f == 1) continue;
          if (level > 0 && level > trie_last_stage(f[0])) continue;
          walk = level == 0 ? int'(BK_LPM_L0) :
              (trie_has_walk(level, f[0]) ? trie_walk_bank(level, f[0]) : -1);
          pfx = level == 0 ? int'(BK_LPM_L0P) : trie_pfx_bank(level, f[0]);
          key_bank = walk >= 0 ? walk : pfx;
          if (!rows.exists(key_bank)) begin
            fail($sformatf("readback_trie: no word written to bank %0d", key_bank));
            continue;
          end
          rows[key_bank].shuffle();
          foreach (rows[key_bank][i]) begin
            if (i >= per_level) break;
            if (walk >= 0) begin
              order_bank.push_back(walk);
              order_row.push_back(rows[key_bank][i]);
              read_banks[walk] = 1;
            end
            order_bank.push_back(pfx);
            order_row.push_back(rows[key_bank][i]);
            read_banks[pfx] = 1;
          end
        end
      end
      rows[BK_LPM_RES].shuffle();
      for (int i = 0; i < per_level && i < rows[BK_LPM_RES].size(); i++) begin
        order_bank.push_back(BK_LPM_RES);
        order_row.push_back(rows[BK_LPM_RES][i]);
      end

      // every array of the build is read, the left-out walk arrays never
      arrays = trie_arrays();
      foreach (arrays[i])
        if (!read_banks.exists(arrays[i]))
          fail($sformatf("readback_trie: array bank %0d is not read", arrays[i]));
      foreach (read_banks[b])
        if (is_lpm_absent_bank(b)) fail($sformatf("readback_trie: absent bank %0d is read", b));
      read_back("readback_trie", order_bank, order_row, mismatches);
      $display("readback_trie: %0d reads of %0d trie arrays and the result array, %0d wrong",
               order_bank.size(), read_banks.size(), mismatches);
    endtask
  endclass

  // Every version changes EM entries and version-addressed words, and those
  // writes are sent first after the previous commit, ahead of any trie or
  // ACL graph rows. The rate of the throughput test must hold.
  class bw_test_commit_writes extends bw_test_throughput;
    static function bit first_group(int bank);
      if (bank == BK_PROFILE || bank == BK_VRF || bank == BK_LPM_L0 || bank == BK_LPM_L0P ||
          bank == BK_ACL_ROOT) return 1;
      if (bank >= BK_EM_H0 && bank <= BK_EM_FSTASH) return 1;
      if (bank >= BK_ACL_DESC0 && bank < BK_ACL_DESC0 + ACL_LEVELS) return 1;
      return bank >= BK_ECMP0 && bank < BK_ECMP0 + ECMP_STAGES;
    endfunction

    virtual function bw_tables next_version(bw_tables base, int serial);
      bw_tables next;
      int       index;
      int       vrf;
      int       table_id;
      next = tgen.mutate(base, 4);
      vrf = tgen.vrfs[serial % tgen.vrfs.size()];
      next.vrf_word[vrf].v4_default = tgen.random_route();
      if (serial % 2 == 1 && next.prefixes.size() != 0) begin
        index = env.rng.range(0, next.prefixes.size() - 1);
        next.prefixes[index].route = tgen.random_route();
      end
      table_id = serial % 3;
      if (serial % 4 == 3 && next.acl[table_id].size() != 0) begin
        index = env.rng.range(0, next.acl[table_id].size() - 1);
        next.acl[table_id][index].qos = next.acl[table_id][index].qos + 3'd1;
      end
      return next;
    endfunction

    // EM and version-addressed commands first, then the other rows, then the
    // commit, each group in the builder's order
    virtual function void order_commands();
      bw_cmd first[$];
      bw_cmd rows[$];
      bw_cmd last[$];
      foreach (env.builder.out[i]) begin
        if (env.builder.out[i].opcode == OP_WRITE || env.builder.out[i].opcode == OP_MOVE) begin
          if (first_group(env.builder.out[i].bank)) first.push_back(env.builder.out[i]);
          else rows.push_back(env.builder.out[i]);
        end else begin
          last.push_back(env.builder.out[i]);
        end
      end
      env.builder.out = {first, rows, last};
    endfunction

    virtual task body();
      int  after_commit;
      int  commits;
      int  kinds[string];
      bit  open;
      super.body();

      // writes that the command port took right after each commit
      after_commit = 0;
      commits = 0;
      open = 0;
      foreach (env.axi.seen[i]) begin
        if (env.axi.seen[i].opcode == OP_COMMIT) begin
          commits++;
          open = 1;
        end else if (open && env.axi.seen[i].opcode == OP_WRITE && first_group(env.axi.seen[i].bank)) begin
          after_commit++;
          if (env.axi.seen[i].bank >= BK_EM_H0 && env.axi.seen[i].bank <= BK_EM_FSTASH) kinds["EM"]++;
          else if (env.axi.seen[i].bank >= BK_ECMP0) kinds["ECMP"]++;
          else if (env.axi.seen[i].bank == BK_LPM_L0 || env.axi.seen[i].bank == BK_LPM_L0P)
            kinds["level 0"]++;
          else if (env.axi.seen[i].bank == BK_ACL_ROOT) kinds["ACL root"]++;
          else if (env.axi.seen[i].bank == BK_VRF) kinds["VRF"]++;
          else kinds["profile"]++;
        end else if (env.axi.seen[i].opcode == OP_WRITE) begin
          open = 0;
        end
      end
      $display("commit_writes: %0d commits, %0d writes to EM and version-addressed words right after them %p",
               commits, after_commit, kinds);
      if (commits < 2 || after_commit < commits || !kinds.exists("EM") || !kinds.exists("VRF"))
        fail("the writes after the commits do not cover EM and version-addressed words");
    endtask
  endclass

  // The scrubber alone, under headers offered every cycle
  class bw_test_scrub_load extends bw_scrub_test;
    // Slots of two clean words are the later of SLOT and the return plus
    // three cycles apart (ECC unit, section 4.3).
    virtual function int word_cost(int word);
      int back;
      back = scrub_return(bank_of(word)) + 3;
      return back > SLOT ? back : SLOT;
    endfunction

    // SCRUB_POS moves at each return, so a word stays for the slot interval
    // of the word before it and the difference of the two returns
    function longint stay_limit(int word);
      int previous;
      previous = word == 0 ? pass_words() - 1 : word - 1;
      return word_cost(previous) + scrub_return(bank_of(word)) - scrub_return(bank_of(previous));
    endfunction

    // SCRUB_POS with the pass count read on either side, retried across a wrap
    task sample(output bw_scrub_sample s, output int passes);
      bit [31:0] passes_first;
      bit [31:0] passes_again;
      bit [31:0] data;
      s = new();
      do begin
        env.reg_read(R_SCRUB_PASSES, passes_first);
        s.issued = longint'(env.vif.cycle);
        env.reg_read(R_SCRUB_POS, data);
        s.answered = longint'(env.vif.cycle);
        env.reg_read(R_SCRUB_PASSES, passes_again);
      end while (passes_first != passes_again);
      passes = int'(passes_again);
      s.word = position_word(data);
    endtask

    virtual task body();
      bw_tables       t;
      bw_scrub_sample chain[$];
      int             pass_of[$];
      bw_scrub_sample s;
      int             passes;
      int             count;
      bit [31:0]      slots[2];
      longint         window;
      longint         span;
      longint         hold;
      longint         longest;
      longint         longest_limit;
      longint         limit;
      int             walked;
      int             needed;
      int             run;
      int             over;

      if (!$value$plusargs("headers=%d", count)) count = 20000;
      t = tgen.make(100, 60, 40, 40, 16);
      load_traffic(t);
      traffic.fault_pct = 2;
      env.hdr.gap_pct = 0;
      env.mon.stall_pct = 0;
      env.axi.wait_idle();

      env.reg_write(R_CTRL, 32'h3);
      for (int i = 0; i < count; i++) env.offer(traffic.next());
      while (env.hdr.accepted < 64) @(posedge env.vif.clk);

      // position samples while headers are still waiting
      env.reg_read(R_MSLOT_LO, slots[0]);
      while (env.hdr.queue.size() > 64) begin
        sample(s, passes);
        chain.push_back(s);
        pass_of.push_back(passes);
        env.wait_cycles(24);
      end
      env.reg_read(R_MSLOT_LO, slots[1]);
      env.drain_results();

      span = env.hdr.last_accept - env.hdr.first_accept + 1;
      window = chain[chain.size() - 1].issued - chain[0].answered;
      walked = (pass_of[pass_of.size() - 1] - pass_of[0]) * pass_words() +
               chain[chain.size() - 1].word - chain[0].word;
      needed = needed_words(chain[0].word, window);

      // longest stay on one word, between the outer samples of the stay
      longest = 0;
      longest_limit = stay_limit(chain[0].word);
      over = 0;
      run = 0;
      for (int i = 1; i <= chain.size(); i++) begin
        if (i < chain.size() && chain[i].word == chain[run].word && pass_of[i] == pass_of[run]) continue;
        hold = chain[i - 1].issued - chain[run].answered;
        limit = stay_limit(chain[run].word);
        if (hold > longest) begin
          longest = hold;
          longest_limit = limit;
        end
        if (hold > limit) begin
          over++;
          if (over <= 5)
            $display("ERROR: scrub position stayed on word %0d for %0d cycles from cycle %0d, limit %0d",
                     chain[run].word, hold, chain[run].answered, limit);
        end
        run = i;
      end

      $display("scrub_load: %0d headers admitted in %0d cycles, %0d maintenance slots while sampled",
               env.hdr.accepted, span, slots[1] - slots[0]);
      $display("scrub_load: walked %0d words (word %0d to %0d, %0d passes) in a %0d-cycle window, at least %0d needed",
               walked, chain[0].word, chain[chain.size() - 1].word, pass_of[pass_of.size() - 1] - pass_of[0],
               window, needed);
      for (int b = bank_of(chain[0].word); b <= bank_of(chain[chain.size() - 1].word); b++)
        if (bank_rows(b) != 0)
          $display("scrub_load: bank %0d, return %0d cycles after the slot, %0d cycles per clean word",
                   b, scrub_return(b), word_cost(starts[b]));
      $display("scrub_load: %0d position samples, longest stay %0d cycles (limit %0d)", chain.size(),
               longest, longest_limit);
      if (needed < 1 || walked < needed)
        fail($sformatf("scrub walked %0d words in a %0d-cycle window, at least %0d needed",
                       walked, window, needed));
      if (over != 0) fail($sformatf("scrub position stayed too long %0d times", over));
      // every word read takes a slot
      if (int'(slots[1] - slots[0]) < walked - 1)
        fail($sformatf("%0d words walked in %0d maintenance slots", walked, slots[1] - slots[0]));
      check_admission("scrub_load", env.hdr.accepted, span);
    endtask
  endclass

  // ===========================================================================
  // Both trie walks on every slot
  // ===========================================================================

  // Headers of the two families alternate on every admitted slot, while
  // versions that rebuild tries of both families are written and committed
  // between them. Every result is checked against the reference model.
  class bw_test_family_interleave extends bw_top_test;
    bw_tables t;
    int       family_index[2][$];
    int       loads;
    bit       running;

    // The stage 1 to 3 arrays of both families
    function void shallow_arrays(output int banks[$]);
      banks.delete();
      for (int s = 1; s <= TRIE_V4_STAGES; s++) begin
        for (int f = 0; f < 2; f++) begin
          if (trie_has_walk(s, f[0])) banks.push_back(trie_walk_bank(s, f[0]));
          banks.push_back(trie_pfx_bank(s, f[0]));
        end
      end
    endfunction

    function int vrf_pick();
      return tgen.vrfs[env.rng.range(0, tgen.vrfs.size() - 1)];
    endfunction

    // Most lengths end in stages 1 to 3, so that every shallow array of both
    // families holds nodes. Some IPv6 prefixes go deeper.
    function bw_prefix_t family_prefix(bw_tables t, bit ipv6, int vrf);
      bw_prefix_t p;
      bw_prefix_t parent;
      p.vrf = VRF_W'(vrf);
      p.ipv6 = ipv6;
      if (ipv6) p.len = env.rng.chance(65) ? env.rng.range(9, 32) : env.rng.range(33, 127);
      else p.len = env.rng.chance(10) ? env.rng.range(1, 8) : env.rng.range(9, 31);
      p.value = prefix_bits(tgen.random_addr(ipv6), p.len);
      if (family_index[ipv6].size() != 0 && env.rng.chance(30)) begin
        parent = t.prefixes[family_index[ipv6][env.rng.range(0, family_index[ipv6].size() - 1)]];
        if (parent.len < (ipv6 ? 120 : 24) && int'(parent.vrf) == vrf) begin
          p.len = parent.len + env.rng.range(1, 8);
          p.value = prefix_bits(tgen.addr_in(parent.value, parent.len, ipv6), p.len);
        end
      end
      p.route = tgen.random_route();
      return p;
    endfunction

    function bit has_prefix(bw_tables t, bw_prefix_t p);
      foreach (t.prefixes[i])
        if (t.prefixes[i].vrf == p.vrf && t.prefixes[i].ipv6 == p.ipv6 &&
            t.prefixes[i].len == p.len && t.prefixes[i].value == p.value) return 1'b1;
      return 1'b0;
    endfunction

    function void index_families(bw_tables t);
      family_index[0].delete();
      family_index[1].delete();
      foreach (t.prefixes[i]) family_index[t.prefixes[i].ipv6].push_back(i);
    endfunction

    function void add_prefixes(bw_tables t, bit ipv6, int count, int vrf = -1);
      bw_prefix_t p;
      for (int n = 0; n < count; n++) begin
        p = family_prefix(t, ipv6, vrf >= 0 ? vrf : vrf_pick());
        if (has_prefix(t, p)) continue;
        t.prefixes.push_back(p);
        family_index[ipv6].push_back(t.prefixes.size() - 1);
      end
    endfunction

    // ports keyed on the outer header with no ACL table, so that every
    // result carries the route of its family's walk
    function bw_tables family_tables(int per_family);
      bw_tables t;
      t = tgen.make(0, 8, 4, 0, 4);
      for (int p = 0; p < 64; p++) begin
        t.profile[p].inner_key = 1'b0;
        t.profile[p].acl_en = 1'b0;
        t.profile[p].def_action = ACT_PERMIT;
      end
      index_families(t);
      for (int f = 0; f < 2; f++) add_prefixes(t, f[0], per_family);
      return t;
    endfunction

    // A new version that rebuilds one trie of each family: routes change,
    // prefixes come and go, and the share of changed routes sets how many
    // headers in flight see a different result.
    function bw_tables changed_family(bw_tables base, int route_pct);
      bw_tables next;
      int       vrf[2];
      int       removed;
      next = base.copy();
      index_families(next);
      for (int f = 0; f < 2; f++) begin
        vrf[f] = vrf_pick();
        foreach (next.prefixes[i])
          if (next.prefixes[i].ipv6 == f[0] &&
              (int'(next.prefixes[i].vrf) == vrf[f] || env.rng.chance(route_pct)))
            if (env.rng.chance(route_pct)) next.prefixes[i].route = tgen.random_route();
        add_prefixes(next, f[0], 4, vrf[f]);
      end
      removed = 0;
      for (int i = next.prefixes.size() - 1; i >= 0 && removed < 2; i--) begin
        if (int'(next.prefixes[i].vrf) == vrf[next.prefixes[i].ipv6] && env.rng.chance(20)) begin
          next.prefixes.delete(i);
          removed++;
        end
      end
      index_families(next);
      return next;
    endfunction

    // a header on a prefix of the family, now and then on no prefix at all
    function bw_hdr_spec family_header(bit ipv6);
      bw_prefix_t p;
      bit [127:0] dst;
      int         port;
      if (family_index[ipv6].size() != 0 && env.rng.chance(85)) begin
        p = t.prefixes[family_index[ipv6][env.rng.range(0, family_index[ipv6].size() - 1)]];
        dst = tgen.addr_in(p.value, p.len, ipv6);
        port = traffic.port_for_vrf(int'(p.vrf));
      end else begin
        dst = tgen.random_addr(ipv6);
        port = env.rng.range(0, 63);
      end
      return plain(port, ipv6, tgen.random_addr(ipv6), dst, env.rng.chance(50) ? 6 : 17,
                   env.rng.range(1024, 65535), env.rng.range(1, 1023));
    endfunction

    // IPv4 then IPv6, kept a few headers ahead of admission
    task feed();
      while (running) begin
        if (env.hdr.queue.size() < 16) begin
          env.offer(family_header(1'b0));
          env.offer(family_header(1'b1));
        end
        @(posedge env.vif.clk);
      end
    endtask

    task run_loads(int count, int route_pct);
      bw_tables next;
      running = 1;
      fork
        begin
          for (int k = 0; k < count; k++) begin
            env.wait_cycles(env.rng.range(40, 160));
            next = changed_family(t, route_pct);
            env.load(next);
            t = next;
            traffic.t = next;
            index_families(t);
          end
          env.wait_cycles(200);
          running = 0;
        end
        feed();
      join
      env.drain_results();
    endtask

    // Admitted headers alternate between the families, back to back except
    // where a maintenance slot took the cycle
    function void check_alternation(string label, int first_serial);
      int     back_to_back;
      int     gaps;
      int     same;
      int     hits[2];
      int     lookups[2];
      longint last_cycle;
      int     last_family;
      back_to_back = 0;
      gaps = 0;
      same = 0;
      hits = '{0, 0};
      lookups = '{0, 0};
      last_family = -1;
      foreach (env.sb.kept[serial]) begin
        int f;
        if (serial < first_serial || !env.sb.kept_item.exists(serial)) continue;
        f = env.sb.kept_item[serial].spec.ipv6;
        lookups[f]++;
        if (env.sb.kept[serial].route_src == SRC_LPM) hits[f]++;
        if (last_family >= 0) begin
          if (f == last_family) same++;
          if (env.sb.kept_cycle[serial] == last_cycle + 1) back_to_back++;
          else gaps++;
        end
        last_family = f;
        last_cycle = env.sb.kept_cycle[serial];
      end
      $display("%s: %0d IPv4 and %0d IPv6 headers, %0d and %0d LPM routes, %0d back to back, %0d gaps, %0d family repeats",
               label, lookups[0], lookups[1], hits[0], hits[1], back_to_back, gaps, same);
      if (same != 0) fail($sformatf("%s: %0d admitted headers followed one of their own family", label, same));
      if (hits[0] == 0 || hits[1] == 0) fail($sformatf("%s: a family has no LPM route", label));
      if (back_to_back < 4 * gaps)
        fail($sformatf("%s: %0d back-to-back admissions against %0d gaps", label, back_to_back, gaps));
      if (gaps == 0) fail($sformatf("%s: no slot between headers carried maintenance", label));
    endfunction

    virtual task body();
      int banks[$];
      int written[NUM_BANKS];
      int first;
      if (!$value$plusargs("loads=%d", loads)) loads = 6;
      t = family_tables(BW_CFG_BUILD.lpm_deep_aw >= 12 ? 300 : 120);
      load_traffic(t);
      index_families(t);
      env.sb.keep_results = 1;
      env.hdr.gap_pct = 0;
      env.mon.stall_pct = 0;
      foreach (written[b]) written[b] = env.builder.bank_writes[b];
      first = env.serial;
      run_loads(loads, 30);

      shallow_arrays(banks);
      foreach (banks[i]) begin
        $display("family_interleave: bank %0d, %0d words written under traffic", banks[i],
                 env.builder.bank_writes[banks[i]] - written[banks[i]]);
        if (env.builder.bank_writes[banks[i]] == written[banks[i]])
          fail($sformatf("bank %0d was not written under traffic", banks[i]));
      end
      check_alternation("family_interleave", first);
      if (env.sb.epoch_seen.size() < loads)
        fail($sformatf("traffic spanned only %0d epochs", env.sb.epoch_seen.size()));
    endtask
  endclass

  // Each commit lands while headers of both families walk their tries, and
  // the versions on either side give some of those headers different routes.
  class bw_test_family_commit extends bw_test_family_interleave;
    virtual task body();
      int     epochs[$];
      int     in_flight;
      int     differ[2];
      int     first;
      if (!$value$plusargs("loads=%d", loads)) loads = 5;
      t = family_tables(120);
      load_traffic(t);
      index_families(t);
      env.sb.keep_results = 1;
      env.hdr.gap_pct = 0;
      env.mon.stall_pct = 0;
      first = env.serial;
      run_loads(loads, 60);
      check_alternation("family_commit", first);

      foreach (env.sb.epoch_seen[e]) epochs.push_back(e);
      epochs.sort();
      in_flight = 0;
      differ = '{0, 0};
      for (int n = 1; n < epochs.size(); n++) begin
        int     old_epoch;
        int     new_epoch;
        int     first_new;
        longint commit_cycle;
        bit     old_seen[2];
        bit     new_seen[2];
        old_epoch = epochs[n-1];
        new_epoch = epochs[n];
        first_new = -1;
        foreach (env.sb.kept[serial])
          if (serial >= first && int'(env.sb.kept[serial].epoch) == new_epoch) begin
            first_new = serial;
            break;
          end
        if (first_new < 0) continue;
        commit_cycle = env.sb.kept_cycle[first_new];

        // Old-version headers admitted in the last 8 cycles before the first
        // new-version one are in their walks when it enters.
        old_seen = '{0, 0};
        new_seen = '{0, 0};
        foreach (env.sb.kept[serial]) begin
          int       f;
          bw_expect was;
          bw_expect now;
          if (serial < first || !env.sb.kept_item.exists(serial)) continue;
          f = env.sb.kept_item[serial].spec.ipv6;
          if (int'(env.sb.kept[serial].epoch) == old_epoch &&
              env.sb.kept_cycle[serial] >= commit_cycle - 8)
            old_seen[f] = 1;
          if (int'(env.sb.kept[serial].epoch) == new_epoch &&
              env.sb.kept_cycle[serial] <= commit_cycle + 8)
            new_seen[f] = 1;
          if (int'(env.sb.kept[serial].epoch) == old_epoch &&
              env.sb.kept_cycle[serial] >= commit_cycle - bw_scoreboard::FLIGHT) begin
            was = env.sb.model.predict(env.sb.kept_item[serial], env.sb.versions[old_epoch]);
            now = env.sb.model.predict(env.sb.kept_item[serial], env.sb.versions[new_epoch]);
            if (((was.result ^ now.result) & was.care) != 0) differ[f]++;
          end
        end
        $display("family_commit: epoch %0d to %0d at admission cycle %0d, old IPv4 %0b IPv6 %0b, new IPv4 %0b IPv6 %0b",
                 old_epoch, new_epoch, commit_cycle, old_seen[0], old_seen[1], new_seen[0],
                 new_seen[1]);
        if (old_seen[0] && old_seen[1] && new_seen[0] && new_seen[1]) in_flight++;
      end
      $display("family_commit: %0d of %0d commits with both walks in flight, %0d IPv4 and %0d IPv6 headers in flight whose route the commit changes",
               in_flight, loads, differ[0], differ[1]);
      if (in_flight < loads) fail($sformatf("only %0d of %0d commits landed with both walks in flight", in_flight, loads));
      if (differ[0] == 0 || differ[1] == 0)
        fail("no header in flight at a commit has a result that the commit changes in each family");
    endtask
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
/* verilator lint_on VARHIDDEN */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
