// =============================================================================
// fakeram7_2048x39.sv : simulation model of the 2048x39 one-port RAM macro
// =============================================================================

module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  bw_model_ram_1p #(
      .WORDS(2048),
      .BITS (39)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

  task automatic backdoor_flip(input logic [10:0] row, input logic [38:0] mask);
    u_model.backdoor_flip(row, mask);
  endtask

endmodule
