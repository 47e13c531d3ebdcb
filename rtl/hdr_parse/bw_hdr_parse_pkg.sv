// =============================================================================
// bw_hdr_parse_pkg.sv : header walk types and protocol constants
// =============================================================================

package bw_hdr_parse_pkg;

  import bw_pkg::*;

  // ===========================================================================
  // Walk geometry
  // ===========================================================================

  // verilog_format: off
  localparam int MAX_STEPS   = 8;
  localparam int OFF_W       = 12;   // header offset, up to 128 + 2048
  localparam int LIM_W       = 17;   // region end, up to 128 + 65535
  localparam int PRESENT_W   = 8;    // present bytes, 0 to 128
  localparam int HEAD_BYTES  = 40;   // bytes visible to the decoders
  localparam int MAX_EXT     = 4;    // IPv6 extension headers in one chain
  // verilog_format: on

  // Lowest offset at which the header of step s (1 to 8) can start. Step s
  // keeps only the window bytes below 128 - STEP_MIN_OFF[s].
  localparam int STEP_MIN_OFF[MAX_STEPS+1] = '{0, 0, 14, 34, 42, 50, 64, 84, 94};

  function automatic int step_window(input logic [3:0] step);
    return HDR_BYTES - STEP_MIN_OFF[step];
  endfunction

  // window kept after a step, one unused byte after the last
  function automatic int step_window_out(input logic [3:0] step);
    return (step < 4'(MAX_STEPS)) ? step_window(step + 4'd1) : 1;
  endfunction

  // ===========================================================================
  // Protocol constants
  // ===========================================================================

  // verilog_format: off
  localparam logic [15:0] ETH_IPV4    = 16'h0800;
  localparam logic [15:0] ETH_IPV6    = 16'h86DD;
  localparam logic [15:0] TPID_CTAG   = 16'h8100;
  localparam logic [15:0] TPID_STAG   = 16'h88A8;

  localparam logic [7:0]  IP_HOPOPT   = 8'd0;
  localparam logic [7:0]  IP_ICMP     = 8'd1;
  localparam logic [7:0]  IP_TCP      = 8'd6;
  localparam logic [7:0]  IP_UDP      = 8'd17;
  localparam logic [7:0]  IP_ROUTING  = 8'd43;
  localparam logic [7:0]  IP_FRAGMENT = 8'd44;
  localparam logic [7:0]  IP_ICMPV6   = 8'd58;
  localparam logic [7:0]  IP_DSTOPTS  = 8'd60;

  localparam logic [15:0] VXLAN_PORT  = 16'd4789;
  localparam logic [7:0]  VXLAN_IFLAG = 8'h08;

  // ===========================================================================
  // Header sizes in bytes
  // ===========================================================================

  localparam int SIZE_ETH   = 14;
  localparam int SIZE_TAG   = 4;
  localparam int SIZE_IPV4  = 20;
  localparam int SIZE_IPV6  = 40;
  localparam int SIZE_EXT   = 8;
  localparam int SIZE_TCP   = 20;
  localparam int SIZE_UDP   = 8;
  localparam int SIZE_ICMP  = 4;
  localparam int SIZE_VXLAN = 8;
  // verilog_format: on

  // ===========================================================================
  // Walk state
  // ===========================================================================

  typedef enum logic [3:0] {
    KIND_NONE  = 4'd0,
    KIND_L2    = 4'd1,
    KIND_IPV4  = 4'd2,
    KIND_IPV6  = 4'd3,
    KIND_EXT   = 4'd4,  // hop-by-hop, routing or destination options
    KIND_FRAG  = 4'd5,
    KIND_TCP   = 4'd6,
    KIND_UDP   = 4'd7,
    KIND_ICMP  = 4'd8,  // ICMP on IPv4 or ICMPv6 on IPv6
    KIND_VXLAN = 4'd9
  } kind_e;

  // control part of a stage, reset
  typedef struct packed {
    logic                 hdr;         // slot carries a header
    logic                 active;      // a header is waiting for this step
    logic                 inner;       // walking the VXLAN inner frame
    kind_e                kind;
    logic [OFF_W-1:0]     off;         // absolute offset of the header
    logic [LIM_W-1:0]     lim;         // end of the bytes to walk
    logic [LIM_W-1:0]     len_lim;     // region end for length fields
    logic [PRESENT_W-1:0] present;     // bytes marked by keep
    logic                 first_more;  // first fragment with more to follow
    logic [2:0]           ext_count;   // extension headers in this chain
    logic [3:0]           steps;
    logic [EXC_W-1:0]     outer_exc;
    logic [EXC_W-1:0]     inner_exc;
  } walk_t;

  // extracted fields, not reset
  typedef struct packed {
    bw_fields_t           outer;
    logic                 vxlan_v;
    logic [23:0]          vni;
    bw_fields_t           inner;
    logic [PORT_W-1:0]    port;
    logic [PKT_LEN_W-1:0] pkt_len;
  } acc_t;

endpackage
