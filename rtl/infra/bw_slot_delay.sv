// =============================================================================
// bw_slot_delay.sv : reset delay line for slot descriptors
// =============================================================================

module bw_slot_delay #(
    parameter int CYCLES = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  bw_pkg::bw_slot_t din,
    output bw_pkg::bw_slot_t dout
);

  if (CYCLES == 0) begin : g_wire
    logic unused_clk;

    assign unused_clk = clk ^ rst_n;
    assign dout       = din;
  end else begin : g_regs
    bw_pkg::bw_slot_t stage[CYCLES];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int i = 0; i < CYCLES; i++) begin
          stage[i] <= '0;
        end
      end else begin
        stage[0] <= din;
        for (int i = 1; i < CYCLES; i++) begin
          stage[i] <= stage[i-1];
        end
      end
    end

    assign dout = stage[CYCLES-1];
  end

endmodule
