// =============================================================================
// bw_top.sv : Bilgewater-ACL ingress route and ACL classifier
// =============================================================================

module bw_top #(
    parameter bw_pkg::bw_cfg_t CFG      = bw_pkg::BW_CFG_BUILD,
    parameter int              AXI_ID_W = 4,
    parameter int              AXI_AW   = 16,
    parameter type             beat_t   = bw_pkg::bw_beat_t,
    parameter type             result_t = bw_pkg::bw_result_t
) (
    input logic clk,
    input logic rst_n,

    // header stream
    input  logic                         s_hdr_tvalid,
    output logic                         s_hdr_tready,
    input  logic [    bw_pkg::HDR_W-1:0] s_hdr_tdata,
    input  logic [bw_pkg::HDR_BYTES-1:0] s_hdr_tkeep,
    input  logic                         s_hdr_tlast,
    input  logic [  bw_pkg::TUSER_W-1:0] s_hdr_tuser,

    // result stream
    output logic                     m_res_tvalid,
    input  logic                     m_res_tready,
    output logic [bw_pkg::RES_W-1:0] m_res_tdata,
    output logic                     m_res_tlast,

    // command port
    input  logic [AXI_ID_W-1:0] s_axi_awid,
    input  logic [  AXI_AW-1:0] s_axi_awaddr,
    input  logic [         7:0] s_axi_awlen,
    input  logic [         2:0] s_axi_awsize,
    input  logic [         1:0] s_axi_awburst,
    input  logic                s_axi_awvalid,
    output logic                s_axi_awready,
    input  logic [       127:0] s_axi_wdata,
    input  logic [        15:0] s_axi_wstrb,
    input  logic                s_axi_wlast,
    input  logic                s_axi_wvalid,
    output logic                s_axi_wready,
    output logic [AXI_ID_W-1:0] s_axi_bid,
    output logic [         1:0] s_axi_bresp,
    output logic                s_axi_bvalid,
    input  logic                s_axi_bready,
    input  logic [AXI_ID_W-1:0] s_axi_arid,
    input  logic [  AXI_AW-1:0] s_axi_araddr,
    input  logic [         7:0] s_axi_arlen,
    input  logic [         2:0] s_axi_arsize,
    input  logic [         1:0] s_axi_arburst,
    input  logic                s_axi_arvalid,
    output logic                s_axi_arready,
    output logic [AXI_ID_W-1:0] s_axi_rid,
    output logic [       127:0] s_axi_rdata,
    output logic [         1:0] s_axi_rresp,
    output logic                s_axi_rlast,
    output logic                s_axi_rvalid,
    input  logic                s_axi_rready,

    // registers
    input  logic [bw_pkg::AXIL_AW-1:0] s_axil_awaddr,
    input  logic                       s_axil_awvalid,
    output logic                       s_axil_awready,
    input  logic [               31:0] s_axil_wdata,
    input  logic [                3:0] s_axil_wstrb,
    input  logic                       s_axil_wvalid,
    output logic                       s_axil_wready,
    output logic [                1:0] s_axil_bresp,
    output logic                       s_axil_bvalid,
    input  logic                       s_axil_bready,
    input  logic [bw_pkg::AXIL_AW-1:0] s_axil_araddr,
    input  logic                       s_axil_arvalid,
    output logic                       s_axil_arready,
    output logic [               31:0] s_axil_rdata,
    output logic [                1:0] s_axil_rresp,
    output logic                       s_axil_rvalid,
    input  logic                       s_axil_rready,

    output logic irq
);

  import bw_pkg::*;

  localparam int ECC_SOURCES = 6;

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic rst_sync_n;

  bw_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_sync_n)
  );

  // ===========================================================================
  // Shared nets
  // ===========================================================================

  bw_init_t                      init;
  logic                          init_done;
  logic                          admit_en;
  logic                          scrub_en;
  logic        [     TKEY_W-1:0] tkey;
  bw_mop_t                       mop;
  logic        [    EPOCH_W-1:0] epoch;

  logic        [      BANKS-1:0] done_kb;
  logic        [      BANKS-1:0] done_lpm;
  logic        [      BANKS-1:0] done_em;
  logic        [      BANKS-1:0] done_walk;
  logic        [      BANKS-1:0] done_bucket;
  logic        [      BANKS-1:0] done_ecmp;
  bw_rd_ret_t                    ret_kb;
  bw_rd_ret_t                    ret_lpm;
  bw_rd_ret_t                    ret_em;
  bw_rd_ret_t                    ret_walk;
  bw_rd_ret_t                    ret_bucket;
  bw_rd_ret_t                    ret_ecmp;
  bw_rd_ret_t                    rd_ret;
  bw_ecc_evt_t [ECC_SOURCES-1:0] ecc_evt;

  // ===========================================================================
  // Admission
  // ===========================================================================

  beat_t                         s_beat;
  beat_t                         adm_beat;
  bw_slot_t                      adm_slot;
  logic        [    EPOCH_W-1:0] adm_epoch;
  logic                          credit_ret;
  logic                          mslot_req;
  logic        [      BANKS-1:0] mslot_mask;
  logic                          mslot_grant;
  logic                          hdr_admit;
  logic                          hdr_version;
  logic                          snap_slot_req;
  logic                          slot_req;
  logic        [      BANKS-1:0] slot_mask;
  logic                          upd_grant;

  // A rule snapshot may take a slot of its own. Such a slot executes no
  // operation, and the update unit sees only the grants of its requests.
  assign slot_req    = mslot_req || snap_slot_req;
  assign slot_mask   = mslot_req ? mslot_mask : '0;
  assign upd_grant   = mslot_grant && mslot_req;

  assign s_beat.data = s_hdr_tdata;
  assign s_beat.keep = s_hdr_tkeep;
  assign s_beat.user = s_hdr_tuser;

  // every beat is one header, so tlast carries no information
  logic unused_tlast;
  assign unused_tlast = s_hdr_tlast;

  bw_admit #(
      .CFG   (CFG),
      .beat_t(beat_t)
  ) u_admit (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .s_valid      (s_hdr_tvalid),
      .s_ready      (s_hdr_tready),
      .s_beat       (s_beat),
      .init_done_i  (init_done),
      .admit_en_i   (admit_en),
      .credit_ret_i (credit_ret),
      .mslot_req_i  (slot_req),
      .mslot_mask_i (slot_mask),
      .mslot_grant_o(mslot_grant),
      .epoch_i      (epoch),
      .hdr_admit_o  (hdr_admit),
      .hdr_version_o(hdr_version),
      .slot_o       (adm_slot),
      .beat_o       (adm_beat),
      .epoch_o      (adm_epoch)
  );

  // ===========================================================================
  // Parse and key build
  // ===========================================================================

  bw_slot_t                    parse_slot;
  bw_parse_t                   parse;
  logic          [EPOCH_W-1:0] parse_epoch;
  bw_slot_t                    lpm_key_slot;
  bw_route_key_t               lpm_key;
  bw_keys_t                    lpm_keys;
  bw_slot_t                    key_slot;
  bw_keys_t                    keys;
  bw_profile_t                 key_profile;

  bw_hdr_parse #(
      .CFG    (CFG),
      .beat_t (beat_t),
      .parse_t(bw_parse_t)
  ) u_hdr_parse (
      .clk    (clk),
      .rst_n  (rst_sync_n),
      .slot_i (adm_slot),
      .beat_i (adm_beat),
      .slot_o (parse_slot),
      .parse_o(parse)
  );

  bw_delay #(
      .data_t(logic [EPOCH_W-1:0]),
      .CYCLES(t_key(CFG) - LAT_ADMIT)
  ) u_epoch_delay (
      .clk (clk),
      .din (adm_epoch),
      .dout(parse_epoch)
  );

  bw_key_build #(
      .CFG        (CFG),
      .parse_t    (bw_parse_t),
      .keys_t     (bw_keys_t),
      .route_key_t(bw_route_key_t),
      .mop_t      (bw_mop_t),
      .rd_ret_t   (bw_rd_ret_t)
  ) u_key_build (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .init_i    (init),
      .mop_i     (mop),
      .done_o    (done_kb),
      .rd_ret_o  (ret_kb),
      .ecc_evt_o (ecc_evt[0]),
      .tkey_i    (tkey),
      .adm_slot_i(adm_slot),
      .adm_port_i(adm_beat.user.port),
      .epoch_i   (parse_epoch),
      .slot_i    (parse_slot),
      .parse_i   (parse),
      .profile_o (key_profile),
      .lpm_slot_o(lpm_key_slot),
      .lpm_key_o (lpm_key),
      .slot_o    (key_slot),
      .keys_o    (keys)
  );

  // the LPM reads only the route key of its bundle
  always_comb begin
    lpm_keys           = '0;
    lpm_keys.route_key = lpm_key;
  end

  // ===========================================================================
  // Route branch
  // ===========================================================================

  bw_slot_t                   lpm_slot;
  bw_lpm_out_t                lpm_out;
  bw_em_out_t                 em_out;
  bw_meta_t                   route_meta;
  bw_slot_t                   route_slot;
  bw_route_sel_t              route_sel;
  logic          [HASH_W-1:0] route_hash;
  bw_slot_t                   ecmp_slot;
  bw_ecmp_out_t               ecmp_out;
  bw_slot_t                   ecmp_slot_early;
  bw_ecmp_out_t               ecmp_out_early;
  bw_meta_t                   final_meta;

  bw_lpm #(
      .CFG      (CFG),
      .keys_t   (bw_keys_t),
      .lpm_out_t(bw_lpm_out_t),
      .mop_t    (bw_mop_t),
      .rd_ret_t (bw_rd_ret_t)
  ) u_lpm (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .init_i   (init),
      .mop_i    (mop),
      .done_o   (done_lpm),
      .rd_ret_o (ret_lpm),
      .ecc_evt_o(ecc_evt[1]),
      .slot_i   (lpm_key_slot),
      .keys_i   (lpm_keys),
      .slot_o   (lpm_slot),
      .lpm_o    (lpm_out)
  );

  bw_em #(
      .CFG     (CFG),
      .keys_t  (bw_keys_t),
      .em_out_t(bw_em_out_t),
      .mop_t   (bw_mop_t),
      .rd_ret_t(bw_rd_ret_t)
  ) u_em (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .init_i   (init),
      .mop_i    (mop),
      .done_o   (done_em),
      .rd_ret_o (ret_em),
      .ecc_evt_o(ecc_evt[2]),
      .slot_i   (key_slot),
      .keys_i   (keys),
      .em_o     (em_out)
  );

  bw_delay #(
      .data_t(bw_meta_t),
      .CYCLES(t_em(CFG) - t_lookup(CFG))
  ) u_meta_route (
      .clk (clk),
      .din (keys.meta),
      .dout(route_meta)
  );

  bw_route_sel #(
      .CFG        (CFG),
      .lpm_out_t  (bw_lpm_out_t),
      .em_out_t   (bw_em_out_t),
      .route_sel_t(bw_route_sel_t)
  ) u_route_sel (
      .clk    (clk),
      .rst_n  (rst_sync_n),
      .meta_i (route_meta),
      .em_i   (em_out),
      .slot_i (lpm_slot),
      .lpm_i  (lpm_out),
      .slot_o (route_slot),
      .route_o(route_sel)
  );

  bw_delay #(
      .data_t(logic [HASH_W-1:0]),
      .CYCLES(t_ecmp(CFG) - t_em(CFG))
  ) u_hash_delay (
      .clk (clk),
      .din (route_meta.hash),
      .dout(route_hash)
  );

  bw_ecmp #(
      .CFG        (CFG),
      .route_sel_t(bw_route_sel_t),
      .ecmp_out_t (bw_ecmp_out_t),
      .mop_t      (bw_mop_t),
      .rd_ret_t   (bw_rd_ret_t)
  ) u_ecmp (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .init_i   (init),
      .mop_i    (mop),
      .done_o   (done_ecmp),
      .rd_ret_o (ret_ecmp),
      .ecc_evt_o(ecc_evt[5]),
      .slot_i   (route_slot),
      .route_i  (route_sel),
      .hash_i   (route_hash),
      .slot_o   (ecmp_slot_early),
      .ecmp_o   (ecmp_out_early)
  );

  // The ECMP result waits when the ACL branch ends later
  bw_slot_delay #(
      .CYCLES(t_final(CFG) - t_ecmp(CFG) - lat_ecmp(CFG))
  ) u_ecmp_slot_align (
      .clk  (clk),
      .rst_n(rst_sync_n),
      .din  (ecmp_slot_early),
      .dout (ecmp_slot)
  );

  bw_delay #(
      .data_t(bw_ecmp_out_t),
      .CYCLES(t_final(CFG) - t_ecmp(CFG) - lat_ecmp(CFG))
  ) u_ecmp_align (
      .clk (clk),
      .din (ecmp_out_early),
      .dout(ecmp_out)
  );

  bw_delay #(
      .data_t(bw_meta_t),
      .CYCLES(t_final(CFG) - t_em(CFG))
  ) u_meta_final (
      .clk (clk),
      .din (route_meta),
      .dout(final_meta)
  );

  // ===========================================================================
  // ACL branch
  // ===========================================================================

  bw_slot_t     walk_slot;
  bw_walk_out_t walk_out;
  bw_acl_out_t  acl_out;
  bw_acl_out_t  acl_final;

  bw_acl_walk #(
      .CFG       (CFG),
      .keys_t    (bw_keys_t),
      .walk_out_t(bw_walk_out_t),
      .mop_t     (bw_mop_t),
      .rd_ret_t  (bw_rd_ret_t)
  ) u_acl_walk (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .init_i   (init),
      .mop_i    (mop),
      .done_o   (done_walk),
      .rd_ret_o (ret_walk),
      .ecc_evt_o(ecc_evt[3]),
      .slot_i   (parse_slot),
      .profile_i(key_profile),
      .keys_i   (keys),
      .slot_o   (walk_slot),
      .walk_o   (walk_out)
  );

  bw_acl_bucket #(
      .CFG       (CFG),
      .walk_out_t(bw_walk_out_t),
      .acl_out_t (bw_acl_out_t),
      .mop_t     (bw_mop_t),
      .rd_ret_t  (bw_rd_ret_t)
  ) u_acl_bucket (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .init_i   (init),
      .mop_i    (mop),
      .done_o   (done_bucket),
      .rd_ret_o (ret_bucket),
      .ecc_evt_o(ecc_evt[4]),
      .slot_i   (walk_slot),
      .walk_i   (walk_out),
      .acl_o    (acl_out)
  );

  bw_delay #(
      .data_t(bw_acl_out_t),
      .CYCLES(t_final(CFG) - t_acl_done(CFG))
  ) u_acl_delay (
      .clk (clk),
      .din (acl_out),
      .dout(acl_final)
  );

  // ===========================================================================
  // Final resolution and result FIFO
  // ===========================================================================

  logic         res_valid;
  logic         res_version;
  result_t      res;
  result_t      m_res;
  bw_stat_evt_t stat;

  bw_resolve #(
      .CFG       (CFG),
      .ecmp_out_t(bw_ecmp_out_t),
      .acl_out_t (bw_acl_out_t),
      .result_t  (result_t)
  ) u_resolve (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .slot_i       (ecmp_slot),
      .meta_i       (final_meta),
      .ecmp_i       (ecmp_out),
      .acl_i        (acl_final),
      .res_valid_o  (res_valid),
      .res_version_o(res_version),
      .res_o        (res),
      .stat_o       (stat)
  );

  bw_result_fifo #(
      .CFG     (CFG),
      .result_t(result_t)
  ) u_result_fifo (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .push_i     (res_valid),
      .push_data_i(res),
      .m_valid    (m_res_tvalid),
      .m_ready    (m_res_tready),
      .m_data     (m_res),
      .pop_o      (credit_ret)
  );

  assign m_res_tdata = RES_W'(m_res);
  assign m_res_tlast = 1'b1;

  // ===========================================================================
  // Update, ECC and registers
  // ===========================================================================

  bw_scrub_rd_t                scrub_rd;
  logic                        scrub_rd_ack;
  bw_scrub_wb_t                scrub_wb;
  logic                        scrub_wb_ack;
  logic                        scrub_wb_cancel;
  bw_rd_ret_t                  scrub_ret;
  bw_upd_status_t              upd_status;
  bw_upd_evt_t                 upd_evt;
  bw_ecc_status_t              ecc_status;
  bw_ecc_irq_t                 ecc_irq;
  logic                        ecc_log_pop;
  logic           [BANK_W-1:0] ecc_count_sel;
  logic           [      31:0] ecc_count;
  logic                        scrub_pos_set;
  bw_scrub_pos_t               scrub_pos;

  // at most one maintenance read is in flight, so the returns never collide
  assign rd_ret = ret_kb | ret_lpm | ret_em | ret_walk | ret_bucket | ret_ecmp;

  bw_update #(
      .CFG     (CFG),
      .AXI_ID_W(AXI_ID_W),
      .AXI_AW  (AXI_AW),
      .mop_t   (bw_mop_t),
      .rd_ret_t(bw_rd_ret_t)
  ) u_update (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .s_axi_awid       (s_axi_awid),
      .s_axi_awaddr     (s_axi_awaddr),
      .s_axi_awlen      (s_axi_awlen),
      .s_axi_awsize     (s_axi_awsize),
      .s_axi_awburst    (s_axi_awburst),
      .s_axi_awvalid    (s_axi_awvalid),
      .s_axi_awready    (s_axi_awready),
      .s_axi_wdata      (s_axi_wdata),
      .s_axi_wstrb      (s_axi_wstrb),
      .s_axi_wlast      (s_axi_wlast),
      .s_axi_wvalid     (s_axi_wvalid),
      .s_axi_wready     (s_axi_wready),
      .s_axi_bid        (s_axi_bid),
      .s_axi_bresp      (s_axi_bresp),
      .s_axi_bvalid     (s_axi_bvalid),
      .s_axi_bready     (s_axi_bready),
      .s_axi_arid       (s_axi_arid),
      .s_axi_araddr     (s_axi_araddr),
      .s_axi_arlen      (s_axi_arlen),
      .s_axi_arsize     (s_axi_arsize),
      .s_axi_arburst    (s_axi_arburst),
      .s_axi_arvalid    (s_axi_arvalid),
      .s_axi_arready    (s_axi_arready),
      .s_axi_rid        (s_axi_rid),
      .s_axi_rdata      (s_axi_rdata),
      .s_axi_rresp      (s_axi_rresp),
      .s_axi_rlast      (s_axi_rlast),
      .s_axi_rvalid     (s_axi_rvalid),
      .s_axi_rready     (s_axi_rready),
      .init_done_i      (init_done),
      .mslot_req_o      (mslot_req),
      .mslot_mask_o     (mslot_mask),
      .mslot_grant_i    (upd_grant),
      .epoch_o          (epoch),
      .hdr_admit_i      (hdr_admit),
      .hdr_version_i    (hdr_version),
      .res_push_i       (res_valid),
      .res_version_i    (res_version),
      .mop_o            (mop),
      .done_i           (done_kb | done_lpm | done_em | done_walk | done_bucket | done_ecmp),
      .rd_ret_i         (rd_ret),
      .scrub_rd_i       (scrub_rd),
      .scrub_rd_ack_o   (scrub_rd_ack),
      .scrub_wb_i       (scrub_wb),
      .scrub_wb_ack_o   (scrub_wb_ack),
      .scrub_wb_cancel_o(scrub_wb_cancel),
      .scrub_ret_o      (scrub_ret),
      .status_o         (upd_status),
      .evt_o            (upd_evt)
  );

  bw_ecc #(
      .CFG     (CFG),
      .SOURCES (ECC_SOURCES),
      .rd_ret_t(bw_rd_ret_t)
  ) u_ecc (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .init_o           (init),
      .init_done_o      (init_done),
      .scrub_en_i       (scrub_en),
      .scrub_rd_o       (scrub_rd),
      .scrub_rd_ack_i   (scrub_rd_ack),
      .scrub_ret_i      (scrub_ret),
      .scrub_wb_o       (scrub_wb),
      .scrub_wb_ack_i   (scrub_wb_ack),
      .scrub_wb_cancel_i(scrub_wb_cancel),
      .scrub_pos_set_i  (scrub_pos_set),
      .scrub_pos_i      (scrub_pos),
      .evt_i            (ecc_evt),
      .log_pop_i        (ecc_log_pop),
      .count_sel_i      (ecc_count_sel),
      .count_o          (ecc_count),
      .status_o         (ecc_status),
      .irq_o            (ecc_irq)
  );

  bw_csr_stats #(
      .CFG(CFG)
  ) u_csr_stats (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready),
      .admit_en_o     (admit_en),
      .scrub_en_o     (scrub_en),
      .tkey_o         (tkey),
      .init_done_i    (init_done),
      .epoch_i        (epoch),
      .upd_status_i   (upd_status),
      .upd_evt_i      (upd_evt),
      .ecc_status_i   (ecc_status),
      .ecc_irq_i      (ecc_irq),
      .ecc_log_pop_o  (ecc_log_pop),
      .ecc_count_sel_o(ecc_count_sel),
      .ecc_count_i    (ecc_count),
      .scrub_pos_set_o(scrub_pos_set),
      .scrub_pos_o    (scrub_pos),
      .snap_slot_req_o(snap_slot_req),
      .hdr_admit_i    (hdr_admit),
      .mslot_i        (mslot_grant),
      .res_out_i      (credit_ret),
      .stat_i         (stat),
      .irq_o          (irq)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  if (t_acl_done(CFG) > t_final(CFG)) begin : g_acl_done_check
    $error(
        "bw_top: ACL result at cycle %0d, after final resolution at %0d",
        t_acl_done(
            CFG
        ),
        t_final(
            CFG
        )
    );
  end

  property p_res_stable;
    @(posedge clk) disable iff (!rst_sync_n)
      m_res_tvalid && !m_res_tready |=> m_res_tvalid && $stable(
        m_res_tdata
    );
  endproperty
  a_res_stable :
  assert property (p_res_stable);

  property p_one_read_return;
    @(posedge clk) disable iff (!rst_sync_n) $onehot0(
        {
          ret_kb.valid,
          ret_lpm.valid,
          ret_em.valid,
          ret_walk.valid,
          ret_bucket.valid,
          ret_ecmp.valid
        }
    );
  endproperty
  a_one_read_return :
  assert property (p_one_read_return);

  // Each bank belongs to one unit, and a bank that the build leaves out
  // (the walk arrays 5 and 17, ECMP banks past the members) executes nothing.
  function automatic logic [BANKS-1:0] present_banks(input bw_cfg_t cfg);
    logic [BANKS-1:0] present;
    present = '0;
    for (int b = 0; b < NUM_BANKS; b++) present[b] = bank_op_depth(cfg, b) > 0;
    return present;
  endfunction

  localparam logic [BANKS-1:0] PRESENT_BANKS = present_banks(CFG);

  logic [ECC_SOURCES-1:0][BANKS-1:0] done_unit;
  logic [      BANKS-1:0]            done_seen;
  logic [      BANKS-1:0]            done_twice;
  logic [      BANKS-1:0]            error_seen;

  assign done_unit = {done_ecmp, done_bucket, done_walk, done_em, done_lpm, done_kb};

  always_comb begin
    done_seen  = '0;
    done_twice = '0;
    error_seen = '0;
    for (int u = 0; u < ECC_SOURCES; u++) begin
      done_twice = done_twice | (done_seen & done_unit[u]);
      done_seen  = done_seen | done_unit[u];
      error_seen = error_seen | ecc_evt[u].sbe | ecc_evt[u].dbe;
    end
  end

  property p_done_one_unit;
    @(posedge clk) disable iff (!rst_sync_n) done_twice == '0;
  endproperty
  a_done_one_unit :
  assert property (p_done_one_unit);

  property p_done_present_bank;
    @(posedge clk) disable iff (!rst_sync_n) (done_seen & ~PRESENT_BANKS) == '0;
  endproperty
  a_done_present_bank :
  assert property (p_done_present_bank);

  property p_ecc_present_bank;
    @(posedge clk) disable iff (!rst_sync_n) (error_seen & ~PRESENT_BANKS) == '0;
  endproperty
  a_ecc_present_bank :
  assert property (p_ecc_present_bank);

  property p_result_needs_header;
    @(posedge clk) disable iff (!rst_sync_n) res_valid == $past(
        ecmp_slot.hdr, LAT_FINAL
    );
  endproperty
  a_result_needs_header :
  assert property (p_result_needs_header);
`endif

endmodule
