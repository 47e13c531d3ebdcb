// =============================================================================
// tb_hdr_parse.sv : header parser unit testbench
// =============================================================================

module tb_hdr_parse;

  import bw_pkg::*;

  localparam int FIELDS_W = $bits(bw_fields_t);
  localparam int LATENCY = LAT_PARSE;
  localparam int MAX_CASES = 4096;
  localparam int HISTORY = 16;
  localparam int WATCHDOG = 2_000_000;
  localparam int NO_HOLE = 255;
  localparam int MIN_ETH = 14;
  localparam int MIN_V4 = 34;
  localparam int MIN_V6 = 54;
  localparam int MIN_ICMP = 38;
  localparam int MIN_UDP = 42;
  localparam int MIN_VXLAN = 50;
  localparam int MIN_INNER = 64;
  localparam int MIN_INNER_IP = 84;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic      clk = 1'b0;
  logic      rst_n = 1'b0;
  bw_slot_t  slot_i;
  bw_beat_t  beat_i;
  bw_slot_t  slot_o;
  bw_parse_t parse_o;

  always #5 clk = ~clk;

  bw_hdr_parse #(
      .CFG    (BW_CFG_DEFAULT),
      .beat_t (bw_beat_t),
      .parse_t(bw_parse_t)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .slot_i (slot_i),
      .beat_i (beat_i),
      .slot_o (slot_o),
      .parse_o(parse_o)
  );

  // ===========================================================================
  // Corpus
  // ===========================================================================

  typedef struct {
    logic [PORT_W-1:0]    port;
    logic [PKT_LEN_W-1:0] pkt_len;
    logic [MAC_ERR_W-1:0] mac_err;
    int                   keep_count;
    int                   keep_hole;
    logic [HDR_W-1:0]     data;
    bw_parse_t            expected;
    string                name;
  } case_t;

  case_t cases[MAX_CASES];
  int    num_cases;

  task automatic load_corpus(input string path);
    int                   fd;
    int                   got;
    string                line;
    int                   port;
    int                   pkt_len;
    int                   mac_err;
    int                   keep_count;
    int                   keep_hole;
    logic  [   HDR_W-1:0] data;
    int                   outer_exc;
    int                   inner_exc;
    int                   steps;
    int                   vxlan_v;
    logic  [        23:0] vni;
    logic  [FIELDS_W-1:0] outer;
    logic  [FIELDS_W-1:0] inner;
    string                name;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open corpus %s", path);
    end
    num_cases = 0;
    while (!$feof(
        fd
    )) begin
      line = "";
      got  = $fgets(line, fd);
      if (got == 0 || line.len() < 2 || line[0] == "#") begin
        continue;
      end
      got = $sscanf(
          line,
          "%d %d %d %d %d %h %d %d %d %d %h %h %h %s",
          port,
          pkt_len,
          mac_err,
          keep_count,
          keep_hole,
          data,
          outer_exc,
          inner_exc,
          steps,
          vxlan_v,
          vni,
          outer,
          inner,
          name
      );
      if (got != 14) begin
        $fatal(1, "corpus line %0d malformed (%0d items)", num_cases + 1, got);
      end
      if (num_cases == MAX_CASES) begin
        $fatal(1, "corpus larger than %0d headers", MAX_CASES);
      end
      cases[num_cases].port               = PORT_W'(port);
      cases[num_cases].pkt_len            = PKT_LEN_W'(pkt_len);
      cases[num_cases].mac_err            = MAC_ERR_W'(mac_err);
      cases[num_cases].keep_count         = keep_count;
      cases[num_cases].keep_hole          = keep_hole;
      cases[num_cases].data               = data;
      cases[num_cases].expected           = '0;
      cases[num_cases].expected.outer     = outer;
      cases[num_cases].expected.inner     = inner;
      cases[num_cases].expected.vxlan_v   = vxlan_v[0];
      cases[num_cases].expected.vni       = vni;
      cases[num_cases].expected.outer_exc = EXC_W'(outer_exc);
      cases[num_cases].expected.inner_exc = EXC_W'(inner_exc);
      cases[num_cases].expected.steps     = 4'(steps);
      cases[num_cases].expected.port      = PORT_W'(port);
      cases[num_cases].expected.pkt_len   = PKT_LEN_W'(pkt_len);
      cases[num_cases].name               = name;
      num_cases++;
    end
    $fclose(fd);
    if (num_cases == 0) begin
      $fatal(1, "corpus %s is empty", path);
    end
  endtask

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================

  int unsigned seed;
  int          errors;

  function automatic logic [7:0] rand_byte();
    return 8'($urandom);
  endfunction

  function automatic logic [HDR_BYTES-1:0] keep_mask(input int count, input int hole);
    logic [HDR_BYTES-1:0] keep;
    keep = '0;
    for (int i = 0; i < HDR_BYTES; i++) begin
      keep[i] = (i < count) && (i != hole);
    end
    return keep;
  endfunction

  // bytes neither marked by keep nor below the packet length carry garbage
  function automatic logic [HDR_W-1:0] fill_absent(
      input logic [HDR_W-1:0] data, input logic [HDR_BYTES-1:0] keep, input int pkt_len);
    logic [HDR_W-1:0] result;
    result = data;
    for (int i = 0; i < HDR_BYTES; i++) begin
      if (!keep[i] && i >= pkt_len) begin
        result[8*i+:8] = rand_byte();
      end
    end
    return result;
  endfunction

  function automatic bw_slot_t rand_slot(input logic hdr, input logic maint);
    bw_slot_t slot;
    slot.hdr     = hdr;
    slot.maint   = maint;
    slot.version = 1'($urandom);
    slot.mask    = {$urandom, $urandom};
    return slot;
  endfunction

  function automatic bw_beat_t rand_beat();
    bw_beat_t beat;
    for (int i = 0; i < HDR_W / 32; i++) begin
      beat.data[32*i+:32] = $urandom;
    end
    beat.keep = {$urandom, $urandom, $urandom, $urandom};
    beat.user = bw_tuser_t'(TUSER_W'($urandom));
    return beat;
  endfunction

  // ===========================================================================
  // Result checks
  // ===========================================================================

  // one field with its valid bit, printed as {valid, value}
  task automatic diff(input string name, input string what, input logic [128:0] got,
                      input logic [128:0] exp);
    if (got !== exp) begin
      $error("%s %s got %0h expected %0h", name, what, got, exp);
    end
  endtask

  task automatic compare_fields(input string name, input string side, input bw_fields_t got,
                                input bw_fields_t exp);
    diff(name, {side, " dmac"}, {got.dmac_v, got.dmac}, {exp.dmac_v, exp.dmac});
    diff(name, {side, " smac"}, {got.smac_v, got.smac}, {exp.smac_v, exp.smac});
    diff(name, {side, " vlan0"}, {got.vlan0_v, got.vlan0_tci}, {exp.vlan0_v, exp.vlan0_tci});
    diff(name, {side, " vlan1"}, {got.vlan1_v, got.vlan1_tci}, {exp.vlan1_v, exp.vlan1_tci});
    diff(name, {side, " etype"}, {got.etype_v, got.etype}, {exp.etype_v, exp.etype});
    diff(name, {side, " ipv4 ipv6"}, {got.ipv4, got.ipv6}, {exp.ipv4, exp.ipv6});
    diff(name, {side, " src"}, {got.src_v, got.src}, {exp.src_v, exp.src});
    diff(name, {side, " dst"}, {got.dst_v, got.dst}, {exp.dst_v, exp.dst});
    diff(name, {side, " proto"}, {got.proto_v, got.proto}, {exp.proto_v, exp.proto});
    diff(name, {side, " dscp"}, {got.dscp_v, got.dscp}, {exp.dscp_v, exp.dscp});
    diff(name, {side, " ttl"}, {got.ttl_v, got.ttl}, {exp.ttl_v, exp.ttl});
    diff(name, {side, " frag"}, {got.frag_v, got.is_frag, got.frag_off, got.frag_mf}, {
         exp.frag_v, exp.is_frag, exp.frag_off, exp.frag_mf});
    diff(name, {side, " ext_count"}, 129'(got.ext_count), 129'(exp.ext_count));
    diff(name, {side, " sport"}, {got.sport_v, got.sport}, {exp.sport_v, exp.sport});
    diff(name, {side, " dport"}, {got.dport_v, got.dport}, {exp.dport_v, exp.dport});
    diff(name, {side, " tcp_flags"}, {got.tcp_flags_v, got.tcp_flags}, {
         exp.tcp_flags_v, exp.tcp_flags});
    diff(name, {side, " icmp"}, {got.icmp_v, got.icmp_type, got.icmp_code}, {
         exp.icmp_v, exp.icmp_type, exp.icmp_code});
  endtask

  task automatic compare_result(input string name, input bw_parse_t got, input bw_parse_t exp);
    if (got === exp) begin
      return;
    end
    errors++;
    compare_fields(name, "outer", got.outer, exp.outer);
    compare_fields(name, "inner", got.inner, exp.inner);
    diff(name, "vxlan", {got.vxlan_v, got.vni}, {exp.vxlan_v, exp.vni});
    diff(name, "outer_exc", 129'(got.outer_exc), 129'(exp.outer_exc));
    diff(name, "inner_exc", 129'(got.inner_exc), 129'(exp.inner_exc));
    diff(name, "steps", 129'(got.steps), 129'(exp.steps));
    diff(name, "port pkt_len", {got.port, got.pkt_len}, {exp.port, exp.pkt_len});
  endtask

  function automatic logic any_valid(input bw_fields_t f);
    return f.dmac_v || f.smac_v || f.vlan0_v || f.vlan1_v || f.etype_v || f.ipv4 || f.ipv6
        || f.src_v || f.dst_v || f.proto_v || f.dscp_v || f.ttl_v || f.frag_v || f.sport_v
        || f.dport_v || f.tcp_flags_v || f.icmp_v || (f.ext_count != '0);
  endfunction

  function automatic logic legal_exc(input logic [EXC_W-1:0] code);
    return code <= EXC_W'(EXC_IP_VER);
  endfunction

  // Invariants that hold for any input, random bytes included.
  task automatic check_structure(input string name, input bw_parse_t got, input bw_beat_t beat);
    int   present;
    logic keep_ok;
    present = (int'(beat.user.pkt_len) > HDR_BYTES) ? HDR_BYTES : int'(beat.user.pkt_len);
    keep_ok = beat.keep == keep_mask(present, NO_HOLE);

    if ($isunknown(got)) begin
      errors++;
      $error("%s result has unknown bits", name);
    end
    if (got.port !== beat.user.port || got.pkt_len !== beat.user.pkt_len) begin
      errors++;
      $error("%s port/pkt_len not echoed", name);
    end
    if (!legal_exc(got.outer_exc) || !legal_exc(got.inner_exc) || got.steps > 4'd8) begin
      errors++;
      $error("%s illegal code or step count %0d/%0d/%0d", name, got.outer_exc, got.inner_exc,
             got.steps);
    end
    if (beat.user.mac_err != '0 || !keep_ok) begin
      if (got.outer_exc !== ((beat.user.mac_err != '0) ? EXC_W'(EXC_MAC) : EXC_W'(EXC_KEEP))
          || got.steps != '0 || any_valid(
              got.outer
          ) || any_valid(
              got.inner
          ) || got.vxlan_v) begin
        errors++;
        $error("%s MAC or keep error not applied first", name);
      end
    end
    if (got.outer_exc != '0 && (got.inner_exc != '0 || any_valid(got.inner))) begin
      errors++;
      $error("%s inner walk after an outer exception", name);
    end
    if ((any_valid(
            got.inner
        ) || got.vxlan_v || got.inner_exc != '0) &&
            !(got.outer.dport_v && got.outer.dport == 16'd4789)) begin
      errors++;
      $error("%s inner result without VXLAN", name);
    end
    if ((got.outer.dmac_v && present < MIN_ETH) || (got.outer.ipv4 && present < MIN_V4)
        || (got.outer.ipv6 && present < MIN_V6) || (got.outer.icmp_v && present < MIN_ICMP)
        || (got.outer.sport_v && present < MIN_UDP) || (got.vxlan_v && present < MIN_VXLAN)
        || (got.inner.dmac_v && present < MIN_INNER)
        || (got.inner.ipv4 && present < MIN_INNER_IP)) begin
      errors++;
      $error("%s field valid past the present bytes (%0d)", name, present);
    end
    if ((got.outer.ipv4 && got.outer.ipv6)
        || (got.outer.frag_v != (got.outer.ipv4 || got.outer.ipv6))
        || ((got.outer.sport_v || got.outer.icmp_v) && !got.outer.proto_v)
        || (got.outer.src_v && !got.outer.etype_v)) begin
      errors++;
      $error("%s inconsistent outer valid bits", name);
    end
  endtask

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  typedef struct {
    bw_slot_t slot;
    bw_beat_t beat;
    int       index;  // corpus entry, or -1 for random bytes
    int       pair;   // stress pair number, -1 when unpaired
  } sent_t;

  sent_t     sent            [HISTORY];
  longint    cycle;
  int        headers_checked;
  bw_parse_t pair_result     [int];

  task automatic check_outputs();
    sent_t ref_sent;
    string name;
    if (cycle < LATENCY) begin
      return;
    end
    ref_sent = sent[int'((cycle-LATENCY)%HISTORY)];
    if (slot_o !== ref_sent.slot) begin
      errors++;
      $error("cycle %0d slot_o %h, expected %h sent %0d cycles earlier", cycle, slot_o,
             ref_sent.slot, LATENCY);
      return;
    end
    if (!slot_o.hdr) begin
      return;
    end
    headers_checked++;
    name = (ref_sent.index >= 0) ? cases[ref_sent.index].name : "random";
    if (ref_sent.pair >= 0) begin
      name = $sformatf("%s(pair %0d)", name, ref_sent.pair);
      check_structure(name, parse_o, ref_sent.beat);
      if (pair_result.exists(ref_sent.pair)) begin
        if (parse_o !== pair_result[ref_sent.pair]) begin
          errors++;
          $error("%s result depends on bytes outside the packet", name);
          compare_result(name, parse_o, pair_result[ref_sent.pair]);
        end
        pair_result.delete(ref_sent.pair);
      end else begin
        pair_result[ref_sent.pair] = parse_o;
      end
    end else begin
      check_structure(name, parse_o, ref_sent.beat);
      compare_result(name, parse_o, cases[ref_sent.index].expected);
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  task automatic drive(input bw_slot_t slot, input bw_beat_t beat, input int index, input int pair);
    slot_i = slot;
    beat_i = beat;
    sent[int'(cycle%HISTORY)] = '{slot: slot, beat: beat, index: index, pair: pair};
  endtask

  function automatic bw_beat_t corpus_beat(input int index);
    bw_beat_t beat;
    beat.keep         = keep_mask(cases[index].keep_count, cases[index].keep_hole);
    beat.data         = fill_absent(cases[index].data, beat.keep, int'(cases[index].pkt_len));
    beat.user.mac_err = cases[index].mac_err;
    beat.user.pkt_len = cases[index].pkt_len;
    beat.user.port    = cases[index].port;
    return beat;
  endfunction

  // random bytes, or a corpus header with a few bytes and the length disturbed
  function automatic bw_beat_t stress_beat(output int index);
    bw_beat_t beat;
    int       present;
    int       flips;
    int       pick;
    pick = $urandom_range(0, 99);
    if (pick < 30) begin
      index = -1;
      beat  = rand_beat();
      if ($urandom_range(0, 3) == 0) begin
        beat.data[8*16+:16] = 16'h0081;
      end
      case ($urandom_range(
          0, 4
      ))
        0: beat.data[8*12+:16] = 16'h0008;
        1: beat.data[8*12+:16] = 16'hDD86;
        2: beat.data[8*12+:16] = 16'h0081;
        3: beat.data[8*12+:16] = 16'hA888;
        default: ;
      endcase
      beat.user.pkt_len = ($urandom_range(0, 3) == 0) ? PKT_LEN_W'($urandom) :
          PKT_LEN_W'($urandom_range(0, 200));
    end else begin
      index = $urandom_range(0, num_cases - 1);
      beat  = corpus_beat(index);
      flips = $urandom_range(0, 4);
      for (int i = 0; i < flips; i++) begin
        beat.data[8*$urandom_range(0, 99)+:8] = rand_byte();
      end
      if ($urandom_range(0, 3) == 0) begin
        beat.user.pkt_len = PKT_LEN_W'(int'(beat.user.pkt_len) + $urandom_range(0, 16) - 8);
      end
    end
    present   = (int'(beat.user.pkt_len) > HDR_BYTES) ? HDR_BYTES : int'(beat.user.pkt_len);
    beat.keep = keep_mask(present, NO_HOLE);
    case ($urandom_range(
        0, 39
    ))
      0: beat.keep = keep_mask($urandom_range(0, HDR_BYTES), NO_HOLE);
      1: beat.keep = keep_mask(present, $urandom_range(0, HDR_BYTES - 1));
      2: beat.keep = {$urandom, $urandom, $urandom, $urandom};
      default: ;
    endcase
    beat.user.mac_err = ($urandom_range(0, 29) == 0) ? MAC_ERR_W'($urandom_range(1, 15)) : '0;
    return beat;
  endfunction

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string    corpus;
    string    mode;
    int       passes;
    int       stress_pairs;
    int       next_case;
    int       pair_count;
    int       index;
    int       pick;
    logic     pending;
    bw_beat_t pending_beat;
    int       pending_index;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("corpus=%s", corpus)) begin
      corpus = "dv/tests/cases/parse_corpus.txt";
    end
    if (!$value$plusargs("mode=%s", mode)) begin
      mode = "corpus";
    end
    if (!$value$plusargs("passes=%d", passes)) begin
      passes = 2;
    end
    if (!$value$plusargs("pairs=%d", stress_pairs)) begin
      stress_pairs = 20000;
    end
    void'($urandom(seed));
    load_corpus(corpus);
    $display("tb_hdr_parse: %0d corpus headers, mode %s, seed %0d", num_cases, mode, seed);

    errors          = 0;
    headers_checked = 0;
    cycle           = 0;
    slot_i          = '0;
    beat_i          = '0;
    for (int i = 0; i < HISTORY; i++) begin
      sent[i] = '{slot: '0, beat: '0, index: -1, pair: -1};
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    next_case  = 0;
    pair_count = 0;
    pending    = 1'b0;
    forever begin
      @(negedge clk);
      check_outputs();

      if (mode == "stress") begin
        if (pair_count >= stress_pairs && !pending) begin
          break;
        end
      end else if (next_case >= passes * num_cases) begin
        break;
      end

      // header, maintenance slot or bubble
      pick = $urandom_range(0, 99);
      if (pick < 60) begin
        if (mode == "stress") begin
          if (pending) begin
            pending_beat.data =
                fill_absent(pending_beat.data, pending_beat.keep, int'(pending_beat.user.pkt_len));
            drive(rand_slot(1'b1, 1'b0), pending_beat, pending_index, pair_count);
            pending = 1'b0;
            pair_count++;
          end else begin
            pending_beat = stress_beat(index);
            pending_index = index;
            pending = 1'b1;
            drive(rand_slot(1'b1, 1'b0), pending_beat, pending_index, pair_count);
          end
        end else begin
          index = (next_case < num_cases) ? next_case : $urandom_range(0, num_cases - 1);
          drive(rand_slot(1'b1, 1'b0), corpus_beat(index), index, -1);
          next_case++;
        end
      end else if (pick < 75) begin
        drive(rand_slot(1'b0, 1'b1), rand_beat(), -1, -1);
      end else begin
        drive('0, rand_beat(), -1, -1);
      end
      cycle++;
    end

    // drain
    for (int i = 0; i < LATENCY + 2; i++) begin
      drive('0, rand_beat(), -1, -1);
      cycle++;
      @(negedge clk);
      check_outputs();
    end

    if (errors != 0) begin
      $fatal(1, "tb_hdr_parse: %0d mismatching headers out of %0d", errors, headers_checked);
    end
    $display("tb_hdr_parse: %0d headers checked", headers_checked);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "tb_hdr_parse: watchdog expired after %0d cycles", WATCHDOG);
  end

endmodule
