// =============================================================================
// bw_csr_stats.sv : registers, counters and interrupts
// =============================================================================

module bw_csr_stats #(
    parameter bw_pkg::bw_cfg_t CFG = bw_pkg::BW_CFG_DEFAULT
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    // register port
    input  logic                   [bw_pkg::AXIL_AW-1:0] s_axil_awaddr,
    input  logic                                         s_axil_awvalid,
    output logic                                         s_axil_awready,
    input  logic                   [               31:0] s_axil_wdata,
    input  logic                   [                3:0] s_axil_wstrb,
    input  logic                                         s_axil_wvalid,
    output logic                                         s_axil_wready,
    output logic                   [                1:0] s_axil_bresp,
    output logic                                         s_axil_bvalid,
    input  logic                                         s_axil_bready,
    input  logic                   [bw_pkg::AXIL_AW-1:0] s_axil_araddr,
    input  logic                                         s_axil_arvalid,
    output logic                                         s_axil_arready,
    output logic                   [               31:0] s_axil_rdata,
    output logic                   [                1:0] s_axil_rresp,
    output logic                                         s_axil_rvalid,
    input  logic                                         s_axil_rready,
    // control
    output logic                                         admit_en_o,
    output logic                                         scrub_en_o,
    output logic                   [ bw_pkg::TKEY_W-1:0] tkey_o,
    // status and events
    input  logic                                         init_done_i,
    input  logic                   [bw_pkg::EPOCH_W-1:0] epoch_i,
    input  bw_pkg::bw_upd_status_t                       upd_status_i,
    input  bw_pkg::bw_upd_evt_t                          upd_evt_i,
    input  bw_pkg::bw_ecc_status_t                       ecc_status_i,
    input  bw_pkg::bw_ecc_irq_t                          ecc_irq_i,
    output logic                                         ecc_log_pop_o,
    output logic                   [ bw_pkg::BANK_W-1:0] ecc_count_sel_o,
    input  logic                   [               31:0] ecc_count_i,
    output logic                                         scrub_pos_set_o,
    output bw_pkg::bw_scrub_pos_t                        scrub_pos_o,
    output logic                                         snap_slot_req_o,
    input  logic                                         hdr_admit_i,
    input  logic                                         mslot_i,
    input  logic                                         res_out_i,
    input  bw_pkg::bw_stat_evt_t                         stat_i,
    output logic                                         irq_o
);

  import bw_pkg::*;

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [AXIL_AW-1:0] A_ID = 'h000;
  localparam logic [AXIL_AW-1:0] A_VERSION = 'h004;
  localparam logic [AXIL_AW-1:0] A_CONFIG0 = 'h008;
  localparam logic [AXIL_AW-1:0] A_CONFIG1 = 'h00C;
  localparam logic [AXIL_AW-1:0] A_CONFIG2 = 'h010;
  localparam logic [AXIL_AW-1:0] A_CONFIG3 = 'h014;
  localparam logic [AXIL_AW-1:0] A_CONFIG4 = 'h018;
  localparam logic [AXIL_AW-1:0] A_CONFIG5 = 'h01C;
  localparam logic [AXIL_AW-1:0] A_CTRL = 'h020;
  localparam logic [AXIL_AW-1:0] A_STATUS = 'h024;
  localparam logic [AXIL_AW-1:0] A_EPOCH = 'h028;
  localparam logic [AXIL_AW-1:0] A_SEQ_DONE = 'h02C;
  localparam logic [AXIL_AW-1:0] A_CMD_ERR = 'h030;
  localparam logic [AXIL_AW-1:0] A_DRAIN_COUNT = 'h034;
  localparam logic [AXIL_AW-1:0] A_DRAIN_WAIT = 'h038;
  localparam logic [AXIL_AW-1:0] A_WRITES = 'h03C;
  localparam logic [AXIL_AW-1:0] A_IRQ_STATUS = 'h040;
  localparam logic [AXIL_AW-1:0] A_IRQ_ENABLE = 'h044;
  localparam logic [AXIL_AW-1:0] A_CONFIG6 = 'h048;
  localparam logic [AXIL_AW-1:0] A_TKEY0 = 'h080;
  localparam logic [AXIL_AW-1:0] A_ADMIT_LO = 'h100;
  localparam logic [AXIL_AW-1:0] A_ADMIT_HI = 'h104;
  localparam logic [AXIL_AW-1:0] A_RESULT_LO = 'h108;
  localparam logic [AXIL_AW-1:0] A_RESULT_HI = 'h10C;
  localparam logic [AXIL_AW-1:0] A_MSLOT_LO = 'h110;
  localparam logic [AXIL_AW-1:0] A_MSLOT_HI = 'h114;
  localparam logic [AXIL_AW-1:0] A_EXC_COUNT0 = 'h180;
  localparam logic [AXIL_AW-1:0] A_ECC_LOG_HEAD = 'h200;
  localparam logic [AXIL_AW-1:0] A_ECC_LOG_STATUS = 'h204;
  localparam logic [AXIL_AW-1:0] A_ECC_LOG_POP = 'h208;
  localparam logic [AXIL_AW-1:0] A_ECC_COUNT_SEL = 'h20C;
  localparam logic [AXIL_AW-1:0] A_ECC_COUNT = 'h210;
  localparam logic [AXIL_AW-1:0] A_SCRUB_PASSES = 'h214;
  localparam logic [AXIL_AW-1:0] A_SCRUB_POS = 'h218;
  localparam logic [AXIL_AW-1:0] A_RULE_SEL = 'h300;
  localparam logic [AXIL_AW-1:0] A_RULE_CNT_LO = 'h304;
  localparam logic [AXIL_AW-1:0] A_RULE_CNT_HI = 'h308;

  localparam logic [31:0] ID_VALUE = 32'h4257_4143;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam int TKEY_REGS = TKEY_BYTES / 4;
  localparam int EXC_COUNTERS = int'(EXC_ECC) + 1;
  localparam int IRQ_CAUSES = 7;
  localparam int RULE_CNT_W = 48;
  localparam int CMD_ERR_CNT_W = 24;

  // Bank and address fields of ECC_LOG_HEAD and SCRUB_POS
  localparam int LOG_BANK_LSB = 2;
  localparam int LOG_ADDR_LSB = LOG_BANK_LSB + BANK_W;
  localparam int POS_BANK_LSB = 24;

  // Microsoft RSS verification key, byte 0 first
  localparam logic [TKEY_W-1:0] TKEY_RESET =
      320'h6d5a56da_255b0ec2_4167253d_43a38fb0_d0ca2bcb_ae7b30b4_77cb2da3_8030f20c_6a42b73b_beac01fa;

  typedef enum int {
    IRQ_DRAIN_DONE   = 0,
    IRQ_CMD_ERR      = 1,
    IRQ_SEQ_DONE     = 2,
    IRQ_ECC_SBE      = 3,
    IRQ_ECC_DBE      = 4,
    IRQ_SCRUB_FIXED  = 5,
    IRQ_LOG_OVERFLOW = 6
  } irq_cause_e;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  function automatic logic [31:0] config_word(input int unsigned b3, input int unsigned b2,
                                              input int unsigned b1, input int unsigned b0);
    return (32'(b3) << 24) | (32'(b2) << 16) | (32'(b1) << 8) | 32'(b0);
  endfunction

  localparam logic [31:0] CONFIG0_VALUE = {16'(CFG.em_entries), 16'(CFG.acl_rules)};
  localparam logic [31:0] CONFIG1_VALUE = config_word(
      CFG.acl_tables, CFG.ecmp_members, CFG.vrf_bits, CFG.ports
  );
  localparam logic [31:0] CONFIG2_VALUE = {
    8'(CFG.cmd_queue_depth), 8'(CFG.res_fifo_depth), 16'(CFG.ecmp_groups)
  };
  localparam logic [31:0] CONFIG3_VALUE = config_word(
      CFG.lpm_deep_aw, CFG.lpm_n3_aw, CFG.lpm_n2_aw, CFG.lpm_n1_aw
  );
  localparam logic [31:0] CONFIG4_VALUE = config_word(
      CFG.em_stash, CFG.em_flow_aw, CFG.em_host_aw, CFG.lpm_res_aw
  );
  localparam logic [31:0] CONFIG5_VALUE = config_word(
      CFG.rb_queue_depth, CFG.acl_leaf_aw, CFG.acl_hash_aw, CFG.acl_node_aw
  );
  localparam logic [31:0] CONFIG6_VALUE = config_word(0, 0, NUM_BANKS, CFG.acl_desc_aw);

  // ===========================================================================
  // AXI4-Lite channels
  // ===========================================================================

  logic               alive;
  logic               aw_held;
  logic [AXIL_AW-1:0] aw_addr;
  logic               w_held;
  logic [       31:0] w_data;
  logic [        3:0] w_strb;
  logic               ar_held;
  logic [AXIL_AW-1:0] ar_addr;
  logic               wr_go;
  logic               rd_go;
  logic               wr_hit;
  logic               rd_hit;
  logic [       31:0] rd_value;
  logic [       31:0] wr_mask;

  // Ready stays low in reset and for the cycle after, through alive
  assign s_axil_awready = alive && !aw_held;
  assign s_axil_wready  = alive && !w_held;
  assign s_axil_arready = alive && !ar_held && !s_axil_rvalid;

  assign wr_go          = aw_held && w_held && !s_axil_bvalid;
  assign rd_go          = ar_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive         <= 1'b0;
      aw_held       <= 1'b0;
      w_held        <= 1'b0;
      ar_held       <= 1'b0;
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= '0;
      s_axil_rvalid <= 1'b0;
      s_axil_rresp  <= '0;
    end else begin
      alive <= 1'b1;

      if (s_axil_awvalid && s_axil_awready) begin
        aw_held <= 1'b1;
      end else if (wr_go) begin
        aw_held <= 1'b0;
      end

      if (s_axil_wvalid && s_axil_wready) begin
        w_held <= 1'b1;
      end else if (wr_go) begin
        w_held <= 1'b0;
      end

      if (wr_go) begin
        s_axil_bvalid <= 1'b1;
        s_axil_bresp  <= wr_hit ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_bready) begin
        s_axil_bvalid <= 1'b0;
      end

      if (s_axil_arvalid && s_axil_arready) begin
        ar_held <= 1'b1;
      end else if (rd_go) begin
        ar_held <= 1'b0;
      end

      if (rd_go) begin
        s_axil_rvalid <= 1'b1;
        s_axil_rresp  <= rd_hit ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      aw_addr <= s_axil_awaddr & ~AXIL_AW'(3);
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_data <= s_axil_wdata;
      w_strb <= s_axil_wstrb;
    end
    if (s_axil_arvalid && s_axil_arready) begin
      ar_addr <= s_axil_araddr & ~AXIL_AW'(3);
    end
    if (rd_go) begin
      s_axil_rdata <= rd_hit ? rd_value : '0;
    end
  end

  assign wr_mask = {{8{w_strb[3]}}, {8{w_strb[2]}}, {8{w_strb[1]}}, {8{w_strb[0]}}};

  // ===========================================================================
  // Write decode
  // ===========================================================================

  logic                 sel_ctrl;
  logic                 sel_irq_status;
  logic                 sel_irq_enable;
  logic [TKEY_REGS-1:0] sel_tkey;
  logic                 sel_log_pop;
  logic                 sel_count_sel;
  logic                 sel_rule_sel;
  logic                 sel_scrub_pos;
  logic                 sel_read_only;
  logic                 wr_rule_sel;

  always_comb begin
    sel_ctrl       = 1'b0;
    sel_irq_status = 1'b0;
    sel_irq_enable = 1'b0;
    sel_tkey       = '0;
    sel_log_pop    = 1'b0;
    sel_count_sel  = 1'b0;
    sel_rule_sel   = 1'b0;
    sel_scrub_pos  = 1'b0;
    sel_read_only  = 1'b0;
    case (aw_addr)
      A_CTRL:          sel_ctrl = 1'b1;
      A_IRQ_STATUS:    sel_irq_status = 1'b1;
      A_IRQ_ENABLE:    sel_irq_enable = 1'b1;
      A_ECC_LOG_POP:   sel_log_pop = 1'b1;
      A_ECC_COUNT_SEL: sel_count_sel = 1'b1;
      A_RULE_SEL:      sel_rule_sel = 1'b1;
      A_SCRUB_POS:     sel_scrub_pos = 1'b1;

      // Writes to read-only registers are ignored and answered OKAY
      A_ID, A_VERSION, A_CONFIG0, A_CONFIG1, A_CONFIG2, A_CONFIG3, A_CONFIG4, A_CONFIG5, A_CONFIG6, A_STATUS, A_EPOCH,
      A_SEQ_DONE, A_CMD_ERR, A_DRAIN_COUNT, A_DRAIN_WAIT, A_WRITES, A_ADMIT_LO, A_ADMIT_HI, A_RESULT_LO,
      A_RESULT_HI, A_MSLOT_LO, A_MSLOT_HI, A_ECC_LOG_HEAD, A_ECC_LOG_STATUS, A_ECC_COUNT, A_SCRUB_PASSES,
      A_RULE_CNT_LO, A_RULE_CNT_HI:
      sel_read_only = 1'b1;

      default: begin
        sel_read_only = (aw_addr >= A_EXC_COUNT0) && (aw_addr < A_EXC_COUNT0 + AXIL_AW'(4 * EXC_COUNTERS));
        for (int n = 0; n < TKEY_REGS; n++) begin
          if (aw_addr == A_TKEY0 + AXIL_AW'(4 * n)) sel_tkey[n] = 1'b1;
        end
      end
    endcase
  end

  assign wr_hit = |{sel_ctrl, sel_irq_status, sel_irq_enable, sel_tkey, sel_log_pop, sel_count_sel, sel_rule_sel,
                    sel_scrub_pos, sel_read_only};
  assign wr_rule_sel = wr_go && sel_rule_sel;

  // ===========================================================================
  // Control registers
  // ===========================================================================

  logic [ TKEY_REGS-1:0][31:0] tkey_reg;
  logic [IRQ_CAUSES-1:0]       irq_enable;
  logic [    RULE_W-1:0]       rule_sel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_en_o      <= 1'b1;
      scrub_en_o      <= 1'b0;
      irq_enable      <= '0;
      ecc_count_sel_o <= '0;
      rule_sel        <= '0;
      ecc_log_pop_o   <= 1'b0;
      for (int n = 0; n < TKEY_REGS; n++) begin
        tkey_reg[n] <= TKEY_RESET[TKEY_W-32*(n+1)+:32];
      end
    end else begin
      ecc_log_pop_o <= wr_go && sel_log_pop && (w_strb != '0);
      if (wr_go && sel_ctrl && w_strb[0]) begin
        admit_en_o <= w_data[0];
        scrub_en_o <= w_data[1];
      end
      if (wr_go && sel_irq_enable && w_strb[0]) begin
        irq_enable <= w_data[IRQ_CAUSES-1:0];
      end
      if (wr_go && sel_count_sel && w_strb[0]) begin
        ecc_count_sel_o <= w_data[BANK_W-1:0];
      end
      if (wr_rule_sel) begin
        rule_sel <= (rule_sel & ~wr_mask[RULE_W-1:0]) | (w_data[RULE_W-1:0] & wr_mask[RULE_W-1:0]);
      end
      for (int n = 0; n < TKEY_REGS; n++) begin
        if (wr_go && sel_tkey[n]) begin
          tkey_reg[n] <= (tkey_reg[n] & ~wr_mask) | (w_data & wr_mask);
        end
      end
    end
  end

  // ===========================================================================
  // Scrub position
  // ===========================================================================

  // Bytes not written keep the position the scrubber holds at the write
  logic [31:0] scrub_pos_now;
  logic [31:0] scrub_pos_new;

  always_comb begin
    scrub_pos_now                       = '0;
    scrub_pos_now[ADDR_W-1:0]           = ecc_status_i.scrub_pos.addr;
    scrub_pos_now[POS_BANK_LSB+:BANK_W] = ecc_status_i.scrub_pos.bank;
  end

  logic unused_pos_bits;

  assign scrub_pos_new = (scrub_pos_now & ~wr_mask) | (w_data & wr_mask);
  assign unused_pos_bits = ^{scrub_pos_new[31:POS_BANK_LSB+BANK_W], scrub_pos_new[POS_BANK_LSB-1:ADDR_W]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_pos_set_o <= 1'b0;
      scrub_pos_o     <= '0;
    end else begin
      scrub_pos_set_o <= wr_go && sel_scrub_pos && (w_strb != '0);
      if (wr_go && sel_scrub_pos) begin
        scrub_pos_o.bank <= scrub_pos_new[POS_BANK_LSB+:BANK_W];
        scrub_pos_o.addr <= scrub_pos_new[ADDR_W-1:0];
      end
    end
  end

  // Key byte 4n+j sits in bits 31-8j:24-8j of TOEPLITZ_KEYn and in bits
  // 8(4n+j)+7:8(4n+j) of tkey_o.
  for (genvar n = 0; n < TKEY_REGS; n++) begin : g_tkey
    for (genvar j = 0; j < 4; j++) begin : g_byte
      assign tkey_o[8*(4*n+j)+:8] = tkey_reg[n][31-8*j-:8];
    end
  end

  // ===========================================================================
  // Interrupts
  // ===========================================================================

  logic [IRQ_CAUSES-1:0] irq_status;
  logic [IRQ_CAUSES-1:0] irq_set;
  logic [IRQ_CAUSES-1:0] irq_clear;
  logic                  overflow_q;

  always_comb begin
    irq_set                   = '0;
    irq_set[IRQ_DRAIN_DONE]   = upd_evt_i.drain_done;
    irq_set[IRQ_CMD_ERR]      = upd_evt_i.cmd_err;
    irq_set[IRQ_SEQ_DONE]     = upd_evt_i.seq_done;
    irq_set[IRQ_ECC_SBE]      = ecc_irq_i.sbe;
    irq_set[IRQ_ECC_DBE]      = ecc_irq_i.dbe;
    irq_set[IRQ_SCRUB_FIXED]  = ecc_irq_i.scrub_fixed;
    irq_set[IRQ_LOG_OVERFLOW] = ecc_status_i.overflow && !overflow_q;
  end

  assign irq_clear = (wr_go && sel_irq_status && w_strb[0]) ? w_data[IRQ_CAUSES-1:0] : '0;

  // A cause raised in the cycle of its clear stays set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= '0;
      overflow_q <= 1'b0;
      irq_o      <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
      overflow_q <= ecc_status_i.overflow;
      irq_o      <= |(irq_status & irq_enable);
    end
  end

  // ===========================================================================
  // Traffic, exception and command error counters
  // ===========================================================================

  typedef enum int {
    TR_ADMIT  = 0,
    TR_RESULT = 1,
    TR_MSLOT  = 2
  } traffic_e;

  localparam int TRAFFIC = 3;

  logic [      TRAFFIC-1:0][63:0] traffic;
  logic [      TRAFFIC-1:0][31:0] traffic_hi;
  logic [      TRAFFIC-1:0]       traffic_inc;
  logic [ EXC_COUNTERS-1:0][31:0] exc_count;
  logic [CMD_ERR_CNT_W-1:0]       cmd_err_count;
  logic                           unused_action;

  // the action of a result has no counter
  assign unused_action          = ^stat_i.action;

  assign traffic_inc[TR_ADMIT]  = hdr_admit_i;
  assign traffic_inc[TR_RESULT] = res_out_i;
  assign traffic_inc[TR_MSLOT]  = mslot_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      traffic       <= '0;
      exc_count     <= '0;
      cmd_err_count <= '0;
    end else begin
      for (int t = 0; t < TRAFFIC; t++) begin
        if (traffic_inc[t]) begin
          traffic[t] <= traffic[t] + 1'b1;
        end
      end
      for (int e = 0; e < EXC_COUNTERS; e++) begin
        if (stat_i.valid && int'(stat_i.exc) == e) begin
          exc_count[e] <= exc_count[e] + 1'b1;
        end
      end
      if (upd_evt_i.cmd_err && cmd_err_count != '1) begin
        cmd_err_count <= cmd_err_count + 1'b1;
      end
    end
  end

  // Reading a low half latches the high half of the same counter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      traffic_hi <= '0;
    end else if (rd_go) begin
      for (int t = 0; t < TRAFFIC; t++) begin
        if (ar_addr == A_ADMIT_LO + AXIL_AW'(8 * t)) begin
          traffic_hi[t] <= traffic[t][63:32];
        end
      end
    end
  end

  // ===========================================================================
  // Rule hit counters
  // ===========================================================================

  logic [RULE_CNT_W-1:0] rule_snap;
  logic                  rule_ready;

  // A snapshot asks admission for one maintenance slot. The slot carries no
  // header, so the counter stage sees a cycle without a hit at most one
  // pipeline latency after the grant, whatever the traffic.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_slot_req_o <= 1'b0;
    end else if (wr_rule_sel) begin
      snap_slot_req_o <= 1'b1;
    end else if (mslot_i) begin
      snap_slot_req_o <= 1'b0;
    end
  end

  bw_csr_rule_cnt #(
      .CNT_W(RULE_CNT_W)
  ) u_rule_cnt (
      .clk       (clk),
      .rst_n     (rst_n),
      .hit_i     (stat_i.valid && stat_i.rule_hit),
      .rule_i    (stat_i.rule),
      .sel_req_i (wr_rule_sel),
      .sel_rule_i((rule_sel & ~wr_mask[RULE_W-1:0]) | (w_data[RULE_W-1:0] & wr_mask[RULE_W-1:0])),
      .snap_o    (rule_snap),
      .ready_o   (rule_ready)
  );

  // ===========================================================================
  // Read decode
  // ===========================================================================

  always_comb begin
    rd_hit   = 1'b1;
    rd_value = '0;
    case (ar_addr)
      A_ID:             rd_value = ID_VALUE;
      A_VERSION:        rd_value = VERSION_VALUE;
      A_CONFIG0:        rd_value = CONFIG0_VALUE;
      A_CONFIG1:        rd_value = CONFIG1_VALUE;
      A_CONFIG2:        rd_value = CONFIG2_VALUE;
      A_CONFIG3:        rd_value = CONFIG3_VALUE;
      A_CONFIG4:        rd_value = CONFIG4_VALUE;
      A_CONFIG5:        rd_value = CONFIG5_VALUE;
      A_CONFIG6:        rd_value = CONFIG6_VALUE;
      A_CTRL:           rd_value = {30'd0, scrub_en_o, admit_en_o};
      A_STATUS: begin
        rd_value[0]     = init_done_i;
        rd_value[1]     = upd_status_i.drain_pending;
        rd_value[15:8]  = upd_status_i.queue_level;
        rd_value[23:16] = upd_status_i.rb_level;
      end
      A_EPOCH:          rd_value = 32'(epoch_i);
      A_SEQ_DONE:       rd_value = upd_status_i.seq_done;
      A_CMD_ERR:        rd_value = {cmd_err_count, upd_status_i.cmd_err_code};
      A_DRAIN_COUNT:    rd_value = upd_status_i.drain_count;
      A_DRAIN_WAIT:     rd_value = upd_status_i.drain_wait;
      A_WRITES:         rd_value = upd_status_i.writes;
      A_IRQ_STATUS:     rd_value = 32'(irq_status);
      A_IRQ_ENABLE:     rd_value = 32'(irq_enable);
      A_ADMIT_LO:       rd_value = traffic[TR_ADMIT][31:0];
      A_ADMIT_HI:       rd_value = traffic_hi[TR_ADMIT];
      A_RESULT_LO:      rd_value = traffic[TR_RESULT][31:0];
      A_RESULT_HI:      rd_value = traffic_hi[TR_RESULT];
      A_MSLOT_LO:       rd_value = traffic[TR_MSLOT][31:0];
      A_MSLOT_HI:       rd_value = traffic_hi[TR_MSLOT];
      A_ECC_LOG_HEAD: begin
        rd_value[0]                    = ecc_status_i.head.valid;
        rd_value[1]                    = ecc_status_i.head.dbe;
        rd_value[LOG_BANK_LSB+:BANK_W] = ecc_status_i.head.bank;
        rd_value[LOG_ADDR_LSB+:ADDR_W] = ecc_status_i.head.addr;
      end
      A_ECC_LOG_STATUS: rd_value = {23'd0, ecc_status_i.overflow, ecc_status_i.level};
      A_ECC_LOG_POP:    rd_value = '0;
      A_ECC_COUNT_SEL:  rd_value = 32'(ecc_count_sel_o);
      A_ECC_COUNT:      rd_value = ecc_count_i;
      A_SCRUB_PASSES:   rd_value = ecc_status_i.scrub_passes;
      A_SCRUB_POS:      rd_value = scrub_pos_now;
      A_RULE_SEL:       rd_value = {rule_ready, 19'd0, rule_sel};
      A_RULE_CNT_LO:    rd_value = rule_snap[31:0];
      A_RULE_CNT_HI:    rd_value = {rule_ready, 15'd0, rule_snap[RULE_CNT_W-1:32]};
      default: begin
        rd_hit = 1'b0;
        for (int n = 0; n < TKEY_REGS; n++) begin
          if (ar_addr == A_TKEY0 + AXIL_AW'(4 * n)) begin
            rd_hit   = 1'b1;
            rd_value = tkey_reg[n];
          end
        end
        for (int e = 0; e < EXC_COUNTERS; e++) begin
          if (ar_addr == A_EXC_COUNT0 + AXIL_AW'(4 * e)) begin
            rd_hit   = 1'b1;
            rd_value = exc_count[e];
          end
        end
      end
    endcase
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  property p_bvalid_held;
    @(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
        s_axil_bresp
    );
  endproperty
  a_bvalid_held :
  assert property (p_bvalid_held);

  property p_rvalid_held;
    @(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
        s_axil_rdata
    ) && $stable(
        s_axil_rresp
    );
  endproperty
  a_rvalid_held :
  assert property (p_rvalid_held);

  property p_awvalid_held;
    @(posedge clk) disable iff (!rst_n) s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid;
  endproperty
  a_awvalid_held :
  assert property (p_awvalid_held);

  property p_wvalid_held;
    @(posedge clk) disable iff (!rst_n) s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid;
  endproperty
  a_wvalid_held :
  assert property (p_wvalid_held);

  property p_arvalid_held;
    @(posedge clk) disable iff (!rst_n) s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid;
  endproperty
  a_arvalid_held :
  assert property (p_arvalid_held);

  property p_one_rule_hit;
    @(posedge clk) disable iff (!rst_n) stat_i.rule_hit |-> stat_i.valid;
  endproperty
  a_one_rule_hit :
  assert property (p_one_rule_hit);
`endif

endmodule
