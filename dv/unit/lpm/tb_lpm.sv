// =============================================================================
// tb_lpm.sv : LPM unit testbench
// =============================================================================

module tb_lpm;

  import bw_pkg::*;
  import tb_lpm_pkg::*;

  localparam bw_cfg_t CFG = BW_CFG_BUILD;
  localparam int LPM_BANKS = LPM_STAGES + 2;
  localparam int RING = 128;
  localparam int OUT_LAG = lat_lpm(CFG) - 1;
  localparam int WATCHDOG = 2000000;

  // cycles from a bank access to its corrected word
  function automatic int bank_lat(input int bank);
    return tbl_lat(bank, bank_ram_rows(CFG, bank), bank_width(BANK_W'(bank)), bank_ram_cols(bank));
  endfunction

  // Bank access cycle, counted from the cycle the slot enters. Every level
  // reads its bank and then decodes for one cycle, which on a bank with a
  // correction stage is the cycle the corrected word is out.
  function automatic int access_cycle(input int bank);
    bw_stages_t st;
    int         at;
    at = 0;
    for (int b = int'(BK_LPM_L0); b < bank; b++) begin
      st = tbl_stages(b, bank_ram_rows(CFG, b), bank_width(BANK_W'(b)), 1);
      at += bank_lat(b) + (st.ecc ? 0 : 1);
    end
    return at;
  endfunction

  // Cycle whose closing edge accesses the array, counted like access_cycle
  function automatic int array_cycle(input int bank);
    bw_stages_t st;
    st = tbl_stages(bank, bank_ram_rows(CFG, bank), bank_width(BANK_W'(bank)), bank_ram_cols(bank));
    return access_cycle(bank) + int'(st.addr);
  endfunction

  function automatic int code_width(input int bank);
    return secded_w(bank_width(BANK_W'(bank)));
  endfunction

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;
  bw_init_t                init;
  bw_mop_t                 mop;
  logic        [BANKS-1:0] done;
  bw_rd_ret_t              rd_ret;
  bw_ecc_evt_t             ecc_evt;
  bw_slot_t                slot_in;
  bw_keys_t                keys;
  bw_slot_t                slot_out;
  bw_lpm_out_t             lpm_out;

  always #5 clk = ~clk;

  bw_lpm #(
    .CFG      (CFG),
    .keys_t   (bw_keys_t),
    .lpm_out_t(bw_lpm_out_t),
    .mop_t    (bw_mop_t),
    .rd_ret_t (bw_rd_ret_t)
  ) dut (
    .clk      (clk),
    .rst_n    (rst_n),
    .init_i   (init),
    .mop_i    (mop),
    .done_o   (done),
    .rd_ret_o (rd_ret),
    .ecc_evt_o(ecc_evt),
    .slot_i   (slot_in),
    .keys_i   (keys),
    .slot_o   (slot_out),
    .lpm_o    (lpm_out)
  );

  // ===========================================================================
  // Testbench state
  // ===========================================================================

  typedef struct {
    bw_slot_t      slot;
    bw_route_key_t key;
    bit            hit;
    bw_route_t     route;
    bw_err_t       err;
  } expect_t;

  typedef struct {
    bit              valid;
    int              bank;
    int              addr;
    bit [WORD_W-1:0] data;
  } ret_t;

  // An operation can empty a trie word (CUT_SET) or write it back (CUT_CLEAR),
  // which the reference follows from the cycle the operation is bound.
  typedef enum int {
    CUT_NONE,
    CUT_SET,
    CUT_CLEAR
  } cut_t;

  typedef struct {
    bit [1:0]        kind;
    int              addr;
    bit [WORD_W-1:0] data;
    cut_t            cut;
  } op_t;

  typedef struct {
    bit            maint;
    bit            version;
    bw_route_key_t key;
  } scripted_t;

  typedef struct {
    int          at;
    int          bank;
    int          row;
    bit [1023:0] mask;
  } planned_t;

  int                         cycle;
  int                         errors;
  int                         lookups;
  int                         hits;
  int                         err_lookups;
  int                         ops_done;

  expect_t                    expect_ring [     RING];
  logic          [ BANKS-1:0] done_ring   [     RING];
  ret_t                       ret_ring    [     RING];

  // maintenance operations per LPM bank, index 0 is BK_LPM_L0
  op_t                        pending     [LPM_BANKS] [$];
  op_t                        pushed      [LPM_BANKS] [$];
  int                         fifo_level  [LPM_BANKS];
  int                         rr_bank;
  bit                         read_busy;
  bit            [WORD_W-1:0] shadow      [string];

  // tables and images
  lpm_table                   tables      [        2];
  lpm_builder                 builder;
  bit                         version_ok  [        2];
  bit            [ VRF_W-1:0] vrf_a;
  bit            [ VRF_W-1:0] vrf_b;

  // corrupted and emptied words, error events
  bit                         dbe_word    [string];
  int                         dbe_on      [string];
  int                         dbe_off     [string];
  planned_t                   flip_plan   [     $];
  bit                         plan_req;
  bit                         cut_word    [string];
  int                         sbe_seen    [    BANKS];
  int                         dbe_seen    [    BANKS];
  int                         dbe_addr    [    BANKS];

  // stimulus knobs
  int                         maint_pct;
  int                         hdr_pct;
  int                         invalid_pct;
  int                         target_pct;
  bw_route_key_t              targets     [        $];
  int                         target_ver  [        $];
  int                         target_keep [        $];
  bw_route_key_t              queued      [        $];
  scripted_t                  script      [        $];
  int                         swaps;

  task automatic fail(input string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  function automatic bit [127:0] random128();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  function automatic string word_name(input int bank, input int addr);
    return $sformatf("%0d/%0d", bank, addr);
  endfunction

  // ===========================================================================
  // Reference: linear search, and the words a lookup reads
  // ===========================================================================

  // A word with planned flips is uncorrectable for a slot entering now when
  // its array access comes after the damaging edge and not after the repair.
  function automatic bit damaged(input int bank, input int row);
    string name;
    int    edge_cycle;
    name = word_name(bank, row);
    if (!dbe_word.exists(name)) return 1'b0;
    if (!dbe_on.exists(name)) return 1'b1;
    edge_cycle = cycle + array_cycle(bank);
    return dbe_on[name] < edge_cycle && dbe_off[name] >= edge_cycle;
  endfunction

  function automatic expect_t model(input bw_slot_t slot, input bw_route_key_t key);
    expect_t   e;
    int        best;
    int        last;
    int        limit;
    int        row;
    string     name;
    bw_route_t route;
    lpm_table  routes;

    e.slot  = slot;
    e.key   = key;
    e.hit   = 1'b0;
    e.route = '0;
    e.err   = '0;
    if (!slot.hdr || !key.valid) return e;

    routes = tables[slot.version];

    // The walk reads level 0, then nodes while they exist, then the result.
    // An emptied word ends the walk, so only shorter prefixes count.
    row  = l0_row(CFG.vrf_bits, slot.version, key.ipv6, key.vrf, key.dst[127-:8]);
    name = word_name(int'(BK_LPM_L0), row);
    if (damaged(int'(BK_LPM_L0), row)) begin
      e.err = '{dbe: 1'b1, bank: BK_LPM_L0};
      return e;
    end
    limit = cut_word.exists(name) ? 0 : 129;
    last  = key.ipv6 ? LPM_STAGES : V4_STAGES;
    for (int s = 1; s <= last && limit > 128; s++) begin
      name = node_name(slot.version, key.vrf, key.ipv6, s, key.dst & top_mask(8 * s));
      if (!builder.node_row.exists(name)) break;
      row  = builder.node_row[name];
      name = word_name(int'(bk_lpm_node(s)), row);
      if (damaged(int'(bk_lpm_node(s)), row)) begin
        e.err = '{dbe: 1'b1, bank: bk_lpm_node(s)};
        return e;
      end
      // a /8 is held in level 0, not in its stage-1 node
      if (cut_word.exists(name)) limit = (s == 1) ? STRIDE + 1 : STRIDE * s;
    end
    best = routes.longest(key.vrf, key.ipv6, key.dst, limit);
    if (best < 0) return e;
    name = prefix_name(slot.version, routes.list[best]);
    if (damaged(int'(BK_LPM_RES), builder.res_row[name])) begin
      e.err = '{dbe: 1'b1, bank: BK_LPM_RES};
      return e;
    end
    route = routes.list[best].route;
    if (route.valid) begin
      e.hit   = 1'b1;
      e.route = route;
    end
    return e;
  endfunction

  // Reference view of a failing lookup
  function automatic void explain(input expect_t want);
    int         best;
    int         row;
    string      name;
    bw_lpm_l0_t entry;
    lpm_table   routes;
    routes = tables[want.slot.version];
    best = routes.longest(want.key.vrf, want.key.ipv6, want.key.dst);
    row =
        l0_row(CFG.vrf_bits, want.slot.version, want.key.ipv6, want.key.vrf, want.key.dst[127-:8]);
    name = word_name(int'(BK_LPM_L0), row);
    entry = shadow.exists(name) ? bw_lpm_l0_t'(shadow[name][$bits(bw_lpm_l0_t)-1:0]) : '0;
    $display("  level 0 row %0d: best %b/%0d child %b/%0d", row, entry.best_v, entry.best_res,
             entry.child_v, entry.child);
    for (int s = 1; s <= LPM_STAGES; s++) begin
      name = node_name(want.slot.version, want.key.vrf, want.key.ipv6, s,
                       want.key.dst & top_mask(8 * s));
      if (builder.node_row.exists(name))
        $display("  stage %0d node row %0d", s, builder.node_row[name]);
    end
    if (best >= 0) begin
      $display("  longest /%0d %032h result row %0d", routes.list[best].len,
               routes.list[best].value, builder.res_row[prefix_name(want.slot.version,
                                                                    routes.list[best])]);
    end
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // a valid key inside a random prefix of the version's table
  function automatic bw_route_key_t prefix_key(input int version);
    bw_route_key_t key;
    prefix_t       p;

    p         = tables[version].list[$urandom_range(tables[version].list.size()-1)];
    key.valid = 1'b1;
    key.vrf   = p.vrf;
    key.ipv6  = p.ipv6;
    key.dst   = p.value | (random128() & ~top_mask(p.len));
    if (!key.ipv6) key.dst[95:0] = '0;
    return key;
  endfunction

  function automatic bw_route_key_t pick_key(input int version);
    bw_route_key_t key;
    int            roll;
    int            pick;

    if (queued.size() > 0) return queued.pop_front();
    roll = $urandom_range(99);
    if (targets.size() > 0 && roll < target_pct) begin
      pick = $urandom_range(targets.size() - 1);
      key = targets[pick];
      key.dst = (key.dst & top_mask(target_keep[pick])) |
          (random128() & ~top_mask(target_keep[pick]));
    end else if (roll < 75 && tables[version].list.size() > 0) begin
      key = prefix_key(version);
    end else if (roll < 90) begin
      key.vrf  = $urandom_range(1) ? vrf_a : vrf_b;
      key.ipv6 = 1'($urandom());
      key.dst  = random128();
    end else begin
      key.vrf  = VRF_W'($urandom());
      key.ipv6 = 1'($urandom());
      key.dst  = random128();
    end
    if (!key.ipv6) key.dst[95:0] = '0;
    key.valid = ($urandom_range(99) >= invalid_pct);
    return key;
  endfunction

  function automatic int pick_version();
    if (version_ok[0] && version_ok[1]) return $urandom_range(1);
    return version_ok[1] ? 1 : 0;
  endfunction

  function automatic bw_keys_t random_keys();
    bw_keys_t k;
    for (int i = 0; i < $bits(bw_keys_t); i += 32) begin
      k[i+:32] = $urandom();
    end
    return k;
  endfunction

  function automatic logic [BANKS-1:0] foreign_mask();
    logic [BANKS-1:0] mask;
    mask = BANKS'({$urandom(), $urandom(), $urandom()}) & ((BANKS'(1) << NUM_BANKS) - 1'b1);
    for (int k = 0; k < LPM_BANKS; k++) begin
      mask[int'(BK_LPM_L0)+k] = 1'b0;
    end
    return mask;
  endfunction

  // ===========================================================================
  // One clock
  // ===========================================================================

  // Operations of a maintenance slot entering now, one per bound bank
  function automatic void bind_ops(input logic [BANKS-1:0] bound);
    op_t op;
    int  bank;
    int  at;
    for (int k = 0; k < LPM_BANKS; k++) begin
      if (bound[int'(BK_LPM_L0)+k]) begin
        op                  = pushed[k].pop_front();
        bank                = int'(BK_LPM_L0) + k;
        at                  = (cycle + access_cycle(bank)) % RING;
        done_ring[at][bank] = 1'b1;
        if (op.kind == MOP_READ) begin
          at           = (cycle + access_cycle(bank) + bank_lat(bank) + 1) % RING;
          ret_ring[at] = '{valid: 1'b1, bank: bank, addr: op.addr, data: op.data};
        end
        if (op.cut == CUT_SET) cut_word[word_name(bank, op.addr)] = 1'b1;
        if (op.cut == CUT_CLEAR) cut_word.delete(word_name(bank, op.addr));
      end
    end
  endfunction

  task automatic step();
    bw_slot_t                  slot;
    expect_t                   e;
    expect_t                   want;
    bw_route_key_t             key;
    logic          [BANKS-1:0] bound;
    scripted_t                 next;

    @(negedge clk);

    // Planned backdoor flip, acting on the array at the end of this cycle
    if (plan_req) begin
      bw_sim_pkg::flip_req = 1'b0;
      plan_req             = 1'b0;
    end
    if (flip_plan.size() > 0 && flip_plan[0].at == cycle) begin
      bw_sim_pkg::flip_id   = flip_plan[0].bank;
      bw_sim_pkg::flip_row  = flip_plan[0].row;
      bw_sim_pkg::flip_mask = flip_plan[0].mask;
      bw_sim_pkg::flip_req  = 1'b1;
      plan_req              = 1'b1;
      void'(flip_plan.pop_front());
    end

    // Slot: bound one operation per bank that has one in its FIFO
    slot  = '0;
    bound = '0;
    for (int k = 0; k < LPM_BANKS; k++) begin
      if (pushed[k].size() > 0) bound[int'(BK_LPM_L0)+k] = 1'b1;
    end
    keys = random_keys();
    if (script.size() > 0) begin
      next = script.pop_front();
      if (next.maint) begin
        if (bound == '0) fail("scripted maintenance slot without an operation");
        slot.maint = 1'b1;
        slot.mask  = bound;
        bind_ops(bound);
      end else begin
        slot.hdr       = 1'b1;
        slot.version   = next.version;
        keys.route_key = next.key;
        lookups++;
      end
    end else if (bound != '0 && $urandom_range(99) < maint_pct) begin
      slot.maint = 1'b1;
      slot.mask  = bound | (($urandom_range(3) == 0) ? foreign_mask() : '0);
      bind_ops(bound);
    end else if ($urandom_range(99) < hdr_pct) begin
      slot.hdr       = 1'b1;
      slot.version   = 1'(pick_version());
      key            = pick_key(int'(slot.version));
      keys.route_key = key;
      lookups++;
    end else begin
      slot.version = 1'($urandom());
    end
    slot_in                 = slot;
    e                       = model(slot, keys.route_key);
    expect_ring[cycle%RING] = e;
    if (e.hit) hits++;
    if (e.err.dbe) err_lookups++;

    // Operation: round robin over banks with room, one read in flight
    mop = '0;
    for (int n = 0; n < LPM_BANKS; n++) begin
      int k;
      k = (rr_bank + n) % LPM_BANKS;
      if (pending[k].size() > 0 && fifo_level[k] < MOP_FIFO_DEPTH
          && !(pending[k][0].kind == MOP_READ && read_busy)) begin
        op_t op;
        op         = pending[k].pop_front();
        mop.valid  = 1'b1;
        mop.kind   = op.kind;
        mop.bank   = BANK_W'(int'(BK_LPM_L0) + k);
        mop.addr   = ADDR_W'(op.addr);
        mop.poison = 1'b0;
        mop.data   = op.data;
        if (op.kind == MOP_READ) begin
          read_busy = 1'b1;
          op.data   = shadow[word_name(int'(BK_LPM_L0)+k, op.addr)];
        end
        pushed[k].push_back(op);
        fifo_level[k]++;
        rr_bank = (k + 1) % LPM_BANKS;
        break;
      end
    end
    if (!mop.valid && $urandom_range(7) == 0) begin
      // an operation for a bank outside this unit
      mop.valid = 1'b1;
      mop.kind  = MOP_WRITE;
      mop.bank  = BK_ACL_ROOT;
      mop.addr  = ADDR_W'($urandom());
      mop.data  = {WORD_W / 32{$urandom()}};
    end

    // Banks that execute in this cycle
    #1;
    if (rst_n && done !== done_ring[cycle%RING]) begin
      fail($sformatf("done %h, expected %h", done, done_ring[cycle%RING]));
    end
    for (int k = 0; k < LPM_BANKS; k++) begin
      if (done_ring[cycle%RING][int'(BK_LPM_L0)+k]) begin
        fifo_level[k]--;
        ops_done++;
      end
    end
    done_ring[cycle%RING] = '0;

    // Maintenance read return
    if (rst_n) begin
      ret_t r;
      r = ret_ring[cycle%RING];
      if (rd_ret.valid !== r.valid) begin
        fail($sformatf("read return valid %b, expected %b", rd_ret.valid, r.valid));
      end else if (r.valid) begin
        if (int'(rd_ret.bank) != r.bank || int'(rd_ret.addr) != r.addr || rd_ret.kind != MOP_READ
            || rd_ret.data !== r.data || rd_ret.sbe || rd_ret.dbe) begin
          fail($sformatf("read return bank %0d addr %0d wrong", r.bank, r.addr));
        end
        read_busy = 1'b0;
      end else if (rd_ret !== '0) begin
        fail("idle read return is not zero");
      end
      ret_ring[cycle%RING] = '{valid: 1'b0, bank: 0, addr: 0, data: '0};
    end

    @(posedge clk);
    #1;

    // Lookup result of the slot that entered lat_lpm(CFG) cycles ago
    want = expect_ring[(cycle+RING-OUT_LAG)%RING];
    if (rst_n && cycle >= OUT_LAG) begin
      if (slot_out !== want.slot) begin
        fail($sformatf("slot %h, expected %h", slot_out, want.slot));
      end else if (lpm_out.hit !== want.hit || lpm_out.route !== want.route || lpm_out.err !== want.err) begin
        fail($sformatf(
             "v%0d vrf %0d ipv6 %0d dst %032h: hit %b route %h err %b/%0d, expected %b %h %b/%0d",
             want.slot.version,
             want.key.vrf,
             want.key.ipv6,
             want.key.dst,
             lpm_out.hit,
             lpm_out.route,
             lpm_out.err.dbe,
             lpm_out.err.bank,
             want.hit,
             want.route,
             want.err.dbe,
             want.err.bank
             ));
        explain(want);
      end
    end

    // Error events
    for (int b = 0; b < BANKS; b++) begin
      if (ecc_evt.sbe[b]) sbe_seen[b]++;
      if (ecc_evt.dbe[b]) begin
        dbe_seen[b]++;
        if (int'(ecc_evt.bank) == b) dbe_addr[b] = int'(ecc_evt.addr);
      end
    end

    cycle++;
  endtask

  // The driver calls step() every cycle once running is set, and the phases
  // below only change knobs and wait, so that step() has one call site.
  bit running;

  initial begin
    wait (running);
    forever step();
  end

  task automatic run(input int length);
    int stop_at;
    stop_at = cycle + length;
    while (cycle < stop_at) @(posedge clk);
  endtask

  task automatic drain();
    int saved_hdr;
    saved_hdr = hdr_pct;
    hdr_pct   = 0;
    while (!ops_idle()) @(posedge clk);
    run(lat_lpm(CFG) + 4);
    hdr_pct = saved_hdr;
  endtask

  function automatic bit ops_idle();
    for (int k = 0; k < LPM_BANKS; k++) begin
      if (pending[k].size() > 0 || pushed[k].size() > 0 || fifo_level[k] != 0) return 1'b0;
    end
    return !read_busy;
  endfunction

  // ===========================================================================
  // Tables
  // ===========================================================================

  function automatic bw_route_t random_route();
    bw_route_t r;
    r.valid    = ($urandom_range(99) < 92);
    r.is_group = 1'($urandom());
    r.id       = NH_W'($urandom());
    return r;
  endfunction

  // A chain of every length on one address, then random prefixes, half of
  // them under a few shared addresses so that they overlap
  function automatic void fill_group(input lpm_table routes, input bit [VRF_W-1:0] vrf,
                                     input bit ipv6, input int count);
    prefix_t         p;
    bit      [127:0] chain;
    bit      [127:0] bases [4];
    int              last;

    last  = ipv6 ? V6_LAST : V4_LAST;
    chain = random128();
    foreach (bases[i]) bases[i] = random128();
    p.vrf  = vrf;
    p.ipv6 = ipv6;
    for (int len = 0; len <= last; len++) begin
      p.len   = len;
      p.value = chain;
      p.route = random_route();
      routes.add(p);
    end
    repeat (count) begin
      p.len   = ($urandom_range(3) == 0) ? $urandom_range(STRIDE) : $urandom_range(last);
      p.value = $urandom_range(1) ? bases[$urandom_range(3)] : random128();
      p.route = random_route();
      routes.add(p);
    end
  endfunction

  function automatic void make_tables();
    lpm_table next;
    prefix_t  p;
    tables[0] = new();
    fill_group(tables[0], vrf_a, 1'b0, 120);
    fill_group(tables[0], vrf_a, 1'b1, 60);
    fill_group(tables[0], vrf_b, 1'b0, 120);
    fill_group(tables[0], vrf_b, 1'b1, 60);

    // version 1 drops, changes and adds prefixes
    next = new();
    foreach (tables[0].list[i]) begin
      p = tables[0].list[i];
      if ($urandom_range(4) == 0) continue;
      if ($urandom_range(3) == 0) p.route = random_route();
      next.add(p);
    end
    fill_group(next, vrf_a, 1'b0, 40);
    fill_group(next, vrf_b, 1'b1, 30);
    tables[1] = next;
  endfunction

  task automatic queue_image(input int from);
    for (int i = from; i < builder.image.size(); i++) begin
      word_t w;
      op_t   op;
      w       = builder.image[i];
      op.kind = MOP_WRITE;
      op.addr = w.addr;
      op.data = w.data;
      op.cut  = CUT_NONE;
      pending[w.bank-int'(BK_LPM_L0)].push_back(op);
      shadow[word_name(w.bank, w.addr)] = w.data;
    end
  endtask

  // ===========================================================================
  // Phases
  // ===========================================================================

  task automatic phase_reset_init();
    slot_in = '0;
    keys    = '0;
    mop     = '0;
    init    = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (int row = 0; row < init_rows(CFG); row++) begin
      @(negedge clk);
      init.active = 1'b1;
      init.row    = INIT_ROW_W'(row);
    end
    @(negedge clk);
    init = '0;
  endtask

  task automatic phase_load(input int version, input int lookup_pct);
    int from;
    from = builder.image.size();
    builder.build(version, tables[version]);
    if (builder.overflow) $fatal(1, "routes does not fit this configuration");
    queue_image(from);
    maint_pct = (lookup_pct == 0) ? 100 : 30;
    hdr_pct   = lookup_pct;
    while (!ops_idle()) @(posedge clk);
    drain();
    version_ok[version] = 1'b1;
    $display("version %0d loaded: %0d words", version, builder.image.size() - from);
  endtask

  task automatic phase_read_back(input int count);
    string names[$];
    foreach (shadow[n]) names.push_back(n);
    repeat (count) begin
      string name;
      int    bank;
      int    addr;
      op_t   op;
      name = names[$urandom_range(names.size()-1)];
      void'($sscanf(name, "%d/%d", bank, addr));
      op.kind = MOP_READ;
      op.addr = addr;
      op.data = '0;
      op.cut  = CUT_NONE;
      pending[bank-int'(BK_LPM_L0)].push_back(op);
    end
    maint_pct = 50;
    hdr_pct   = 50;
    drain();
  endtask

  // Targets are keys whose walk reaches a node at the chosen stage
  function automatic void add_target(input int version, input int min_len);
    prefix_t p;
    repeat (200) begin
      p = tables[version].list[$urandom_range(tables[version].list.size()-1)];
      if (p.len >= min_len) begin
        bw_route_key_t key;
        key.valid = 1'b1;
        key.vrf   = p.vrf;
        key.ipv6  = p.ipv6;
        key.dst   = p.value;
        targets.push_back(key);
        target_ver.push_back(version);
        target_keep.push_back(p.len);
        return;
      end
    end
  endfunction

  // Words read by a target lookup, as bank/row pairs
  function automatic void path_words(input int t, output int banks[$], output int rows[$]);
    bw_route_key_t key;
    int            version;
    int            best;
    int            last;
    string         name;
    key     = targets[t];
    version = target_ver[t];
    banks.push_back(int'(BK_LPM_L0));
    rows.push_back(l0_row(CFG.vrf_bits, version, key.ipv6, key.vrf, key.dst[127-:8]));
    last = key.ipv6 ? LPM_STAGES : V4_STAGES;
    for (int s = 1; s <= last; s++) begin
      name = node_name(version, key.vrf, key.ipv6, s, key.dst & top_mask(8 * s));
      if (!builder.node_row.exists(name)) break;
      banks.push_back(int'(bk_lpm_node(s)));
      rows.push_back(builder.node_row[name]);
    end
    best = tables[version].longest(key.vrf, key.ipv6, key.dst);
    if (best >= 0) begin
      banks.push_back(int'(BK_LPM_RES));
      rows.push_back(builder.res_row[prefix_name(version, tables[version].list[best])]);
    end
  endfunction

  // Callers drain the pipeline first, so no lookup is in flight
  task automatic flip(input int bank, input int row, input bit [1023:0] mask);
    @(negedge clk);
    bw_sim_pkg::flip_id   = bank;
    bw_sim_pkg::flip_row  = row;
    bw_sim_pkg::flip_mask = mask;
    bw_sim_pkg::flip_req  = 1'b1;
    @(negedge clk);
    bw_sim_pkg::flip_req = 1'b0;
  endtask

  function automatic bit [1023:0] bit_mask(input int bank, input int flips);
    bit [1023:0] mask;
    int          width;
    width = code_width(bank);
    mask  = '0;
    while ($countones(mask) < flips) mask[$urandom_range(width-1)] = 1'b1;
    return mask;
  endfunction

  function automatic void clear_events();
    for (int b = 0; b < BANKS; b++) begin
      sbe_seen[b] = 0;
      dbe_seen[b] = 0;
      dbe_addr[b] = -1;
    end
  endfunction

  // Single-bit errors on target paths are corrected and logged
  task automatic phase_sbe(input int count);
    int          banks [$];
    int          rows  [$];
    int          fb    [$];
    int          fr    [$];
    bit [1023:0] fm    [$];
    bit          chosen[string];
    targets.delete();
    target_ver.delete();
    target_keep.delete();
    repeat (count) add_target(pick_version(), 9);
    foreach (targets[t]) begin
      int pick;
      banks.delete();
      rows.delete();
      path_words(t, banks, rows);
      pick = $urandom_range(banks.size() - 1);
      if (chosen.exists(word_name(banks[pick], rows[pick]))) continue;
      chosen[word_name(banks[pick], rows[pick])] = 1'b1;
      fb.push_back(banks[pick]);
      fr.push_back(rows[pick]);
      fm.push_back(bit_mask(banks[pick], 1));
    end
    hdr_pct = 0;
    drain();
    foreach (fb[i]) flip(fb[i], fr[i], fm[i]);
    clear_events();
    hdr_pct     = 100;
    target_pct  = 60;
    invalid_pct = 0;
    run(40 * count);
    hdr_pct = 0;
    drain();
    foreach (fb[i]) begin
      if (sbe_seen[fb[i]] == 0) fail($sformatf("no sbe event from bank %0d", fb[i]));
    end
    for (int b = 0; b < BANKS; b++) begin
      if (dbe_seen[b] != 0) fail($sformatf("dbe event from bank %0d on single-bit errors", b));
    end
    foreach (fb[i]) flip(fb[i], fr[i], fm[i]);
    target_pct  = 0;
    invalid_pct = 6;
    hdr_pct     = 90;
    $display("sbe: %0d words", fb.size());
  endtask

  // A double-bit error on a target path is reported with its bank
  task automatic phase_dbe(input int where);
    int          banks[$];
    int          rows [$];
    int          pick;
    bit [1023:0] mask;
    targets.delete();
    target_ver.delete();
    target_keep.delete();
    add_target(pick_version(), 9);
    path_words(0, banks, rows);
    case (where)
      0:       pick = 0;
      1:       pick = banks.size() - 1;
      default: pick = $urandom_range(1, banks.size() - 1);
    endcase
    // keep the path bits down to the corrupted node so that most targets reach it
    if (banks[pick] != int'(BK_LPM_RES) && banks[pick] != int'(BK_LPM_L0)) begin
      target_keep[0] = 8 * (banks[pick] - int'(BK_LPM_N1) + 1);
    end else begin
      target_keep[0] = 128;
    end
    mask    = bit_mask(banks[pick], 2);
    hdr_pct = 0;
    drain();
    flip(banks[pick], rows[pick], mask);
    dbe_word[word_name(banks[pick], rows[pick])] = 1'b1;
    clear_events();
    hdr_pct     = 100;
    target_pct  = 60;
    invalid_pct = 15;
    run(400);
    hdr_pct = 0;
    drain();
    if (dbe_seen[banks[pick]] == 0) begin
      fail($sformatf("no dbe event from bank %0d", banks[pick]));
    end else if (dbe_addr[banks[pick]] != rows[pick]) begin
      fail($sformatf("dbe event address %0d, expected %0d", dbe_addr[banks[pick]], rows[pick]));
    end
    flip(banks[pick], rows[pick], mask);
    dbe_word.delete();
    target_pct  = 0;
    invalid_pct = 6;
    hdr_pct     = 90;
    $display("dbe: bank %0d row %0d", banks[pick], rows[pick]);
  endtask

  // ===========================================================================
  // Writes between lookups
  // ===========================================================================

  // The trie word a key reads on a level, or an empty name when the walk
  // does not reach that level
  function automatic string walk_word(input int version, input bw_route_key_t key, input int bank);
    string name;
    int    stage;
    if (bank == int'(BK_LPM_L0)) begin
      return word_name(bank, l0_row(CFG.vrf_bits, version, key.ipv6, key.vrf, key.dst[127-:8]));
    end
    stage = bank - int'(BK_LPM_N1) + 1;
    name  = node_name(version, key.vrf, key.ipv6, stage, key.dst & top_mask(8 * stage));
    if (!builder.node_row.exists(name)) return "";
    return word_name(bank, builder.node_row[name]);
  endfunction

  // One write between two lookups of the written word in adjacent slots. The
  // lookup of the first slot reaches the bank before the write and sees the
  // old word, the one of the third slot sees the new word.
  task automatic write_between(input int version, input bw_route_key_t key, input int bank,
                               input int row, input bit [WORD_W-1:0] data, input cut_t cut);
    op_t op;
    int  k;
    k       = bank - int'(BK_LPM_L0);
    op.kind = MOP_WRITE;
    op.addr = row;
    op.data = data;
    op.cut  = cut;
    pending[k].push_back(op);
    shadow[word_name(bank, row)] = data;
    while (pending[k].size() > 0) @(posedge clk);
    script.push_back('{maint: 1'b0, version: 1'(version), key: key});
    script.push_back('{maint: 1'b1, version: 1'b0, key: '0});
    script.push_back('{maint: 1'b0, version: 1'(version), key: key});
    while (script.size() > 0) @(posedge clk);
    drain();
  endtask

  // A word on a lookup path is emptied and written back, each time between
  // two lookups of it, on every trie bank with access stages
  task automatic phase_swap();
    int banks    [$];
    int saved_pct;
    for (int b = int'(BK_LPM_L0); b < int'(BK_LPM_RES); b++) begin
      if (bank_lat(b) > 1) banks.push_back(b);
    end
    if (banks.size() == 0) banks.push_back(int'(bk_lpm_node(2)));
    saved_pct = maint_pct;
    maint_pct = 0;
    drain();
    foreach (banks[i]) begin
      bw_route_key_t     key;
      bw_slot_t          slot;
      expect_t           old_want;
      expect_t           new_want;
      string             name;
      int                row;
      int                bank;
      int                version;
      bit                found;
      bit   [WORD_W-1:0] old;
      bank  = banks[i];
      found = 1'b0;
      repeat (2000) begin
        version = pick_version();
        key     = prefix_key(version);
        name = walk_word(version, key, bank);
        if (name == "") continue;
        slot         = '0;
        slot.hdr     = 1'b1;
        slot.version = 1'(version);
        old_want     = model(slot, key);
        cut_word[name] = 1'b1;
        new_want     = model(slot, key);
        cut_word.delete(name);
        if (old_want.hit != new_want.hit || old_want.route != new_want.route) begin
          found = 1'b1;
          break;
        end
      end
      if (!found) begin
        fail($sformatf("no lookup whose result changes with a word of bank %0d", bank));
        continue;
      end
      void'($sscanf(name, "%d/%d", bank, row));
      old = shadow[name];
      write_between(version, key, bank, row, '0, CUT_SET);
      write_between(version, key, bank, row, old, CUT_CLEAR);
      swaps++;
      $display("write between lookups: bank %0d row %0d, latency %0d", bank, row, bank_lat(bank));
    end
    maint_pct = saved_pct;
  endtask

  // ===========================================================================
  // Flips between lookups in flight
  // ===========================================================================

  localparam int WINDOW = 3;

  // The word of a bank that a lookup of the key reads, or an empty name
  function automatic string flight_word(input int version, input bw_route_key_t key,
                                        input int bank);
    int best;
    if (bank != int'(BK_LPM_RES)) return walk_word(version, key, bank);
    best = tables[version].longest(key.vrf, key.ipv6, key.dst);
    if (best < 0) return "";
    return word_name(bank, builder.res_row[prefix_name(version, tables[version].list[best])]);
  endfunction

  // A double-bit flip damages a word on the path of one key while lookups of
  // that key enter every cycle, and a second flip repairs it WINDOW cycles
  // later. Exactly the lookups whose array access lies after the first edge
  // and not after the second report the bank. Every bank with a latency above
  // 1 is covered, and the result bank always.
  task automatic phase_flight();
    int banks[$];
    int saved_maint;
    int saved_hdr;
    for (int b = int'(BK_LPM_L0); b <= int'(BK_LPM_RES); b++) begin
      if (bank_lat(b) > 1 || b == int'(BK_LPM_RES)) banks.push_back(b);
    end
    saved_maint = maint_pct;
    saved_hdr   = hdr_pct;
    maint_pct   = 0;
    hdr_pct     = 0;
    drain();
    foreach (banks[i]) begin
      bw_route_key_t          key;
      string                  name;
      bit            [1023:0] mask;
      int                     bank;
      int                     row;
      int                     version;
      int                     flip_on;
      int                     flip_off;
      int                     damaged_before;
      bit                     found;
      bank  = banks[i];
      found = 1'b0;
      repeat (2000) begin
        version = pick_version();
        key     = prefix_key(version);
        name = flight_word(version, key, bank);
        if (name != "") begin
          found = 1'b1;
          break;
        end
      end
      if (!found) begin
        fail($sformatf("no lookup reads a word of bank %0d", bank));
        continue;
      end
      void'($sscanf(name, "%d/%d", bank, row));

      // lookups entering from the next cycle on, the first damaged one 8 cycles ahead
      flip_on  = cycle + 7 + array_cycle(bank);
      flip_off = flip_on + WINDOW;
      mask     = bit_mask(bank, 2);
      dbe_word[name] = 1'b1;
      dbe_on[name]   = flip_on;
      dbe_off[name]  = flip_off;
      flip_plan.push_back('{at: flip_on, bank: bank, row: row, mask: mask});
      flip_plan.push_back('{at: flip_off, bank: bank, row: row, mask: mask});
      damaged_before = err_lookups;
      clear_events();
      repeat (2 * WINDOW + 16) script.push_back('{maint: 1'b0, version: 1'(version), key: key});
      while (script.size() > 0 || flip_plan.size() > 0) @(posedge clk);
      drain();

      if (err_lookups - damaged_before != WINDOW) begin
        fail($sformatf("bank %0d: the reference damaged %0d lookups, expected %0d", bank,
                       err_lookups - damaged_before, WINDOW));
      end
      if (dbe_seen[bank] != WINDOW || dbe_addr[bank] != row) begin
        fail($sformatf("bank %0d row %0d: %0d dbe events at row %0d, expected %0d", bank, row,
                       dbe_seen[bank], dbe_addr[bank], WINDOW));
      end
      for (int b = 0; b < BANKS; b++) begin
        if (b != bank && dbe_seen[b] != 0) fail($sformatf("dbe event from bank %0d", b));
      end
      dbe_word.delete(name);
      dbe_on.delete(name);
      dbe_off.delete(name);
      $display("flips in flight: bank %0d row %0d, array access %0d cycles after entry", bank, row,
               array_cycle(bank));
    end
    maint_pct = saved_maint;
    hdr_pct   = saved_hdr;
  endtask

  // ===========================================================================
  // Sizing at BW_CFG_MAX
  // ===========================================================================

  function automatic int mixed_len(input bit ipv6);
    int roll;
    roll = $urandom_range(99);
    if (!ipv6) begin
      if (roll < 60) return 24;
      if (roll < 85) return $urandom_range(17, 23);
      if (roll < 95) return $urandom_range(9, 16);
      return $urandom_range(25, V4_LAST);
    end
    if (roll < 50) return 48;
    if (roll < 75) return $urandom_range(32, 47);
    if (roll < 90) return $urandom_range(49, 64);
    return $urandom_range(65, V6_LAST);
  endfunction

  function automatic void sizing_table(input lpm_table routes, input bit mixed);
    prefix_t p;
    p.vrf = '0;
    for (int f = 0; f < 2; f++) begin
      int total;
      total  = routes.list.size() + (f ? 8192 : 32768);
      p.ipv6 = 1'(f);
      while (routes.list.size() < total) begin
        p.len   = mixed ? mixed_len(p.ipv6) : $urandom_range(p.ipv6 ? V6_LAST : V4_LAST);
        p.value = random128();
        if (!p.ipv6) p.value[95:0] = '0;
        p.route = random_route();
        routes.add(p);
      end
    end
  endfunction

  task automatic phase_sizing();
    lpm_table   routes;
    lpm_builder sizer;
    string      title  [2];
    bit         fits;
    title[0] = "uniform lengths: 32768 IPv4 (/0 to /31) and 8192 IPv6 (/0 to /127), BW_CFG_MAX";
    title[1] = "mixed lengths: 32768 IPv4 (60% /24) and 8192 IPv6 (50% /48), BW_CFG_MAX";
    fits     = 1'b1;
    for (int mixed = 0; mixed < 2; mixed++) begin
      routes = new();
      sizing_table(routes, 1'(mixed));
      sizer = new(BW_CFG_MAX, 1'b0);
      sizer.build(0, routes);
      sizer.report(title[mixed]);
      if (sizer.overflow) fits = 1'b0;
    end
    if (!fits) fail("a sizing routes does not fit BW_CFG_MAX");
  endtask

  // ===========================================================================
  // Decode edges
  // ===========================================================================

  // The goals are counted on the linear search, so they hold for the
  // stimulus whatever the design returns
  task automatic edge_goals(input probe_key_t probes[$]);
    int            int_seen  [255];
    int            byte_seen [256];
    int            child_seen[256];
    int            last_v4;
    int            last_v6;
    int            best;
    int            len;
    int            stage;
    int            rel;
    bit      [7:0] value;
    prefix_t       p;

    foreach (int_seen[i]) int_seen[i] = 0;
    foreach (byte_seen[i]) byte_seen[i] = 0;
    foreach (child_seen[i]) child_seen[i] = 0;
    last_v4 = 0;
    last_v6 = 0;
    foreach (probes[k]) begin
      bw_route_key_t key;
      key   = probes[k].key;
      value = key.dst[127-STRIDE*probes[k].stage-:STRIDE];
      byte_seen[value]++;
      best = tables[0].longest(key.vrf, key.ipv6, key.dst);
      if (best < 0) continue;
      p     = tables[0].list[best];
      len   = p.len;
      stage = len / STRIDE;
      rel   = len % STRIDE;
      if (len > STRIDE && stage == probes[k].stage) begin
        int_seen[(1<<rel)-1+(int'(p.value[127-STRIDE*stage-:STRIDE])>>(STRIDE-rel))]++;
      end
      if (probes[k].ext_kind == EXT_ALL && stage == probes[k].stage + 1) child_seen[value]++;
      if (!key.ipv6 && stage == V4_STAGES) last_v4++;
      if (key.ipv6 && stage == LPM_STAGES) last_v6++;
    end

    foreach (int_seen[i]) begin
      if (int_seen[i] == 0) fail($sformatf("no lookup ends on int_bmp bit %0d", i));
    end
    foreach (byte_seen[i]) begin
      if (byte_seen[i] == 0) fail($sformatf("no lookup uses stride byte %0d", i));
    end
    foreach (child_seen[i]) begin
      if (child_seen[i] == 0) fail($sformatf("no lookup reaches child %0d of a full node", i));
    end
    if (last_v4 == 0 || last_v6 == 0) fail("no lookup ends at the last stage of a family");
    $display("lookups ending at stage %0d (IPv4) %0d, at stage %0d (IPv6) %0d", V4_STAGES, last_v4,
             LPM_STAGES, last_v6);
  endtask

  task automatic phase_edges();
    lpm_edge_plan plan;
    builder          = new(CFG, 1'b1);
    builder.last_ext = 1'b1;
    plan             = new(builder, vrf_a);
    plan.make();
    tables[0] = plan.routes;
    $display("edge plan: %0d prefixes, %0d lookups", plan.routes.list.size(), plan.keys.size());
    edge_goals(plan.keys);

    phase_reset_init();
    running = 1'b1;
    phase_load(0, 0);
    builder.report("edge plan rows");
    phase_read_back(64);

    plan.keys.shuffle();
    foreach (plan.keys[k]) queued.push_back(plan.keys[k].key);
    maint_pct   = 0;
    invalid_pct = 0;
    hdr_pct     = 100;
    while (queued.size() > 0) @(posedge clk);
    drain();
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    int    seed;
    int    length;
    string mode;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("lookups=%d", length)) length = 20000;
    void'($urandom(seed));

    cycle       = 0;
    errors      = 0;
    lookups     = 0;
    hits        = 0;
    err_lookups = 0;
    ops_done    = 0;
    swaps       = 0;
    rr_bank     = 0;
    read_busy   = 1'b0;
    running     = 1'b0;
    maint_pct   = 100;
    hdr_pct     = 0;
    invalid_pct = 6;
    target_pct  = 0;
    version_ok  = '{1'b0, 1'b0};
    foreach (expect_ring[i])
    expect_ring[i] = '{slot: '0, key: '0, hit: 1'b0, route: '0, err: '0};
    foreach (done_ring[i]) done_ring[i] = '0;
    foreach (ret_ring[i]) ret_ring[i] = '{valid: 1'b0, bank: 0, addr: 0, data: '0};
    foreach (fifo_level[k]) fifo_level[k] = 0;
    plan_req    = 1'b0;
    clear_events();

    if (!$value$plusargs("mode=%s", mode)) mode = "walk";
    if ($test$plusargs("sizing")) begin
      phase_sizing();
    end else if (mode == "edges") begin
      vrf_a = VRF_W'($urandom());
      phase_edges();
      $display("lookups %0d hits %0d operations %0d cycles %0d", lookups, hits, ops_done, cycle);
      if (hits < lookups * 9 / 10) fail("too few hits for a meaningful test");
    end else if (mode == "flight") begin
      vrf_a = VRF_W'($urandom());
      vrf_b = vrf_a + VRF_W'($urandom_range(1, (1 << VRF_W) - 1));
      make_tables();
      builder = new(CFG, 1'b1);

      phase_reset_init();
      running = 1'b1;
      phase_load(0, 0);
      phase_load(1, 60);
      phase_flight();
      $display("lookups %0d hits %0d errors reported %0d operations %0d", lookups, hits,
               err_lookups, ops_done);
    end else begin
      vrf_a = VRF_W'($urandom());
      vrf_b = vrf_a + VRF_W'($urandom_range(1, (1 << VRF_W) - 1));
      make_tables();
      builder = new(CFG, 1'b1);

      phase_reset_init();
      running = 1'b1;
      phase_load(0, 0);
      phase_read_back(40);
      phase_load(1, 60);
      hdr_pct = 90;
      run(length);
      phase_swap();
      phase_sbe(8);
      for (int i = 0; i < 6; i++) phase_dbe(i % 3);
      hdr_pct = 90;
      run(length / 4);
      drain();
      $display("lookups %0d hits %0d errors reported %0d operations %0d writes between lookups %0d",
               lookups, hits, err_lookups, ops_done, swaps);
      if (hits < lookups / 4) fail("too few hits for a meaningful test");
    end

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
