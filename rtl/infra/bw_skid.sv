// =============================================================================
// bw_skid.sv : two-entry skid buffer for a valid/ready channel
// =============================================================================

module bw_skid #(
    parameter type data_t = logic [31:0]
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  in_valid,
    output logic  in_ready,
    input  data_t in_data,
    output logic  out_valid,
    input  logic  out_ready,
    output data_t out_data
);

  logic  full;
  data_t spare;

  // Output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      full      <= 1'b0;
    end else begin
      if (out_ready || !out_valid) begin
        out_valid <= in_valid || full;
        full      <= 1'b0;
      end else if (in_valid && in_ready) begin
        full <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_ready || !out_valid) begin
      out_data <= full ? spare : in_data;
    end
    if (in_valid && in_ready && out_valid && !out_ready) begin
      spare <= in_data;
    end
  end

  assign in_ready = !full;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  property p_hold;
    @(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
        out_data
    );
  endproperty
  a_hold :
  assert property (p_hold);
`endif

endmodule
