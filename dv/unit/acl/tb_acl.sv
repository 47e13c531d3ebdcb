// =============================================================================
// tb_acl.sv : ACL walk and rule bucket unit testbench
// =============================================================================

`include "bw_tb_util.svh"

module tb_acl;

  import bw_pkg::*;

  `include "acl_rules.svh"
  `include "acl_graph.svh"

  localparam bw_cfg_t CFG              = BW_CFG_BUILD;
  localparam int      LATENCY          = lat_acl_walk(CFG) + lat_acl_bucket(CFG);
  localparam int      KEY_LAG          = t_lookup(CFG) - t_key(CFG);
  localparam int      TABLE_AW         = $clog2(CFG.acl_tables);
  localparam int      WATCHDOG         = 400000;
  localparam int      HASH_GROUP       = 16;
  localparam int      WRITE_HASH_LEVEL = 2;
  localparam int      WRITE_HASH_BITS  = 4;

  // structured value sets of the hash_sets mode
  typedef struct {
    string      name;
    int         field;
    bit [127:0] values[$];
  } value_set_t;

  int sets_ports[$] = '{1024, 8080, 20000, 49152};
  int sets_ports_len[$] = '{16, 24, 20, 24};
  bit [31:0] sets_hosts[$] = '{32'h0A01_0200, 32'hC0A8_0700};
  int sets_hosts_lo[$] = '{1, 33};
  int sets_hosts_hi[$] = '{30, 62};
  int sets_stride[$] = '{80, 1024, 5000, 32768};
  int sets_stride_len[$] = '{24, 20, 16, 24};

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  bw_init_t         init;
  bw_mop_t          mop;
  logic [BANKS-1:0] walk_done;
  logic [BANKS-1:0] bucket_done;
  bw_rd_ret_t       walk_ret;
  bw_rd_ret_t       bucket_ret;
  bw_ecc_evt_t      walk_evt;
  bw_ecc_evt_t      bucket_evt;
  bw_slot_t         slot_in;
  bw_profile_t      profile_in;
  bw_keys_t         keys_in;
  bw_slot_t         walk_slot;
  bw_walk_out_t     walk_out;
  bw_acl_out_t      acl_out;

  always #5 clk = ~clk;

  bw_acl_walk #(
    .CFG       (CFG),
    .keys_t    (bw_keys_t),
    .walk_out_t(bw_walk_out_t),
    .mop_t     (bw_mop_t),
    .rd_ret_t  (bw_rd_ret_t)
  ) u_walk (
    .clk      (clk),
    .rst_n    (rst_n),
    .init_i   (init),
    .mop_i    (mop),
    .done_o   (walk_done),
    .rd_ret_o (walk_ret),
    .ecc_evt_o(walk_evt),
    .slot_i   (slot_in),
    .profile_i(profile_in),
    .keys_i   (keys_in),
    .slot_o   (walk_slot),
    .walk_o   (walk_out)
  );

  bw_acl_bucket #(
    .CFG       (CFG),
    .walk_out_t(bw_walk_out_t),
    .acl_out_t (bw_acl_out_t),
    .mop_t     (bw_mop_t),
    .rd_ret_t  (bw_rd_ret_t)
  ) u_bucket (
    .clk      (clk),
    .rst_n    (rst_n),
    .init_i   (init),
    .mop_i    (mop),
    .done_o   (bucket_done),
    .rd_ret_o (bucket_ret),
    .ecc_evt_o(bucket_evt),
    .slot_i   (walk_slot),
    .walk_i   (walk_out),
    .acl_o    (acl_out)
  );

  // ===========================================================================
  // State
  // ===========================================================================

  bw_rng          rng;
  acl_rule_gen    gen;
  acl_graph       graph;
  int             cycle;
  int             errors;
  int             lookups;
  int             hits;
  bw_acl_out_t    exp_acl[int];
  bw_slot_t       exp_slot[int];
  int             pending[BANKS];
  logic [BANKS-1:0] mask_next;
  bit [BANKS-1:0] seen_sbe;
  bit [BANKS-1:0] seen_dbe;
  int             event_addr[int];

  // operations and slots for the banks of other units
  bw_mop_t          foreign_ops[$];
  logic [BANKS-1:0] foreign_mask;

  // rule list of each root row, and rows whose leaves are checked slot by slot
  bw_acl_rule_t   row_rules[int][$];
  bit             leaf_checked[int];
  int             corrupt[string];
  bit [1023:0]    flip_masks[string];

  function automatic int root_row(bit version, int table_id);
    return (int'(version) << TABLE_AW) | table_id;
  endfunction

  function automatic void fail(string msg);
    errors++;
    $error("tb_acl cycle %0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // ===========================================================================
  // Expected result
  // ===========================================================================

  function automatic string word_name(acl_word_t w);
    return $sformatf("%0d:%0d", w.bank, w.row);
  endfunction

  // Leaf select over the words the software walk reads, with damaged words
  // applied: the walk stops at one, and a damaged rule takes no part.
  function automatic bw_acl_out_t expect_from_graph(bit version, int table_id, bw_acl_key_t k,
                                                    output bit damaged);
    bw_acl_out_t         o;
    acl_word_t           path[$];
    bw_acl_ptr_t         leaf;
    int                  best;
    bw_acl_rule_t        best_rule;
    o       = '0;
    damaged = 1'b0;
    leaf    = graph.walk(version, table_id, k, path);
    foreach (path[i]) begin
      if (!is_kind(path[i].bank, "leaf") && corrupt.exists(word_name(path[i])) &&
          corrupt[word_name(path[i])] == 2) begin
        o.err.dbe  = 1'b1;
        o.err.bank = BANK_W'(path[i].bank);
        damaged    = 1'b1;
        return o;
      end
    end
    best = -1;
    if (leaf.valid) begin
      for (int j = 0; j < ACL_SLOTS; j++) begin
        bw_acl_rule_t r;
        string        name;
        name = $sformatf("%0d:%0d", int'(bk_acl_leaf(j)), int'(leaf.idx));
        if (corrupt.exists(name) && corrupt[name] == 2) begin
          damaged = 1'b1;
          if (!o.err.dbe) begin
            o.err.dbe  = 1'b1;
            o.err.bank = bk_acl_leaf(j);
          end
          continue;
        end
        r = graph.leaf_mem[j].exists(int'(leaf.idx)) ? graph.leaf_mem[j][int'(leaf.idx)] : '0;
        if (acl_rule_matches(r, k) && (best < 0 || r.rule < best_rule.rule)) begin
          best      = j;
          best_rule = r;
        end
      end
    end
    if (best >= 0) begin
      o.hit    = 1'b1;
      o.rule   = best_rule.rule;
      o.action = best_rule.action;
      o.qos    = best_rule.qos;
      o.nh     = best_rule.nh;
    end
    return o;
  endfunction

  function automatic bw_acl_out_t expect_acl(bit version, int table_id, bit acl_valid,
                                             bw_acl_key_t k);
    bw_acl_out_t o;
    bw_acl_out_t g;
    int          row;
    int          best;
    bit          damaged;
    o = '0;
    if (!acl_valid) return o;
    row = root_row(version, table_id);
    g   = expect_from_graph(version, table_id, k, damaged);
    if (damaged || leaf_checked.exists(row)) return g;

    // linear search of the rule list is the reference
    if (row_rules.exists(row)) begin
      best = -1;
      foreach (row_rules[row][i]) begin
        if (acl_rule_matches(row_rules[row][i], k) &&
            (best < 0 || row_rules[row][i].rule < row_rules[row][best].rule)) begin
          best = i;
        end
      end
      if (best >= 0) begin
        o.hit    = 1'b1;
        o.rule   = row_rules[row][best].rule;
        o.action = row_rules[row][best].action;
        o.qos    = row_rules[row][best].qos;
        o.nh     = row_rules[row][best].nh;
      end
    end
    if (g != o) begin
      $error("tb_acl: compiled graph disagrees with the rule list: graph %p, list %p", g, o);
      $fatal(1, "graph compiler defect");
    end
    return o;
  endfunction

  // ===========================================================================
  // Cycle driver
  // ===========================================================================

  // A header with want_set carries a result that the model gave before the
  // write of a neighbouring slot, and a tag records its issue cycle.
  typedef struct {
    bit          version;
    int          table_id;
    bit          acl_en;
    bit          acl_valid;
    bw_acl_key_t key;
    bit          want_set;
    bw_acl_out_t want;
    int          tag;
  } hdr_req_t;

  hdr_req_t         req_q[$];
  bw_keys_t         key_line[$];
  bit               running;
  int               issued_at[int];
  logic [BANKS-1:0] maint_at[int];
  bit               log_slots;

  // an event names the lowest uncorrectable bank of its cycle, else the
  // lowest correctable one, and that bank's address
  function automatic void note_event(bw_ecc_evt_t e, string unit);
    logic [BANKS-1:0] named;
    int               lowest;
    named = (e.dbe != '0) ? e.dbe : e.sbe;
    if (named == '0) return;
    lowest = -1;
    for (int b = BANKS - 1; b >= 0; b--) if (named[b]) lowest = b;
    if (int'(e.bank) != lowest) begin
      fail($sformatf("%s event names bank %0d, want bank %0d", unit, e.bank, lowest));
    end
    event_addr[lowest] = int'(e.addr);
  endfunction

  function automatic void check_outputs();
    bw_slot_t    want_slot;
    bw_acl_out_t want_acl;
    want_slot = exp_slot.exists(cycle) ? exp_slot[cycle] : '0;
    want_acl  = exp_acl.exists(cycle) ? exp_acl[cycle] : '0;
    exp_slot.delete(cycle);
    exp_acl.delete(cycle);
    if (walk_slot !== want_slot) fail($sformatf("walk slot %p, expected %p", walk_slot, want_slot));
    if (acl_out !== want_acl) fail($sformatf("acl %p, expected %p", acl_out, want_acl));
    if (walk_ret.valid || bucket_ret.valid) fail("read return without a read");
    seen_sbe |= walk_evt.sbe | bucket_evt.sbe;
    seen_dbe |= walk_evt.dbe | bucket_evt.dbe;
    note_event(walk_evt, "walk");
    note_event(bucket_evt, "bucket");
  endfunction

  // One cycle. A queued header is sent when the cycle is not taken by a
  // maintenance slot. One operation is pushed when its bank has room, every
  // cycle without headers waiting and every other cycle with them.
  function automatic void drive_cycle();
    bw_slot_t    s;
    bw_profile_t prof;
    bw_keys_t    kb;
    bw_mop_t     m;
    cycle++;
    check_outputs();

    s    = '0;
    prof = '0;
    kb   = '0;
    m    = '0;
    if (mask_next != '0) begin
      s.maint = 1'b1;
      s.mask  = mask_next;
    end else if (req_q.size() > 0) begin
      hdr_req_t r;
      r            = req_q.pop_front();
      s.hdr        = 1'b1;
      s.version    = r.version;
      prof.acl_en  = r.acl_en;
      prof.acl_table = ACL_TBL_W'(r.table_id);
      kb.acl_valid = r.acl_valid;
      kb.acl_table = ACL_TBL_W'(r.table_id);
      kb.acl_key   = r.key;
      if (r.want_set) exp_acl[cycle+LATENCY] = r.want;
      else exp_acl[cycle+LATENCY] = expect_acl(r.version, r.table_id, r.acl_valid, r.key);
      if (r.tag != 0) issued_at[r.tag] = cycle;
      lookups++;
      if (exp_acl[cycle+LATENCY].hit) hits++;
    end
    if (log_slots && s.maint) maint_at[cycle] = s.mask;
    mask_next    = foreign_mask;
    foreign_mask = '0;

    // the root write waits for every earlier operation
    if ((req_q.size() == 0 || !s.maint) && graph.ops.size() > 0) begin
      for (int i = 0; i < graph.ops.size() && i < 16; i++) begin
        acl_op_t op;
        op = graph.ops[i];
        if (op.root && i > 0) break;
        if (pending[op.bank] < MOP_FIFO_DEPTH) begin
          m.valid = 1'b1;
          m.kind  = MOP_WRITE;
          m.bank  = BANK_W'(op.bank);
          m.addr  = ADDR_W'(op.addr);
          m.data  = op.data;
          pending[op.bank]++;
          mask_next[op.bank] = 1'b1;
          graph.ops.delete(i);
          break;
        end
      end
    end

    if (!m.valid && foreign_ops.size() > 0) m = foreign_ops.pop_front();

    for (int b = 0; b < BANKS; b++) begin
      if (walk_done[b] || bucket_done[b]) pending[b]--;
      if (pending[b] < 0) fail($sformatf("bank %0d executed an operation it was not given", b));
    end

    // the keys follow the slot and profile by the key build cycles
    key_line.push_back(kb);
    slot_in    = s;
    profile_in = prof;
    keys_in    = (key_line.size() > KEY_LAG) ? key_line.pop_front() : '0;
    mop        = m;
    exp_slot[cycle+lat_acl_walk(CFG)] = s;
  endfunction

  always @(negedge clk) begin
    if (running) drive_cycle();
    if (running && cycle % 50000 == 0) begin
      $display("tb_acl: cycle %0d, %0d operations and %0d headers waiting, %0d lookups", cycle,
               graph.ops.size(), req_q.size(), lookups);
    end
  end

  // A header with acl_en and without acl_valid stands for one whose exception
  // the key build found after the root read.
  task automatic send(bit version, int table_id, bit acl_valid, bw_acl_key_t k,
                      bit acl_en = 1'b1);
    hdr_req_t r;
    r.version   = version;
    r.table_id  = table_id;
    r.acl_en    = acl_en || acl_valid;
    r.acl_valid = acl_valid;
    r.key       = k;
    r.want_set  = 1'b0;
    r.want      = '0;
    r.tag       = 0;
    req_q.push_back(r);
    while (req_q.size() > 4) @(negedge clk);
  endtask

  task automatic idle(int cycles);
    while (req_q.size() > 0) @(negedge clk);
    repeat (cycles) @(negedge clk);
  endtask

  // writes every queued operation, then lets the last slot pass every bank
  task automatic load();
    while (graph.ops.size() > 0 || mask_next != '0 || req_q.size() > 0) @(negedge clk);
    repeat (LATENCY + 2) @(negedge clk);
  endtask

  // ===========================================================================
  // Traffic
  // ===========================================================================

  function automatic bw_acl_key_t traffic_key(ref bw_acl_rule_t rules[$]);
    bw_acl_key_t k;
    int          pick;
    pick = rng.range(0, 99);
    k    = gen.key_for(rules[rng.range(0, rules.size() - 1)], pick >= 45);
    if (pick >= 80 && pick < 88) k = gen.fragment_of(k);
    else if (pick >= 88 && pick < 96) k = gen.drop_fields(k);
    else if (pick >= 96) k = gen.key_for(gen.random_rule(0), 1'b0);
    return k;
  endfunction

  task automatic traffic(int count, int table_id, bit mixed_versions, bit version);
    bw_acl_rule_t rules[$];
    rules = row_rules[root_row(version, table_id)];
    for (int i = 0; i < count; i++) begin
      bit v;
      int t;
      bit valid;
      v     = mixed_versions ? bit'(rng.range(0, 1)) : version;
      t     = rng.chance(4) ? (table_id + 1) % CFG.acl_tables : table_id;
      valid = !rng.chance(3);
      if (mixed_versions) rules = row_rules[root_row(v, table_id)];
      send(v, t, valid, traffic_key(rules), i % 2 == 0);
      if (rng.chance(10)) idle(rng.range(1, 3));
    end
  endtask

  // ===========================================================================
  // Error injection
  // ===========================================================================

  localparam int NODE_BITS  = $bits(bw_acl_node_t);
  localparam int ENTRY_BITS = $bits(bw_acl_hash_t);
  localparam int RULE_BITS  = $bits(bw_acl_rule_t);
  localparam int PTR_BITS   = $bits(bw_acl_ptr_t);
  localparam int DESC_BITS  = $bits(bw_acl_desc_t);

  function automatic int data_bits(int bank);
    if (bank == int'(BK_ACL_ROOT)) return PTR_BITS;
    if (bank >= int'(BK_ACL_DESC0)) return DESC_BITS;
    if (bank < int'(BK_ACL_HASH0)) return NODE_BITS;
    if (bank < int'(BK_ACL_LEAF0)) return ENTRY_BITS;
    return RULE_BITS;
  endfunction

  task automatic flip(acl_word_t w, int count);
    bit [1023:0] mask;
    int a;
    int b;
    mask = '0;
    a    = rng.range(0, data_bits(w.bank) - 1);
    mask[a] = 1'b1;
    if (count == 2) begin
      do b = rng.range(0, data_bits(w.bank) - 1); while (b == a);
      mask[b] = 1'b1;
    end
    @(negedge clk);
    bw_sim_pkg::flip_id   = w.bank;
    bw_sim_pkg::flip_row  = w.row;
    bw_sim_pkg::flip_mask = mask;
    bw_sim_pkg::flip_req  = 1'b1;
    // the flip lands on this edge; the next step clears the request
    @(posedge clk);
    #1;
    bw_sim_pkg::flip_req = 1'b0;
    if (corrupt.exists(word_name(w))) corrupt.delete(word_name(w));
    else corrupt[word_name(w)] = count;
    flip_masks[word_name(w)] = mask;
  endtask

  task automatic unflip(acl_word_t w);
    @(negedge clk);
    bw_sim_pkg::flip_id   = w.bank;
    bw_sim_pkg::flip_row  = w.row;
    bw_sim_pkg::flip_mask = flip_masks[word_name(w)];
    bw_sim_pkg::flip_req  = 1'b1;
    @(posedge clk);
    #1;
    bw_sim_pkg::flip_req = 1'b0;
    corrupt.delete(word_name(w));
  endtask

  function automatic bit is_kind(int bank, string kind);
    case (kind)
      "root":  return bank == int'(BK_ACL_ROOT);
      "node":  return bank >= int'(BK_ACL_NODE0) && bank < int'(BK_ACL_HASH0);
      "hash":  return bank >= int'(BK_ACL_HASH0) && bank < int'(BK_ACL_LEAF0);
      "desc":  return bank >= int'(BK_ACL_DESC0) && bank < int'(BK_ACL_DESC0) + ACL_LEVELS;
      default: return bank >= int'(BK_ACL_LEAF0) && bank < int'(BK_ECMP0);
    endcase
  endfunction

  // Damages one word of the given kind on the path of a traffic key, sends
  // keys through it and repairs it. Every fourth key after the first is the
  // damaged one's, the rest are traffic, and all are checked against the
  // model. With must set, a kind missing from the sampled paths fails.
  task automatic inject(int table_id, string kind, int count, int keys, bit must = 1'b0);
    bw_acl_rule_t rules[$];
    acl_word_t    path[$];
    acl_word_t    target;
    bw_acl_key_t  k;
    bit           found;
    bit           version;
    int           through;
    version = 1'b0;
    rules   = row_rules[root_row(version, table_id)];
    found   = 1'b0;
    for (int attempt = 0; attempt < 400 && !found; attempt++) begin
      bw_acl_ptr_t leaf;
      k    = traffic_key(rules);
      leaf = graph.walk(version, table_id, k, path);
      foreach (path[i]) begin
        bit want;
        want = is_kind(path[i].bank, kind);
        if (kind == "node") want = want && rng.chance(50);
        if (kind == "leaf") want = want && rng.chance(30);
        if (want && !found) begin
          target = path[i];
          found  = 1'b1;
        end
      end
    end
    if (!found) begin
      if (must) fail($sformatf("no %s word on the sampled paths", kind));
      else $display("tb_acl: no %s word on the sampled paths, injection skipped", kind);
      return;
    end
    idle(LATENCY + 2);
    seen_sbe = '0;
    seen_dbe = '0;
    event_addr.delete();
    flip(target, count);

    // dropped lookups on the damaged path must stay silent
    send(version, table_id, 1'b0, k, 1'b1);
    send(version, table_id, 1'b0, k, 1'b1);
    idle(LATENCY + 4);
    if (seen_sbe[target.bank] || seen_dbe[target.bank]) begin
      fail($sformatf("event from bank %0d for a lookup without acl_valid", target.bank));
    end

    through = 0;
    for (int i = 0; i < keys; i++) begin
      bw_acl_key_t next;
      bw_acl_ptr_t leaf;
      next = (i % 4 == 0) ? k : traffic_key(rules);
      leaf = graph.walk(version, table_id, next, path);
      foreach (path[w]) if (word_name(path[w]) == word_name(target)) through++;
      send(version, table_id, 1'b1, next);
    end
    idle(LATENCY + 4);
    if (count == 1 && !seen_sbe[target.bank]) fail($sformatf("no sbe event from bank %0d", target.bank));
    if (count == 2 && !seen_dbe[target.bank]) fail($sformatf("no dbe event from bank %0d", target.bank));
    if (!event_addr.exists(target.bank)) fail($sformatf("no event names bank %0d", target.bank));
    else if (event_addr[target.bank] != target.row) begin
      fail($sformatf("event of bank %0d names row %0d, expected %0d", target.bank,
                     event_addr[target.bank], target.row));
    end
    unflip(target);
    $display("tb_acl: %0d-bit error in %s word bank %0d row %0d checked, %0d of %0d lookups through it",
             count, kind, target.bank, target.row, through, keys);
  endtask

  // ===========================================================================
  // Scenarios
  // ===========================================================================

  task automatic compile_table(ref bw_acl_rule_t rules[$], input bit version, input int table_id,
                               input string name);
    if (!graph.compile(rules, version, table_id)) $fatal(1, "%s: compile failed: %s", name, graph.failure);
    row_rules[root_row(version, table_id)] = rules;
    graph.report(name);
  endtask

  task automatic random_rules(int count, int lookups_wanted);
    bw_acl_rule_t rules[$];
    bw_acl_rule_t next[$];
    int           table_id;
    table_id = rng.range(0, CFG.acl_tables - 2);
    gen.make_pool(count / 128 + 4);
    gen.make_rules(rules, count);
    compile_table(rules, 1'b0, table_id, "version 0");
    load();
    traffic(lookups_wanted, table_id, 1'b0, 1'b0);

    inject(table_id, "node", 2, 4);
    inject(table_id, "root", 2, 3);
    inject(table_id, "hash", 2, 3);
    inject(table_id, "desc", 2, 40);
    inject(table_id, "leaf", 2, 3);
    inject(table_id, "node", 1, 3);
    inject(table_id, "desc", 1, 40);
    inject(table_id, "leaf", 1, 3);

    if (versions < 2) return;

    // second version, built copy-on-write under version-0 traffic
    next = rules;
    foreach (next[i]) begin
      if (rng.chance(4)) next[i] = gen.random_rule(i);
    end
    if (!graph.compile(next, 1'b1, table_id)) $fatal(1, "version 1: compile failed: %s", graph.failure);
    graph.report("version 1");
    while (graph.ops.size() > 0 || mask_next != '0) begin
      send(1'b0, table_id, 1'b1, traffic_key(rules));
      @(negedge clk);
    end
    idle(LATENCY + 2);
    row_rules[root_row(1'b1, table_id)] = next;
    traffic(lookups_wanted / 2, table_id, 1'b1, 1'b1);
  endtask

  // Nine disjoint destination prefixes 0, 10, 110, ... and 11111111 peeled
  // off one per level reach a node on level 7.
  task automatic deep_graph(int table_id);
    bw_acl_rule_t rules[$];
    for (int i = 0; i < 9; i++) begin
      bw_acl_rule_t r;
      int len;
      r           = gen.random_rule(i);
      len         = (i < 8) ? i + 1 : 8;
      r.src       = '0;
      r.dst.care  = 1'b1;
      r.dst.len   = 8'(len);
      r.dst.value = (i < 8) ? ~(128'h0) << (128 - i) : ~(128'h0) << 120;
      r.dscp      = '0;
      r.tcp_flags = '0;
      r.inport    = '0;
      r.flags     = '0;
      rules.push_back(r);
    end
    graph.deep       = 1'b1;
    graph.leaf_cap   = 1;
    compile_table(rules, 1'b0, table_id, "deep graph");
    graph.deep       = 1'b0;
    graph.leaf_cap   = ACL_SLOTS;
    if (graph.depth() != ACL_LEVELS) fail($sformatf("deep graph has %0d levels", graph.depth()));
    load();
    for (int i = 0; i < 600; i++) begin
      bw_acl_key_t k;
      k = gen.key_for(rules[rng.range(0, 8)], rng.chance(50));
      if (rng.chance(10)) k = gen.drop_fields(k);
      send(1'b0, table_id, 1'b1, k);
    end
  endtask

  // Damages each rule word of one leaf in turn, empty slots included, and
  // then two at once. The header must carry the lowest damaged leaf bank.
  task automatic leaf_errors(int table_id);
    bw_acl_rule_t rules[$];
    acl_word_t    path[$];
    acl_word_t    word;
    acl_word_t    other;
    bw_acl_key_t  k;
    bw_acl_ptr_t  leaf;
    bw_acl_out_t  want;
    bit           damaged;
    rules = row_rules[root_row(1'b0, table_id)];
    k     = gen.key_for(rules[0], 1'b0);
    leaf  = graph.walk(1'b0, table_id, k, path);
    if (!leaf.valid) begin
      fail("leaf error key reaches no leaf");
      return;
    end
    for (int j = 0; j < ACL_SLOTS; j++) begin
      word.bank = int'(bk_acl_leaf(j));
      word.row  = int'(leaf.idx);
      idle(LATENCY + 2);
      seen_dbe = '0;
      flip(word, 2);
      want = expect_from_graph(1'b0, table_id, k, damaged);
      if (!want.err.dbe || want.err.bank != bk_acl_leaf(j)) fail("model misses a damaged rule word");
      send(1'b0, table_id, 1'b1, k);
      idle(LATENCY + 4);
      if (!seen_dbe[word.bank]) fail($sformatf("no dbe event from bank %0d", word.bank));
      unflip(word);
    end

    word.bank  = int'(bk_acl_leaf(5));
    word.row   = int'(leaf.idx);
    other.bank = int'(bk_acl_leaf(2));
    other.row  = int'(leaf.idx);
    idle(LATENCY + 2);
    flip(word, 2);
    flip(other, 2);
    want = expect_from_graph(1'b0, table_id, k, damaged);
    if (want.err.bank != bk_acl_leaf(2)) fail("model does not name the lowest leaf bank");
    send(1'b0, table_id, 1'b1, k);
    idle(LATENCY + 4);
    unflip(word);
    unflip(other);
    $display("tb_acl: double-bit errors in every slot of leaf %0d checked", int'(leaf.idx));
  endtask

  // Eight nested rules in one leaf with shuffled numbers and slots, so a key
  // in the innermost block matches every slot.
  task automatic full_leaf(int table_id);
    bw_acl_rule_t rules[$];
    int           numbers[8] = '{907, 15, 2200, 640, 16, 3001, 77, 1024};
    bw_acl_rule_t base;
    base = gen.random_rule(0);
    for (int i = 0; i < 8; i++) begin
      bw_acl_rule_t r;
      r           = gen.random_rule(numbers[i]);
      r.src       = base.src;
      r.dst       = base.dst;
      r.dst.care  = (i != 3);
      r.dst.len   = 8'(int'(base.dst.len) > 4 * i ? int'(base.dst.len) - 4 * i : 0);
      r.sport     = '0;
      r.dport     = (i % 2 == 0) ? base.dport : '0;
      r.proto     = base.proto;
      r.dscp      = '0;
      r.tcp_flags = '0;
      r.inport    = '0;
      r.flags     = '0;
      rules.push_back(r);
    end
    graph.shuffle_slots = 1'b1;
    graph.prune         = 1'b0;
    compile_table(rules, 1'b0, table_id, "full leaf");
    graph.shuffle_slots = 1'b0;
    graph.prune         = 1'b1;
    load();
    for (int i = 0; i < 200; i++) begin
      bw_acl_key_t k;
      k = gen.key_for(rules[rng.chance(70) ? 0 : rng.range(0, 7)], rng.chance(30));
      send(1'b0, table_id, 1'b1, k);
    end
  endtask

  // Two slots with one rule number: the lower slot must win.
  task automatic tied_leaf(int table_id);
    bw_acl_rule_t r;
    int           idx;
    idx = graph.leaf_next++;
    r   = gen.random_rule(0);
    r.src = '0;
    r.dst = '0;
    r.sport = '0;
    r.dport = '0;
    r.proto = '0;
    r.dscp = '0;
    r.tcp_flags = '0;
    r.inport = '0;
    r.flags = '0;
    for (int j = 0; j < ACL_SLOTS; j++) begin
      r.rule   = RULE_W'((j == 2 || j == 5) ? 9 : 100 + j);
      r.action = 3'(j % 5);
      r.qos    = 3'(j);
      r.nh     = 16'(1000 + j);
      graph.leaf_mem[j][idx] = r;
      graph.emit(int'(bk_acl_leaf(j)), idx, WORD_W'(r), 1'b0);
    end
    graph.set_root(1'b0, table_id, graph.leaf_ptr(idx));
    leaf_checked[root_row(1'b0, table_id)] = 1'b1;
    load();
    for (int i = 0; i < 50; i++) begin
      bw_acl_key_t k;
      k = gen.key_for(r, 1'b1);
      if (rng.chance(30)) k = gen.drop_fields(k);
      send(1'b0, table_id, 1'b1, k);
    end
  endtask

  // Many exact destination ports under a hash node, a few ranges and two
  // port wildcards that non-first fragments can still match.
  task automatic port_table(int table_id, int count);
    bw_acl_rule_t rules[$];
    int           used[int];
    for (int i = 0; i < count; i++) begin
      bw_acl_rule_t r;
      int port;
      r = gen.random_rule(i);
      r.src = '0;
      r.dst = '0;
      r.sport = '0;
      r.proto.care = 1'b1;
      r.proto.value = (i % 3 == 0) ? 8'd17 : 8'd6;
      r.proto.mask = 8'hFF;
      r.dscp = '0;
      r.tcp_flags = '0;
      r.inport = '0;
      r.flags = '0;
      do port = rng.range(1, 65535); while (used.exists(port));
      used[port] = 1;
      r.dport.care = 1'b1;
      if (i % 16 == 5) begin
        r.dport.lo = 16'(port);
        r.dport.hi = 16'(port + rng.range(1, 3000) > 65535 ? 65535 : port + rng.range(1, 3000));
      end else if (i == 7 || i == 47) begin
        r.dport = '0;
      end else begin
        r.dport.lo = 16'(port);
        r.dport.hi = 16'(port);
      end
      rules.push_back(r);
    end
    // A hash node here costs more leaves than a tree, but the case exists
    // to check hash entries, so the compiler is pushed toward one.
    graph.hash_bias = 8.0;
    compile_table(rules, 1'b0, table_id, "port table");
    graph.hash_bias = 1.0;
    if (graph.st_hash.sum() == 0) fail("port table built without a hash node");
    load();
    for (int i = 0; i < 800; i++) begin
      bw_acl_key_t k;
      k = gen.key_for(rules[rng.range(0, rules.size() - 1)], rng.chance(30));
      if (rng.chance(25)) k = gen.fragment_of(k);
      else if (rng.chance(10)) k = gen.drop_fields(k);
      send(1'b0, table_id, 1'b1, k);
    end
    inject(table_id, "hash", 2, 3);
    inject(table_id, "hash", 1, 3);
    inject(table_id, "desc", 1, 200, 1'b1);
    inject(table_id, "desc", 2, 200, 1'b1);
  endtask

  // Rules 0 to level-1 hold the disjoint destination prefixes 0, 10, 110 and
  // so on, and are peeled off one per level. The rest share the prefix of
  // level ones and mostly exact destination ports, so the hash node sits on
  // the given level. A port range and a port wildcard join its entries, and
  // one port carries two rules.
  task automatic deep_hash(int table_id, int level);
    bw_acl_rule_t rules[$];
    bw_acl_rule_t group[$];
    int           used_port[int];
    int           used_number[int];
    int           through;
    int           entry_hits;

    for (int i = 0; i < level + HASH_GROUP; i++) begin
      bw_acl_rule_t r;
      int number;
      int port;
      do number = rng.range(0, 4000); while (used_number.exists(number));
      used_number[number] = 1;
      r = gen.random_rule(number);
      r.src       = '0;
      r.sport     = '0;
      r.dscp      = '0;
      r.tcp_flags = '0;
      r.inport    = '0;
      r.flags     = '0;
      r.dst.care  = 1'b1;
      if (i < level) begin
        r.dst.len   = 8'(i + 1);
        r.dst.value = ~(128'h0) << (128 - i);
        r.dport     = '0;
      end else begin
        r.dst.len         = 8'(level);
        r.dst.value       = ~(128'h0) << (128 - level);
        r.proto.care      = 1'b1;
        r.proto.value     = (i % 3 == 0) ? 8'd17 : 8'd6;
        r.proto.mask      = 8'hFF;
        do port = rng.range(1, 65000); while (used_port.exists(port));
        used_port[port]   = 1;
        r.dport.care      = 1'b1;
        r.dport.lo        = 16'(port);
        r.dport.hi        = 16'(port);
        // The range and the wildcard take opposite SYN values and protocols,
        // so that no exact rule is shadowed and pruned away.
        if (i == level) begin
          r.dport.hi            = 16'(port + rng.range(100, 500));
          r.tcp_flags.care      = 1'b1;
          r.tcp_flags.value     = 8'h00;
          r.tcp_flags.mask      = 8'h02;
          r.proto.value         = 8'd17;
        end else if (i == level + 1) begin
          r.dport               = '0;
          r.tcp_flags.care      = 1'b1;
          r.tcp_flags.value     = 8'h02;
          r.tcp_flags.mask      = 8'h02;
          r.proto.value         = 8'd6;
        end else if (i == level + HASH_GROUP - 1) begin
          r.dport       = group[group.size() - 1].dport;
          r.proto.value = group[group.size() - 1].proto.value == 8'd6 ? 8'd17 : 8'd6;
        end
        group.push_back(r);
      end
      rules.push_back(r);
    end

    graph.deep_levels = level;
    graph.hash_bias   = 8.0;
    compile_table(rules, 1'b0, table_id, $sformatf("hash on level %0d", level));
    graph.deep_levels = 0;
    graph.hash_bias   = 1.0;
    if (graph.st_hash[level] == 0) fail($sformatf("no hash node built on level %0d", level));
    load();

    // keys of the group, with missing ports, fields dropped and fragments
    through    = 0;
    entry_hits = 0;
    for (int i = 0; i < 250; i++) begin
      bw_acl_key_t k;
      acl_word_t   path[$];
      bw_acl_ptr_t leaf;
      int          pick;
      pick = rng.range(0, 99);
      if (pick < 10) k = gen.key_for(rules[rng.range(0, level - 1)], rng.chance(30));
      else k = gen.key_for(group[rng.range(0, group.size() - 1)], rng.chance(30));
      if (pick >= 60 && pick < 72) k.dport = 16'(rng.range(0, 65535));
      else if (pick >= 72 && pick < 82) k = gen.fragment_of(k);
      else if (pick >= 82 && pick < 90) k = gen.drop_fields(k);
      leaf = graph.walk(1'b0, table_id, k, path);
      foreach (path[w]) begin
        if (path[w].bank == int'(bk_acl_hash(level))) begin
          through++;
          if (graph.hash_mem[level].exists(path[w].row) &&
              graph.hash_mem[level][path[w].row].valid &&
              graph.hash_mem[level][path[w].row].value == 128'(k.dport)) begin
            entry_hits++;
          end
        end
      end
      send(1'b0, table_id, 1'b1, k);
    end
    if (through == 0 || entry_hits == 0) begin
      fail($sformatf("level %0d: %0d keys read the hash bank, %0d matched an entry", level,
                     through, entry_hits));
    end
    $display("tb_acl: hash node on level %0d, %0d keys read its bank, %0d matched an entry", level,
             through, entry_hits);
  endtask

  // A leaf of eight rules that match every key, numbered from base, so that
  // slot 0 wins.
  function automatic int wildcard_leaf(int base);
    bw_acl_rule_t r;
    int           idx;
    idx = graph.leaf_next++;
    for (int j = 0; j < ACL_SLOTS; j++) begin
      r           = gen.random_rule(base + j);
      r.src       = '0;
      r.dst       = '0;
      r.sport     = '0;
      r.dport     = '0;
      r.proto     = '0;
      r.dscp      = '0;
      r.tcp_flags = '0;
      r.inport    = '0;
      r.flags     = '0;
      r.rule      = RULE_W'(base + j);
      graph.leaf_mem[j][idx] = r;
      graph.emit(int'(bk_acl_leaf(j)), idx, WORD_W'(r), 1'b0);
    end
    return idx;
  endfunction

  // binary node whose children are one pointer
  function automatic bw_acl_node_t pass_node(bw_acl_ptr_t next);
    bw_acl_node_t n;
    n          = '0;
    n.kind     = NODE_BIN;
    n.child[0] = next;
    n.child[1] = next;
    return n;
  endfunction

  // Sends two lookups of k in the slots just before and just after the
  // maintenance slot of the operation queued last. Their results were taken
  // from the model before and after the model took the write.
  task automatic bracket_write(int table_id, bw_acl_key_t k, bw_acl_out_t old_result,
                               bw_acl_out_t new_result, int bank, string what);
    hdr_req_t r;
    int       first;
    if (old_result == new_result) fail($sformatf("%s write leaves the result unchanged", what));
    r.version   = 1'b0;
    r.table_id  = table_id;
    r.acl_en    = 1'b1;
    r.acl_valid = 1'b1;
    r.key       = k;
    r.want_set  = 1'b1;
    issued_at.delete();
    maint_at.delete();
    log_slots = 1'b1;
    r.want    = old_result;
    r.tag     = 1;
    req_q.push_back(r);
    r.want = new_result;
    r.tag  = 2;
    req_q.push_back(r);
    idle(LATENCY + 4);
    log_slots = 1'b0;

    first = issued_at.exists(1) ? issued_at[1] : -10;
    if (!issued_at.exists(2) || issued_at[2] != first + 2 || !maint_at.exists(first + 1) ||
        !maint_at[first+1][bank]) begin
      fail($sformatf("%s write was not issued between two adjacent lookups", what));
    end
    $display("tb_acl: %s write between lookups in cycles %0d and %0d, rule %0d then rule %0d",
             what, first, first + 2, old_result.rule, new_result.rule);
  endtask

  // Root, level-0 node, level-1 node, a hash node on level 2 keyed on the
  // destination port, and leaves. A leaf word, the hash entry, the level-1
  // node and the root are then written in turn, each between two lookups of
  // one key, and the lookup before the write must see the old word.
  task automatic write_between(int table_id);
    int           leaf_first;
    int           leaf_second;
    int           leaf_miss;
    int           node0;
    int           node1;
    int           node2;
    int           row;
    bw_acl_node_t n;
    bw_acl_hash_t entry;
    bw_acl_desc_t d;
    bw_acl_rule_t r;
    bw_acl_key_t  k;
    bw_acl_out_t  old_result;
    bw_acl_out_t  new_result;

    leaf_first  = wildcard_leaf(100);
    leaf_second = wildcard_leaf(200);
    leaf_miss   = wildcard_leaf(300);
    node0       = graph.node_next[0]++;
    node1       = graph.node_next[1]++;
    node2       = graph.node_next[WRITE_HASH_LEVEL]++;

    k = gen.key_for(graph.leaf_mem[0][leaf_first], 1'b0);
    k.v[AF_DPORT] = 1'b1;

    n             = '0;
    n.kind        = NODE_HASH;
    n.pred0.field = 4'(AF_DPORT);
    n.child[0]    = graph.leaf_ptr(leaf_miss);
    d             = '0;
    d.field       = 4'(AF_DPORT);
    d.base        = 16'(graph.hash_next[WRITE_HASH_LEVEL]);
    d.bits        = 5'(WRITE_HASH_BITS);
    d.seed        = rng.next32();
    graph.hash_next[WRITE_HASH_LEVEL] += 1 << WRITE_HASH_BITS;
    if (!graph.take_desc(WRITE_HASH_LEVEL, node2, d)) fail("no free descriptor on level 2");
    graph.write_node(WRITE_HASH_LEVEL, node2, n);
    graph.write_descs(1'b0, graph.hash_ptr(WRITE_HASH_LEVEL, node2), WRITE_HASH_LEVEL);

    row         = acl_hash_row(d, 128'(k.dport), graph.hash_rows);
    entry       = '0;
    entry.valid = 1'b1;
    entry.owner = PTR_W'(node2);
    entry.value = 128'(k.dport);
    entry.child = graph.leaf_ptr(leaf_first);
    graph.hash_mem[WRITE_HASH_LEVEL][row] = entry;
    graph.emit(int'(bk_acl_hash(WRITE_HASH_LEVEL)), row, WORD_W'(entry), 1'b0);

    graph.write_node(1, node1, pass_node(graph.hash_ptr(WRITE_HASH_LEVEL, node2)));
    graph.write_node(0, node0, pass_node(graph.node_ptr(node1)));
    graph.set_root(1'b0, table_id, graph.node_ptr(node0));
    leaf_checked[root_row(1'b0, table_id)] = 1'b1;
    load();

    // rule 7 in slot 4 of the leaf
    idle(LATENCY + 2);
    old_result = expect_acl(1'b0, table_id, 1'b1, k);
    r      = graph.leaf_mem[4][leaf_first];
    r.rule = RULE_W'(7);
    graph.leaf_mem[4][leaf_first] = r;
    graph.emit(int'(bk_acl_leaf(4)), leaf_first, WORD_W'(r), 1'b0);
    new_result = expect_acl(1'b0, table_id, 1'b1, k);
    bracket_write(table_id, k, old_result, new_result, int'(bk_acl_leaf(4)), "leaf");

    // hash entry to the second leaf
    idle(LATENCY + 2);
    old_result  = expect_acl(1'b0, table_id, 1'b1, k);
    entry.child = graph.leaf_ptr(leaf_second);
    graph.hash_mem[WRITE_HASH_LEVEL][row] = entry;
    graph.emit(int'(bk_acl_hash(WRITE_HASH_LEVEL)), row, WORD_W'(entry), 1'b0);
    new_result = expect_acl(1'b0, table_id, 1'b1, k);
    bracket_write(table_id, k, old_result, new_result, int'(bk_acl_hash(WRITE_HASH_LEVEL)),
                  "hash entry");

    // level-1 node straight to the miss leaf
    idle(LATENCY + 2);
    old_result = expect_acl(1'b0, table_id, 1'b1, k);
    graph.write_node(1, node1, pass_node(graph.leaf_ptr(leaf_miss)));
    new_result = expect_acl(1'b0, table_id, 1'b1, k);
    bracket_write(table_id, k, old_result, new_result, int'(bk_acl_node(1)), "level-1 node");

    // root straight to the first leaf
    idle(LATENCY + 2);
    old_result = expect_acl(1'b0, table_id, 1'b1, k);
    graph.set_root(1'b0, table_id, graph.leaf_ptr(leaf_first));
    new_result = expect_acl(1'b0, table_id, 1'b1, k);
    bracket_write(table_id, k, old_result, new_result, int'(BK_ACL_ROOT), "root");
  endtask

  // A hash node reached by a pointer without its hash flag reads no
  // descriptor and takes its miss child. A binary node reached by a pointer
  // with the flag reads the descriptor and an entry, and its predicate
  // still decides. Tables 13 to 15 hold the three cases, with results from
  // the model.
  task automatic kind_mismatch();
    int           leaf_hit;
    int           leaf_miss;
    int           hash_node;
    int           bin_node;
    int           row;
    bw_acl_node_t n;
    bw_acl_hash_t entry;
    bw_acl_desc_t d;
    bw_acl_key_t  k;
    bw_acl_key_t  other;
    bw_acl_ptr_t  flagged;
    int           seen[int];

    leaf_hit  = wildcard_leaf(400);
    leaf_miss = wildcard_leaf(500);
    hash_node = graph.node_next[0]++;
    bin_node  = graph.node_next[0]++;
    k = gen.key_for(graph.leaf_mem[0][leaf_hit], 1'b0);
    k.v[AF_DPORT] = 1'b1;

    n             = '0;
    n.kind        = NODE_HASH;
    n.pred0.field = 4'(AF_DPORT);
    n.child[0]    = graph.leaf_ptr(leaf_miss);
    d             = '0;
    d.field       = 4'(AF_DPORT);
    d.base        = 16'(graph.hash_next[0]);
    d.bits        = 5'(2);
    d.seed        = rng.next32();
    graph.hash_next[0] += 4;
    if (!graph.take_desc(0, hash_node, d)) fail("no free descriptor on level 0");
    graph.write_node(0, hash_node, n);
    graph.write_descs(1'b0, graph.hash_ptr(0, hash_node));
    row         = acl_hash_row(d, 128'(k.dport), graph.hash_rows);
    entry       = '0;
    entry.valid = 1'b1;
    entry.owner = PTR_W'(hash_node);
    entry.value = 128'(k.dport);
    entry.child = graph.leaf_ptr(leaf_hit);
    graph.hash_mem[0][row] = entry;
    graph.emit(int'(bk_acl_hash(0)), row, WORD_W'(entry), 1'b0);

    // the exact port decides the binary node, and the flag borrows the
    // hash node's descriptor, whose entry belongs to another owner
    n          = '0;
    n.kind     = NODE_BIN;
    n.pred0    = graph.make_pred(AF_DPORT, PRED_EXACT, 128'(k.dport), 0);
    n.child[0] = graph.leaf_ptr(leaf_miss);
    n.child[1] = graph.leaf_ptr(leaf_hit);
    graph.write_node(0, bin_node, n);
    flagged      = graph.node_ptr(bin_node);
    flagged.hash = 1'b1;
    flagged.desc = graph.hash_ptr(0, hash_node).desc;

    graph.set_root(1'b0, 13, graph.hash_ptr(0, hash_node));
    graph.set_root(1'b0, 14, graph.node_ptr(hash_node));
    graph.set_root(1'b0, 15, flagged);
    for (int t = 13; t <= 15; t++) leaf_checked[root_row(1'b0, t)] = 1'b1;
    load();

    other       = k;
    other.dport = k.dport ^ 16'h0101;
    for (int i = 0; i < 60; i++) begin
      int          t;
      bw_acl_key_t key;
      bw_acl_out_t want;
      bit          damaged;
      t    = 13 + i % 3;
      key  = (i % 6 < 3) ? k : other;
      if (i % 12 == 11) key.v[AF_DPORT] = 1'b0;
      want = expect_from_graph(1'b0, t, key, damaged);
      seen[t * 1000 + int'(want.rule)] = 1;
      send(1'b0, t, 1'b1, key);
    end
    idle(LATENCY + 4);
    // Each table must give both leaves except table 14, whose hash node
    // without a descriptor always takes the miss leaf.
    if (!seen.exists(13 * 1000 + 400) || !seen.exists(13 * 1000 + 500)) fail("hash pointer case");
    if (seen.exists(14 * 1000 + 400) || !seen.exists(14 * 1000 + 500)) fail("plain pointer case");
    if (!seen.exists(15 * 1000 + 400) || !seen.exists(15 * 1000 + 500)) fail("flagged binary case");
    $display("tb_acl: hash flag and node kind disagreement checked on tables 13 to 15");
  endtask

  // Structured value sets: blocks of consecutive ports, the hosts of one
  // subnet and ports at a fixed stride. For each the seed search of the
  // compiler runs with the row of this design and with the affine row of
  // the earlier one, on the region size the compiler would give. Wherever
  // the affine row fits no seed, the mix must fit one, and at least one set
  // must show it. A set is then built into a hash node and looked up.
  task automatic hash_sets();
    value_set_t sets[$];
    int         shown;
    int         level;
    level = 2;

    foreach (sets_ports[i]) begin
      value_set_t vs;
      vs.name  = $sformatf("ports %0d to %0d", sets_ports[i], sets_ports[i] + sets_ports_len[i] - 1);
      vs.field = AF_DPORT;
      for (int j = 0; j < sets_ports_len[i]; j++) vs.values.push_back(128'(sets_ports[i] + j));
      sets.push_back(vs);
    end
    foreach (sets_hosts[i]) begin
      value_set_t vs;
      vs.name  = $sformatf("hosts .%0d to .%0d of %0d.%0d.%0d.0/24", sets_hosts_lo[i],
                           sets_hosts_hi[i], sets_hosts[i][31:24], sets_hosts[i][23:16],
                           sets_hosts[i][15:8]);
      vs.field = AF_DST;
      for (int j = sets_hosts_lo[i]; j <= sets_hosts_hi[i]; j++) begin
        vs.values.push_back({sets_hosts[i][31:8], 8'(j), 96'h0});
      end
      sets.push_back(vs);
    end
    foreach (sets_stride[i]) begin
      value_set_t vs;
      vs.name  = $sformatf("ports %0d + 512 k, k = 0 to %0d", sets_stride[i], sets_stride_len[i] - 1);
      vs.field = AF_DPORT;
      for (int j = 0; j < sets_stride_len[i]; j++) vs.values.push_back(128'(sets_stride[i] + 512 * j));
      sets.push_back(vs);
    end

    shown = 0;
    foreach (sets[i]) begin
      bw_acl_desc_t d;
      int           weight[$];
      int           mix_try;
      int           affine_try;
      int           pairs[2];
      bit [127:0]   values[$];
      values = sets[i].values;
      foreach (values[j]) weight.push_back(1);
      d       = '0;
      d.field = 4'(sets[i].field);
      d.bits  = 5'($clog2(sets[i].values.size()) + 2);
      d.base  = '0;
      mix_try    = graph.fit_seed(values, weight, level, sets[i].field, d, 1'b0);
      affine_try = graph.fit_seed(values, weight, level, sets[i].field, d, 1'b1);

      // the affine row keeps its colliding pairs under every seed
      for (int s = 0; s < 2; s++) begin
        pairs[s] = 0;
        d.seed   = graph.hash_seed(level, sets[i].field, s * 97);
        foreach (sets[i].values[a]) begin
          for (int b = a + 1; b < sets[i].values.size(); b++) begin
            if (acl_hash_row_affine(d, sets[i].values[a], graph.hash_rows) ==
                acl_hash_row_affine(d, sets[i].values[b], graph.hash_rows)) pairs[s]++;
          end
        end
      end
      if (pairs[0] != pairs[1]) fail($sformatf("%s: affine collisions depend on the seed", sets[i].name));

      $display("tb_acl: %-40s %2d values in %3d rows: mix fits at attempt %0d, affine %s",
               sets[i].name, sets[i].values.size(), 1 << int'(d.bits), mix_try,
               affine_try < 0 ? $sformatf("fits no seed of %0d (%0d colliding pairs)",
                                          graph.seed_tries, pairs[0]) :
                                $sformatf("fits at attempt %0d", affine_try));
      if (mix_try < 0) fail($sformatf("%s: no seed of %0d fits with the mix", sets[i].name,
                                      graph.seed_tries));
      if (affine_try < 0 && mix_try >= 0) shown++;
    end
    if (shown == 0) fail("no structured set where only the mix fits a seed");
    $display("tb_acl: %0d of %0d structured sets fit only with the mix", shown, sets.size());

    // one of them as a rule table: every exact port has its own entry
    begin
      bw_acl_rule_t rules[$];
      int           stride_first;
      stride_first = sets_ports.size() + sets_hosts.size();
      foreach (sets[stride_first].values[j]) begin
        bw_acl_rule_t r;
        r              = gen.random_rule(j);
        r.src          = '0;
        r.dst          = '0;
        r.sport        = '0;
        r.proto        = '0;
        r.dscp         = '0;
        r.tcp_flags    = '0;
        r.inport       = '0;
        r.flags        = '0;
        r.dport.care   = 1'b1;
        r.dport.lo     = 16'(sets[stride_first].values[j]);
        r.dport.hi     = 16'(sets[stride_first].values[j]);
        rules.push_back(r);
      end
      graph.hash_bias = 8.0;
      compile_table(rules, 1'b0, 6, "strided ports");
      graph.hash_bias = 1.0;
      if (graph.st_hash.sum() == 0) fail("strided ports built without a hash node");
      if (graph.st_collided.sum() != 0) fail("strided ports left colliding values");
      load();
      for (int i = 0; i < 400; i++) begin
        bw_acl_key_t k;
        k = gen.key_for(rules[rng.range(0, rules.size() - 1)], rng.chance(20));
        if (rng.chance(15)) k.dport = k.dport + 16'(rng.range(1, 3));
        send(1'b0, 6, 1'b1, k);
      end
      inject(6, "desc", 1, 120, 1'b1);
      inject(6, "desc", 2, 120, 1'b1);
    end
  endtask

  // Writes and reads for the ECMP banks, past the FIFO depth, and slots
  // naming those banks. The ACL units own none of them, so they must stay
  // quiet: no done, no read return.
  task automatic foreign_banks();
    logic [BANKS-1:0] banks;
    load();

    // slots without operations
    banks = '0;
    for (int stage = 0; stage < ECMP_STAGES; stage++) banks[bk_ecmp(stage)] = 1'b1;
    foreign_mask = banks;
    repeat (2) @(negedge clk);

    // operations past the fifo depth
    for (int stage = 0; stage < ECMP_STAGES; stage++) begin
      for (int i = 0; i < MOP_FIFO_DEPTH + 2; i++) begin
        bw_mop_t m;
        m       = '0;
        m.valid = 1'b1;
        m.kind  = (i == 1) ? MOP_READ : MOP_WRITE;
        m.bank  = bk_ecmp(stage);
        m.addr  = ADDR_W'(i);
        m.data  = WORD_W'({4{rng.next64()}});
        foreign_ops.push_back(m);
      end
    end
    while (foreign_ops.size() > 0) @(negedge clk);

    // their slots
    for (int i = 0; i < MOP_FIFO_DEPTH + 2; i++) begin
      foreign_mask = banks;
      repeat (2) @(negedge clk);
    end
    idle(LATENCY + 4);
    $display("tb_acl: operations for banks of other units ignored");
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================

  int unsigned seed;
  int          rule_count;
  int          lookup_count;
  int          versions;
  string       mode;

  initial begin
    running = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rules=%d", rule_count)) rule_count = 512;
    if (!$value$plusargs("lookups=%d", lookup_count)) lookup_count = 3000;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("versions=%d", versions)) versions = 2;
    $display("tb_acl: mode %s, %0d rules, node rows %0d, seed %0d", mode, rule_count,
             1 << CFG.acl_node_aw, seed);
    $display("tb_acl: ACL walk %0d, bucket %0d, T_ACL_DONE %0d, ACL part of the block latency %0d of %0d cycles",
             lat_acl_walk(CFG), lat_acl_bucket(CFG), t_acl_done(CFG), lat_acl_branch(CFG),
             LAT_BLOCK_LIMIT);
    if (lat_acl_branch(CFG) > LAT_BLOCK_LIMIT) fail("ACL branch over the block limit");
    rng   = new(64'(seed));
    gen   = new(rng);
    graph = new(CFG, rng);
    init     = '0;
    mop      = '0;
    slot_in  = '0;
    profile_in = '0;
    keys_in  = '0;
    cycle    = 0;
    errors   = 0;
    lookups  = 0;
    hits     = 0;
    mask_next = '0;
    foreign_mask = '0;
    foreach (pending[b]) pending[b] = 0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    init.active = 1'b1;
    for (int r = 0; r < init_rows(CFG); r++) begin
      init.row = INIT_ROW_W'(r);
      @(negedge clk);
    end
    init = '0;
    running = 1'b1;
    foreign_banks();

    if (mode == "directed") begin
      deep_graph(1);
      leaf_errors(1);
      full_leaf(2);
      tied_leaf(3);
      port_table(4, 300);
      for (int level = 4; level < ACL_LEVELS; level++) deep_hash(level + 1, level);
      for (int level = 1; level < 4; level++) deep_hash(level + 8, level);
      write_between(12);
      kind_mismatch();
    end else if (mode == "hash_sets") begin
      hash_sets();
    end else begin
      random_rules(rule_count, lookup_count);
    end
    idle(LATENCY + 4);

    if (exp_acl.size() != 0) fail($sformatf("%0d results never checked", exp_acl.size()));
    $display("tb_acl: %0d lookups, %0d hits, %0d cycles, %0d errors", lookups, hits, cycle, errors);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("tb_acl: %0d operations and %0d headers waiting, %0d lookups done", graph.ops.size(),
             req_q.size(), lookups);
    if (graph.ops.size() > 0) begin
      $display("tb_acl: next operation bank %0d with %0d pending", graph.ops[0].bank,
               pending[graph.ops[0].bank]);
    end
    $fatal(1, "watchdog expired");
  end

endmodule
