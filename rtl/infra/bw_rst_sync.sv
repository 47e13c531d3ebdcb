// =============================================================================
// bw_rst_sync.sv : reset synchronizer, asynchronous assert, synchronous release
// =============================================================================

module bw_rst_sync #(
    parameter int STAGES = 2
) (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out
);

  logic [STAGES-1:0] sync;

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      sync <= '0;
    end else begin
      sync <= {sync[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n_out = sync[STAGES-1];

endmodule
