// =============================================================================
// bw_em.sv : cuckoo exact-match host and flow tables
// =============================================================================

module bw_em #(
    parameter bw_pkg::bw_cfg_t CFG      = bw_pkg::BW_CFG_DEFAULT,
    parameter type             keys_t   = bw_pkg::bw_keys_t,
    parameter type             em_out_t = bw_pkg::bw_em_out_t,
    parameter type             mop_t    = bw_pkg::bw_mop_t,
    parameter type             rd_ret_t = bw_pkg::bw_rd_ret_t
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  bw_pkg::bw_init_t                        init_i,
    input  mop_t                                    mop_i,
    output logic                [bw_pkg::BANKS-1:0] done_o,
    output rd_ret_t                                 rd_ret_o,
    output bw_pkg::bw_ecc_evt_t                     ecc_evt_o,
    input  bw_pkg::bw_slot_t                        slot_i,
    input  keys_t                                   keys_i,
    output em_out_t                                 em_o
);

  import bw_pkg::*;

  localparam int LIVE_W = 2;
  localparam int HOST_KEY_W = $bits(bw_em_host_t) - LIVE_W - $bits(bw_route_t);
  localparam int FLOW_KEY_W = $bits(bw_em_flow_t) - LIVE_W - $bits(bw_route_t);
  localparam int SOURCES = 3;
  localparam int SRC_C0 = 0;
  localparam int SRC_C1 = 1;
  localparam int SRC_STASH = 2;
  localparam int EM_BANKS = 6;
  localparam int HOST_LAT = tbl_lat(
      int'(BK_EM_H0), 2 ** CFG.em_host_aw, $bits(bw_em_host_t), EM_WAYS
  );
  localparam int FLOW_LAT = tbl_lat(
      int'(BK_EM_F0), 2 ** CFG.em_flow_aw, $bits(bw_em_flow_t), EM_WAYS
  );
  localparam int TABLE_LAT = 3 + ((HOST_LAT > FLOW_LAT) ? HOST_LAT : FLOW_LAT);
  localparam int TAIL_CYCLES = t_em(CFG) - t_lookup(CFG) - TABLE_LAT;

  // table sources, and the six banks in id order
  localparam logic [EM_BANKS-1:0][BANK_W-1:0] EM_BANK_ID = {
    BK_EM_FSTASH, BK_EM_HSTASH, BK_EM_F1, BK_EM_F0, BK_EM_H1, BK_EM_H0
  };

  localparam logic [BANKS-1:0] EM_BANK_MASK = (BANKS'(1) << BK_EM_H0) | (BANKS'(1) << BK_EM_H1) |
    (BANKS'(1) << BK_EM_F0) | (BANKS'(1) << BK_EM_F1) | (BANKS'(1) << BK_EM_HSTASH) |
    (BANKS'(1) << BK_EM_FSTASH);

  // ===========================================================================
  // Keys
  // ===========================================================================

  logic                  host_lk;
  logic                  flow_lk;
  logic [HOST_KEY_W-1:0] host_key;
  logic [FLOW_KEY_W-1:0] flow_key;

  logic                  unused_keys;

  assign unused_keys = ^{keys_i.meta, keys_i.route_key, keys_i.acl_valid, keys_i.acl_table, keys_i.acl_key};

  assign host_lk = slot_i.hdr && keys_i.host_key.valid;
  assign flow_lk = slot_i.hdr && keys_i.flow_key.valid;
  assign host_key = {keys_i.host_key.vrf, keys_i.host_key.ipv6, keys_i.host_key.dst};
  assign flow_key = {
    keys_i.flow_key.vrf,
    keys_i.flow_key.ipv6,
    keys_i.flow_key.src,
    keys_i.flow_key.dst,
    keys_i.flow_key.sport,
    keys_i.flow_key.dport,
    keys_i.flow_key.proto
  };

  // ===========================================================================
  // Tables
  // ===========================================================================

  logic      [  BANKS-1:0]             host_done;
  logic      [  BANKS-1:0]             flow_done;
  rd_ret_t                             host_ret;
  rd_ret_t                             flow_ret;
  logic      [SOURCES-1:0]             host_err_sbe;
  logic      [SOURCES-1:0]             host_err_dbe;
  logic      [SOURCES-1:0][ADDR_W-1:0] host_err_addr;
  logic      [SOURCES-1:0]             flow_err_sbe;
  logic      [SOURCES-1:0]             flow_err_dbe;
  logic      [SOURCES-1:0][ADDR_W-1:0] flow_err_addr;
  logic                                host_hit;
  bw_route_t                           host_route;
  logic      [SOURCES-1:0]             host_dbe;
  logic                                flow_hit;
  bw_route_t                           flow_route;
  logic      [SOURCES-1:0]             flow_dbe;

  bw_em_table #(
      .entry_t   (bw_em_host_t),
      .AW        (CFG.em_host_aw),
      .STASH     (CFG.em_stash),
      .BANK_C0   (int'(BK_EM_H0)),
      .BANK_C1   (int'(BK_EM_H1)),
      .BANK_STASH(int'(BK_EM_HSTASH)),
      .mop_t     (mop_t),
      .rd_ret_t  (rd_ret_t),
      .LAT       (TABLE_LAT)
  ) u_host (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_i    (init_i),
      .mop_i     (mop_i),
      .slot_i    (slot_i),
      .lk_i      (host_lk),
      .key_i     (host_key),
      .h0_i      (keys_i.host_h0),
      .h1_i      (keys_i.host_h1),
      .done_o    (host_done),
      .rd_ret_o  (host_ret),
      .err_sbe_o (host_err_sbe),
      .err_dbe_o (host_err_dbe),
      .err_addr_o(host_err_addr),
      .hit_o     (host_hit),
      .route_o   (host_route),
      .dbe_o     (host_dbe)
  );

  bw_em_table #(
      .entry_t   (bw_em_flow_t),
      .AW        (CFG.em_flow_aw),
      .STASH     (CFG.em_stash),
      .BANK_C0   (int'(BK_EM_F0)),
      .BANK_C1   (int'(BK_EM_F1)),
      .BANK_STASH(int'(BK_EM_FSTASH)),
      .mop_t     (mop_t),
      .rd_ret_t  (rd_ret_t),
      .LAT       (TABLE_LAT)
  ) u_flow (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_i    (init_i),
      .mop_i     (mop_i),
      .slot_i    (slot_i),
      .lk_i      (flow_lk),
      .key_i     (flow_key),
      .h0_i      (keys_i.flow_h0),
      .h1_i      (keys_i.flow_h1),
      .done_o    (flow_done),
      .rd_ret_o  (flow_ret),
      .err_sbe_o (flow_err_sbe),
      .err_dbe_o (flow_err_dbe),
      .err_addr_o(flow_err_addr),
      .hit_o     (flow_hit),
      .route_o   (flow_route),
      .dbe_o     (flow_dbe)
  );

  assign done_o   = host_done | flow_done;
  assign rd_ret_o = host_ret | flow_ret;

  // ===========================================================================
  // Result and header error
  // ===========================================================================

  logic    [EM_BANKS-1:0] lookup_dbe;
  em_out_t                result;

  assign lookup_dbe = {
    flow_dbe[SRC_STASH],
    host_dbe[SRC_STASH],
    flow_dbe[SRC_C1],
    flow_dbe[SRC_C0],
    host_dbe[SRC_C1],
    host_dbe[SRC_C0]
  };

  always_comb begin
    result            = '0;
    result.host_hit   = host_hit;
    result.host_route = host_route;
    result.flow_hit   = flow_hit;
    result.flow_route = flow_route;
    result.err.dbe    = |lookup_dbe;
    for (int b = EM_BANKS - 1; b >= 0; b--) begin
      if (lookup_dbe[b]) begin
        result.err.bank = EM_BANK_ID[b];
      end
    end
  end

  // ===========================================================================
  // Delay to the LPM result
  // ===========================================================================

  // Hit and error flags travel in a reset chain, the routes in plain flops.
  em_out_t                   result_late;
  logic    [TAIL_CYCLES-1:0] host_hit_line;
  logic    [TAIL_CYCLES-1:0] flow_hit_line;
  logic    [TAIL_CYCLES-1:0] dbe_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_hit_line <= '0;
      flow_hit_line <= '0;
      dbe_line      <= '0;
    end else begin
      host_hit_line <= {host_hit_line[TAIL_CYCLES-2:0], result.host_hit};
      flow_hit_line <= {flow_hit_line[TAIL_CYCLES-2:0], result.flow_hit};
      dbe_line      <= {dbe_line[TAIL_CYCLES-2:0], result.err.dbe};
    end
  end

  bw_delay #(
      .data_t(em_out_t),
      .CYCLES(TAIL_CYCLES)
  ) u_result_delay (
      .clk (clk),
      .din (result),
      .dout(result_late)
  );

  always_comb begin
    em_o          = result_late;
    em_o.host_hit = host_hit_line[TAIL_CYCLES-1];
    em_o.flow_hit = flow_hit_line[TAIL_CYCLES-1];
    em_o.err.dbe  = dbe_line[TAIL_CYCLES-1];
  end

  // ===========================================================================
  // ECC events
  // ===========================================================================

  logic        [EM_BANKS-1:0]             evt_sbe;
  logic        [EM_BANKS-1:0]             evt_dbe;
  logic        [EM_BANKS-1:0][ADDR_W-1:0] evt_addr;
  logic        [EM_BANKS-1:0]             evt_named;
  bw_ecc_evt_t                            evt;

  assign evt_sbe = {
    flow_err_sbe[SRC_STASH],
    host_err_sbe[SRC_STASH],
    flow_err_sbe[SRC_C1:SRC_C0],
    host_err_sbe[SRC_C1:SRC_C0]
  };
  assign evt_dbe = {
    flow_err_dbe[SRC_STASH],
    host_err_dbe[SRC_STASH],
    flow_err_dbe[SRC_C1:SRC_C0],
    host_err_dbe[SRC_C1:SRC_C0]
  };
  assign evt_addr = {
    flow_err_addr[SRC_STASH],
    host_err_addr[SRC_STASH],
    flow_err_addr[SRC_C1:SRC_C0],
    host_err_addr[SRC_C1:SRC_C0]
  };

  // uncorrectable banks first
  assign evt_named = (|evt_dbe) ? evt_dbe : evt_sbe;

  always_comb begin
    evt = '0;
    for (int b = EM_BANKS - 1; b >= 0; b--) begin
      evt.sbe[EM_BANK_ID[b]] = evt_sbe[b];
      evt.dbe[EM_BANK_ID[b]] = evt_dbe[b];
      if (evt_named[b]) begin
        evt.bank = EM_BANK_ID[b];
        evt.addr = evt_addr[b];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_evt_o <= '0;
    end else begin
      ecc_evt_o <= evt;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  property p_events_in_em_banks;
    @(posedge clk) disable iff (!rst_n) ((ecc_evt_o.sbe | ecc_evt_o.dbe) & ~EM_BANK_MASK) == '0;
  endproperty
  a_events_in_em_banks :
  assert property (p_events_in_em_banks);

  property p_hdr_xor_maint;
    @(posedge clk) disable iff (!rst_n) !(slot_i.hdr && slot_i.maint);
  endproperty
  a_hdr_xor_maint :
  assert property (p_hdr_xor_maint);

  initial begin
    assert (TAIL_CYCLES >= 2)
    else $fatal(1, "bw_em: %0d tail cycles too few for the table pipeline", TAIL_CYCLES);
  end
`endif

endmodule
