// Types of the transmit segmentation unit.
package flt_tso_pkg;

  import flt_pkg::*;

  // SIZES
  localparam int unsigned SegSlots = 16;  // segments between read issue and emission
  localparam int unsigned SegSlotBits = $clog2(SegSlots);
  localparam int unsigned GrantSlots = 16;  // grants with a header in the table
  localparam int unsigned GrantSlotBits = $clog2(GrantSlots);
  localparam int unsigned BufBeatBits = 10;  // 32 KiB of 32-byte beats
  localparam int unsigned BufBeats = 1 << BufBeatBits;
  localparam int unsigned HdrBytes = 96;  // two tags, IPv6 and timestamps take 94
  localparam int unsigned GrantLenBits = 17;  // up to 65,536 bytes
  localparam int unsigned SegLenBits = 14;
  localparam int unsigned SegBeatBits = 9;  // beats of one segment minus one
  localparam int unsigned MinMss = 512;
  localparam int unsigned MaxMss = 8920;  // 9,014-byte frame with a 94-byte header
  localparam int unsigned BurstBytes = 512;

  // True when sequence number value is at or past mark (modulo 2^32)
  function automatic logic seq_reached(seq_t value, seq_t mark);
    return $signed(value - mark) >= 0;
  endfunction

  // Byte lanes of a beat from lane up, and up to lane
  function automatic logic [BeatBytes-1:0] lanes_from(logic [4:0] lane);
    return {BeatBytes{1'b1}} << lane;
  endfunction

  function automatic logic [BeatBytes-1:0] lanes_to(logic [4:0] lane);
    return {BeatBytes{1'b1}} >> (5'd31 - lane);
  endfunction

  // PORTS
  // Grant of one range of data. The per-segment header fields are derived
  // from it, and every segment of the grant carries its timestamps. The ACK
  // number and window are taken from placement when each segment is decided,
  // and those of the grant are kept only for a segment that placement does
  // not answer for.
  typedef struct packed {
    conn_ref_t               conn;
    seq_t                    seq;     // first byte to send
    logic [GrantLenBits-1:0] length;  // bytes, 1 to 65,536
    seq_t                    ack;
    logic [15:0]             window;  // scaled
    logic [31:0]             ts_val;
    logic [31:0]             ts_ecr;
    logic [15:0]             ip_id;   // IPv4 ID of the first segment, then one more per segment
  } tso_grant_t;

  // Send context of one connection, written at install. The ring base is
  // aligned to the ring size.
  typedef struct packed {
    gen_t                   gen;
    logic [AxiAddrBits-1:0] ring_base;
    logic [4:0]             ring_log2;  // 12 to 30
    seq_t                   iss;
    logic [15:0]            mss;        // 512 to 8,920
  } tso_ctx_t;

  // Read error report: the connection stopped at seq
  typedef struct packed {
    conn_ref_t conn;
    seq_t      seq;   // first byte not sent
    axi_resp_e resp;
  } tso_error_t;

  // ACK number and window of a segment, answered by placement three cycles
  // after the lookup. Placement's own types have the same layout and are
  // passed as type parameters at the top level.
  typedef struct packed {
    conn_ref_t   conn;
    logic        match;   // the generation is the installed one
    logic        known;   // the window is valid for this generation
    seq_t        ack;
    logic [15:0] window;  // scaled
    logic [3:0]  tag;
  } tso_ack_answer_t;

  // TSval of a frame whose first beat the egress took, with its two halves
  // summed for the checksum update of a frame it passes
  typedef struct packed {
    conn_ref_t   conn;
    logic [31:0] ts_val;
    logic [15:0] ts_sum;
  } tso_ts_sent_t;

  // Newest TSval sent on a connection, answered with the ACK number
  typedef struct packed {
    logic        known;
    logic [31:0] ts_val;
  } tso_ts_answer_t;

  // ACK number of a data segment that has left, with the tag of its answer
  typedef struct packed {
    conn_ref_t  conn;
    seq_t       ack;
    logic [3:0] tag;
  } tso_ack_sent_t;

  // READ TAG
  typedef struct packed {
    logic [AxiTagBits-SegSlotBits-BufBeatBits-1:0] spare;
    logic [SegSlotBits-1:0]                        slot;   // segment of the burst's last byte
    logic [BufBeatBits-1:0]                        beat;   // buffer beat of the burst's first beat
  } tso_tag_t;

  // SEGMENT TABLE
  // Positions are buffer beats and byte lanes. A beat can hold the end of
  // one segment and the start of the next. A segment that snd_una enters
  // before its bytes there are read keeps the beats and lanes it was cut
  // with, and sends from skip_beats and send_lane on.
  typedef struct packed {
    conn_ref_t                conn;
    logic [GrantSlotBits-1:0] grant;
    seq_t                     seq;
    logic [SegLenBits-1:0]    length;
    logic [15:0]              index;       // segment number within the grant
    logic                     first;       // first of the grant
    logic                     last;        // last of the grant, sent with PSH
    logic [BufBeatBits-1:0]   buf_start;
    logic [4:0]               start_lane;
    logic [SegBeatBits-1:0]   beats_m1;
    logic [4:0]               end_lane;
    logic [BufBeatBits-1:0]   buf_free;    // first beat still needed after this segment
    logic [SegBeatBits-1:0]   skip_beats;  // beats before the first byte sent
    logic [4:0]               send_lane;   // lane of the first byte sent
  } tso_seg_t;

  // Arrival state of one segment
  typedef struct packed {
    logic        ready;  // every beat landed and the payload sum folded
    logic        error;
    axi_resp_e   resp;
    logic [15:0] sum;    // payload sum by buffer lane, not yet swapped
  } tso_seg_status_t;

  // HEADER TABLE
  // The header of one grant in wire order (byte 0 in bits [7:0]) with IP
  // length, IP ID, sequence number, ACK number, window, PSH and both
  // checksums zero. The sums
  // are folded and not inverted.
  typedef struct packed {
    logic [HdrBytes*8-1:0] bytes;
    logic [6:0]            length;     // 54 to 94
    logic [4:0]            l3_offset;  // 14, 18 or 22
    logic                  ipv6;
    logic [5:0]            tcp_bytes;  // 20, or 32 with timestamps
    logic [15:0]           ip_sum;
    logic [15:0]           tcp_sum;    // pseudo-header without the TCP length, and the TCP header
    logic [15:0]           ip_id;
    port_t                 port;
    seq_t                  ack;        // of the grant, for segments placement does not answer for
    logic [15:0]           window;
    logic [31:0]           ts_val;     // of the grant, in the bytes and sums when tcp_bytes is 32
  } tso_hdr_t;

  // PASS-THROUGH TRANSMIT
  localparam int unsigned PassMinBytes = 14;
  localparam int unsigned PassMaxBytes = EgressMaxBytes;
  localparam int unsigned PassBufBeats = (31 + PassMaxBytes + 31) / 32 + 1;  // from any lane, plus one beat
  localparam int unsigned PassBeatBits = $clog2(PassBufBeats);

  // Ring entry as the host writes it, byte 0 in bits [7:0]
  typedef struct packed {
    logic [31:0]            reserved;
    logic [6:0]             flags_spare;
    logic                   insert_csum;  // byte 11 bit 0
    logic [7:0]             port;
    logic [15:0]            length;       // without FCS
    logic [AxiAddrBits-1:0] addr;
  } pass_entry_t;

  // Segment that started towards egress, reported to the connection pipeline
  typedef struct packed {
    flt_pkg::conn_ref_t conn;
    flt_pkg::seq_t      seq;         // first sequence number
    flt_pkg::seq_t      seq_end;     // sequence after its last byte, SYN and FIN counted
    logic               retransmit;  // from the retransmission path
  } tso_sent_t;

endpackage
