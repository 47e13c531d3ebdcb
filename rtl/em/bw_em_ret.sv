// =============================================================================
// bw_em_ret.sv : read return merge of one EM table
// =============================================================================

// The returns of the two choice banks and the stash are merged without
// priority, a return entering the OR only while its valid bit is set. Every
// source is a bank return register, and the merge leaves the table without a
// register, as it did in the table's own logic.
module bw_em_ret #(
    parameter  type rd_ret_t = bw_pkg::bw_rd_ret_t,
    localparam int  SOURCES  = 3
) (
    input  rd_ret_t [SOURCES-1:0] ret_i,
    output rd_ret_t               ret_o
);

  // The valid gate is kept although a bank return register already drives
  // zero while its valid bit is low.
  always_comb begin
    ret_o = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (ret_i[s].valid) begin
        ret_o = ret_o | ret_i[s];
      end
    end
  end

endmodule
