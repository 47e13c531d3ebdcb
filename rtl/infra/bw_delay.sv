// =============================================================================
// bw_delay.sv : fixed-length data delay line
// =============================================================================

// Data only; the valid chain beside it is reset by its owner. The stages are a
// packed array so that synthesis keeps them as a shift register, not a memory.
module bw_delay #(
    parameter type data_t = logic [31:0],
    parameter int  CYCLES = 1
) (
    input  logic  clk,
    input  data_t din,
    output data_t dout
);

  if (CYCLES == 0) begin : g_wire
    logic unused_clk;

    assign unused_clk = clk;
    assign dout       = din;
  end else begin : g_regs
    data_t [CYCLES-1:0] stage;

    always_ff @(posedge clk) begin
      stage[0] <= din;
      for (int i = 1; i < CYCLES; i++) begin
        stage[i] <= stage[i-1];
      end
    end

    assign dout = stage[CYCLES-1];
  end

endmodule
