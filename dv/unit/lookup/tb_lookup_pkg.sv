// Hash model and tuple helpers of the lookup testbench.
package tb_lookup_pkg;

  import flt_pkg::*;

  localparam int TupleBits = $bits(tuple_t);
  localparam int CandidateBits = 96;

  typedef logic [TupleBits-1:0] key_t;

  function automatic tuple_t random_tuple(int num_ports);
    tuple_t tuple;
    tuple.port        = port_t'($urandom_range(num_ports - 1));
    tuple.vlan_id     = ($urandom_range(3) == 0) ? 12'd0 : 12'($urandom);
    tuple.ipv6        = $urandom_range(1);
    tuple.remote_addr = {$urandom, $urandom, $urandom, $urandom};
    tuple.local_addr  = {$urandom, $urandom, $urandom, $urandom};
    if (!tuple.ipv6) begin
      tuple.remote_addr[127:32] = '0;
      tuple.local_addr[127:32]  = '0;
    end
    tuple.remote_port = 16'($urandom);
    tuple.local_port  = 16'($urandom);
    return tuple;
  endfunction

  // HASH MODEL
  // Written from the unit specification: one xorshift32 stream per way, ten
  // words per output bit, and output bit j is the parity of tuple AND mask j.
  class lookup_hash;
    int           bucket_bits;
    logic [319:0] masks        [ 2] [16];
    logic [ 31:0] basis_image  [32];
    key_t         basis_bits   [32];
    bit           basis_present[32];

    function new(int bits);
      logic [31:0] seeds [2];
      logic [31:0] state;
      bucket_bits = bits;
      seeds = '{32'h3C6EF372, 32'hA54FF53A};
      for (int way = 0; way < 2; way++) begin
        state = seeds[way];
        for (int j = 0; j < bucket_bits; j++) begin
          for (int k = 0; k < 10; k++) begin
            state = state ^ (state << 13);
            state = state ^ (state >> 17);
            state = state ^ (state << 5);
            masks[way][j][k*32+:32] = state;
          end
        end
      end
    endfunction

    function int bucket(int way, tuple_t tuple);
      logic [319:0] wide;
      int           result;
      wide   = 320'(tuple);
      result = 0;
      for (int j = 0; j < bucket_bits; j++) begin
        if (^(wide & masks[way][j])) result |= 1 << j;
      end
      return result;
    endfunction

    // Both buckets side by side, way 1 above way 0
    function logic [31:0] image(tuple_t tuple);
      return 32'((bucket(1, tuple) << bucket_bits) | bucket(0, tuple));
    endfunction

    // H3 is linear, so single-bit tuples over the low address and port bits
    // give a basis that reaches any pair of buckets.
    function bit build_basis();
      logic   [31:0] value;
      key_t          bits;
      tuple_t        unit;
      for (int i = 0; i < 2 * bucket_bits; i++) basis_present[i] = 1'b0;
      for (int p = 0; p < CandidateBits; p++) begin
        unit = '0;
        if (p < 32) unit.remote_addr[p] = 1'b1;
        else if (p < 64) unit.local_addr[p-32] = 1'b1;
        else if (p < 80) unit.remote_port[p-64] = 1'b1;
        else unit.local_port[p-80] = 1'b1;
        value = image(unit);
        bits  = key_t'(unit);
        for (int i = 2 * bucket_bits - 1; i >= 0; i--) begin
          if (value[i]) begin
            if (basis_present[i]) begin
              value ^= basis_image[i];
              bits ^= basis_bits[i];
            end else begin
              basis_present[i] = 1'b1;
              basis_image[i]   = value;
              basis_bits[i]    = bits;
              break;
            end
          end
        end
      end
      for (int i = 0; i < 2 * bucket_bits; i++) begin
        if (!basis_present[i]) return 1'b0;
      end
      return 1'b1;
    endfunction

    // The base tuple changed in its low address and port bits to land in
    // bucket0 of way 0 and bucket1 of way 1
    function tuple_t steer(tuple_t base, int bucket0, int bucket1);
      logic [31:0] difference;
      key_t        bits;
      difference = image(base) ^ 32'((bucket1 << bucket_bits) | bucket0);
      bits       = key_t'(base);
      for (int i = 2 * bucket_bits - 1; i >= 0; i--) begin
        if (difference[i]) begin
          difference ^= basis_image[i];
          bits ^= basis_bits[i];
        end
      end
      return tuple_t'(bits);
    endfunction
  endclass

endpackage
