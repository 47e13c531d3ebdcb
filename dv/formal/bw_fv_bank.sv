// =============================================================================
// bw_fv_bank.sv : bank harness, access order through access stages
// =============================================================================

module bw_fv_bank #(
    parameter  int DEPTH      = 4,
    parameter  int DATA_W     = 8,
    parameter  int FIFO_DEPTH = 3,
    parameter  int SWEEP_ROWS = DEPTH + 2,
    localparam int UNITS      = 4,
    localparam int AW         = $clog2(DEPTH),
    localparam int LEVEL_W    = $clog2(FIFO_DEPTH + 1)
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  bw_pkg::bw_mop_t                          mop,
    input  logic            [UNITS-1:0]              mnt_go,
    input  logic            [UNITS-1:0]              lk_en,
    input  logic            [UNITS-1:0][     AW-1:0] lk_addr,
    output logic                                     init_done,
    output logic            [UNITS-1:0][LEVEL_W-1:0] level,
    output logic            [UNITS-1:0]              mnt_reads,
    output logic            [UNITS-1:0]              rd_ret_valid,
    output logic            [UNITS-1:0]              write_seen
);

  import bw_pkg::*;

  // Banks of the stage test build with no stage, one address stage, two
  // address stages, and a read stage with the correction stage: the hash
  // descriptors of ACL levels 0 and 1, the IPv6 walk array of trie stage 2
  // and the IPv6 prefix array of stage 1
  function automatic int unit_bank(input int unit);
    case (unit)
      0:       return int'(bk_acl_desc(0));
      1:       return int'(bk_acl_desc(1));
      2:       return int'(bk_lpm_node(2, 1'b1));
      default: return int'(bk_lpm_pfx(1, 1'b1));
    endcase
  endfunction

  function automatic bw_stages_t unit_stages(input int unit);
    case (unit)
      0:       return '{addr: 2'd0, read: 2'd0, ecc: 1'b0};
      1:       return '{addr: 2'd1, read: 2'd0, ecc: 1'b0};
      2:       return '{addr: 2'd2, read: 2'd0, ecc: 1'b0};
      default: return '{addr: 2'd0, read: 2'd1, ecc: 1'b1};
    endcase
  endfunction

  typedef struct packed {
    logic [1:0]        kind;
    logic [AW-1:0]     row;
    logic              poison;
    logic [DATA_W-1:0] data;
  } entry_t;

  typedef struct packed {
    logic              poison;
    logic [DATA_W-1:0] data;
  } word_t;

  // ===========================================================================
  // Initialization sweep
  // ===========================================================================

  // Same sweep as bw_ecc, over a few rows past the bank depth
  bw_init_t init;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init.active <= 1'b1;
      init.row    <= '0;
      init_done   <= 1'b0;
    end else if (init.active) begin
      init.row <= init.row + 1'b1;
      if (init.row == INIT_ROW_W'(SWEEP_ROWS - 1)) begin
        init.active <= 1'b0;
        init_done   <= 1'b1;
      end
    end
  end

  // Access and result signals of every unit for the concurrent forms
  word_t      [UNITS-1:0]             unit_word;
  logic       [UNITS-1:0][    AW-1:0] unit_row;
  logic       [UNITS-1:0][       1:0] unit_kind;
  logic       [UNITS-1:0][DATA_W-1:0] unit_rdata;
  logic       [UNITS-1:0]             unit_sbe;
  bw_rd_ret_t [UNITS-1:0]             unit_ret;

  for (genvar u = 0; u < UNITS; u++) begin : g_unit
    localparam int BANK = unit_bank(u);
    localparam int LAT = tbl_lat(BANK, DEPTH, DATA_W, 1);
    localparam int LINE = LAT + 2;

    if (tbl_stages(BANK, DEPTH, DATA_W, 1) != unit_stages(u)) begin : g_wrong_build
      $fatal(1, "bw_fv_bank: bank %0d has other stages, build with BW_STAGE_TEST", BANK);
    end

    // =========================================================================
    // Bank
    // =========================================================================

    logic       [       0:0][DATA_W-1:0] rdata;
    logic       [       0:0]             sbe;
    logic       [       0:0]             dbe;
    logic                                done;
    bw_rd_ret_t                          rd_ret;
    logic                                err_sbe;
    logic                                err_dbe;
    logic       [ADDR_W-1:0]             err_addr;

    bw_tbl_bank #(
        .BANK      (BANK),
        .DEPTH     (DEPTH),
        .DATA_W    (DATA_W),
        .COLS      (1),
        .FIFO_DEPTH(FIFO_DEPTH)
    ) u_bank (
        .clk       (clk),
        .rst_n     (rst_n),
        .init_i    (init),
        .mop_i     (mop),
        .mnt_go_i  (mnt_go[u]),
        .lk_en_i   (lk_en[u]),
        .lk_addr_i (lk_addr[u]),
        .rdata_o   (rdata),
        .sbe_o     (sbe),
        .dbe_o     (dbe),
        .done_o    (done),
        .rd_ret_o  (rd_ret),
        .err_sbe_o (err_sbe),
        .err_dbe_o (err_dbe),
        .err_addr_o(err_addr)
    );

    assign rd_ret_valid[u] = rd_ret.valid;
    assign unit_rdata[u]   = rdata[0];
    assign unit_sbe[u]     = sbe[0] || err_sbe;
    assign unit_ret[u]     = rd_ret;

    // =========================================================================
    // Reference operation queue
    // =========================================================================

    entry_t queue      [FIFO_DEPTH];
    entry_t push_entry;
    entry_t head;
    logic   push;

    assign push              = mop.valid && (mop.bank == BANK_W'(BANK));
    assign push_entry.kind   = mop.kind;
    assign push_entry.row    = mop.addr[AW-1:0];
    assign push_entry.poison = mop.poison;
    assign push_entry.data   = mop.data[DATA_W-1:0];
    assign head              = queue[0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        level[u] <= '0;
      end else begin
        level[u] <= level[u] + LEVEL_W'(push) - LEVEL_W'(mnt_go[u]);
      end
    end

    always_ff @(posedge clk) begin
      for (int i = 0; i < FIFO_DEPTH; i++) begin
        if (push && (i == int'(level[u]) - int'(mnt_go[u]))) begin
          queue[i] <= push_entry;
        end else if (mnt_go[u] && (i < FIFO_DEPTH - 1)) begin
          queue[i] <= queue[(i+1)%FIFO_DEPTH];
        end
      end
    end

    // =========================================================================
    // Shadow memory in access order
    // =========================================================================

    logic              write;
    logic              mnt_read;
    logic              read;
    logic  [   AW-1:0] row;
    logic              clear;
    word_t             shadow      [DEPTH];
    word_t             access_word;
    logic  [DEPTH-1:0] known;
    logic  [DEPTH-1:0] fresh;

    assign write        = mnt_go[u] && (head.kind == MOP_WRITE);
    assign mnt_read     = mnt_go[u] && (head.kind != MOP_WRITE);
    assign read         = lk_en[u] || mnt_read;
    assign mnt_reads[u] = mnt_read;
    assign row          = mnt_go[u] ? head.row : lk_addr[u];
    assign clear        = init.active && (int'(init.row) < DEPTH);
    assign access_word  = shadow[row];
    assign unit_word[u] = access_word;
    assign unit_row[u]  = row;
    assign unit_kind[u] = head.kind;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        known <= '0;
        fresh <= '0;
      end else begin
        for (int r = 0; r < DEPTH; r++) begin
          if (clear && (int'(init.row) == r)) begin
            known[r] <= 1'b1;
            fresh[r] <= 1'b1;
          end else if (write && (int'(row) == r)) begin
            fresh[r] <= 1'b0;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int r = 0; r < DEPTH; r++) begin
        if (clear && (int'(init.row) == r)) begin
          shadow[r] <= '0;
        end else if (write && (int'(row) == r)) begin
          shadow[r] <= '{poison: head.poison, data: head.data};
        end
      end
    end

    // =========================================================================
    // Expected results, one entry per cycle since the access
    // =========================================================================

    logic [    LINE:1]             line_read;
    logic [    LINE:1]             line_mnt_read;
    logic [    LINE:1]             line_write;
    logic [    LINE:1]             line_fresh;
    logic [    LINE:1][       1:0] line_kind;
    logic [    LINE:1][    AW-1:0] line_row;
    logic [    LINE:1]             line_poison;
    logic [    LINE:1][DATA_W-1:0] line_data;
    logic [DATA_W-1:0]             rdata_prev;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        line_read     <= '0;
        line_mnt_read <= '0;
        line_write    <= '0;
      end else begin
        line_read     <= {line_read[LINE-1:1], read};
        line_mnt_read <= {line_mnt_read[LINE-1:1], mnt_read};
        line_write    <= {line_write[LINE-1:1], write};
      end
    end

    always_ff @(posedge clk) begin
      line_fresh  <= {line_fresh[LINE-1:1], fresh[row]};
      line_kind   <= {line_kind[LINE-1:1], head.kind};
      line_row    <= {line_row[LINE-1:1], row};
      line_poison <= {line_poison[LINE-1:1], write ? head.poison : access_word.poison};
      line_data   <= {line_data[LINE-1:1], write ? head.data : access_word.data};
      rdata_prev  <= rdata[0];
    end

    // A write between two lookups of its row in adjacent cycles, seen by the
    // second lookup only
    assign write_seen[u] = line_read[LAT] && line_write[LAT+1] && line_read[LAT+2] &&
        (line_row[LAT] == line_row[LAT+1]) && (line_row[LAT+1] == line_row[LAT+2]) &&
        (line_data[LAT] != line_data[LAT+2]) && (rdata[0] == line_data[LAT]) &&
        (rdata_prev == line_data[LAT+2]);

    // =========================================================================
    // Properties for the prover
    // =========================================================================

    a_lookup_order :
    assert property (@(posedge clk) !rst_n || !line_read[LAT] || (rdata[0] == line_data[LAT]));

    a_read_flags :
    assert property (@(posedge clk)
        !rst_n || ((sbe == '0) && (dbe[0] == (line_read[LAT] && line_poison[LAT]))));

    a_read_return :
    assert property (@(posedge clk)
        !rst_n || ((rd_ret.valid == line_mnt_read[LAT+1]) && (!rd_ret.valid ||
        ((rd_ret.kind == line_kind[LAT+1]) && (rd_ret.bank == BANK_W'(BANK)) &&
         (rd_ret.addr == ADDR_W'(line_row[LAT+1])) && (rd_ret.data == WORD_W'(line_data[LAT+1])) &&
         !rd_ret.sbe && (rd_ret.dbe == line_poison[LAT+1])))));

    a_error_events :
    assert property (@(posedge clk)
        !rst_n || (!err_sbe && (err_dbe == (line_read[LAT+1] && line_poison[LAT+1])) &&
        (!err_dbe || (err_addr == ADDR_W'(line_row[LAT+1])))));

    a_done_at_access :
    assert property (@(posedge clk) !rst_n || (done == mnt_go[u]));

    a_sweep_clears :
    assert property (@(posedge clk) !rst_n || !init_done || (&known));

    a_swept_row_zero :
    assert property (@(posedge clk)
        !rst_n || !line_read[LAT] || !line_fresh[LAT] ||
        ((rdata[0] == '0) && (sbe == '0) && (dbe == '0)));

    // Helper invariants that make the properties above inductive. The bank
    // queue holds the reference queue, and every swept row of the array holds
    // the code of its shadow word once the writes in the address stages land.
    localparam int ADDR_STAGES = int'(unit_stages(u).addr);
    localparam int CODE_W = secded_w(DATA_W);

    logic                              queue_ok;
    logic                              sweep_ok;
    logic [     DEPTH-1:0]             row_ok;
    logic [FIFO_DEPTH-1:0][CODE_W-1:0] queue_code;
    int                                slot;

    // the FIFO holds each word as its code
    for (genvar i = 0; i < FIFO_DEPTH; i++) begin : g_queue
      bw_secded_enc #(
          .K(DATA_W)
      ) u_enc (
          .data  (queue[i].data),
          .poison(queue[i].poison),
          .code  (queue_code[i])
      );
    end

    // The head register holds the first operation and the FIFO behind it
    // the others.
    localparam int BEHIND = FIFO_DEPTH - 1;

    always_comb begin
      queue_ok = (int'(level[u]) <= FIFO_DEPTH) && (u_bank.head_valid == (level[u] != '0)) &&
          (int'(u_bank.fifo_count) == ((level[u] != '0) ? int'(level[u]) - 1 : 0)) &&
          (int'(u_bank.u_fifo.wr_ptr) ==
           (int'(u_bank.u_fifo.rd_ptr) + int'(u_bank.fifo_count)) % BEHIND);
      if (level[u] != '0) begin
        queue_ok = queue_ok && (u_bank.head_kind == queue[0].kind) &&
            (u_bank.head_addr == ADDR_W'(queue[0].row)) && (u_bank.head_code[0] == queue_code[0]);
      end
      for (int i = 1; i < FIFO_DEPTH; i++) begin
        slot = (int'(u_bank.u_fifo.rd_ptr) + i - 1) % BEHIND;
        if (i < int'(level[u])) begin
          queue_ok = queue_ok && (u_bank.u_fifo.g_flops.store[slot].kind == queue[i].kind) &&
              (u_bank.u_fifo.g_flops.store[slot].addr == ADDR_W'(queue[i].row)) &&
              (u_bank.u_fifo.g_flops.store[slot].code == queue_code[i]);
        end
      end
    end

    always_comb begin
      sweep_ok = (init_done == !init.active) && (!init.active || (int'(init.row) < SWEEP_ROWS));
      for (int r = 0; r < DEPTH; r++) begin
        if (init.active && (known[r] != (r < int'(init.row)))) sweep_ok = 1'b0;
        if (fresh[r] && (shadow[r] != '0)) sweep_ok = 1'b0;
      end
    end

    for (genvar r = 0; r < DEPTH; r++) begin : g_row
      logic [CODE_W-1:0] code;

      bw_secded_enc #(
          .K(DATA_W)
      ) u_enc (
          .data  (shadow[r].data),
          .poison(shadow[r].poison),
          .code  (code)
      );

      // the youngest operation on the row in the address stages decides
      always_comb begin
        row_ok[r] = (u_bank.u_sram.g_flops.mem[r] == code);
        for (int s = ADDR_STAGES; s >= 1; s--) begin
          if (u_bank.u_sram.g_flops.hit[s] && (int'(u_bank.u_sram.g_flops.op[s].index) == r)) begin
            row_ok[r] = (shadow[r] == '0);
          end else if (u_bank.u_sram.g_flops.access[s] && u_bank.u_sram.g_flops.op[s].we[0] &&
                       (int'(u_bank.u_sram.g_flops.op[s].addr) == r)) begin
            row_ok[r] = (u_bank.u_sram.g_flops.op[s].wdata == code);
          end
        end
        row_ok[r] = !known[r] || row_ok[r];
      end
    end

    a_queue_matches_fifo :
    assert property (@(posedge clk) !rst_n || queue_ok);

    a_sweep_state :
    assert property (@(posedge clk) !rst_n || sweep_ok);

    a_array_matches_shadow :
    assert property (@(posedge clk) !rst_n || (&row_ok));

    // Helper invariants on the accesses in flight, so that the induction
    // closes without unrolling the bank latency. Every access in the address
    // stages, the read registers and the bank's delay lines matches its entry
    // in the line of expected results.
    localparam int READ_STAGES = int'(unit_stages(u).read);

    logic                             lines_ok;
    logic                             stages_ok;
    logic                             words_ok;
    logic                             fresh_ok;
    logic                             quiet_ok;
    logic [        LAT:1][CODE_W-1:0] line_code;
    logic [READ_STAGES:0]             valid_ok;
    logic [   CODE_W-1:0]             pending;

    for (genvar p = 1; p <= LAT; p++) begin : g_line
      bw_secded_enc #(
          .K(DATA_W)
      ) u_enc (
          .data  (line_data[p]),
          .poison(line_poison[p]),
          .code  (line_code[p])
      );
    end

    // bank and return delay lines
    always_comb begin
      lines_ok = ((line_mnt_read & ~line_read) == '0) && ((line_read & line_write) == '0);
      fresh_ok = 1'b1;
      for (int p = 1; p <= LAT; p++) begin
        if (u_bank.rd_line[p-1] != line_read[p]) lines_ok = 1'b0;
        if (line_read[p] && (u_bank.row_line[p-1] != line_row[p])) lines_ok = 1'b0;
        if (u_bank.u_ret.mnt_rd_line[p-1] != line_mnt_read[p]) lines_ok = 1'b0;
        if (line_mnt_read[p] && ((u_bank.u_ret.mnt_kind_line[p-1] != line_kind[p]) ||
                                 (u_bank.u_ret.mnt_addr_line[p-1] != ADDR_W'(line_row[p])) ||
                                 (u_bank.u_ret.mnt_sel_line[p-1] != '0))) begin
          lines_ok = 1'b0;
        end
        if (line_read[p] && line_fresh[p] && ((line_data[p] != '0) || line_poison[p])) begin
          fresh_ok = 1'b0;
        end
      end
    end

    // address stages, and the word each read in them will find
    always_comb begin
      stages_ok = 1'b1;
      words_ok  = 1'b1;
      pending   = '0;
      for (int s = 1; s <= ADDR_STAGES; s++) begin
        if (u_bank.u_sram.g_flops.access[s] != (line_read[s] || line_write[s])) stages_ok = 1'b0;
        if (u_bank.u_sram.g_flops.access[s] && u_bank.u_sram.g_flops.hit[s]) stages_ok = 1'b0;
        if ((line_read[s] || line_write[s]) &&
            ((u_bank.u_sram.g_flops.op[s].addr != line_row[s]) ||
             (u_bank.u_sram.g_flops.op[s].we[0] != line_write[s]))) begin
          stages_ok = 1'b0;
        end

        // the youngest older operation on the row decides
        pending = u_bank.u_sram.g_flops.mem[line_row[s]];
        for (int older = ADDR_STAGES; older > s; older--) begin
          if (u_bank.u_sram.g_flops.hit[older] &&
              (int'(u_bank.u_sram.g_flops.op[older].index) == int'(line_row[s]))) begin
            pending = '0;
          end else if (u_bank.u_sram.g_flops.access[older] &&
                       u_bank.u_sram.g_flops.op[older].we[0] &&
                       (u_bank.u_sram.g_flops.op[older].addr == line_row[s])) begin
            pending = u_bank.u_sram.g_flops.op[older].wdata;
          end
        end
        if (line_read[s] && (pending != line_code[s])) words_ok = 1'b0;
      end

      for (int j = 0; j <= READ_STAGES; j++) begin
        if (line_read[ADDR_STAGES+1+j] &&
            (u_bank.u_sram.g_flops.read_data[j] != line_code[ADDR_STAGES+1+j])) begin
          words_ok = 1'b0;
        end
      end
    end

    assign quiet_ok = init_done || ((line_read == '0) && (line_write == '0) && (line_mnt_read == '0));

    // read stage valid flags
    assign valid_ok[READ_STAGES] = 1'b1;
    for (genvar j = 0; j < READ_STAGES; j++) begin : g_valid
      assign valid_ok[j] = (u_bank.u_sram.g_flops.g_read.read_valid[j] ==
                            (line_read[ADDR_STAGES+1+j] || line_write[ADDR_STAGES+1+j]));
    end

    a_lines_match_bank :
    assert property (@(posedge clk) !rst_n || lines_ok);

    a_stages_match_line :
    assert property (@(posedge clk) !rst_n || (stages_ok && (&valid_ok)));

    a_words_in_flight :
    assert property (@(posedge clk) !rst_n || words_ok);

    a_sweep_quiet :
    assert property (@(posedge clk) !rst_n || quiet_ok);

    a_fresh_reads_zero :
    assert property (@(posedge clk) !rst_n || fresh_ok);

    // =========================================================================
    // Environment and covers for the prover
    // =========================================================================

`ifdef FORMAL
    m_go_has_op :
    assume property (@(posedge clk) !rst_n || !mnt_go[u] || (level[u] != '0));

    m_no_overflow :
    assume property (@(posedge clk) !rst_n || !push || (level[u] != LEVEL_W'(FIFO_DEPTH)));

    c_write_between_lookups :
    cover property (@(posedge clk) rst_n && write_seen[u]);

    c_read_after_write :
    cover property (@(posedge clk) rst_n && rd_ret.valid && line_write[LAT+2] &&
                    (line_row[LAT+1] == line_row[LAT+2]) && !line_fresh[LAT+1]);

    c_poison_return :
    cover property (@(posedge clk) rst_n && rd_ret.valid && rd_ret.dbe);

    c_full_queue_go :
    cover property (@(posedge clk) rst_n && mnt_go[u] && (level[u] == LEVEL_W'(FIFO_DEPTH)));
`endif

  end

  // ===========================================================================
  // Concurrent forms for simulation
  // ===========================================================================

  // The forms sit outside the unit blocks and sample module-level arrays,
  // because Verilator samples a combinational net declared inside a generate
  // block after the clock edge.
`ifndef FORMAL
  for (genvar u = 0; u < UNITS; u++) begin : g_sim
    localparam int LAT = tbl_lat(unit_bank(u), DEPTH, DATA_W, 1);

    property p_lookup_order;
      @(posedge clk) disable iff (!rst_n) lk_en[u] |-> ##LAT unit_rdata[u] == $past(
          unit_word[u].data, LAT
      );
    endproperty
    s_lookup_order :
    assert property (p_lookup_order);

    property p_read_return;
      @(posedge clk) disable iff (!rst_n) mnt_reads[u] |-> ##(LAT + 1) unit_ret[u].valid &&
          unit_ret[u].addr == ADDR_W'($past(
          unit_row[u], LAT + 1
      )) && unit_ret[u].kind == $past(
          unit_kind[u], LAT + 1
      ) && unit_ret[u].data == WORD_W'($past(
          unit_word[u].data, LAT + 1
      )) && unit_ret[u].dbe == $past(
          unit_word[u].poison, LAT + 1
      );
    endproperty
    s_read_return :
    assert property (p_read_return);

    property p_no_stray_return;
      @(posedge clk) disable iff (!rst_n) unit_ret[u].valid |-> $past(
          mnt_reads[u], LAT + 1
      );
    endproperty
    s_no_stray_return :
    assert property (p_no_stray_return);

    property p_no_single_error;
      @(posedge clk) disable iff (!rst_n) !unit_sbe[u];
    endproperty
    s_no_single_error :
    assert property (p_no_single_error);

    property p_swept;
      @(posedge clk) disable iff (!rst_n) $rose(
          init_done
      ) |-> &g_unit[u].known;
    endproperty
    s_swept :
    assert property (p_swept);
  end
`endif

  // ===========================================================================
  // Shared environment for the prover
  // ===========================================================================

`ifdef FORMAL
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  m_reset_once :
  assume property (@(posedge clk) started == rst_n);

  m_quiet_in_init :
  assume property (@(posedge clk) !rst_n || init_done || ((lk_en == '0) && (mnt_go == '0)));

  m_one_user :
  assume property (@(posedge clk) (lk_en & mnt_go) == '0);

  m_row_range :
  assume property (@(posedge clk) !mop.valid || (mop.addr < ADDR_W'(DEPTH)));
`endif

endmodule
