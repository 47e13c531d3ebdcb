// =============================================================================
// bw_lpm_ret.sv : one bit slice of the LPM read return merge
// =============================================================================

// Sources are the unit's arrays in bank order. Every source is a bank return
// register, and a source enters the merge only while its valid bit is set,
// as in the merge of whole returns. The merged slice leaves the unit without a register, as the
// whole return did before the split.
module bw_lpm_ret #(
    parameter  type rd_ret_t = bw_pkg::bw_rd_ret_t,
    parameter  int  PARTS    = 5,
    parameter  int  SOURCES  = 37,
    localparam int  PART_W   = ($bits(rd_ret_t) + PARTS - 1) / PARTS
) (
    input  logic [SOURCES-1:0]             valid_i,
    input  logic [SOURCES-1:0][PART_W-1:0] ret_i,
    output logic [ PART_W-1:0]             ret_o
);

  // One maintenance read is in flight at a time. The valid gate is kept
  // although a bank return register already drives zero while its valid bit
  // is low.
  always_comb begin
    ret_o = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (valid_i[s]) begin
        ret_o = ret_o | ret_i[s];
      end
    end
  end

endmodule
