// =============================================================================
// bw_hdr_step.sv : one header of the walk, decode and shift
// =============================================================================

module bw_hdr_step #(
    parameter  int STEP    = 1,
    localparam int WIN_IN  = bw_hdr_parse_pkg::step_window(4'(STEP)),
    localparam int WIN_OUT = bw_hdr_parse_pkg::step_window_out(4'(STEP))
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  bw_hdr_parse_pkg::walk_t                 walk_i,
    input  logic                    [ WIN_IN*8-1:0] win_i,
    input  bw_hdr_parse_pkg::acc_t                  acc_i,
    output bw_hdr_parse_pkg::walk_t                 walk_o,
    output logic                    [WIN_OUT*8-1:0] win_o,
    output bw_hdr_parse_pkg::acc_t                  acc_o
);

  import bw_pkg::*;
  import bw_hdr_parse_pkg::*;

  localparam int HEAD_W = HEAD_BYTES * 8;

  // ===========================================================================
  // Header bytes
  // ===========================================================================

  logic [HEAD_BYTES-1:0][7:0] head;

  if (WIN_IN >= HEAD_BYTES) begin : g_head_cut
    assign head = win_i[HEAD_W-1:0];
  end else begin : g_head_pad
    assign head = {{(HEAD_W - WIN_IN * 8) {1'b0}}, win_i};
  end

  // ===========================================================================
  // Protocol number to next kind
  // ===========================================================================

  function automatic kind_e proto_kind(input logic [7:0] nh, input logic ipv6, input logic first);
    kind_e kind;
    kind = KIND_NONE;
    case (nh)
      IP_TCP:      kind = KIND_TCP;
      IP_UDP:      kind = KIND_UDP;
      IP_ICMP:     kind = ipv6 ? KIND_NONE : KIND_ICMP;
      IP_ICMPV6:   kind = ipv6 ? KIND_ICMP : KIND_NONE;
      IP_HOPOPT:   kind = (ipv6 && first) ? KIND_EXT : KIND_NONE;
      IP_ROUTING:  kind = ipv6 ? KIND_EXT : KIND_NONE;
      IP_DSTOPTS:  kind = ipv6 ? KIND_EXT : KIND_NONE;
      IP_FRAGMENT: kind = ipv6 ? KIND_FRAG : KIND_NONE;
      default:     kind = KIND_NONE;
    endcase
    return kind;
  endfunction

  function automatic logic is_ext_type(input logic [7:0] nh);
    return (nh == IP_HOPOPT) || (nh == IP_ROUTING) || (nh == IP_FRAGMENT) || (nh == IP_DSTOPTS);
  endfunction

  function automatic logic [LIM_W-1:0] nearer_end(input logic [LIM_W-1:0] a,
                                                  input logic [LIM_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  // ===========================================================================
  // Ethernet and tags
  // ===========================================================================

  logic        tag0;
  logic        tag1;
  logic [15:0] l2_etype;
  logic        l2_etype_ok;
  logic [ 4:0] l2_size;

  assign tag0 = ({head[12], head[13]} == TPID_STAG) || ({head[12], head[13]} == TPID_CTAG);
  assign tag1 = tag0 && ({head[16], head[17]} == TPID_CTAG);

  always_comb begin
    if (tag1) begin
      l2_etype = {head[20], head[21]};
      l2_size  = 5'(SIZE_ETH + 2 * SIZE_TAG);
    end else if (tag0) begin
      l2_etype = {head[16], head[17]};
      l2_size  = 5'(SIZE_ETH + SIZE_TAG);
    end else begin
      l2_etype = {head[12], head[13]};
      l2_size  = 5'(SIZE_ETH);
    end
  end

  assign l2_etype_ok = (l2_etype == ETH_IPV4) || (l2_etype == ETH_IPV6);

  // ===========================================================================
  // IPv4
  // ===========================================================================

  logic [ 3:0] v4_version;
  logic [ 3:0] v4_ihl;
  logic [15:0] v4_total;
  logic        v4_mf;
  logic [12:0] v4_frag_off;
  logic [ 7:0] v4_proto;
  logic [ 5:0] v4_size_words;

  assign v4_version    = head[0][7:4];
  assign v4_ihl        = head[0][3:0];
  assign v4_total      = {head[2], head[3]};
  assign v4_mf         = head[6][5];
  assign v4_frag_off   = {head[6][4:0], head[7]};
  assign v4_proto      = head[9];
  assign v4_size_words = {v4_ihl, 2'b00};

  // ===========================================================================
  // IPv6 base, extension and fragment headers
  // ===========================================================================

  logic [ 3:0] v6_version;
  logic [15:0] v6_payload;
  logic [ 7:0] v6_next;
  logic [ 7:0] ext_next;
  logic [11:0] ext_size;
  logic [12:0] frag_off;
  logic        frag_more;

  assign v6_version = head[0][7:4];
  assign v6_payload = {head[4], head[5]};
  assign v6_next    = head[6];
  assign ext_next   = head[0];
  assign ext_size   = {1'b0, head[1], 3'b000} + 12'(SIZE_EXT);
  assign frag_off   = {head[2], head[3][7:3]};
  assign frag_more  = head[3][0];

  logic [127:0] v6_src;
  logic [127:0] v6_dst;

  // addresses are big-endian, byte 8 and byte 24 on top
  always_comb begin
    for (int i = 0; i < 16; i++) begin
      v6_src[127-8*i-:8] = head[8+i];
      v6_dst[127-8*i-:8] = head[24+i];
    end
  end

  // ===========================================================================
  // Transport and VXLAN
  // ===========================================================================

  logic [15:0] l4_sport;
  logic [15:0] l4_dport;
  logic [ 3:0] tcp_doff;
  logic [15:0] udp_len;
  logic        vxlan_iflag;

  assign l4_sport    = {head[0], head[1]};
  assign l4_dport    = {head[2], head[3]};
  assign tcp_doff    = head[12][7:4];
  assign udp_len     = {head[4], head[5]};
  assign vxlan_iflag = |(head[0] & VXLAN_IFLAG);

  // ===========================================================================
  // Sizes and region ends
  // ===========================================================================

  logic [OFF_W-1:0] size_fixed;
  logic [OFF_W-1:0] size_full;
  logic [OFF_W-1:0] end_fixed;
  logic [OFF_W-1:0] end_full;
  logic [LIM_W-1:0] v4_end;
  logic [LIM_W-1:0] v6_end;
  logic [OFF_W-1:0] tcp_end;
  logic [LIM_W-1:0] udp_end;

  always_comb begin
    size_fixed = '0;
    size_full  = '0;
    case (walk_i.kind)
      KIND_L2: begin
        size_fixed = OFF_W'(l2_size);
        size_full  = OFF_W'(l2_size);
      end
      KIND_IPV4: begin
        size_fixed = OFF_W'(SIZE_IPV4);
        size_full  = OFF_W'(v4_size_words);
      end
      KIND_IPV6: begin
        size_fixed = OFF_W'(SIZE_IPV6);
        size_full  = OFF_W'(SIZE_IPV6);
      end
      KIND_EXT: begin
        size_fixed = OFF_W'(SIZE_EXT);
        size_full  = ext_size;
      end
      KIND_FRAG: begin
        size_fixed = OFF_W'(SIZE_EXT);
        size_full  = OFF_W'(SIZE_EXT);
      end
      KIND_TCP: begin
        size_fixed = OFF_W'(SIZE_TCP);
        size_full  = OFF_W'(SIZE_TCP);
      end
      KIND_UDP: begin
        size_fixed = OFF_W'(SIZE_UDP);
        size_full  = OFF_W'(SIZE_UDP);
      end
      KIND_ICMP: begin
        size_fixed = OFF_W'(SIZE_ICMP);
        size_full  = OFF_W'(SIZE_ICMP);
      end
      KIND_VXLAN: begin
        size_fixed = OFF_W'(SIZE_VXLAN);
        size_full  = OFF_W'(SIZE_VXLAN);
      end
      default: begin
        size_fixed = '0;
        size_full  = '0;
      end
    endcase
  end

  assign end_fixed = walk_i.off + size_fixed;
  assign end_full  = walk_i.off + size_full;
  assign v4_end    = LIM_W'(walk_i.off) + LIM_W'(v4_total);
  assign v6_end    = LIM_W'(walk_i.off) + LIM_W'(SIZE_IPV6) + LIM_W'(v6_payload);
  assign tcp_end   = walk_i.off + OFF_W'({tcp_doff, 2'b00});
  assign udp_end   = LIM_W'(walk_i.off) + LIM_W'(udp_len);

  logic fixed_past_lim;
  logic fixed_past_present;
  logic full_past_lim;
  logic full_past_present;

  assign fixed_past_lim     = LIM_W'(end_fixed) > walk_i.lim;
  assign fixed_past_present = end_fixed > OFF_W'(walk_i.present);
  assign full_past_lim      = LIM_W'(end_full) > walk_i.lim;
  assign full_past_present  = end_full > OFF_W'(walk_i.present);

  // ===========================================================================
  // Checks
  // ===========================================================================

  logic [EXC_W-1:0] pre_exc;
  logic [EXC_W-1:0] body_exc;
  logic [EXC_W-1:0] exc;
  logic             cut;

  // chain limit, ahead of the header bytes
  assign pre_exc = ((walk_i.kind == KIND_EXT || walk_i.kind == KIND_FRAG)
                    && walk_i.ext_count == 3'(MAX_EXT)) ? EXC_EXT_CHAIN : EXC_NONE;

  // header contents, once the fixed part is present
  always_comb begin
    body_exc = EXC_NONE;
    case (walk_i.kind)
      KIND_IPV4: begin
        if (v4_version != 4'd4) begin
          body_exc = EXC_IP_VER;
        end else if (v4_ihl < 4'd5) begin
          body_exc = EXC_IHL;
        end else if (v4_total < 16'(v4_size_words) || v4_end > walk_i.len_lim) begin
          body_exc = EXC_IPV4_LEN;
        end
      end
      KIND_IPV6: begin
        if (v6_version != 4'd6) begin
          body_exc = EXC_IP_VER;
        end else if (v6_end > walk_i.len_lim) begin
          body_exc = EXC_IPV6_LEN;
        end
      end
      KIND_TCP: begin
        if (tcp_doff < 4'd5 || (!walk_i.first_more && LIM_W'(tcp_end) > walk_i.len_lim)) begin
          body_exc = EXC_TCP_DOFF;
        end
      end
      KIND_UDP: begin
        if (udp_len < 16'(SIZE_UDP) || (!walk_i.first_more && udp_end > walk_i.len_lim)) begin
          body_exc = EXC_UDP_LEN;
        end
      end
      default: body_exc = EXC_NONE;
    endcase
  end

  // A header that runs past the present bytes, but not past the region, belongs
  // to a packet longer than the window: the walk ends there without exception.
  always_comb begin
    exc = EXC_NONE;
    cut = 1'b0;
    if (pre_exc != EXC_NONE) begin
      exc = pre_exc;
    end else if (fixed_past_lim) begin
      exc = EXC_TRUNC;
    end else if (fixed_past_present) begin
      cut = 1'b1;
    end else if (body_exc != EXC_NONE) begin
      exc = body_exc;
    end else if (full_past_lim) begin
      exc = (walk_i.kind == KIND_EXT) ? EXC_EXT_LEN : EXC_TRUNC;
    end else if (full_past_present) begin
      cut = 1'b1;
    end else if (walk_i.kind == KIND_L2 && !l2_etype_ok) begin
      exc = EXC_ETYPE;
    end
  end

  logic ok;

  assign ok = walk_i.active && (exc == EXC_NONE) && !cut;

  // ===========================================================================
  // Next header
  // ===========================================================================

  kind_e       next_kind;
  logic        proto_here;  // this header names the upper-layer protocol
  logic        proto_known;
  logic  [7:0] proto;

  always_comb begin
    next_kind   = KIND_NONE;
    proto_here  = 1'b0;
    proto_known = 1'b1;
    proto       = '0;
    case (walk_i.kind)
      KIND_L2: begin
        next_kind = (l2_etype == ETH_IPV6) ? KIND_IPV6 : KIND_IPV4;
      end
      KIND_IPV4: begin
        next_kind  = (v4_frag_off != '0) ? KIND_NONE : proto_kind(v4_proto, 1'b0, 1'b0);
        proto_here = 1'b1;
        proto      = v4_proto;
      end
      KIND_IPV6: begin
        next_kind  = proto_kind(v6_next, 1'b1, 1'b1);
        proto_here = (next_kind == KIND_NONE) || !is_ext_type(v6_next);
        proto      = v6_next;
      end
      KIND_EXT: begin
        next_kind  = proto_kind(ext_next, 1'b1, 1'b0);
        proto_here = (next_kind == KIND_NONE) || !is_ext_type(ext_next);
        proto      = ext_next;
      end
      KIND_FRAG: begin
        if (frag_off != '0) begin
          next_kind   = KIND_NONE;
          proto_here  = 1'b1;
          proto_known = !is_ext_type(ext_next);
        end else begin
          next_kind  = proto_kind(ext_next, 1'b1, 1'b0);
          proto_here = (next_kind == KIND_NONE) || !is_ext_type(ext_next);
        end
        proto = ext_next;
      end
      KIND_UDP: begin
        next_kind = (!walk_i.inner && l4_dport == VXLAN_PORT) ? KIND_VXLAN : KIND_NONE;
      end
      KIND_VXLAN: begin
        next_kind = KIND_L2;
      end
      default: next_kind = KIND_NONE;
    endcase
  end

  // ===========================================================================
  // Walk state
  // ===========================================================================

  walk_t walk_next;

  always_comb begin
    walk_next        = walk_i;
    walk_next.active = ok && (next_kind != KIND_NONE);
    walk_next.kind   = next_kind;
    walk_next.off    = end_full;
    walk_next.steps  = walk_i.steps + 4'(walk_i.active);

    case (walk_i.kind)
      KIND_IPV4: begin
        walk_next.lim        = nearer_end(v4_end, walk_i.lim);
        walk_next.len_lim    = nearer_end(v4_end, walk_i.len_lim);
        walk_next.first_more = v4_mf && (v4_frag_off == '0);
        walk_next.ext_count  = '0;
      end
      KIND_IPV6: begin
        walk_next.lim        = nearer_end(v6_end, walk_i.lim);
        walk_next.len_lim    = nearer_end(v6_end, walk_i.len_lim);
        walk_next.first_more = 1'b0;
        walk_next.ext_count  = '0;
      end
      KIND_EXT: begin
        walk_next.ext_count = walk_i.ext_count + 3'd1;
      end
      KIND_FRAG: begin
        walk_next.ext_count  = walk_i.ext_count + 3'd1;
        walk_next.first_more = frag_more && (frag_off == '0);
      end
      // The UDP length of a first fragment covers the whole datagram, so the
      // inner lengths are held to the UDP payload end while the walk itself
      // stays inside this fragment.
      KIND_UDP: begin
        walk_next.lim     = nearer_end(udp_end, walk_i.lim);
        walk_next.len_lim = walk_i.first_more ? udp_end : nearer_end(udp_end, walk_i.len_lim);
      end
      KIND_VXLAN: begin
        walk_next.inner      = 1'b1;
        walk_next.first_more = 1'b0;
      end
      default: ;
    endcase

    if (walk_i.active && exc != EXC_NONE) begin
      if (walk_i.inner) begin
        walk_next.inner_exc = exc;
      end else begin
        walk_next.outer_exc = exc;
      end
    end
  end

  // ===========================================================================
  // Field extraction
  // ===========================================================================

  bw_fields_t fields;
  acc_t       acc_next;

  always_comb begin
    acc_next = acc_i;
    fields   = walk_i.inner ? acc_i.inner : acc_i.outer;

    if (ok) begin
      case (walk_i.kind)
        KIND_L2: begin
          fields.dmac_v    = 1'b1;
          fields.dmac      = {head[0], head[1], head[2], head[3], head[4], head[5]};
          fields.smac_v    = 1'b1;
          fields.smac      = {head[6], head[7], head[8], head[9], head[10], head[11]};
          fields.vlan0_v   = tag0;
          fields.vlan0_tci = tag0 ? {head[14], head[15]} : '0;
          fields.vlan1_v   = tag1;
          fields.vlan1_tci = tag1 ? {head[18], head[19]} : '0;
          fields.etype_v   = 1'b1;
          fields.etype     = l2_etype;
        end
        KIND_IPV4: begin
          fields.ipv4      = 1'b1;
          fields.src_v     = 1'b1;
          fields.src       = {head[12], head[13], head[14], head[15], 96'd0};
          fields.dst_v     = 1'b1;
          fields.dst       = {head[16], head[17], head[18], head[19], 96'd0};
          fields.dscp_v    = 1'b1;
          fields.dscp      = head[1][7:2];
          fields.ttl_v     = 1'b1;
          fields.ttl       = head[8];
          fields.frag_v    = 1'b1;
          fields.is_frag   = v4_mf || (v4_frag_off != '0);
          fields.frag_off  = v4_frag_off;
          fields.frag_mf   = v4_mf;
          fields.ext_count = '0;
        end
        KIND_IPV6: begin
          fields.ipv6      = 1'b1;
          fields.src_v     = 1'b1;
          fields.src       = v6_src;
          fields.dst_v     = 1'b1;
          fields.dst       = v6_dst;
          fields.dscp_v    = 1'b1;
          fields.dscp      = {head[0][3:0], head[1][7:6]};
          fields.ttl_v     = 1'b1;
          fields.ttl       = head[7];
          fields.frag_v    = 1'b1;
          fields.is_frag   = 1'b0;
          fields.frag_off  = '0;
          fields.frag_mf   = 1'b0;
          fields.ext_count = '0;
        end
        KIND_EXT: begin
          fields.ext_count = walk_i.ext_count + 3'd1;
        end
        KIND_FRAG: begin
          fields.ext_count = walk_i.ext_count + 3'd1;
          fields.is_frag   = 1'b1;
          fields.frag_off  = frag_off;
          fields.frag_mf   = frag_more;
        end
        KIND_TCP: begin
          fields.sport_v     = 1'b1;
          fields.sport       = l4_sport;
          fields.dport_v     = 1'b1;
          fields.dport       = l4_dport;
          fields.tcp_flags_v = 1'b1;
          fields.tcp_flags   = head[13];
        end
        KIND_UDP: begin
          fields.sport_v = 1'b1;
          fields.sport   = l4_sport;
          fields.dport_v = 1'b1;
          fields.dport   = l4_dport;
        end
        KIND_ICMP: begin
          fields.icmp_v    = 1'b1;
          fields.icmp_type = head[0];
          fields.icmp_code = head[1];
        end
        KIND_VXLAN: begin
          acc_next.vxlan_v = vxlan_iflag;
          acc_next.vni     = vxlan_iflag ? {head[4], head[5], head[6]} : '0;
        end
        default: ;
      endcase

      if (proto_here && proto_known) begin
        fields.proto_v = 1'b1;
        fields.proto   = proto;
      end
    end

    if (walk_i.inner) begin
      acc_next.inner = fields;
    end else begin
      acc_next.outer = fields;
    end
  end

  // ===========================================================================
  // Window shift
  // ===========================================================================

  // Every header size is even, so the shift runs over byte pairs: one 2:1
  // level per size bit from 2 to 64 bytes, and 128 bytes or more clears it.
  logic [WIN_IN*8-1:0] shifted;

  always_comb begin
    shifted = win_i;
    for (int b = 1; b < 7; b++) begin
      if (size_full[b]) begin
        shifted = shifted >> (8 << b);
      end
    end
    if (|size_full[OFF_W-1:7]) begin
      shifted = '0;
    end
  end

  // ===========================================================================
  // Stage registers
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_o <= '0;
    end else begin
      walk_o <= walk_next;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_i.hdr) begin
      acc_o <= acc_next;
    end
  end

  if (STEP < MAX_STEPS) begin : g_window
    always_ff @(posedge clk) begin
      if (walk_i.active) begin
        win_o <= shifted[WIN_OUT*8-1:0];
      end
    end
  end else begin : g_no_window
    logic unused_shifted;

    assign unused_shifted = ^shifted;
    assign win_o          = '0;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // header start inside the narrowed window
  a_min_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_i.active |-> walk_i.off >= OFF_W'(STEP_MIN_OFF[STEP]));

  a_offset_present :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_i.active |-> walk_i.off <= OFF_W'(walk_i.present));

  a_even_shift :
  assert property (@(posedge clk) disable iff (!rst_n) walk_i.active |-> !size_full[0]);

  a_active_header :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_i.active |-> walk_i.hdr && walk_i.kind != KIND_NONE);

  a_no_walk_after_exc :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_i.active |-> walk_i.outer_exc == EXC_NONE && walk_i.inner_exc == EXC_NONE);

  a_step_count :
  assert property (@(posedge clk) disable iff (!rst_n) walk_i.steps <= 4'(STEP - 1));

  a_walk_inside_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_i.active |-> walk_i.lim <= walk_i.len_lim);

  // limits differ only past the VXLAN UDP header of a first fragment
  a_outer_limits_equal :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_i.active && !walk_i.inner && walk_i.kind != KIND_VXLAN |-> walk_i.lim == walk_i.len_lim);

  a_chain_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_i.active |-> walk_i.ext_count <= 3'(MAX_EXT));
`endif

endmodule
