// TCP option walker with a fixed two-cycle latency.
module flt_rx_parse_opts
  import flt_pkg::*;
  import flt_rx_parse_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,
    input  logic    valid_i,
    input  l4_hdr_t hdr_i,
    input  logic [5:0] opt_len_i,  // option bytes, 4 * data offset - 20
    output logic    valid_o,
    output opts_t   opts_o
);

  localparam int unsigned Chunk = 8;
  localparam int unsigned Chunks = OptBytes / Chunk;
  localparam int unsigned PosBits = 6;
  localparam logic [PosBits:0] Stop = '1;  // walk ended inside a chunk

  localparam logic [7:0] KindEol = 8'd0;
  localparam logic [7:0] KindNop = 8'd1;
  localparam logic [7:0] KindMss = 8'd2;
  localparam logic [7:0] KindWscale = 8'd3;
  localparam logic [7:0] KindSackOk = 8'd4;
  localparam logic [7:0] KindSack = 8'd5;
  localparam logic [7:0] KindTs = 8'd8;
  localparam logic [3:0] MaxWscale = 4'd14;

  typedef logic [OptBytes-1:0][7:0] opt_bytes_t;

  function automatic logic [7:0] opt_byte(l4_hdr_t hdr, int unsigned index);
    return (index < L4HdrBytes) ? hdr[index] : 8'h00;
  endfunction

  // STAGE 1: DECODE EVERY POSITION
  logic [OptBytes-1:0]                         terminal;
  logic [OptBytes-1:0]                         error;
  logic [OptBytes-1:0][PosBits-1:0]            next_pos;
  logic [  Chunks-1:0][  Chunk-1:0][Chunk-1:0] chunk_visit;
  logic [  Chunks-1:0][  Chunk-1:0][PosBits:0] chunk_exit;

  always_comb begin
    logic [7:0] kind;
    logic [7:0] length;
    logic       past;
    logic       wrong;
    logic [8:0] reach;
    for (int unsigned p = 0; p < OptBytes; p++) begin
      kind   = opt_byte(hdr_i, TcpFixedBytes + p);
      length = opt_byte(hdr_i, TcpFixedBytes + p + 1);
      past   = PosBits'(p) >= opt_len_i;
      reach  = 9'(p) + 9'(length);
      unique case (kind)
        KindMss: wrong = length != 8'd4;
        KindWscale: wrong = length != 8'd3;
        KindSackOk: wrong = length != 8'd2;
        KindTs: wrong = length != 8'd10;
        KindSack:
        wrong = !(length == 8'd10 || length == 8'd18 || length == 8'd26 || length == 8'd34);
        default: wrong = 1'b0;
      endcase
      error[p] = !past && kind != KindEol && kind != KindNop &&
          (length < 8'd2 || reach > 9'(opt_len_i) || wrong);
      terminal[p] = past || kind == KindEol || error[p];
      if (terminal[p]) begin
        next_pos[p] = PosBits'(p);
      end else if (kind == KindNop) begin
        next_pos[p] = PosBits'(p + 1);
      end else begin
        next_pos[p] = reach[PosBits-1:0];
      end
    end
  end

  // Pointer doubling inside each eight-byte chunk. A node whose successor leaves the chunk,
  // or that ends the walk, points to itself.
  always_comb begin
    logic        [Chunk-1:0][      2:0] jump;
    logic        [Chunk-1:0][      2:0] jump_next;
    logic        [Chunk-1:0][Chunk-1:0] visit;
    logic        [Chunk-1:0][Chunk-1:0] visit_next;
    int unsigned                        base;
    int unsigned                        last;
    for (int unsigned c = 0; c < Chunks; c++) begin
      base = c * Chunk;
      for (int unsigned j = 0; j < Chunk; j++) begin
        visit[j] = Chunk'(1) << j;
        if (!terminal[base+j] && 32'(next_pos[base+j]) < base + Chunk) begin
          jump[j] = 3'(next_pos[base+j] - PosBits'(base));
        end else begin
          jump[j] = 3'(j);
        end
      end
      for (int unsigned level = 0; level < 3; level++) begin
        for (int unsigned j = 0; j < Chunk; j++) begin
          visit_next[j] = visit[j] | visit[jump[j]];
          jump_next[j]  = jump[jump[j]];
        end
        visit = visit_next;
        jump  = jump_next;
      end
      for (int unsigned j = 0; j < Chunk; j++) begin
        last = base + 32'(jump[j]);
        chunk_visit[c][j] = visit[j];
        chunk_exit[c][j] = terminal[last] ? Stop : {1'b0, next_pos[last]};
      end
    end
  end

  logic                                         s1_valid;
  l4_hdr_t                                      s1_hdr;
  logic    [OptBytes-1:0]                       s1_error;
  logic    [  Chunks-1:0][Chunk-1:0][Chunk-1:0] s1_visit;
  logic    [  Chunks-1:0][Chunk-1:0][PosBits:0] s1_exit;
  logic    [         5:0]                       s1_len;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      s1_hdr   <= hdr_i;
      s1_error <= error;
      s1_visit <= chunk_visit;
      s1_exit  <= chunk_exit;
      s1_len   <= opt_len_i;
    end
  end

  // STAGE 2: CHAIN THE CHUNKS
  logic [OptBytes-1:0] visited;

  always_comb begin
    logic [PosBits:0] entry;
    entry   = '0;
    visited = '0;
    for (int unsigned c = 0; c < Chunks; c++) begin
      if (entry != Stop && 32'(entry) >= c * Chunk && 32'(entry) < (c + 1) * Chunk) begin
        visited[c*Chunk+:Chunk] = s1_visit[c][entry[2:0]];
        entry = s1_exit[c][entry[2:0]];
      end
    end
  end

  logic                   s2_valid;
  l4_hdr_t                s2_hdr;
  logic    [OptBytes-1:0] s2_visited;
  logic    [OptBytes-1:0] s2_error;
  logic    [OptBytes-1:0] s2_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid) begin
      s2_hdr     <= s1_hdr;
      s2_visited <= visited;
      s2_error   <= s1_error;
      for (int unsigned p = 0; p < OptBytes; p++) begin
        s2_live[p] <= 6'(p) < s1_len;
      end
    end
  end

  // STAGE 3: PICK THE LAST OCCURRENCE OF EACH KIND
  localparam int unsigned PaddedBytes = L4HdrBytes + OptBytes;

  logic [PaddedBytes-1:0][7:0] padded;
  logic [   OptBytes-1:0]      hit_mss;
  logic [   OptBytes-1:0]      hit_wscale;
  logic [   OptBytes-1:0]      hit_sack_ok;
  logic [   OptBytes-1:0]      hit_sack;
  logic [   OptBytes-1:0]      hit_ts;
  logic [    PosBits-1:0]      at_mss;
  logic [    PosBits-1:0]      at_wscale;
  logic [    PosBits-1:0]      at_sack;
  logic [    PosBits-1:0]      at_ts;

  always_comb begin
    logic [7:0] kind;
    padded = '0;
    padded[L4HdrBytes-1:0] = s2_hdr;
    at_mss = '0;
    at_wscale = '0;
    at_sack = '0;
    at_ts = '0;
    for (int unsigned p = 0; p < OptBytes; p++) begin
      kind = s2_live[p] ? s2_hdr[TcpFixedBytes+p] : KindEol;
      hit_mss[p] = s2_visited[p] && !s2_error[p] && kind == KindMss;
      hit_wscale[p] = s2_visited[p] && !s2_error[p] && kind == KindWscale;
      hit_sack_ok[p] = s2_visited[p] && !s2_error[p] && kind == KindSackOk;
      hit_sack[p] = s2_visited[p] && !s2_error[p] && kind == KindSack;
      hit_ts[p] = s2_visited[p] && !s2_error[p] && kind == KindTs;
      if (hit_mss[p]) at_mss = PosBits'(p);
      if (hit_wscale[p]) at_wscale = PosBits'(p);
      if (hit_sack[p]) at_sack = PosBits'(p);
      if (hit_ts[p]) at_ts = PosBits'(p);
    end
  end

  function automatic logic [31:0] word32(logic [PaddedBytes-1:0][7:0] bytes, int unsigned at);
    return {bytes[at], bytes[at+1], bytes[at+2], bytes[at+3]};
  endfunction

  always_comb begin
    int unsigned mss_at;
    int unsigned wscale_at;
    int unsigned sack_at;
    int unsigned ts_at;
    logic [2:0] blocks;
    mss_at = TcpFixedBytes + 2 + 32'(at_mss);
    wscale_at = TcpFixedBytes + 2 + 32'(at_wscale);
    sack_at = TcpFixedBytes + 2 + 32'(at_sack);
    ts_at = TcpFixedBytes + 2 + 32'(at_ts);
    opts_o = '0;
    opts_o.mss_valid = |hit_mss;
    opts_o.wscale_valid = |hit_wscale;
    opts_o.sack_ok = |hit_sack_ok;
    opts_o.ts_valid = |hit_ts;
    opts_o.option_error = |(s2_visited & s2_error);
    if (opts_o.mss_valid) begin
      opts_o.mss = {padded[mss_at], padded[mss_at+1]};
    end
    if (opts_o.wscale_valid) begin
      opts_o.wscale = (padded[wscale_at] > 8'(MaxWscale)) ? MaxWscale : padded[wscale_at][3:0];
    end
    if (opts_o.ts_valid) begin
      opts_o.ts_val = word32(padded, ts_at);
      opts_o.ts_ecr = word32(padded, ts_at + 4);
    end
    blocks = |hit_sack ? 3'(padded[sack_at-1] >> 3) : '0;
    opts_o.sack_count = blocks;
    for (int unsigned b = 0; b < 4; b++) begin
      if (b < 32'(blocks)) begin
        opts_o.sack[b].left  = word32(padded, sack_at + 8 * b);
        opts_o.sack[b].right = word32(padded, sack_at + 8 * b + 4);
      end
    end
  end

  assign valid_o = s2_valid;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_known_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid_o))
  else $error("flt_rx_parse_opts: valid_o unknown");

  a_option_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i |-> opt_len_i <= 6'(OptBytes) && opt_len_i[1:0] == 2'b00)
  else $error("flt_rx_parse_opts: option length %0d", opt_len_i);

  a_one_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_valid |-> $onehot0(
      s2_visited & s2_error
  ))
  else $error("flt_rx_parse_opts: walk continued past an error");
`endif

endmodule
