// =============================================================================
// bw_ecc.sv : table initialization, scrubber and error log
// =============================================================================

module bw_ecc #(
    parameter bw_pkg::bw_cfg_t CFG      = bw_pkg::BW_CFG_DEFAULT,
    parameter int              SOURCES  = 6,
    parameter type             rd_ret_t = bw_pkg::bw_rd_ret_t
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    output bw_pkg::bw_init_t                            init_o,
    output logic                                        init_done_o,
    input  logic                                        scrub_en_i,
    output bw_pkg::bw_scrub_rd_t                        scrub_rd_o,
    input  logic                                        scrub_rd_ack_i,
    input  rd_ret_t                                     scrub_ret_i,
    output bw_pkg::bw_scrub_wb_t                        scrub_wb_o,
    input  logic                                        scrub_wb_ack_i,
    input  logic                                        scrub_wb_cancel_i,
    input  logic                                        scrub_pos_set_i,
    input  bw_pkg::bw_scrub_pos_t                       scrub_pos_i,
    input  bw_pkg::bw_ecc_evt_t    [       SOURCES-1:0] evt_i,
    input  logic                                        log_pop_i,
    input  logic                   [bw_pkg::BANK_W-1:0] count_sel_i,
    output logic                   [              31:0] count_o,
    output bw_pkg::bw_ecc_status_t                      status_o,
    output bw_pkg::bw_ecc_irq_t                         irq_o
);

  import bw_pkg::*;

  localparam int INIT_ROWS = init_rows(CFG);

  // ===========================================================================
  // Initialization sweep
  // ===========================================================================

  // The sweep starts in reset, so row 0 is cleared on the first clock after
  // release and init_done rises INIT_ROWS cycles after release.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_o.active <= 1'b1;
      init_o.row    <= '0;
      init_done_o   <= 1'b0;
    end else if (init_o.active) begin
      init_o.row <= init_o.row + 1'b1;
      if (init_o.row == INIT_ROW_W'(INIT_ROWS - 1)) begin
        init_o.active <= 1'b0;
        init_done_o   <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Scrubber
  // ===========================================================================

  logic scrub_fixed;

  bw_ecc_scrub #(
      .CFG     (CFG),
      .rd_ret_t(rd_ret_t)
  ) u_scrub (
      .clk              (clk),
      .rst_n            (rst_n),
      .run_i            (scrub_en_i && init_done_o),
      .scrub_rd_o       (scrub_rd_o),
      .scrub_rd_ack_i   (scrub_rd_ack_i),
      .scrub_ret_i      (scrub_ret_i),
      .scrub_wb_o       (scrub_wb_o),
      .scrub_wb_ack_i   (scrub_wb_ack_i),
      .scrub_wb_cancel_i(scrub_wb_cancel_i),
      .pos_set_i        (scrub_pos_set_i),
      .pos_i            (scrub_pos_i),
      .pos_o            (status_o.scrub_pos),
      .fixed_o          (scrub_fixed),
      .passes_o         (status_o.scrub_passes)
  );

  // ===========================================================================
  // Error counters and log
  // ===========================================================================

  logic log_sbe;
  logic log_dbe;

  bw_ecc_log #(
      .CFG    (CFG),
      .SOURCES(SOURCES)
  ) u_log (
      .clk        (clk),
      .rst_n      (rst_n),
      .evt_i      (evt_i),
      .pop_i      (log_pop_i),
      .count_sel_i(count_sel_i),
      .count_o    (count_o),
      .head_o     (status_o.head),
      .level_o    (status_o.level),
      .overflow_o (status_o.overflow),
      .sbe_o      (log_sbe),
      .dbe_o      (log_dbe)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_o <= '0;
    end else begin
      irq_o.sbe         <= log_sbe;
      irq_o.dbe         <= log_dbe;
      irq_o.scrub_fixed <= scrub_fixed;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (INIT_ROWS > 0 && INIT_ROWS <= 2 ** INIT_ROW_W)
    else $fatal(1, "bw_ecc: %0d initialization rows do not fit the row counter", INIT_ROWS);
  end

  property p_done_sticky;
    @(posedge clk) disable iff (!rst_n) init_done_o |=> init_done_o;
  endproperty
  a_done_sticky :
  assert property (p_done_sticky);

  property p_done_excludes_active;
    @(posedge clk) disable iff (!rst_n) !(init_done_o && init_o.active);
  endproperty
  a_done_excludes_active :
  assert property (p_done_excludes_active);
`endif

endmodule
