// =============================================================================
// bw_lpm_stage.sv : one tree-bitmap node stage of the LPM walk
// =============================================================================

module bw_lpm_stage #(
    parameter  int  STAGE    = 1,
    parameter  int  DEPTH    = 2048,
    parameter  type mop_t    = bw_pkg::bw_mop_t,
    parameter  type rd_ret_t = bw_pkg::bw_rd_ret_t,
    localparam int  AW       = $clog2(DEPTH)
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  bw_pkg::bw_init_t                      init_i,
    input  mop_t                                  mop_i,
    output logic                                  done_o,
    output rd_ret_t                               rd_ret_o,
    output logic                                  err_sbe_o,
    output logic                                  err_dbe_o,
    output logic             [bw_pkg::ADDR_W-1:0] err_addr_o,

    // access cycle
    input bw_pkg::bw_slot_t                     slot_i,
    input logic                                 walk_i,
    input logic             [           AW-1:0] addr_i,
    input logic                                 ipv6_i,
    input logic             [            127:0] dst_i,
    input logic                                 best_v_i,
    input logic             [bw_pkg::PTR_W-1:0] best_i,
    input bw_pkg::bw_err_t                      err_i,

    // decode cycle
    output bw_pkg::bw_slot_t                     slot_o,
    output logic                                 walk_o,
    output logic             [bw_pkg::PTR_W-1:0] addr_o,
    output logic                                 ipv6_o,
    output logic             [            127:0] dst_o,
    output logic                                 best_v_o,
    output logic             [bw_pkg::PTR_W-1:0] best_o,
    output bw_pkg::bw_err_t                      err_o
);

  import bw_pkg::*;

  localparam int STRIDE = 8;
  localparam int CHUNK = 32;
  localparam int CHUNKS = 8;
  localparam int CHUNK_AW = $clog2(CHUNK);
  localparam int CHUNK_CW = $clog2(CHUNKS);
  localparam int V4_STAGES = 3;
  localparam int NODE_W = $bits(bw_lpm_node_t);
  localparam logic [BANK_W-1:0] BANK = bk_lpm_node(STAGE);
  localparam bit LAST_V4 = (STAGE >= V4_STAGES);
  localparam bit LAST_V6 = (STAGE >= LPM_STAGES);

  function automatic logic [CHUNK-1:0] below_mask(input logic [CHUNK_AW-1:0] offset);
    return ~({CHUNK{1'b1}} << offset);
  endfunction

  function automatic logic [CHUNK_AW:0] ones(input logic [CHUNK-1:0] bits);
    logic [CHUNK_AW:0] count;
    count = '0;
    for (int i = 0; i < CHUNK; i++) begin
      count = count + (CHUNK_AW + 1)'(bits[i]);
    end
    return count;
  endfunction

  // ===========================================================================
  // Node bank
  // ===========================================================================

  logic                   mnt_go;
  logic [0:0][NODE_W-1:0] rdata;
  logic [0:0]             rd_sbe;
  logic [0:0]             rd_dbe;
  logic                   unused_sbe;

  assign mnt_go     = slot_i.maint && slot_i.mask[BANK];
  assign unused_sbe = rd_sbe[0];

  bw_tbl_bank #(
      .BANK    (int'(BANK)),
      .DEPTH   (DEPTH),
      .DATA_W  (NODE_W),
      .mop_t   (mop_t),
      .rd_ret_t(rd_ret_t)
  ) u_bank (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_i    (init_i),
      .mop_i     (mop_i),
      .mnt_go_i  (mnt_go),
      .lk_en_i   (walk_i),
      .lk_addr_i (addr_i),
      .rdata_o   (rdata),
      .sbe_o     (rd_sbe),
      .dbe_o     (rd_dbe),
      .done_o    (done_o),
      .rd_ret_o  (rd_ret_o),
      .err_sbe_o (err_sbe_o),
      .err_dbe_o (err_dbe_o),
      .err_addr_o(err_addr_o)
  );

  // ===========================================================================
  // Read cycle and decode cycle registers
  // ===========================================================================

  bw_slot_t                 slot_rd;
  logic                     walk_rd;
  logic                     best_v_rd;
  bw_err_t                  err_rd;
  logic                     ipv6_rd;
  logic         [    127:0] dst_rd;
  logic         [PTR_W-1:0] best_rd;

  bw_slot_t                 slot_dec;
  logic                     walk_dec;
  logic                     dbe_dec;
  logic                     best_v_dec;
  bw_err_t                  err_dec;
  logic                     ipv6_dec;
  logic         [    127:0] dst_dec;
  logic         [PTR_W-1:0] best_dec;
  bw_lpm_node_t             node_dec;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_rd    <= '0;
      walk_rd    <= 1'b0;
      best_v_rd  <= 1'b0;
      err_rd     <= '0;
      slot_dec   <= '0;
      walk_dec   <= 1'b0;
      dbe_dec    <= 1'b0;
      best_v_dec <= 1'b0;
      err_dec    <= '0;
    end else begin
      slot_rd    <= slot_i;
      walk_rd    <= walk_i;
      best_v_rd  <= best_v_i;
      err_rd     <= err_i;
      slot_dec   <= slot_rd;
      walk_dec   <= walk_rd;
      dbe_dec    <= rd_dbe[0];
      best_v_dec <= best_v_rd;
      err_dec    <= err_rd;
    end
  end

  always_ff @(posedge clk) begin
    ipv6_rd  <= ipv6_i;
    dst_rd   <= dst_i;
    best_rd  <= best_i;
    ipv6_dec <= ipv6_rd;
    dst_dec  <= dst_rd;
    best_dec <= best_rd;
    node_dec <= bw_lpm_node_t'(rdata[0]);
  end

  // ===========================================================================
  // Decode
  // ===========================================================================

  logic [      STRIDE-1:0] stride;
  logic                    node_ok;
  logic [CHUNKS*CHUNK-1:0] int_bits;
  logic [      STRIDE-1:0] prefix_index [STRIDE];
  logic                    prefix_hit;
  logic [       CHUNK-1:0] prefix_bits;
  logic [      STRIDE-1:0] prefix_count;
  logic [       PTR_W-1:0] prefix_res;
  logic [    CHUNK_CW-1:0] ext_chunk;
  logic [       CHUNK-1:0] ext_bits;
  logic                    child;

  assign stride   = dst_dec[127-STRIDE*STAGE-:STRIDE];
  assign node_ok  = walk_dec && !dbe_dec;
  assign int_bits = {1'b0, node_dec.int_bmp};

  // Prefix candidates, one per relative length
  always_comb begin
    for (int l = 0; l < STRIDE; l++) begin
      prefix_index[l] = STRIDE'((1 << l) - 1) + STRIDE'(int'(stride) >> (STRIDE - l));
    end
  end

  // Longest prefix on the node
  always_comb begin
    prefix_hit   = 1'b0;
    prefix_bits  = '0;
    prefix_count = '0;
    for (int l = 0; l < STRIDE; l++) begin
      if (int_bits[prefix_index[l]]) begin
        prefix_hit = 1'b1;
        prefix_bits = int_bits[prefix_index[l][STRIDE-1:CHUNK_AW]*CHUNK+:CHUNK] &
            below_mask(prefix_index[l][CHUNK_AW-1:0]);
        prefix_count = node_dec.int_cnt[prefix_index[l][STRIDE-1:CHUNK_AW]];
      end
    end
  end

  assign prefix_res = node_dec.res_base + PTR_W'(prefix_count) + PTR_W'(ones(prefix_bits));

  // Child for this stride value
  assign ext_chunk = stride[STRIDE-1:CHUNK_AW];
  assign ext_bits = node_dec.ext_bmp[ext_chunk*CHUNK+:CHUNK] & below_mask(stride[CHUNK_AW-1:0]);
  assign child = node_dec.ext_bmp[stride];

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign slot_o = slot_dec;
  assign ipv6_o = ipv6_dec;
  assign dst_o = dst_dec;
  assign walk_o = node_ok && child && (ipv6_dec ? !LAST_V6 : !LAST_V4);
  assign addr_o = node_dec.child_base + PTR_W'(node_dec.ext_cnt[ext_chunk]) + PTR_W'(ones(
      ext_bits
  ));
  assign best_v_o = best_v_dec || (node_ok && prefix_hit);
  assign best_o = (node_ok && prefix_hit) ? prefix_res : best_dec;

  always_comb begin
    err_o = err_dec;
    if (walk_dec && dbe_dec) begin
      err_o.dbe  = 1'b1;
      err_o.bank = BANK;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  property p_walk_on_header;
    @(posedge clk) disable iff (!rst_n) walk_i |-> slot_i.hdr;
  endproperty
  a_walk_on_header :
  assert property (p_walk_on_header);

  property p_best_on_header;
    @(posedge clk) disable iff (!rst_n) best_v_i |-> slot_i.hdr;
  endproperty
  a_best_on_header :
  assert property (p_best_on_header);

  // the walk ends at the first uncorrectable word
  property p_walk_clean;
    @(posedge clk) disable iff (!rst_n) walk_dec |-> !err_dec.dbe;
  endproperty
  a_walk_clean :
  assert property (p_walk_clean);

  property p_v4_depth;
    @(posedge clk) disable iff (!rst_n) (walk_o && !ipv6_dec) |-> (STAGE < V4_STAGES);
  endproperty
  a_v4_depth :
  assert property (p_v4_depth);
`endif

endmodule
