// =============================================================================
// bw_update_cmd.sv : command word collection and checks
// =============================================================================

module bw_update_cmd #(
    parameter  bw_pkg::bw_cfg_t CFG     = bw_pkg::BW_CFG_DEFAULT,
    localparam int              BEATS_W = 3
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     init_done_i,
    // command queue head
    input  logic                [ bw_pkg::CMD_W-1:0] cmd_word_i,
    input  logic                                     cmd_valid_i,
    output logic                                     cmd_pop_o,
    // checked command
    output logic                                     dec_valid_o,
    output bw_pkg::bw_cmd_hdr_t                      dec_hdr_o,
    output logic                [bw_pkg::WORD_W-1:0] dec_data_o,
    output logic                [       BEATS_W-1:0] dec_beats_o,
    input  logic                                     dec_take_i,
    input  logic                                     exec_free_i,
    // dropped command
    output logic                                     err_o,
    output logic                [               7:0] err_code_o
);

  import bw_pkg::*;

  // ===========================================================================
  // Error codes
  // ===========================================================================

  typedef enum logic [7:0] {
    CMD_OK         = 8'd0,
    CMD_ERR_OPCODE = 8'd1,
    CMD_ERR_BANK   = 8'd2,
    CMD_ERR_ADDR   = 8'd3,
    CMD_ERR_LEN    = 8'd4,
    CMD_ERR_MOVE   = 8'd5
  } cmd_err_e;

  // ===========================================================================
  // Bank tables
  // ===========================================================================

  localparam int DEPTH_W = ADDR_W + 1;

  // 0 host, 1 flow, 2 not an EM bank
  function automatic logic [1:0] em_class(input logic [BANK_W-1:0] b);
    case (b)
      BK_EM_H0, BK_EM_H1, BK_EM_HSTASH: return 2'd0;
      BK_EM_F0, BK_EM_F1, BK_EM_FSTASH: return 2'd1;
      default:                          return 2'd2;
    endcase
  endfunction

  // Every bank code has an entry, so a number past the banks reads depth
  // zero and is refused instead of indexing past the table.
  localparam int BANK_CODES = 1 << BANK_W;

  logic [DEPTH_W-1:0] depth_table[BANK_CODES];
  logic [BEATS_W-1:0] beats_table[BANK_CODES];

  for (genvar b = 0; b < BANK_CODES; b++) begin : g_table
    if (b < NUM_BANKS) begin : g_bank
      assign depth_table[b] = DEPTH_W'(bank_op_depth(CFG, b));
      assign beats_table[b] = BEATS_W'(bank_beats(BANK_W'(b)));
    end else begin : g_none
      assign depth_table[b] = '0;
      assign beats_table[b] = '0;
    end
  end

  // ===========================================================================
  // Header checks
  // ===========================================================================

  bw_cmd_hdr_t               hdr;
  cmd_err_e                  check;
  logic        [BEATS_W-1:0] beats;
  logic                      known_op;
  logic                      uses_bank;
  logic        [        3:0] want_len;

  assign beats = beats_table[hdr.bank];

  always_comb begin
    known_op  = 1'b1;
    uses_bank = 1'b0;
    want_len  = '0;
    case (hdr.opcode)
      OP_NOP, OP_COMMIT, OP_MARK: begin
      end
      OP_WRITE: begin
        uses_bank = 1'b1;
        want_len  = 4'(beats);
      end
      OP_READ, OP_MOVE: begin
        uses_bank = 1'b1;
      end
      default: begin
        known_op = 1'b0;
      end
    endcase
  end

  always_comb begin
    check = CMD_OK;
    if (!known_op) begin
      check = CMD_ERR_OPCODE;
    end else if (uses_bank && depth_table[hdr.bank] == '0) begin
      check = CMD_ERR_BANK;
    end else if (uses_bank && {1'b0, hdr.addr} >= depth_table[hdr.bank]) begin
      check = CMD_ERR_ADDR;
    end else if (hdr.len != want_len) begin
      check = CMD_ERR_LEN;
    end else if (hdr.opcode == OP_MOVE && (em_class(
            hdr.bank
        ) == 2'd2 || em_class(
            hdr.bank2
        ) != em_class(
            hdr.bank
        ) || hdr.bank2 == hdr.bank || {1'b0, hdr.addr2} >= depth_table[hdr.bank2])) begin
      check = CMD_ERR_MOVE;
    end
  end

  // ===========================================================================
  // Collection
  // ===========================================================================

  typedef enum logic [1:0] {
    CS_HEAD  = 2'd0,
    CS_CHECK = 2'd1,
    CS_DATA  = 2'd2,
    CS_DROP  = 2'd3
  } col_state_e;

  col_state_e                             state;
  logic       [           3:0]            count;
  logic                                   full;
  logic       [WORD_BEATS-1:0][CMD_W-1:0] data;
  logic                                   pop_head;
  logic                                   pop_data;
  logic                                   pop_drop;

  assign pop_head  = (state == CS_HEAD) && cmd_valid_i && init_done_i && (!full || dec_take_i);
  assign pop_data  = (state == CS_DATA) && cmd_valid_i;
  assign pop_drop  = (state == CS_DROP) && cmd_valid_i;
  assign cmd_pop_o = pop_head || pop_data || pop_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= CS_HEAD;
      count      <= '0;
      full       <= 1'b0;
      err_o      <= 1'b0;
      err_code_o <= CMD_OK;
    end else begin
      err_o <= 1'b0;
      if (dec_take_i) begin
        full <= 1'b0;
      end

      case (state)
        CS_HEAD: begin
          if (pop_head) begin
            state <= CS_CHECK;
          end
        end
        // A malformed command waits here until the execute stage is free:
        // the command ahead of it has bound its last operation or, for a
        // COMMIT or MARK, completed. Its drop and error so keep queue order
        // behind a command that waits in the execute stage.
        CS_CHECK: begin
          count <= '0;
          if (check != CMD_OK) begin
            if (exec_free_i) begin
              err_o      <= 1'b1;
              err_code_o <= check;
              state      <= (hdr.len == '0) ? CS_HEAD : CS_DROP;
            end
          end else if (hdr.len == '0) begin
            full  <= 1'b1;
            state <= CS_HEAD;
          end else begin
            state <= CS_DATA;
          end
        end
        CS_DATA: begin
          if (pop_data) begin
            count <= count + 4'd1;
            if (count == hdr.len - 4'd1) begin
              full  <= 1'b1;
              state <= CS_HEAD;
            end
          end
        end
        CS_DROP: begin
          if (pop_drop) begin
            count <= count + 4'd1;
            if (count == hdr.len - 4'd1) begin
              state <= CS_HEAD;
            end
          end
        end
        default: begin
          state <= CS_HEAD;
        end
      endcase
    end
  end

  // Header and data words; unused words read as zero
  always_ff @(posedge clk) begin
    if (pop_head) begin
      hdr  <= bw_cmd_hdr_t'(cmd_word_i);
      data <= '0;
    end
    if (pop_data) begin
      data[count[2:0]] <= cmd_word_i;
    end
  end

  assign dec_valid_o = full;
  assign dec_hdr_o   = hdr;
  assign dec_data_o  = data;
  assign dec_beats_o = beats;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  property p_take_needs_valid;
    @(posedge clk) disable iff (!rst_n) dec_take_i |-> full;
  endproperty
  a_take_needs_valid :
  assert property (p_take_needs_valid);

  property p_data_fits;
    @(posedge clk) disable iff (!rst_n) pop_data |-> count < 4'(WORD_BEATS);
  endproperty
  a_data_fits :
  assert property (p_data_fits);

  property p_full_stable;
    @(posedge clk) disable iff (!rst_n) full && !dec_take_i |=> full && $stable(
        hdr
    );
  endproperty
  a_full_stable :
  assert property (p_full_stable);

  // Nothing sits in the checked register during a check, so the execute
  // stage holds the only command ahead of it
  property p_check_behind_exec;
    @(posedge clk) disable iff (!rst_n) state == CS_CHECK |-> !full;
  endproperty
  a_check_behind_exec :
  assert property (p_check_behind_exec);

  property p_drop_waits;
    @(posedge clk) disable iff (!rst_n)
      state == CS_CHECK && check != CMD_OK && !exec_free_i |=> state == CS_CHECK && !err_o;
  endproperty
  a_drop_waits :
  assert property (p_drop_waits);

  property p_drop_in_order;
    @(posedge clk) disable iff (!rst_n) err_o |-> $past(
        exec_free_i && state == CS_CHECK
    );
  endproperty
  a_drop_in_order :
  assert property (p_drop_in_order);

  property p_bank_present;
    @(posedge clk) disable iff (!rst_n)
      full && uses_bank |-> int'(hdr.bank) < NUM_BANKS &&
        (hdr.opcode != OP_MOVE || int'(hdr.bank2) < NUM_BANKS);
  endproperty
  a_bank_present :
  assert property (p_bank_present);
`endif

endmodule
