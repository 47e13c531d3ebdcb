// =============================================================================
// fakeregfile_32x46.sv : simulation model of the 32x46 register file macro
// =============================================================================

module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);

  bw_model_regfile #(
      .WORDS(32),
      .BITS (46)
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

  task automatic backdoor_flip(input logic [4:0] row, input logic [45:0] mask);
    u_model.backdoor_flip(row, mask);
  endtask

endmodule
