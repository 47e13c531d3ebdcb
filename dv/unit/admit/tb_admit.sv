// =============================================================================
// tb_admit.sv : admission unit testbench
// =============================================================================

module tb_admit;

  import bw_pkg::*;

  function automatic bw_cfg_t tb_cfg();
    bw_cfg_t cfg;
    cfg                = BW_CFG_MIN;
    cfg.res_fifo_depth = 8;
    return cfg;
  endfunction

  localparam bw_cfg_t CFG = tb_cfg();
  localparam int CREDITS = CFG.res_fifo_depth;
  localparam int WATCHDOG = 200000;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic                   s_valid;
  logic                   s_ready;
  bw_beat_t               s_beat;
  logic                   init_done;
  logic                   admit_en;
  logic                   credit_ret;
  logic                   mslot_req;
  logic     [  BANKS-1:0] mslot_mask;
  logic                   mslot_grant;
  logic     [EPOCH_W-1:0] epoch;
  logic                   hdr_admit;
  logic                   hdr_version;
  bw_slot_t               slot;
  bw_beat_t               beat;
  logic     [EPOCH_W-1:0] slot_epoch;

  always #5 clk = ~clk;

  bw_admit #(
    .CFG   (CFG),
    .beat_t(bw_beat_t)
  ) dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_valid      (s_valid),
    .s_ready      (s_ready),
    .s_beat       (s_beat),
    .init_done_i  (init_done),
    .admit_en_i   (admit_en),
    .credit_ret_i (credit_ret),
    .mslot_req_i  (mslot_req),
    .mslot_mask_i (mslot_mask),
    .mslot_grant_o(mslot_grant),
    .epoch_i      (epoch),
    .hdr_admit_o  (hdr_admit),
    .hdr_version_o(hdr_version),
    .slot_o       (slot),
    .beat_o       (beat),
    .epoch_o      (slot_epoch)
  );

  // ===========================================================================
  // Reference model state
  // ===========================================================================

  int                     cycle;
  int                     last_grant;
  int                     credits_model;
  int                     errors;
  int                     admits;
  int                     grants;
  int                     return_at     [$];
  bit                     exp_hdr;
  bit                     exp_maint;
  bit                     exp_version;
  bw_beat_t               exp_beat;
  logic     [EPOCH_W-1:0] exp_epoch;
  logic     [  BANKS-1:0] exp_mask;
  int                     grant_cycles  [$];
  bit                     held;

  // stimulus knobs
  int                     valid_pct;
  int                     req_pct;
  int                     return_min;
  int                     return_span;
  bit                     returns_on;

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  function automatic bw_beat_t random_beat();
    bw_beat_t b;
    for (int i = 0; i < $bits(bw_beat_t); i += 32) begin
      b[i+:32] = $urandom();
    end
    return b;
  endfunction

  // ===========================================================================
  // One clock: drive, check the handshake, check the registered outputs
  // ===========================================================================

  task automatic step();
    bit want_ready;
    bit want_grant;
    bit steal_ok;
    bit handshake;

    @(negedge clk);

    // Drive: a header stays offered until accepted
    if (!held) begin
      s_valid = ($urandom_range(99) < valid_pct);
      s_beat  = random_beat();
    end
    mslot_req  = ($urandom_range(99) < req_pct);
    mslot_mask = BANKS'({$urandom(), $urandom(), $urandom()}) & ((BANKS'(1) << NUM_BANKS) - 1'b1);
    epoch      = EPOCH_W'($urandom());
    credit_ret = 1'b0;
    if (returns_on && return_at.size() > 0 && return_at[0] <= cycle) begin
      credit_ret = 1'b1;
      void'(return_at.pop_front());
    end
    #1;

    // Model of the admission rule
    steal_ok   = (cycle - last_grant) >= 16;
    want_ready = rst_n && init_done && admit_en && (credits_model > 0) && !(mslot_req && steal_ok);
    want_grant = rst_n && init_done && mslot_req && !(s_valid && want_ready);
    handshake  = s_valid && want_ready;
    held       = s_valid && !want_ready;

    if (s_ready !== want_ready) fail($sformatf("s_ready %b, model %b", s_ready, want_ready));
    if (mslot_grant !== want_grant) fail($sformatf("grant %b, model %b", mslot_grant, want_grant));
    if (hdr_admit !== handshake) fail("hdr_admit disagrees with the handshake");
    if (handshake && hdr_version !== epoch[0]) fail("hdr_version is not epoch bit 0");

    exp_hdr     = handshake;
    exp_maint   = want_grant;
    exp_version = handshake && epoch[0];
    exp_mask    = want_grant ? mslot_mask : '0;
    if (handshake) begin
      exp_beat  = s_beat;
      exp_epoch = epoch;
      admits++;
      return_at.push_back(cycle + return_min + $urandom_range(return_span));
    end
    if (want_grant) begin
      last_grant = cycle;
      grants++;
      grant_cycles.push_back(cycle);
    end
    credits_model = credits_model - int'(handshake) + int'(credit_ret);

    @(posedge clk);
    #1;
    if (rst_n) begin
      if (slot.hdr !== exp_hdr || slot.maint !== exp_maint) fail("slot kind wrong");
      if (slot.version !== exp_version) fail("slot version wrong");
      if (slot.mask !== exp_mask) fail("slot mask wrong");
      if (exp_hdr && (beat !== exp_beat || slot_epoch !== exp_epoch)) fail("beat or epoch wrong");
    end
    cycle++;
  endtask

  task automatic run(input int length);
    repeat (length) step();
  endtask

  // ===========================================================================
  // Phases
  // ===========================================================================

  task automatic phase_reset();
    s_valid    = 1'b1;
    s_beat     = random_beat();
    init_done  = 1'b1;
    admit_en   = 1'b1;
    mslot_req  = 1'b1;
    credit_ret = 1'b0;
    repeat (5) begin
      @(negedge clk);
      #1;
      if (s_ready !== 1'b0) fail("s_ready high in reset");
      if (mslot_grant !== 1'b0) fail("grant in reset");
    end
    s_valid = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic phase_init_wait();
    int prior;
    init_done  = 1'b0;
    valid_pct  = 100;
    req_pct    = 100;
    returns_on = 1'b1;
    prior      = admits + grants;
    run(40);
    if (admits + grants != prior) fail("transfer before init_done");
    init_done = 1'b1;
  endtask

  task automatic phase_idle_grants();
    int prior;
    valid_pct = 0;
    req_pct   = 100;
    admit_en  = 1'b0;
    run(4);
    prior = grants;
    run(64);
    if (grants - prior != 64) fail($sformatf("idle input gave %0d grants in 64 cycles", grants - prior));
    admit_en = 1'b1;
  endtask

  task automatic phase_slot_rule();
    int first;
    int before_grants;
    int before_admits;
    valid_pct   = 100;
    req_pct     = 100;
    return_min  = 1;
    return_span = 0;
    run(40);
    grant_cycles.delete();
    before_grants = grants;
    before_admits = admits;
    run(16 * 50);
    if (grants - before_grants != 50) fail($sformatf("%0d grants in 800 busy cycles, want 50", grants - before_grants));
    if (admits - before_admits != 750)
      fail($sformatf("%0d admits in 800 busy cycles, want 750", admits - before_admits));
    first = grant_cycles.pop_front();
    while (grant_cycles.size() > 0) begin
      if (grant_cycles[0] - first != 16) fail($sformatf("grants %0d cycles apart", grant_cycles[0] - first));
      first = grant_cycles.pop_front();
    end
  endtask

  task automatic phase_credits();
    int prior;
    valid_pct  = 100;
    req_pct    = 0;
    returns_on = 1'b0;
    run(20);
    // all credits are out now and none come back
    if (credits_model != 0) fail("credits not exhausted");
    prior = admits;
    run(50);
    if (admits != prior) fail("admission without a credit");
    returns_on = 1'b1;
    run(50);
    if (admits == prior) fail("admission did not resume after credit return");
  endtask

  task automatic phase_mixed(input int length);
    for (int i = 0; i < length; i += 200) begin
      valid_pct   = $urandom_range(100);
      req_pct     = $urandom_range(100);
      return_min  = $urandom_range(1, 12);
      return_span = $urandom_range(20);
      admit_en    = ($urandom_range(9) != 0);
      run(200);
    end
    returns_on = 1'b1;
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    cycle         = 0;
    held          = 1'b0;
    last_grant    = -1000;
    credits_model = CREDITS;
    errors        = 0;
    admits        = 0;
    grants        = 0;
    valid_pct     = 0;
    req_pct       = 0;
    return_min    = 1;
    return_span   = 4;
    returns_on    = 1'b1;
    mslot_mask    = '0;
    epoch         = '0;

    phase_reset();
    phase_init_wait();
    phase_idle_grants();
    phase_slot_rule();
    phase_credits();
    phase_mixed(20000);

    if (errors == 0) begin
      $display("admits %0d grants %0d", admits, grants);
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
