// =============================================================================
// tb_resolve.sv : route selection and final resolution testbench
// =============================================================================

module tb_resolve;

  import bw_pkg::*;

  localparam bw_cfg_t CFG = BW_CFG_DEFAULT;
  localparam int WATCHDOG = 400000;

  // ===========================================================================
  // Devices under test
  // ===========================================================================

  logic          clk = 1'b0;
  logic          rst_n = 1'b0;

  bw_slot_t      rs_slot_next;
  bw_lpm_out_t   rs_lpm_next;
  bw_slot_t      rs_slot_in;
  bw_meta_t      rs_meta;
  bw_lpm_out_t   rs_lpm;
  bw_em_out_t    rs_em;
  bw_slot_t      rs_slot_out;
  bw_route_sel_t rs_route;

  bw_slot_t      fn_slot_in;
  bw_meta_t      fn_meta;
  bw_ecmp_out_t  fn_ecmp;
  bw_acl_out_t   fn_acl;
  logic          res_valid;
  logic          res_version;
  bw_result_t    res;
  bw_stat_evt_t  stat;

  always #5 clk = ~clk;

  bw_route_sel #(
      .CFG        (CFG),
      .lpm_out_t  (bw_lpm_out_t),
      .em_out_t   (bw_em_out_t),
      .route_sel_t(bw_route_sel_t)
  ) u_route_sel (
      .clk    (clk),
      .rst_n  (rst_n),
      .meta_i (rs_meta),
      .em_i   (rs_em),
      .slot_i (rs_slot_in),
      .lpm_i  (rs_lpm),
      .slot_o (rs_slot_out),
      .route_o(rs_route)
  );

  bw_resolve #(
      .CFG       (CFG),
      .ecmp_out_t(bw_ecmp_out_t),
      .acl_out_t (bw_acl_out_t),
      .result_t  (bw_result_t)
  ) u_resolve (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot_i       (fn_slot_in),
      .meta_i       (fn_meta),
      .ecmp_i       (fn_ecmp),
      .acl_i        (fn_acl),
      .res_valid_o  (res_valid),
      .res_version_o(res_version),
      .res_o        (res),
      .stat_o       (stat)
  );

  // ===========================================================================
  // Reference models
  // ===========================================================================

  function automatic bw_route_sel_t route_model(input bw_meta_t meta, input bw_lpm_out_t lpm,
                                                input bw_em_out_t em);
    /* verilator no_inline_task */
    bw_route_sel_t r;
    r = '0;
    if (meta.exc == EXC_NONE) begin
      case (1'b1)
        em.flow_hit: begin
          r.src   = SRC_FLOW;
          r.route = em.flow_route;
        end
        em.host_hit: begin
          r.src   = SRC_HOST;
          r.route = em.host_route;
        end
        lpm.hit: begin
          r.src   = SRC_LPM;
          r.route = lpm.route;
        end
        meta.vrf_default.valid: begin
          r.src   = SRC_DEFAULT;
          r.route = meta.vrf_default;
        end
        default: r.src = SRC_NONE;
      endcase
    end
    if (lpm.err.dbe && em.err.dbe) begin
      r.err = (em.err.bank < lpm.err.bank) ? em.err : lpm.err;
    end else if (lpm.err.dbe) begin
      r.err = lpm.err;
    end else if (em.err.dbe) begin
      r.err = em.err;
    end
    return r;
  endfunction

  function automatic bw_result_t final_model(input bw_meta_t meta, input bw_ecmp_out_t ecmp,
                                             input bw_acl_out_t acl, output bit rule_hit);
    /* verilator no_inline_task */
    bw_result_t r;
    int         bank;
    r        = '0;
    rule_hit = 1'b0;
    r.port   = meta.port;
    r.epoch  = meta.epoch;
    r.hash   = meta.hash;
    bank     = 1 << BANK_W;
    if (meta.kb_dbe) bank = int'(meta.kb_dbe_bank);
    if (ecmp.err.dbe && int'(ecmp.err.bank) < bank) bank = int'(ecmp.err.bank);
    if (acl.err.dbe && int'(acl.err.bank) < bank) bank = int'(acl.err.bank);

    if (bank < (1 << BANK_W)) begin
      r.action   = ACT_PUNT;
      r.exc      = EXC_ECC;
      r.ecc_bank = BANK_W'(bank);
      return r;
    end

    if (meta.exc != EXC_NONE) begin
      r.action    = meta.exc_action;
      r.exc       = meta.exc;
      r.exc_inner = meta.exc_inner;
      r.qos       = meta.def_qos;
      return r;
    end

    r.route_src = ecmp.src;
    r.ecmp_v    = ecmp.ecmp_v;
    r.group     = ecmp.group;
    r.member    = ecmp.member;
    r.nh_v      = ecmp.nh_v;
    r.nh        = ecmp.nh;
    r.action    = acl.hit ? acl.action : meta.def_action;
    r.qos       = acl.hit ? acl.qos : meta.def_qos;
    r.rule_v    = acl.hit;
    r.rule      = acl.hit ? acl.rule : '0;
    rule_hit    = acl.hit;
    if (r.action == ACT_REDIRECT) begin
      r.nh_v = 1'b1;
      r.nh   = acl.hit ? acl.nh : meta.def_nh;
    end
    if (!r.nh_v && (r.action == ACT_PERMIT || r.action == ACT_MIRROR)) begin
      r.action = ACT_PUNT;
    end
    return r;
  endfunction

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================

  function automatic logic [255:0] random_bits();
    /* verilator no_inline_task */
    return {
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    };
  endfunction

  function automatic bw_slot_t random_slot();
    /* verilator no_inline_task */
    bw_slot_t s;
    int       kind;
    s    = bw_slot_t'({$urandom(), $urandom(), $urandom()});
    kind = $urandom_range(9);
    s.hdr   = (kind < 7);
    s.maint = (kind == 7);
    return s;
  endfunction

  function automatic bw_err_t random_err(input bit dbe);
    /* verilator no_inline_task */
    bw_err_t e;
    e.dbe  = dbe;
    e.bank = BANK_W'($urandom_range(NUM_BANKS - 1));
    return e;
  endfunction

  function automatic bw_meta_t random_meta(input bit exc);
    /* verilator no_inline_task */
    bw_meta_t m;
    m = bw_meta_t'(random_bits());
    m.exc = exc ? EXC_W'($urandom_range(int'(EXC_MAC), int'(EXC_IP_VER))) : '0;
    m.kb_dbe = 1'b0;
    m.kb_dbe_bank = BANK_W'($urandom_range(1) ? BK_PROFILE : BK_VRF);
    m.exc_action = 3'($urandom_range(4));
    m.def_action = 3'($urandom_range(4));
    return m;
  endfunction

  // ===========================================================================
  // Drivers and checks
  // ===========================================================================

  typedef struct {
    bw_slot_t      slot;
    bw_route_sel_t route;
  } route_exp_t;

  typedef struct {
    logic       hdr;
    logic       version;
    bw_result_t res;
    bit         rule_hit;
  } final_exp_t;

  route_exp_t route_q       [$];
  final_exp_t final_q       [$];
  int         errors;
  int         route_checked;
  int         final_checked;
  int         row_hits      [string];

  // The slot and the LPM result reach route selection a cycle after the
  // metadata and the EM result, and the route is out in that same cycle.
  task automatic drive_route(input bw_slot_t s, input bw_meta_t meta, input bw_lpm_out_t lpm,
                             input bw_em_out_t em);
    rs_slot_next = s;
    rs_meta      = meta;
    rs_lpm_next  = lpm;
    rs_em        = em;
    route_q.push_back('{slot: s, route: route_model(meta, lpm, em)});
  endtask

  task automatic drive_final(input bw_slot_t s, input bw_meta_t meta, input bw_ecmp_out_t ecmp,
                             input bw_acl_out_t acl);
    final_exp_t x;
    fn_slot_in = s;
    fn_meta    = meta;
    fn_ecmp    = ecmp;
    fn_acl     = acl;
    x.hdr      = s.hdr;
    x.version  = s.version;
    x.res      = final_model(meta, ecmp, acl, x.rule_hit);
    final_q.push_back(x);
  endtask

  always @(posedge clk) begin
    rs_slot_in <= rs_slot_next;
    rs_lpm     <= rs_lpm_next;
  end

  // outputs of the previous cycle's inputs, sampled before the edge moves them
  always @(posedge clk) begin
    route_exp_t rx;
    final_exp_t fx;
    if (rst_n && route_q.size() > 1) begin
      rx = route_q.pop_front();
      if (rs_slot_out != rx.slot) begin
        errors++;
        $error("route slot %0h, want %0h", rs_slot_out, rx.slot);
      end
      if (rx.slot.hdr) begin
        route_checked++;
        if (rs_route != rx.route) begin
          errors++;
          $error("route %0h, want %0h", rs_route, rx.route);
        end
      end
    end
    if (rst_n && final_q.size() > 1) begin
      fx = final_q.pop_front();
      if (res_valid != fx.hdr || stat.valid != fx.hdr) begin
        errors++;
        $error("res_valid %0b stat.valid %0b, want %0b", res_valid, stat.valid, fx.hdr);
      end
      if (fx.hdr) begin
        final_checked++;
        if (res_version != fx.version) begin
          errors++;
          $error("res_version %0b, want %0b", res_version, fx.version);
        end
        if (res != fx.res) begin
          errors++;
          $error("result %0h, want %0h", res, fx.res);
        end
        if (stat.exc != fx.res.exc || stat.rule_hit != fx.rule_hit || stat.rule != fx.res.rule
            || stat.action != fx.res.action) begin
          errors++;
          $error("stat exc %0d hit %0b rule %0d action %0d, want %0d %0b %0d %0d", stat.exc,
                 stat.rule_hit, stat.rule, stat.action, fx.res.exc, fx.rule_hit, fx.res.rule,
                 fx.res.action);
        end
      end
    end
  end

  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  // every row of the route priority: exception, flow, host, LPM, VRF default
  task automatic test_route_table(input int repeats);
    bw_meta_t    meta;
    bw_lpm_out_t lpm;
    bw_em_out_t  em;
    bw_slot_t    s;
    for (int n = 0; n < repeats; n++) begin
      for (int row = 0; row < 32; row++) begin
        for (int err = 0; err < 4; err++) begin
          s                      = random_slot();
          s.hdr                  = 1'b1;
          s.maint                = 1'b0;
          meta                   = random_meta(row[4]);
          meta.vrf_default.valid = row[0];
          lpm                    = bw_lpm_out_t'(random_bits());
          lpm.hit                = row[1];
          lpm.err                = random_err(err[0]);
          em                     = bw_em_out_t'(random_bits());
          em.host_hit            = row[2];
          em.flow_hit            = row[3];
          em.err                 = random_err(err[1]);
          if (n == 0 && err == 3) em.err.bank = lpm.err.bank;
          drive_route(s, meta, lpm, em);
          drive_final('0, meta, '0, '0);
          tick();
        end
      end
    end
  endtask

  // every row of the final priority: error sources, exception, ACL hit,
  // action and next hop
  task automatic test_final_table(input int repeats);
    bw_meta_t     meta;
    bw_ecmp_out_t ecmp;
    bw_acl_out_t  acl;
    bw_slot_t     s;
    for (int n = 0; n < repeats; n++) begin
      for (int errs = 0; errs < 8; errs++) begin
        for (int exc = 0; exc < 2; exc++) begin
          for (int hit = 0; hit < 2; hit++) begin
            for (int action = 0; action < 8; action++) begin
              for (int nh = 0; nh < 2; nh++) begin
                s           = random_slot();
                s.hdr       = 1'b1;
                s.maint     = 1'b0;
                meta        = random_meta(exc[0]);
                meta.kb_dbe = errs[0];
                ecmp        = bw_ecmp_out_t'(random_bits());
                ecmp.nh_v   = nh[0];
                ecmp.err    = random_err(errs[1]);
                acl         = bw_acl_out_t'(random_bits());
                acl.hit     = hit[0];
                acl.err     = random_err(errs[2]);
                if (hit[0]) begin
                  acl.action = 3'(action);
                end else begin
                  meta.def_action = 3'(action);
                end
                drive_route('0, meta, '0, '0);
                drive_final(s, meta, ecmp, acl);
                tick();
              end
            end
          end
        end
      end
    end
  endtask

  // random slots of every kind through both units
  task automatic test_random(input int cycles);
    bw_meta_t     meta;
    bw_ecmp_out_t ecmp;
    bw_acl_out_t  acl;
    bw_lpm_out_t  lpm;
    bw_em_out_t   em;
    for (int n = 0; n < cycles; n++) begin
      meta = random_meta($urandom_range(3) == 0);
      meta.kb_dbe = ($urandom_range(7) == 0);
      lpm = bw_lpm_out_t'(random_bits());
      lpm.err.dbe = ($urandom_range(7) == 0);
      em = bw_em_out_t'(random_bits());
      em.err.dbe = ($urandom_range(7) == 0);
      ecmp = bw_ecmp_out_t'(random_bits());
      ecmp.err.dbe = ($urandom_range(7) == 0);
      acl = bw_acl_out_t'(random_bits());
      acl.err.dbe = ($urandom_range(7) == 0);
      drive_route(random_slot(), meta, lpm, em);
      drive_final(random_slot(), meta, ecmp, acl);
      tick();
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int    seed;
    string test;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "tables";
    void'($urandom(seed));

    errors        = 0;
    route_checked = 0;
    final_checked = 0;
    rs_slot_next  = '0;
    rs_meta       = '0;
    rs_lpm_next   = '0;
    rs_em         = '0;
    fn_slot_in    = '0;
    fn_meta       = '0;
    fn_ecmp       = '0;
    fn_acl        = '0;

    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    tick();

    case (test)
      "tables": begin
        test_route_table(8);
        test_final_table(4);
      end
      "random": test_random(50000);
      default:  $fatal(1, "unknown test %s", test);
    endcase

    // flush the last inputs through
    drive_route('0, '0, '0, '0);
    drive_final('0, '0, '0, '0);
    tick();
    tick();

    if (route_checked == 0 || final_checked == 0) begin
      errors++;
      $error("nothing checked");
    end
    $display("%s: %0d routes and %0d results checked", test, route_checked, final_checked);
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
