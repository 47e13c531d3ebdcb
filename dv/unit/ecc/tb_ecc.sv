// =============================================================================
// tb_ecc.sv : initialization, scrubber and error log testbench
// =============================================================================

module tb_ecc;

  import bw_pkg::*;

  function automatic bw_cfg_t tb_cfg();
    bw_cfg_t cfg;
    cfg              = BW_CFG_MIN;
    cfg.ports        = 4;
    cfg.vrf_bits     = 0;
    cfg.acl_tables   = 2;
    cfg.acl_node_aw  = 2;
    cfg.acl_hash_aw  = 1;
    cfg.acl_leaf_aw  = 2;
    cfg.em_host_aw   = 1;
    cfg.em_flow_aw   = 2;
    cfg.em_stash     = 2;
    cfg.ecmp_groups  = 3;
    cfg.ecmp_members = 12;
    cfg.lpm_n1_aw    = 2;
    cfg.lpm_n2_aw    = 3;
    cfg.lpm_n3_aw    = 1;
    cfg.lpm_deep_aw  = 1;
    cfg.lpm_res_aw   = 3;
    cfg.acl_desc_aw  = 1;
    return cfg;
  endfunction

  localparam bw_cfg_t CFG = tb_cfg();
  localparam int SOURCES = 6;
  localparam int LOG_DEPTH = 16;
  localparam int RECENT = 8;
  localparam int WATCHDOG = 2000000;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  bw_init_t                     init;
  logic                         init_done;
  logic                         scrub_en;
  bw_scrub_rd_t                 scrub_rd;
  logic                         scrub_rd_ack;
  bw_rd_ret_t                   scrub_ret;
  bw_scrub_wb_t                 scrub_wb;
  logic                         scrub_wb_ack;
  logic                         scrub_wb_cancel;
  logic                         pos_set;
  bw_scrub_pos_t                pos;
  bw_ecc_evt_t    [SOURCES-1:0] evt;
  logic                         log_pop;
  logic           [ BANK_W-1:0] count_sel;
  logic           [       31:0] count;
  bw_ecc_status_t               status;
  bw_ecc_irq_t                  irq;

  always #5 clk = ~clk;

  bw_ecc #(
    .CFG     (CFG),
    .SOURCES (SOURCES),
    .rd_ret_t(bw_rd_ret_t)
  ) dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .init_o           (init),
    .init_done_o      (init_done),
    .scrub_en_i       (scrub_en),
    .scrub_rd_o       (scrub_rd),
    .scrub_rd_ack_i   (scrub_rd_ack),
    .scrub_ret_i      (scrub_ret),
    .scrub_wb_o       (scrub_wb),
    .scrub_wb_ack_i   (scrub_wb_ack),
    .scrub_wb_cancel_i(scrub_wb_cancel),
    .scrub_pos_set_i  (pos_set),
    .scrub_pos_i      (pos),
    .evt_i            (evt),
    .log_pop_i        (log_pop),
    .count_sel_i      (count_sel),
    .count_o          (count),
    .status_o         (status),
    .irq_o            (irq)
  );

  int cycle;
  int errors;

  // Candidate macros as rows and bits. A bank takes the fewest macros with at
  // most 32 tiles, then the fewest macro bits, and a bank too deep for every
  // candidate takes the fewest tiles. Initialization lasts as many cycles as
  // the deepest tile of any bank.
  localparam int MACRO_ROWS[5] = '{256, 256, 256, 256, 2048};
  localparam int MACRO_BITS[5] = '{32, 64, 128, 256, 39};

  // injected error per word: 1 correctable, 2 uncorrectable
  int                injected        [int];
  int                order_bank      [$];
  int                order_addr      [$];
  int                order_index     [int];
  int                words_per_pass;
  int                next_index;
  int                reads;
  int                fixes;
  int                cancels;
  int                fixed_pulses;
  int                completed_words;
  bit                responder_on;
  bit                expect_fix;
  int                fix_bank;
  int                fix_addr;
  logic [WORD_W-1:0] fix_data;

  typedef struct {
    bit dbe;
    int bank;
    int addr;
  } entry_t;

  entry_t model_log      [        $];
  entry_t model_recent   [        $];
  bit     model_overflow;
  int     model_sbe      [NUM_BANKS];
  int     model_dbe      [NUM_BANKS];
  bit     cand_valid     [        2];
  entry_t cand           [        2];
  bit     irq_sbe_pipe   [        3];
  bit     irq_dbe_pipe   [        3];
  int     logged;
  int     lost;
  int     repeats;
  int     empty_checks;

  int order_errors;

  // Module tasks and functions are inlined by Verilator at every call site,
  // while class methods are called, so the bench code is compiled once. A
  // string for a task that waits is passed in a variable, because g++ 12
  // frees a temporary argument of such a call (a coroutine) twice.
  class ecc_bench;

    static task automatic fail(input string msg);
      errors++;
      $error("cycle %0d: %s", cycle, msg);
    endtask

    // ======================================================================
    // Bank depths, written from the table of the ECC section
    // ======================================================================

    static function automatic int depth_of(input int bank);
      int stages;
      stages = (CFG.ecmp_members + 7) / 8;
      case (bank)
        0:      return 2 * CFG.ports;
        1:      return 2 * (2 ** CFG.vrf_bits);
        2:      return 2 ** (2 + CFG.vrf_bits + 8);
        3:      return 2 ** CFG.lpm_n1_aw;
        4:      return 2 ** CFG.lpm_n2_aw;
        5, 17:  return 0;
        18:     return 2 ** CFG.lpm_res_aw;
        19, 20: return 4 * (2 ** CFG.em_host_aw);
        21, 22: return 4 * (2 ** CFG.em_flow_aw);
        23, 24: return CFG.em_stash;
        25:     return 2 * CFG.acl_tables;
        default: begin
          if (bank >= 6 && bank <= 16) return 2 ** CFG.lpm_deep_aw;
          if (bank >= 26 && bank <= 33) return 2 ** CFG.acl_node_aw;
          if (bank >= 34 && bank <= 41) return 2 ** CFG.acl_hash_aw;
          if (bank >= 42 && bank <= 49) return 2 ** CFG.acl_leaf_aw;
          if (bank >= 50 && bank < 50 + stages) return 2 * CFG.ecmp_groups;
          if (bank == 54) return 2 ** (2 + CFG.vrf_bits + 8);
          if (bank == 55) return 2 ** CFG.lpm_n1_aw;
          if (bank == 56) return 2 ** CFG.lpm_n2_aw;
          if (bank == 57) return 2 ** CFG.lpm_n3_aw;
          if (bank >= 58 && bank <= 69) return 2 ** CFG.lpm_deep_aw;
          if (bank >= 70 && bank <= 75) return 2 ** CFG.lpm_deep_aw;
          if (bank >= 76 && bank <= 83) return 2 * (2 ** CFG.acl_desc_aw);
          return 0;
        end
      endcase
    endfunction

    // ======================================================================
    // Initialization length, written from the RAM macro rule
    // ======================================================================

    static function automatic int check_bits(input int k);
      int r;
      r = 1;
      while ((1 << r) < k + r + 1) r++;
      return k + r + 1;
    endfunction

    static function automatic int tile_rows(input int rows, input int column_bits, input int cols);
      longint score;
      longint best_score;
      int     tiles;
      int     macros;
      int     best;
      best       = 0;
      best_score = -1;
      for (int m = 0; m < 5; m++) begin
        tiles  = (rows + MACRO_ROWS[m] - 1) / MACRO_ROWS[m];
        macros = tiles * cols * ((column_bits + MACRO_BITS[m] - 1) / MACRO_BITS[m]);
        score  = (tiles > 32) ? (longint'(tiles) << 48) : 0;
        score += (longint'(macros) << 32) + longint'(macros) * MACRO_ROWS[m] * MACRO_BITS[m] / 1024;
        if (best_score < 0 || score < best_score) begin
          best       = m;
          best_score = score;
        end
      end
      return MACRO_ROWS[best];
    endfunction

    static function automatic int expected_init_rows();
      int cols;
      int rows;
      int deepest;
      deepest = 0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        // stashes are flops outside the RAM wrappers
        if (depth_of(bank) == 0 || bank == 23 || bank == 24) continue;
        cols = (bank >= 19 && bank <= 22) ? 4 : 1;
        rows = tile_rows(depth_of(bank) / cols, check_bits(bank_width(BANK_W'(bank))), cols);
        if (rows > deepest) deepest = rows;
      end
      return deepest;
    endfunction

    // ======================================================================
    // Initialization
    // ======================================================================

    static task automatic check_init();
      int start;
      int row;
      int want;
      want  = expected_init_rows();
      start = cycle;
      row   = 0;
      #1;
      while (!init_done) begin
        if (!init.active) fail("init not active before done");
        if (int'(init.row) != row) fail($sformatf("init row %0d, want %0d", init.row, row));
        row++;
        if (cycle - start > 2 * want) begin
          fail("initialization never finished");
          break;
        end
        @(negedge clk);
      end
      if (row != want) fail($sformatf("initialization swept %0d rows, want %0d", row, want));
      if (init.active) fail("active after done");
      repeat (20) begin
        @(negedge clk);
        if (!init_done || init.active) fail("init_done fell");
      end
      $display("initialization %0d cycles", row);
    endtask

    // ======================================================================
    // Fake banks for the scrubber
    // ======================================================================

    static function automatic int word_key(input int bank, input int addr);
      return bank * (1 << ADDR_W) + addr;
    endfunction

    static function automatic logic [WORD_W-1:0] word_data(input int bank, input int addr, input int salt);
      logic [WORD_W-1:0] d;
      for (int i = 0; i < WORD_W; i += 32) begin
        d[i+:32] = 32'(bank * 32'h9e37_79b9 + addr * 32'h85eb_ca6b + i + salt);
      end
      return d;
    endfunction

    static task automatic build_order();
      order_bank.delete();
      order_addr.delete();
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int a = 0; a < depth_of(b); a++) begin
          order_index[word_key(b, a)] = order_bank.size();
          order_bank.push_back(b);
          order_addr.push_back(a);
        end
      end
      words_per_pass = order_bank.size();
    endtask

    static task automatic check_scrub();
      int key;
      int sbe_words;
      build_order();
      $display("scrub pass of %0d words", words_per_pass);

      // errors on a spread of words, including first and last of a pass
      injected[word_key(order_bank[0], order_addr[0])]                               = 1;
      injected[word_key(order_bank[words_per_pass-1], order_addr[words_per_pass-1])] = 1;
      for (int i = 0; i < 60; i++) begin
        int n;
        n                                                = $urandom_range(words_per_pass - 1);
        injected[word_key(order_bank[n], order_addr[n])] = ($urandom_range(3) == 0) ? 2 : 1;
      end

      responder_on = 1'b1;
      scrub_en     = 1'b1;

      // run four passes, then stop at a word boundary
      while (completed_words < 4 * words_per_pass) @(posedge clk);
      scrub_en = 1'b0;
      repeat (40) @(posedge clk);
      if (scrub_rd.valid || scrub_wb.valid) fail("scrubber busy after disable");
      key = reads;
      repeat (200) @(posedge clk);
      if (reads != key) fail("read issued while disabled");
      if (int'(status.scrub_passes) != completed_words / words_per_pass) begin
        fail($sformatf("passes %0d, want %0d", status.scrub_passes, completed_words / words_per_pass));
      end
      if (fixed_pulses != fixes) fail($sformatf("%0d fixed pulses for %0d repairs", fixed_pulses, fixes));
      if (cancels == 0 || fixes == 0) fail("no cancel or no repair exercised");

      // resume, finish the current pass and one more with no cancels left
      scrub_en = 1'b1;
      while (completed_words < 8 * words_per_pass) @(posedge clk);
      scrub_en = 1'b0;
      repeat (40) @(posedge clk);
      sbe_words = 0;
      foreach (injected[k]) if (injected[k] == 1) sbe_words++;
      $display("scrub reads %0d repairs %0d cancels %0d, %0d correctable words left", reads, fixes, cancels, sbe_words);
      if (int'(status.scrub_passes) != 8) fail($sformatf("passes %0d, want 8", status.scrub_passes));
      responder_on = 1'b0;
    endtask

    // ======================================================================
    // Walk position
    // ======================================================================

    static task automatic set_position(input int bank, input int addr);
      @(negedge clk);
      pos_set   = 1'b1;
      pos.bank  = BANK_W'(bank);
      pos.addr  = ADDR_W'(addr);
      @(negedge clk);
      pos_set = 1'b0;
    endtask

    // The next read must name want_index, and the position must show it.
    static task automatic expect_next(input string what, input int want_index);
      int waited;
      waited = 0;
      while (scrub_rd.valid !== 1'b1 && waited < 200) begin
        @(posedge clk);
        waited++;
      end
      if (!scrub_rd.valid) begin
        fail($sformatf("%s: no read after the position write", what));
      end else if (int'(scrub_rd.bank) != order_bank[want_index] ||
                   int'(scrub_rd.addr) != order_addr[want_index]) begin
        fail($sformatf("%s: read bank %0d addr %0d, want bank %0d addr %0d", what, scrub_rd.bank,
                       scrub_rd.addr, order_bank[want_index], order_addr[want_index]));
      end else if (int'(status.scrub_pos.bank) != order_bank[want_index] ||
                   int'(status.scrub_pos.addr) != order_addr[want_index]) begin
        fail($sformatf("%s: position bank %0d addr %0d during the read", what, status.scrub_pos.bank,
                       status.scrub_pos.addr));
      end
    endtask

    static task automatic check_position();
      int    n;
      int    last_bank;
      int    outside   [$];
      string what;
      build_order();
      injected.delete();
      expect_fix = 1'b0;
      scrub_en   = 1'b0;
      repeat (40) @(posedge clk);

      // random words, set while stopped
      for (int i = 0; i < 40; i++) begin
        n = (i == 0) ? words_per_pass - 1 : $urandom_range(words_per_pass - 1);
        set_position(order_bank[n], order_addr[n]);
        repeat (2) @(posedge clk);
        if (int'(status.scrub_pos.bank) != order_bank[n] || int'(status.scrub_pos.addr) != order_addr[n])
          fail($sformatf("position bank %0d addr %0d after setting bank %0d addr %0d",
                         status.scrub_pos.bank, status.scrub_pos.addr, order_bank[n], order_addr[n]));
        next_index   = n;
        responder_on = 1'b1;
        scrub_en     = 1'b1;
        what = "stopped";
        expect_next(what, n);
        repeat ($urandom_range(30)) @(posedge clk);
        scrub_en = 1'b0;
        repeat (40) @(posedge clk);
        responder_on = 1'b0;
      end

      // set while a read is outstanding, taken after that word
      n = $urandom_range(words_per_pass - 1);
      next_index   = 0;
      set_position(order_bank[0], order_addr[0]);
      responder_on = 1'b1;
      scrub_en     = 1'b1;
      while (!scrub_rd.valid) @(posedge clk);
      set_position(order_bank[n], order_addr[n]);
      while (next_index == 0) @(posedge clk);
      next_index = n;
      @(posedge clk);
      what = "running";
      expect_next(what, n);
      repeat (40) @(posedge clk);
      scrub_en = 1'b0;
      repeat (40) @(posedge clk);
      responder_on = 1'b0;

      // outside the build: an address past the end, then every absent bank,
      // the first code past the banks, the first past the slot mask and
      // BK_NONE
      last_bank = order_bank[words_per_pass-1];
      for (int b = 0; b < NUM_BANKS; b++) if (depth_of(b) == 0) outside.push_back(b);
      outside.push_back(NUM_BANKS);
      outside.push_back(BANKS);
      outside.push_back((1 << BANK_W) - 1);
      for (int k = 0; k <= outside.size(); k++) begin
        if (k == 0) set_position(last_bank, depth_of(last_bank));
        else set_position(outside[k-1], 0);
        next_index   = 0;
        responder_on = 1'b1;
        scrub_en     = 1'b1;
        what = (k == 0) ? "past the end" : $sformatf("bank %0d", outside[k-1]);
        expect_next(what, 0);
        scrub_en = 1'b0;
        repeat (40) @(posedge clk);
        responder_on = 1'b0;
      end
      $display("scrub position checked at 41 words and %0d invalid positions", outside.size() + 1);
    endtask

    // ======================================================================
    // Error log
    // ======================================================================

    static function automatic int owner(input int bank);
      return bank % SOURCES;
    endfunction

    // One cycle of events: each source reports on a few of its own banks
    static task automatic drive_events(input int rate, input int addr_pool, input int only_bank);
      for (int s = 0; s < SOURCES; s++) begin
        evt[s] = '0;
        if ($urandom_range(99) < rate) begin
          logic [BANKS-1:0] named;
          repeat (1 + $urandom_range(
              2
          )) begin
            int b;
            b = (only_bank >= 0) ? only_bank : s + SOURCES * $urandom_range((NUM_BANKS - 1 - s) / SOURCES);
            // banks the build leaves out report nothing
            if (owner(b) != s || depth_of(b) == 0) continue;
            if ($urandom_range(3) == 0) evt[s].dbe[b] = 1'b1;
            else evt[s].sbe[b] = 1'b1;
          end
          // a unit names its lowest uncorrectable bank, else its lowest correctable one
          named = (evt[s].dbe != '0) ? evt[s].dbe : evt[s].sbe;
          for (int b = NUM_BANKS - 1; b >= 0; b--) begin
            if (named[b]) evt[s].bank = BANK_W'(b);
          end
          if (named != '0) evt[s].addr = ADDR_W'($urandom_range(addr_pool - 1));
        end
      end
    endtask

    // Reference log: counts, uncorrectable source first, repeat filter, depth, overflow
    static task automatic model_cycle(input bit pop);
      bit     seen;
      bit     any_sbe;
      bit     any_dbe;
      bit     dbe_source;
      entry_t pick;
      bit     pick_valid;

      // entry offered this cycle came from the events of the previous cycle
      if (pop && model_log.size() > 0) begin
        void'(model_log.pop_front());
      end
      if (pop) model_overflow = 1'b0;
      if (cand_valid[1]) begin
        seen = 1'b0;
        foreach (model_recent[i]) begin
          if (model_recent[i] == cand[1]) seen = 1'b1;
        end
        if (seen) begin
          repeats++;
        end else if (model_log.size() < LOG_DEPTH) begin
          model_log.push_back(cand[1]);
          model_recent.push_front(cand[1]);
          if (model_recent.size() > RECENT) void'(model_recent.pop_back());
          logged++;
        end else begin
          model_overflow = 1'b1;
          lost++;
        end
      end

      // events driven this cycle
      pick_valid = 1'b0;
      any_sbe    = 1'b0;
      any_dbe    = 1'b0;
      dbe_source = 1'b0;
      for (int s = 0; s < SOURCES; s++) if (evt[s].dbe != '0) dbe_source = 1'b1;
      for (int s = SOURCES - 1; s >= 0; s--) begin
        if (dbe_source ? (evt[s].dbe != '0) : (evt[s].sbe != '0)) begin
          pick_valid = 1'b1;
          pick.dbe   = dbe_source;
          pick.bank  = int'(evt[s].bank);
          pick.addr  = int'(evt[s].addr);
        end
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (evt[s].sbe[b]) begin
            any_sbe = 1'b1;
            if (model_sbe[b] < 65535) model_sbe[b]++;
          end
          if (evt[s].dbe[b]) begin
            any_dbe = 1'b1;
            if (model_dbe[b] < 65535) model_dbe[b]++;
          end
        end
      end
      cand_valid[1] = pick_valid;
      cand[1]       = pick;
      for (int i = 2; i > 0; i--) begin
        irq_sbe_pipe[i] = irq_sbe_pipe[i-1];
        irq_dbe_pipe[i] = irq_dbe_pipe[i-1];
      end
      irq_sbe_pipe[0] = any_sbe;
      irq_dbe_pipe[0] = any_dbe;
    endtask

    static task automatic compare_log();
      if (int'(status.level) != model_log.size()) begin
        fail($sformatf("log level %0d, want %0d", status.level, model_log.size()));
      end
      if (status.head.valid != (model_log.size() > 0)) fail("log head valid wrong");
      if (model_log.size() == 0) begin
        empty_checks++;
        if (status.head != '0) fail($sformatf("empty log head %h, want zero", status.head));
      end
      if (model_log.size() > 0) begin
        if (status.head.dbe != model_log[0].dbe || int'(status.head.bank) != model_log[0].bank ||
            int'(status.head.addr) != model_log[0].addr) begin
          fail($sformatf(
               "log head {%0d %0d %0h}, want {%0d %0d %0h}",
               status.head.dbe,
               status.head.bank,
               status.head.addr,
               model_log[0].dbe,
               model_log[0].bank,
               model_log[0].addr
               ));
        end
      end
      if (status.overflow != model_overflow) fail("overflow flag wrong");
      if (irq.sbe != irq_sbe_pipe[2] || irq.dbe != irq_dbe_pipe[2])
        fail($sformatf("error interrupt %b%b, want %b%b", irq.sbe, irq.dbe, irq_sbe_pipe[2], irq_dbe_pipe[2]));
    endtask

    static task automatic log_run(input int length, input int rate, input int pool, input int pop_pct, input int only_bank);
      bit pop;
      repeat (length) begin
        @(negedge clk);
        compare_log();
        pop     = ($urandom_range(99) < pop_pct);
        log_pop = pop;
        drive_events(rate, pool, only_bank);
        model_cycle(pop);
      end
      @(negedge clk);
      log_pop = 1'b0;
      evt     = '0;
      model_cycle(1'b0);
      repeat (3) begin
        @(negedge clk);
        compare_log();
        model_cycle(1'b0);
      end
    endtask

    static task automatic check_counts();
      for (int b = 0; b < NUM_BANKS; b++) begin
        @(negedge clk);
        count_sel = BANK_W'(b);
        @(negedge clk);
        if (count[15:0] != 16'(model_sbe[b]) || count[31:16] != 16'(model_dbe[b])) begin
          fail($sformatf("bank %0d counts %0d/%0d, want %0d/%0d", b, count[15:0], count[31:16], model_sbe[b], model_dbe[b]
               ));
        end
      end
      // bank codes past the banks read zero
      for (int b = NUM_BANKS; b < (1 << BANK_W); b++) begin
        @(negedge clk);
        count_sel = BANK_W'(b);
        @(negedge clk);
        if (count != '0) fail($sformatf("bank code %0d counts %h, want zero", b, count));
      end
    endtask

    // ======================================================================
    // Log order and kind, directed
    // ======================================================================

    static task automatic order_cycle(input bw_ecc_evt_t [SOURCES-1:0] events, input bit pop);
      @(negedge clk);
      compare_log();
      log_pop = pop;
      evt     = events;
      model_cycle(pop);
    endtask

    // The log must hold exactly want, oldest first. It is popped empty.
    static task automatic order_expect(input string name, input entry_t want[$]);
      repeat (4) order_cycle('0, 1'b0);
      if (int'(status.level) != want.size()) begin
        order_errors++;
        fail($sformatf("%s: log level %0d, want %0d", name, status.level, want.size()));
      end
      foreach (want[i]) begin
        @(negedge clk);
        compare_log();
        if (!status.head.valid || status.head.dbe != want[i].dbe || int'(status.head.bank) != want[i].bank ||
            int'(status.head.addr) != want[i].addr) begin
          order_errors++;
          fail($sformatf("%s: entry %0d {%0d %0d %0h}, want {%0d %0d %0h}", name, i, status.head.dbe, status.head.bank,
                         status.head.addr, want[i].dbe, want[i].bank, want[i].addr));
        end
        log_pop = 1'b1;
        evt     = '0;
        model_cycle(1'b1);
      end
      order_cycle('0, 1'b0);
      repeat (3) order_cycle('0, 1'b0);
    endtask

    // Expected entries follow the rule: uncorrectable source first, and the
    // kind is part of the remembered word.
    static task automatic check_order();
      bw_ecc_evt_t [SOURCES-1:0] events;
      string                     name;
      entry_t                    want   [$];
      order_errors = 0;

      // two sources in one cycle, the correctable one lower
      events             = '0;
      events[0].sbe[0]   = 1'b1;
      events[0].bank     = BANK_W'(0);
      events[0].addr     = ADDR_W'('h11);
      events[3].dbe[3]   = 1'b1;
      events[3].bank     = BANK_W'(3);
      events[3].addr     = ADDR_W'('h22);
      order_cycle(events, 1'b0);
      want = '{'{dbe: 1'b1, bank: 3, addr: 'h22}};
      name = "correctable source 0, uncorrectable source 3";
      order_expect(name, want);

      // correctable source 1 below two uncorrectable sources
      events             = '0;
      events[1].sbe[1]   = 1'b1;
      events[1].bank     = BANK_W'(1);
      events[1].addr     = ADDR_W'('h31);
      events[4].dbe[10]  = 1'b1;
      events[4].bank     = BANK_W'(10);
      events[4].addr     = ADDR_W'('h32);
      events[5].dbe[11]  = 1'b1;
      events[5].bank     = BANK_W'(11);
      events[5].addr     = ADDR_W'('h33);
      order_cycle(events, 1'b0);
      want = '{'{dbe: 1'b1, bank: 10, addr: 'h32}};
      name = "correctable source 1, uncorrectable sources 4 and 5";
      order_expect(name, want);

      // one word logged correctable, then uncorrectable, then both again
      events           = '0;
      events[2].sbe[2] = 1'b1;
      events[2].bank   = BANK_W'(2);
      events[2].addr   = ADDR_W'('h44);
      order_cycle(events, 1'b0);
      order_cycle('0, 1'b0);
      events[2].sbe[2] = 1'b0;
      events[2].dbe[2] = 1'b1;
      order_cycle(events, 1'b0);
      order_cycle('0, 1'b0);
      order_cycle(events, 1'b0);
      order_cycle('0, 1'b0);
      events[2].sbe[2] = 1'b1;
      events[2].dbe[2] = 1'b0;
      order_cycle(events, 1'b0);
      want = '{'{dbe: 1'b0, bank: 2, addr: 'h44}, '{dbe: 1'b1, bank: 2, addr: 'h44}};
      name = "word logged correctable, then uncorrectable";
      order_expect(name, want);

      // the new banks: an IPv6 walk array and a descriptor bank of one source,
      // then an IPv6 prefix array alone
      events            = '0;
      events[4].sbe[70] = 1'b1;
      events[4].dbe[83] = 1'b1;
      events[4].bank    = BANK_W'(83);
      events[4].addr    = ADDR_W'('h3);
      order_cycle(events, 1'b0);
      events            = '0;
      events[1].sbe[75] = 1'b1;
      events[1].bank    = BANK_W'(75);
      events[1].addr    = ADDR_W'('h1);
      order_cycle(events, 1'b0);
      want = '{'{dbe: 1'b1, bank: 83, addr: 'h3}, '{dbe: 1'b0, bank: 75, addr: 'h1}};
      name = "descriptor bank over an IPv6 walk array, then an IPv6 prefix array";
      order_expect(name, want);

      check_counts();
      $display("log order: 4 directed cases, %0d failed checks", order_errors);
      repeats = 0;
    endtask

    static task automatic check_log();
      irq_sbe_pipe = '{0, 0, 0};
      irq_dbe_pipe = '{0, 0, 0};
      cand_valid   = '{0, 0};
      check_order();
      // repeats of a few words with no pops, so the filter and the overflow act
      log_run(400, 30, 4, 0, -1);
      if (repeats == 0) fail("repeat filter not exercised");
      log_run(200, 60, 4096, 0, -1);
      if (!model_overflow || lost == 0) fail("overflow not exercised");
      // pops clear the overflow and drain the log
      log_run(100, 0, 1, 100, -1);
      // random traffic
      log_run(20000, 20, 64, 30, -1);
      check_counts();
      // saturation of one bank
      log_run(90000, 100, 1, 50, 7);
      check_counts();
      $display("log entries %0d, repeats %0d, lost %0d", logged, repeats, lost);
    endtask

    // ======================================================================
    // Empty log, directed
    // ======================================================================

    static task automatic model_reset();
      model_log.delete();
      model_recent.delete();
      model_overflow = 1'b0;
      cand_valid     = '{0, 0};
      irq_sbe_pipe   = '{0, 0, 0};
      irq_dbe_pipe   = '{0, 0, 0};
      foreach (model_sbe[b]) begin
        model_sbe[b] = 0;
        model_dbe[b] = 0;
      end
    endtask

    // Register Map section 2 gives ECC_LOG_HEAD the reset value zero, and an
    // empty log holds no entry whose fields could show.
    static task automatic expect_empty_head(input string when, input int length);
      repeat (length) begin
        @(negedge clk);
        empty_checks++;
        if (status.level != '0 || status.head != '0) begin
          fail($sformatf("%s: log level %0d head %h, want an empty log reading zero", when, status.level,
                         status.head));
        end
      end
    endtask

    static task automatic restart();
      @(negedge clk);
      rst_n   = 1'b0;
      log_pop = 1'b0;
      evt     = '0;
      repeat (3) @(negedge clk);
      if (init_done) fail("init_done in reset");
      model_reset();
      rst_n = 1'b1;
      check_init();
    endtask

    // The first round starts from the power-on state of the storage, and every
    // later round from a reset taken with the log full of older entries.
    static task automatic check_log_empty();
      localparam int ROUNDS = 4;
      string when;
      empty_checks = 0;
      model_reset();
      for (int round = 0; round < ROUNDS; round++) begin
        when = $sformatf("round %0d after reset", round);
        expect_empty_head(when, 40);

        // fill past full, then drain
        log_run(200, 60, 4096, 0, -1);
        if (model_log.size() != LOG_DEPTH) fail($sformatf("round %0d: log not filled", round));
        log_run(2 * LOG_DEPTH, 0, 1, 100, -1);
        if (model_log.size() != 0) fail($sformatf("round %0d: log not drained", round));
        when = $sformatf("round %0d after the drain", round);
        expect_empty_head(when, 40);

        // random traffic that empties the log now and then
        log_run(2000, 10, 64, 50, -1);

        // reset with the log full
        log_run(200, 60, 4096, 0, -1);
        restart();
      end
      when = "after the last reset";
      expect_empty_head(when, 40);
      $display("empty log: %0d resets, %0d cycles checked empty", ROUNDS, empty_checks);
    endtask

  endclass

  // ===========================================================================
  // Scrub requests and cycle count
  // ===========================================================================

  always @(negedge clk) cycle <= cycle + 1;

  initial begin
    scrub_rd_ack    = 1'b0;
    scrub_ret       = '0;
    scrub_wb_ack    = 1'b0;
    scrub_wb_cancel = 1'b0;
  end

  // Requests are taken after a random wait and answered a few cycles later
  always begin
    int bank;
    int addr;
    int kind;
    int salt;
    @(negedge clk);
    scrub_rd_ack    = 1'b0;
    scrub_wb_ack    = 1'b0;
    scrub_wb_cancel = 1'b0;
    scrub_ret       = '0;
    if (responder_on && rst_n) begin
      if (scrub_rd.valid && scrub_wb.valid) ecc_bench::fail("read and write-back together");
      if (scrub_rd.valid && $urandom_range(3) == 0) begin
        bank = int'(scrub_rd.bank);
        addr = int'(scrub_rd.addr);
        if (expect_fix) ecc_bench::fail("read issued instead of the write-back");
        if (bank != order_bank[next_index] || addr != order_addr[next_index]) begin
          ecc_bench::fail($sformatf(
               "scrub read bank %0d addr %0d, want bank %0d addr %0d",
               bank,
               addr,
               order_bank[next_index],
               order_addr[next_index]
               ));
        end
        scrub_rd_ack = 1'b1;
        reads++;
        kind = injected.exists(ecc_bench::word_key(bank, addr)) ? injected[ecc_bench::word_key(bank, addr)] : 0;
        salt = $urandom();
        @(negedge clk);
        scrub_rd_ack = 1'b0;
        repeat ($urandom_range(5)) @(negedge clk);
        scrub_ret.valid = 1'b1;
        scrub_ret.kind  = MOP_SCRUB;
        scrub_ret.bank  = BANK_W'(bank);
        scrub_ret.addr  = ADDR_W'(addr);
        scrub_ret.sbe   = (kind == 1);
        scrub_ret.dbe   = (kind == 2);
        scrub_ret.data  = ecc_bench::word_data(bank, addr, salt);
        if (kind == 1) begin
          expect_fix = 1'b1;
          fix_bank   = bank;
          fix_addr   = addr;
          fix_data   = scrub_ret.data;
        end else begin
          completed_words++;
        end
        next_index = (next_index + 1) % words_per_pass;
      end else if (scrub_wb.valid && $urandom_range(2) == 0) begin
        if (!expect_fix) ecc_bench::fail("write-back without a correctable read");
        if (int'(scrub_wb.bank) != fix_bank || int'(scrub_wb.addr) != fix_addr || scrub_wb.data !== fix_data) begin
          ecc_bench::fail("write-back names the wrong word or data");
        end
        // a cancelled repair is read again at once
        if ($urandom_range(2) == 0) begin
          scrub_wb_cancel = 1'b1;
          cancels++;
          next_index      = (next_index + words_per_pass - 1) % words_per_pass;
        end else begin
          scrub_wb_ack = 1'b1;
          fixes++;
          injected.delete(ecc_bench::word_key(fix_bank, fix_addr));
          completed_words++;
        end
        expect_fix = 1'b0;
      end
    end
  end

  always @(negedge clk) begin
    if (irq.scrub_fixed) fixed_pulses++;
  end

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    int    seed;
    string phase;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("phase=%s", phase)) phase = "all";
    void'($urandom(seed));

    cycle           = 0;
    errors          = 0;
    scrub_en        = 1'b0;
    pos_set         = 1'b0;
    pos             = '0;
    evt             = '0;
    log_pop         = 1'b0;
    count_sel       = '0;
    responder_on    = 1'b0;
    expect_fix      = 1'b0;
    next_index      = 0;
    reads           = 0;
    fixes           = 0;
    cancels         = 0;
    fixed_pulses    = 0;
    completed_words = 0;
    model_overflow  = 1'b0;
    logged          = 0;
    lost            = 0;
    repeats         = 0;
    empty_checks    = 0;
    foreach (model_sbe[b]) begin
      model_sbe[b] = 0;
      model_dbe[b] = 0;
    end

    repeat (3) @(negedge clk);
    if (init_done) ecc_bench::fail("init_done in reset");
    rst_n = 1'b1;

    ecc_bench::check_init();
    if (phase == "all" || phase == "scrub") ecc_bench::check_scrub();
    if (phase == "all" || phase == "log") ecc_bench::check_log();
    if (phase == "all" || phase == "position") ecc_bench::check_position();
    if (phase == "empty") ecc_bench::check_log_empty();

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
