// =============================================================================
// bw_bank_ret.sv : bank read return and error event registers
// =============================================================================

module bw_bank_ret #(
    parameter  int  BANK     = 0,
    parameter  int  ENTRIES  = 1,
    parameter  int  DATA_W   = 32,
    parameter  type rd_ret_t = bw_pkg::bw_rd_ret_t,
    parameter  int  READ_LAT = 1,
    localparam int  SEL_W    = (ENTRIES > 1) ? $clog2(ENTRIES) : 1
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    // access cycle
    input  logic                                     mnt_go_i,
    input  logic    [               1:0]             kind_i,
    input  logic    [bw_pkg::ADDR_W-1:0]             addr_i,
    input  logic    [         SEL_W-1:0]             sel_i,
    // read cycle, READ_LAT cycles after the access
    input  logic    [       ENTRIES-1:0][DATA_W-1:0] rdata_i,
    input  logic    [       ENTRIES-1:0]             sbe_i,
    input  logic    [       ENTRIES-1:0]             dbe_i,
    input  logic    [bw_pkg::ADDR_W-1:0]             base_i,
    // cycle after the read cycle
    output rd_ret_t                                  rd_ret_o,
    output logic                                     err_sbe_o,
    output logic                                     err_dbe_o,
    output logic    [bw_pkg::ADDR_W-1:0]             err_addr_o
);

  import bw_pkg::*;

  // ===========================================================================
  // Access cycle registers, delayed to the read cycle
  // ===========================================================================

  logic [READ_LAT-1:0]             mnt_rd_line;
  logic [READ_LAT-1:0][       1:0] mnt_kind_line;
  logic [READ_LAT-1:0][ADDR_W-1:0] mnt_addr_line;
  logic [READ_LAT-1:0][ SEL_W-1:0] mnt_sel_line;
  logic                            mnt_rd_q;
  logic [         1:0]             mnt_kind_q;
  logic [  ADDR_W-1:0]             mnt_addr_q;
  logic [   SEL_W-1:0]             mnt_sel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mnt_rd_line <= '0;
    end else begin
      mnt_rd_line[0] <= mnt_go_i && (kind_i != MOP_WRITE);
      for (int s = 1; s < READ_LAT; s++) begin
        mnt_rd_line[s] <= mnt_rd_line[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    mnt_kind_line[0] <= kind_i;
    mnt_addr_line[0] <= addr_i;
    mnt_sel_line[0]  <= sel_i;
    for (int s = 1; s < READ_LAT; s++) begin
      mnt_kind_line[s] <= mnt_kind_line[s-1];
      mnt_addr_line[s] <= mnt_addr_line[s-1];
      mnt_sel_line[s]  <= mnt_sel_line[s-1];
    end
  end

  assign mnt_rd_q   = mnt_rd_line[READ_LAT-1];
  assign mnt_kind_q = mnt_kind_line[READ_LAT-1];
  assign mnt_addr_q = mnt_addr_line[READ_LAT-1];
  assign mnt_sel_q  = mnt_sel_line[READ_LAT-1];

  // ===========================================================================
  // Named entry, uncorrectable first
  // ===========================================================================

  // Both encoders run in parallel on the decoder flags, so the kind only
  // adds the final select.
  logic [SEL_W-1:0] sbe_sel;
  logic [SEL_W-1:0] dbe_sel;
  logic [SEL_W-1:0] err_sel;

  always_comb begin
    sbe_sel = '0;
    dbe_sel = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (sbe_i[e]) begin
        sbe_sel = SEL_W'(e);
      end
      if (dbe_i[e]) begin
        dbe_sel = SEL_W'(e);
      end
    end
  end

  assign err_sel = (|dbe_i) ? dbe_sel : sbe_sel;

  // ===========================================================================
  // Read return and error events
  // ===========================================================================

  rd_ret_t ret_q;
  logic    ret_valid_q;

  // idle returns are zero so that a unit can OR its banks together
  always_comb begin
    rd_ret_o       = ret_valid_q ? ret_q : '0;
    rd_ret_o.valid = ret_valid_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_valid_q <= 1'b0;
      err_sbe_o   <= 1'b0;
      err_dbe_o   <= 1'b0;
    end else begin
      ret_valid_q <= mnt_rd_q;
      if (mnt_rd_q) begin
        err_sbe_o <= sbe_i[mnt_sel_q];
        err_dbe_o <= dbe_i[mnt_sel_q];
      end else begin
        err_sbe_o <= |sbe_i;
        err_dbe_o <= |dbe_i;
      end
    end
  end

  // Valid needs a reset and the return fields do not, so rd_ret_o takes
  // valid from ret_valid_q, and the valid field of ret_q is a constant zero
  // that nothing reads.
  always_ff @(posedge clk) begin
    ret_q.valid <= 1'b0;
    ret_q.kind  <= mnt_kind_q;
    ret_q.bank  <= BANK_W'(BANK);
    ret_q.addr  <= mnt_addr_q;
    ret_q.sbe   <= sbe_i[mnt_sel_q];
    ret_q.dbe   <= dbe_i[mnt_sel_q];
    ret_q.data  <= WORD_W'(rdata_i[mnt_sel_q]);
    if (mnt_rd_q) begin
      err_addr_o <= mnt_addr_q;
    end else begin
      err_addr_o <= base_i | ADDR_W'(err_sel);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  property p_select_range;
    @(posedge clk) disable iff (!rst_n) mnt_rd_q |-> int'(mnt_sel_q) < ENTRIES;
  endproperty
  a_select_range :
  assert property (p_select_range);

  property p_named_kind;
    @(posedge clk) disable iff (!rst_n) (|dbe_i) |-> dbe_i[err_sel];
  endproperty
  a_named_kind :
  assert property (p_named_kind);
`endif

endmodule
