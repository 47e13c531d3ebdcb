// =============================================================================
// tb_model_check.sv : reference model against published and corpus values
// =============================================================================

module tb_model_check;

  import bw_pkg::*;
  import bw_tb_pkg::*;

  initial begin
    int         fd;
    int         count;
    int         errors;
    int         port;
    int         pkt_len;
    int         mac_err;
    int         keep_count;
    int         keep_hole;
    int         outer_exc;
    int         inner_exc;
    int         steps;
    int         vxlan_v;
    bit [1023:0] data;
    bit [23:0]  vni;
    bw_fields_t outer;
    bw_fields_t inner;
    string      name;
    string      line;
    bw_beat_t   beat;
    bw_parse_t  got;

    fd = $fopen("dv/tests/cases/parse_corpus.txt", "r");
    if (fd == 0) $fatal(1, "parser corpus not found");
    count = 0;
    errors = 0;
    while (!$feof(fd)) begin
      if ($fgets(line, fd) == 0) break;
      if (line.len() < 10 || line[0] == "#") continue;
      if ($sscanf(line, "%d %d %d %d %d %h %d %d %d %d %h %h %h %s", port, pkt_len, mac_err,
                  keep_count, keep_hole, data, outer_exc, inner_exc, steps, vxlan_v, vni, outer,
                  inner, name) != 14) continue;
      beat = '0;
      beat.data = data;
      for (int i = 0; i < 128; i++) beat.keep[i] = i < keep_count && i != keep_hole;
      beat.user.port = PORT_W'(port);
      beat.user.pkt_len = PKT_LEN_W'(pkt_len);
      beat.user.mac_err = MAC_ERR_W'(mac_err);
      got = bw_ref_parser::parse(beat);
      count++;

      // compare what the reference model uses for results
      if (got.outer_exc != EXC_W'(outer_exc) ||
          (outer_exc == 0 && (got.vxlan_v != vxlan_v[0] || got.outer != outer)) ||
          (outer_exc == 0 && vxlan_v != 0 &&
           (got.inner_exc != EXC_W'(inner_exc) || (inner_exc == 0 && got.inner != inner)))) begin
        errors++;
        if (errors <= 20) begin
          $display("ERROR: %s: exc %0d/%0d expected %0d/%0d, vxlan %0d expected %0d", name,
                   got.outer_exc, got.inner_exc, outer_exc, inner_exc, got.vxlan_v, vxlan_v);
          if (got.outer != outer) $display("  outer %h\n  want  %h", got.outer, outer);
          if (got.inner != inner && vxlan_v != 0) $display("  inner %h\n  want  %h", got.inner, inner);
        end
      end
    end
    $display("tb_model_check: %0d corpus headers, %0d disagree with the reference parser", count,
             errors);
    if (errors != 0) $fatal(1, "reference parser disagrees with the corpus");
    // Microsoft RSS verification suite, IPv4 entries with and without ports
    begin
      bw_ref_model model;
      bw_fields_t  f;
      bit [31:0]   hash;
      model = new();
      f = '0;
      f.ipv4 = 1'b1;
      f.src = 128'h4209_95BB << 96;
      f.dst = 128'hA18E_6450 << 96;
      f.proto_v = 1'b1;
      f.proto = 8'd6;
      f.sport_v = 1'b1;
      f.sport = 16'd2794;
      f.dport_v = 1'b1;
      f.dport = 16'd1766;
      hash = model.flow_hash(f, 1'b0);
      if (hash != 32'h51CC_C178) begin
        errors++;
        $display("ERROR: Toeplitz with ports %h, expected 51ccc178", hash);
      end
      f.sport_v = 1'b0;
      f.dport_v = 1'b0;
      hash = model.flow_hash(f, 1'b0);
      if (hash != 32'h323E_8FC2) begin
        errors++;
        $display("ERROR: Toeplitz without ports %h, expected 323e8fc2", hash);
      end
    end
    if (errors != 0) $fatal(1, "reference model disagrees with the published hash values");
    $display("TEST PASSED");
    $finish;
  end

endmodule
