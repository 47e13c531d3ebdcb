// =============================================================================
// tb_lpm.sv : LPM unit testbench
// =============================================================================

module tb_lpm;

  import bw_pkg::*;
  import tb_lpm_pkg::*;

  localparam bw_cfg_t CFG = BW_CFG_BUILD;
  localparam int LEVELS = LPM_STAGES + 1;
  localparam int RING = 128;
  localparam int WATCHDOG = 3000000;

  // ===========================================================================
  // Banks and access cycles
  // ===========================================================================

  // in_unit and unit_banks stay in the module, because LPM_BANKS is an
  // elaboration constant.

  // walk and prefix arrays of both families and the result array, without
  // the two walk arrays that are left out
  function automatic bit in_unit(input int bank);
    return (is_lpm_walk_bank(bank) || is_lpm_pfx_bank(bank) || bank == int'(BK_LPM_RES)) &&
        !is_lpm_absent_bank(bank);
  endfunction

  function automatic int unit_banks();
    int count;
    count = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) if (in_unit(bank)) count++;
    return count;
  endfunction

  localparam int LPM_BANKS = unit_banks();

  // Operation queue k serves the k-th bank of the unit in bank order
  int bank_list[LPM_BANKS];
  int queue_index[BANKS];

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
    bit              sbe;
    bit              dbe;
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
    bit              poison;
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

  // word states of the damage model
  localparam int CLEAN = 0;
  localparam int SBE = 1;
  localparam int DBE = 2;

  // set at time zero, because bank_lat is not a constant function
  int                         latency;
  int                         out_lag;
  int                         cycle;
  int                         errors;
  int                         lookups;
  int                         hits;
  int                         err_lookups;
  int                         ops_done;
  int                         events_checked;

  expect_t                    expect_ring [     RING];
  logic          [ BANKS-1:0] done_ring   [     RING];
  ret_t                       ret_ring    [     RING];
  logic          [ BANKS-1:0] sbe_ring    [     RING];
  logic          [ BANKS-1:0] dbe_ring    [     RING];
  int                         addr_ring   [     RING] [BANKS];

  // maintenance operations per queue, see queue_bank
  op_t                        pending     [LPM_BANKS] [$];
  op_t                        pushed      [LPM_BANKS] [$];
  int                         fifo_level  [LPM_BANKS];
  int                         rr_bank;
  bit                         read_busy;
  bit                         slot_alone;
  bit            [WORD_W-1:0] shadow      [string];

  // tables and images
  lpm_table                   tables      [        2];
  lpm_builder                 builder;
  bit                         version_ok  [        2];
  bit            [ VRF_W-1:0] vrf_a;
  bit            [ VRF_W-1:0] vrf_b;

  // damaged and emptied words, error events
  int                         bad_kind    [string];
  int                         bad_on      [string];
  int                         bad_off     [string];
  bit            [WORD_W-1:0] bad_data    [string];
  planned_t                   flip_plan   [     $];
  bit                         plan_req;
  bit                         cut_word    [string];
  int                         sbe_seen    [    BANKS];
  int                         dbe_seen    [    BANKS];
  int                         dbe_addr    [    BANKS];
  int                         late_reads;
  int                         late_hits;
  int                         ops_bank    [    BANKS];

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
  bit                         alternate;
  bit                         next_ipv6;
  int                         family_lookups[2];
  bit                         running;

  localparam int WINDOW = 3;

  // Access cycles of the build, and the unit latency against lat_lpm. The
  // package figures are taken at elaboration: called at run time, their
  // geometry functions were inlined at each call into several megabytes of
  // C++.
  localparam int PKG_LAT = lat_lpm(CFG);
  localparam int PKG_LAG_V4 = lpm_lag(CFG, 1'b0);
  localparam int PKG_LAG_V6 = lpm_lag(CFG, 1'b1);

  // Module tasks and functions are inlined by Verilator at every call site,
  // while class methods are called, so the bench code is compiled once.
  class lpm_bench;

    // ======================================================================
    // Banks and access cycles
    // ======================================================================

    static function automatic int queue_bank(input int k);
      return bank_list[k];
    endfunction

    static function automatic int queue_of(input int bank);
      return queue_index[bank];
    endfunction

    static function automatic void make_bank_list();
      int k;
      k = 0;
      for (int bank = 0; bank < BANKS; bank++) begin
        queue_index[bank] = -1;
        if (bank < NUM_BANKS && in_unit(bank)) begin
          bank_list[k]      = bank;
          queue_index[bank] = k;
          k++;
        end
      end
    endfunction

    // trie level of a walk or prefix array, LEVELS for the result array
    static function automatic int level_of(input int bank);
      if (bank == int'(BK_LPM_RES)) return LEVELS;
      if (bank >= int'(BK_LPM_V6P1)) return bank - int'(BK_LPM_V6P1) + 1;
      if (bank >= int'(BK_LPM_V6N1)) return bank - int'(BK_LPM_V6N1) + 1;
      if (is_lpm_pfx_bank(bank)) return bank - int'(BK_LPM_L0P);
      return bank - int'(BK_LPM_L0);
    endfunction

    // family of an array, -1 for level 0 and the result array
    static function automatic int family_of(input int bank);
      if (bank == int'(BK_LPM_RES) || level_of(bank) == 0) return -1;
      if (is_lpm_v6_shallow_bank(bank) || level_of(bank) > V4_STAGES) return 1;
      return 0;
    endfunction

    static function automatic bit is_pfx(input int bank);
      return is_lpm_pfx_bank(bank);
    endfunction

    // the array of the same level and family in the other kind
    static function automatic int pair_of(input int bank);
      int family;
      family = (family_of(bank) < 0) ? 0 : family_of(bank);
      if (is_pfx(bank)) return lpm_walk_bank(level_of(bank), 1'(family));
      return lpm_pfx_bank(level_of(bank), 1'(family));
    endfunction

    static function automatic string bank_name(input int bank);
      string family;
      string kind;
      if (bank == int'(BK_LPM_RES)) return "LPM_RES";
      if (bank == int'(BK_LPM_L0)) return "LPM_L0";
      if (bank == int'(BK_LPM_L0P)) return "LPM_L0P";
      family = is_lpm_v6_shallow_bank(bank) ? "V6" : "";
      kind   = is_pfx(bank) ? "P" : "N";
      return {"LPM_", family, kind, $sformatf("%0d", level_of(bank))};
    endfunction

    // cycles from a bank access to its corrected word
    static function automatic int bank_lat(input int bank);
      return tbl_lat(bank, bank_ram_rows(CFG, bank), bank_width(BANK_W'(bank)), bank_ram_cols(bank));
    endfunction

    static function automatic bw_stages_t bank_stages(input int bank);
      return tbl_stages(bank, bank_ram_rows(CFG, bank), bank_width(BANK_W'(bank)),
                        bank_ram_cols(bank));
    endfunction

    // Level latency (LPM section 4.1): a walk word is decoded in the cycle it
    // leaves its bank. A prefix word adds a match cycle, which on a bank with a
    // correction stage is the cycle the corrected word is out.
    static function automatic int level_cycles(input int bank);
      if (!is_pfx(bank)) return bank_lat(bank);
      return bank_lat(bank) + (bank_stages(bank).ecc ? 0 : 1);
    endfunction

    // Walk cycles of a level of a family. The walk of a family ends at the
    // access of its last stage, which has no walk array.
    static function automatic int walk_cycles(input int level, input bit ipv6);
      if (level >= last_stage(ipv6)) return 0;
      return level_cycles(lpm_walk_bank(level, ipv6));
    endfunction

    // cycles the best match of a family's walk follows it
    static function automatic int match_lag(input bit ipv6);
      int lag;
      int slower;
      lag = 0;
      for (int level = 0; level <= last_stage(ipv6); level++) begin
        slower = level_cycles(lpm_pfx_bank(level, ipv6)) - walk_cycles(level, ipv6);
        if (slower > lag) lag = slower;
      end
      return lag;
    endfunction

    static function automatic int level_access(input int level, input bit ipv6);
      int at;
      at = 0;
      for (int k = 0; k < level; k++) at += walk_cycles(k, ipv6);
      return at;
    endfunction

    // The walks meet in the cycle the later best match is complete, which is
    // the access of the result array
    static function automatic int meet_cycle();
      int done4;
      int done6;
      done4 = level_access(V4_STAGES, 1'b0) + match_lag(1'b0);
      done6 = level_access(LPM_STAGES, 1'b1) + match_lag(1'b1);
      return (done4 > done6) ? done4 : done6;
    endfunction

    // Bank access cycle, counted from the cycle the slot enters. The prefix
    // array of a level is accessed with its walk array, in the walk of its
    // family, and the result array at the meeting cycle.
    static function automatic int access_cycle(input int bank);
      if (bank == int'(BK_LPM_RES)) return meet_cycle();
      if (family_of(bank) < 0) return 0;
      return level_access(level_of(bank), 1'(family_of(bank)));
    endfunction

    static function automatic int unit_latency();
      return access_cycle(int'(BK_LPM_RES)) + bank_lat(int'(BK_LPM_RES)) + 1;
    endfunction

    // Cycle whose closing edge accesses the array, counted like access_cycle
    static function automatic int array_cycle(input int bank);
      return access_cycle(bank) + int'(bank_stages(bank).addr);
    endfunction

    // error event of an access, one cycle after the bank error outputs
    static function automatic int event_cycle(input int bank);
      return access_cycle(bank) + bank_lat(bank) + 2;
    endfunction

    static function automatic int code_width(input int bank);
      return secded_w(bank_width(BANK_W'(bank)));
    endfunction

    // ======================================================================
    // Errors and stored words
    // ======================================================================

    static task automatic fail(input string msg);
      errors++;
      $display("ERROR cycle %0d: %s", cycle, msg);
      if (errors > 20) $fatal(1, "too many errors");
    endtask

    static function automatic bit [127:0] random128();
      return {$urandom(), $urandom(), $urandom(), $urandom()};
    endfunction

    static function automatic string word_name(input int bank, input int addr);
      return $sformatf("%0d/%0d", bank, addr);
    endfunction

    static function automatic bit [WORD_W-1:0] stored(input int bank, input int addr);
      string name;
      name = word_name(bank, addr);
      return shadow.exists(name) ? shadow[name] : '0;
    endfunction

    // ======================================================================
    // Reference: linear search, and the words a lookup reads
    // ======================================================================

    // State of a damaged word for a slot entering in cycle entry. A word with
    // planned flips is damaged when its array access comes after the damaging
    // edge and not after the repair.
    static function automatic int word_state(input int entry, input int bank, input int row);
      string name;
      int    edge_cycle;
      name = word_name(bank, row);
      if (!bad_kind.exists(name)) return CLEAN;
      if (!bad_on.exists(name)) return bad_kind[name];
      edge_cycle = entry + array_cycle(bank);
      return (bad_on[name] < edge_cycle && bad_off[name] >= edge_cycle) ? bad_kind[name] : CLEAN;
    endfunction

    // error event of one access by a slot entering in cycle entry
    static function automatic void note_read(input int entry, input int bank, input int row,
                                      input int state);
      int at;
      if (state == CLEAN) return;
      at = (entry + event_cycle(bank)) % RING;
      if (state == SBE) sbe_ring[at][bank] = 1'b1;
      else dbe_ring[at][bank] = 1'b1;
      addr_ring[at][bank] = row;
    endfunction

    // Row of a level on the walk of a key, -1 when the walk has no node there
    static function automatic int level_row(input int version, input bw_route_key_t key, input int level);
      string name;
      if (level == 0) return l0_row(CFG.vrf_bits, version, key.ipv6, key.vrf, key.dst[127-:8]);
      name = node_name(version, key.vrf, key.ipv6, level, key.dst & top_mask(8 * level));
      return builder.node_row.exists(name) ? builder.node_row[name] : -1;
    endfunction

    // Row of the next level that a walk word of the key's path leads to, from
    // the data bits of the word as read, or -1 when it ends the walk. The sum
    // of child_base, the chunk count and the set bits below the stride value
    // wraps within the tile of the next stage (depth and tile are the rows of
    // that stage).
    static function automatic int decode_next(input int level, input bw_route_key_t key,
                                       input bit [WORD_W-1:0] data, input int depth,
                                       input int tile);
      bw_lpm_l0_walk_t top;
      bw_lpm_walk_t    node;
      int              value;
      int              chunk;
      int              rank;
      int              base;
      if (level >= last_stage(key.ipv6)) return -1;
      if (level == 0) begin
        top = bw_lpm_l0_walk_t'(data[$bits(bw_lpm_l0_walk_t)-1:0]);
        if (!top.child_v) return -1;
        return int'(top.child) % depth;
      end
      node  = bw_lpm_walk_t'(data[$bits(bw_lpm_walk_t)-1:0]);
      value = int'(key.dst[127-STRIDE*level-:STRIDE]);
      if (!node.ext_bmp[value]) return -1;
      chunk = value / CHUNK;
      rank  = int'(node.ext_cnt[chunk]);
      for (int b = chunk * CHUNK; b < value; b++) rank += int'(node.ext_bmp[b]);
      base = int'(node.child_base) % depth;
      return base - base % tile + (base % tile + rank) % tile;
    endfunction

    static function automatic int next_row(input int level, input bw_route_key_t key,
                                    input bit [WORD_W-1:0] data);
      return decode_next(level, key, data, builder.node_depth[key.ipv6][level+1],
                         builder.tile_rows[key.ipv6][level+1]);
    endfunction

    // The walk of the key's family reads the walk and prefix words of level 0
    // and of every node on the path, the last stage's prefix word alone, and
    // stops after the first uncorrectable walk word. An emptied walk word ends
    // the walk, so only prefixes up to its level count, and an emptied prefix
    // word takes the prefixes of its level out. The shallowest uncorrectable
    // walk word punts the lookup, else the shallowest uncorrectable prefix
    // word, and the result word is read only when no read word was
    // uncorrectable. With record set, the error events of the reads are noted.
    //
    // The level after an uncorrectable walk word is still read, at the row
    // that the word's data bits decode to, both words and nothing deeper. A
    // word written with poison keeps the data bits it was written with, and a
    // word with two flipped bits reads its stored bits with the flipped data
    // bits inverted, so bad_data holds the bits of every uncorrectable word.
    static function automatic expect_t model(input bw_slot_t slot, input bw_route_key_t key,
                                      input int entry, input bit record);
      expect_t               e;
      int                    best;
      int                    last;
      int                    limit;
      int                    row;
      int                    walk_bank;
      int                    pfx_bank;
      int                    walk_state;
      int                    pfx_state;
      int                    state;
      int                    walk_dbe;
      int                    pfx_dbe;
      bit                    stop;
      bit   [LPM_STAGES:0]   skip;
      bw_route_t             route;
      lpm_table              routes;

      e.slot  = slot;
      e.key   = key;
      e.hit   = 1'b0;
      e.route = '0;
      e.err   = '0;
      if (!slot.hdr || !key.valid) return e;

      routes   = tables[slot.version];
      limit    = 129;
      skip     = '0;
      stop     = 1'b0;
      walk_dbe = -1;
      pfx_dbe  = -1;
      last     = last_stage(key.ipv6);
      for (int level = 0; level <= last && !stop; level++) begin
        row = level_row(slot.version, key, level);
        if (row < 0) break;
        walk_bank = (level < last) ? lpm_walk_bank(level, key.ipv6) : -1;
        pfx_bank  = lpm_pfx_bank(level, key.ipv6);
        walk_state = (walk_bank >= 0) ? word_state(entry, walk_bank, row) : CLEAN;
        pfx_state  = word_state(entry, pfx_bank, row);
        if (record) begin
          if (walk_bank >= 0) note_read(entry, walk_bank, row, walk_state);
          note_read(entry, pfx_bank, row, pfx_state);
        end
        if (pfx_state == DBE && pfx_dbe < 0) pfx_dbe = pfx_bank;
        if (cut_word.exists(word_name(pfx_bank, row))) skip[level] = 1'b1;
        if (walk_state == DBE) begin
          walk_dbe = walk_bank;
          stop     = 1'b1;
          if (record) late_read(entry, key, level, row);
        end else if (walk_bank >= 0 && cut_word.exists(word_name(walk_bank, row))) begin
          limit = (level == 0) ? STRIDE + 1 : STRIDE * (level + 1);
          stop  = 1'b1;
        end
      end
      if (walk_dbe >= 0 || pfx_dbe >= 0) begin
        e.err = '{dbe: 1'b1, bank: BANK_W'((walk_dbe >= 0) ? walk_dbe : pfx_dbe)};
        return e;
      end

      best = routes.longest(key.vrf, key.ipv6, key.dst, limit, skip);
      if (best < 0) return e;
      row   = builder.res_row[prefix_name(slot.version, routes.list[best])];
      state = word_state(entry, int'(BK_LPM_RES), row);
      if (record) note_read(entry, int'(BK_LPM_RES), row, state);
      if (state == DBE) begin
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

    // Both words of the level after an uncorrectable walk word, read at the
    // row decoded from it. Their errors are reported, and their contents
    // reach no result.
    static function automatic void late_read(input int entry, input bw_route_key_t key, input int level,
                                      input int row);
      string name;
      int    next;
      int    walk_state;
      int    pfx_state;
      int    walk_bank;
      int    pfx_bank;
      name = word_name(lpm_walk_bank(level, key.ipv6), row);
      if (!bad_data.exists(name)) begin
        errors++;
        $display("ERROR cycle %0d: the data bits of uncorrectable word %s are not known", cycle, name);
        return;
      end
      next = next_row(level, key, bad_data[name]);
      if (next < 0) return;
      walk_bank  = (level + 1 < last_stage(key.ipv6)) ? lpm_walk_bank(level + 1, key.ipv6) : -1;
      pfx_bank   = lpm_pfx_bank(level + 1, key.ipv6);
      walk_state = (walk_bank >= 0) ? word_state(entry, walk_bank, next) : CLEAN;
      pfx_state  = word_state(entry, pfx_bank, next);
      if (walk_bank >= 0) note_read(entry, walk_bank, next, walk_state);
      note_read(entry, pfx_bank, next, pfx_state);
      late_reads++;
      if (walk_state != CLEAN || pfx_state != CLEAN) late_hits++;
    endfunction

    // Reference view of a failing lookup
    static function automatic void explain(input expect_t want);
      int              best;
      int              row;
      int              last;
      bw_lpm_l0_walk_t walk0;
      bw_lpm_l0_pfx_t  pfx0;
      bw_lpm_walk_t    walk;
      bw_lpm_pfx_t     pfx;
      lpm_table        routes;
      routes = tables[want.slot.version];
      best   = routes.longest(want.key.vrf, want.key.ipv6, want.key.dst);
      row    = level_row(want.slot.version, want.key, 0);
      walk0  = bw_lpm_l0_walk_t'(stored(int'(BK_LPM_L0), row));
      pfx0   = bw_lpm_l0_pfx_t'(stored(int'(BK_LPM_L0P), row));
      $display("  level 0 row %0d: child %b/%0d best %b/%0d", row, walk0.child_v, walk0.child,
               pfx0.best_v, pfx0.best_res);
      last = last_stage(want.key.ipv6);
      for (int s = 1; s <= last; s++) begin
        row = level_row(want.slot.version, want.key, s);
        if (row < 0) break;
        walk = (s < last) ? bw_lpm_walk_t'(stored(lpm_walk_bank(s, want.key.ipv6), row)) : '0;
        pfx  = bw_lpm_pfx_t'(stored(lpm_pfx_bank(s, want.key.ipv6), row));
        $display("  stage %0d row %0d: %0d children from %0d, %0d prefixes from result %0d", s, row,
                 $countones(walk.ext_bmp), walk.child_base, $countones(pfx.int_bmp), pfx.res_base);
      end
      if (best >= 0) begin
        $display("  longest /%0d %032h result row %0d", routes.list[best].len,
                 routes.list[best].value, builder.res_row[prefix_name(want.slot.version,
                                                                      routes.list[best])]);
      end
    endfunction

    // ======================================================================
    // Stimulus
    // ======================================================================

    // a valid key inside a random prefix of the version's table
    static function automatic bw_route_key_t prefix_key(input int version);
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

    static function automatic bw_route_key_t pick_key(input int version);
      bw_route_key_t key;
      int            roll;
      int            pick;

      if (queued.size() > 0) return queued.pop_front();
      if (alternate) begin
        next_ipv6 = !next_ipv6;
        repeat (200) begin
          key = prefix_key(version);
          if (key.ipv6 == next_ipv6) break;
        end
        if (key.ipv6 != next_ipv6) begin
          errors++;
          $display("ERROR cycle %0d: no prefix of the family to look up", cycle);
        end
        family_lookups[key.ipv6]++;
        return key;
      end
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

    static function automatic int pick_version();
      if (version_ok[0] && version_ok[1]) return $urandom_range(1);
      return version_ok[1] ? 1 : 0;
    endfunction

    static function automatic bw_keys_t random_keys();
      bw_keys_t k;
      for (int i = 0; i < $bits(bw_keys_t); i += 32) begin
        k[i+:32] = $urandom();
      end
      return k;
    endfunction

    static function automatic logic [BANKS-1:0] foreign_mask();
      logic [BANKS-1:0] mask;
      mask = BANKS'({$urandom(), $urandom(), $urandom()}) & ((BANKS'(1) << NUM_BANKS) - 1'b1);
      for (int k = 0; k < LPM_BANKS; k++) begin
        mask[queue_bank(k)] = 1'b0;
      end
      return mask;
    endfunction

    // a bank of another unit
    static function automatic int foreign_bank();
      int bank;
      do bank = $urandom_range(NUM_BANKS - 1); while (in_unit(bank));
      return bank;
    endfunction

    // ======================================================================
    // One clock
    // ======================================================================

    // A write with poison leaves its word uncorrectable with the data bits it
    // carries, and a plain write to that word makes it clean again
    static function automatic void poison_word(input int bank, input op_t op);
      string name;
      name = word_name(bank, op.addr);
      if (op.poison) begin
        bad_kind[name] = DBE;
        bad_data[name] = op.data;
      end else if (bad_data.exists(name)) begin
        bad_kind.delete(name);
        bad_data.delete(name);
      end
    endfunction

    // Operations of a maintenance slot entering now, one per bound bank
    static function automatic void bind_ops(input logic [BANKS-1:0] bound);
      op_t op;
      int  bank;
      int  at;
      int  state;
      for (int k = 0; k < LPM_BANKS; k++) begin
        bank = queue_bank(k);
        if (bound[bank]) begin
          op                  = pushed[k].pop_front();
          at                  = (cycle + access_cycle(bank)) % RING;
          done_ring[at][bank] = 1'b1;
          if (op.kind == MOP_READ) begin
            state = word_state(cycle, bank, op.addr);
            note_read(cycle, bank, op.addr, state);
            at = (cycle + access_cycle(bank) + bank_lat(bank) + 1) % RING;
            ret_ring[at] = '{
                valid: 1'b1,
                bank: bank,
                addr: op.addr,
                sbe: state == SBE,
                dbe: state == DBE,
                data: op.data
            };
          end
          if (op.cut == CUT_SET) cut_word[word_name(bank, op.addr)] = 1'b1;
          if (op.cut == CUT_CLEAR) cut_word.delete(word_name(bank, op.addr));
          if (op.kind == MOP_WRITE) poison_word(bank, op);
        end
      end
    endfunction

    // lowest bank of a mask, -1 for none
    static function automatic int lowest_bank(input logic [BANKS-1:0] mask);
      for (int b = 0; b < BANKS; b++) if (mask[b]) return b;
      return -1;
    endfunction

    // Error events against the reads of the slots and operations that reach
    // their banks' error outputs now. The named bank is the lowest with an
    // uncorrectable word, else the lowest with a correctable one.
    static task automatic check_events();
      logic [BANKS-1:0] want_sbe;
      logic [BANKS-1:0] want_dbe;
      int               named;
      want_sbe = sbe_ring[cycle%RING];
      want_dbe = dbe_ring[cycle%RING];
      if (ecc_evt.sbe !== want_sbe || ecc_evt.dbe !== want_dbe) begin
        fail($sformatf("error events sbe %h dbe %h, expected sbe %h dbe %h", ecc_evt.sbe, ecc_evt.dbe,
                       want_sbe, want_dbe));
      end else if (want_sbe != '0 || want_dbe != '0) begin
        named = (want_dbe != '0) ? lowest_bank(want_dbe) : lowest_bank(want_sbe);
        if (int'(ecc_evt.bank) != named || int'(ecc_evt.addr) != addr_ring[cycle%RING][named]) begin
          fail($sformatf("error event names bank %0d address %0d, expected bank %0d address %0d",
                         ecc_evt.bank, ecc_evt.addr, named, addr_ring[cycle%RING][named]));
        end
        events_checked++;
      end
      for (int b = 0; b < BANKS; b++) begin
        if (ecc_evt.sbe[b]) sbe_seen[b]++;
        if (ecc_evt.dbe[b]) begin
          dbe_seen[b]++;
          if (int'(ecc_evt.bank) == b) dbe_addr[b] = int'(ecc_evt.addr);
        end
      end
      sbe_ring[cycle%RING] = '0;
      dbe_ring[cycle%RING] = '0;
    endtask

    static task automatic step();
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
        if (pushed[k].size() > 0) bound[queue_bank(k)] = 1'b1;
      end
      keys = random_keys();
      if (script.size() > 0) begin
        next = script.pop_front();
        if (next.maint) begin
          if (bound == '0) fail("scripted maintenance slot without an operation");
          if (slot_alone && $countones(bound) != 1)
            fail($sformatf("scripted maintenance slot binds banks %h, expected one", bound));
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
      e                       = model(slot, keys.route_key, cycle, 1'b1);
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
          mop.bank   = BANK_W'(queue_bank(k));
          mop.addr   = ADDR_W'(op.addr);
          mop.poison = op.poison;
          mop.data   = op.data;
          if (op.kind == MOP_READ) begin
            read_busy = 1'b1;
            op.data   = stored(queue_bank(k), op.addr);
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
        mop.bank  = BANK_W'(foreign_bank());
        mop.addr  = ADDR_W'($urandom());
        mop.data  = {WORD_W / 32{$urandom()}};
      end

      // Banks that execute in this cycle
      #1;
      if (rst_n && done !== done_ring[cycle%RING]) begin
        fail($sformatf("done %h, expected %h", done, done_ring[cycle%RING]));
      end
      for (int k = 0; k < LPM_BANKS; k++) begin
        if (done_ring[cycle%RING][queue_bank(k)]) begin
          fifo_level[k]--;
          ops_done++;
          ops_bank[queue_bank(k)]++;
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
              || rd_ret.sbe !== r.sbe || rd_ret.dbe !== r.dbe || (!r.dbe && rd_ret.data !== r.data))
              begin
            fail($sformatf("read return bank %0d addr %0d sbe %b dbe %b, expected bank %0d addr %0d sbe %b dbe %b%s",
                           rd_ret.bank, rd_ret.addr, rd_ret.sbe, rd_ret.dbe, r.bank, r.addr, r.sbe,
                           r.dbe, (!r.dbe && rd_ret.data !== r.data) ? ", data differs" : ""));
          end
          read_busy = 1'b0;
        end else if (rd_ret !== '0) begin
          fail("idle read return is not zero");
        end
        ret_ring[cycle%RING] = '{valid: 1'b0, bank: 0, addr: 0, sbe: 1'b0, dbe: 1'b0, data: '0};
        check_events();
      end

      @(posedge clk);
      #1;

      // Lookup result of the slot that entered latency cycles ago
      want = expect_ring[(cycle+RING-out_lag)%RING];
      if (rst_n && cycle >= out_lag) begin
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

      cycle++;
    endtask

    static task automatic run(input int length);
      int stop_at;
      stop_at = cycle + length;
      while (cycle < stop_at) @(posedge clk);
    endtask

    static task automatic drain();
      int saved_hdr;
      saved_hdr = hdr_pct;
      hdr_pct   = 0;
      while (!ops_idle() || script.size() > 0) @(posedge clk);
      run(latency + 4);
      hdr_pct = saved_hdr;
    endtask

    static function automatic bit ops_idle();
      for (int k = 0; k < LPM_BANKS; k++) begin
        if (pending[k].size() > 0 || pushed[k].size() > 0 || fifo_level[k] != 0) return 1'b0;
      end
      return !read_busy;
    endfunction

    // ======================================================================
    // Tables
    // ======================================================================

    static function automatic bw_route_t random_route();
      bw_route_t r;
      r.valid    = ($urandom_range(99) < 92);
      r.is_group = 1'($urandom());
      r.id       = NH_W'($urandom());
      return r;
    endfunction

    // A chain of every length on one address, then random prefixes, half of
    // them under a few shared addresses so that they overlap
    static function automatic void fill_group(input lpm_table routes, input bit [VRF_W-1:0] vrf,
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

    static function automatic void make_tables();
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

    static function automatic void queue_write(input int bank, input int addr, input bit [WORD_W-1:0] data,
                                        input cut_t cut = CUT_NONE, input bit poison = 1'b0);
      op_t op;
      op.kind   = MOP_WRITE;
      op.addr   = addr;
      op.data   = data;
      op.poison = poison;
      op.cut    = cut;
      pending[queue_of(bank)].push_back(op);
      shadow[word_name(bank, addr)] = data;
    endfunction

    static function automatic void queue_read(input int bank, input int addr);
      op_t op;
      op.kind   = MOP_READ;
      op.addr   = addr;
      op.data   = '0;
      op.poison = 1'b0;
      op.cut    = CUT_NONE;
      pending[queue_of(bank)].push_back(op);
    endfunction

    static task automatic queue_image(input int from);
      for (int i = from; i < builder.image.size(); i++) begin
        queue_write(builder.image[i].bank, builder.image[i].addr, builder.image[i].data);
      end
    endtask

    // ======================================================================
    // Phases
    // ======================================================================

    static task automatic phase_reset_init();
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

    static task automatic phase_load(input int version, input int lookup_pct);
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

    // Reads of the walk and prefix arrays of both families at rows that hold a
    // node, of the result array, and of random words. With every set, each
    // written word of the unit is read once.
    static task automatic phase_read_back(input int per_level, input bit every = 1'b0);
      int rows  [int] [$];
      int bank;
      int addr;
      int total;
      foreach (shadow[n]) begin
        void'($sscanf(n, "%d/%d", bank, addr));
        rows[bank].push_back(addr);
      end
      total = 0;
      for (int k = 0; k < LPM_BANKS; k++) begin
        bank = queue_bank(k);
        if (!rows.exists(bank)) begin
          fail($sformatf("no word of %s to read back", bank_name(bank)));
          continue;
        end
        rows[bank].shuffle();
        foreach (rows[bank][i]) begin
          if (!every && i >= per_level) break;
          queue_read(bank, rows[bank][i]);
          total++;
        end
      end
      maint_pct = 50;
      hdr_pct   = 50;
      drain();
      $display("read-back: %0d words of %0d banks", total, LPM_BANKS);
    endtask

    // Targets are keys whose walk reaches a node at the chosen stage
    static function automatic void add_target(input int version, input int min_len);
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

    // Words read by a lookup of a key on clean tables, as bank/row pairs:
    // both words of every level it reaches, the last stage's prefix word
    // alone, then its result word
    static function automatic void key_words(input int version, input bw_route_key_t key,
                                      output int banks[$], output int rows[$]);
      int best;
      int last;
      int row;
      last = last_stage(key.ipv6);
      for (int level = 0; level <= last; level++) begin
        row = level_row(version, key, level);
        if (row < 0) break;
        if (level < last) begin
          banks.push_back(lpm_walk_bank(level, key.ipv6));
          rows.push_back(row);
        end
        banks.push_back(lpm_pfx_bank(level, key.ipv6));
        rows.push_back(row);
      end
      best = tables[version].longest(key.vrf, key.ipv6, key.dst);
      if (best >= 0) begin
        banks.push_back(int'(BK_LPM_RES));
        rows.push_back(builder.res_row[prefix_name(version, tables[version].list[best])]);
      end
    endfunction

    static function automatic void path_words(input int t, output int banks[$], output int rows[$]);
      key_words(target_ver[t], targets[t], banks, rows);
    endfunction

    // Callers drain the pipeline first, so no lookup is in flight
    static task automatic flip(input int bank, input int row, input bit [1023:0] mask);
      @(negedge clk);
      bw_sim_pkg::flip_id   = bank;
      bw_sim_pkg::flip_row  = row;
      bw_sim_pkg::flip_mask = mask;
      bw_sim_pkg::flip_req  = 1'b1;
      @(negedge clk);
      bw_sim_pkg::flip_req = 1'b0;
    endtask

    static function automatic bit [1023:0] bit_mask(input int bank, input int flips);
      bit [1023:0] mask;
      int          width;
      width = code_width(bank);
      mask  = '0;
      while ($countones(mask) < flips) mask[$urandom_range(width-1)] = 1'b1;
      return mask;
    endfunction

    static function automatic void clear_events();
      for (int b = 0; b < BANKS; b++) begin
        sbe_seen[b] = 0;
        dbe_seen[b] = 0;
        dbe_addr[b] = -1;
      end
    endfunction

    // Data bits of a stored word with two flipped code bits, which the SECDED
    // decoder passes on uncorrected. The data bits are the low bits of the
    // code word.
    static function automatic bit [WORD_W-1:0] flipped_data(input int bank, input int row,
                                                     input bit [1023:0] mask);
      bit [WORD_W-1:0] data;
      data = stored(bank, row);
      for (int i = 0; i < bank_width(BANK_W'(bank)); i++) data[i] = data[i] ^ mask[i];
      return data;
    endfunction

    // Damage a word through the backdoor and tell the reference. Callers drain
    // the pipeline first.
    static task automatic damage(input int bank, input int row, input bit [1023:0] mask);
      string name;
      if (hdr_pct != 0 || script.size() != 0) fail("a word is damaged while lookups are issued");
      flip(bank, row, mask);
      name           = word_name(bank, row);
      bad_kind[name] = ($countones(mask) == 1) ? SBE : DBE;
      if (bad_kind[name] == DBE) bad_data[name] = flipped_data(bank, row, mask);
    endtask

    static task automatic repair(input int bank, input int row, input bit [1023:0] mask);
      if (hdr_pct != 0 || script.size() != 0) fail("a word is repaired while lookups are issued");
      flip(bank, row, mask);
      bad_kind.delete(word_name(bank, row));
      bad_data.delete(word_name(bank, row));
    endtask

    // Single-bit errors on target paths are corrected and reported, on lookups
    // and on maintenance reads of the damaged words
    static task automatic phase_sbe(input int count);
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
      foreach (fb[i]) damage(fb[i], fr[i], fm[i]);
      clear_events();
      hdr_pct     = 100;
      target_pct  = 60;
      invalid_pct = 0;
      run(40 * count);
      foreach (fb[i]) queue_read(fb[i], fr[i]);
      hdr_pct = 50;
      drain();
      hdr_pct = 0;
      drain();
      foreach (fb[i]) begin
        if (sbe_seen[fb[i]] == 0) fail($sformatf("no sbe event from %s", bank_name(fb[i])));
      end
      for (int b = 0; b < BANKS; b++) begin
        if (dbe_seen[b] != 0) fail($sformatf("dbe event from bank %0d on single-bit errors", b));
      end
      foreach (fb[i]) repair(fb[i], fr[i], fm[i]);
      target_pct  = 0;
      invalid_pct = 6;
      hdr_pct     = 90;
      $display("sbe: %0d words", fb.size());
    endtask

    // A double-bit error on a target path is reported with its bank: the
    // level-0 walk word, the last word of the path, a node walk word or a
    // prefix word
    static task automatic phase_dbe(input int where);
      int          banks   [$];
      int          rows    [$];
      int          choices [$];
      int          pick;
      bit [1023:0] mask;
      targets.delete();
      target_ver.delete();
      target_keep.delete();
      add_target(pick_version(), 9);
      path_words(0, banks, rows);
      foreach (banks[i]) begin
        if (where == 2 && i > 0 && !is_pfx(banks[i]) && banks[i] != int'(BK_LPM_RES)) choices.push_back(i);
        if (where == 3 && is_pfx(banks[i])) choices.push_back(i);
      end
      case (where)
        0:       pick = 0;
        1:       pick = banks.size() - 1;
        default: pick = (choices.size() > 0) ? choices[$urandom_range(choices.size() - 1)] : 0;
      endcase
      // keep the path bits down to the damaged level so that most targets reach it
      if (banks[pick] != int'(BK_LPM_RES) && level_of(banks[pick]) > 0) begin
        target_keep[0] = 8 * level_of(banks[pick]);
      end else begin
        target_keep[0] = 128;
      end
      mask    = bit_mask(banks[pick], 2);
      hdr_pct = 0;
      drain();
      damage(banks[pick], rows[pick], mask);
      clear_events();
      hdr_pct     = 100;
      target_pct  = 60;
      invalid_pct = 15;
      run(400);
      hdr_pct = 0;
      drain();
      if (dbe_seen[banks[pick]] == 0) begin
        fail($sformatf("no dbe event from %s", bank_name(banks[pick])));
      end else if (dbe_addr[banks[pick]] != rows[pick]) begin
        fail($sformatf("dbe event address %0d, expected %0d", dbe_addr[banks[pick]], rows[pick]));
      end
      repair(banks[pick], rows[pick], mask);
      target_pct  = 0;
      invalid_pct = 6;
      hdr_pct     = 90;
      $display("dbe: %s row %0d", bank_name(banks[pick]), rows[pick]);
    endtask

    // ======================================================================
    // Writes between lookups
    // ======================================================================

    // The word of a walk or prefix array that a key reads, or an empty name
    // when the walk does not reach that level
    static function automatic string walk_word(input int version, input bw_route_key_t key, input int bank);
      int row;
      if (family_of(bank) >= 0 && family_of(bank) != int'(key.ipv6)) return "";
      row = level_row(version, key, level_of(bank));
      if (row < 0) return "";
      return word_name(bank, row);
    endfunction

    // One write between two lookups of the written word in adjacent slots. The
    // lookup of the first slot reaches the bank before the write and sees the
    // old word, the one of the third slot sees the new word.
    static task automatic write_between(input int version, input bw_route_key_t key, input int bank,
                                 input int row, input bit [WORD_W-1:0] data, input cut_t cut);
      queue_write(bank, row, data, cut);
      while (pending[queue_of(bank)].size() > 0) @(posedge clk);
      script.push_back('{maint: 1'b0, version: 1'(version), key: key});
      script.push_back('{maint: 1'b1, version: 1'b0, key: '0});
      script.push_back('{maint: 1'b0, version: 1'(version), key: key});
      while (script.size() > 0) @(posedge clk);
      drain();
    endtask

    // A word on a lookup path is emptied and written back, each time between
    // two lookups of it, on every walk and prefix array with access stages and
    // on the arrays of stage 2 of both families.
    static task automatic phase_swap();
      int banks    [$];
      int saved_pct;
      for (int k = 0; k < LPM_BANKS; k++) begin
        if (queue_bank(k) == int'(BK_LPM_RES)) continue;
        if (bank_lat(queue_bank(k)) > 1 || level_of(queue_bank(k)) == 2) banks.push_back(queue_bank(k));
      end
      saved_pct = maint_pct;
      maint_pct = 0;
      drain();
      foreach (banks[i]) begin
        bw_route_key_t              key;
        bw_slot_t                   slot;
        expect_t                    old_want;
        expect_t                    new_want;
        string                      name;
        int                         row;
        int                         bank;
        int                         version;
        bit                         found;
        bit            [WORD_W-1:0] old;
        bank  = banks[i];
        found = 1'b0;
        repeat (2000) begin
          version = pick_version();
          key     = prefix_key(version);
          name    = walk_word(version, key, bank);
          if (name == "") continue;
          slot           = '0;
          slot.hdr       = 1'b1;
          slot.version   = 1'(version);
          old_want       = model(slot, key, cycle, 1'b0);
          cut_word[name] = 1'b1;
          new_want       = model(slot, key, cycle, 1'b0);
          cut_word.delete(name);
          if (old_want.hit != new_want.hit || old_want.route != new_want.route) begin
            found = 1'b1;
            break;
          end
        end
        if (!found) begin
          fail($sformatf("no lookup whose result changes with a word of %s", bank_name(bank)));
          continue;
        end
        void'($sscanf(name, "%d/%d", bank, row));
        old = shadow[name];
        write_between(version, key, bank, row, '0, CUT_SET);
        write_between(version, key, bank, row, old, CUT_CLEAR);
        swaps++;
        $display("write between lookups: %s row %0d, latency %0d", bank_name(bank), row,
                 bank_lat(bank));
      end
      maint_pct = saved_pct;
    endtask

    // ======================================================================
    // Flips between lookups in flight
    // ======================================================================

    // The word of a bank that a lookup of the key reads, or an empty name
    static function automatic string flight_word(input int version, input bw_route_key_t key,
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
    // and not after the second report the bank. A single-bit flip in the same
    // window is corrected and reported by exactly those lookups.
    static task automatic flight_round(input int bank, input int flips);
      bw_route_key_t          key;
      string                  name;
      bit            [1023:0] mask;
      int                     row;
      int                     version;
      int                     flip_on;
      int                     flip_off;
      int                     damaged_before;
      bit                     found;
      found = 1'b0;
      repeat (2000) begin
        version = pick_version();
        key     = prefix_key(version);
        name    = flight_word(version, key, bank);
        if (name != "") begin
          found = 1'b1;
          break;
        end
      end
      if (!found) begin
        fail($sformatf("no lookup reads a word of %s", bank_name(bank)));
        return;
      end
      void'($sscanf(name, "%d/%d", bank, row));

      // lookups entering from the next cycle on, the first damaged one 8 cycles ahead
      flip_on        = cycle + 7 + array_cycle(bank);
      flip_off       = flip_on + WINDOW;
      mask           = bit_mask(bank, flips);
      bad_kind[name] = (flips == 1) ? SBE : DBE;
      bad_on[name]   = flip_on;
      bad_off[name]  = flip_off;
      if (flips == 2) bad_data[name] = flipped_data(bank, row, mask);
      flip_plan.push_back('{at: flip_on, bank: bank, row: row, mask: mask});
      flip_plan.push_back('{at: flip_off, bank: bank, row: row, mask: mask});
      damaged_before = err_lookups;
      clear_events();
      repeat (2 * WINDOW + 16) script.push_back('{maint: 1'b0, version: 1'(version), key: key});
      while (script.size() > 0 || flip_plan.size() > 0) @(posedge clk);
      drain();

      if (err_lookups - damaged_before != ((flips == 2) ? WINDOW : 0)) begin
        fail($sformatf("%s: the reference damaged %0d lookups with %0d flips", bank_name(bank),
                       err_lookups - damaged_before, flips));
      end
      if (flips == 2 && (dbe_seen[bank] != WINDOW || dbe_addr[bank] != row)) begin
        fail($sformatf("%s row %0d: %0d dbe events at row %0d, expected %0d", bank_name(bank), row,
                       dbe_seen[bank], dbe_addr[bank], WINDOW));
      end
      if (flips == 1 && sbe_seen[bank] != WINDOW) begin
        fail($sformatf("%s row %0d: %0d sbe events, expected %0d", bank_name(bank), row,
                       sbe_seen[bank], WINDOW));
      end
      for (int b = 0; b < BANKS; b++) begin
        if ((b != bank || flips == 1) && dbe_seen[b] != 0)
          fail($sformatf("dbe event from bank %0d", b));
      end
      bad_kind.delete(name);
      bad_on.delete(name);
      bad_off.delete(name);
      bad_data.delete(name);
      $display("%0d flips in flight: %s row %0d, array access %0d cycles after entry", flips,
               bank_name(bank), row, array_cycle(bank));
    endtask

    // Every walk and prefix array with a latency above 1, every IPv6 array of
    // stages 1 to 3, and the result array always
    static task automatic phase_flight();
      int banks[$];
      int saved_maint;
      int saved_hdr;
      for (int k = 0; k < LPM_BANKS; k++) begin
        if (bank_lat(queue_bank(k)) > 1 || queue_bank(k) == int'(BK_LPM_RES) ||
            is_lpm_v6_shallow_bank(queue_bank(k)))
          banks.push_back(queue_bank(k));
      end
      saved_maint = maint_pct;
      saved_hdr   = hdr_pct;
      maint_pct   = 0;
      hdr_pct     = 0;
      drain();
      foreach (banks[i]) begin
        flight_round(banks[i], 2);
        flight_round(banks[i], 1);
      end
      maint_pct = saved_maint;
      hdr_pct   = saved_hdr;
    endtask

    // A key whose walk reaches the last stage with a node of the family in
    // both versions, or the deepest such key found
    static function automatic bw_route_key_t deep_walk_key(input bit ipv6);
      bw_route_key_t key;
      bw_route_key_t deepest;
      int            depth;
      int            best_depth;
      best_depth = -1;
      repeat (2000) begin
        key = prefix_key(0);
        if (key.ipv6 != ipv6) continue;
        depth = path_depth(0, key);
        if (path_depth(1, key) < depth) depth = path_depth(1, key);
        if (depth > best_depth) begin
          best_depth = depth;
          deepest    = key;
        end
        if (depth >= (ipv6 ? V4_STAGES + 1 : V4_STAGES)) break;
      end
      return deepest;
    endfunction

    // A commit while both walks are in flight: IPv4 and IPv6 lookups that
    // reach deep levels alternate on every cycle, the first half on version 0
    // and the rest on version 1, so that the slots of both versions and both
    // families share the pipeline at the commit. Version 1 is then retired and
    // rewritten, with lookups of version 0 around its writes.
    static task automatic phase_commit(input int rounds);
      bw_route_key_t keys4[$];
      bw_route_key_t keys6[$];
      int            depth4;
      int            depth6;
      for (int n = 0; n < 8; n++) begin
        keys4.push_back(deep_walk_key(1'b0));
        keys6.push_back(deep_walk_key(1'b1));
      end
      depth4 = path_depth(0, keys4[0]);
      depth6 = path_depth(0, keys6[0]);
      for (int n = 0; n < rounds; n++) begin
        int issued;
        hdr_pct   = 0;
        maint_pct = 0;
        drain();
        issued = lookups;
        for (int k = 0; k < 2 * latency; k++) begin
          bw_route_key_t key;
          key = (k % 2 == 0) ? keys4[$urandom_range(7)] : keys6[$urandom_range(7)];
          script.push_back('{maint: 1'b0, version: 1'(k >= latency), key: key});
        end
        while (script.size() > 0) @(posedge clk);
        drain();
        if (lookups - issued != 2 * latency) fail("commit round lost lookups");
      end
      $display("commit with both walks in flight: %0d rounds, IPv4 walks to level %0d, IPv6 to level %0d",
               rounds, depth4, depth6);
      if (depth4 < 2 || depth6 < V4_STAGES + 1)
        fail("the commit rounds do not reach the deep levels of both walks");
    endtask

    // ======================================================================
    // Uncorrectable prefix words above a deeper match
    // ======================================================================

    // A key whose longest match lies at stage 2 or deeper, with its levels
    static function automatic bit deep_key(input bit ipv6, output bw_route_key_t key, output int best_level);
      int best;
      repeat (4000) begin
        key = prefix_key(0);
        if (key.ipv6 != ipv6) continue;
        best = tables[0].longest(key.vrf, key.ipv6, key.dst);
        if (best < 0 || !tables[0].list[best].route.valid) continue;
        best_level = level_of_len(tables[0].list[best].len);
        if (best_level >= 2) return 1'b1;
      end
      return 1'b0;
    endfunction

    // A double-bit flip in the prefix word of a level above the longest match
    // of a key punts its lookups with that prefix bank. The walk goes on, which
    // a single-bit flip in the deepest walk word shows by its events, and the
    // result word is not read, so a single-bit flip there raises no event. In
    // every fourth round a walk word below the damaged prefix word is
    // uncorrectable instead, which stops the walk there and is named, because
    // a walk error goes ahead of a prefix error. The walk then reads the next
    // level at the row decoded from the damaged word, which the reference
    // predicts, whatever other flipped word lies there.
    static task automatic phase_prefix_dbe(input int rounds);
      int past_hits;
      past_hits = 0;
      for (int n = 0; n < rounds; n++) begin
        bw_route_key_t              key;
        bw_slot_t                   slot;
        expect_t                    clean;
        expect_t                    want;
        int                         fb        [$];
        int                         fr        [$];
        bit            [1023:0]     fm        [$];
        int                         best_level;
        int                         reached;
        int                         deepest;
        int                         level;
        int                         deeper;
        int                         named;
        int                         late_before;
        bit                         walk_dbe;

        if (!deep_key(n % 3 != 0, key, best_level)) begin
          fail("no key with a match at stage 2 or deeper");
          continue;
        end
        reached  = path_depth(0, key);
        deepest  = (reached < last_stage(key.ipv6)) ? reached : last_stage(key.ipv6) - 1;
        level    = (n % 8 == 3) ? $urandom_range(best_level - 2) : $urandom_range(best_level - 1);
        walk_dbe = (n % 4 == 3);
        deeper   = (level + 1 <= deepest) ? $urandom_range(level + 1, deepest) : deepest;

        // every other such round reads the flipped prefix word of the match
        // level one level past the damaged walk word
        if (n % 8 == 3) deeper = best_level - 1;
        named    = walk_dbe ? lpm_walk_bank(deeper, key.ipv6) : lpm_pfx_bank(level, key.ipv6);

        // the damaged prefix word, then single-bit flips on the words after it
        fb = '{lpm_pfx_bank(level, key.ipv6), lpm_pfx_bank(best_level, key.ipv6), int'(BK_LPM_RES)};
        fr = '{level_row(0, key, level), level_row(0, key, best_level),
               builder.res_row[prefix_name(0, tables[0].list[tables[0].longest(key.vrf, key.ipv6, key.dst)])]};
        fm = '{bit_mask(fb[0], 2), bit_mask(fb[1], 1), bit_mask(fb[2], 1)};
        fb.push_back(lpm_walk_bank(walk_dbe ? deeper : deepest, key.ipv6));
        fr.push_back(level_row(0, key, walk_dbe ? deeper : deepest));
        fm.push_back(bit_mask(fb[3], walk_dbe ? 2 : 1));

        // the premise on clean tables: a hit from a level below the damaged one
        slot         = '0;
        slot.hdr     = 1'b1;
        slot.version = 1'b0;
        clean        = model(slot, key, cycle, 1'b0);
        if (!clean.hit) fail("the chosen key has no hit on clean tables");

        hdr_pct   = 0;
        maint_pct = 0;
        drain();
        foreach (fb[i]) damage(fb[i], fr[i], fm[i]);
        want = model(slot, key, cycle, 1'b0);
        if (!want.err.dbe || int'(want.err.bank) != named || want.hit) begin
          fail($sformatf("the reference names bank %0d hit %b, expected %s", want.err.bank, want.hit,
                         bank_name(named)));
        end

        clear_events();
        late_before = late_hits;
        repeat (8) script.push_back('{maint: 1'b0, version: 1'b0, key: key});
        drain();
        if (dbe_seen[named] != 8) begin
          fail($sformatf("%0d dbe events from %s, expected 8", dbe_seen[named], bank_name(named)));
        end
        if (!walk_dbe && sbe_seen[fb[3]] != 8) begin
          fail($sformatf("%0d sbe events from %s behind the damaged prefix word, expected 8",
                         sbe_seen[fb[3]], bank_name(fb[3])));
        end
        if (sbe_seen[int'(BK_LPM_RES)] != 0) fail("the result word was read behind an uncorrectable word");
        foreach (fb[i]) repair(fb[i], fr[i], fm[i]);

        // the same key clean again, and random traffic around it
        hdr_pct   = 90;
        maint_pct = 30;
        repeat (4) script.push_back('{maint: 1'b0, version: 1'b0, key: key});
        run(200);
        if (n % 8 == 3) past_hits += late_hits - late_before;
        $display("prefix dbe: %s key, %s row %0d above a match at level %0d, walk to level %0d, %s named, %0d lookups read a damaged word past it",
                 key.ipv6 ? "IPv6" : "IPv4", bank_name(fb[0]), fr[0], best_level, reached,
                 bank_name(named), late_hits - late_before);
      end
      if (rounds > 3 && past_hits == 0)
        fail("no lookup reads the flipped prefix word one level past the damaged walk word");
    endtask

    // ======================================================================
    // Reads one level past an uncorrectable walk word
    // ======================================================================

    // Deepest level that the walk of a key reaches on clean tables
    static function automatic int path_depth(input int version, input bw_route_key_t key);
      int last;
      last = last_stage(key.ipv6);
      for (int level = 1; level <= last; level++) begin
        if (level_row(version, key, level) < 0) return level - 1;
      end
      return last;
    endfunction

    // One maintenance slot that binds the queued operations of the unit
    static task automatic bind_alone();
      while (!pending_empty()) @(posedge clk);
      script.push_back('{maint: 1'b1, version: 1'b0, key: '0});
      while (script.size() > 0) @(posedge clk);
      drain();
    endtask

    static function automatic bit pending_empty();
      for (int k = 0; k < LPM_BANKS; k++) if (pending[k].size() > 0) return 1'b0;
      return 1'b1;
    endfunction

    // Walk word data of a round: the word as built (0), another child_base or
    // child (1), another rank for the key's stride value (2), or no child for
    // it (3). Only data bits that keep the child row inside the bank change.
    static function automatic bit [WORD_W-1:0] late_data(input int level, input bw_route_key_t key,
                                                  input bit [WORD_W-1:0] clean, input int kind,
                                                  input int depth);
      bw_lpm_l0_walk_t top;
      bw_lpm_walk_t    node;
      int              value;
      int              chunk;
      int              low;
      int              below  [$];
      if (kind == 0) return clean;
      if (level == 0) begin
        top = bw_lpm_l0_walk_t'(clean[$bits(bw_lpm_l0_walk_t)-1:0]);
        if (kind == 3) top.child_v = 1'b0;
        else top.child = top.child ^ PTR_W'($urandom_range(1, depth - 1));
        return WORD_W'(top);
      end
      node  = bw_lpm_walk_t'(clean[$bits(bw_lpm_walk_t)-1:0]);
      value = int'(key.dst[127-STRIDE*level-:STRIDE]);
      chunk = value / CHUNK;
      low   = chunk * CHUNK;
      case (kind)
        1: node.child_base = node.child_base ^ PTR_W'($urandom_range(1, depth - 1));
        2: begin
          for (int b = low; b < value; b++) below.push_back(b);
          if (below.size() > 0 && $urandom_range(1)) begin
            value               = below[$urandom_range(below.size() - 1)];
            node.ext_bmp[value] = ~node.ext_bmp[value];
          end else begin
            node.ext_cnt[chunk] = node.ext_cnt[chunk] + 8'($urandom_range(1, 255));
          end
        end
        default: node.ext_bmp[value] = 1'b0;
      endcase
      return WORD_W'(node);
    endfunction

    // A walk word on the path of a key is made uncorrectable: written with
    // poison and the data bits the test chose, or, in every fifth round, with
    // two code bits flipped through the backdoor, so that its data bits are
    // wherever the flips fell. The level after it is damaged at the row those
    // bits decode to (or, when they end the walk, at the row of the clean
    // path). Every lookup of the key must report the damaged words of that
    // level, and none when the walk ends. Keys that share the path above the
    // damaged word then look up the other stride values of its node.
    static task automatic phase_late(input int rounds);
      int hit_rounds;
      int end_rounds;
      int hit_lookups;
      int flip_rounds;
      hit_rounds  = 0;
      end_rounds  = 0;
      hit_lookups = 0;
      flip_rounds = 0;
      for (int n = 0; n < rounds; n++) begin
        bw_route_key_t              key;
        bit            [WORD_W-1:0] clean;
        bit            [WORD_W-1:0] bad;
        bit            [  1023:0]   fm          [$];
        bit            [  1023:0]   word_mask;
        int                         fb          [$];
        int                         fr          [$];
        int                         level;
        int                         reached;
        int                         row;
        int                         next;
        int                         target;
        int                         kind;
        int                         which;
        int                         hits_before;
        int                         bank;
        bit                         found;

        found = 1'b0;
        repeat (4000) begin
          key = prefix_key(0);
          if (key.ipv6 != (n % 2 == 1)) continue;
          reached = path_depth(0, key);
          if (reached >= 1) begin
            found = 1'b1;
            break;
          end
        end
        if (!found) begin
          fail("no key whose walk reaches stage 1");
          continue;
        end

        // the damaged walk word and the row its data bits lead to
        level = $urandom_range(reached - 1);
        row   = level_row(0, key, level);
        bank  = lpm_walk_bank(level, key.ipv6);
        kind  = n % 5;
        if (level == 0 && kind == 2) kind = 1;
        clean = stored(bank, row);
        if (kind == 4) begin
          word_mask = bit_mask(bank, 2);
          bad       = flipped_data(bank, row, word_mask);
        end else begin
          bad = late_data(level, key, clean, kind, builder.node_depth[key.ipv6][level+1]);
        end
        next = next_row(level, key, bad);
        if (kind != 4 && (next < 0) != (kind == 3))
          fail($sformatf("round %0d: the decoded row is %0d", n, next));
        if (kind == 0 && next != level_row(0, key, level + 1))
          fail($sformatf("round %0d: the clean word decodes to row %0d", n, next));
        target = (next >= 0) ? next : level_row(0, key, level + 1);

        // one or both words of the next level, one or two bits each, the
        // prefix word alone in the last stage
        which = $urandom_range(2);
        if (level + 1 == last_stage(key.ipv6)) which = 1;
        if (which != 1) fb.push_back(lpm_walk_bank(level + 1, key.ipv6));
        if (which != 0) fb.push_back(lpm_pfx_bank(level + 1, key.ipv6));
        foreach (fb[i]) begin
          fr.push_back(target);
          fm.push_back(bit_mask(fb[i], $urandom_range(1, 2)));
        end

        hdr_pct   = 0;
        maint_pct = 0;
        drain();
        if (kind == 4) begin
          damage(bank, row, word_mask);
          flip_rounds++;
        end else begin
          queue_write(bank, row, bad, CUT_NONE, 1'b1);
          bind_alone();
        end
        foreach (fb[i]) damage(fb[i], fr[i], fm[i]);

        // the key alone
        clear_events();
        hits_before = late_hits;
        repeat (8) script.push_back('{maint: 1'b0, version: 1'b0, key: key});
        drain();
        if (dbe_seen[bank] != 8)
          fail($sformatf("%0d dbe events from %s, expected 8", dbe_seen[bank], bank_name(bank)));
        foreach (fb[i]) begin
          int seen;
          int want_count;
          seen       = ($countones(fm[i]) == 1) ? sbe_seen[fb[i]] : dbe_seen[fb[i]];
          want_count = (next >= 0) ? 8 : 0;
          if (seen != want_count || sbe_seen[fb[i]] + dbe_seen[fb[i]] != want_count)
            fail($sformatf("%s row %0d behind %s row %0d: %0d sbe and %0d dbe events, expected %0d %s",
                           bank_name(fb[i]), target, bank_name(bank), row, sbe_seen[fb[i]],
                           dbe_seen[fb[i]], want_count, ($countones(fm[i]) == 1) ? "sbe" : "dbe"));
        end
        if (next >= 0) begin
          hit_rounds++;
          hit_lookups += late_hits - hits_before;
        end else begin
          end_rounds++;
        end

        // other stride values of the damaged node, and random traffic
        targets.delete();
        target_ver.delete();
        target_keep.delete();
        targets.push_back(key);
        target_ver.push_back(0);
        target_keep.push_back(level == 0 ? STRIDE : STRIDE * level);
        target_pct  = 70;
        invalid_pct = 0;
        hdr_pct     = 100;
        run(300);
        hdr_pct = 0;
        drain();

        foreach (fb[i]) repair(fb[i], fr[i], fm[i]);
        if (kind == 4) begin
          repair(bank, row, word_mask);
        end else begin
          queue_write(bank, row, clean);
          bind_alone();
        end
        if (bad_kind.num() != 0) fail("damaged words left after the repair");
        target_pct  = 0;
        invalid_pct = 6;
        hdr_pct     = 90;
        maint_pct   = 30;
        run(200);
        $display("late read: %s key, %s row %0d %s, %s", key.ipv6 ? "IPv6" : "IPv4", bank_name(bank),
                 row,
                 (kind == 0) ? "as built" : (kind == 1) ? "other child row" :
                 (kind == 2) ? "other rank" : (kind == 3) ? "no child" : "two flipped bits",
                 (next >= 0) ? $sformatf("level %0d read at row %0d", level + 1, next) :
                               $sformatf("walk ends, level %0d row %0d not read", level + 1, target));
      end
      drain();
      $display("late reads: %0d rounds onto damaged words, %0d rounds ending the walk, %0d rounds with flipped bits, %0d lookups of the key reporting them, %0d late reads in all, %0d onto damaged words",
               hit_rounds, end_rounds, flip_rounds, hit_lookups, late_reads, late_hits);
      if (hit_rounds < rounds / 2) fail($sformatf("only %0d rounds read a damaged word late", hit_rounds));
      if (end_rounds == 0) fail("no round ends the walk at the damaged word");
      if (flip_rounds == 0) fail("no round flips the bits of a walk word");
    endtask

    // ======================================================================
    // The two words of a row in two maintenance slots
    // ======================================================================

    // One queued word alone in a maintenance slot, between lookups of version 0
    static task automatic write_alone(input word_t w);
      queue_write(w.bank, w.addr, w.data);
      while (pending[queue_of(w.bank)].size() > 0) @(posedge clk);
      script.push_back('{maint: 1'b0, version: 1'b0, key: prefix_key(0)});
      script.push_back('{maint: 1'b1, version: 1'b0, key: '0});
      script.push_back('{maint: 1'b0, version: 1'b0, key: prefix_key(0)});
      while (script.size() > 0) @(posedge clk);
    endtask

    static task automatic read_alone(input int bank, input int addr);
      queue_read(bank, addr);
      while (pending[queue_of(bank)].size() > 0) @(posedge clk);
      script.push_back('{maint: 1'b1, version: 1'b0, key: '0});
      while (script.size() > 0 || read_busy) @(posedge clk);
    endtask

    // Version 1 is written while version 0 is looked up: its results in bulk,
    // then each node and level-0 row as its walk word and its prefix word in
    // two maintenance slots, in alternating order, with lookups of version 0
    // in the slots around each and in random slots between. After the first
    // word the other array is read at that row and must still hold its old
    // word. Version 1 is looked up once every row is written.
    static task automatic phase_split();
      int    from;
      int    pairs;
      word_t walk_words [string];
      word_t pfx_words  [string];
      word_t first;
      word_t second;
      string name;
      string order      [$];
      string roots      [$];

      from = builder.image.size();
      builder.build(1, tables[1]);
      if (builder.overflow) $fatal(1, "routes does not fit this configuration");
      maint_pct = 30;
      hdr_pct   = 60;
      for (int i = from; i < builder.image.size(); i++) begin
        word_t w;
        w    = builder.image[i];
        name = $sformatf("%0d/%0d", is_pfx(w.bank) ? w.bank : pair_of(w.bank), w.addr);

        // results and the prefix words of the last stages, which no published
        // word reaches yet, in bulk
        if (w.bank == int'(BK_LPM_RES) || (is_pfx(w.bank) && level_of(w.bank) > 0 &&
                                           level_of(w.bank) == last_stage(1'(family_of(w.bank))))) begin
          queue_write(w.bank, w.addr, w.data);
        end else if (is_pfx(w.bank)) begin
          pfx_words[name] = w;
        end else begin
          walk_words[name] = w;
          if (w.bank == int'(BK_LPM_L0)) roots.push_back(name);
          else order.push_back(name);
        end
      end
      while (!ops_idle()) @(posedge clk);

      // level-0 rows last, which publish the nodes to version 1
      foreach (roots[i]) order.push_back(roots[i]);
      maint_pct  = 0;
      slot_alone = 1'b1;
      pairs      = 0;
      foreach (order[i]) begin
        if (!pfx_words.exists(order[i])) begin
          fail($sformatf("row %s has a walk word and no prefix word", order[i]));
          continue;
        end
        first  = (i % 2 == 0) ? walk_words[order[i]] : pfx_words[order[i]];
        second = (i % 2 == 0) ? pfx_words[order[i]] : walk_words[order[i]];
        write_alone(first);
        if (i % 8 == 0) read_alone(second.bank, second.addr);
        run($urandom_range(3));
        write_alone(second);
        pairs++;
      end
      slot_alone = 1'b0;
      maint_pct  = 30;
      drain();
      version_ok[1] = 1'b1;
      $display("split writes: %0d rows of version 1 written word by word", pairs);
    endtask

    // ======================================================================
    // Both families on alternate cycles
    // ======================================================================

    // Every slot that carries no maintenance operation carries a header, and
    // the headers alternate between IPv4 and IPv6. Version 1 is loaded between
    // them, so that maintenance slots write the stage 1 to 3 arrays of both
    // families, and then the live words of those arrays are written again
    // with their own data while both versions are looked up.
    static task automatic phase_mixed();
      int banks[$];
      int written[int];
      int rewrites;
      for (int k = 0; k < LPM_BANKS; k++) begin
        if (level_of(queue_bank(k)) >= 1 && level_of(queue_bank(k)) <= V4_STAGES)
          banks.push_back(queue_bank(k));
      end
      foreach (banks[i]) written[banks[i]] = ops_bank[banks[i]];
      alternate   = 1'b1;
      invalid_pct = 0;
      phase_load(1, 100);
      foreach (banks[i]) begin
        if (ops_bank[banks[i]] == written[banks[i]])
          fail($sformatf("no write to %s between the headers", bank_name(banks[i])));
        written[banks[i]] = ops_bank[banks[i]];
      end

      rewrites = 0;
      foreach (shadow[n]) begin
        int bank;
        int addr;
        void'($sscanf(n, "%d/%d", bank, addr));
        if (level_of(bank) >= 1 && level_of(bank) <= V4_STAGES && $urandom_range(3) == 0) begin
          queue_write(bank, addr, shadow[n]);
          rewrites++;
        end
      end
      maint_pct = 20;
      hdr_pct   = 100;
      while (!ops_idle()) @(posedge clk);
      run(2000);
      drain();
      foreach (banks[i]) begin
        if (ops_bank[banks[i]] == written[banks[i]])
          fail($sformatf("no rewrite of %s between the headers", bank_name(banks[i])));
      end
      alternate = 1'b0;
      $display("alternate families: %0d IPv4 and %0d IPv6 lookups, %0d live words written again",
               family_lookups[0], family_lookups[1], rewrites);
      if (family_lookups[0] < 1000 || family_lookups[1] < 1000) fail("too few lookups of a family");
    endtask

    // ======================================================================
    // Sizing at BW_CFG_MAX
    // ======================================================================

    static function automatic int mixed_len(input bit ipv6);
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

    static function automatic void sizing_table(input lpm_table routes, input bit mixed);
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

    static task automatic phase_sizing();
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
        if (!sizer.report(title[mixed])) fail("the walk and prefix arrays of a level use different rows");
        if (sizer.overflow) fits = 1'b0;
      end
      if (!fits) fail("a sizing routes does not fit BW_CFG_MAX");
    endtask

    // ======================================================================
    // Decode edges
    // ======================================================================

    // The goals are counted on the linear search, so they hold for the
    // stimulus whatever the design returns
    static task automatic edge_goals(input probe_key_t probes[$]);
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

    static task automatic phase_edges();
      lpm_edge_plan plan;
      builder = new(CFG, 1'b1);
      plan    = new(builder, vrf_a);
      plan.make();
      tables[0] = plan.routes;
      $display("edge plan: %0d prefixes, %0d lookups", plan.routes.list.size(), plan.keys.size());
      edge_goals(plan.keys);

      phase_reset_init();
      running = 1'b1;
      phase_load(0, 0);
      if (!builder.report("edge plan rows")) fail("the walk and prefix arrays of a level differ");
      phase_read_back(64);

      plan.keys.shuffle();
      foreach (plan.keys[k]) queued.push_back(plan.keys[k].key);
      maint_pct   = 0;
      invalid_pct = 0;
      hdr_pct     = 100;
      while (queued.size() > 0) @(posedge clk);
      drain();
    endtask

    // ======================================================================
    // Child blocks at walk tile boundaries
    // ======================================================================

    // The rows come from the built image and the goals from the linear search,
    // so both hold for the stimulus whatever the design returns
    static task automatic tile_goals(input lpm_edge_plan plan);
      tile_block_t   block;
      bw_route_key_t key;
      bit [127:0]    child;
      int            first_row;
      int            last_row;
      int            tile;
      int            reached [2];
      int            best;

      foreach (plan.blocks[i]) begin
        block = plan.blocks[i];
        tile  = builder.tile_rows[block.ipv6][block.stage+1];
        key       = '0;
        key.valid = 1'b1;
        key.vrf   = block.vrf;
        key.ipv6  = block.ipv6;
        key.dst   = block.path;
        key.dst[127-STRIDE*block.stage-:STRIDE] = 8'(block.first_byte);
        first_row = level_row(0, key, block.stage + 1);
        key.dst[127-STRIDE*block.stage-:STRIDE] = 8'(block.last_byte);
        last_row = level_row(0, key, block.stage + 1);
        if (first_row != block.first_row || last_row != block.last_row)
          fail($sformatf("N%0d block at rows %0d to %0d, placed at %0d to %0d", block.stage + 1,
                         first_row, last_row, block.first_row, block.last_row));
        if (block.at_start ? first_row % tile != 0 : (last_row + 1) % tile != 0)
          fail($sformatf("N%0d block at rows %0d to %0d is not at a boundary of its %0d-row tile",
                         block.stage + 1, first_row, last_row, tile));

        // lookups whose longest match is the first or the last child's prefix
        reached = '{0, 0};
        foreach (plan.keys[k]) begin
          if (plan.keys[k].key.vrf != block.vrf || plan.keys[k].key.ipv6 != block.ipv6) continue;
          best = tables[0].longest(block.vrf, block.ipv6, plan.keys[k].key.dst);
          if (best < 0 || tables[0].list[best].len != STRIDE * (block.stage + 1)) continue;
          child = block.path;
          child[127-STRIDE*block.stage-:STRIDE] = 8'(block.first_byte);
          if (tables[0].list[best].value == child) reached[0]++;
          child[127-STRIDE*block.stage-:STRIDE] = 8'(block.last_byte);
          if (tables[0].list[best].value == child) reached[1]++;
        end
        if (reached[0] == 0 || reached[1] == 0)
          fail($sformatf("N%0d block at row %0d: no lookup ends on its first or last child",
                         block.stage + 1, block.first_row));
        $display("N%0d block rows %0d to %0d, tile %0d, %s a tile, %0d and %0d lookups on its first and last child",
                 block.stage + 1, first_row, last_row, tile, block.at_start ? "starting" : "ending",
                 reached[0], reached[1]);
      end
      if (plan.blocks.size() == 0) fail("no walk array of this build has more than one tile");
    endtask

    static task automatic phase_tiles();
      lpm_edge_plan plan;
      builder = new(CFG, 1'b1);
      plan    = new(builder, vrf_a);
      plan.make_tiles();
      tables[0] = plan.routes;
      $display("tile plan: %0d prefixes, %0d blocks, %0d lookups", plan.routes.list.size(),
               plan.blocks.size(), plan.keys.size());

      phase_reset_init();
      running = 1'b1;
      phase_load(0, 0);
      tile_goals(plan);
      if (!builder.report("tile plan rows")) fail("the walk and prefix arrays of a level differ");

      plan.keys.shuffle();
      foreach (plan.keys[k]) queued.push_back(plan.keys[k].key);
      maint_pct   = 0;
      invalid_pct = 0;
      hdr_pct     = 100;
      while (queued.size() > 0) @(posedge clk);
      drain();
    endtask

    // ======================================================================
    // Schedule and start
    // ======================================================================

    static task automatic show_schedule();
      int walk_bank;
      for (int f = 0; f < 2; f++) begin
        for (int level = (f == 0) ? 0 : 1; level <= last_stage(1'(f)); level++) begin
          walk_bank = lpm_walk_bank(level, 1'(f));
          if (level < last_stage(1'(f))) begin
            $display("%s level %2d: access %3d, %-9s LAT %0d D %0d, %-9s LAT %0d D %0d",
                     (level == 0) ? "both" : f ? "IPv6" : "IPv4", level, access_cycle(walk_bank),
                     bank_name(walk_bank), bank_lat(walk_bank), walk_cycles(level, 1'(f)),
                     bank_name(lpm_pfx_bank(level, 1'(f))), bank_lat(lpm_pfx_bank(level, 1'(f))),
                     level_cycles(lpm_pfx_bank(level, 1'(f))));
          end else begin
            $display("%s level %2d: access %3d, no walk array, %-9s LAT %0d D %0d",
                     f ? "IPv6" : "IPv4", level, access_cycle(lpm_pfx_bank(level, 1'(f))),
                     bank_name(lpm_pfx_bank(level, 1'(f))), bank_lat(lpm_pfx_bank(level, 1'(f))),
                     level_cycles(lpm_pfx_bank(level, 1'(f))));
          end
        end
      end
      $display("result: access %0d, LAT %0d; lag IPv4 %0d IPv6 %0d, unit latency %0d",
               access_cycle(int'(BK_LPM_RES)), bank_lat(int'(BK_LPM_RES)), match_lag(1'b0),
               match_lag(1'b1), latency);
      if (latency != PKG_LAT) fail($sformatf("lat_lpm gives %0d", PKG_LAT));
      if (match_lag(1'b0) != PKG_LAG_V4 || match_lag(1'b1) != PKG_LAG_V6)
        fail($sformatf("lpm_lag gives %0d and %0d", PKG_LAG_V4, PKG_LAG_V6));
    endtask

    static task automatic start_tables();
      vrf_a = VRF_W'($urandom());
      vrf_b = vrf_a + VRF_W'($urandom_range(1, (1 << VRF_W) - 1));
      make_tables();
      builder = new(CFG, 1'b1);
      phase_reset_init();
      running = 1'b1;
    endtask

  endclass

  // ===========================================================================
  // Main
  // ===========================================================================

  // The driver calls step() every cycle once running is set, and the phases
  // below only change knobs and wait, so that step() has one call site.
  initial begin
    wait (running);
    forever lpm_bench::step();
  end

  initial begin
    int    seed;
    int    length;
    string mode;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("lookups=%d", length)) length = 20000;
    void'($urandom(seed));

    lpm_bench::make_bank_list();
    latency        = lpm_bench::unit_latency();
    out_lag        = latency - 1;
    cycle          = 0;
    errors         = 0;
    lookups        = 0;
    hits           = 0;
    err_lookups    = 0;
    ops_done       = 0;
    events_checked = 0;
    swaps          = 0;
    late_reads     = 0;
    late_hits      = 0;
    alternate      = 1'b0;
    next_ipv6      = 1'b0;
    family_lookups = '{0, 0};
    rr_bank        = 0;
    read_busy      = 1'b0;
    slot_alone     = 1'b0;
    running        = 1'b0;
    maint_pct      = 100;
    hdr_pct        = 0;
    invalid_pct    = 6;
    target_pct     = 0;
    version_ok     = '{1'b0, 1'b0};
    foreach (expect_ring[i])
    expect_ring[i] = '{slot: '0, key: '0, hit: 1'b0, route: '0, err: '0};
    foreach (done_ring[i]) done_ring[i] = '0;
    foreach (ret_ring[i])
    ret_ring[i] = '{valid: 1'b0, bank: 0, addr: 0, sbe: 1'b0, dbe: 1'b0, data: '0};
    foreach (sbe_ring[i]) sbe_ring[i] = '0;
    foreach (dbe_ring[i]) dbe_ring[i] = '0;
    foreach (addr_ring[i, b]) addr_ring[i][b] = 0;
    foreach (fifo_level[k]) fifo_level[k] = 0;
    foreach (ops_bank[b]) ops_bank[b] = 0;
    plan_req = 1'b0;
    lpm_bench::clear_events();

    if (!$value$plusargs("mode=%s", mode)) mode = "walk";
    if (!$test$plusargs("sizing")) lpm_bench::show_schedule();
    if ($test$plusargs("sizing")) begin
      lpm_bench::phase_sizing();
    end else if (mode == "edges") begin
      vrf_a = VRF_W'($urandom());
      lpm_bench::phase_edges();
      $display("lookups %0d hits %0d operations %0d cycles %0d", lookups, hits, ops_done, cycle);
      if (hits < lookups * 9 / 10) lpm_bench::fail("too few hits for a meaningful test");
    end else if (mode == "tiles") begin
      vrf_a = VRF_W'($urandom());
      lpm_bench::phase_tiles();
      $display("lookups %0d hits %0d operations %0d cycles %0d", lookups, hits, ops_done, cycle);
      if (hits < lookups * 9 / 10) lpm_bench::fail("too few hits for a meaningful test");
    end else if (mode == "flight") begin
      lpm_bench::start_tables();
      lpm_bench::phase_load(0, 0);
      lpm_bench::phase_load(1, 60);
      lpm_bench::phase_flight();
      lpm_bench::phase_commit(4);
    end else if (mode == "mixed") begin
      lpm_bench::start_tables();
      lpm_bench::phase_load(0, 0);
      lpm_bench::phase_mixed();
    end else if (mode == "prefix_dbe") begin
      lpm_bench::start_tables();
      lpm_bench::phase_load(0, 0);
      lpm_bench::phase_load(1, 60);
      hdr_pct = 90;
      lpm_bench::run(2000);
      lpm_bench::phase_prefix_dbe(12);
      lpm_bench::drain();
    end else if (mode == "late") begin
      lpm_bench::start_tables();
      lpm_bench::phase_load(0, 0);
      hdr_pct = 90;
      lpm_bench::run(1000);
      lpm_bench::phase_late(24);
      lpm_bench::drain();
    end else if (mode == "split") begin
      lpm_bench::start_tables();
      lpm_bench::phase_load(0, 0);
      hdr_pct = 90;
      lpm_bench::run(1000);
      lpm_bench::phase_split();
      hdr_pct = 90;
      lpm_bench::run(length / 2);
      lpm_bench::phase_read_back(8);
      lpm_bench::drain();
    end else if (mode == "readback") begin
      lpm_bench::start_tables();
      lpm_bench::phase_load(0, 0);
      lpm_bench::phase_load(1, 60);
      lpm_bench::phase_read_back(0, 1'b1);
      hdr_pct = 90;
      lpm_bench::run(2000);
      lpm_bench::drain();
    end else begin
      lpm_bench::start_tables();
      lpm_bench::phase_load(0, 0);
      lpm_bench::phase_read_back(8);
      lpm_bench::phase_load(1, 60);
      hdr_pct = 90;
      lpm_bench::run(length);
      lpm_bench::phase_swap();
      lpm_bench::phase_sbe(8);
      for (int i = 0; i < 8; i++) lpm_bench::phase_dbe(i % 4);
      hdr_pct = 90;
      lpm_bench::run(length / 4);
      lpm_bench::drain();
      if (hits < lookups / 4) lpm_bench::fail("too few hits for a meaningful test");
    end
    if (!$test$plusargs("sizing")) begin
      $display("lookups %0d hits %0d errors reported %0d operations %0d error events %0d writes between lookups %0d",
               lookups, hits, err_lookups, ops_done, events_checked, swaps);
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
