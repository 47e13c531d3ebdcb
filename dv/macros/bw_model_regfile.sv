// =============================================================================
// bw_model_regfile.sv : behavioural model of a 1R1W register file macro
// =============================================================================

module bw_model_regfile #(
    parameter  int WORDS = 128,
    parameter  int BITS  = 64,
    localparam int AW    = $clog2(WORDS)
) (
    input  logic            rclk,
    input  logic            ren_in,
    input  logic [  AW-1:0] raddr_in,
    output logic [BITS-1:0] rdata_out,
    input  logic            wclk,
    input  logic            wen_in,
    input  logic [  AW-1:0] waddr_in,
    input  logic [BITS-1:0] wdata_in,
    input  logic [BITS-1:0] wmask_in
);

  logic [BITS-1:0] mem[WORDS];

  // Write port
  always @(posedge wclk) begin
    if ((wen_in !== 1'b0 && wen_in !== 1'b1) || (wen_in === 1'b1 && (^waddr_in) === 1'bx)) begin
      for (int w = 0; w < WORDS; w++) begin
        mem[w] <= 'x;
      end
    end else if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read port. Read data appears after the clock edge of a read cycle. A
  // read of the row being written, or an idle cycle, leaves the output
  // unknown because the Liberty view defines neither. The output is set
  // unknown once per run of such cycles, which keeps the model fast.
  logic rd_known;

  always @(posedge rclk) begin
    if (ren_in === 1'b1 && (^raddr_in) !== 1'bx && !(wen_in !== 1'b0 && raddr_in == waddr_in)) begin
      rdata_out <= mem[raddr_in];
      rd_known  <= 1'b1;
    end else if (rd_known !== 1'b0) begin
      rdata_out <= 'x;
      rd_known  <= 1'b0;
    end
  end

  // Backdoor
  task automatic backdoor_flip(input logic [AW-1:0] row, input logic [BITS-1:0] mask);
    mem[row] <= mem[row] ^ mask;
  endtask

endmodule
