// =============================================================================
// tb_ecmp.sv : ECMP member selection unit testbench
// =============================================================================

module tb_ecmp;

  import bw_pkg::*;

  localparam bw_cfg_t CFG = BW_CFG_BUILD;
  localparam int STAGES = (CFG.ecmp_members + ECMP_PER_STAGE - 1) / ECMP_PER_STAGE;
  localparam int SLOTS = (CFG.ecmp_members < ECMP_PER_STAGE) ? CFG.ecmp_members : ECMP_PER_STAGE;
  localparam int GROUPS = CFG.ecmp_groups;
  localparam int GROUP_AW = $clog2(GROUPS);
  localparam int WORD_BITS = $bits(bw_member_word_t);
  localparam int CODE_W = secded_w(WORD_BITS);
  localparam int BANK_LAT = member_bank_lat();
  localparam int WATCHDOG = 400000;

  // Read return and error event of a member bank access, in cycles after the
  // access, from the bank contract. The banks share the largest latency.
  function automatic int member_bank_lat();
    int slowest;
    slowest = 0;
    for (int k = 0; k < STAGES; k++) begin
      if (tbl_lat(int'(bk_ecmp(k)), 2 * GROUPS, WORD_BITS, 1) > slowest) begin
        slowest = tbl_lat(int'(bk_ecmp(k)), 2 * GROUPS, WORD_BITS, 1);
      end
    end
    return slowest;
  endfunction

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  bw_init_t                  init;
  bw_mop_t                   mop;
  logic          [BANKS-1:0] done;
  bw_rd_ret_t                rd_ret;
  bw_ecc_evt_t               ecc_evt;
  bw_slot_t                  slot_in;
  bw_route_sel_t             route_in;
  logic          [     31:0] hash_in;
  bw_slot_t                  slot_out;
  bw_ecmp_out_t              ecmp_out;

  always #5 clk = ~clk;

  bw_ecmp #(
    .CFG        (CFG),
    .route_sel_t(bw_route_sel_t),
    .ecmp_out_t (bw_ecmp_out_t),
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
    .slot_i   (slot_in),
    .route_i  (route_in),
    .hash_i   (hash_in),
    .slot_o   (slot_out),
    .ecmp_o   (ecmp_out)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  // member words by stage, version and group, with injected error state
  bw_member_word_t              mem    [STAGES][2][GROUPS];
  int                           corrupt[STAGES][2][GROUPS];  // 0 clean, 1 single, 2 double
  bit              [CODE_W-1:0] flipped[STAGES][2][GROUPS];

  // cycle driver and checker state
  int           cycle;
  int           errors;
  int           lookups;
  bw_slot_t     exp_slot  [int];
  bw_ecmp_out_t exp_out   [int];
  bw_ecc_evt_t  exp_evt   [int];
  bw_rd_ret_t   exp_ret   [int];
  bit           pending_op[BANKS];
  bw_ecmp_out_t seen_out  [int];
  int           active_groups[$];

  // member score, eight substitution-permutation rounds
  localparam bit [3:0] SBOX[16] = '{
      4'hC, 4'h5, 4'h6, 4'hB, 4'h9, 4'h0, 4'hA, 4'hD, 4'h3, 4'hE, 4'hF, 4'h8, 4'h4, 4'h7, 4'h1, 4'h2
  };
  localparam bit [31:0] ROUND_C[8] = '{
      32'h428A2F98, 32'h71374491, 32'hB5C0FBCF, 32'hE9B5DBA5,
      32'h3956C25B, 32'h59F111F1, 32'h923F82A4, 32'hAB1C5ED5
  };

  // Kept out of line, because Verilator otherwise unrolls the eight rounds at
  // every call site of every inlined caller and the build takes many minutes.
  function automatic bit [31:0] score(bit [31:0] h, bit [15:0] nh, bit [7:0] r);
    /* verilator no_inline_task */
    bit [31:0] k;
    bit [31:0] x;
    bit [31:0] y;
    bit [31:0] rot;
    k = {nh, r, 8'h00};
    x = h;
    for (int i = 0; i < 8; i++) begin
      rot = 32'({k, k} >> (32 - 8 * (i % 4)));
      x   = x ^ rot ^ ROUND_C[i];
      for (int n = 0; n < 8; n++) x[4*n+:4] = SBOX[x[4*n+:4]];
      y = '0;
      for (int p = 0; p < 32; p++) y[8*(p%4)+p/4] = x[p];
      x = y;
    end
    return x;
  endfunction

  // Module tasks and functions are inlined by Verilator at every call site,
  // while class methods are called, so the bench code is compiled once.
  class ecmp_bench;

    static function automatic bw_ecmp_out_t expect_out(bw_route_sel_t r, bit [31:0] h, bit version);
      bw_ecmp_out_t        o;
      bit                  found;
      bit           [31:0] best_score;
      bit           [23:0] best_key;
      int                  best_index;
      int                  g;
      o     = '0;
      o.src = r.src;
      o.err = r.err;
      if (!(r.route.valid && r.route.is_group)) begin
        o.nh_v = r.route.valid;
        o.nh   = r.route.id;
        return o;
      end
      g          = int'(r.route.id[GROUP_AW-1:0]);
      o.ecmp_v   = 1'b1;
      o.group    = r.route.id[GROUP_W-1:0];
      found      = 1'b0;
      best_score = 0;
      best_key   = 0;
      best_index = 0;
      for (int k = 0; k < STAGES; k++) begin
        if (corrupt[k][version][g] == 2) begin
          if (!o.err.dbe || o.err.bank > bk_ecmp(k)) begin
            o.err.dbe  = 1'b1;
            o.err.bank = bk_ecmp(k);
          end
          continue;
        end
        for (int s = 0; s < SLOTS; s++) begin
          bw_member_t        e;
          bit         [31:0] sc;
          e = mem[k][version][g][s];
          if (!e.valid) continue;
          sc = score(h, e.nh, e.replica);
          if (!found || sc > best_score || (sc == best_score && {e.nh, e.replica} < best_key)) begin
            found      = 1'b1;
            best_score = sc;
            best_key   = {e.nh, e.replica};
            best_index = k * 8 + s;
          end
        end
      end
      if (found) begin
        o.nh_v   = 1'b1;
        o.nh     = best_key[23:8];
        o.member = MEMBER_W'(best_index);
      end
      return o;
    endfunction

    // ======================================================================
    // Cycle driver and checker
    // ======================================================================

    static function automatic void fail(string what);
      errors++;
      if (errors <= 20) $error("cycle %0d: %s", cycle, what);
    endfunction

    static function automatic void check_outputs();
      bw_slot_t    es;
      bw_ecc_evt_t ee;
      es = exp_slot.exists(cycle) ? exp_slot[cycle] : '0;
      if (slot_out !== es) fail($sformatf("slot_o %p, expected %p", slot_out, es));
      if (exp_out.exists(cycle)) begin
        if (ecmp_out !== exp_out[cycle]) begin
          fail($sformatf("ecmp_o %p, expected %p", ecmp_out, exp_out[cycle]));
        end
        seen_out[cycle] = ecmp_out;
        exp_out.delete(cycle);
      end
      ee = exp_evt.exists(cycle) ? exp_evt[cycle] : '0;
      if (ecc_evt !== ee) fail($sformatf("ecc_evt_o %p, expected %p", ecc_evt, ee));
      if (exp_ret.exists(cycle)) begin
        if (rd_ret !== exp_ret[cycle]) begin
          fail($sformatf(
               "rd_ret_o kind %0d bank %0d addr %0h sbe %b dbe %b data %h, expected %0d %0d %0h %b %b %h",
               rd_ret.kind,
               rd_ret.bank,
               rd_ret.addr,
               rd_ret.sbe,
               rd_ret.dbe,
               rd_ret.data[WORD_BITS-1:0],
               exp_ret[cycle].kind,
               exp_ret[cycle].bank,
               exp_ret[cycle].addr,
               exp_ret[cycle].sbe,
               exp_ret[cycle].dbe,
               exp_ret[cycle].data[WORD_BITS-1:0]
               ));
        end
      end else if (rd_ret.valid !== 1'b0) begin
        fail("unexpected read return");
      end
      exp_slot.delete(cycle);
      exp_evt.delete(cycle);
      exp_ret.delete(cycle);
    endfunction

    // error event, registered once after the bank's own event
    static function automatic void expect_events(int at, bit version, int g, bit [STAGES-1:0] banks);
      bw_ecc_evt_t ee;
      ee = exp_evt.exists(at) ? exp_evt[at] : '0;
      for (int k = STAGES - 1; k >= 0; k--) begin
        if (banks[k] && corrupt[k][version][g] != 0) begin
          if (corrupt[k][version][g] == 1) ee.sbe[bk_ecmp(k)] = 1'b1;
          else ee.dbe[bk_ecmp(k)] = 1'b1;
        end
      end
      for (int b = BANKS - 1; b >= 0; b--) begin
        if (ee.sbe[b] || ee.dbe[b]) begin
          ee.bank = BANK_W'(b);
          ee.addr = ADDR_W'({version, g[GROUP_AW-1:0]});
        end
      end
      if (ee.sbe != '0 || ee.dbe != '0) exp_evt[at] = ee;
    endfunction

    // One cycle: check what is visible, then drive this cycle's inputs.
    static task automatic step(bw_slot_t s, bw_route_sel_t r, bit [31:0] h, bw_mop_t m);
      @(negedge clk);
      bw_sim_pkg::flip_req = 1'b0;
      cycle++;
      check_outputs();
      slot_in                  = s;
      route_in                 = r;
      hash_in                  = h;
      mop                      = m;
      exp_slot[cycle+lat_ecmp(CFG)] = s;
      if (s.hdr) begin
        exp_out[cycle+lat_ecmp(CFG)] = expect_out(r, h, s.version);
        lookups++;
        if (r.route.valid && r.route.is_group) begin
          expect_events(cycle + BANK_LAT + 2, s.version, int'(r.route.id[GROUP_AW-1:0]), '1);
        end
      end
      #1;
      for (int k = 0; k < STAGES; k++) begin
        if (done[bk_ecmp(k)] !== (s.maint && s.mask[bk_ecmp(k)])) fail($sformatf("done_o bank %0d", bk_ecmp(k)));
      end
    endtask

    static function automatic bw_slot_t bubble();
      return '0;
    endfunction

    // random traffic slot carrying no operation for this unit
    static function automatic bw_slot_t filler();
      bw_slot_t s;
      s = '0;
      if ($urandom_range(3) == 0) begin
        s.maint = 1'b1;
        s.mask  = {$urandom, $urandom};
        for (int k = 0; k < STAGES; k++) s.mask[bk_ecmp(k)] = 1'b0;
      end
      return s;
    endfunction

    // ======================================================================
    // Maintenance
    // ======================================================================

    static task automatic member_op(bit [1:0] kind, int k, bit version, int g, bw_member_word_t word);
      bw_mop_t  m;
      bw_slot_t s;
      m       = '0;
      m.valid = 1'b1;
      m.kind  = kind;
      m.bank  = bk_ecmp(k);
      m.addr  = ADDR_W'({version, g[GROUP_AW-1:0]});
      m.data  = WORD_W'(word);
      step(filler(), random_route(), $urandom, m);
      s       = '0;
      s.maint = 1'b1;
      s.mask  = {$urandom, $urandom};
      for (int j = 0; j < STAGES; j++) s.mask[bk_ecmp(j)] = (j == k);
      step(s, random_route(), $urandom, '0);
      if (kind == MOP_WRITE) begin
        mem[k][version][g]     = word;
        corrupt[k][version][g] = 0;
      end else begin
        bw_rd_ret_t er;
        er       = '0;
        er.valid = 1'b1;
        er.kind  = kind;
        er.bank  = bk_ecmp(k);
        er.addr  = m.addr;
        er.sbe   = corrupt[k][version][g] == 1;
        er.dbe   = corrupt[k][version][g] == 2;
        er.data  = WORD_W'(mem[k][version][g]);
        if (corrupt[k][version][g] == 2) er.data = WORD_W'(WORD_BITS'(flip_data(k, version, g)));
        exp_ret[cycle+BANK_LAT+1] = er;
        expect_events(cycle + BANK_LAT + 2, version, g, STAGES'(1) << k);
      end
    endtask

    // data bits of a double-error word as the decoder leaves them
    static function automatic bw_member_word_t flip_data(int k, bit version, int g);
      return mem[k][version][g] ^ flipped[k][version][g][WORD_BITS-1:0];
    endfunction

    static task automatic write_group(bit version, int g, bw_member_t list[]);
      for (int k = 0; k < STAGES; k++) begin
        bw_member_word_t w;
        w = '0;
        for (int s = 0; s < ECMP_PER_STAGE; s++) begin
          if (k * 8 + s < list.size()) w[s] = list[k*8+s];
        end
        member_op(MOP_WRITE, k, version, g, w);
      end
    endtask

    // The flip lands at the clock edge after a bubble, so no header in flight
    // reads the word halfway.
    static task automatic inject(int k, bit version, int g, bit two);
      int              p0;
      int              p1;
      bit [CODE_W-1:0] mask;
      p0       = $urandom_range(CODE_W - 1);
      p1       = (p0 + 1 + $urandom_range(CODE_W - 2)) % CODE_W;
      mask     = '0;
      mask[p0] = 1'b1;
      if (two) mask[p1] = 1'b1;
      step(bubble(), random_route(), 0, '0);
      bw_sim_pkg::flip_id    = bk_ecmp(k);
      bw_sim_pkg::flip_row   = {version, g[GROUP_AW-1:0]};
      bw_sim_pkg::flip_mask  = 1024'(mask);
      bw_sim_pkg::flip_req   = 1'b1;
      corrupt[k][version][g] = two ? 2 : 1;
      flipped[k][version][g] = mask;
    endtask

    // ======================================================================
    // Stimulus helpers
    // ======================================================================

    static function automatic bw_route_sel_t random_route();
      bw_route_sel_t r;
      r                = '0;
      r.route.valid    = $urandom_range(9) != 0;
      r.route.is_group = $urandom_range(1);
      r.route.id       = NH_W'($urandom);
      r.src            = 3'($urandom_range(4));
      if ($urandom_range(15) == 0) begin
        r.err.dbe  = 1'b1;
        r.err.bank = BANK_W'($urandom);
      end
      return r;
    endfunction

    static function automatic bw_route_sel_t group_route(int g);
      bw_route_sel_t r;
      r                = random_route();
      r.route.valid    = 1'b1;
      r.route.is_group = 1'b1;
      r.route.id       = {NH_W'($urandom) & ~NH_W'(GROUPS - 1)} | NH_W'(g);
      return r;
    endfunction

    static task automatic lookup(int g, bit version, bit [31:0] h);
      bw_slot_t s;
      s         = '0;
      s.hdr     = 1'b1;
      s.version = version;
      step(s, group_route(g), h, '0);
    endtask

    // random member list of up to n entries, some next hops weighted by replicas
    static function automatic void random_members(ref bw_member_t list[], input int n);
      int count;
      count = 0;
      list  = new[CFG.ecmp_members];
      foreach (list[i]) list[i] = '0;
      while (count < n) begin
        bit [15:0] nh;
        int        replicas;
        nh       = 16'($urandom);
        replicas = ($urandom_range(3) == 0) ? 1 + $urandom_range(4) : 1;
        for (int r = 0; r < replicas && count < n; r++) begin
          list[count].valid   = $urandom_range(7) != 0;
          list[count].nh      = nh;
          list[count].replica = 8'(r);
          count++;
        end
      end
    endfunction

    // ======================================================================
    // Tests
    // ======================================================================

    static task automatic fill_groups(int n);
      for (int i = 0; i < n; i++) begin
        bw_member_t list[];
        int         g;
        g = $urandom_range(GROUPS - 1);
        for (int v = 0; v < 2; v++) begin
          random_members(list, (i == 0) ? 0 : 1 + $urandom_range(CFG.ecmp_members - 1));
          if (i == 1) list[0].valid = 1'b0;
          write_group(v[0], g, list);
        end
        active_groups.push_back(g);
      end
    endtask

    static task automatic random_traffic(int n);
      for (int i = 0; i < n; i++) begin
        int pick;
        pick = $urandom_range(9);
        if (pick < 6) begin
          lookup(active_groups[$urandom_range(active_groups.size()-1)], $urandom_range(1), $urandom);
        end else if (pick < 7) begin
          bw_slot_t s;
          s         = '0;
          s.hdr     = 1'b1;
          s.version = $urandom_range(1);
          step(s, random_route(), $urandom, '0);
        end else if (pick < 8) begin
          lookup($urandom_range(GROUPS - 1), $urandom_range(1), $urandom);
        end else begin
          step(filler(), random_route(), $urandom, '0);
        end
      end
    endtask

    // Entries beyond the configured member count must never be selected.
    static task automatic test_member_limit();
      bw_member_t list[];
      int         g;
      g    = active_groups[0];
      list = new[STAGES * ECMP_PER_STAGE];
      foreach (list[i]) begin
        list[i].valid   = 1'b1;
        list[i].nh      = 16'(1000 + i);
        list[i].replica = 8'h00;
      end
      for (int k = 0; k < STAGES; k++) begin
        bw_member_word_t w;
        for (int s = 0; s < ECMP_PER_STAGE; s++) w[s] = list[k*8+s];
        member_op(MOP_WRITE, k, 1'b0, g, w);
      end
      for (int i = 0; i < 200; i++) lookup(g, 1'b0, $urandom);
    endtask

    // Removing one next hop must move only the flows that had chosen it.
    static task automatic test_removal();
      bw_member_t        list           [];
      bw_member_t        reduced        [];
      int                g;
      int                cycles         [$ ];
      bit         [15:0] gone;
      int                moved;
      int                expected_moved;
      int                n;
      g    = active_groups[active_groups.size()-1];
      n    = CFG.ecmp_members;
      list = new[n];
      foreach (list[i]) begin
        list[i].valid   = 1'b1;
        list[i].nh      = 16'(200 + i / 2);
        list[i].replica = 8'(i % 2);
      end
      gone    = list[n/2].nh;
      reduced = new[n] (list);
      foreach (reduced[i]) if (reduced[i].nh == gone) reduced[i].valid = 1'b0;
      write_group(1'b0, g, list);
      write_group(1'b1, g, reduced);
      for (int i = 0; i < 1000; i++) begin
        bit [31:0] h;
        h = $urandom;
        lookup(g, 1'b0, h);
        cycles.push_back(cycle + lat_ecmp(CFG));
        lookup(g, 1'b1, h);
        cycles.push_back(cycle + lat_ecmp(CFG));
      end
      repeat (lat_ecmp(CFG) + 1) step(bubble(), random_route(), 0, '0);
      moved          = 0;
      expected_moved = 0;
      for (int i = 0; i < cycles.size(); i += 2) begin
        bw_ecmp_out_t old_out;
        bw_ecmp_out_t new_out;
        old_out = seen_out[cycles[i]];
        new_out = seen_out[cycles[i+1]];
        if (old_out.nh == gone) expected_moved++;
        if (old_out.nh != new_out.nh || old_out.member != new_out.member) moved++;
        if (new_out.nh == gone || !new_out.nh_v) fail("removed next hop still selected");
        if (old_out.nh != gone && (old_out.nh != new_out.nh || old_out.member != new_out.member)) begin
          fail($sformatf("flow moved from nh %0d although it kept its member", old_out.nh));
        end
      end
      if (moved != expected_moved || expected_moved == 0) begin
        fail($sformatf("removal moved %0d flows, %0d had chosen the removed next hop", moved, expected_moved));
      end
      $display("removal: %0d of %0d flows moved", moved, cycles.size() / 2);
    endtask

    // Two different entries with one score: the smaller {nh, replica} wins.
    static task automatic test_ties();
      bit         [31:0] h;
      int                first_of[bit [31:0]];
      bit         [23:0] key_a;
      bit         [23:0] key_b;
      bit                found;
      bw_member_t        list    [];
      int                g;
      h     = $urandom;
      found = 1'b0;
      for (int i = 0; i < (1 << 24) && !found; i++) begin
        bit [31:0] sc;
        sc = score(h, i[23:8], i[7:0]);
        if (first_of.exists(sc)) begin
          key_a = 24'(first_of[sc]);
          key_b = 24'(i);
          found = 1'b1;
        end else begin
          first_of[sc] = i;
        end
      end
      if (!found) begin
        fail("no score collision found");
        return;
      end
      $display("ties: keys %06x and %06x share score %08x", key_a, key_b, score(h, key_a[23:8], key_a[7:0]));
      g    = active_groups[1];
      list = new[CFG.ecmp_members];
      foreach (list[i]) list[i] = '0;
      list[0]                  = '{valid: 1'b1, nh: key_b[23:8], replica: key_b[7:0]};
      list[CFG.ecmp_members-1] = '{valid: 1'b1, nh: key_a[23:8], replica: key_a[7:0]};
      write_group(1'b0, g, list);
      lookup(g, 1'b0, h);
      if (expect_out(group_route(g), h, 1'b0).member != MEMBER_W'(CFG.ecmp_members - 1)) begin
        fail("tie model does not prefer the smaller key");
      end

      // the same entry listed twice goes to the lower member index
      list[CFG.ecmp_members-1] = list[0];
      write_group(1'b0, g, list);
      lookup(g, 1'b0, h);
      if (expect_out(group_route(g), h, 1'b0).member != 0) fail("duplicate model does not prefer index 0");
    endtask

    // Every entry scores independently, so each of n valid entries must take
    // 1/n of uniform random hashes, whether or not they share a next hop.
    localparam int SHARE_FLOWS = 20000;
    localparam real Z_99 = 2.326348;  // upper 1 percent point of the normal
    localparam real ENTRY_SIGMAS = 4.0;

    // 1 percent critical value of chi-square (Wilson-Hilferty)
    static function automatic real chi_square_limit(int df);
      real t;
      t = 2.0 / (9.0 * real'(df));
      return real'(df) * (1.0 - t + Z_99 * $sqrt(t)) ** 3;
    endfunction

    static task automatic share_case(string name, int g, bw_member_t list[]);
      int  counts [];
      int  cycles [$];
      int  n;
      int  least;
      int  most;
      real expected;
      real chi;
      real limit;
      real spread;
      n      = CFG.ecmp_members;
      counts = new[n];
      foreach (counts[i]) counts[i] = 0;
      write_group(1'b0, g, list);
      for (int i = 0; i < SHARE_FLOWS; i++) begin
        lookup(g, 1'b0, $urandom);
        cycles.push_back(cycle + lat_ecmp(CFG));
      end
      repeat (lat_ecmp(CFG) + 1) step(bubble(), random_route(), 0, '0);
      foreach (cycles[i]) begin
        bw_ecmp_out_t o;
        o = seen_out[cycles[i]];
        if (!o.nh_v || int'(o.member) >= n) begin
          fail($sformatf("shares %s: no valid member selected", name));
          continue;
        end
        counts[o.member]++;
        seen_out.delete(cycles[i]);
      end

      expected = real'(SHARE_FLOWS) / real'(n);
      spread   = ENTRY_SIGMAS * $sqrt(expected * (1.0 - 1.0 / real'(n)));
      chi      = 0.0;
      least    = SHARE_FLOWS;
      most     = 0;
      foreach (counts[i]) begin
        least = (counts[i] < least) ? counts[i] : least;
        most  = (counts[i] > most) ? counts[i] : most;
        chi += (real'(counts[i]) - expected) ** 2 / expected;
        if (real'(counts[i]) > expected + spread || real'(counts[i]) < expected - spread) begin
          fail($sformatf("shares %s: entry %0d took %0d of %0d, expected %.0f +- %.0f", name, i,
                         counts[i], SHARE_FLOWS, expected, spread));
        end
      end
      limit = chi_square_limit(n - 1);
      $display("shares %s: %0d entries, %0d flows, min %0d max %0d, chi-square %.1f (limit %.2f)",
               name, n, SHARE_FLOWS, least, most, chi, limit);
      if (chi > limit) fail($sformatf("shares %s: chi-square %.1f above %.2f", name, chi, limit));
    endtask

    static task automatic test_shares();
      bw_member_t list[];
      int         used[int];
      int         g;
      g    = active_groups[1];
      list = new[CFG.ecmp_members];

      // distinct next hops
      foreach (list[i]) begin
        bit [15:0] nh;
        do nh = 16'($urandom); while (used.exists(int'(nh)));
        used[int'(nh)] = 1;
        list[i]        = '{valid: 1'b1, nh: nh, replica: 8'h00};
      end
      share_case("distinct", g, list);

      // one next hop on three entries, the rest distinct
      for (int i = 1; i < 3; i++) list[i] = '{valid: 1'b1, nh: list[0].nh, replica: 8'(i)};
      share_case("weighted", g, list);

      // replicas of one next hop
      foreach (list[i]) list[i] = '{valid: 1'b1, nh: list[0].nh, replica: 8'(i)};
      share_case("replicas", g, list);
    endtask

    static task automatic test_ecc();
      for (int i = 0; i < 40; i++) begin
        int g;
        int k;
        bit v;
        g = active_groups[2+$urandom_range(active_groups.size()-3)];
        k = $urandom_range(STAGES - 1);
        v = $urandom_range(1);
        inject(k, v, g, i[0]);
        repeat (3) lookup(g, v, $urandom);
        random_traffic(20);
        if ($urandom_range(1)) member_op(MOP_SCRUB, k, v, g, '0);
        member_op(MOP_WRITE, k, v, g, mem[k][v][g]);
        lookup(g, v, $urandom);
      end
    endtask
  endclass

  // ===========================================================================
  // Main sequence
  // ===========================================================================

  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_ecmp: members %0d, stages %0d, seed %0d", CFG.ecmp_members, STAGES, seed);
    init     = '0;
    mop      = '0;
    slot_in  = '0;
    route_in = '0;
    hash_in  = '0;
    cycle    = 0;
    errors   = 0;
    lookups  = 0;
    foreach (mem[k, v, g]) begin
      mem[k][v][g]     = '0;
      corrupt[k][v][g] = 0;
      flipped[k][v][g] = '0;
    end

    repeat (4) @(negedge clk);
    rst_n       = 1'b1;
    init.active = 1'b1;
    for (int r = 0; r < init_rows(CFG); r++) begin
      init.row = INIT_ROW_W'(r);
      @(negedge clk);
    end
    init = '0;

    ecmp_bench::fill_groups(48);
    ecmp_bench::random_traffic(3000);
    ecmp_bench::test_member_limit();
    ecmp_bench::test_removal();
    ecmp_bench::test_ties();
    ecmp_bench::test_shares();
    ecmp_bench::test_ecc();
    ecmp_bench::random_traffic(2000);
    repeat (lat_ecmp(CFG) + 4) begin
      ecmp_bench::step(ecmp_bench::bubble(), ecmp_bench::random_route(), 0, '0);
    end

    if (exp_out.size() != 0) ecmp_bench::fail($sformatf("%0d results never checked", exp_out.size()));
    $display("tb_ecmp: %0d lookups, %0d errors", lookups, errors);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
