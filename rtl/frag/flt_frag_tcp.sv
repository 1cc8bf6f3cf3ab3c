// Reads the TCP header of a finished datagram and looks its tuple up, one datagram at a time.
module flt_frag_tcp #(
    parameter type dgram_t       = flt_frag_pkg::frag_dgram_t,
    parameter type hand_t        = flt_frag_pkg::frag_hand_t,
    parameter type read_req_t    = flt_pkg::buf_read_req_t,
    parameter type read_rsp_t    = flt_pkg::buf_read_rsp_t,
    parameter type lookup_req_t  = flt_pkg::lookup_req_t,
    parameter type lookup_resp_t = flt_pkg::lookup_resp_t
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    // datagrams from the reassembly unit
    input  logic         in_valid_i,
    output logic         in_ready_o,
    input  dgram_t       in_i,
    // datagrams to the hand-off, with the route
    output logic         out_valid_o,
    input  logic         out_ready_i,
    output hand_t        out_o,
    // head buffer rows, answered in order and always taken
    output logic         rd_req_valid_o,
    input  logic         rd_req_ready_i,
    output read_req_t    rd_req_o,
    input  logic         rd_rsp_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input  read_rsp_t    rd_rsp_i,             // data and the uncorrectable flag only
    // verilator lint_on UNUSEDSIGNAL
    // connection lookup, one answer per request, always taken
    output logic         lookup_valid_o,
    input  logic         lookup_ready_i,
    output lookup_req_t  lookup_o,
    input  logic         lookup_resp_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input  lookup_resp_t lookup_resp_i         // hit and connection only
    // verilator lint_on UNUSEDSIGNAL
);

  import flt_pkg::*;
  import flt_rx_parse_pkg::l4_hdr_t;
  import flt_rx_parse_pkg::opts_t;
  import flt_rx_parse_pkg::L4HdrBytes;
  import flt_rx_parse_pkg::TcpFixedBytes;

  localparam int unsigned HeadRows = 3;  // L2, IPv4 and TCP headers end by byte 142
  localparam int unsigned RowIndexBits = 2;
  localparam int unsigned FcsBytes = 4;
  localparam logic [7:0] ProtoTcp = 8'd6;
  localparam int unsigned MaxPayload = (1 << FrameLenBits) - 1;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_READ,
    ST_SHIFT,
    ST_OPTS,
    ST_LOOKUP,
    ST_ANSWER,
    ST_OUT
  } state_e;

  state_e                                       state_q;
  dgram_t                                       dgram_q;
  logic                                         commit_q;
  logic                                         opts_wait_q;
  logic   [            15:0]                    head_l4_q;

  // HEAD ROWS
  // Row 0 gives the head fragment's IP length, which bounds the rows to read, so the rows are read
  // one at a time and none past the fragment is touched.
  logic   [    HeadRows-1:0][RowBytes-1:0][7:0] rows_q;
  logic   [RowIndexBits-1:0]                    row_next_q;
  logic   [RowIndexBits-1:0]                    row_last_q;
  logic                                         row_wait_q;
  logic                                         bad_row_q;
  logic   [    RowBytes-1:0][         7:0]      answer_row;
  logic   [            15:0]                    head_ip_len;
  logic   [            16:0]                    head_end;
  logic   [            16:0]                    header_end;
  logic   [RowIndexBits-1:0]                    answer_last;

  assign answer_row = rd_rsp_i.data;
  assign head_ip_len = {answer_row[dgram_q.head.l3_offset+2], answer_row[dgram_q.head.l3_offset+3]};
  assign head_end = 17'(dgram_q.head.l3_offset) + 17'(head_ip_len);
  assign header_end = 17'(dgram_q.head.l4_offset) + 17'(L4HdrBytes);

  always_comb begin
    logic [16:0] stop;
    stop = (head_end < header_end) ? head_end : header_end;
    if (stop > 17'(2 * RowBytes)) answer_last = RowIndexBits'(2);
    else if (stop > 17'(RowBytes)) answer_last = RowIndexBits'(1);
    else answer_last = '0;
  end

  assign rd_req_valid_o = state_q == ST_READ && !row_wait_q;

  always_comb begin
    rd_req_o     = '0;
    rd_req_o.num = flt_frag_pkg::head_buffer(dgram_q);
    rd_req_o.row = BufRowBits'(row_next_q);
  end

  // TCP HEADER
  // The header is cut from the rows by a byte shifter, largest step first, and registered ahead
  // of the option walker, whose first stage takes most of a cycle on its own.
  localparam int unsigned ShiftBytes = HeadRows * RowBytes;
  localparam int unsigned ShiftSteps = 8;

  typedef logic [ShiftBytes-1:0][7:0] shift_bytes_t;

  shift_bytes_t       shifted      [ShiftSteps+1];
  l4_hdr_t            header_q;
  logic         [5:0] opt_len;
  logic               opts_valid;
  opts_t              opts;
  logic         [7:0] header_bytes;

  assign shifted[ShiftSteps] = rows_q;

  for (genvar step = 0; step < ShiftSteps; step++) begin : g_step
    localparam int unsigned Distance = 1 << step;
    localparam int unsigned Needed = L4HdrBytes + Distance - 1;
    localparam int unsigned Bytes = (Needed < ShiftBytes) ? Needed : ShiftBytes;

    always_comb begin
      shifted[step] = '0;
      for (int unsigned index = 0; index < Bytes; index++) begin
        if (!dgram_q.head.l4_offset[step]) begin
          shifted[step][index] = shifted[step+1][index];
        end else if (index + Distance < ShiftBytes) begin
          shifted[step][index] = shifted[step+1][index+Distance];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    header_q <= shifted[0][L4HdrBytes-1:0];
  end

  assign header_bytes = {2'b00, header_q[12][7:4], 2'b00};
  assign opt_len = (header_bytes > 8'(TcpFixedBytes)) ? 6'(header_bytes - 8'(TcpFixedBytes)) : '0;

  flt_rx_parse_opts u_opts (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (state_q == ST_OPTS && !opts_wait_q),
      .hdr_i    (header_q),
      .opt_len_i(opt_len),
      .valid_o  (opts_valid),
      .opts_o   (opts)
  );

  // The header has to lie wholly in the head fragment, and the payload has to fit a frame length
  logic fits;
  logic [16:0] payload_raw;

  assign payload_raw = 17'(dgram_q.length) - 17'(header_bytes);
  assign fits = !bad_row_q && header_bytes >= 8'(TcpFixedBytes) && 16'(header_bytes) <= head_l4_q
      && !payload_raw[16] && payload_raw <= 17'(MaxPayload);

  // EVENT
  tuple_t tuple;
  commit_event_t event_d;
  commit_event_t event_q;

  always_comb begin
    tuple = '0;
    tuple.port = dgram_q.head.port;
    tuple.vlan_id = dgram_q.head.outer_vid;
    tuple.remote_addr = 128'(dgram_q.key.src);
    tuple.local_addr = 128'(dgram_q.key.dst);
    tuple.remote_port = {header_q[0], header_q[1]};
    tuple.local_port = {header_q[2], header_q[3]};
  end

  always_comb begin
    event_d = '0;
    event_d.hdr.port = dgram_q.head.port;
    event_d.hdr.cls = CLS_IPV4_FRAG;
    event_d.hdr.vlan_count = dgram_q.head.vlan_count;
    event_d.hdr.outer_vid = dgram_q.head.outer_vid;
    event_d.hdr.l3_offset = dgram_q.head.l3_offset;
    event_d.hdr.l4_offset = dgram_q.head.l4_offset;
    event_d.hdr.payload_offset = dgram_q.head.l4_offset + header_bytes;
    event_d.hdr.ip_len = 16'(dgram_q.head.l4_offset - 8'(dgram_q.head.l3_offset)) + dgram_q.length;
    event_d.hdr.payload_len = frame_len_t'(payload_raw);
    event_d.hdr.ip_proto = ProtoTcp;
    event_d.hdr.ip_id = dgram_q.key.id;
    event_d.hdr.tuple = tuple;
    event_d.hdr.tcp.seq = {header_q[4], header_q[5], header_q[6], header_q[7]};
    event_d.hdr.tcp.ack = {header_q[8], header_q[9], header_q[10], header_q[11]};
    event_d.hdr.tcp.word4 = {header_q[12], header_q[13], header_q[14], header_q[15]};
    event_d.hdr.tcp.data_offset = header_q[12][7:4];
    event_d.hdr.tcp.flags = {header_q[12][0], header_q[13]};
    event_d.hdr.tcp.window = {header_q[14], header_q[15]};
    event_d.hdr.tcp.urgent = {header_q[18], header_q[19]};
    event_d.hdr.tcp.mss_valid = opts.mss_valid;
    event_d.hdr.tcp.mss = opts.mss;
    event_d.hdr.tcp.wscale_valid = opts.wscale_valid;
    event_d.hdr.tcp.wscale = opts.wscale;
    event_d.hdr.tcp.sack_ok = opts.sack_ok;
    event_d.hdr.tcp.ts_valid = opts.ts_valid;
    event_d.hdr.tcp.ts_val = opts.ts_val;
    event_d.hdr.tcp.ts_ecr = opts.ts_ecr;
    event_d.hdr.tcp.sack_count = opts.sack_count;
    event_d.hdr.tcp.sack = opts.sack;
    event_d.hdr.tcp.option_error = opts.option_error;
    event_d.verdict.frame_len = frame_len_t'(16'(dgram_q.head.l4_offset) + head_l4_q + 16'(FcsBytes));
    event_d.verdict.fcs_ok = 1'b1;
    event_d.verdict.ip_csum_ok = 1'b1;
    event_d.verdict.l4_csum_ok = dgram_q.l4_csum_ok;
    event_d.verdict.len_ok = 1'b1;
    event_d.verdict.l4_sum = dgram_q.l4_sum;
    event_d.buffer.buffer = '{pool: dgram_q.head.pool, num: flt_frag_pkg::head_buffer(dgram_q)};
    event_d.buffer.length = frame_len_t'(payload_raw);
  end

  assign lookup_valid_o = state_q == ST_LOOKUP;
  assign lookup_o = '{tuple: event_q.hdr.tuple, tag: '0};

  // OUTPUT
  // Two datagrams may wait for the hand-off, so the next header read overlaps the current retag.
  localparam int unsigned HandDepth = 2;

  hand_t hand;
  logic  hand_room;

  assign in_ready_o = state_q == ST_IDLE;

  always_comb begin
    hand = '0;
    hand.dgram = dgram_q;
    hand.commit = commit_q;
    hand.commit_event = event_q;
    hand.head_offset = frame_len_t'(event_q.hdr.payload_offset);
    hand.head_length = frame_len_t'(head_l4_q - 16'(event_q.hdr.tcp.data_offset) * 16'd4);
  end

  flt_fifo #(
      .T    (hand_t),
      .DEPTH(HandDepth)
  ) u_hand (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (state_q == ST_OUT),
      .in_ready_o (hand_room),
      .in_data_i  (hand),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o),
      .count_o    ()
  );

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= ST_IDLE;
      commit_q    <= 1'b0;
      row_wait_q  <= 1'b0;
      opts_wait_q <= 1'b0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (in_valid_i) begin
            commit_q <= 1'b0;
            row_wait_q <= 1'b0;
            state_q    <= (in_i.key.proto == ProtoTcp && in_i.length >= 16'(TcpFixedBytes))
                ? ST_READ : ST_OUT;
          end
        end
        ST_READ: begin
          if (rd_req_valid_o && rd_req_ready_i) row_wait_q <= 1'b1;
          if (rd_rsp_valid_i) begin
            row_wait_q <= 1'b0;
            if ((row_next_q == '0 ? answer_last == '0 : row_next_q == row_last_q)
                || rd_rsp_i.uncorrectable) begin
              state_q <= ST_SHIFT;
            end
          end
        end
        ST_SHIFT: state_q <= ST_OPTS;
        ST_OPTS: begin
          opts_wait_q <= 1'b1;
          if (opts_valid) begin
            opts_wait_q <= 1'b0;
            state_q <= fits ? ST_LOOKUP : ST_OUT;
          end
        end
        ST_LOOKUP: if (lookup_ready_i) state_q <= ST_ANSWER;
        ST_ANSWER: begin
          if (lookup_resp_valid_i) begin
            commit_q <= lookup_resp_i.hit;
            state_q  <= ST_OUT;
          end
        end
        ST_OUT: if (hand_room) state_q <= ST_IDLE;
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == ST_IDLE && in_valid_i) begin
      dgram_q    <= in_i;
      row_next_q <= '0;
      row_last_q <= '0;
      bad_row_q  <= 1'b0;
    end
    if (state_q == ST_READ && rd_rsp_valid_i) begin
      rows_q[row_next_q] <= answer_row;
      row_next_q <= row_next_q + 1'b1;
      if (rd_rsp_i.uncorrectable) bad_row_q <= 1'b1;
      if (row_next_q == '0) begin
        row_last_q <= answer_last;
        head_l4_q  <= head_ip_len - 16'(dgram_q.head.l4_offset - 8'(dgram_q.head.l3_offset));
      end
    end
    if (state_q == ST_OPTS && opts_valid) event_q <= event_d;
    if (state_q == ST_ANSWER && lookup_resp_valid_i) event_q.conn <= lookup_resp_i.conn;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_row_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_rsp_valid_i |-> state_q == ST_READ && row_wait_q)
  else $error("flt_frag_tcp: row answer without a read");

  a_answer_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lookup_resp_valid_i |-> state_q == ST_ANSWER)
  else $error("flt_frag_tcp: lookup answer without a request");

  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ))
  else $error("flt_frag_tcp: datagram changed while waiting");
`endif

endmodule
