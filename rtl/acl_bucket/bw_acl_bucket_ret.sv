// =============================================================================
// bw_acl_bucket_ret.sv : one bit slice of the leaf read return merge
// =============================================================================

// Source j is the leaf bank of slot j. Every source is a bank return
// register, and the merged slice leaves the unit without a register, as the
// whole return did before the split.
module bw_acl_bucket_ret #(
    parameter  type rd_ret_t = bw_pkg::bw_rd_ret_t,
    parameter  int  PARTS    = 3,
    localparam int  PART_W   = ($bits(rd_ret_t) + PARTS - 1) / PARTS
) (
    input  logic [bw_pkg::ACL_SLOTS-1:0][PART_W-1:0] ret_i,
    output logic [           PART_W-1:0]             ret_o
);

  import bw_pkg::*;

  // idle returns are zero, and one maintenance read is in flight at a time
  always_comb begin
    ret_o = '0;
    for (int j = 0; j < ACL_SLOTS; j++) begin
      ret_o = ret_o | ret_i[j];
    end
  end

endmodule
