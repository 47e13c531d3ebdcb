// =============================================================================
// bw_result_fifo.sv : in-order result queue with empty bypass
// =============================================================================

module bw_result_fifo #(
    parameter bw_pkg::bw_cfg_t CFG      = bw_pkg::BW_CFG_DEFAULT,
    parameter type             result_t = bw_pkg::bw_result_t
) (
    input  logic    clk,
    input  logic    rst_n,
    input  logic    push_i,
    input  result_t push_data_i,
    output logic    m_valid,
    input  logic    m_ready,
    output result_t m_data,
    output logic    pop_o
);

  localparam int DEPTH = CFG.res_fifo_depth;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int LEVEL_W = $clog2(DEPTH + 1);
  localparam int HEAD_DEPTH = 3;
  localparam int HEAD_W = $clog2(HEAD_DEPTH + 1);
  localparam int DATA_W = $bits(result_t);

  // ===========================================================================
  // Routing of pushes and array reads
  // ===========================================================================

  logic [  PTR_W-1:0] wr_ptr;
  logic [  PTR_W-1:0] rd_ptr;
  logic [LEVEL_W-1:0] ram_level;
  logic               read_busy;
  logic [ HEAD_W-1:0] head_level;
  logic               ram_empty;
  logic               bypass;
  logic               ram_push;
  logic               ram_read;
  logic [ DATA_W-1:0] ram_rdata;

  // The head buffer is sized so that one read in flight and one entry waiting
  // still leave room, which keeps a full array draining one entry per cycle.
  assign ram_empty = (ram_level == '0);
  assign bypass    = push_i && ram_empty && !read_busy && (head_level < HEAD_W'(HEAD_DEPTH));
  assign ram_push  = push_i && !bypass;
  assign ram_read  = !ram_empty && (32'(head_level) + 32'(read_busy) < HEAD_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr    <= '0;
      rd_ptr    <= '0;
      ram_level <= '0;
      read_busy <= 1'b0;
    end else begin
      if (ram_push) begin
        wr_ptr <= (wr_ptr == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr + 1'b1;
      end
      if (ram_read) begin
        rd_ptr <= (rd_ptr == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr + 1'b1;
      end
      ram_level <= ram_level + LEVEL_W'(ram_push) - LEVEL_W'(ram_read);
      read_busy <= ram_read;
    end
  end

  bw_sram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(DATA_W)
  ) u_ram (
      .clk  (clk),
      .re   (ram_read),
      .raddr(rd_ptr),
      .rdata(ram_rdata),
      .we   (ram_push),
      .waddr(wr_ptr),
      .wdata(push_data_i)
  );

  // ===========================================================================
  // Head buffer
  // ===========================================================================

  logic    head_push;
  result_t head_data;
  logic    head_empty;
  logic    head_full;

  assign head_push = bypass || read_busy;
  assign head_data = read_busy ? result_t'(ram_rdata) : push_data_i;

  bw_fifo #(
      .data_t(result_t),
      .DEPTH (HEAD_DEPTH)
  ) u_head (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (head_push),
      .push_data(head_data),
      .pop      (pop_o),
      .head     (m_data),
      .empty    (head_empty),
      .full     (head_full),
      .count    (head_level)
  );

  assign m_valid = !head_empty;
  assign pop_o   = m_valid && m_ready;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  property p_no_overflow;
    @(posedge clk) disable iff (!rst_n) ram_push |-> ram_level < LEVEL_W'(DEPTH);
  endproperty
  a_no_overflow :
  assert property (p_no_overflow);

  property p_head_room;
    @(posedge clk) disable iff (!rst_n) head_push |-> !head_full;
  endproperty
  a_head_room :
  assert property (p_head_room);

  property p_one_head_source;
    @(posedge clk) disable iff (!rst_n) !(bypass && read_busy);
  endproperty
  a_one_head_source :
  assert property (p_one_head_source);

  property p_stable;
    @(posedge clk) disable iff (!rst_n) m_valid && !m_ready |=> m_valid && $stable(
        m_data
    );
  endproperty
  a_stable :
  assert property (p_stable);

  // Order check: every pushed entry gets a sequence tag, and each pop must
  // present the oldest outstanding entry with the next tag.
  typedef struct {
    longint  tag;
    result_t data;
  } tagged_t;

  tagged_t order_queue[$];
  longint  push_tag;
  longint  pop_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_queue.delete();
      push_tag <= 0;
      pop_tag  <= 0;
    end else begin
      if (pop_o) begin
        assert (order_queue.size() > 0)
        else $error("bw_result_fifo: pop with no entry outstanding");
        if (order_queue.size() > 0) begin
          assert (order_queue[0].tag == pop_tag && order_queue[0].data == m_data)
          else $error("bw_result_fifo: entry %0d left out of order", pop_tag);
          void'(order_queue.pop_front());
        end
        pop_tag <= pop_tag + 1;
      end
      if (push_i) begin
        order_queue.push_back('{tag: push_tag, data: push_data_i});
        push_tag <= push_tag + 1;
      end
    end
  end
`endif

endmodule
