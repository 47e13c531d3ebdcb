// =============================================================================
// tb_tbl_bank_bench.sv : one table bank against a reference model
// =============================================================================

module tb_tbl_bank_bench #(
    parameter int BANK        = 21,
    parameter int COLS        = 1,
    parameter int RANK_CNT_W  = 0,
    parameter int RANK_BITS_W = 0
);

  import bw_pkg::*;
  import tb_rank_pkg::*;

  // The rank build takes two tiles of the 2048 x 39 macro with one column,
  // so that the rank add wraps inside a tile of the array.
  localparam int DEPTH = (COLS == 4) ? 64 : (RANK_BITS_W > 0) ? 2600 : 600;
  localparam int DATA_W = (COLS == 4) ? 30 : 40;
  localparam int AW = $clog2(DEPTH);
  localparam int CB = (COLS > 1) ? $clog2(COLS) : 0;
  localparam int CODE_W = secded_w(DATA_W);
  localparam int WORDS = DEPTH * COLS;
  localparam int WATCHDOG = 400000;
  localparam bw_stages_t ST = tbl_stages(BANK, DEPTH, DATA_W, COLS);
  localparam int LAT = tbl_lat(BANK, DEPTH, DATA_W, COLS);

  // The rank add wraps inside the macro tile or inside the array, whichever
  // is smaller. Four columns take the 256 x 64 macro.
  localparam int TILE_ROWS = (COLS == 4) ? 256 : 2048;
  localparam bit RANK = RANK_BITS_W > 0;
  localparam int LK_W = AW + RANK_CNT_W + RANK_BITS_W;
  localparam int RANK_ROWS = (2 ** AW < TILE_ROWS) ? 2 ** AW : TILE_ROWS;
  localparam int RANK_MAX = 2 ** RANK_CNT_W - 1 + RANK_BITS_W;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                                clk = 1'b0;
  logic                                rst_n = 1'b0;
  bw_init_t                            init;
  bw_mop_t                             mop;
  logic                                mnt_go;
  logic                                lk_en;
  logic       [  LK_W-1:0]             lk_addr;
  logic       [  COLS-1:0][DATA_W-1:0] rdata;
  logic       [  COLS-1:0]             sbe;
  logic       [  COLS-1:0]             dbe;
  logic                                done;
  bw_rd_ret_t                          rd_ret;
  logic                                err_sbe;
  logic                                err_dbe;
  logic       [ADDR_W-1:0]             err_addr;

  // Only the bank and column count named by +bank= and +cols= run their
  // clock and their test
  function automatic bit selected();
    int bank;
    int cols;
    if (!$value$plusargs("bank=%d", bank)) bank = 21;
    if (!$value$plusargs("cols=%d", cols)) cols = 1;
    return bank == BANK && cols == COLS;
  endfunction

  initial begin
    if (selected()) forever #5 clk = ~clk;
  end

  bw_tbl_bank #(
    .BANK       (BANK),
    .DEPTH      (DEPTH),
    .DATA_W     (DATA_W),
    .COLS       (COLS),
    .RANK_CNT_W (RANK_CNT_W),
    .RANK_BITS_W(RANK_BITS_W)
  ) dut (
    .clk       (clk),
    .rst_n     (rst_n),
    .init_i    (init),
    .mop_i     (mop),
    .mnt_go_i  (mnt_go),
    .lk_en_i   (lk_en),
    .lk_addr_i (lk_addr),
    .rdata_o   (rdata),
    .sbe_o     (sbe),
    .dbe_o     (dbe),
    .done_o    (done),
    .rd_ret_o  (rd_ret),
    .err_sbe_o (err_sbe),
    .err_dbe_o (err_dbe),
    .err_addr_o(err_addr)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  typedef struct {
    int                kind;
    int                addr;
    bit                poison;
    logic [DATA_W-1:0] data;
    int                seen_damage;  // word state when a read executes
    logic [DATA_W-1:0] seen_data;
  } op_t;

  // damage per word: 0 none, 1 correctable, 2 uncorrectable
  logic [DATA_W-1:0] model        [WORDS];
  int                damage       [WORDS];
  op_t               queue        [    $];
  int                cycle;
  int                errors;
  int                lookups;
  int                reads;
  int                writes;
  int                sbe_seen;
  int                dbe_seen;
  int                rank_wraps;
  int                rank_error_wraps;

  // Expectations by the cycle in which they fall due
  typedef struct {
    logic [COLS-1:0][DATA_W-1:0] data;
    int                          damage[COLS];
    int                          row;
  } look_t;

  typedef struct {
    bit sbe;
    bit dbe;
    int addr;
  } err_t;

  look_t             look_at      [int];
  op_t               ret_at       [int];
  err_t              err_at       [int];
  int                hot_rows;

  always @(negedge clk) cycle <= cycle + 1;

  // named entry check
  int order_errors;

  // Module tasks and functions are inlined by Verilator at every call site,
  // while class methods are called, so the bench code is compiled once.
  class bank_bench;

    static task automatic fail(input string msg);
      errors++;
      $error("cycle %0d: %s", cycle, msg);
    endtask

    static function automatic logic [DATA_W-1:0] random_word();
      logic [DATA_W+31:0] wide;
      for (int i = 0; i < DATA_W; i += 32) wide[i+:32] = $urandom();
      return wide[DATA_W-1:0];
    endfunction

    static function automatic int word_of(input int row, input int col);
      return row * COLS + col;
    endfunction

    // ======================================================================
    // Rank address
    // ======================================================================

    // Lookup address of row with a random count and rank bits. With wrap the
    // add passes the end of the tile where the row allows it.
    static function automatic logic [LK_W-1:0] lookup_address(input int row, input bit wrap = 1'b0);
      rank_access_t access;
      if (!RANK) return LK_W'(row);
      access = rank_access(DEPTH, RANK_ROWS, RANK_CNT_W, RANK_BITS_W, row, wrap);
      if (access.wraps) rank_wraps++;
      return LK_W'(rank_word(access, AW, RANK_CNT_W));
    endfunction

    // ======================================================================
    // Cycle driver
    // ======================================================================

    static task automatic idle_inputs();
      mop     = '0;
      mnt_go  = 1'b0;
      lk_en   = 1'b0;
      lk_addr = '0;
    endtask

    // Outputs due in this cycle, for the accesses of earlier cycles
    static task automatic check_cycle();
      bit   ret_due;
      op_t  ret_op;
      err_t err;

      @(negedge clk);
      #1;

      if (look_at.exists(cycle)) begin
        look_t look;
        look = look_at[cycle];
        look_at.delete(cycle);
        for (int c = 0; c < COLS; c++) begin
          if (look.damage[c] == 2) begin
            if (!dbe[c]) fail($sformatf("row %0d col %0d: uncorrectable word not flagged", look.row, c));
          end else begin
            if (rdata[c] !== look.data[c])
              fail($sformatf("row %0d col %0d read %h, want %h", look.row, c, rdata[c], look.data[c]));
            if (sbe[c] !== (look.damage[c] == 1)) fail($sformatf("row %0d col %0d sbe %b", look.row, c, sbe[c]));
            if (dbe[c]) fail($sformatf("row %0d col %0d: false uncorrectable", look.row, c));
          end
        end
      end else if (sbe !== '0 || dbe !== '0) begin
        fail($sformatf("error flags %b %b without a read", sbe, dbe));
      end

      // read return and error event, the cycle after the read data
      ret_due = ret_at.exists(cycle);
      if (ret_due) begin
        ret_op = ret_at[cycle];
        ret_at.delete(cycle);
      end
      if (rd_ret.valid !== ret_due) fail($sformatf("read return valid %b, want %b", rd_ret.valid, ret_due));
      if (ret_due && rd_ret.valid) begin
        if (int'(rd_ret.bank) != BANK || int'(rd_ret.addr) != ret_op.addr || int'(rd_ret.kind) != ret_op.kind) begin
          fail("read return names the wrong operation");
        end
        if (rd_ret.dbe !== (ret_op.seen_damage == 2) || rd_ret.sbe !== (ret_op.seen_damage == 1)) begin
          fail("read return flags wrong");
        end
        if (ret_op.seen_damage != 2 && rd_ret.data[DATA_W-1:0] !== ret_op.seen_data) begin
          fail($sformatf("read return of word %0d: %h, want %h", ret_op.addr, rd_ret.data[DATA_W-1:0],
                         ret_op.seen_data));
        end
      end

      err = '{sbe: 1'b0, dbe: 1'b0, addr: 0};
      if (err_at.exists(cycle)) begin
        err = err_at[cycle];
        err_at.delete(cycle);
      end
      if (err_sbe !== err.sbe || err_dbe !== err.dbe) begin
        fail($sformatf("error event %b%b, want %b%b", err_sbe, err_dbe, err.sbe, err.dbe));
      end
      if ((err.sbe || err.dbe) && int'(err_addr) != err.addr) begin
        fail($sformatf("error address %0d, want %0d", err_addr, err.addr));
      end
    endtask

    // Read data of row as stored now
    static function automatic look_t row_now(input int row);
      look_t look;
      look.row = row;
      for (int c = 0; c < COLS; c++) begin
        look.data[c]   = model[word_of(row, c)];
        look.damage[c] = damage[word_of(row, c)];
      end
      return look;
    endfunction

    // Expectations of a lookup of row accessed in this cycle
    static task automatic drive_lookup(input int row, input bit wrap = 1'b0);
      err_t err;
      lk_en   = 1'b1;
      lk_addr = lookup_address(row, wrap);
      err     = '{sbe: 1'b0, dbe: 1'b0, addr: 0};
      for (int c = COLS - 1; c >= 0; c--) begin
        int w;
        w = word_of(row, c);
        if (damage[w] == 1) err.sbe = 1'b1;
        if (damage[w] == 2) err.dbe = 1'b1;
      end
      // lowest uncorrectable entry, else lowest correctable one
      for (int c = COLS - 1; c >= 0; c--) begin
        if (damage[word_of(row, c)] == (err.dbe ? 2 : 1)) err.addr = (row << CB) | c;
      end
      look_at[cycle+LAT]  = row_now(row);
      err_at[cycle+LAT+1] = err;
      lookups++;
    endtask

    // The head operation executes in this cycle
    static task automatic drive_go();
      op_t go_op;
      go_op  = queue.pop_front();
      mnt_go = 1'b1;
      // an idle lookup port may carry any address, and its rank must not move the operation
      if (RANK) lk_addr = LK_W'({$urandom(), $urandom()});
      if (go_op.kind == MOP_WRITE) begin
        model[go_op.addr]  = go_op.data;
        damage[go_op.addr] = go_op.poison ? 2 : 0;
        writes++;
      end else begin
        go_op.seen_damage     = damage[go_op.addr];
        go_op.seen_data       = model[go_op.addr];
        look_at[cycle+LAT]  = row_now(go_op.addr >> CB);
        ret_at[cycle+LAT+1] = go_op;
        err_at[cycle+LAT+1] = '{
            sbe: go_op.seen_damage == 1,
            dbe: go_op.seen_damage == 2,
            addr: go_op.addr
        };
        reads++;
      end
    endtask

    static task automatic drive_push(input int kind, input int addr, input bit poison, input logic [DATA_W-1:0] data);
      op_t op;
      op.kind    = kind;
      op.addr    = addr;
      op.poison  = poison;
      op.data    = data;
      mop.valid  = 1'b1;
      mop.kind   = 2'(op.kind);
      mop.bank   = BANK_W'(BANK);
      mop.addr   = ADDR_W'(op.addr);
      mop.poison = op.poison;
      mop.data   = WORD_W'(op.data);
      queue.push_back(op);
    endtask

    // a word of the hot rows when they are set, else any word
    static function automatic int random_addr();
      if (hot_rows > 0) return word_of($urandom_range(hot_rows - 1), $urandom_range(COLS - 1));
      return $urandom_range(WORDS - 1);
    endfunction

    // Checks outputs for the accesses of earlier cycles, then drives this one
    static task automatic step(input int push_pct, input int go_pct, input int look_pct, input int read_pct,
                        input int other_pct);
      check_cycle();

      // drive this cycle
      idle_inputs();
      if (queue.size() < MOP_FIFO_DEPTH && $urandom_range(99) < push_pct) begin
        drive_push(($urandom_range(99) < read_pct) ? MOP_READ : MOP_WRITE, random_addr(), $urandom_range(19) == 0,
                   random_word());
      end else if ($urandom_range(99) < other_pct) begin
        mop.valid = 1'b1;
        mop.kind  = MOP_WRITE;
        mop.bank  = BANK_W'(BANK + 1 + $urandom_range(3));
        mop.addr  = ADDR_W'($urandom_range(WORDS - 1));
        mop.data  = {WORD_W / 32{$urandom()}};
      end

      if (queue.size() > (mop.valid && mop.bank == BANK_W'(BANK) ? 1 : 0) && $urandom_range(99) < go_pct) begin
        drive_go();
      end else if ($urandom_range(99) < look_pct) begin
        drive_lookup(random_addr() / COLS);
      end
    endtask

    // Flip bits of one stored word through the backdoor
    static task automatic inject(input int word, input int bits);
      int row;
      int col;
      int first;
      row   = word / COLS;
      col   = word % COLS;
      first = $urandom_range(CODE_W - 1);
      @(negedge clk);
      bw_sim_pkg::flip_id                     = BANK;
      bw_sim_pkg::flip_row                    = row;
      bw_sim_pkg::flip_mask                   = '0;
      bw_sim_pkg::flip_mask[col*CODE_W+first] = 1'b1;
      if (bits == 2) bw_sim_pkg::flip_mask[col*CODE_W+(first+1+$urandom_range(CODE_W-2))%CODE_W] = 1'b1;
      bw_sim_pkg::flip_req = 1'b1;
      @(negedge clk);
      bw_sim_pkg::flip_req = 1'b0;
      if (damage[word] < 2) damage[word] = damage[word] + bits;
      if (damage[word] > 2) damage[word] = 2;
    endtask

    // ======================================================================
    // Phases
    // ======================================================================

    static task automatic phase_init();
      int row;
      idle_inputs();
      init.active = 1'b1;
      init.row    = '0;
      @(negedge clk);

      // quiet return around release
      if (rd_ret.valid !== 1'b0) fail("read return while reset is asserted");
      rst_n = 1'b1;
      #1;
      if (rd_ret.valid !== 1'b0) fail("read return in the cycle of the reset release");
      for (row = 0; row < 2 ** INIT_ROW_W; row++) begin
        init.row = INIT_ROW_W'(row);
        @(negedge clk);
      end
      #1;
      init = '0;
      foreach (model[w]) begin
        model[w]  = '0;
        damage[w] = 0;
      end
      // every row reads as a clean zero word, the first right after the sweep
      drive_lookup(0);
      for (int r = 1; r < DEPTH; r++) begin
        check_cycle();
        idle_inputs();
        drive_lookup(r);
      end
    endtask

    static task automatic drain();
      while (queue.size() > 0) step(0, 100, 0, 0, 0);
      repeat (LAT + 2) step(0, 0, 0, 0, 0);
    endtask

    static task automatic phase_traffic(input int length);
      for (int i = 0; i < length; i += 500) begin
        int push_pct;
        int go_pct;
        int look_pct;
        push_pct = $urandom_range(100);
        go_pct   = $urandom_range(100);
        look_pct = $urandom_range(100);
        repeat (500) step(push_pct, go_pct, look_pct, 30, 20);
      end
      drain();
    endtask

    static function automatic int clean_word();
      int w;
      do w = $urandom_range(WORDS - 1); while (damage[w] != 0);
      return w;
    endfunction

    // Errors stay until a write replaces the word
    static task automatic phase_errors();
      for (int n = 0; n < 80; n++) begin
        drain();
        inject(clean_word(), 1 + $urandom_range(1));
        repeat (40) step(30, 50, 60, 50, 0);
      end
      drain();
    endtask

    // A write between two accesses of its row in adjacent cycles, the first
    // of which must see the old word and the second the new one
    static task automatic phase_adjacent(input int rounds);
      drain();
      for (int n = 0; n < rounds; n++) begin
        int w;
        w = random_addr();
        check_cycle();
        idle_inputs();
        drive_push(MOP_WRITE, w, $urandom_range(9) == 0, random_word());
        check_cycle();
        idle_inputs();
        drive_push(MOP_READ, w, 1'b0, '0);
        drive_lookup(w / COLS);
        check_cycle();
        idle_inputs();
        drive_go();
        check_cycle();
        idle_inputs();
        if ($urandom_range(1)) drive_go();
        else drive_lookup(w / COLS);
        check_cycle();
        idle_inputs();
        if (queue.size() > 0) drive_go();
        else drive_lookup(w / COLS);
      end
      drain();
    endtask

    // A damaged word looked up through a rank add that wraps in its tile. The
    // error event must name the row after the add, and a maintenance read of
    // the word its own address, before a write repairs it.
    static task automatic phase_rank_errors(input int rounds);
      for (int n = 0; n < rounds; n++) begin
        int w;
        int first_wraps;
        drain();
        // every other word near the start of its tile, where a wrap can reach it
        do w = clean_word(); while (n % 2 == 0 && (w / COLS) % RANK_ROWS >= RANK_MAX);
        inject(w, 1 + $urandom_range(1));
        first_wraps = rank_wraps;
        check_cycle();
        idle_inputs();
        drive_lookup(w / COLS, 1'b1);
        if (rank_wraps > first_wraps) rank_error_wraps++;
        repeat (LAT + 2) step(0, 0, 0, 0, 0);
        check_cycle();
        idle_inputs();
        drive_push(MOP_READ, w, 1'b0, '0);
        check_cycle();
        idle_inputs();
        drive_go();
        repeat (LAT + 2) step(0, 0, 0, 0, 0);
        check_cycle();
        idle_inputs();
        drive_push(MOP_WRITE, w, 1'b0, random_word());
        check_cycle();
        idle_inputs();
        drive_go();
        check_cycle();
        idle_inputs();
        drive_lookup(w / COLS, 1'b1);
      end
      drain();
    endtask

    // ======================================================================
    // Named entry of a multi-entry read
    // ======================================================================

    // One lookup of row, then its error event LAT + 1 cycles after the access
    static task automatic order_lookup(input string name, input int row, input bit want_sbe, input bit want_dbe,
                                input int want_addr);
      @(negedge clk);
      idle_inputs();
      lk_en   = 1'b1;
      lk_addr = lookup_address(row);
      @(negedge clk);
      idle_inputs();
      repeat (LAT) @(negedge clk);
      #1;
      if (err_sbe !== want_sbe || err_dbe !== want_dbe || int'(err_addr) != want_addr) begin
        order_errors++;
        fail($sformatf("%s: event %b%b address %0d, want %b%b address %0d", name, err_sbe, err_dbe, err_addr, want_sbe,
                       want_dbe, want_addr));
      end
    endtask

    // Expected addresses follow the rule, uncorrectable entry first
    static task automatic phase_order();
      int row;
      drain();
      order_errors = 0;

      row = 3;
      inject(word_of(row, 0), 1);
      inject(word_of(row, 2), 2);
      order_lookup("correctable entry 0, uncorrectable entry 2", row, 1'b1, 1'b1, row * COLS + 2);

      row = 5;
      inject(word_of(row, 0), 1);
      inject(word_of(row, 1), 2);
      inject(word_of(row, 3), 2);
      order_lookup("correctable entry 0, uncorrectable entries 1 and 3", row, 1'b1, 1'b1, row * COLS + 1);

      row = 6;
      inject(word_of(row, 1), 1);
      inject(word_of(row, 3), 1);
      order_lookup("correctable entries 1 and 3", row, 1'b1, 1'b0, row * COLS + 1);

      row = 9;
      inject(word_of(row, 3), 2);
      order_lookup("uncorrectable entry 3", row, 1'b0, 1'b1, row * COLS + 3);

      repeat (LAT + 2) @(negedge clk);
      $display("named entry: 4 directed lookups, %0d failed", order_errors);
    endtask
  endclass

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    int seed;
    // a bench not selected waits here for a clock that never starts
    if (!selected()) @(posedge clk);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    cycle        = 0;
    errors       = 0;
    lookups      = 0;
    reads        = 0;
    writes       = 0;
    hot_rows     = 0;
    rank_wraps   = 0;
    rank_error_wraps = 0;
    init         = '0;
    bank_bench::idle_inputs();

    begin
      string want;
      string have;
      have = $sformatf("%0d%0d%0d", ST.addr, ST.read, ST.ecc);
      $display("bank %0d: address stages %0d, read stages %0d, correction stage %0d, latency %0d", BANK,
               ST.addr, ST.read, ST.ecc, LAT);
      if ($value$plusargs("stages=%s", want) && want != have) begin
        $fatal(1, "bank %0d has stages %s, the test is for %s", BANK, have, want);
      end
    end

    // the rank add wraps inside the macro tile of the macro rule, in the flop build too
    if (RANK && TILE_ROWS != sram_tile_depth(DEPTH, COLS * CODE_W, COLS)) begin
      $fatal(1, "tile of %0d rows, the macro rule gives %0d", TILE_ROWS, sram_tile_depth(DEPTH, COLS * CODE_W, COLS));
    end

    repeat (3) @(negedge clk);
    bank_bench::phase_init();
    if (COLS >= 4) bank_bench::phase_order();
    bank_bench::phase_adjacent(300);
    bank_bench::phase_traffic(20000);
    bank_bench::phase_errors();

    // a few hot rows, so that accesses of one word meet in the stages
    hot_rows = 2;
    bank_bench::phase_traffic(5000);
    hot_rows = 0;
    bank_bench::phase_traffic(5000);
    if (RANK) begin
      bank_bench::phase_rank_errors(60);
      if (rank_wraps == 0 || rank_error_wraps == 0) bank_bench::fail("no rank add wrapped inside its tile");
    end

    if (errors == 0) begin
      $display("lookups %0d, reads %0d, writes %0d", lookups, reads, writes);
      if (RANK) begin
        $display("rank rows %0d, wrapped adds %0d, of which on damaged rows %0d", RANK_ROWS, rank_wraps,
                 rank_error_wraps);
      end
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
