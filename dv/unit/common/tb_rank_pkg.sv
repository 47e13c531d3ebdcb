// =============================================================================
// tb_rank_pkg.sv : rank address reference of the RAM testbenches
// =============================================================================

package tb_rank_pkg;

  // Fields of one rank access, and whether its add wraps inside the tile
  typedef struct {
    int          base;
    int          count;
    logic [63:0] bits;
    bit          wraps;
  } rank_access_t;

  // The accessed row keeps the bits of the base at and above
  // log2(tile_rows) and takes (base + count + popcount(bits)) mod tile_rows
  // below them.
  function automatic int rank_target(input int tile_rows, input int bits_w, input int base,
                                     input int count, input logic [63:0] bits);
    int ones;
    ones = 0;
    for (int b = 0; b < bits_w; b++) ones += int'(bits[b]);
    return (base / tile_rows) * tile_rows + (base % tile_rows + count + ones) % tile_rows;
  endfunction

  // A random count and rank bits for row, with the base chosen so that the
  // add lands on row. The base stays a row of the array. With wrap the add
  // passes the end of the tile where the row allows it.
  function automatic rank_access_t rank_access(input int depth, input int tile_rows, input int count_w,
                                               input int bits_w, input int row, input bit wrap);
    rank_access_t access;
    int           tile_first;
    int           low;
    int           limit;
    int           most;
    int           offset;
    int           ones;
    int           spare;
    tile_first = (row / tile_rows) * tile_rows;
    low        = row % tile_rows;
    limit      = (depth - tile_first < tile_rows) ? depth - tile_first : tile_rows;
    most       = 2 ** count_w - 1 + bits_w;
    access     = '{base: row, count: 0, bits: '0, wraps: 1'b0};
    offset     = 0;
    for (int attempt = 0; attempt < 16; attempt++) begin
      if (wrap && low < most) offset = $urandom_range(most, low + 1);
      else if ($urandom_range(3) == 0) offset = 0;
      else offset = $urandom_range(most);
      access.base = tile_first + ((low - offset) % tile_rows + tile_rows) % tile_rows;
      if (access.base - tile_first < limit) break;
      offset      = 0;
      access.base = row;
    end

    // split the offset between the count and the set rank bits
    ones         = $urandom_range(offset < bits_w ? offset : bits_w,
                                  offset > 2 ** count_w - 1 ? offset - (2 ** count_w - 1) : 0);
    access.count = offset - ones;
    spare        = ones;
    while (spare > 0) begin
      int b;
      b = $urandom_range(bits_w - 1);
      if (!access.bits[b]) begin
        access.bits[b] = 1'b1;
        spare--;
      end
    end

    if (rank_target(tile_rows, bits_w, access.base, access.count, access.bits) != row) begin
      $fatal(1, "rank encoder: base %0d count %0d ones %0d misses row %0d", access.base, access.count,
             ones, row);
    end
    access.wraps = access.base % tile_rows + offset >= tile_rows;
    return access;
  endfunction

  // Address word of an access, the base in the low bits, then the count,
  // then the rank bits. Callers keep the low bits of their own width.
  localparam int RANK_WORD_W = 128;

  function automatic logic [RANK_WORD_W-1:0] rank_word(input rank_access_t access, input int addr_w,
                                                       input int count_w);
    logic [RANK_WORD_W-1:0] word;
    word = RANK_WORD_W'(access.base);
    word = word | (RANK_WORD_W'(access.count) << addr_w);
    word = word | (RANK_WORD_W'(access.bits) << (addr_w + count_w));
    return word;
  endfunction

endpackage
