// Entry layout, hash matrices and compare helpers of the connection lookup.
package flt_lookup_pkg;

  localparam int unsigned Ways = 2;
  localparam int unsigned TupleBits = $bits(flt_pkg::tuple_t);
  localparam int unsigned ChunkBits = 32;
  localparam int unsigned Chunks = (TupleBits + ChunkBits - 1) / ChunkBits;
  localparam int unsigned WideBits = Chunks * ChunkBits;

  // TABLE ENTRY
  typedef struct packed {
    logic               valid;
    flt_pkg::conn_ref_t conn;
    flt_pkg::tuple_t    tuple;
  } entry_t;

  typedef logic [Chunks-1:0] chunk_match_t;

  // TUPLE COMPARE
  // A full tuple compare is split into 32-bit chunk compares, registered,
  // and an AND of the chunk results in the next stage.
  function automatic chunk_match_t chunk_equal(flt_pkg::tuple_t a, flt_pkg::tuple_t b);
    logic         [WideBits-1:0] wide_a;
    logic         [WideBits-1:0] wide_b;
    chunk_match_t                result;
    wide_a = WideBits'(a);
    wide_b = WideBits'(b);
    for (int unsigned k = 0; k < Chunks; k++) begin
      result[k] = wide_a[k*ChunkBits+:ChunkBits] == wide_b[k*ChunkBits+:ChunkBits];
    end
    return result;
  endfunction

  // H3 MATRICES
  // The rows come from a xorshift32 stream, one stream per way. The seeds are
  // the third and fourth SHA-256 initial hash words; any nonzero value works.
  localparam logic [31:0] HashSeed[Ways] = '{32'h3C6E_F372, 32'hA54F_F53A};

  function automatic logic [31:0] xorshift32(logic [31:0] value);
    logic [31:0] x;
    x = value;
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    return x;
  endfunction

  function automatic logic [WideBits-1:0] hash_mask(logic way, int unsigned index);
    logic [        31:0] state;
    logic [WideBits-1:0] mask;
    state = HashSeed[way];
    mask  = '0;
    for (int unsigned row = 0; row <= index; row++) begin
      for (int unsigned k = 0; k < Chunks; k++) begin
        state = xorshift32(state);
        mask[k*ChunkBits+:ChunkBits] = state;
      end
    end
    return mask;
  endfunction

endpackage
