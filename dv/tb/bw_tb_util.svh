// =============================================================================
// bw_tb_util.svh : random source and byte helpers
// =============================================================================

// =============================================================================
// Random source
// =============================================================================

// A private xorshift generator keeps every run reproducible from its seed,
// independent of the simulator's own random streams.
class bw_rng;
  bit [63:0] state;

  function new(bit [63:0] seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 64'h1;
    void'(next64());
    void'(next64());
  endfunction

  function bit [63:0] next64();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  function bit [31:0] next32();
    bit [63:0] value;
    value = next64();
    return value[63:32];
  endfunction

  // uniform in [lo, hi]
  function int range(int lo, int hi);
    bit [63:0] span;
    if (hi <= lo) return lo;
    span = 64'(hi - lo + 1);
    return lo + int'(next64() % span);
  endfunction

  function bit chance(int percent);
    return range(0, 99) < percent;
  endfunction

  function bit [127:0] bits128();
    return {next32(), next32(), next32(), next32()};
  endfunction
endclass

// =============================================================================
// Byte helpers
// =============================================================================

typedef byte unsigned bw_bytes_t[$];

function automatic void put8(ref bw_bytes_t q, input int value);
  q.push_back(8'(value));
endfunction

function automatic void put16(ref bw_bytes_t q, input int value);
  q.push_back(8'(value >> 8));
  q.push_back(8'(value));
endfunction

function automatic void put32(ref bw_bytes_t q, input bit [31:0] value);
  for (int i = 3; i >= 0; i--) q.push_back(value[8*i+:8]);
endfunction

function automatic void put_addr(ref bw_bytes_t q, input bit [127:0] value, input bit ipv6);
  int count;
  count = ipv6 ? 16 : 4;
  for (int i = 0; i < count; i++) q.push_back(value[127-8*i-:8]);
endfunction

function automatic void put_random(ref bw_bytes_t q, input bw_rng rng, input int count);
  for (int i = 0; i < count; i++) q.push_back(8'(rng.next32()));
endfunction

function automatic void append(ref bw_bytes_t q, input bw_bytes_t tail);
  foreach (tail[i]) q.push_back(tail[i]);
endfunction

function automatic string hex128(input bit [127:0] value);
  return $sformatf("%032h", value);
endfunction

// top len bits of two 128-bit values agree
function automatic bit prefix_match(input bit [127:0] a, input bit [127:0] b, input int len);
  bit [127:0] mask;
  if (len <= 0) return 1'b1;
  if (len >= 128) return a == b;
  mask = ~(128'h0) << (128 - len);
  return ((a ^ b) & mask) == 0;
endfunction

function automatic bit [127:0] prefix_bits(input bit [127:0] value, input int len);
  if (len <= 0) return '0;
  if (len >= 128) return value;
  return value & (~(128'h0) << (128 - len));
endfunction
