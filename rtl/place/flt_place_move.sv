// Ring-data mover: buffer rows to host bursts, realigned, with CRC-32C.
module flt_place_move
  import flt_pkg::*;
  import flt_place_move_pkg::*;
#(
    parameter cfg_t CFG = CFG_100G,
    parameter type burst_t = flt_pkg::place_burst_t,
    parameter type burst_rsp_t = flt_pkg::place_burst_rsp_t
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    // ingress writer progress
    input  logic          progress_valid_i,
    input  buf_progress_t progress_i,
    // bursts in issue order
    input  logic          burst_valid_i,
    output logic          burst_ready_o,
    input  burst_t        burst_i,
    // one response per burst, in issue order, no ready
    output logic          rsp_valid_o,
    output burst_rsp_t    rsp_o,
    // segment buffer reads; tag bit 7 stays zero
    output logic          rd_req_valid_o,
    input  logic          rd_req_ready_i,
    output buf_read_req_t rd_req_o,
    input  logic          rd_rsp_valid_i,
    output logic          rd_rsp_ready_o,
    input  buf_read_rsp_t rd_rsp_i,
    // AXI write client, one ID
    output logic          wr_req_valid_o,
    input  logic          wr_req_ready_i,
    output axi_wr_req_t   wr_req_o,
    output logic          wr_beat_valid_o,
    input  logic          wr_beat_ready_i,
    output axi_wr_beat_t  wr_beat_o,
    input  logic          wr_rsp_valid_i,
    input  axi_wr_rsp_t   wr_rsp_i
);

  localparam int unsigned NumPorts = CFG.num_ports;
  localparam int unsigned Outstanding = 2 ** PlaceEntryBits;
  localparam int unsigned OutstandingBits = PlaceEntryBits + 1;
  localparam int unsigned IssueDepth = 4;
  localparam int unsigned ReadDepth = 8;
  localparam int unsigned PackDepth = 16;
  localparam int unsigned RowDepth = 8;
  localparam int unsigned RowCountBits = $clog2(RowDepth + 1);

  typedef struct packed {
    buf_num_t   buffer;
    frame_len_t bytes;
    logic       last;
  } frame_state_t;

  typedef struct packed {
    logic [PlaceEntryBits-1:0] entry;
    logic                      digest;
  } issued_t;

  // INTAKE
  logic        intake_valid;
  logic        intake_ready;
  burst_t      intake;
  move_issue_t prepared_issue;
  move_read_t  prepared_read;
  move_pack_t  prepared_pack;
  logic        aw_queue_ready;
  logic        read_queue_ready;
  logic        pack_queue_ready;

  flt_skid #(
      .T(burst_t)
  ) u_intake (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (burst_valid_i),
      .in_ready_o (burst_ready_o),
      .in_data_i  (burst_i),
      .out_valid_o(intake_valid),
      .out_ready_i(intake_ready),
      .out_data_o (intake)
  );

  // verilator lint_off UNUSEDSIGNAL
  always_comb begin
    logic [4:0] lead;
    logic [9:0] host_span;  // host offset of the last byte, from the first beat
    logic [9:0] source_span;  // offset of the last byte, from the first row
    lead                        = intake.addr[4:0];
    host_span                   = 10'(lead) + 10'(intake.bytes) - 10'd1;
    source_span                 = 10'(intake.src_offset[5:0]) + 10'(intake.bytes) - 10'd1;

    prepared_issue.entry        = intake.entry;
    prepared_issue.port         = intake.port;
    prepared_issue.buffer       = intake.buffer;
    prepared_issue.wait_data    = intake.wait_data;
    prepared_issue.data_end     = DataEndBits'(intake.src_offset) + DataEndBits'(intake.bytes);
    prepared_issue.addr         = intake.addr;
    prepared_issue.len          = host_span[8:5];
    prepared_issue.digest       = intake.digest;
    prepared_issue.digest_chain = intake.digest_chain;
    prepared_issue.digest_state = intake.digest_state;
    prepared_issue.bytes        = intake.bytes;

    prepared_read.port          = intake.port;
    prepared_read.buffer        = intake.buffer;
    prepared_read.wait_data     = intake.wait_data;
    prepared_read.data_end      = prepared_issue.data_end;
    prepared_read.first_row     = BufRowBits'(intake.src_offset[FrameLenBits-1:6]);
    prepared_read.rows          = source_span[9:6];

    prepared_pack.rows          = source_span[9:6];
    prepared_pack.rotate        = intake.src_offset[5:0] - 6'(lead);
    prepared_pack.prime         = intake.src_offset[5:0] >= 6'(lead);
    prepared_pack.blocks        = CountBits'(host_span[8:6]);
    prepared_pack.lead          = lead;
    prepared_pack.tail          = host_span[5:0];
    prepared_pack.digest        = intake.digest;
  end
  // verilator lint_on UNUSEDSIGNAL

  assign intake_ready = aw_queue_ready && read_queue_ready && pack_queue_ready;

  // FRAME PROGRESS
  // The last pulse of each port names its current frame. A burst of any
  // other buffer, or of a frame that ended, waits for nothing.
  frame_state_t frame_q[MaxPorts];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned port = 0; port < MaxPorts; port++) begin
        frame_q[port] <= '{buffer: '0, bytes: '0, last: 1'b1};
      end
    end else if (progress_valid_i) begin
      frame_q[progress_i.port] <= '{
          buffer: progress_i.buffer,
          bytes: progress_i.bytes,
          last: progress_i.last
      };
    end
  end

  function automatic logic frame_passed(frame_state_t frame, logic wait_data, buf_num_t buffer,
                                        logic [DataEndBits-1:0] data_end);
    return !wait_data || frame.buffer != buffer || frame.last
        || DataEndBits'(frame.bytes) >= data_end;
  endfunction

  // ADDRESS ISSUE
  logic                              aw_valid;
  logic                              aw_take;
  move_issue_t                       aw_burst;
  logic                              aw_hold_q;
  logic        [OutstandingBits-1:0] outstanding_q;
  logic                              issued_ready;
  logic                              job_ready;
  logic                              rsp_fire;

  flt_fifo #(
      .T    (move_issue_t),
      .DEPTH(IssueDepth)
  ) u_aw_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (intake_valid && intake_ready),
      .in_ready_o (aw_queue_ready),
      .in_data_i  (prepared_issue),
      .out_valid_o(aw_valid),
      .out_ready_i(aw_take),
      .out_data_o (aw_burst),
      .count_o    ()
  );

  // The request stays up once raised, even if the port's frame state moves on.
  assign wr_req_valid_o = aw_valid && (aw_hold_q || (frame_passed(
      frame_q[aw_burst.port], aw_burst.wait_data, aw_burst.buffer, aw_burst.data_end
  ) && 32'(outstanding_q) < Outstanding));
  assign aw_take = wr_req_valid_o && wr_req_ready_i;

  always_comb begin
    wr_req_o      = '0;
    wr_req_o.addr = aw_burst.addr;
    wr_req_o.len  = aw_burst.len;
    wr_req_o.tag  = AxiTagBits'(aw_burst.entry);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_hold_q     <= 1'b0;
      outstanding_q <= '0;
    end else begin
      aw_hold_q     <= wr_req_valid_o && !wr_req_ready_i;
      outstanding_q <= outstanding_q + OutstandingBits'(aw_take) - OutstandingBits'(rsp_fire);
    end
  end

  // ROW READS
  // Reads run ahead of the address, one row as soon as the writer has put it
  // in the banks, so that only the last rows are left when the frame ends.
  logic                          read_valid;
  logic                          read_pop;
  move_read_t                    read_burst;
  logic       [   CountBits-1:0] read_index_q;
  logic       [  BufRowBits-1:0] read_row;
  logic                          read_hold_q;
  logic                          read_passed;
  logic                          read_take;
  logic       [RowCountBits-1:0] rows_out_q;  // read and not yet taken by the pack stage
  logic                          row_take;
  logic                          row_valid;
  logic                          row_in_ready;
  move_row_t                     row;

  flt_fifo #(
      .T    (move_read_t),
      .DEPTH(ReadDepth)
  ) u_read_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (intake_valid && intake_ready),
      .in_ready_o (read_queue_ready),
      .in_data_i  (prepared_read),
      .out_valid_o(read_valid),
      .out_ready_i(read_pop),
      .out_data_o (read_burst),
      .count_o    ()
  );

  always_comb begin
    frame_state_t frame;
    frame = frame_q[read_burst.port];
    read_row = read_burst.first_row + BufRowBits'(read_index_q);
    read_passed = frame_passed(frame, read_burst.wait_data, read_burst.buffer, read_burst.data_end)
        || frame.bytes[FrameLenBits-1:6] > (FrameLenBits - 6)'(read_row);
  end

  assign rd_req_valid_o = read_valid && (read_hold_q || (read_passed
                                         && 32'(rows_out_q) < RowDepth));
  assign read_take = rd_req_valid_o && rd_req_ready_i;
  assign read_pop = read_take && read_index_q == read_burst.rows;

  always_comb begin
    rd_req_o     = '0;
    rd_req_o.num = read_burst.buffer;
    rd_req_o.row = read_row;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_index_q <= '0;
      read_hold_q  <= 1'b0;
      rows_out_q   <= '0;
    end else begin
      read_hold_q <= rd_req_valid_o && !rd_req_ready_i;
      rows_out_q  <= rows_out_q + RowCountBits'(read_take) - RowCountBits'(row_take);
      if (read_pop) read_index_q <= '0;
      else if (read_take) read_index_q <= read_index_q + 1'b1;
    end
  end

  flt_fifo #(
      .T    (move_row_t),
      .DEPTH(RowDepth)
  ) u_rows (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rd_rsp_valid_i),
      .in_ready_o (row_in_ready),
      .in_data_i  ('{data: rd_rsp_i.data, error: rd_rsp_i.uncorrectable}),
      .out_valid_o(row_valid),
      .out_ready_i(row_take),
      .out_data_o (row),
      .count_o    ()
  );

  assign rd_rsp_ready_o = row_in_ready;

  // REALIGNMENT
  logic        pack_valid;
  logic        pack_done;
  move_pack_t  pack_burst;
  logic        row_ready;
  logic        block_valid;
  logic        block_take;
  move_block_t block;

  flt_fifo #(
      .T    (move_pack_t),
      .DEPTH(PackDepth)
  ) u_pack_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (intake_valid && intake_ready),
      .in_ready_o (pack_queue_ready),
      .in_data_i  (prepared_pack),
      .out_valid_o(pack_valid),
      .out_ready_i(pack_done),
      .out_data_o (pack_burst),
      .count_o    ()
  );

  flt_place_move_pack u_pack (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .burst_valid_i(pack_valid),
      .burst_ready_o(pack_done),
      .burst_i      (pack_burst),
      .row_valid_i  (row_valid),
      .row_ready_o  (row_ready),
      .row_i        (row),
      .block_valid_o(block_valid),
      .block_ready_i(block_take),
      .block_o      (block)
  );

  assign row_take = row_valid && row_ready;

  // WRITE DATA
  logic upper_q;  // second beat of the head block
  logic beat_take;
  logic block_end;
  logic burst_end;
  logic error_q;  // read error in the burst so far
  logic error_ready;

  assign block_end       = upper_q || !block.pair;
  assign wr_beat_valid_o = block_valid;
  assign wr_beat_o.data  = upper_q ? block.data[RowBits-1:BeatBits] : block.data[BeatBits-1:0];
  assign wr_beat_o.strb  = upper_q ? block.strb[RowBytes-1:BeatBytes] : block.strb[BeatBytes-1:0];
  assign beat_take       = wr_beat_valid_o && wr_beat_ready_i;
  assign block_take      = beat_take && block_end;
  assign burst_end       = block_take && block.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upper_q <= 1'b0;
      error_q <= 1'b0;
    end else begin
      if (beat_take) upper_q <= !block_end;
      if (burst_end) error_q <= 1'b0;
      else if (block_take) error_q <= error_q || block.error;
    end
  end

  // DIGEST
  logic           result_valid;
  logic    [31:0] result;
  logic           issued_valid;
  issued_t        issued;

  flt_place_move_digest #(
      .DEPTH(Outstanding)
  ) u_digest (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .job_valid_i(aw_take && aw_burst.digest),
      .job_ready_o(job_ready),
      .job_i(
      '{chain: aw_burst.digest_chain, state: aw_burst.digest_state, bytes: aw_burst.bytes}
      ),
      .beat_valid_i(beat_take && block.digest),
      .beat_first_i(block.first && !upper_q),
      .beat_last_i(block.last && block_end),
      .beat_data_i(wr_beat_o.data),
      .beat_bytes_i(block.last_bytes),
      .result_valid_o(result_valid),
      .result_ready_i(rsp_fire && issued.digest),
      .result_o(result)
  );

  // RESPONSES
  // Write responses, issued bursts and read errors each keep burst order, so
  // their heads always belong to the same burst. A response that finds the
  // queue empty is answered in its own cycle and is queued only if the other
  // heads are not there yet.
  logic        b_valid;
  logic        b_queued;
  logic        b_ready;
  logic        b_push;
  axi_wr_rsp_t b_rsp;
  axi_wr_rsp_t b_head;
  logic        error_valid;
  logic        read_error;

  assign b_valid = b_queued || wr_rsp_valid_i;
  assign b_rsp   = b_queued ? b_head : wr_rsp_i;
  assign b_push  = wr_rsp_valid_i && (b_queued || !rsp_fire);

  flt_fifo #(
      .T    (axi_wr_rsp_t),
      .DEPTH(Outstanding)
  ) u_b (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (b_push),
      .in_ready_o (b_ready),
      .in_data_i  (wr_rsp_i),
      .out_valid_o(b_queued),
      .out_ready_i(rsp_fire && b_queued),
      .out_data_o (b_head),
      .count_o    ()
  );

  flt_fifo #(
      .T    (issued_t),
      .DEPTH(Outstanding)
  ) u_issued (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_take),
      .in_ready_o (issued_ready),
      .in_data_i  ('{entry: aw_burst.entry, digest: aw_burst.digest}),
      .out_valid_o(issued_valid),
      .out_ready_i(rsp_fire),
      .out_data_o (issued),
      .count_o    ()
  );

  flt_fifo #(
      .T    (logic),
      .DEPTH(Outstanding)
  ) u_errors (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (burst_end),
      .in_ready_o (error_ready),
      .in_data_i  (error_q || block.error),
      .out_valid_o(error_valid),
      .out_ready_i(rsp_fire),
      .out_data_o (read_error),
      .count_o    ()
  );

  assign rsp_fire = b_valid && issued_valid && error_valid && (!issued.digest || result_valid);
  assign rsp_valid_o = rsp_fire;

  always_comb begin
    rsp_o              = '0;
    rsp_o.entry        = issued.entry;
    rsp_o.resp         = b_rsp.resp == RESP_EXOKAY ? RESP_OKAY : b_rsp.resp;
    rsp_o.read_error   = read_error;
    rsp_o.digest_state = issued.digest ? result : '0;
  end

  // verilator lint_off UNUSEDSIGNAL
  logic unused_fields;
  assign unused_fields = ^{intake.conn, rd_rsp_i.corrected, rd_rsp_i.tag};
  // verilator lint_on UNUSEDSIGNAL

  // ASSERTIONS
  a_burst_bytes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    burst_valid_i && burst_ready_o |-> burst_i.bytes != '0
                                     && 32'(burst_i.addr[4:0]) + 32'(burst_i.bytes) <= PlaceBurstBytes)
  else
    $error(
        "flt_place_move: burst of %0d bytes at host offset %0d does not fit 16 beats",
        burst_i.bytes,
        burst_i.addr[4:0]
    );

  a_burst_4k :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    burst_valid_i && burst_ready_o |-> 32'(burst_i.addr[11:0]) + 32'(burst_i.bytes) <= 4096)
  else $error("flt_place_move: burst crosses 4 KiB at %h", burst_i.addr);

  a_burst_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    burst_valid_i && burst_ready_o |-> 32'(burst_i.port) < NumPorts)
  else $error("flt_place_move: burst names port %0d", burst_i.port);

  a_burst_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    burst_valid_i && !burst_ready_o |=> burst_valid_i && $stable(
      burst_i
  ))
  else $error("flt_place_move: burst changed while waiting");

  a_request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable(
      wr_req_o
  ))
  else $error("flt_place_move: AW request dropped before it was taken");

  a_read_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ))
  else $error("flt_place_move: read request dropped before it was taken");

  a_beat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_beat_valid_o && !wr_beat_ready_i |=> wr_beat_valid_o && $stable(
      wr_beat_o
  ))
  else $error("flt_place_move: W beat changed before it was taken");

  a_row_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_rsp_valid_i |-> row_in_ready)
  else $error("flt_place_move: read response beyond the row credits");

  a_b_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_push |-> b_ready)
  else $error("flt_place_move: write response without an open burst");

  a_issue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_take |-> issued_ready && (!aw_burst.digest || job_ready))
  else $error("flt_place_move: burst issued with its queues full");

  a_error_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) burst_end |-> error_ready)
  else $error("flt_place_move: read error queue full");

  a_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(outstanding_q) <= Outstanding)
  else $error("flt_place_move: %0d bursts outstanding", outstanding_q);

  a_response_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_fire |-> b_rsp.tag == AxiTagBits'(issued.entry))
  else $error("flt_place_move: B response for entry %0d, expected %0d", b_rsp.tag, issued.entry);

  a_progress_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    progress_valid_i |-> 32'(progress_i.port) < NumPorts)
  else $error("flt_place_move: progress for port %0d", progress_i.port);

  a_read_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_req_valid_o |-> !rd_req_o.tag[7])
  else $error("flt_place_move: read tag bit 7 set");

endmodule
