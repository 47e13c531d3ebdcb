// =============================================================================
// bw_lpm_pkg.sv : trie stride geometry and bitmap count helpers
// =============================================================================

package bw_lpm_pkg;

  // ===========================================================================
  // Stride geometry
  // ===========================================================================

  // verilog_format: off
  localparam int STRIDE    = 8;
  localparam int CHUNK     = 32;   // bitmap bits under one count
  localparam int CHUNKS    = 8;
  localparam int CHUNK_AW  = $clog2(CHUNK);
  localparam int CNT_W     = 8;
  localparam int OFFSET_W  = CNT_W + 1;
  localparam int INT_W     = CHUNKS * CHUNK - 1;
  localparam int V4_STAGES = bw_pkg::LPM_V4_STAGES;
  localparam int TAG_W     = 4;    // lookup tag of the alignment assertions
  // verilog_format: on

  // ===========================================================================
  // Bitmap counts
  // ===========================================================================

  function automatic logic [CHUNK-1:0] below_mask(input logic [CHUNK_AW-1:0] offset);
    return ~({CHUNK{1'b1}} << offset);
  endfunction

  function automatic logic [CHUNK_AW:0] ones(input logic [CHUNK-1:0] bits);
    logic [CHUNK_AW:0] count;
    count = '0;
    for (int i = 0; i < CHUNK; i++) begin
      count = count + (CHUNK_AW + 1)'(bits[i]);
    end
    return count;
  endfunction

  function automatic logic [CHUNK-1:0] chunk_of(input logic [CHUNKS*CHUNK-1:0] bits,
                                                input logic [CHUNKS-1:0] select);
    logic [CHUNK-1:0] chunk;
    chunk = '0;
    for (int c = 0; c < CHUNKS; c++) begin
      chunk = chunk | (bits[c*CHUNK+:CHUNK] & {CHUNK{select[c]}});
    end
    return chunk;
  endfunction

  function automatic logic [CNT_W-1:0] count_of(input logic [CHUNKS-1:0][CNT_W-1:0] counts,
                                                input logic [CHUNKS-1:0] select);
    logic [CNT_W-1:0] count;
    count = '0;
    for (int c = 0; c < CHUNKS; c++) begin
      count = count | (counts[c] & {CNT_W{select[c]}});
    end
    return count;
  endfunction

endpackage
