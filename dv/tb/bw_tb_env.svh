// =============================================================================
// bw_tb_env.svh : drivers, monitor, scoreboard and environment
// =============================================================================

typedef virtual bw_port_if bw_vif_t;
typedef bit [127:0] bw_words_t[$];

// =============================================================================
// Header driver
// =============================================================================

class bw_hdr_driver;
  bw_vif_t      vif;
  bw_rng        rng;
  bw_hdr_item   queue[$];
  int           gap_pct;
  int           accepted;
  longint       first_accept;
  longint       last_accept;
  bw_hdr_item   admitted[$];
  longint       admit_cycle[$];
  bit           paused;

  function new(bw_vif_t vif, bw_rng rng);
    this.vif = vif;
    this.rng = rng;
    paused = 0;
    gap_pct = 0;
    accepted = 0;
    first_accept = -1;
    last_accept = -1;
  endfunction

  task run();
    bw_hdr_item current;
    current = null;
    forever begin
      @(negedge vif.clk);

      // a test driving the stream itself owns it while paused
      if (paused) begin
        current = null;
        continue;
      end
      if (!vif.rst_n) begin
        current = null;
        vif.s_hdr_tvalid = 1'b0;
        continue;
      end
      if (current == null && queue.size() != 0 && !rng.chance(gap_pct)) current = queue.pop_front();
      vif.s_hdr_tvalid = current != null;
      if (current != null) begin
        vif.s_hdr_tdata = current.beat.data;
        vif.s_hdr_tkeep = current.beat.keep;
        vif.s_hdr_tuser = current.beat.user;
        vif.s_hdr_tlast = 1'b1;
      end
      @(posedge vif.clk);
      if (vif.rst_n && vif.s_hdr_tvalid && vif.s_hdr_tready && current != null) begin
        admitted.push_back(current);
        admit_cycle.push_back(vif.cycle);
        if (first_accept < 0) first_accept = longint'(vif.cycle);
        last_accept = longint'(vif.cycle);
        accepted++;
        current = null;
      end
    end
  endtask

  function void flush();
    queue.delete();
  endfunction
endclass

// =============================================================================
// Result monitor
// =============================================================================

class bw_res_monitor;
  bw_vif_t      vif;
  bw_rng        rng;
  int           stall_pct;
  bw_result_t   results[$];
  longint       result_cycle[$];
  longint       valid_since;
  bit           was_waiting;
  bw_result_t   held;
  int           protocol_errors;

  function new(bw_vif_t vif, bw_rng rng);
    this.vif = vif;
    this.rng = rng;
    stall_pct = 0;
    valid_since = -1;
    was_waiting = 1'b0;
    protocol_errors = 0;
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      vif.m_res_tready = vif.rst_n && !rng.chance(stall_pct);
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        valid_since = -1;
        was_waiting = 1'b0;
        continue;
      end
      if (vif.m_res_tvalid) begin
        if (valid_since < 0) valid_since = longint'(vif.cycle);
        if (was_waiting && vif.m_res_tdata != held) begin
          protocol_errors++;
          $display("ERROR: m_res_tdata changed while valid and not ready at cycle %0d", vif.cycle);
        end
        if (vif.m_res_tlast !== 1'b1) begin
          protocol_errors++;
          $display("ERROR: m_res_tlast low with a result at cycle %0d", vif.cycle);
        end
        if (vif.m_res_tready) begin
          results.push_back(bw_result_t'(vif.m_res_tdata));
          result_cycle.push_back(valid_since);
          valid_since = -1;
          was_waiting = 1'b0;
        end else begin
          was_waiting = 1'b1;
          held = bw_result_t'(vif.m_res_tdata);
        end
      end else if (was_waiting) begin
        protocol_errors++;
        was_waiting = 1'b0;
        $display("ERROR: m_res_tvalid dropped before the handshake at cycle %0d", vif.cycle);
      end
    end
  endtask
endclass

// =============================================================================
// AXI4 command master
// =============================================================================

// command header taken by the command port
typedef struct {
  longint cycle;
  int     opcode;
  int     bank;
  int     addr;
} bw_cmd_seen_t;

class bw_axi_master;
  bw_vif_t      vif;
  bw_rng        rng;
  bw_cmd        cmds[$];
  int           max_burst;
  int           gap_pct;
  int           pace;            // cycles between write starts, 0 for none
  int           commits_sent;
  int           words_sent;
  int           writes_sent;
  int           resp_errors;
  bit           busy;
  int           next_id;
  bit           log_on;
  bw_cmd_seen_t seen[$];

  function new(bw_vif_t vif, bw_rng rng);
    this.vif = vif;
    this.rng = rng;
    max_burst = 16;
    gap_pct = 0;
    pace = 0;
    commits_sent = 0;
    words_sent = 0;
    writes_sent = 0;
    resp_errors = 0;
    busy = 0;
    next_id = 0;
    log_on = 0;
  endfunction

  // one write burst, returns bresp
  task write_burst(bit [15:0] addr, bit [127:0] words[$], int opcodes[$], output bit [1:0] resp,
                   input bit [2:0] size = 3'd4, input bit [1:0] burst = 2'd1,
                   input bit [15:0] strb = 16'hFFFF);
    int id;
    id = next_id;
    next_id = (next_id + 1) % 16;
    @(negedge vif.clk);
    vif.s_axi_awid = 4'(id);
    vif.s_axi_awaddr = addr;
    vif.s_axi_awlen = 8'(words.size() - 1);
    vif.s_axi_awsize = size;
    vif.s_axi_awburst = burst;
    vif.s_axi_awvalid = 1'b1;
    do @(posedge vif.clk); while (!vif.s_axi_awready && vif.rst_n);
    if (!vif.rst_n) return;
    @(negedge vif.clk);
    vif.s_axi_awvalid = 1'b0;
    foreach (words[i]) begin
      while (rng.chance(gap_pct)) begin
        vif.s_axi_wvalid = 1'b0;
        @(negedge vif.clk);
      end
      vif.s_axi_wvalid = 1'b1;
      vif.s_axi_wdata = words[i];
      vif.s_axi_wstrb = strb;
      vif.s_axi_wlast = i == words.size() - 1;
      do @(posedge vif.clk); while (!vif.s_axi_wready && vif.rst_n);
      if (!vif.rst_n) return;
      if (opcodes.size() > i && opcodes[i] == OP_COMMIT) commits_sent++;
      if (opcodes.size() > i && opcodes[i] == OP_COMMIT)
        bw_coverage::get().cg_commit.sample(vif.m_res_tvalid, vif.m_res_tready);
      if (opcodes.size() > i && opcodes[i] == OP_WRITE) writes_sent++;
      if (log_on && opcodes.size() > i && opcodes[i] >= 0)
        seen.push_back('{cycle: longint'(vif.cycle), opcode: opcodes[i],
                         bank: int'(words[i][119:113]), addr: int'(words[i][111:92])});
      words_sent++;
      @(negedge vif.clk);
    end
    vif.s_axi_wvalid = 1'b0;
    vif.s_axi_wlast = 1'b0;
    vif.s_axi_bready = 1'b1;
    do @(posedge vif.clk); while (!vif.s_axi_bvalid && vif.rst_n);
    if (!vif.rst_n) return;
    resp = vif.s_axi_bresp;
    bw_coverage::get().cg_response.sample(1'b0, resp);
    if (vif.s_axi_bid != 4'(id)) begin
      resp_errors++;
      $display("ERROR: write response ID %0d, expected %0d", vif.s_axi_bid, id);
    end
    @(negedge vif.clk);
    vif.s_axi_bready = 1'b0;
  endtask

  task read_burst(bit [15:0] addr, int beats, output bit [127:0] words[$], output bit [1:0] resp,
                  input bit [2:0] size = 3'd4, input bit [1:0] burst = 2'd1);
    int id;
    id = next_id;
    next_id = (next_id + 1) % 16;
    words.delete();
    resp = 2'b00;
    @(negedge vif.clk);
    vif.s_axi_arid = 4'(id);
    vif.s_axi_araddr = addr;
    vif.s_axi_arlen = 8'(beats - 1);
    vif.s_axi_arsize = size;
    vif.s_axi_arburst = burst;
    vif.s_axi_arvalid = 1'b1;
    do @(posedge vif.clk); while (!vif.s_axi_arready && vif.rst_n);
    if (!vif.rst_n) return;
    @(negedge vif.clk);
    vif.s_axi_arvalid = 1'b0;
    vif.s_axi_rready = 1'b1;
    for (int i = 0; i < beats; i++) begin
      do @(posedge vif.clk); while (!vif.s_axi_rvalid && vif.rst_n);
      if (!vif.rst_n) return;
      words.push_back(vif.s_axi_rdata);
      if (vif.s_axi_rresp != 2'b00) resp = vif.s_axi_rresp;
      if (vif.s_axi_rid != 4'(id)) begin
        resp_errors++;
        $display("ERROR: read response ID %0d, expected %0d", vif.s_axi_rid, id);
      end
      if (vif.s_axi_rlast != (i == beats - 1)) begin
        resp_errors++;
        $display("ERROR: rlast %0d on beat %0d of %0d", vif.s_axi_rlast, i, beats);
      end
    end
    bw_coverage::get().cg_response.sample(1'b1, resp);
    @(negedge vif.clk);
    vif.s_axi_rready = 1'b0;
  endtask

  task run();
    bit [127:0] words[$];
    int         opcodes[$];
    bit [1:0]   resp;
    longint     last_start;
    bw_cmd      cmd;
    int         limit;
    bit         has_write;
    bit         idle;

    last_start = 0;
    idle = 1;
    forever begin
      @(negedge vif.clk);
      if (!vif.rst_n || cmds.size() == 0) begin
        idle = 1;
        continue;
      end
      busy = 1;
      words.delete();
      opcodes.delete();
      has_write = 0;
      limit = pace != 0 ? 1 : rng.range(1, max_burst);
      while (cmds.size() != 0 && words.size() + cmds[0].words.size() <= limit * 8 &&
             (words.size() == 0 || pace == 0 || !(has_write && cmds[0].opcode == OP_WRITE)) &&
             words.size() < max_burst) begin
        cmd = cmds.pop_front();
        if (cmd.opcode == OP_WRITE) has_write = 1;
        foreach (cmd.words[i]) begin
          words.push_back(cmd.words[i]);
          opcodes.push_back(i == 0 ? cmd.opcode : -1);
        end
      end

      // Paced bursts carry one write each, with the commands around it, and
      // start on a fixed grid so that a late burst does not move later ones.
      if (pace != 0 && has_write) begin
        if (idle) last_start = longint'(vif.cycle);
        while (longint'(vif.cycle) < last_start) @(negedge vif.clk);
        last_start += pace;
      end
      idle = 0;
      write_burst(16'h0000, words, opcodes, resp);
      if (resp != 2'b00) begin
        resp_errors++;
        $display("ERROR: command burst answered %0d", resp);
      end
      busy = cmds.size() != 0;
    end
  endtask

  task wait_idle();
    while (cmds.size() != 0 || busy) @(posedge vif.clk);
  endtask
endclass

// =============================================================================
// AXI4-Lite master
// =============================================================================

class bw_axil_master;
  bw_vif_t vif;

  function new(bw_vif_t vif);
    this.vif = vif;
  endfunction

  task write(bit [11:0] addr, bit [31:0] data, output bit [1:0] resp, input bit [3:0] strb = 4'hF);
    bit aw_done;
    bit w_done;
    @(negedge vif.clk);
    vif.s_axil_awaddr = addr;
    vif.s_axil_awvalid = 1'b1;
    vif.s_axil_wdata = data;
    vif.s_axil_wstrb = strb;
    vif.s_axil_wvalid = 1'b1;
    aw_done = 0;
    w_done = 0;
    while (!(aw_done && w_done)) begin
      @(posedge vif.clk);
      if (vif.s_axil_awready) aw_done = 1;
      if (vif.s_axil_wready) w_done = 1;
      @(negedge vif.clk);
      if (aw_done) vif.s_axil_awvalid = 1'b0;
      if (w_done) vif.s_axil_wvalid = 1'b0;
    end
    vif.s_axil_bready = 1'b1;
    do @(posedge vif.clk); while (!vif.s_axil_bvalid);
    resp = vif.s_axil_bresp;
    @(negedge vif.clk);
    vif.s_axil_bready = 1'b0;
  endtask

  task read(bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp);
    @(negedge vif.clk);
    vif.s_axil_araddr = addr;
    vif.s_axil_arvalid = 1'b1;
    do @(posedge vif.clk); while (!vif.s_axil_arready);
    @(negedge vif.clk);
    vif.s_axil_arvalid = 1'b0;
    vif.s_axil_rready = 1'b1;
    do @(posedge vif.clk); while (!vif.s_axil_rvalid);
    data = vif.s_axil_rdata;
    resp = vif.s_axil_rresp;
    @(negedge vif.clk);
    vif.s_axil_rready = 1'b0;
  endtask
endclass

// =============================================================================
// Scoreboard
// =============================================================================

class bw_admission;
  bw_hdr_item item;
  int         epoch_lo;
  int         epoch_hi;
  longint     cycle;
endclass

class bw_scoreboard;
  // admission to result without backpressure (interface section 4)
  localparam int FLIGHT = t_final(BW_CFG_BUILD) + 2;

  bw_ref_model   model;
  bw_builder     builder;
  bw_tables      versions[int];
  bw_admission   pending[$];
  int            corrupt[longint];   // 1 single-bit, 2 double-bit
  int            checked;
  int            errors;
  int            shown;
  int            show_limit;
  int            last_epoch;
  int            epoch_seen[int];
  longint        lat_min;
  longint        lat_max;
  longint        lat_sum;
  int            lat_count;
  int            exceptions[int];
  int            walk_steps[int];    // reference walk step count
  int            actions[int];
  int            sources[int];
  int            rule_hits;
  bit            verbose;
  bit            keep_results;
  bw_result_t    kept[int];
  bw_hdr_item    kept_item[int];     // header and admission cycle of a kept result
  longint        kept_cycle[int];

  // backdoor flips: bits flipped now, and the state of the word from each cycle on
  int            flip_bits[longint][$];
  longint        flip_at[longint][$];
  int            flip_state[longint][$];
  bit [2:0]      flip_ever[longint];    // states a word has had, bit s for state s
  longint        ecc_sbe_min[BANKS];
  longint        ecc_sbe_max[BANKS];
  longint        ecc_dbe_min[BANKS];
  longint        ecc_dbe_max[BANKS];
  bit            ecc_open[BANKS];       // no upper bound, keys or route unknown
  longint        flip_cycles[$];        // cycles of the recorded flips, ascending
  bw_ecc_view    view_cache[int];       // views by the number of flips up to their cycle
  int            ecc_hits[BANKS];       // headers that read a damaged word, by bank
  int            ecc_either;            // headers in flight while a word on their path changed

  // uncorrectable words that the log must name: admission cycles of the
  // headers that named each word, and of every header with an uncorrectable
  // read with the access stages of those reads
  bit            ecc_watch;
  longint        ecc_named[longint][$];
  longint        ecc_dbe_cycles[$];
  bit [BANKS-1:0] ecc_dbe_stages[$];
  bit            ecc_dbe_read[longint];

  // Writes to words of the current version, by the cycle of their
  // maintenance slot. A header admitted after the slot uses the tables
  // that the write leaves.
  bw_tables      edit_tables[$];
  longint        edit_cycle[$];
  int            edit_epoch[$];

  function new(bw_builder builder);
    this.builder = builder;
    model = new();
    show_limit = 12;
    reset();
  endfunction

  function void reset();
    bw_tables empty;
    empty = new();
    versions.delete();
    versions[0] = empty;
    model.set_key(RSS_KEY);
    pending.delete();
    corrupt.delete();
    last_epoch = 0;
    flip_bits.delete();
    flip_at.delete();
    flip_state.delete();
    flip_ever.delete();
    flip_cycles.delete();
    view_cache.delete();
    edit_tables.delete();
    edit_cycle.delete();
    edit_epoch.delete();
    ecc_clear();
  endfunction

  function void edit(int epoch, longint slot_cycle, bw_tables after);
    edit_tables.push_back(after);
    edit_cycle.push_back(slot_cycle);
    edit_epoch.push_back(epoch);
  endfunction

  // tables of a version as a header admitted in this cycle sees them
  function bw_tables tables_at(int epoch, longint cycle);
    bw_tables t;
    t = versions[epoch];
    foreach (edit_cycle[i]) if (edit_epoch[i] == epoch && edit_cycle[i] < cycle) t = edit_tables[i];
    return t;
  endfunction

  function void ecc_clear();
    for (int b = 0; b < BANKS; b++) begin
      ecc_sbe_min[b] = 0;
      ecc_sbe_max[b] = 0;
      ecc_dbe_min[b] = 0;
      ecc_dbe_max[b] = 0;
      ecc_open[b] = 1'b0;
    end
  endfunction

  function void admit(bw_hdr_item item, int lo, int hi, longint cycle);
    bw_admission a;
    a = new();
    a.item = item;
    a.epoch_lo = lo;
    a.epoch_hi = hi;
    a.cycle = cycle;
    pending.push_back(a);
  endfunction

  function int ecc_bank(bw_expect e, bw_tables t, bit version, bw_profile_t prof);
    int banks[$];
    int rows[$];
    int lpm_banks[$];
    int lpm_rows[$];
    bit dbe[$];
    int best;
    if (corrupt.size() == 0) return -1;
    banks.push_back(BK_PROFILE);
    rows.push_back(int'({version, e.result.port}));
    banks.push_back(BK_VRF);
    rows.push_back(int'({version, prof.vrf}));
    if (!e.exc_applied) begin
      builder.lpm_path(version, e.route_key, lpm_banks, lpm_rows);
      foreach (lpm_banks[i])
        dbe.push_back(corrupt.exists(bw_builder::key(lpm_banks[i], lpm_rows[i])) &&
                      corrupt[bw_builder::key(lpm_banks[i], lpm_rows[i])] == 2);
      for (int i = 0; i < bw_builder::lpm_reads(lpm_banks, dbe); i++) begin
        banks.push_back(lpm_banks[i]);
        rows.push_back(lpm_rows[i]);
      end
    end
    best = -1;
    foreach (banks[i]) begin
      if (corrupt.exists(bw_builder::key(banks[i], rows[i])) &&
          corrupt[bw_builder::key(banks[i], rows[i])] == 2 && (best < 0 || banks[i] < best))
        best = banks[i];
    end
    return best;
  endfunction

  // ---------------------------------------------------------------------------
  // ECC model over the flip history
  // ---------------------------------------------------------------------------

  // State of every damaged word at a cycle; words set in corrupt hold their
  // state. The view only depends on how many recorded flips lie at or before
  // the cycle, so it is kept by that number until the next flip is recorded.
  // Callers only read a view.
  function bw_ecc_view ecc_view(longint cycle);
    bw_ecc_view view;
    int         state;
    int         low;
    int         high;
    int         middle;
    low  = 0;
    high = flip_cycles.size();
    while (low < high) begin
      middle = (low + high) / 2;
      if (flip_cycles[middle] <= cycle) low = middle + 1;
      else high = middle;
    end
    if (corrupt.size() == 0 && view_cache.exists(low)) return view_cache[low];

    view = new();
    foreach (corrupt[k]) view.state[k] = corrupt[k];
    foreach (flip_at[k]) begin
      state = ECC_CLEAN;
      foreach (flip_at[k][i]) if (flip_at[k][i] <= cycle) state = flip_state[k][i];
      if (state != ECC_CLEAN) view.state[k] = state;
      else if (view.state.exists(k)) view.state.delete(k);
    end
    foreach (view.state[k]) view.banks[int'(k >> 32)] = 1'b1;
    if (corrupt.size() == 0) view_cache[low] = view;
    return view;
  endfunction

  function void ecc_record(longint key, int state, longint cycle);
    longint at[$];
    int     states[$];
    int     place;
    if (flip_at.exists(key)) begin
      at = flip_at[key];
      states = flip_state[key];
    end
    at.push_back(cycle);
    states.push_back(state);
    flip_at[key] = at;
    flip_state[key] = states;
    if (!flip_ever.exists(key)) flip_ever[key] = '0;
    flip_ever[key][state] = 1'b1;
    place = flip_cycles.size();
    while (place > 0 && flip_cycles[place - 1] > cycle) place--;
    flip_cycles.insert(place, cycle);
    view_cache.delete();
  endfunction

  // events of one bank access: {sbe at least, sbe at most, dbe}
  static function bit [2:0] ecc_events(bw_ecc_read r, bw_ecc_view view);
    bit has_sbe;
    bit has_dbe;
    bit fuzzy;
    has_sbe = 0;
    has_dbe = 0;
    fuzzy = 0;
    foreach (r.addrs[j]) begin
      case (view.at(r.bank, r.addrs[j]))
        ECC_SBE:          has_sbe = 1;
        ECC_DBE:          has_dbe = 1;
        ECC_SBE_OR_CLEAN: fuzzy = 1;
        default:          ;
      endcase
    end
    // a read with both kinds counts one of each
    return {has_sbe, has_sbe || fuzzy, has_dbe};
  endfunction

  function void ecc_tally(bw_ecc_read list[$], bw_ecc_view view, ref bit [2:0] events[BANKS]);
    bit [2:0] one;
    foreach (events[b]) events[b] = '0;
    foreach (list[i]) begin
      if (list[i].maybe) continue;
      one = ecc_events(list[i], view);
      events[list[i].bank] |= one;
    end
  endfunction

  // events that reads at unknown rows may add: {sbe, dbe}
  static function void ecc_maybe(bw_ecc_read list[$], bw_ecc_view view, ref bit [1:0] events[BANKS]);
    foreach (events[b]) events[b] = '0;
    foreach (list[i]) begin
      if (!list[i].maybe) continue;
      foreach (list[i].addrs[j]) begin
        case (view.at(list[i].bank, list[i].addrs[j]))
          ECC_SBE, ECC_SBE_OR_CLEAN: events[list[i].bank][1] = 1'b1;
          ECC_DBE:                   events[list[i].bank][0] = 1'b1;
          default:                   ;
        endcase
      end
    end
  endfunction

  // The word an access names in the log: the lowest uncorrectable bank, then
  // its lowest uncorrectable address. It is kept only when both views agree
  // that the header read it uncorrectable and every uncorrectable read of the
  // header lies in the banks of one unit, because the order of the units in
  // the log is not part of this check.
  static function int ecc_unit(int bank);
    if (bank <= BK_VRF) return 0;
    if (bank <= BK_LPM_RES || is_lpm_walk_bank(bank) || is_lpm_pfx_bank(bank)) return 1;
    if (bank <= BK_EM_FSTASH) return 2;
    if (bank < BK_ACL_LEAF0 || (bank >= BK_ACL_DESC0 && bank < BK_ACL_DESC0 + ACL_LEVELS)) return 3;
    if (bank < BK_ECMP0) return 4;
    return 5;
  endfunction

  // Banks read in one access of a header share a stage. The reads of one bank
  // by different headers leave it in different cycles.
  static function int ecc_stage(int bank);
    if (bank >= BK_EM_H0 && bank <= BK_EM_FSTASH) return BK_EM_H0;
    if (bank >= BK_ACL_LEAF0 && bank < BK_ECMP0) return BK_ACL_LEAF0;
    return bank;
  endfunction

  function void ecc_note(longint cycle, bw_ecc_read list_early[$], bw_ecc_view early,
                         bw_ecc_read list_late[$], bw_ecc_view late, bit skip_keys,
                         bit skip_ecmp);
    longint dbe_words[longint];
    longint lowest;
    int     unit;
    bit     one_unit;
    bit     in_early;
    bit     in_late;
    bit [BANKS-1:0] stages;
    stages = '0;
    foreach (list_early[i])
      foreach (list_early[i].addrs[j])
        if (early.at(list_early[i].bank, list_early[i].addrs[j]) == ECC_DBE) begin
          if (list_early[i].maybe) stages[ecc_stage(list_early[i].bank)] = 1'b1;
          else dbe_words[bw_builder::key(list_early[i].bank, list_early[i].addrs[j])] = 1;
        end
    foreach (list_late[i])
      foreach (list_late[i].addrs[j])
        if (late.at(list_late[i].bank, list_late[i].addrs[j]) == ECC_DBE) begin
          if (list_late[i].maybe) stages[ecc_stage(list_late[i].bank)] = 1'b1;
          else dbe_words[bw_builder::key(list_late[i].bank, list_late[i].addrs[j])] = 1;
        end
    if (dbe_words.size() == 0) return;
    foreach (dbe_words[k]) stages[ecc_stage(int'(k >> 32))] = 1'b1;
    ecc_dbe_cycles.push_back(cycle);
    ecc_dbe_stages.push_back(stages);
    foreach (dbe_words[k])
      if (early.at(int'(k >> 32), int'(k & 32'hFFFF_FFFF)) == ECC_DBE &&
          late.at(int'(k >> 32), int'(k & 32'hFFFF_FFFF)) == ECC_DBE)
        ecc_dbe_read[k] = 1;
    void'(dbe_words.first(lowest));
    unit = ecc_unit(int'(lowest >> 32));
    one_unit = 1;
    foreach (dbe_words[k]) if (ecc_unit(int'(k >> 32)) != unit) one_unit = 0;
    if (!one_unit || (skip_keys && unit != 0) || (skip_ecmp && unit == 5)) return;
    in_early = 0;
    in_late = 0;
    foreach (list_early[i])
      foreach (list_early[i].addrs[j])
        if (bw_builder::key(list_early[i].bank, list_early[i].addrs[j]) == lowest) in_early = 1;
    foreach (list_late[i])
      foreach (list_late[i].addrs[j])
        if (bw_builder::key(list_late[i].bank, list_late[i].addrs[j]) == lowest) in_late = 1;
    if (!in_early || !in_late || early.at(int'(lowest >> 32), int'(lowest & 32'hFFFF_FFFF)) != ECC_DBE ||
        late.at(int'(lowest >> 32), int'(lowest & 32'hFFFF_FFFF)) != ECC_DBE)
      return;
    ecc_named[lowest].push_back(cycle);
  endfunction

  // Expected result with the words damaged at the header's admission. When a
  // flip landed while the header was in the pipeline, the result of the view
  // before it is returned as the alternative.
  function bw_expect ecc_expect(bw_admission a, int epoch, bw_expect e);
    bw_ecc_view early;
    bw_ecc_view late;
    bw_ecc_read list_late[$];
    bw_ecc_read list_early[$];
    bit         unknown_late;
    bit         unknown_early;
    bit         upstream_late;
    bit         upstream_early;
    bit [2:0]   ev_late[BANKS];
    bit [2:0]   ev_early[BANKS];
    bit [1:0]   maybe_late[BANKS];
    bit [1:0]   maybe_early[BANKS];
    bit         differ;
    bit         damaged[BANKS];
    bw_expect   alt;
    int         bank;

    // The last bank reads of a header come late in its flight (past 80
    // cycles at BW_CFG_MAX), so the late view is taken at its result cycle.
    early = ecc_view(a.cycle - 3);
    late = ecc_view(a.cycle + FLIGHT);
    differ = 0;
    if (early != late) begin
      differ = early.state.size() != late.state.size();
      foreach (late.state[k]) if (!early.state.exists(k) || early.state[k] != late.state[k]) differ = 1;
    end

    bw_ecc_paths::reads(builder, epoch[0], tables_at(epoch, a.cycle), e, late, list_late, unknown_late,
                        upstream_late);
    ecc_tally(list_late, late, ev_late);
    ecc_maybe(list_late, late, maybe_late);
    if (differ) begin
      bw_ecc_paths::reads(builder, epoch[0], tables_at(epoch, a.cycle), e, early, list_early, unknown_early,
                          upstream_early);
      ecc_tally(list_early, early, ev_early);
      ecc_maybe(list_early, early, maybe_early);
      if (ev_early != ev_late) ecc_either++;
    end else begin
      unknown_early = unknown_late;
      upstream_early = upstream_late;
      ev_early = ev_late;
      maybe_early = maybe_late;
    end

    if (ecc_watch) begin
      if (!differ) list_early = list_late;
      ecc_note(a.cycle, list_early, differ ? early : late, list_late, late,
               unknown_late || unknown_early, upstream_late || upstream_early);
    end

    // counts, bounded when the two views differ
    foreach (damaged[b]) damaged[b] = late.banks[b] || early.banks[b];
    for (int b = 0; b < BANKS; b++) begin
      ecc_sbe_min[b] += (ev_late[b][2] && ev_early[b][2]) ? 1 : 0;
      ecc_sbe_max[b] += (ev_late[b][1] || ev_early[b][1] || maybe_late[b][1] || maybe_early[b][1]) ? 1 : 0;
      ecc_dbe_min[b] += (ev_late[b][0] && ev_early[b][0]) ? 1 : 0;
      ecc_dbe_max[b] += (ev_late[b][0] || ev_early[b][0] || maybe_late[b][0] || maybe_early[b][0]) ? 1 : 0;
      if (ev_late[b] != 0) ecc_hits[b]++;
      if (damaged[b] && b != BK_PROFILE && (unknown_late || unknown_early)) ecc_open[b] = 1;
      if (damaged[b] && b >= BK_ECMP0 && (upstream_late || upstream_early)) ecc_open[b] = 1;
    end

    alt = null;
    if (differ) begin
      alt = model.predict(a.item, tables_at(epoch, a.cycle));
      bank = bw_ecc_paths::dbe_bank(list_early, early);
      if (bank >= 0) bw_ref_model::apply_ecc(alt, bank);
    end
    bank = bw_ecc_paths::dbe_bank(list_late, late);
    if (bank >= 0) bw_ref_model::apply_ecc(e, bank);
    return alt;
  endfunction

  function void check(bw_result_t got, longint result_cycle);
    bw_admission a;
    bw_expect    e;
    int          epoch;
    int          bank;
    bw_result_t  diff;
    longint      latency;
    bw_expect    alt;
    bw_tables    seen;

    if (pending.size() == 0) begin
      errors++;
      $display("ERROR: result with no admitted header: %h", got);
      return;
    end
    a = pending.pop_front();
    checked++;
    epoch = int'(got.epoch);
    latency = result_cycle - a.cycle;
    if (lat_count == 0 || latency < lat_min) lat_min = latency;
    if (lat_count == 0 || latency > lat_max) lat_max = latency;
    lat_sum += latency;
    lat_count++;

    if (epoch < a.epoch_lo || epoch > a.epoch_hi || epoch < last_epoch || !versions.exists(epoch)) begin
      errors++;
      if (shown++ < show_limit)
        $display("ERROR: header %0d result epoch %0d outside [%0d, %0d] (last %0d)", a.item.serial,
                 epoch, a.epoch_lo, a.epoch_hi, last_epoch);
      epoch = a.epoch_hi < last_epoch ? last_epoch : a.epoch_hi;
      if (!versions.exists(epoch)) return;
    end
    last_epoch = epoch;
    epoch_seen[epoch] = 1;

    seen = tables_at(epoch, a.cycle);
    e = model.predict(a.item, seen);
    alt = null;
    if (flip_at.size() != 0) begin
      alt = ecc_expect(a, epoch, e);
    end else begin
      bank = ecc_bank(e, seen, epoch[0], seen.profile[a.item.parse.port]);
      if (bank >= 0) bw_ref_model::apply_ecc(e, bank);
    end

    if (keep_results) begin
      kept[a.item.serial] = got;
      kept_item[a.item.serial] = a.item;
      kept_cycle[a.item.serial] = a.cycle;
    end
    diff = (got ^ e.result) & e.care;
    if (diff != 0 && alt != null && ((got ^ alt.result) & alt.care) == 0) begin
      e = alt;
      diff = '0;
    end
    exceptions[int'(e.result.exc)]++;
    walk_steps[int'(a.item.parse.steps)]++;
    actions[int'(e.result.action)]++;
    sources[int'(e.result.route_src)]++;
    if (e.result.rule_v) rule_hits++;
    if (diff == 0) bw_coverage::get().result(e, seen.profile[a.item.parse.port]);
    if (diff != 0) begin
      errors++;
      if (shown++ < show_limit) begin
        $display("ERROR: header %0d (admitted cycle %0d, epoch %0d) mismatch", a.item.serial,
                 a.cycle, epoch);
        $display("  stimulus : %s", a.item.spec.describe());
        $display("  model    : %s", e.why);
        show_result("  expected", e.result);
        show_result("  observed", got);
        $display("  differing fields: %s", field_names(diff));
      end
    end else if (verbose) begin
      show_result($sformatf("ok %0d", a.item.serial), got);
    end
  endfunction

  static function string field_names(bw_result_t d);
    string text;
    text = "";
    if (d.port != 0) text = {text, "port "};
    if (d.action != 0) text = {text, "action "};
    if (d.qos != 0) text = {text, "qos "};
    if (d.nh != 0) text = {text, "nh "};
    if (d.nh_v != 0) text = {text, "nh_v "};
    if (d.member != 0) text = {text, "member "};
    if (d.group != 0) text = {text, "group "};
    if (d.ecmp_v != 0) text = {text, "ecmp_v "};
    if (d.route_src != 0) text = {text, "route_src "};
    if (d.rule != 0) text = {text, "rule "};
    if (d.rule_v != 0) text = {text, "rule_v "};
    if (d.ecc_bank != 0) text = {text, "ecc_bank "};
    if (d.exc_inner != 0) text = {text, "exc_inner "};
    if (d.exc != 0) text = {text, "exc "};
    if (d.hash != 0) text = {text, "hash "};
    if (d.rsvd != 0) text = {text, "rsvd "};
    return text;
  endfunction

  static function void show_result(string label, bw_result_t r);
    $display("%s: port %0d action %0d qos %0d nh_v %0d nh %0d ecmp_v %0d group %0d member %0d src %0d rule_v %0d rule %0d exc %0d inner %0d ecc_bank %0d hash %h epoch %0d",
             label, r.port, r.action, r.qos, r.nh_v, r.nh, r.ecmp_v, r.group, r.member,
             r.route_src, r.rule_v, r.rule, r.exc, r.exc_inner, r.ecc_bank, r.hash, r.epoch);
  endfunction

  function void summary();
    string steps_text;
    $display("scoreboard: %0d results checked, %0d errors, %0d still pending", checked, errors,
             pending.size());
    if (lat_count != 0)
      $display("scoreboard: latency min %0d max %0d mean %0.1f cycles", lat_min, lat_max,
               real'(lat_sum) / lat_count);
    $display("scoreboard: exceptions %p", exceptions);
    steps_text = "";
    foreach (walk_steps[steps]) steps_text = {steps_text, $sformatf(" %0d:%0d", steps, walk_steps[steps])};
    $display("scoreboard: headers by parser steps%s", steps_text);
    $display("scoreboard: actions %p route sources %p rule hits %0d", actions, sources, rule_hits);
  endfunction
endclass

// =============================================================================
// Environment
// =============================================================================

class bw_env;
  bw_vif_t        vif;
  bw_rng          rng;
  bw_hdr_gen      gen;
  bw_hdr_driver   hdr;
  bw_res_monitor  mon;
  bw_axi_master   axi;
  bw_axil_master  axil;
  bw_builder      builder;
  bw_scoreboard   sb;
  int             commits_known;
  int             serial;
  int             stall_limit;
  longint         last_progress;
  int             drain_waits[$];
  int             readback_errors;
  bit [127:0]     rb_heads[longint];
  bw_words_t      rb_data[longint];
  bit             watch_enable;
  longint         commit_started;

  // ECC error registers as last read, and per kind statistics
  int             count_sbe[BANKS];
  int             count_dbe[BANKS];
  longint         log_seen[$];
  bit             log_seen_dbe[$];
  longint         log_recent[$];
  int             flips_single[ECC_KINDS];
  int             flips_double[ECC_KINDS];
  int             log_checked[ECC_KINDS];
  int             counts_checked[ECC_KINDS];
  int             log_mixed;
  bit             flip_trace;

  function new(bw_vif_t vif, bit [63:0] seed);
    this.vif = vif;
    rng = new(seed);
    gen = new(rng);
    hdr = new(vif, rng);
    mon = new(vif, rng);
    axi = new(vif, rng);
    axil = new(vif);
    builder = new(rng);
    sb = new(builder);
    commits_known = 0;
    serial = 0;
    stall_limit = 20000;
    readback_errors = 0;
    watch_enable = 1;
  endfunction

  task start();
    check_layouts();
    fork
      hdr.run();
      mon.run();
      axi.run();
      link();
    join_none
  endtask

  // ---------------------------------------------------------------------------
  // Result and command word layouts
  // ---------------------------------------------------------------------------

  // The testbench reads results and writes commands through the package
  // structs, so their field positions are checked once against the tables of
  // the interface specification (section 5) and the update section (4.1).
  function void check_span(string name, bit [127:0] got, int hi, int lo);
    bit [127:0] want;
    want = '0;
    for (int b = lo; b <= hi; b++) want[b] = 1'b1;
    if (got != want) begin
      readback_errors++;
      $display("ERROR: %s occupies bits %h, expected %0d:%0d", name, got, hi, lo);
    end
  endfunction

  function void check_layouts();
    // result
    check_span("result port", bw_result_t'{port: '1, default: '0}, 5, 0);
    check_span("result action", bw_result_t'{action: '1, default: '0}, 8, 6);
    check_span("result qos", bw_result_t'{qos: '1, default: '0}, 11, 9);
    check_span("result nh", bw_result_t'{nh: '1, default: '0}, 27, 12);
    check_span("result nh_v", bw_result_t'{nh_v: '1, default: '0}, 28, 28);
    check_span("result member", bw_result_t'{member: '1, default: '0}, 33, 29);
    check_span("result group", bw_result_t'{group: '1, default: '0}, 43, 34);
    check_span("result ecmp_v", bw_result_t'{ecmp_v: '1, default: '0}, 44, 44);
    check_span("result route_src", bw_result_t'{route_src: '1, default: '0}, 47, 45);
    check_span("result rule", bw_result_t'{rule: '1, default: '0}, 59, 48);
    check_span("result rule_v", bw_result_t'{rule_v: '1, default: '0}, 60, 60);
    check_span("result ecc_bank", bw_result_t'{ecc_bank: '1, default: '0}, 67, 61);
    check_span("result exc_inner", bw_result_t'{exc_inner: '1, default: '0}, 68, 68);
    check_span("result exc", bw_result_t'{exc: '1, default: '0}, 73, 69);
    check_span("result hash", bw_result_t'{hash: '1, default: '0}, 105, 74);
    check_span("result epoch", bw_result_t'{epoch: '1, default: '0}, 121, 106);
    check_span("result rsvd", bw_result_t'{rsvd: '1, default: '0}, 127, 122);

    // command header word
    check_span("command opcode", bw_cmd_hdr_t'{opcode: '1, default: '0}, 127, 120);
    check_span("command bank", bw_cmd_hdr_t'{bank: '1, default: '0}, 119, 113);
    check_span("command addr", bw_cmd_hdr_t'{addr: '1, default: '0}, 111, 92);
    check_span("command len", bw_cmd_hdr_t'{len: '1, default: '0}, 91, 88);
    check_span("command bank2", bw_cmd_hdr_t'{bank2: '1, default: '0}, 87, 81);
    check_span("command addr2", bw_cmd_hdr_t'{addr2: '1, default: '0}, 79, 60);
    check_span("command tag", bw_cmd_hdr_t'{tag: '1, default: '0}, 31, 0);
  endfunction

  // move admissions and results between the drivers and the scoreboard
  task link();
    forever begin
      @(posedge vif.clk);
      #1;
      while (hdr.admitted.size() != 0) begin
        sb.admit(hdr.admitted.pop_front(), commits_known, axi.commits_sent, hdr.admit_cycle.pop_front());
      end
      while (mon.results.size() != 0) begin
        sb.check(mon.results.pop_front(), mon.result_cycle.pop_front());
        last_progress = longint'(vif.cycle);
      end
      // A result held back by a low m_res_tready is the testbench's stall, not
      // a hang of the block, and a load under full backpressure can be long.
      if (sb.pending.size() == 0 || (vif.m_res_tvalid && !vif.m_res_tready))
        last_progress = longint'(vif.cycle);
      if (watch_enable && longint'(vif.cycle) - last_progress > stall_limit)
        $fatal(1, "watchdog: no result for %0d cycles with %0d headers outstanding", stall_limit,
               sb.pending.size());
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reset and initialization
  // ---------------------------------------------------------------------------

  task drive_idle();
    vif.s_hdr_tvalid = 0;
    vif.s_hdr_tdata = '0;
    vif.s_hdr_tkeep = '0;
    vif.s_hdr_tlast = 0;
    vif.s_hdr_tuser = '0;
    vif.m_res_tready = 0;
    vif.s_axi_awid = '0;
    vif.s_axi_awaddr = '0;
    vif.s_axi_awlen = '0;
    vif.s_axi_awsize = '0;
    vif.s_axi_awburst = '0;
    vif.s_axi_awvalid = 0;
    vif.s_axi_wdata = '0;
    vif.s_axi_wstrb = '0;
    vif.s_axi_wlast = 0;
    vif.s_axi_wvalid = 0;
    vif.s_axi_bready = 0;
    vif.s_axi_arid = '0;
    vif.s_axi_araddr = '0;
    vif.s_axi_arlen = '0;
    vif.s_axi_arsize = '0;
    vif.s_axi_arburst = '0;
    vif.s_axi_arvalid = 0;
    vif.s_axi_rready = 0;
    vif.s_axil_awaddr = '0;
    vif.s_axil_awvalid = 0;
    vif.s_axil_wdata = '0;
    vif.s_axil_wstrb = '0;
    vif.s_axil_wvalid = 0;
    vif.s_axil_bready = 0;
    vif.s_axil_araddr = '0;
    vif.s_axil_arvalid = 0;
    vif.s_axil_rready = 0;
  endtask

  // clear the model state that a reset clears in the block
  function void forget();
    hdr.flush();
    axi.cmds.delete();
    builder.reset();
    sb.reset();
    rb_heads.delete();
    rb_data.delete();
    commits_known = 0;
    axi.commits_sent = 0;
  endfunction

  task wait_ready(int limit = 4000);
    int count;
    count = 0;
    while (!vif.s_hdr_tready) begin
      @(posedge vif.clk);
      count++;
      if (count > limit) $fatal(1, "s_hdr_tready not high %0d cycles after reset", limit);
    end
  endtask

  task wait_cycles(int count);
    repeat (count) @(posedge vif.clk);
  endtask

  // ---------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------

  task send_commands();
    while (builder.out.size() != 0) axi.cmds.push_back(builder.out.pop_front());
  endtask

  // one whole record from the read-back window
  task read_record(output bit [127:0] head, output bit [127:0] data[$], output bit ok);
    bit [127:0] words[$];
    bit [1:0]   resp;
    int         tries;
    int         length;
    ok = 0;
    data.delete();
    for (tries = 0; tries < 4000; tries++) begin
      axi.read_burst(16'h1000, 1, words, resp);
      if (resp != 2'b00) begin
        readback_errors++;
        $display("ERROR: read-back window answered %0d", resp);
      end
      if (words[0][127]) break;
      wait_cycles(8);
    end
    if (tries == 4000) return;
    head = words[0];
    length = int'(head[91:88]);

    // the data words may still be on their way into the queue
    for (tries = 0; tries < 50; tries++) begin
      bit [31:0] status;
      bit [1:0]  status_resp;
      axil.read(12'h024, status, status_resp);
      if (int'(status[23:16]) >= length) break;
    end
    for (int i = 0; i < length; i++) begin
      axi.read_burst(16'h1000, 1, words, resp);
      data.push_back(words[0]);
    end
    ok = 1;
  endtask

  // Records come back in command order, so a record that another caller is
  // waiting for (the drain probe, for example) is kept until it is asked for.
  task read_back(int bank, int addr, output bit [127:0] head, output bit [127:0] data[$],
                 output bit ok);
    longint     wanted;
    longint     found;
    bit [127:0] words[$];
    wanted = bw_builder::key(bank, addr);
    ok = 0;
    data.delete();
    while (!rb_heads.exists(wanted)) begin
      read_record(head, words, ok);
      if (!ok) return;
      found = bw_builder::key(int'(head[119:113]), int'(head[111:92]));
      if (rb_heads.exists(found)) begin
        readback_errors++;
        $display("ERROR: second read-back record for bank %0d row %0d before the first was used",
                 int'(head[119:113]), int'(head[111:92]));
      end
      rb_heads[found] = head;
      rb_data[found] = words;
    end
    head = rb_heads[wanted];
    data = rb_data[wanted];
    rb_heads.delete(wanted);
    rb_data.delete(wanted);
    if (data.size() != bank_beats(BANK_W'(bank))) begin
      readback_errors++;
      $display("ERROR: read-back of bank %0d row %0d has %0d data words, expected %0d", bank,
               addr, data.size(), bank_beats(BANK_W'(bank)));
    end
    ok = 1;
  endtask

  // build, commit and wait for the previous version to drain
  task load(bw_tables next, bit quiet = 0);
    int epoch;
    commit_start(next, epoch, quiet);
    commit_finish(epoch);
  endtask

  task commit_start(bw_tables next, output int epoch, input bit quiet = 0);
    epoch = builder.build(next);
    sb.versions[epoch] = next;
    if (!quiet)
      $display("load: epoch %0d, %0d table writes, %0d build errors", epoch, builder.writes,
               builder.build_fail);
    if (builder.build_fail != 0) $fatal(1, "table builder failed on epoch %0d", epoch);
    builder.drain_probe();
    send_commands();
    commit_started = longint'(vif.cycle);
  endtask

  task commit_finish(int epoch);
    bit [127:0] head;
    bit [127:0] data[$];
    bit         ok;
    axi.wait_idle();
    read_back(BK_PROFILE, builder.probe_addr, head, data, ok);
    if (!ok) $fatal(1, "drain probe of epoch %0d never returned", epoch);
    wait_drained(epoch);
    drain_waits.push_back(int'(longint'(vif.cycle) - commit_started));
    commits_known = epoch;
    builder.reclaim(epoch - 1);
  endtask

  // DRAIN_COUNT counts one drain per commit since reset
  task wait_drained(int epoch);
    bit [31:0] count;
    bit [1:0]  resp;
    for (int polls = 0; polls < 20000; polls++) begin
      axil.read(12'h034, count, resp);
      if (int'(count) >= epoch) return;
      wait_cycles(8);
    end
    $fatal(1, "drain of the version before epoch %0d never reported", epoch);
  endtask

  // table word of a read-back record, the bits above the bank width cleared
  static function bit [WORD_W-1:0] record_word(int bank, bit [127:0] data[$]);
    bit [WORD_W-1:0] word;
    word = '0;
    foreach (data[k]) word[128*k+:128] = data[k];
    for (int b = bank_width(BANK_W'(bank)); b < WORD_W; b++) word[b] = 1'b0;
    return word;
  endfunction

  // OP_READ of each row, compared with what the builder wrote
  task check_rows(int banks[$], int rows[$]);
    foreach (banks[i]) begin
      builder.read(banks[i], rows[i]);
      send_commands();
      check_record(banks[i], rows[i]);
    end
  endtask

  // the record of a READ already sent, compared with what the builder wrote
  task check_record(int bank, int row);
    bit [127:0]      head;
    bit [127:0]      data[$];
    bit              ok;
    bit [WORD_W-1:0] want;
    bit [WORD_W-1:0] got;
    read_back(bank, row, head, data, ok);
    if (!ok) begin
      readback_errors++;
      $display("ERROR: no read-back for bank %0d row %0d", bank, row);
      return;
    end
    want = builder.stored(bank, row);
    got = record_word(bank, data);
    if (got != want) begin
      readback_errors++;
      $display("ERROR: read-back bank %0d row %0d\n  expected %h\n  observed %h", bank, row, want,
               got);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------

  function void offer(bw_hdr_spec spec);
    offer_item(gen.make(spec));
  endfunction

  function void offer_item(bw_hdr_item item);
    item.serial = serial++;
    hdr.queue.push_back(item);
  endfunction

  // the same header again, under a serial of its own
  function void offer_copy(bw_hdr_item item);
    bw_hdr_item again;
    again = new();
    again.spec = item.spec;
    again.beat = item.beat;
    again.parse = item.parse;
    again.present = item.present;
    offer_item(again);
  endfunction

  task drain_results(int limit = 200000);
    int count;
    count = 0;
    while (hdr.queue.size() != 0 || sb.pending.size() != 0) begin
      @(posedge vif.clk);
      count++;
      if (count > limit) $fatal(1, "results still pending after %0d cycles", limit);
    end
    wait_cycles(4);
  endtask

  // ---------------------------------------------------------------------------
  // SRAM backdoor
  // ---------------------------------------------------------------------------

  task flip(int bank, int row, int bits);
    int positions[$];
    for (int b = 0; b < bits; b++) positions.push_back(b);
    flip_word(bank, row, positions);
  endtask

  // An EM choice row is a bucket, with way w at w times the coded entry width.
  static function void backdoor_place(int bank, int addr, output int row, output int base);
    row = addr;
    base = 0;
    if (bank >= BK_EM_H0 && bank <= BK_EM_F1) begin
      row = addr / EM_WAYS;
      base = (addr % EM_WAYS) * code_width(bank);
    end
  endfunction

  static function int code_width(int bank);
    return secded_w(bank_width(BANK_W'(bank)));
  endfunction

  static function int bank_kind(int bank);
    if (bank == BK_LPM_L0P) return ECC_KIND_LPM_L0P;
    if (is_lpm_pfx_bank(bank)) return ECC_KIND_LPM_PFX;
    if (bank <= BK_LPM_L0) return bank;
    if (is_lpm_walk_bank(bank)) return ECC_KIND_LPM_NODE;
    if (bank == BK_LPM_RES) return ECC_KIND_LPM_RES;
    if (bank == BK_EM_H0 || bank == BK_EM_H1) return ECC_KIND_EM_HOST;
    if (bank == BK_EM_F0 || bank == BK_EM_F1) return ECC_KIND_EM_FLOW;
    if (bank == BK_EM_HSTASH) return ECC_KIND_HSTASH;
    if (bank == BK_EM_FSTASH) return ECC_KIND_FSTASH;
    if (bank == BK_ACL_ROOT) return ECC_KIND_ACL_ROOT;
    if (bank >= BK_ACL_DESC0 && bank < BK_ACL_DESC0 + ACL_LEVELS) return ECC_KIND_ACL_DESC;
    if (bank < BK_ACL_HASH0) return ECC_KIND_ACL_NODE;
    if (bank < BK_ACL_LEAF0) return ECC_KIND_ACL_HASH;
    if (bank < BK_ECMP0) return ECC_KIND_ACL_LEAF;
    return ECC_KIND_ECMP;
  endfunction

  // Toggle codeword bits of the word at a bank address. The flip lands on the
  // next rising edge, and the scoreboard takes the word as changed from the
  // admission cycle of that edge on.
  task flip_word(int bank, int addr, int positions[$]);
    longint key;
    int     row;
    int     base;
    int     found[$];
    int     count;
    int     prior;
    int     bits[$];
    longint cycle;

    backdoor_place(bank, addr, row, base);
    @(negedge vif.clk);
    bw_sim_pkg::flip_id = bank;
    bw_sim_pkg::flip_row = row;
    bw_sim_pkg::flip_mask = '0;
    foreach (positions[i]) bw_sim_pkg::flip_mask[base+positions[i]] = 1'b1;
    bw_sim_pkg::flip_req = 1'b1;
    @(posedge vif.clk);
    cycle = longint'(vif.cycle);
    @(negedge vif.clk);
    bw_sim_pkg::flip_req = 1'b0;

    key = bw_builder::key(bank, addr);
    bits.delete();
    if (sb.flip_bits.exists(key)) bits = sb.flip_bits[key];
    prior = bits.size();
    foreach (positions[i]) begin
      found = bits.find_first_index(x) with (x == positions[i]);
      if (found.size() != 0) bits.delete(found[0]);
      else bits.push_back(positions[i]);
    end
    sb.flip_bits[key] = bits;
    count = bits.size();
    if (count > 2) $fatal(1, "flip: %0d bits of bank %0d address %0d flipped", count, bank, addr);
    sb.ecc_record(key, count, cycle);
    if (flip_trace)
      $display("flip: cycle %0d bank %0d address %0d bits %p, now %0d bits flipped", cycle, bank,
               addr, positions, count);
    if (count == 1 && prior == 0) flips_single[bank_kind(bank)]++;
    if (count == 2) flips_double[bank_kind(bank)]++;
  endtask

  // restore every flipped word
  task unflip_all();
    int     positions[$];
    longint keys[$];
    foreach (sb.flip_bits[k]) if (sb.flip_bits[k].size() != 0) keys.push_back(k);
    foreach (keys[i]) begin
      positions = sb.flip_bits[keys[i]];
      flip_word(int'(keys[i] >> 32), int'(keys[i] & 32'hFFFF_FFFF), positions);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Error registers
  // ---------------------------------------------------------------------------

  task reg_write(bit [11:0] addr, bit [31:0] data);
    bit [1:0] resp;
    axil.write(addr, data, resp);
    if (resp != 2'b00) begin
      readback_errors++;
      $display("ERROR: register write %h answered %0d", addr, resp);
    end
  endtask

  task reg_read(bit [11:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    axil.read(addr, data, resp);
    if (resp != 2'b00) begin
      readback_errors++;
      $display("ERROR: register read %h answered %0d", addr, resp);
    end
  endtask

  // ECC_COUNT of one bank
  task ecc_count(int bank, output int sbe, output int dbe);
    bit [31:0] data;
    reg_write(12'h20C, 32'(bank));
    reg_read(12'h210, data);
    sbe = int'(data[15:0]);
    dbe = int'(data[31:16]);
  endtask

  task ecc_read_counts(output int sbe[BANKS], output int dbe[BANKS]);
    foreach (sbe[b]) begin
      sbe[b] = 0;
      dbe[b] = 0;
    end
    for (int b = 0; b < NUM_BANKS; b++) ecc_count(b, sbe[b], dbe[b]);
  endtask

  // Counts of every bank since the last call against the scoreboard bounds
  task ecc_check_counts(string label);
    int sbe[BANKS];
    int dbe[BANKS];
    int delta_sbe;
    int delta_dbe;
    int bad;
    ecc_read_counts(sbe, dbe);
    bad = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      delta_sbe = sbe[b] - count_sbe[b];
      delta_dbe = dbe[b] - count_dbe[b];
      if (delta_sbe < sb.ecc_sbe_min[b] || delta_dbe < sb.ecc_dbe_min[b] ||
          (!sb.ecc_open[b] && (delta_sbe > sb.ecc_sbe_max[b] || delta_dbe > sb.ecc_dbe_max[b])) ||
          (bank_rows(b) == 0 && (sbe[b] != 0 || dbe[b] != 0))) begin
        bad++;
        readback_errors++;
        if (bad <= 8)
          $display("ERROR: %s: bank %0d counted sbe %0d dbe %0d, expected sbe %0d to %0d dbe %0d to %0d%s",
                   label, b, delta_sbe, delta_dbe, sb.ecc_sbe_min[b], sb.ecc_sbe_max[b],
                   sb.ecc_dbe_min[b], sb.ecc_dbe_max[b], sb.ecc_open[b] ? " or more" : "");
      end
      if (sb.ecc_sbe_max[b] != 0 || sb.ecc_dbe_max[b] != 0) counts_checked[bank_kind(b)]++;
      count_sbe[b] = sbe[b];
      count_dbe[b] = dbe[b];
    end
    sb.ecc_clear();
  endtask

  // the remembered pair of a log entry, {kind, bank, address}
  static function longint log_pair(bit dbe, longint key);
    return key | (longint'(dbe) << 48);
  endfunction

  // Pop the whole log. Every entry must name a word that had the entry's kind
  // of error, and no entry may repeat one of the eight pairs logged before it.
  task ecc_drain_log(string label, output int entries, output bit overflow, input bit quiet = 1);
    bit [31:0] head;
    bit [31:0] status;
    entries = 0;
    reg_read(12'h204, status);
    overflow = status[8];

    // Only a pop lowers the level, and a pop clears the flag.
    if (status[8] && status[7:0] != 8'd16) begin
      readback_errors++;
      $display("ERROR: %s: log overflow flagged at level %0d", label, status[7:0]);
    end
    for (int i = 0; i < 40; i++) begin
      ecc_pop_log(label, head);
      if (!head[0]) break;
      entries++;
    end
    reg_read(12'h204, status);
    if (quiet && (status[7:0] != 0 || status[8])) begin
      readback_errors++;
      $display("ERROR: %s: log status %h after draining the log", label, status);
    end
  endtask

  // read, check and pop the oldest log entry
  task ecc_pop_log(string label, output bit [31:0] head);
    longint    key;
    int        found[$];
    bit        mixed;
    reg_read(12'h200, head);
    if (head[0]) begin
      key = bw_builder::key(int'(head[8:2]), int'(head[28:9]));
      log_seen.push_back(key);
      log_seen_dbe.push_back(head[1]);
      // An uncorrectable entry must name an uncorrectable word. One at a
      // correctable word of a bank with an uncorrectable word gets its own
      // message, because it points at the wrong entry of a mixed access.
      mixed = 0;
      if (head[1] && sb.flip_ever.exists(key) && !sb.flip_ever[key][ECC_DBE] &&
          (sb.flip_ever[key][ECC_SBE] || sb.flip_ever[key][ECC_SBE_OR_CLEAN])) begin
        foreach (sb.flip_ever[k])
          if (int'(k >> 32) == int'(head[8:2]) && sb.flip_ever[k][ECC_DBE]) mixed = 1;
      end
      if (mixed) begin
        log_mixed++;
        readback_errors++;
        $display("ERROR: %s: log entry dbe 1 bank %0d address %0d names a correctable word of a bank with an uncorrectable one",
                 label, head[8:2], head[28:9]);
      end else if (!(sb.flip_ever.exists(key) &&
            (head[1] ? sb.flip_ever[key][ECC_DBE]
                     : (sb.flip_ever[key][ECC_SBE] || sb.flip_ever[key][ECC_SBE_OR_CLEAN]))) &&
          !(sb.corrupt.exists(key) && sb.corrupt[key] == (head[1] ? 2 : 1))) begin
        readback_errors++;
        $display("ERROR: %s: log entry dbe %0d bank %0d address %0d names no word with that error",
                 label, head[1], head[8:2], head[28:9]);
      end
      found = log_recent.find_first_index(x) with (x == log_pair(head[1], key));
      if (found.size() != 0) begin
        readback_errors++;
        $display("ERROR: %s: log entry dbe %0d bank %0d address %0d repeats a pair among the last eight",
                 label, head[1], head[8:2], head[28:9]);
      end
      log_recent.push_back(log_pair(head[1], key));
      if (log_recent.size() > 8) void'(log_recent.pop_front());
      log_checked[bank_kind(int'(head[8:2]))]++;
      reg_write(12'h208, 32'h1);
    end
  endtask

  // IRQ_STATUS causes 3 and 4 against what the scoreboard expected, then clear
  task ecc_check_irq(string label, bit sbe_min, bit sbe_max, bit dbe_min, bit dbe_max);
    bit [31:0] status;
    bit [31:0] enable;
    reg_read(12'h040, status);
    reg_read(12'h044, enable);
    if ((sbe_min && !status[3]) || (!sbe_max && status[3]) || (dbe_min && !status[4]) ||
        (!dbe_max && status[4])) begin
      readback_errors++;
      $display("ERROR: %s: IRQ_STATUS %h, expected ECC_SBE %0d to %0d and ECC_DBE %0d to %0d",
               label, status, sbe_min, sbe_max, dbe_min, dbe_max);
    end
    wait_cycles(2);
    if (vif.irq !== ((status & enable & 32'h7F) != 0)) begin
      readback_errors++;
      $display("ERROR: %s: irq %b with IRQ_STATUS %h and IRQ_ENABLE %h", label, vif.irq, status,
               enable);
    end
    reg_write(12'h040, status & 32'h78);
    wait_cycles(2);
    reg_read(12'h040, status);
    if ((status & 32'h18) != 0) begin
      readback_errors++;
      $display("ERROR: %s: IRQ_STATUS %h after the ECC causes were cleared", label, status);
    end
  endtask

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------

  function int error_count();
    return sb.errors + mon.protocol_errors + axi.resp_errors + readback_errors;
  endfunction

  task finish(string name);
    sb.summary();
    $display("%s: %0d errors (scoreboard %0d, stream %0d, command port %0d, read-back %0d)",
             name, error_count(), sb.errors, mon.protocol_errors, axi.resp_errors, readback_errors);
    if (error_count() != 0) $fatal(1, "%s failed", name);
    $display("TEST PASSED");
    $finish;
  endtask
endclass
