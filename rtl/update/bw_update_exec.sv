// =============================================================================
// bw_update_exec.sv : command execution and maintenance-slot binding
// =============================================================================

module bw_update_exec #(
    parameter  bw_pkg::bw_cfg_t CFG      = bw_pkg::BW_CFG_DEFAULT,
    parameter  type             mop_t    = bw_pkg::bw_mop_t,
    parameter  type             rd_ret_t = bw_pkg::bw_rd_ret_t,
    localparam int              RB_CW    = $clog2(CFG.rb_queue_depth + 1),
    localparam int              BEATS_W  = 3
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    // checked command
    input  logic                                      dec_valid_i,
    input  bw_pkg::bw_cmd_hdr_t                       dec_hdr_i,
    input  logic                 [bw_pkg::WORD_W-1:0] dec_data_i,
    input  logic                 [       BEATS_W-1:0] dec_beats_i,
    output logic                                      dec_take_o,
    output logic                                      exec_free_o,
    // epoch
    input  logic                                      drain_pending_i,
    output logic                                      commit_o,
    // admission
    output logic                                      mslot_req_o,
    output logic                 [ bw_pkg::BANKS-1:0] mslot_mask_o,
    input  logic                                      mslot_grant_i,
    // table operations
    output mop_t                                      mop_o,
    input  logic                 [ bw_pkg::BANKS-1:0] done_i,
    input  rd_ret_t                                   rd_ret_i,
    // scrubber
    input  bw_pkg::bw_scrub_rd_t                      scrub_rd_i,
    output logic                                      scrub_rd_ack_o,
    input  bw_pkg::bw_scrub_wb_t                      scrub_wb_i,
    output logic                                      scrub_wb_ack_o,
    output logic                                      scrub_wb_cancel_o,
    output rd_ret_t                                   scrub_ret_o,
    // read-back queue
    output logic                                      rb_push_o,
    output logic                 [ bw_pkg::CMD_W-1:0] rb_word_o,
    input  logic                 [         RB_CW-1:0] rb_level_i,
    // events
    output logic                                      write_o,
    output logic                                      drain_wait_o,
    output logic                                      mark_done_o,
    output logic                 [              31:0] mark_tag_o
);

  import bw_pkg::*;

  localparam int CREDIT_W = $clog2(MOP_FIFO_DEPTH + 1);
  localparam int RB_NEED_W = BEATS_W + 1;
  localparam int BANK_CODES = 1 << BANK_W;

  // ===========================================================================
  // Credits and pending slot mask
  // ===========================================================================

  logic [  CREDIT_W-1:0] credit    [NUM_BANKS];
  logic [     BANKS-1:0] pending;
  logic [BANK_CODES-1:0] bank_free;
  logic                  hold;
  logic                  grant;

  // Every bank code has a free bit, so a number past the banks (BK_NONE
  // among them) reads as busy instead of indexing past the vector.
  for (genvar b = 0; b < BANK_CODES; b++) begin : g_free
    if (b < NUM_BANKS) begin : g_bank
      assign bank_free[b] = (credit[b] != '0) && !pending[b];
    end else begin : g_none
      assign bank_free[b] = 1'b0;
    end
  end

  assign grant        = mslot_grant_i && mslot_req_o;
  assign mslot_mask_o = pending;

  // ===========================================================================
  // Command in execution
  // ===========================================================================

  typedef enum logic [2:0] {
    EX_IDLE        = 3'd0,
    EX_START       = 3'd1,
    EX_MOVE_WAIT   = 3'd2,
    EX_MOVE_COPY   = 3'd3,
    EX_MOVE_DELETE = 3'd4,
    EX_MARK_WAIT   = 3'd5
  } ex_step_e;

  ex_step_e                    step;
  ex_step_e                    step_next;
  bw_cmd_hdr_t                 cmd;
  logic        [   WORD_W-1:0] word;
  logic                        move_dbe;
  logic        [RB_NEED_W-1:0] rb_need;
  logic                        rd_busy;
  logic                        mark_busy;
  logic                        rb_room;

  assign rb_room = ({1'b0, rb_level_i} + (RB_CW + 1)'(rb_need)) <= (RB_CW + 1)'(CFG.rb_queue_depth);

  // Command side of the bind
  logic                      cmd_push;
  bw_mop_kind_e              cmd_kind;
  logic         [BANK_W-1:0] cmd_bank;
  logic         [ADDR_W-1:0] cmd_addr;
  logic                      cmd_poison;
  logic                      cmd_zero;
  logic                      finish;
  logic                      wait_drain;
  logic                      commit;
  logic                      mark_start;
  logic                      mark_done;
  logic                      hold_set;
  logic                      hold_clear;

  always_comb begin
    cmd_push   = 1'b0;
    cmd_kind   = MOP_WRITE;
    cmd_bank   = cmd.bank;
    cmd_addr   = cmd.addr;
    cmd_poison = 1'b0;
    cmd_zero   = 1'b0;
    finish     = 1'b0;
    wait_drain = 1'b0;
    commit     = 1'b0;
    mark_start = 1'b0;
    mark_done  = 1'b0;
    hold_set   = 1'b0;
    hold_clear = 1'b0;
    step_next  = step;

    case (step)
      EX_START: begin
        case (cmd.opcode)
          OP_WRITE: begin
            if (bank_free[cmd.bank]) begin
              cmd_push = 1'b1;
              finish   = 1'b1;
            end
          end
          OP_READ: begin
            if (bank_free[cmd.bank] && !rd_busy && rb_room) begin
              cmd_push = 1'b1;
              cmd_kind = MOP_READ;
              finish   = 1'b1;
            end
          end
          OP_COMMIT: begin
            if (drain_pending_i) begin
              wait_drain = 1'b1;
            end else if (pending == '0) begin
              commit = 1'b1;
              finish = 1'b1;
            end
          end
          OP_MARK: begin
            mark_start = 1'b1;
            step_next  = EX_MARK_WAIT;
          end
          OP_MOVE: begin
            if (bank_free[cmd.bank] && !rd_busy) begin
              cmd_push  = 1'b1;
              cmd_kind  = MOP_MOVE;
              step_next = EX_MOVE_WAIT;
            end
          end
          default: begin
            finish = 1'b1;
          end
        endcase
      end

      EX_MOVE_WAIT: begin
        if (rd_ret_i.valid && rd_ret_i.kind == MOP_MOVE) begin
          step_next = EX_MOVE_COPY;
        end
      end

      // Copy and delete must share one slot, so the request is held low from
      // the copy until the delete is bound in the next cycle. A lookup between
      // two slots would otherwise find the entry twice.
      EX_MOVE_COPY: begin
        if (bank_free[cmd.bank2] && bank_free[cmd.bank]) begin
          cmd_push   = 1'b1;
          cmd_bank   = cmd.bank2;
          cmd_addr   = cmd.addr2;
          cmd_poison = move_dbe;
          hold_set   = 1'b1;
          step_next  = EX_MOVE_DELETE;
        end
      end

      EX_MOVE_DELETE: begin
        if (bank_free[cmd.bank]) begin
          cmd_push   = 1'b1;
          cmd_zero   = 1'b1;
          hold_clear = 1'b1;
          finish     = 1'b1;
        end
      end

      EX_MARK_WAIT: begin
        if (!mark_busy) begin
          mark_done = 1'b1;
          finish    = 1'b1;
        end
      end

      default: begin
      end
    endcase
  end

  assign exec_free_o = (step == EX_IDLE) || finish;
  assign dec_take_o  = dec_valid_i && exec_free_o;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step <= EX_IDLE;
    end else if (dec_take_o) begin
      step <= EX_START;
    end else if (finish) begin
      step <= EX_IDLE;
    end else begin
      step <= step_next;
    end
  end

  always_ff @(posedge clk) begin
    if (dec_take_o) begin
      cmd     <= dec_hdr_i;
      word    <= dec_data_i;
      rb_need <= RB_NEED_W'(dec_beats_i) + RB_NEED_W'(1);
    end else if (step == EX_MOVE_WAIT && step_next == EX_MOVE_COPY) begin
      word     <= rd_ret_i.data;
      move_dbe <= rd_ret_i.dbe;
    end
  end

  // ===========================================================================
  // Scrubber side of the bind
  // ===========================================================================

  logic              track;
  logic [BANK_W-1:0] track_bank;
  logic [ADDR_W-1:0] track_addr;
  logic              dirty_q;
  logic              dirty;
  logic              wb_cancel;
  logic              wb_go;
  logic              rd_go;

  // A write bound in the previous cycle is still in mop_o, not yet in dirty_q
  assign dirty = dirty_q ||
                 (mop_o.valid && mop_o.kind == MOP_WRITE &&
                  mop_o.bank == track_bank && mop_o.addr == track_addr);

  assign wb_cancel = scrub_wb_i.valid &&
                     (!track || dirty || scrub_wb_i.bank != track_bank ||
                      scrub_wb_i.addr != track_addr);
  assign wb_go = scrub_wb_i.valid && !wb_cancel && !cmd_push && !hold && bank_free[scrub_wb_i.bank];
  assign rd_go     = scrub_rd_i.valid && !scrub_wb_i.valid && !cmd_push && !hold && !rd_busy &&
                     bank_free[scrub_rd_i.bank];

  assign scrub_rd_ack_o = rd_go;
  assign scrub_wb_ack_o = wb_go;
  assign scrub_wb_cancel_o = wb_cancel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track   <= 1'b0;
      dirty_q <= 1'b0;
    end else if (rd_go) begin
      track   <= 1'b1;
      dirty_q <= 1'b0;
    end else if (wb_go || wb_cancel) begin
      track   <= 1'b0;
      dirty_q <= 1'b0;
    end else begin
      dirty_q <= track && dirty;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_go) begin
      track_bank <= scrub_rd_i.bank;
      track_addr <= scrub_rd_i.addr;
    end
  end

  // ===========================================================================
  // Operation push
  // ===========================================================================

  logic                      push;
  logic         [BANK_W-1:0] push_bank;
  bw_mop_kind_e              push_kind;
  logic         [ BANKS-1:0] push_mask;

  assign push = cmd_push || wb_go || rd_go;

  always_comb begin
    if (cmd_push) begin
      push_bank = cmd_bank;
      push_kind = cmd_kind;
    end else if (wb_go) begin
      push_bank = scrub_wb_i.bank;
      push_kind = MOP_WRITE;
    end else begin
      push_bank = scrub_rd_i.bank;
      push_kind = MOP_SCRUB;
    end
  end

  assign push_mask = push ? (BANKS'(1) << push_bank) : '0;

  mop_t mop_q;
  logic mop_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mop_valid <= 1'b0;
    end else begin
      mop_valid <= push;
    end
  end

  // Valid needs a reset and the data fields do not, so mop_o takes valid
  // from mop_valid, and the valid field of mop_q is a constant zero that
  // nothing reads.
  always_ff @(posedge clk) begin
    mop_q.valid <= 1'b0;
    mop_q.kind  <= push_kind;
    mop_q.bank  <= push_bank;
    if (cmd_push) begin
      mop_q.addr   <= cmd_addr;
      mop_q.poison <= cmd_poison;
      mop_q.data   <= cmd_zero ? '0 : word;
    end else if (wb_go) begin
      mop_q.addr   <= scrub_wb_i.addr;
      mop_q.poison <= 1'b0;
      mop_q.data   <= scrub_wb_i.data;
    end else begin
      mop_q.addr   <= scrub_rd_i.addr;
      mop_q.poison <= 1'b0;
      mop_q.data   <= '0;
    end
  end

  always_comb begin
    mop_o       = mop_q;
    mop_o.valid = mop_valid;
  end

  // Pending mask, hold and request; an op bound in the grant cycle starts
  // the next mask
  logic [BANKS-1:0] pending_next;
  logic             hold_next;

  assign pending_next = (grant ? '0 : pending) | push_mask;
  assign hold_next    = (hold || hold_set) && !hold_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending     <= '0;
      hold        <= 1'b0;
      mslot_req_o <= 1'b0;
    end else begin
      pending     <= pending_next;
      hold        <= hold_next;
      mslot_req_o <= (pending_next != '0) && !hold_next;
    end
  end

  // Credits
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_credit
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit[b] <= CREDIT_W'(MOP_FIFO_DEPTH);
      end else begin
        credit[b] <= credit[b] - CREDIT_W'(push_mask[b]) + CREDIT_W'(done_i[b]);
      end
    end
  end

  // ===========================================================================
  // Sequence marker
  // ===========================================================================

  // Each bank counts down the operations that were ahead of the marker
  logic [ CREDIT_W-1:0] mark_left    [NUM_BANKS];
  logic [NUM_BANKS-1:0] mark_nonzero;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_mark
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mark_left[b] <= '0;
      end else if (mark_start) begin
        mark_left[b] <= CREDIT_W'(MOP_FIFO_DEPTH) - credit[b] - CREDIT_W'(done_i[b]);
      end else if (done_i[b] && mark_left[b] != '0) begin
        mark_left[b] <= mark_left[b] - CREDIT_W'(1);
      end
    end
    assign mark_nonzero[b] = (mark_left[b] != '0);
  end

  assign mark_busy = |mark_nonzero;

  // ===========================================================================
  // Read returns
  // ===========================================================================

  localparam int RB_IDX_W = $clog2(WORD_BEATS + 2);

  // Read-back header word (Table Update, section 4.4): marker, sbe and dbe,
  // then bank, address and length in the command header positions
  typedef struct packed {
    logic              marker;
    logic              sbe;
    logic              dbe;
    logic [4:0]        rsvd0;
    logic [BANK_W-1:0] bank;
    logic              rsvd1;
    logic [ADDR_W-1:0] addr;
    logic [3:0]        len;     // data words that follow
    logic [87:0]       rsvd2;
  } rb_head_t;

  rb_head_t                             rb_head;
  logic     [WORD_BEATS-1:0][CMD_W-1:0] rb_data;
  logic     [  RB_IDX_W-1:0]            rb_left;
  logic     [  RB_IDX_W-1:0]            rb_index;
  logic     [ RB_NEED_W-1:0]            rd_words;
  logic                                 ret_read;
  logic                                 ret_other;
  logic                                 read_push;

  assign ret_read  = rd_ret_i.valid && rd_ret_i.kind == MOP_READ;
  assign ret_other = rd_ret_i.valid && rd_ret_i.kind != MOP_READ;
  assign read_push = push && (push_kind != MOP_WRITE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_busy  <= 1'b0;
      rb_left  <= '0;
      rb_index <= '0;
    end else begin
      if (read_push) begin
        rd_busy <= 1'b1;
      end else if (ret_other || (rb_left == RB_IDX_W'(1))) begin
        rd_busy <= 1'b0;
      end

      if (ret_read) begin
        rb_left  <= RB_IDX_W'(rd_words);
        rb_index <= '0;
      end else if (rb_left != '0) begin
        rb_left  <= rb_left - RB_IDX_W'(1);
        rb_index <= rb_index + RB_IDX_W'(1);
      end
    end
  end

  // The command moves on at the bind, so the word count of its read is kept
  always_ff @(posedge clk) begin
    if (cmd_push && cmd_kind == MOP_READ) begin
      rd_words <= rb_need;
    end
  end

  always_ff @(posedge clk) begin
    if (ret_read) begin
      rb_head        <= '0;
      rb_head.marker <= 1'b1;
      rb_head.sbe    <= rd_ret_i.sbe;
      rb_head.dbe    <= rd_ret_i.dbe;
      rb_head.bank   <= rd_ret_i.bank;
      rb_head.addr   <= rd_ret_i.addr;
      rb_head.len    <= 4'(rd_words - RB_NEED_W'(1));
      rb_data        <= rd_ret_i.data;
    end
  end

  assign rb_push_o = (rb_left != '0);
  assign rb_word_o = (rb_index == '0) ? rb_head : rb_data[rb_index-RB_IDX_W'(1)];

  // Scrub returns go straight to the scrubber
  rd_ret_t scrub_ret_q;
  logic    scrub_ret_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_ret_valid <= 1'b0;
    end else begin
      scrub_ret_valid <= rd_ret_i.valid && rd_ret_i.kind == MOP_SCRUB;
    end
  end

  always_ff @(posedge clk) begin
    scrub_ret_q <= rd_ret_i;
  end

  always_comb begin
    scrub_ret_o       = scrub_ret_q;
    scrub_ret_o.valid = scrub_ret_valid;
  end

  // ===========================================================================
  // Events
  // ===========================================================================

  // Header fields that execution does not look at
  logic unused_fields;
  assign unused_fields = ^{cmd.rsvd0, cmd.len, cmd.rsvd1, cmd.rsvd2};

  assign commit_o      = commit;
  assign write_o       = push && (push_kind == MOP_WRITE);
  assign drain_wait_o  = wait_drain;
  assign mark_done_o   = mark_done;
  assign mark_tag_o    = cmd.tag;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  if ($bits(rb_head_t) != CMD_W) begin : g_rb_head_width
    $error("the read-back header is not one command word");
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_credit_check
    property p_credit_range;
      @(posedge clk) disable iff (!rst_n) credit[b] <= CREDIT_W'(MOP_FIFO_DEPTH);
    endproperty
    a_credit_range :
    assert property (p_credit_range);

    property p_done_has_op;
      @(posedge clk) disable iff (!rst_n) done_i[b] |-> credit[b] != CREDIT_W'(MOP_FIFO_DEPTH);
    endproperty
    a_done_has_op :
    assert property (p_done_has_op);
  end

  property p_push_has_credit;
    @(posedge clk) disable iff (!rst_n)
      push |-> int'(push_bank) < NUM_BANKS && bank_free[push_bank];
  endproperty
  a_push_has_credit :
  assert property (p_push_has_credit);

  property p_one_read;
    @(posedge clk) disable iff (!rst_n) read_push |-> !rd_busy;
  endproperty
  a_one_read :
  assert property (p_one_read);

  property p_return_expected;
    @(posedge clk) disable iff (!rst_n) rd_ret_i.valid |-> rd_busy && rb_left == '0;
  endproperty
  a_return_expected :
  assert property (p_return_expected);

  property p_move_return;
    @(posedge clk) disable iff (!rst_n)
      rd_ret_i.valid && rd_ret_i.kind == MOP_MOVE |-> step == EX_MOVE_WAIT;
  endproperty
  a_move_return :
  assert property (p_move_return);

  property p_grant_needs_request;
    @(posedge clk) disable iff (!rst_n) mslot_grant_i |-> mslot_req_o && pending != '0;
  endproperty
  a_grant_needs_request :
  assert property (p_grant_needs_request);

  property p_delete_follows_copy;
    @(posedge clk) disable iff (!rst_n) hold |-> cmd_push && cmd_zero;
  endproperty
  a_delete_follows_copy :
  assert property (p_delete_follows_copy);

  property p_rb_no_overflow;
    @(posedge clk) disable iff (!rst_n) rb_push_o |-> int'(rb_level_i) < CFG.rb_queue_depth;
  endproperty
  a_rb_no_overflow :
  assert property (p_rb_no_overflow);

  property p_scrub_bank;
    @(posedge clk) disable iff (!rst_n) scrub_rd_i.valid |-> int'(scrub_rd_i.bank) < NUM_BANKS;
  endproperty
  a_scrub_bank :
  assert property (p_scrub_bank);

  property p_scrub_wb_bank;
    @(posedge clk) disable iff (!rst_n) scrub_wb_i.valid |-> int'(scrub_wb_i.bank) < NUM_BANKS;
  endproperty
  a_scrub_wb_bank :
  assert property (p_scrub_wb_bank);

  // A command that waits keeps the execute stage, which holds back every
  // command behind it, a malformed one included
  property p_read_wait_holds;
    @(posedge clk) disable iff (!rst_n)
      step == EX_START && cmd.opcode == OP_READ && !rb_room |-> !exec_free_o;
  endproperty
  a_read_wait_holds :
  assert property (p_read_wait_holds);

  property p_drain_wait_holds;
    @(posedge clk) disable iff (!rst_n) wait_drain |-> !exec_free_o;
  endproperty
  a_drain_wait_holds :
  assert property (p_drain_wait_holds);

  property p_mask_in_range;
    @(posedge clk) disable iff (!rst_n) (pending >> NUM_BANKS) == '0;
  endproperty
  a_mask_in_range :
  assert property (p_mask_in_range);
`endif

endmodule
