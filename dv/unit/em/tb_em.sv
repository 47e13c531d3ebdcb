// =============================================================================
// tb_em.sv : exact-match unit testbench
// =============================================================================

module tb_em;

  import bw_pkg::*;

  localparam bw_cfg_t CFG = BW_CFG_BUILD;
  localparam int STASH = CFG.em_stash;
  localparam int HOST_NB = 2 ** CFG.em_host_aw;
  localparam int FLOW_NB = 2 ** CFG.em_flow_aw;
  localparam int NB_MAX = (HOST_NB > FLOW_NB) ? HOST_NB : FLOW_NB;
  localparam int HOST_CODE_W = secded_w($bits(bw_em_host_t));
  localparam int FLOW_CODE_W = secded_w($bits(bw_em_flow_t));
  localparam int FLIP_W = 1024;
  localparam int WATCHDOG = 2000000;

  localparam int HOST = 0;
  localparam int FLOW = 1;
  localparam int STASH_SRC = 2;

  // Every entry is held in the flow layout; host entries leave the flow-only
  // fields at zero.
  typedef bw_em_flow_t ent_t;

  typedef struct {
    ent_t      e;
    bit [15:0] h0;
    bit [15:0] h1;
  } rec_t;

  typedef struct {
    bit [1:0] state;  // 0 clean, 1 single, 2 double
    bit [FLOW_CODE_W-1:0] mask;
  } flip_t;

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
  bw_keys_t                keys_in;
  bw_em_out_t              em_out;

  always #5 clk = ~clk;

  bw_em #(
    .CFG     (CFG),
    .keys_t  (bw_keys_t),
    .em_out_t(bw_em_out_t),
    .mop_t   (bw_mop_t),
    .rd_ret_t(bw_rd_ret_t)
  ) dut (
    .clk      (clk),
    .rst_n    (rst_n),
    .init_i   (init),
    .mop_i    (mop),
    .done_o   (done),
    .rd_ret_o (rd_ret),
    .ecc_evt_o(ecc_evt),
    .slot_i   (slot_in),
    .keys_i   (keys_in),
    .em_o     (em_out)
  );

  // ===========================================================================
  // Table state
  // ===========================================================================

  // what the device holds, updated in the cycle of each maintenance slot
  ent_t  dev_tab   [2]   [    2] [NB_MAX][EM_WAYS];
  ent_t  dev_stash [2]   [STASH];
  flip_t flips     [int];

  // what the placer has decided, ahead of the writes
  rec_t  plan_tab  [2]   [    2] [NB_MAX][EM_WAYS];
  rec_t  plan_stash[2]   [STASH];

  // reference search result
  typedef struct {
    bit        hit;
    bw_route_t route;
    bit [2:0]  dbe;           // by source: choice 0, choice 1, stash
    bit [2:0]  sbe;
    int        named_col[3];  // lowest uncorrectable entry, else lowest correctable one
  } ref_t;

  // cycle driver and checker
  int          cycle;
  int          errors;
  int          lookups;
  int          hits     [2];
  int          dbe_seen;
  bw_em_out_t  exp_out  [int];
  bw_ecc_evt_t exp_evt  [int];
  int          exp_addr [int][int];  // by cycle and bank
  bw_rd_ret_t  exp_ret  [int];

  // directed expectations of the named bank and address, by cycle
  typedef struct {
    string             name;
    logic [BANK_W-1:0] bank;
    int                addr;
  } named_t;

  named_t      exp_named[int];
  int          named_checks;
  int          order_errors;

  // Stimulus is queued as one request a cycle and played by a single driver,
  // which keeps the timed code in one place. Model effects are applied when
  // the request is driven.
  typedef struct {
    bw_slot_t             slot;
    bw_mop_t              mop;
    bit                   lookup;
    rec_t                 host;
    bit                   host_v;
    rec_t flow;
    bit                   flow_v;
    bit                   effect;     // the maintenance slot executes an operation
    bit [1:0]             kind;
    int                   t;
    int                   src;
    int                   row;
    int                   col;
    ent_t                 e;
    bit                   flip;       // backdoor flip after this cycle
    bit [FLIP_W-1:0]      flip_mask;
    bit [FLOW_CODE_W-1:0] word_mask;
    bit                   check_named;  // directed check of the event's bank and address
    named_t               named;
  } req_t;

  req_t reqs    [$];
  bit   driving;

  // keys and lookups
  rec_t known  [2][$];
  int   hot_h0;
  int   hot_h1;

  bit traffic;  // headers ride along with maintenance when set

  // cuckoo placer
  localparam int MAX_KICKS = 32;

  int kicked_to_stash[2];
  int stash_reads[2];

  typedef struct {
    int src;
    int row;
    int col;
  } loc_t;

  // Module tasks and functions are inlined by Verilator at every call site,
  // while class methods are called, so the bench code is compiled once.
  class em_bench;

    static function automatic int buckets(int t);
      return (t == HOST) ? HOST_NB : FLOW_NB;
    endfunction

    static function automatic int bucket_of(int t, rec_t r, int c);
      return int'((c == 0) ? r.h0 : r.h1) & (buckets(t) - 1);
    endfunction

    static function automatic logic [BANK_W-1:0] bank_of(int t, int src);
      case (src)
        0:       return (t == HOST) ? BK_EM_H0 : BK_EM_F0;
        1:       return (t == HOST) ? BK_EM_H1 : BK_EM_F1;
        default: return (t == HOST) ? BK_EM_HSTASH : BK_EM_FSTASH;
      endcase
    endfunction

    // cycles from an access to the corrected word, the stash answering in one
    static function automatic int bank_lat(int t, int src);
      if (src == 2) return 1;
      if (t == HOST) return tbl_lat(int'(bank_of(t, src)), HOST_NB, $bits(bw_em_host_t), EM_WAYS);
      return tbl_lat(int'(bank_of(t, src)), FLOW_NB, $bits(bw_em_flow_t), EM_WAYS);
    endfunction

    static function automatic int flip_key(int t, int src, int row, int col);
      return (((t * 3 + src) * 65536 + row) * 4) + col;
    endfunction

    static function automatic int flip_state(int t, int src, int row, int col);
      int k;
      k = flip_key(t, src, row, col);
      return flips.exists(k) ? flips[k].state : 0;
    endfunction

    static function automatic bit same_key(int t, ent_t a, ent_t b);
      if (a.vrf != b.vrf || a.ipv6 != b.ipv6 || a.dst != b.dst) return 1'b0;
      if (t == HOST) return 1'b1;
      return a.src == b.src && a.sport == b.sport && a.dport == b.dport && a.proto == b.proto;
    endfunction

    static function automatic logic [WORD_W-1:0] to_word(int t, ent_t e);
      bw_em_host_t h;
      if (t == FLOW) return WORD_W'(e);
      h.live  = e.live;
      h.vrf   = e.vrf;
      h.ipv6  = e.ipv6;
      h.dst   = e.dst;
      h.route = e.route;
      return WORD_W'(h);
    endfunction

    // ======================================================================
    // Reference search
    // ======================================================================

    // Linear search of every stored entry. A hit outside the key's own buckets
    // means the placer is broken, so it stops the test.
    static function automatic ref_t search(int t, rec_t k, bit valid, bit version);
      ref_t res;
      int   b   [2];
      res = '{hit: 1'b0, route: '0, dbe: '0, sbe: '0, named_col: '{-1, -1, -1}};
      if (!valid) return res;
      b[0] = bucket_of(t, k, 0);
      b[1] = bucket_of(t, k, 1);
      for (int c = 0; c < 2; c++) begin
        for (int w = 0; w < EM_WAYS; w++) begin
          int st;
          st = flip_state(t, c, b[c], w);
          if (st == 2 && !res.dbe[c]) res.named_col[c] = w;
          if (st == 1 && !res.sbe[c] && !res.dbe[c]) res.named_col[c] = w;
          if (st == 2) res.dbe[c] = 1'b1;
          if (st == 1) res.sbe[c] = 1'b1;
        end
        for (int row = 0; row < buckets(t); row++) begin
          for (int w = 0; w < EM_WAYS; w++) begin
            ent_t e;
            e = dev_tab[t][c][row][w];
            if (!e.live[version] || !same_key(t, e, k.e) || flip_state(t, c, row, w) == 2) continue;
            if (row != b[c]) $fatal(1, "table %0d choice %0d: key stored in bucket %0d, not %0d", t, c, row, b[c]);
            if (!res.hit) begin
              res.hit   = 1'b1;
              res.route = e.route;
            end
          end
        end
      end
      for (int s = 0; s < STASH; s++) begin
        ent_t e;
        int   st;
        st = flip_state(t, STASH_SRC, s, 0);
        e  = dev_stash[t][s];
        if (st == 2 && !res.dbe[2]) res.named_col[2] = s;
        if (st == 1 && !res.sbe[2] && !res.dbe[2]) res.named_col[2] = s;
        if (st == 2) res.dbe[2] = 1'b1;
        if (st == 1) res.sbe[2] = 1'b1;
        if (e.live[version] && same_key(t, e, k.e) && st != 2 && !res.hit) begin
          res.hit   = 1'b1;
          res.route = e.route;
        end
      end
      return res;
    endfunction

    // ======================================================================
    // Cycle driver and checker
    // ======================================================================

    static function automatic void fail(string what);
      errors++;
      if (errors <= 20) $error("cycle %0d: %s", cycle, what);
    endfunction

    static function automatic void check_outputs();
      bw_em_out_t  eo;
      bw_ecc_evt_t ee;
      eo = exp_out.exists(cycle) ? exp_out[cycle] : '0;
      if (em_out.host_hit !== eo.host_hit || (eo.host_hit && em_out.host_route !== eo.host_route)) begin
        fail($sformatf(
             "host hit %b route %p, expected %b %p", em_out.host_hit, em_out.host_route, eo.host_hit, eo.host_route));
      end
      if (em_out.flow_hit !== eo.flow_hit || (eo.flow_hit && em_out.flow_route !== eo.flow_route)) begin
        fail($sformatf(
             "flow hit %b route %p, expected %b %p", em_out.flow_hit, em_out.flow_route, eo.flow_hit, eo.flow_route));
      end
      if (em_out.err.dbe !== eo.err.dbe || (eo.err.dbe && em_out.err.bank !== eo.err.bank)) begin
        fail($sformatf("err %p, expected %p", em_out.err, eo.err));
      end
      ee = exp_evt.exists(cycle) ? exp_evt[cycle] : '0;
      if (ecc_evt !== ee) begin
        fail($sformatf(
             "ecc_evt_o sbe %h dbe %h bank %0d addr %0h, expected %h %h %0d %0h",
             ecc_evt.sbe,
             ecc_evt.dbe,
             ecc_evt.bank,
             ecc_evt.addr,
             ee.sbe,
             ee.dbe,
             ee.bank,
             ee.addr
             ));
      end
      if (exp_ret.exists(cycle)) begin
        if (rd_ret !== exp_ret[cycle]) begin
          fail($sformatf(
               "rd_ret_o kind %0d bank %0d addr %0h sbe %b dbe %b data %h, expected %0d %0d %0h %b %b %h",
               rd_ret.kind,
               rd_ret.bank,
               rd_ret.addr,
               rd_ret.sbe,
               rd_ret.dbe,
               rd_ret.data[FLOW_CODE_W-1:0],
               exp_ret[cycle].kind,
               exp_ret[cycle].bank,
               exp_ret[cycle].addr,
               exp_ret[cycle].sbe,
               exp_ret[cycle].dbe,
               exp_ret[cycle].data[FLOW_CODE_W-1:0]
               ));
        end
      end else if (rd_ret !== '0) begin
        fail("unexpected read return");
      end
      if (exp_named.exists(cycle)) begin
        named_checks++;
        if (ecc_evt.bank !== exp_named[cycle].bank || int'(ecc_evt.addr) != exp_named[cycle].addr) begin
          order_errors++;
          fail($sformatf("%s: ecc_evt_o names bank %0d addr %0h, want bank %0d addr %0h", exp_named[cycle].name,
                         ecc_evt.bank, ecc_evt.addr, exp_named[cycle].bank, exp_named[cycle].addr));
        end
      end
      exp_out.delete(cycle);
      exp_evt.delete(cycle);
      exp_addr.delete(cycle);
      exp_named.delete(cycle);
      exp_ret.delete(cycle);
    endfunction

    // The event names the lowest uncorrectable bank, else the lowest
    // correctable one, with that bank's own named entry.
    static function automatic void add_event(int at, logic [BANK_W-1:0] bank, bit sbe, bit dbe, int addr);
      bw_ecc_evt_t      ee;
      logic [BANKS-1:0] named;
      if (!sbe && !dbe) return;
      ee               = exp_evt.exists(at) ? exp_evt[at] : '0;
      ee.sbe[bank]     = sbe;
      ee.dbe[bank]     = dbe;
      exp_addr[at][bank] = addr;
      named            = (ee.dbe != '0) ? ee.dbe : ee.sbe;
      for (int b = BANKS - 1; b >= 0; b--) begin
        if (named[b]) begin
          ee.bank = BANK_W'(b);
          ee.addr = ADDR_W'(exp_addr[at][b]);
        end
      end
      exp_evt[at] = ee;
    endfunction

    static function automatic void expect_lookup(int at, rec_t host, bit host_v, rec_t flow, bit flow_v, bit version);
      ref_t       r    [2];
      bw_em_out_t eo;
      int         order[6] [2];
      r[HOST]       = search(HOST, host, host_v, version);
      r[FLOW]       = search(FLOW, flow, flow_v, version);
      eo            = '0;
      eo.host_hit   = r[HOST].hit;
      eo.host_route = r[HOST].route;
      eo.flow_hit   = r[FLOW].hit;
      eo.flow_route = r[FLOW].route;
      hits[HOST] += int'(r[HOST].hit);
      hits[FLOW] += int'(r[FLOW].hit);

      // header error: lowest bank among H0 H1 F0 F1 HSTASH FSTASH
      order = '{'{HOST, 0}, '{HOST, 1}, '{FLOW, 0}, '{FLOW, 1}, '{HOST, 2}, '{FLOW, 2}};
      for (int i = 5; i >= 0; i--) begin
        if (r[order[i][0]].dbe[order[i][1]]) begin
          eo.err.dbe  = 1'b1;
          eo.err.bank = bank_of(order[i][0], order[i][1]);
        end
      end
      if (eo.err.dbe) dbe_seen++;
      exp_out[at+t_em(CFG)-t_lookup(CFG)] = eo;

      // bank error events
      for (int i = 5; i >= 0; i--) begin
        int   t;
        int   src;
        rec_t k;
        t   = order[i][0];
        src = order[i][1];
        k   = (t == HOST) ? host : flow;
        if (!r[t].sbe[src] && !r[t].dbe[src]) continue;
        add_event(at + bank_lat(t, src) + 2, bank_of(t, src), r[t].sbe[src], r[t].dbe[src], (src == 2) ? r[t].named_col[src] : bucket_of(
                  t, k, src) * 4 + r[t].named_col[src]);
      end
    endfunction

    static function automatic bw_keys_t pack_keys(rec_t host, bit host_v, rec_t flow, bit flow_v);
      bw_keys_t k;
      k                = '0;
      k.host_key.valid = host_v;
      k.host_key.ipv6  = host.e.ipv6;
      k.host_key.vrf   = host.e.vrf;
      k.host_key.dst   = host.e.dst;
      k.host_h0        = host.h0;
      k.host_h1        = host.h1;
      k.flow_key.valid = flow_v;
      k.flow_key.vrf   = flow.e.vrf;
      k.flow_key.ipv6  = flow.e.ipv6;
      k.flow_key.src   = flow.e.src;
      k.flow_key.dst   = flow.e.dst;
      k.flow_key.sport = flow.e.sport;
      k.flow_key.dport = flow.e.dport;
      k.flow_key.proto = flow.e.proto;
      k.flow_h0        = flow.h0;
      k.flow_h1        = flow.h1;
      k.meta.hash      = $urandom;
      k.route_key.dst  = {$urandom, $urandom, $urandom, $urandom};
      return k;
    endfunction

    static function automatic req_t blank();
      req_t r;
      r = '{
        slot: '0,
        mop: '0,
        lookup: 0,
        host: '{e: '0, h0: 0, h1: 0},
        host_v: 0,
        flow : '{e: '0, h0: 0, h1: 0},
        flow_v: 0,
        effect: 0,
        kind: 0,
        t: 0,
        src: 0,
        row: 0,
        col: 0,
        e: '0,
        flip: 0,
        flip_mask: '0,
        word_mask: '0,
        check_named: 0,
        named: '{name: "", bank: '0, addr: 0}
      };
      return r;
    endfunction

    static function automatic void apply_effect(req_t r);
      int addr;
      addr = (r.src == STASH_SRC) ? r.row : r.row * 4 + r.col;
      if (r.kind == MOP_WRITE) begin
        if (r.src == STASH_SRC) dev_stash[r.t][r.row] = r.e;
        else dev_tab[r.t][r.src][r.row][r.col] = r.e;
        flips.delete(flip_key(r.t, r.src, r.row, r.col));
      end else begin
        bw_rd_ret_t er;
        int         st;
        ent_t       stored;
        st       = flip_state(r.t, r.src, r.row, r.col);
        stored   = (r.src == STASH_SRC) ? dev_stash[r.t][r.row] : dev_tab[r.t][r.src][r.row][r.col];
        er       = '0;
        er.valid = 1'b1;
        er.kind  = r.kind;
        er.bank  = bank_of(r.t, r.src);
        er.addr  = ADDR_W'(addr);
        er.sbe   = st == 1;
        er.dbe   = st == 2;
        er.data  = to_word(r.t, stored);
        if (st == 2) begin
          int w;
          w       = (r.t == HOST) ? $bits(bw_em_host_t) : $bits(bw_em_flow_t);
          er.data = er.data ^ (WORD_W'(flips[flip_key(r.t, r.src, r.row, r.col)].mask) & ((WORD_W'(1) << w) - 1));
        end
        exp_ret[cycle+bank_lat(r.t, r.src)+1] = er;
        add_event(cycle + bank_lat(r.t, r.src) + 2, bank_of(r.t, r.src), st == 1, st == 2, addr);
      end
    endfunction

    static function automatic void apply_flip(req_t r);
      flip_t f;
      int    k;
      k                     = flip_key(r.t, r.src, r.row, r.col);
      f                     = flips.exists(k) ? flips[k] : '{state: 0, mask: '0};
      f.mask                = f.mask ^ r.word_mask;
      f.state               = ($countones(f.mask) == 0) ? 0 : ($countones(f.mask) == 1) ? 1 : 2;
      flips[k]              = f;
      bw_sim_pkg::flip_id   = bank_of(r.t, r.src);
      bw_sim_pkg::flip_row  = r.row;
      bw_sim_pkg::flip_mask = r.flip_mask;
      bw_sim_pkg::flip_req  = 1'b1;
    endfunction

    // ======================================================================
    // Keys and lookups
    // ======================================================================

    static function automatic rec_t random_key(int t, bit hot);
      rec_t r;
      r.e      = '0;
      r.e.live = 2'b11;
      r.e.vrf  = VRF_W'($urandom_range(3));
      r.e.ipv6 = $urandom_range(1);
      r.e.dst  = r.e.ipv6 ? {$urandom, $urandom, $urandom, $urandom} : {$urandom, 96'h0};
      if (t == FLOW) begin
        r.e.src   = r.e.ipv6 ? {$urandom, $urandom, $urandom, $urandom} : {$urandom, 96'h0};
        r.e.sport = 16'($urandom);
        r.e.dport = 16'($urandom);
        r.e.proto = ($urandom_range(1) == 0) ? 8'd6 : 8'd17;
      end
      r.e.route.valid    = 1'b1;
      r.e.route.is_group = $urandom_range(1);
      r.e.route.id       = 16'($urandom);
      r.h0               = hot ? 16'(hot_h0) : 16'($urandom);
      r.h1               = hot ? 16'(hot_h1) : 16'($urandom);
      return r;
    endfunction

    // a key from the known list, or a near miss of one with the same hashes
    static function automatic rec_t pick_key(int t, output bit valid);
      rec_t r;
      int   pick;
      int   bit_index;
      valid     = 1'b1;
      pick      = $urandom_range(19);
      bit_index = $urandom_range(127);
      if (known[t].size() == 0 || pick < 2) return random_key(t, 1'b0);
      r = known[t][$urandom_range(known[t].size()-1)];
      case (pick)
        2:       r.e.ipv6 = !r.e.ipv6;
        3:       r.e.vrf = r.e.vrf + 8'd1;
        4:       r.e.dst[bit_index] ^= 1'b1;
        5:       if (t == FLOW) r.e.src[bit_index] ^= 1'b1;
        6:       if (t == FLOW) r.e.sport ^= 16'h0001;
        7:       if (t == FLOW) r.e.proto ^= 8'h80;
        8:       valid = 1'b0;
        default: ;
      endcase
      return r;
    endfunction

    static function automatic bw_slot_t header_slot(bit version);
      bw_slot_t s;
      s         = '0;
      s.hdr     = 1'b1;
      s.version = version;
      return s;
    endfunction

    static function automatic void lookup_with(rec_t host, bit host_v, rec_t flow, bit flow_v, bit version, bw_mop_t m);
      req_t r;
      r        = blank();
      r.slot   = header_slot(version);
      r.mop    = m;
      r.lookup = 1'b1;
      r.host   = host;
      r.host_v = host_v;
      r.flow   = flow;
      r.flow_v = flow_v;
      reqs.push_back(r);
    endfunction

    static function automatic void random_lookup(bw_mop_t m);
      rec_t host;
      rec_t flow;
      bit   host_v;
      bit   flow_v;
      host = pick_key(HOST, host_v);
      flow = pick_key(FLOW, flow_v);
      lookup_with(host, host_v, flow, flow_v, $urandom_range(1), m);
    endfunction

    // a bubble or a maintenance slot for other banks
    static function automatic bw_slot_t filler();
      bw_slot_t s;
      s = '0;
      if ($urandom_range(2) == 0) begin
        s.maint = 1'b1;
        s.mask  = {$urandom, $urandom};
        for (int t = 0; t < 2; t++) for (int src = 0; src < 3; src++) s.mask[bank_of(t, src)] = 1'b0;
      end
      return s;
    endfunction

    static function automatic void idle(bw_mop_t m);
      req_t r;
      if (traffic && $urandom_range(1) == 0) begin
        random_lookup(m);
      end else begin
        r      = blank();
        r.slot = filler();
        r.mop  = m;
        reqs.push_back(r);
      end
    endfunction

    // ======================================================================
    // Maintenance
    // ======================================================================

    static function automatic void table_op(bit [1:0] kind, int t, int src, int row, int col, ent_t e);
      bw_mop_t m;
      req_t    r;
      m       = '0;
      m.valid = 1'b1;
      m.kind  = kind;
      m.bank  = bank_of(t, src);
      m.addr  = ADDR_W'((src == STASH_SRC) ? row : row * 4 + col);
      m.data  = to_word(t, e);
      idle(m);
      r                            = blank();
      r.slot                       = filler();
      r.slot.maint                 = 1'b1;
      r.slot.mask[bank_of(t, src)] = 1'b1;
      r.effect                     = 1'b1;
      r.kind                       = kind;
      r.t                          = t;
      r.src                        = src;
      r.row                        = row;
      r.col                        = col;
      r.e                          = e;
      reqs.push_back(r);
    endfunction

    static function automatic void write_plan(int t, int src, int row, int col);
      ent_t e;
      e = (src == STASH_SRC) ? plan_stash[t][row].e : plan_tab[t][src][row][col].e;
      table_op(MOP_WRITE, t, src, row, col, e);
    endfunction

    // ======================================================================
    // Cuckoo placer
    // ======================================================================

    // Places r by random-walk cuckoo moves and then the stash. Returns 0 when
    // the walk ends with a displaced entry and a full stash; that entry is lost.
    static function automatic void insert(int t, rec_t r, output bit placed);
      rec_t cur;
      loc_t touched[$];
      cur    = r;
      placed = 1'b0;
      for (int kick = 0; kick <= MAX_KICKS && !placed; kick++) begin
        for (int c = 0; c < 2 && !placed; c++) begin
          int b;
          b = bucket_of(t, cur, c);
          for (int w = 0; w < EM_WAYS && !placed; w++) begin
            if (plan_tab[t][c][b][w].e.live == 2'b00) begin
              plan_tab[t][c][b][w] = cur;
              touched.push_back('{c, b, w});
              placed = 1'b1;
            end
          end
        end
        if (!placed && kick < MAX_KICKS) begin
          int   c;
          int   b;
          int   w;
          rec_t victim;
          c                    = $urandom_range(1);
          b                    = bucket_of(t, cur, c);
          w                    = $urandom_range(EM_WAYS - 1);
          victim               = plan_tab[t][c][b][w];
          plan_tab[t][c][b][w] = cur;
          touched.push_back('{c, b, w});
          cur = victim;
        end
      end
      if (!placed) kicked_to_stash[t]++;
      for (int s = 0; s < STASH && !placed; s++) begin
        if (plan_stash[t][s].e.live == 2'b00) begin
          plan_stash[t][s] = cur;
          touched.push_back('{STASH_SRC, s, 0});
          placed = 1'b1;
        end
      end
      foreach (touched[i]) write_plan(t, touched[i].src, touched[i].row, touched[i].col);
    endfunction

    static function automatic void add_key(int t, rec_t r);
      bit placed;
      insert(t, r, placed);
      known[t].push_back(r);
    endfunction

    static function automatic bit find(int t, rec_t r, output loc_t where);
      for (int c = 0; c < 2; c++) begin
        int b;
        b = bucket_of(t, r, c);
        for (int w = 0; w < EM_WAYS; w++) begin
          if (plan_tab[t][c][b][w].e.live != 2'b00 && same_key(t, plan_tab[t][c][b][w].e, r.e)) begin
            where = '{c, b, w};
            return 1'b1;
          end
        end
      end
      for (int s = 0; s < STASH; s++) begin
        if (plan_stash[t][s].e.live != 2'b00 && same_key(t, plan_stash[t][s].e, r.e)) begin
          where = '{STASH_SRC, s, 0};
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    static function automatic void plan_set(int t, loc_t l, rec_t r);
      if (l.src == STASH_SRC) plan_stash[t][l.row] = r;
      else plan_tab[t][l.src][l.row][l.col] = r;
    endfunction

    static function automatic bit free_in(int t, int src, int row, output loc_t where);
      if (src == STASH_SRC) begin
        for (int s = 0; s < STASH; s++) begin
          if (plan_stash[t][s].e.live == 2'b00) begin
            where = '{STASH_SRC, s, 0};
            return 1'b1;
          end
        end
        return 1'b0;
      end
      for (int w = 0; w < EM_WAYS; w++) begin
        if (plan_tab[t][src][row][w].e.live == 2'b00) begin
          where = '{src, row, w};
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // ======================================================================
    // Traffic phase updates
    // ======================================================================

    // Move an entry to a free place of its other choice (or the stash) by a
    // copy and a delete, with lookups of the key before, between and after.
    static function automatic void move_key(int t, bit differ);
      rec_t r;
      loc_t from;
      loc_t to;
      bit   ok;
      if (known[t].size() == 0) return;
      r = known[t][$urandom_range(known[t].size()-1)];
      if (!find(t, r, from)) return;
      r = (from.src == STASH_SRC) ? plan_stash[t][from.row] : plan_tab[t][from.src][from.row][from.col];
      if (from.src == 0) ok = free_in(t, 1, bucket_of(t, r, 1), to);
      else ok = 1'b0;
      if (!ok) ok = free_in(t, (from.src == STASH_SRC) ? 0 : STASH_SRC, bucket_of(t, r, 0), to);
      if (!ok) return;
      if (differ) r.e.route.id = r.e.route.id ^ 16'h8000;
      plan_set(t, to, r);
      write_plan(t, to.src, to.row, to.col);
      repeat (4) lookup_key(t, r);
      plan_set(t, from, '{e: '0, h0: 0, h1: 0});
      write_plan(t, from.src, from.row, from.col);
      repeat (2) lookup_key(t, r);
    endfunction

    static function automatic void lookup_key(int t, rec_t r);
      rec_t other;
      bit   other_v;
      other = pick_key(1 - t, other_v);
      if (t == HOST) lookup_with(r, 1'b1, other, other_v, $urandom_range(1), '0);
      else lookup_with(other, other_v, r, 1'b1, $urandom_range(1), '0);
    endfunction

    // change the live bits of a stored entry, as a version update does
    static function automatic void relive_key(int t);
      rec_t r;
      loc_t l;
      if (known[t].size() == 0) return;
      r = known[t][$urandom_range(known[t].size()-1)];
      if (!find(t, r, l)) return;
      r        = (l.src == STASH_SRC) ? plan_stash[t][l.row] : plan_tab[t][l.src][l.row][l.col];
      r.e.live = 2'($urandom_range(3));
      if (r.e.live == 2'b00) r.e.live = 2'b10;
      plan_set(t, l, r);
      write_plan(t, l.src, l.row, l.col);
      repeat (2) lookup_key(t, r);
    endfunction

    static function automatic void delete_key(int t);
      rec_t r;
      loc_t l;
      if (known[t].size() == 0) return;
      r = known[t][$urandom_range(known[t].size()-1)];
      if (!find(t, r, l)) return;
      plan_set(t, l, '{e: '0, h0: 0, h1: 0});
      write_plan(t, l.src, l.row, l.col);
      lookup_key(t, r);
    endfunction

    // ======================================================================
    // Error injection
    // ======================================================================

    // The flip is attached to a bubble, so no header in flight reads the word
    // halfway.
    static function automatic void inject(int t, int src, int row, int col, bit two);
      int   code_w;
      int   base;
      int   p0;
      int   p1;
      req_t r;
      code_w = (t == HOST) ? HOST_CODE_W : FLOW_CODE_W;
      base   = (src == STASH_SRC) ? 0 : col * code_w;
      p0     = $urandom_range(code_w - 1);
      p1     = (p0 + 1 + $urandom_range(code_w - 2)) % code_w;
      // two check-bit flips leave the data intact, so only the flag can drop the word
      if (two && $urandom_range(1)) begin
        int data_w;
        data_w = (t == HOST) ? $bits(bw_em_host_t) : $bits(bw_em_flow_t);
        p0     = data_w + $urandom_range(code_w - data_w - 1);
        p1     = data_w + ((p0 - data_w + 1) % (code_w - data_w));
      end
      // the backdoor mask is narrower than a flow row, so keep the flips below it
      if (base + code_w > FLIP_W) begin
        p0 = p0 % (FLIP_W - base);
        p1 = (p0 + 1) % (FLIP_W - base);
      end
      // The backdoor acts on the array at once, behind the bank's address
      // stages, so writes still in those stages land first.
      repeat (bank_lat(t, src)) reqs.push_back(blank());
      r               = blank();
      r.flip          = 1'b1;
      r.t             = t;
      r.src           = src;
      r.row           = row;
      r.col           = col;
      r.word_mask[p0] = 1'b1;
      if (two) r.word_mask[p1] = 1'b1;
      r.flip_mask = FLIP_W'(r.word_mask) << base;
      reqs.push_back(r);
    endfunction

    static function automatic void test_ecc(int rounds);
      for (int i = 0; i < rounds; i++) begin
        int   t;
        int   src;
        int   row;
        int   col;
        rec_t r;
        loc_t l;
        t = $urandom_range(1);
        if (known[t].size() == 0) continue;
        r = known[t][$urandom_range(known[t].size()-1)];
        if (!find(t, r, l)) continue;
        src = l.src;
        row = l.row;
        col = (src == STASH_SRC || (t == FLOW && l.col == 3)) ? 0 : l.col;
        if ($urandom_range(3) == 0) col = (t == FLOW) ? $urandom_range(2) : $urandom_range(3);
        inject(t, src, row, col, $urandom_range(1));
        repeat (3) lookup_key(t, r);
        repeat (10) random_lookup('0);
        if ($urandom_range(1)) table_op(2'($urandom_range(1, 3)), t, src, row, col, '0);
        if (src == STASH_SRC) table_op(MOP_WRITE, t, src, row, col, plan_stash[t][row].e);
        else table_op(MOP_WRITE, t, src, row, col, plan_tab[t][src][row][col].e);
        lookup_key(t, r);
      end
    endfunction

    // ======================================================================
    // Directed cases
    // ======================================================================

    // IPv4 10.0.0.1 zero-extended and IPv6 ::a00:1 in one VRF, same buckets
    static function automatic void test_family();
      rec_t v4;
      rec_t v6;
      rec_t probe;
      for (int t = 0; t < 2; t++) begin
        v4        = random_key(t, 1'b0);
        v4.e.vrf  = 8'd9;
        v4.e.ipv6 = 1'b0;
        v4.e.dst  = 128'h0a00_0001;
        if (t == FLOW) v4.e.src = 128'h0a00_0002;
        v6            = v4;
        v6.e.ipv6     = 1'b1;
        v6.e.route.id = v4.e.route.id ^ 16'h0f0f;
        add_key(t, v4);
        repeat (2) lookup_key(t, v6);
        repeat (2) lookup_key(t, v4);
        add_key(t, v6);
        repeat (2) lookup_key(t, v6);
        repeat (2) lookup_key(t, v4);
        probe       = v4;
        probe.e.dst = 128'h0a00_0001 << 96;
        lookup_key(t, probe);
      end
    endfunction

    // more keys on one bucket pair than two buckets hold, so the stash fills
    static function automatic void test_stash();
      hot_h0 = $urandom;
      hot_h1 = $urandom;
      for (int t = 0; t < 2; t++) begin
        for (int i = 0; i < 2 * EM_WAYS + STASH + 1; i++) begin
          add_key(t, random_key(t, 1'b1));
          lookup_key(t, known[t][known[t].size()-1]);
        end
      end

      // stash read-back and errors
      for (int t = 0; t < 2; t++) begin
        for (int s = 0; s < STASH; s++) begin
          if (plan_stash[t][s].e.live == 2'b00) continue;
          stash_reads[t]++;
          table_op(MOP_READ, t, STASH_SRC, s, 0, '0);
          inject(t, STASH_SRC, s, 0, 1'b0);
          repeat (2) lookup_key(t, plan_stash[t][s]);
          table_op(MOP_READ, t, STASH_SRC, s, 0, '0);
          table_op(MOP_WRITE, t, STASH_SRC, s, 0, plan_stash[t][s].e);
          lookup_key(t, plan_stash[t][s]);
        end
      end
    endfunction

    // Host lookup with a directed check of the named bank and address
    static function automatic void named_lookup(string name, rec_t host, logic [BANK_W-1:0] bank, int addr);
      req_t r;
      r             = blank();
      r.slot        = header_slot(1'b0);
      r.lookup      = 1'b1;
      r.host        = host;
      r.host_v      = 1'b1;
      r.flow_v      = 1'b0;
      r.check_named = 1'b1;
      r.named       = '{name: name, bank: bank, addr: addr};
      reqs.push_back(r);
    endfunction

    static function automatic void restore(int t, int src, int row, int col);
      if (src == STASH_SRC) table_op(MOP_WRITE, t, src, row, 0, plan_stash[t][row].e);
      else table_op(MOP_WRITE, t, src, row, col, plan_tab[t][src][row][col].e);
    endfunction

    // Expected bank and address follow the rule, uncorrectable first
    static function automatic void test_order();
      rec_t key;
      int   b0;
      int   b1;
      key    = random_key(HOST, 1'b0);
      b0     = 0;
      b1     = HOST_NB - 1;
      key.h0 = 16'(b0);
      key.h1 = 16'(b1);

      // correctable way 0 and uncorrectable way 2 of one bucket
      inject(HOST, 0, b0, 0, 1'b0);
      inject(HOST, 0, b0, 2, 1'b1);
      named_lookup("correctable way 0, uncorrectable way 2", key, BK_EM_H0, b0 * 4 + 2);
      restore(HOST, 0, b0, 0);
      restore(HOST, 0, b0, 2);

      // correctable in the lower bank, uncorrectable in the higher one
      inject(HOST, 0, b0, 0, 1'b0);
      inject(HOST, 1, b1, 1, 1'b1);
      named_lookup("correctable bank H0, uncorrectable bank H1", key, BK_EM_H1, b1 * 4 + 1);
      restore(HOST, 0, b0, 0);
      restore(HOST, 1, b1, 1);

      // correctable stash entry 0, uncorrectable stash entry 1
      inject(HOST, STASH_SRC, 0, 0, 1'b0);
      inject(HOST, STASH_SRC, 1, 0, 1'b1);
      named_lookup("correctable stash entry 0, uncorrectable stash entry 1", key, BK_EM_HSTASH, 1);
      restore(HOST, STASH_SRC, 0, 0);
      restore(HOST, STASH_SRC, 1, 0);
    endfunction

    // ======================================================================
    // Main sequence
    // ======================================================================
  endclass

  // One cycle: check what is visible, then drive the next request.
  initial begin
    wait (driving);
    forever begin
      req_t r;
      @(negedge clk);
      bw_sim_pkg::flip_req = 1'b0;
      cycle++;
      em_bench::check_outputs();
      r       = (reqs.size() != 0) ? reqs.pop_front() : em_bench::blank();
      slot_in = r.slot;
      keys_in = em_bench::pack_keys(r.host, r.host_v, r.flow, r.flow_v);
      mop     = r.mop;
      if (r.lookup) begin
        em_bench::expect_lookup(cycle, r.host, r.host_v, r.flow, r.flow_v, r.slot.version);
        if (r.check_named) begin
          exp_named[cycle+em_bench::bank_lat(
              (r.named.bank == BK_EM_F0 || r.named.bank == BK_EM_F1 || r.named.bank == BK_EM_FSTASH) ?
              FLOW : HOST,
              (r.named.bank == BK_EM_HSTASH || r.named.bank == BK_EM_FSTASH) ? 2 :
              (r.named.bank == BK_EM_H1 || r.named.bank == BK_EM_F1) ? 1 : 0)+2] = r.named;
        end
        lookups++;
      end
      if (r.effect) em_bench::apply_effect(r);
      if (r.flip) em_bench::apply_flip(r);
      #1;
      for (int t = 0; t < 2; t++) begin
        for (int src = 0; src < 3; src++) begin
          logic [BANK_W-1:0] b;
          b = em_bench::bank_of(t, src);
          if (done[b] !== (r.slot.maint && r.slot.mask[b])) em_bench::fail($sformatf("done_o bank %0d", b));
        end
      end
    end
  end

  int unsigned seed;
  int          fill;
  int          rounds;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("fill=%d", fill)) fill = (HOST_NB * 2 * EM_WAYS * 3) / 5;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 3000;
    void'($urandom(seed));
    $display("tb_em: %0d host and %0d flow buckets, fill %0d, seed %0d", HOST_NB, FLOW_NB, fill, seed);
    init            = '0;
    mop             = '0;
    slot_in         = '0;
    keys_in         = '0;
    cycle           = 0;
    errors          = 0;
    lookups         = 0;
    hits            = '{0, 0};
    dbe_seen        = 0;
    named_checks    = 0;
    order_errors    = 0;
    kicked_to_stash = '{0, 0};
    stash_reads     = '{0, 0};
    traffic         = 1'b0;
    foreach (dev_tab[t, c, b, w]) begin
      dev_tab[t][c][b][w]  = '0;
      plan_tab[t][c][b][w] = '{e: '0, h0: 0, h1: 0};
    end
    foreach (dev_stash[t, s]) begin
      dev_stash[t][s]  = '0;
      plan_stash[t][s] = '{e: '0, h0: 0, h1: 0};
    end

    repeat (4) @(negedge clk);
    rst_n       = 1'b1;
    init.active = 1'b1;
    for (int r = 0; r < init_rows(CFG); r++) begin
      init.row = INIT_ROW_W'(r);
      @(negedge clk);
    end
    init    = '0;
    driving = 1'b1;

    // fill with live bits mostly in both versions
    for (int i = 0; i < fill; i++) begin
      for (int t = 0; t < 2; t++) begin
        rec_t r;
        r        = em_bench::random_key(t, 1'b0);
        r.e.live = ($urandom_range(3) == 0) ? 2'($urandom_range(1, 2)) : 2'b11;
        em_bench::add_key(t, r);
      end
    end
    wait (reqs.size() == 0);
    traffic = 1'b1;
    em_bench::test_stash();
    em_bench::test_family();
    em_bench::test_order();
    repeat (500) em_bench::random_lookup('0);
    wait (reqs.size() == 0);

    for (int i = 0; i < rounds; i++) begin
      int pick;
      pick = $urandom_range(19);
      case (pick)
        0: begin
          rec_t r;
          int   t;
          t = $urandom_range(1);
          r = em_bench::random_key(t, 1'b0);
          em_bench::add_key(t, r);
        end
        1:       em_bench::move_key($urandom_range(1), 1'b0);
        2:       em_bench::move_key($urandom_range(1), $urandom_range(3) == 0);
        3:       em_bench::relive_key($urandom_range(1));
        4:       em_bench::delete_key($urandom_range(1));
        5:       em_bench::idle('0);
        default: em_bench::random_lookup('0);
      endcase
      if (reqs.size() > 64) wait (reqs.size() == 0);
    end
    wait (reqs.size() == 0);

    em_bench::test_ecc(60);
    repeat (500) em_bench::random_lookup('0);
    wait (reqs.size() == 0);
    repeat (lat_lpm(CFG) + 4) @(negedge clk);
    #2;

    if (exp_out.size() != 0) em_bench::fail($sformatf("%0d results never checked", exp_out.size()));
    $display("tb_em: %0d lookups, %0d host hits, %0d flow hits, %0d with dbe, %0d errors", lookups, hits[HOST],
             hits[FLOW], dbe_seen, errors);
    $display("tb_em: stash placements tried, host %0d, flow %0d", kicked_to_stash[HOST], kicked_to_stash[FLOW]);
    $display("tb_em: named bank and address, %0d directed checks, %0d failed", named_checks, order_errors);
    if (named_checks != 3) em_bench::fail($sformatf("%0d of 3 directed event checks made", named_checks));
    if (hits[HOST] == 0 || hits[FLOW] == 0 || dbe_seen == 0 || kicked_to_stash[HOST] == 0 || kicked_to_stash[FLOW] == 0 ||
        stash_reads[HOST] == 0 || stash_reads[FLOW] == 0) begin
      em_bench::fail("stimulus too weak");
    end
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
