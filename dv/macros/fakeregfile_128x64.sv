// =============================================================================
// fakeregfile_128x64.sv : simulation model of the 128x64 register file macro
// =============================================================================

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  bw_model_regfile #(
      .WORDS(128),
      .BITS (64)
  ) u_model (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );

  task automatic backdoor_flip(input logic [6:0] row, input logic [63:0] mask);
    u_model.backdoor_flip(row, mask);
  endtask

endmodule
