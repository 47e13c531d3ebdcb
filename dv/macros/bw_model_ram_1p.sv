// =============================================================================
// bw_model_ram_1p.sv : behavioural model of a one-port RAM macro
// =============================================================================

module bw_model_ram_1p #(
    parameter  int WORDS = 256,
    parameter  int BITS  = 32,
    localparam int AW    = $clog2(WORDS)
) (
    input  logic            clk,
    input  logic            ce_in,
    input  logic            we_in,
    input  logic [  AW-1:0] addr_in,
    input  logic [BITS-1:0] wd_in,
    output logic [BITS-1:0] rd_out
);

  logic [BITS-1:0] mem      [WORDS];
  logic            rd_known;

  // Read data appears after the clock edge of a read cycle. A write or an
  // idle cycle leaves the output unknown, because the Liberty view gives read
  // data for read cycles only, so no reader can rely on a hold. The output is
  // set unknown once per run of such cycles, which keeps the model fast.
  always @(posedge clk) begin
    if ((ce_in !== 1'b0 && ce_in !== 1'b1) || (ce_in === 1'b1 && (^{we_in, addr_in}) === 1'bx)) begin
      for (int w = 0; w < WORDS; w++) begin
        mem[w] <= 'x;
      end
      rd_out   <= 'x;
      rd_known <= 1'b0;
    end else if (ce_in && !we_in) begin
      rd_out   <= mem[addr_in];
      rd_known <= 1'b1;
    end else begin
      if (ce_in) begin
        mem[addr_in] <= wd_in;
      end
      if (rd_known !== 1'b0) begin
        rd_out   <= 'x;
        rd_known <= 1'b0;
      end
    end
  end

  // Backdoor
  task automatic backdoor_flip(input logic [AW-1:0] row, input logic [BITS-1:0] mask);
    mem[row] <= mem[row] ^ mask;
  endtask

endmodule
