// Command queue: fetches host commands in ring order and carries them out across the units.
module flt_ctrl_cmd
  import flt_pkg::*;
#(
    parameter cfg_t CFG = CFG_100G,
    parameter type ctx_cmd_t = flt_pkg::place_ctx_cmd_t,
    parameter type ctx_rsp_t = flt_pkg::place_ctx_rsp_t,
    parameter type send_ctx_t = flt_tso_pkg::tso_ctx_t
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 run_i,              // enabled and tables initialized
    // rings
    input  ring_cfg_t            cmd_ring_i,
    input  logic          [31:0] cmd_prod_i,
    output logic          [31:0] cmd_cons_o,
    input  ring_cfg_t            cc_ring_i,
    input  logic          [31:0] cc_cons_i,
    output logic          [31:0] cc_prod_o,
    output logic                 idle_o,             // STATUS.CMD_IDLE
    // AXI read client: command entries and connection blocks
    output logic                 rd_valid_o,
    input  logic                 rd_ready_i,
    output axi_rd_req_t          rd_o,
    input  logic                 rd_rsp_valid_i,
    input  axi_rd_rsp_t          rd_rsp_i,
    // AXI write client: command completions and retrieved blocks
    output logic                 wr_req_valid_o,
    input  logic                 wr_req_ready_i,
    output axi_wr_req_t          wr_req_o,
    output logic                 wr_beat_valid_o,
    input  logic                 wr_beat_ready_i,
    output axi_wr_beat_t         wr_beat_o,
    input  logic                 wr_rsp_valid_i,
    input  axi_wr_rsp_t          wr_rsp_i,
    // lookup table
    output logic                 lookup_valid_o,
    input  logic                 lookup_ready_i,
    output lookup_cmd_t          lookup_o,
    input  logic                 lookup_done_i,
    input  logic                 lookup_ok_i,
    input  logic                 lookup_full_i,      // insert refused for lack of room, with done
    // connection pipeline
    output logic                 conn_valid_o,
    input  logic                 conn_ready_i,
    output conn_cmd_t            conn_o,
    input  logic                 conn_rsp_valid_i,
    input  conn_cmd_rsp_t        conn_rsp_i,
    // placement context
    output logic                 ctx_valid_o,
    input  logic                 ctx_ready_i,
    output ctx_cmd_t             ctx_o,
    input  logic                 ctx_done_i,
    input  ctx_rsp_t             ctx_rsp_i,
    // header template
    output logic                 tpl_valid_o,
    input  logic                 tpl_ready_i,
    output conn_id_t             tpl_conn_o,
    output ack_template_t        tpl_o,
    // transmit segmentation context
    output logic                 send_valid_o,
    input  logic                 send_ready_i,
    output conn_id_t             send_conn_o,
    output send_ctx_t            send_o,
    input  logic                 send_done_i,        // segments decided before the write have left
    output logic                 send_wait_acks_o,   // the wait also covers pure ACKs already built
    input  logic                 sent_valid_i,       // a segment started, as the pipeline takes it
    input  flt_tso_pkg::tso_sent_t sent_i,
    output logic                 send_resume_o,
    output seq_t                 send_resume_seq_o,  // snd_nxt after the resume
    // releasing bit of the audit, and the island walks it covers
    output logic                 hold_valid_o,
    output logic                 hold_set_o,
    output conn_id_t             hold_id_o,
    input  logic                 release_idle_i,     // no island walk queued or running
    input  logic                 release_walked_i,   // a walk of the held connection ended
    // events
    output logic                 done_o,             // IRQ CMD_DONE
    output logic                 axi_error_o         // ERR_CAUSE CMD_AXI
);

  // RECORD LAYOUT
  localparam int unsigned EntryShift = 5;  // 32-byte command entries
  localparam int unsigned CompletionShift = 4;  // 16-byte completions
  localparam int unsigned BlockBeats = 6;  // bytes 0 to 191 hold every field a command reads
  localparam int unsigned TupleBeats = 2;  // bytes 0 to 63 hold the tuple
  localparam int unsigned WritebackBeats = 7;  // bytes 0 to 223, the first two with no strobes
  localparam int unsigned BeatIndexBits = 3;
  localparam int unsigned BeatCountBits = 4;

  localparam logic [7:0] OpInstall = 8'd1;
  localparam logic [7:0] OpModify = 8'd2;
  localparam logic [7:0] OpRetrieve = 8'd3;
  localparam logic [7:0] OpAbort = 8'd4;

  typedef enum logic [7:0] {
    STATUS_OK         = 8'd0,
    STATUS_BAD_CONN   = 8'd1,
    STATUS_TABLE_FULL = 8'd2,
    STATUS_DUPLICATE  = 8'd3,
    STATUS_AXI_ERROR  = 8'd4,
    STATUS_BAD_OPCODE = 8'd5,
    STATUS_BAD_BLOCK  = 8'd6
  } status_e;

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_FETCH,
    ST_FETCH_WAIT,
    ST_DECODE,
    ST_READ,
    ST_LOOKUP,
    ST_LOOKUP_WAIT,
    ST_HOLD,
    ST_CONN,
    ST_CONN_WAIT,
    ST_RELEASE,
    ST_TEMPLATE,
    ST_SEND,
    ST_SEND_WAIT,
    ST_CONTEXT,
    ST_CONTEXT_WAIT,
    ST_WRITEBACK,
    ST_ROOM,
    ST_COMPLETE,
    ST_STOPPED
  } state_e;

  state_e          state_q;

  // COMMAND ENTRY
  logic     [ 7:0] opcode_q;
  logic     [15:0] number_q;
  logic     [31:0] tag_q;
  logic     [63:0] block_addr_q;
  logic     [ 3:0] mask_q;  // RESUME, DIGEST, WINDOW and TX_RESUME
  logic     [31:0] cons_q;
  logic     [31:0] cc_prod_q;
  logic            rollback_q;  // install undone after the lookup refused it
  logic            stop_q;  // the queue stops once the completion is written
  status_e         status_q;
  gen_t            gen_q;
  conn_id_t        conn_id;

  assign conn_id = number_q[ConnBits-1:0];

  // RING ADDRESSES
  // Ring bases are aligned to the ring size, so the entry offset is ORed into the base.
  logic [31:0] cmd_index_mask;
  logic [31:0] cc_index_mask;
  logic [63:0] entry_addr;
  logic [63:0] completion_addr;
  logic        completion_phase;

  assign cmd_index_mask = ~(32'hFFFF_FFFF << cmd_ring_i.log2_entries);
  assign cc_index_mask = ~(32'hFFFF_FFFF << cc_ring_i.log2_entries);
  assign entry_addr = cmd_ring_i.base | (64'(cons_q & cmd_index_mask) << EntryShift);
  assign completion_addr = cc_ring_i.base | (64'(cc_prod_q & cc_index_mask) << CompletionShift);
  assign completion_phase = !cc_prod_q[cc_ring_i.log2_entries];

  // Entries in use, a cycle old. Only the host moves CC_CONS while a completion waits, so the old
  // value can only hold the queue a cycle longer. The host may consume a completion it sees in memory
  // before its write response advances CC_PROD, so the difference is signed.
  logic [31:0] cc_used_q;
  logic        cc_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cc_used_q <= '0;
    end else begin
      cc_used_q <= cc_prod_q - cc_cons_i;
    end
  end

  assign cc_full = $signed(cc_used_q) >= $signed(32'd1 << cc_ring_i.log2_entries);

  // BLOCK ADDRESSES
  // A block can straddle a 4 KiB page. The next page address is incremented in two halves over two
  // cycles, which settle long before a second burst is issued.
  logic [20:0] next_page_low_q;  // bits 31:12 and the carry out
  logic [31:0] next_page_high_q;
  logic [63:0] next_page;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_page_low_q  <= '0;
      next_page_high_q <= '0;
    end else begin
      next_page_low_q  <= {1'b0, block_addr_q[31:12]} + 21'd1;
      next_page_high_q <= block_addr_q[63:32] + 32'(next_page_low_q[20]);
    end
  end

  assign next_page = {next_page_high_q, next_page_low_q[19:0], 12'h000};

  // BURST SPLIT
  // At most eight beats from a 32-byte aligned address cross a page only in its last 256 bytes.
  logic [BeatCountBits-1:0] xfer_total;
  logic [BeatCountBits-1:0] xfer_first;
  logic [BeatCountBits-1:0] page_room;

  assign page_room = BeatCountBits'(4'd8 - {1'b0, block_addr_q[7:5]});
  assign xfer_first = (block_addr_q[11:8] == 4'hF && page_room < xfer_total) ? page_room : xfer_total;

  always_comb begin
    unique case (opcode_q)
      OpInstall, OpModify: xfer_total = BeatCountBits'(BlockBeats);
      OpRetrieve:
      xfer_total = (state_q == ST_WRITEBACK) ? BeatCountBits'(WritebackBeats) :
          BeatCountBits'(TupleBeats);
      default: xfer_total = BeatCountBits'(TupleBeats);
    endcase
  end

  // READ CLIENT
  // The second burst is only issued when the first one stopped at a page boundary.
  logic                                      read_second_q;  // first burst taken
  logic                                      read_two_q;  // second burst taken
  logic [BeatCountBits-1:0]                  read_beats_q;  // beats received
  logic                                      read_error_q;
  logic [   BlockBeats-1:0][AxiDataBits-1:0] block_q;
  logic                                      read_split;
  logic                                      read_done;
  logic [BeatCountBits-1:0]                  read_slot;

  assign read_split = xfer_first != xfer_total;
  assign read_done  = read_second_q && (!read_split || read_two_q) && read_beats_q == xfer_total;
  assign read_slot  = BeatCountBits'(rd_rsp_i.tag) + BeatCountBits'(rd_rsp_i.beat);

  always_comb begin
    rd_valid_o = 1'b0;
    rd_o = '0;
    if (state_q == ST_FETCH) begin
      rd_valid_o = 1'b1;
      rd_o.addr  = entry_addr;
    end else if (state_q == ST_READ) begin
      rd_valid_o = !read_second_q || (read_split && !read_two_q);
      if (!read_second_q) begin
        rd_o.addr = block_addr_q;
        rd_o.len  = xfer_first - 4'd1;
      end else begin
        rd_o.addr = next_page;
        rd_o.len  = xfer_total - xfer_first - 4'd1;
        rd_o.tag  = AxiTagBits'(xfer_first);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_second_q <= 1'b0;
      read_two_q    <= 1'b0;
      read_beats_q  <= '0;
      read_error_q  <= 1'b0;
    end else begin
      if (state_q == ST_READ) begin
        if (rd_valid_o && rd_ready_i) begin
          if (!read_second_q) read_second_q <= 1'b1;
          else read_two_q <= 1'b1;
        end
        if (rd_rsp_valid_i) begin
          read_beats_q <= read_beats_q + 1'b1;
          if (rd_rsp_i.resp == RESP_SLVERR || rd_rsp_i.resp == RESP_DECERR) read_error_q <= 1'b1;
        end
      end else begin
        read_second_q <= 1'b0;
        read_two_q    <= 1'b0;
        read_beats_q  <= '0;
        read_error_q  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == ST_READ && rd_rsp_valid_i && read_slot < BeatCountBits'(BlockBeats)) begin
      block_q[read_slot[BeatIndexBits-1:0]] <= rd_rsp_i.data;
    end
  end

  // BLOCK FIELDS
  // Addresses and MAC addresses are in network order, every other field is little-endian.
  logic [BlockBeats*AxiDataBits-1:0] block_bits;

  assign block_bits = block_q;

  function automatic logic [7:0] block_byte(logic [BlockBeats*AxiDataBits-1:0] bits,
                                            int unsigned offset);
    return bits[8*offset+:8];
  endfunction

  logic                  ipv6;
  logic          [  1:0] vlan_count;
  logic          [ 15:0] outer_tci;
  logic          [127:0] remote_addr;
  logic          [127:0] local_addr;
  tuple_t                tuple;
  ack_template_t         template_fields;
  conn_block_t           conn_fields;

  assign ipv6 = block_bits[8*37+0];
  assign vlan_count = block_bits[8*37+3+:2];
  assign outer_tci = block_bits[8*38+:16];

  always_comb begin
    for (int unsigned index = 0; index < 16; index++) begin
      remote_addr[127-8*index-:8] = block_byte(block_bits, index);
      local_addr[127-8*index-:8]  = block_byte(block_bits, 16 + index);
    end

    // IPv4 addresses sit in bytes 0 to 3 of the block and in bits 31:0 of the tuple
    if (!ipv6) begin
      remote_addr = {96'd0, remote_addr[127:96]};
      local_addr  = {96'd0, local_addr[127:96]};
    end
  end

  always_comb begin
    tuple             = '0;
    tuple.port        = block_bits[8*36+:2];
    tuple.vlan_id     = (vlan_count != 2'd0) ? outer_tci[11:0] : 12'd0;
    tuple.ipv6        = ipv6;
    tuple.remote_addr = remote_addr;
    tuple.local_addr  = local_addr;
    tuple.remote_port = block_bits[8*32+:16];
    tuple.local_port  = block_bits[8*34+:16];
  end

  always_comb begin
    template_fields      = '0;
    template_fields.gen  = (opcode_q == OpRetrieve) ? gen_q + 1'b1 : gen_q;
    template_fields.port = block_bits[8*36+:2];
    for (int unsigned index = 0; index < 6; index++) begin
      template_fields.peer_mac[47-8*index-:8]  = block_byte(block_bits, 40 + index);
      template_fields.local_mac[47-8*index-:8] = block_byte(block_bits, 46 + index);
    end
    template_fields.vlan_count    = vlan_count;
    template_fields.outer_tpid    = block_bits[8*52+:16];
    template_fields.outer_tci     = outer_tci;
    template_fields.inner_tpid    = block_bits[8*54+:16];
    template_fields.inner_tci     = block_bits[8*56+:16];
    template_fields.ipv6          = ipv6;
    template_fields.hop_limit     = block_bits[8*58+:8];
    template_fields.traffic_class = block_bits[8*59+:8];
    template_fields.flow_label    = block_bits[8*60+:20];
    template_fields.remote_addr   = remote_addr;
    template_fields.local_addr    = local_addr;
    template_fields.remote_port   = block_bits[8*32+:16];
    template_fields.local_port    = block_bits[8*34+:16];
    template_fields.ts_on         = block_bits[8*37+1];
    template_fields.sack_ok       = block_bits[8*37+2];
  end

  always_comb begin
    conn_fields               = '0;
    conn_fields.ts_on         = block_bits[8*37+1];
    conn_fields.sack_ok       = block_bits[8*37+2];
    conn_fields.irs           = block_bits[8*64+:32];
    conn_fields.iss           = block_bits[8*68+:32];
    conn_fields.rcv_nxt       = block_bits[8*72+:32];
    conn_fields.snd_una       = block_bits[8*76+:32];
    conn_fields.snd_nxt       = block_bits[8*80+:32];
    conn_fields.snd_wnd       = block_bits[8*84+:32];
    conn_fields.snd_wscale    = block_bits[8*88+:4];
    conn_fields.rcv_wscale    = block_bits[8*89+:4];
    conn_fields.mss           = block_bits[8*90+:16];
    conn_fields.ts_recent     = block_bits[8*92+:32];
    conn_fields.ts_offset     = block_bits[8*96+:32];
    conn_fields.cwnd          = block_bits[8*100+:32];
    conn_fields.ssthresh      = block_bits[8*104+:32];
    conn_fields.rcv_ring_log2 = block_bits[8*120+:5];
    conn_fields.send_tail     = block_bits[8*140+:32];
    conn_fields.rcv_credit    = block_bits[8*144+:32];
  end

  // UNIT REQUESTS
  logic block_used;

  assign block_used = opcode_q == OpInstall || opcode_q == OpModify;

  // FIELD LIMITS
  // Install, and modify with the window and MSS mask bit, are refused before any unit is touched
  // when the MSS or a ring size lies outside the specification's limits.
  localparam logic [15:0] MssMin = 16'd512;
  localparam logic [15:0] MssMax = 16'd8920;
  localparam logic [7:0] RingLog2Min = 8'd12;
  localparam logic [7:0] RingLog2Max = 8'd30;

  logic [15:0] mss_field;
  logic [ 7:0] rcv_ring_field;
  logic [ 7:0] send_ring_field;
  logic        fields_checked;
  logic        fields_legal;

  assign mss_field = block_bits[8*90+:16];
  assign rcv_ring_field = block_byte(block_bits, 120);
  assign send_ring_field = block_byte(block_bits, 136);
  assign fields_checked = opcode_q == OpInstall || (opcode_q == OpModify && mask_q[2]);
  assign fields_legal = mss_field >= MssMin && mss_field <= MssMax && rcv_ring_field >= RingLog2Min &&
      rcv_ring_field <= RingLog2Max && send_ring_field >= RingLog2Min && send_ring_field <= RingLog2Max;

  always_comb begin
    lookup_valid_o = state_q == ST_LOOKUP;
    lookup_o       = '0;
    lookup_o.op    = (opcode_q == OpInstall) ? LOOKUP_INSERT : LOOKUP_DELETE;
    lookup_o.tuple = tuple;
    lookup_o.conn  = '{gen: gen_q, id: conn_id};
  end

  always_comb begin
    conn_valid_o = state_q == ST_CONN;
    conn_o       = '0;
    unique case (opcode_q)
      OpInstall: conn_o.op = rollback_q ? CMD_ABORT : CMD_INSTALL;
      OpModify: conn_o.op = CMD_MODIFY;
      OpRetrieve: conn_o.op = CMD_RETRIEVE;
      default: conn_o.op = CMD_ABORT;
    endcase
    conn_o.id        = conn_id;
    conn_o.resume    = opcode_q == OpModify && mask_q[0];
    conn_o.tx_resume = opcode_q == OpModify && mask_q[3];
    if (block_used && !rollback_q) conn_o.block = conn_fields;
  end

  // A removed connection gets the smallest legal ring and MSS, so the context stays valid
  always_comb begin
    send_valid_o = state_q == ST_SEND;
    send_o       = '0;
    send_o.gen   = template_fields.gen;
    if (block_used && !rollback_q) begin
      send_o.ring_base = block_bits[8*128+:64];
      send_o.ring_log2 = block_bits[8*136+:5];
      send_o.iss       = conn_fields.iss;
      send_o.mss       = conn_fields.mss;
    end else begin
      send_o.ring_log2 = 5'd12;
      send_o.mss       = 16'd512;
    end
  end

  assign send_conn_o = conn_id;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_resume_o     <= 1'b0;
      send_resume_seq_o <= '0;
    end else begin
      send_resume_o <= state_q == ST_CONN_WAIT && conn_rsp_valid_i && conn_rsp_i.status == CMD_OK &&
          opcode_q == OpModify && mask_q[3];
      if (conn_rsp_valid_i) send_resume_seq_o <= conn_rsp_i.state.snd_nxt;
    end
  end

  assign tpl_valid_o = state_q == ST_TEMPLATE;
  assign tpl_conn_o  = conn_id;
  assign tpl_o       = template_fields;

  always_comb begin
    ctx_valid_o = state_q == ST_CONTEXT;
    ctx_o       = '0;
    unique case (opcode_q)
      OpInstall: ctx_o.op = rollback_q ? PCTX_REMOVE : PCTX_INSTALL;
      OpModify:  ctx_o.op = PCTX_DIGEST;
      default:   ctx_o.op = PCTX_REMOVE;
    endcase
    ctx_o.conn = '{gen: gen_q, id: conn_id};
    if (block_used && !rollback_q) begin
      ctx_o.ring_base       = block_bits[8*112+:64];
      ctx_o.ring_log2       = block_bits[8*120+:5];
      ctx_o.irs             = conn_fields.irs;
      ctx_o.rcv_nxt         = conn_fields.rcv_nxt;
      ctx_o.credit          = conn_fields.rcv_credit;
      ctx_o.snd_una         = conn_fields.snd_una;
      ctx_o.digest_valid    = block_bits[8*176+:2];
      ctx_o.digest_start[0] = block_bits[8*160+:32];
      ctx_o.digest_end[0]   = block_bits[8*164+:32];
      ctx_o.digest_start[1] = block_bits[8*168+:32];
      ctx_o.digest_end[1]   = block_bits[8*172+:32];
    end
  end

  // RELEASE
  // Retrieve and abort set the connection's releasing bit before the pipeline clears its islands,
  // and clear it once the walk of the islands has ended, or once the walk path has been quiet long
  // enough to show that there was none. The clear changes the audit's generation, and without the
  // bit the audit would return buffers that the walker still frees.
  localparam int unsigned QuietCycles = 4;  // covers the store's fence and queue latency

  logic                             releasing;
  logic [$clog2(QuietCycles+1)-1:0] quiet_q;
  logic                             released;
  logic                             walked_q;

  assign releasing = opcode_q == OpRetrieve || opcode_q == OpAbort;

  // An abort does not wait for pure ACKs, so that a MAC port held low cannot hold the
  // release of a connection whose out-of-order segments drew duplicate ACKs
  assign send_wait_acks_o = opcode_q == OpRetrieve;
  assign released = state_q == ST_RELEASE && (quiet_q == ($clog2(
      QuietCycles + 1
  ))'(QuietCycles) || walked_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walked_q <= 1'b0;
    end else begin
      walked_q <= state_q == ST_RELEASE && !released && (walked_q || release_walked_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= '0;
    end else if (state_q != ST_RELEASE || !release_idle_i) begin
      quiet_q <= '0;
    end else if (!released) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  assign hold_valid_o = state_q == ST_HOLD || released;
  assign hold_set_o   = state_q == ST_HOLD;
  assign hold_id_o    = conn_id_t'(number_q);

  // SEGMENTS SENT DURING A RETRIEVE
  // A segment that starts after the pipeline has taken the RETRIEVE is dropped there as stale, so its
  // end is kept here until the write-back, which is after segmentation has drained.
  logic sent_seen_q;
  seq_t sent_end_q;
  logic sent_match;
  logic sent_ahead;

  assign sent_match = sent_valid_i && sent_i.conn.id == conn_id && opcode_q == OpRetrieve &&
      state_q inside {ST_CONN_WAIT, ST_RELEASE, ST_TEMPLATE, ST_SEND, ST_SEND_WAIT};
  assign sent_ahead = !sent_seen_q || $signed(sent_i.seq_end - sent_end_q) > 0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_seen_q <= 1'b0;
      sent_end_q  <= '0;
    end else if (state_q == ST_CONN) begin
      sent_seen_q <= 1'b0;
    end else if (sent_match && sent_ahead) begin
      sent_seen_q <= 1'b1;
      sent_end_q  <= sent_i.seq_end;
    end
  end

  // RETRIEVED STATE
  // verilator lint_off UNUSEDSIGNAL
  conn_state_t retrieved_q;  // bytes_acked and the reserved bits are not reported
  // verilator lint_on UNUSEDSIGNAL
  logic        quarantined_q;
  seq_t        confirmed_q;
  seq_t        credit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= retrieved_q.rcv_limit - (32'd1 << retrieved_q.rcv_ring_log2);
    end
  end

  logic [WritebackBeats-1:0][AxiDataBits-1:0] writeback_data;
  logic [WritebackBeats-1:0][AxiStrbBits-1:0] writeback_strb;

  always_comb begin
    logic [WritebackBeats*AxiDataBits-1:0] data;
    logic [WritebackBeats*AxiStrbBits-1:0] strb;
    data = '0;
    strb = '0;

    // transmission control words, bytes 72 to 107. The host's irs and iss stay as installed.
    // rcv_nxt is the confirmed sequence, because flt_conn's rcv_nxt also counts committed segments
    // whose placement the remove cancelled.
    data[8*72+:32] = confirmed_q;
    data[8*76+:32] = retrieved_q.snd_una;
    data[8*80+:32] = sent_seen_q && $signed(sent_end_q - retrieved_q.snd_nxt) > 0 ? sent_end_q :
        retrieved_q.snd_nxt;
    data[8*84+:32] = retrieved_q.snd_wnd;
    data[8*88+:8] = 8'(retrieved_q.snd_wscale);
    data[8*89+:8] = 8'(retrieved_q.rcv_wscale);
    data[8*90+:16] = retrieved_q.mss;
    data[8*92+:32] = retrieved_q.ts_recent;
    data[8*96+:32] = retrieved_q.ts_offset;
    data[8*100+:32] = 32'(retrieved_q.cwnd);
    data[8*104+:32] = 32'(retrieved_q.ssthresh);
    strb[72+:36] = '1;

    // receive ring size, send tail and receive credit
    data[8*120+:8] = 8'(retrieved_q.rcv_ring_log2);
    strb[120] = 1'b1;
    data[8*140+:32] = retrieved_q.send_tail;
    data[8*144+:32] = credit_q;
    strb[140+:8] = '1;

    // state flags and confirmed sequence
    data[8*192+0] = retrieved_q.flags.fin_seen;
    data[8*192+1] = retrieved_q.flags.rst_seen;
    data[8*192+2] = retrieved_q.flags.paused;
    data[8*192+3] = quarantined_q;
    data[8*196+:32] = confirmed_q;
    strb[192+:8] = '1;

    writeback_data = data;
    writeback_strb = strb;
  end

  // WRITE CLIENT
  // One request at a time: either the retrieved block in one or two bursts, or one completion.
  logic                     write_second_q;  // first request taken
  logic                     write_two_q;  // second request taken
  logic [BeatCountBits-1:0] write_beats_q;  // beats taken
  logic [              1:0] write_rsps_q;  // responses received
  logic                     write_error_q;
  logic                     writing;
  logic                     write_block;
  logic [BeatCountBits-1:0] write_total;
  logic [BeatCountBits-1:0] write_first;
  logic [              1:0] write_bursts;
  logic                     write_done;
  logic [  AxiDataBits-1:0] completion_data;
  logic [            127:0] completion;

  assign writing      = state_q == ST_WRITEBACK || state_q == ST_COMPLETE;
  assign write_block  = state_q == ST_WRITEBACK;
  assign write_total  = write_block ? xfer_total : BeatCountBits'(1);
  assign write_first  = write_block ? xfer_first : BeatCountBits'(1);
  assign write_bursts = (write_first == write_total) ? 2'd1 : 2'd2;
  assign write_done   = write_rsps_q == write_bursts && write_beats_q == write_total;

  always_comb begin
    completion        = '0;
    completion[7:0]   = opcode_q;
    completion[15:8]  = status_q;
    completion[31:16] = number_q;
    completion[63:32] = tag_q;
    completion[71:64] = 8'(gen_q);
    completion[127]   = completion_phase;
  end

  assign completion_data = {completion, completion};

  always_comb begin
    wr_req_valid_o = writing && !(write_second_q && (write_bursts == 2'd1 || write_two_q));
    wr_req_o = '0;
    if (!write_block) begin
      wr_req_o.addr = completion_addr;
    end else if (!write_second_q) begin
      wr_req_o.addr = block_addr_q;
      wr_req_o.len  = write_first - 4'd1;
    end else begin
      wr_req_o.addr = next_page;
      wr_req_o.len  = write_total - write_first - 4'd1;
    end

    wr_beat_valid_o = writing && write_beats_q != write_total;
    wr_beat_o = '0;
    if (write_block) begin
      wr_beat_o.data = writeback_data[write_beats_q[BeatIndexBits-1:0]];
      wr_beat_o.strb = writeback_strb[write_beats_q[BeatIndexBits-1:0]];
    end else begin
      wr_beat_o.data = completion_data;
      wr_beat_o.strb = completion_addr[4] ? {16'hFFFF, 16'h0000} : {16'h0000, 16'hFFFF};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_second_q <= 1'b0;
      write_two_q    <= 1'b0;
      write_beats_q  <= '0;
      write_rsps_q   <= '0;
      write_error_q  <= 1'b0;
    end else if (writing && !write_done) begin
      if (wr_req_valid_o && wr_req_ready_i) begin
        if (!write_second_q) write_second_q <= 1'b1;
        else write_two_q <= 1'b1;
      end
      if (wr_beat_valid_o && wr_beat_ready_i) write_beats_q <= write_beats_q + 1'b1;
      if (wr_rsp_valid_i) begin
        write_rsps_q <= write_rsps_q + 1'b1;
        if (wr_rsp_i.resp == RESP_SLVERR || wr_rsp_i.resp == RESP_DECERR) write_error_q <= 1'b1;
      end
    end else begin
      write_second_q <= 1'b0;
      write_two_q    <= 1'b0;
      write_beats_q  <= '0;
      write_rsps_q   <= '0;
      write_error_q  <= 1'b0;
    end
  end

  // FETCH
  logic fetch_error;
  logic entry_pending;

  assign fetch_error   = rd_rsp_i.resp == RESP_SLVERR || rd_rsp_i.resp == RESP_DECERR;
  assign entry_pending = cmd_prod_i != cons_q;

  // SEQUENCER
  logic opcode_valid;
  logic number_valid;

  assign opcode_valid = opcode_q inside {OpInstall, OpModify, OpRetrieve, OpAbort};
  assign number_valid = 32'(number_q) < CFG.conn_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= ST_IDLE;
      opcode_q      <= '0;
      number_q      <= '0;
      tag_q         <= '0;
      block_addr_q  <= '0;
      mask_q        <= '0;
      cons_q        <= '0;
      cc_prod_q     <= '0;
      rollback_q    <= 1'b0;
      stop_q        <= 1'b0;
      status_q      <= STATUS_OK;
      gen_q         <= '0;
      retrieved_q   <= '0;
      quarantined_q <= 1'b0;
      confirmed_q   <= '0;
      done_o        <= 1'b0;
      axi_error_o   <= 1'b0;
    end else begin
      done_o      <= 1'b0;
      axi_error_o <= 1'b0;
      unique case (state_q)
        ST_IDLE: begin
          if (run_i && entry_pending) state_q <= ST_FETCH;
        end

        ST_FETCH: begin
          if (rd_ready_i) state_q <= ST_FETCH_WAIT;
        end

        ST_FETCH_WAIT: begin
          if (rd_rsp_valid_i) begin
            if (fetch_error) begin
              axi_error_o <= 1'b1;
              state_q     <= ST_STOPPED;
            end else begin
              opcode_q     <= rd_rsp_i.data[7:0];
              number_q     <= rd_rsp_i.data[31:16];
              tag_q        <= rd_rsp_i.data[63:32];
              block_addr_q <= {rd_rsp_i.data[127:70], 6'd0};
              mask_q       <= rd_rsp_i.data[131:128];
              cons_q       <= cons_q + 32'd1;
              rollback_q   <= 1'b0;
              stop_q       <= 1'b0;
              status_q     <= STATUS_OK;
              gen_q        <= '0;
              state_q      <= ST_DECODE;
            end
          end
        end

        ST_DECODE: begin
          if (!opcode_valid) begin
            status_q <= STATUS_BAD_OPCODE;
            state_q  <= ST_ROOM;
          end else if (!number_valid) begin
            status_q <= STATUS_BAD_CONN;
            state_q  <= ST_ROOM;
          end else begin
            state_q <= ST_READ;
          end
        end

        // The block is read whole before any unit is touched, so a read error changes nothing.
        ST_READ: begin
          if (read_done) begin
            if (read_error_q) begin
              axi_error_o <= 1'b1;
              stop_q      <= 1'b1;
              status_q    <= STATUS_AXI_ERROR;
              state_q     <= ST_ROOM;
            end else if (fields_checked && !fields_legal) begin
              status_q <= STATUS_BAD_BLOCK;
              state_q  <= ST_ROOM;
            end else if (block_used) begin
              state_q <= ST_CONN;
            end else begin
              state_q <= ST_LOOKUP;
            end
          end
        end

        ST_LOOKUP: begin
          if (lookup_ready_i) state_q <= ST_LOOKUP_WAIT;
        end

        // A delete that finds no entry is not an error: the connection may never have been entered.
        ST_LOOKUP_WAIT: begin
          if (lookup_done_i) begin
            if (opcode_q != OpInstall) begin
              state_q <= releasing ? ST_HOLD : ST_CONN;
            end else if (lookup_ok_i) begin
              state_q <= ST_ROOM;
            end else begin
              status_q   <= lookup_full_i ? STATUS_TABLE_FULL : STATUS_DUPLICATE;
              rollback_q <= 1'b1;
              state_q    <= ST_CONN;
            end
          end
        end

        ST_HOLD: begin
          state_q <= ST_CONN;
        end

        ST_CONN: begin
          if (conn_ready_i) state_q <= ST_CONN_WAIT;
        end

        ST_CONN_WAIT: begin
          if (conn_rsp_valid_i) begin
            gen_q         <= conn_rsp_i.gen;
            retrieved_q   <= conn_rsp_i.state;
            quarantined_q <= conn_rsp_i.quarantined;
            if (releasing) begin
              if (conn_rsp_i.status != CMD_OK) status_q <= STATUS_BAD_CONN;
              state_q <= ST_RELEASE;
            end else if (conn_rsp_i.status != CMD_OK && !rollback_q) begin
              status_q <= STATUS_BAD_CONN;
              state_q  <= ST_ROOM;
            end else if (opcode_q == OpModify) begin
              if (mask_q[2]) state_q <= ST_SEND;
              else state_q <= mask_q[1] ? ST_CONTEXT : ST_ROOM;
            end else begin
              state_q <= ST_TEMPLATE;
            end
          end
        end

        ST_RELEASE: begin
          if (released) state_q <= (status_q == STATUS_OK) ? ST_TEMPLATE : ST_ROOM;
        end

        // A retrieve keeps the generation, so the template takes the next one and drops late ACKs.
        ST_TEMPLATE: begin
          if (tpl_ready_i) state_q <= ST_SEND;
        end

        // The install's wake can only reach segmentation after this write, because a grant passes the
        // scheduler and the connection pipeline first.
        ST_SEND: begin
          if (send_ready_i) state_q <= ST_SEND_WAIT;
        end

        // Retrieve and abort complete only once nothing granted under the old generation can leave.
        ST_SEND_WAIT: begin
          if (send_done_i) begin
            if (opcode_q == OpModify) state_q <= mask_q[1] ? ST_CONTEXT : ST_ROOM;
            else state_q <= ST_CONTEXT;
          end
        end

        ST_CONTEXT: begin
          if (ctx_ready_i) state_q <= ST_CONTEXT_WAIT;
        end

        ST_CONTEXT_WAIT: begin
          if (ctx_done_i) begin
            confirmed_q <= ctx_rsp_i.confirmed;
            if (opcode_q == OpInstall && !rollback_q) state_q <= ST_LOOKUP;
            else if (opcode_q == OpRetrieve) state_q <= ST_WRITEBACK;
            else state_q <= ST_ROOM;
          end
        end

        ST_WRITEBACK: begin
          if (write_done) begin
            if (write_error_q) begin
              axi_error_o <= 1'b1;
              stop_q      <= 1'b1;
              status_q    <= STATUS_AXI_ERROR;
            end
            state_q <= ST_ROOM;
          end
        end

        ST_ROOM: begin
          if (!cc_full) state_q <= ST_COMPLETE;
        end

        ST_COMPLETE: begin
          if (write_done) begin
            if (write_error_q) begin
              axi_error_o <= 1'b1;
              state_q     <= ST_STOPPED;
            end else begin
              cc_prod_q <= cc_prod_q + 32'd1;
              done_o    <= 1'b1;
              state_q   <= stop_q ? ST_STOPPED : ST_IDLE;
            end
          end
        end

        ST_STOPPED: ;

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  assign cmd_cons_o = cons_q;
  assign cc_prod_o  = cc_prod_q;
  assign idle_o     = state_q == ST_IDLE || state_q == ST_STOPPED;

  // Response fields the queue has no use for, since it has one request open at a time
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;

  assign unused_inputs = ^{rd_rsp_i.last, wr_rsp_i.tag, conn_rsp_i.op, conn_rsp_i.id,
                           ctx_rsp_i.op, ctx_rsp_i.id, retrieved_q.spare, retrieved_q.last_ack,
                           retrieved_q.expected_word, retrieved_q.gen, retrieved_q.dupacks,
                           retrieved_q.recover, sent_i.seq, sent_i.retransmit};
  // verilator lint_on UNUSEDSIGNAL

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_o && !rd_ready_i |=> rd_valid_o && $stable(
      rd_o
  ));

  a_wr_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable(
      wr_req_o
  ));

  a_wr_beat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_beat_valid_o && !wr_beat_ready_i |=> wr_beat_valid_o && $stable(
      wr_beat_o
  ));

  a_lookup_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lookup_valid_o && !lookup_ready_i |=> lookup_valid_o && $stable(
      lookup_o
  ));

  a_conn_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      conn_valid_o && !conn_ready_i |=> conn_valid_o && $stable(
      conn_o
  ));

  a_ctx_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_valid_o && !ctx_ready_i |=> ctx_valid_o && $stable(
      ctx_o
  ));

  a_tpl_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tpl_valid_o && !tpl_ready_i |=> tpl_valid_o && $stable(
      tpl_o
  ) && $stable(
      tpl_conn_o
  ));

  a_one_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {
        rd_valid_o,
        wr_req_valid_o,
        lookup_valid_o,
        conn_valid_o,
        ctx_valid_o,
        tpl_valid_o,
        send_valid_o
      }
  ));

  a_no_stray_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_rsp_valid_i |-> state_q == ST_FETCH_WAIT || state_q == ST_READ);

  a_no_stray_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_rsp_valid_i |-> writing && !write_done);

  a_no_stray_lookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_done_i |-> state_q == ST_LOOKUP_WAIT);

  a_no_stray_conn :
  assert property (@(posedge clk_i) disable iff (!rst_ni) conn_rsp_valid_i |-> state_q == ST_CONN_WAIT);

  a_no_stray_ctx :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctx_done_i |-> state_q == ST_CONTEXT_WAIT);

  a_send_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      send_valid_o && !send_ready_i |=> send_valid_o && $stable(
      send_o
  ) && $stable(
      send_conn_o
  ));

  a_no_stray_send :
  assert property (@(posedge clk_i) disable iff (!rst_ni) send_done_i |-> state_q == ST_SEND_WAIT);

  a_refused_untouched :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      status_q == STATUS_BAD_BLOCK |-> !conn_valid_o && !lookup_valid_o && !ctx_valid_o &&
      !tpl_valid_o && !send_valid_o && gen_q == '0);

  a_hold_released :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == ST_HOLD |=> state_q == ST_CONN);

  a_release_only_retrieve_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_valid_o |-> releasing);

  a_completion_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == ST_COMPLETE |-> $signed(
      cc_prod_q - cc_cons_i
  ) < $signed(
      32'd1 << cc_ring_i.log2_entries
  ));

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        rd_valid_o,
        wr_req_valid_o,
        wr_beat_valid_o,
        lookup_valid_o,
        conn_valid_o,
        ctx_valid_o,
        tpl_valid_o,
        send_valid_o,
        send_resume_o,
        done_o,
        axi_error_o,
        idle_o
      }
  ));
`endif

endmodule
