// =============================================================================
// fakeram_256x128.sv : simulation model of the 256x128 one-port RAM macro
// =============================================================================

module fakeram_256x128 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [127:0] wd_in,
    output logic [127:0] rd_out
);

  bw_model_ram_1p #(
      .WORDS(256),
      .BITS (128)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

  task automatic backdoor_flip(input logic [7:0] row, input logic [127:0] mask);
    u_model.backdoor_flip(row, mask);
  endtask

endmodule
