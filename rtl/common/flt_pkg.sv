// Build configuration and the types shared between units.
package flt_pkg;

  // CONFIGURATION
  typedef struct packed {
    int unsigned num_ports;        // MAC ports feeding the pipeline
    int unsigned port_bytes;       // stream width of one port
    int unsigned conn_count;       // connections, state and context depth
    int unsigned seg_rows;         // 64-byte rows in the segment buffer
    int unsigned buf_count;        // buffer descriptors
    int unsigned pool0_bufs;       // 256-byte buffers after reset
    int unsigned pool1_bufs;       // 2-KiB buffers after reset
    int unsigned pool2_bufs;       // 9-KiB buffers after reset
    int unsigned pool_reserve;     // buffers held back per pool for stealing
    int unsigned port_fifo_bytes;  // input FIFO per port
    int unsigned lookup_buckets;   // buckets per cuckoo way
    int unsigned lookup_slots;     // slots per bucket
    int unsigned lookup_stash;     // stash entries
    int unsigned lookup_cache;     // recent-connection cache entries
    int unsigned lookup_moves;     // move limit of one insert
    int unsigned frag_contexts;    // IPv4 reassembly contexts
    int unsigned frag_holes;       // hole-list entries per context
    int unsigned islands;          // out-of-order islands per connection
    int unsigned tx_buf_bytes;     // transmit buffer
    int unsigned max_reads;        // outstanding AXI reads
    int unsigned axi_id_bits;      // AXI ID width
  } cfg_t;

  localparam cfg_t CFG_100G = '{
    num_ports:       1,
    port_bytes:      32,
    conn_count:      4096,
    seg_rows:        16384,
    buf_count:       4096,
    pool0_bufs:      1024,
    pool1_bufs:      160,
    pool2_bufs:      49,
    pool_reserve:    16,
    port_fifo_bytes: 16384,
    lookup_buckets:  2048,
    lookup_slots:    2,
    lookup_stash:    4,
    lookup_cache:    16,
    lookup_moves:    32,
    frag_contexts:   64,
    frag_holes:      8,
    islands:         4,
    tx_buf_bytes:    32768,
    max_reads:       32,
    axi_id_bits:     6
  };

  localparam cfg_t CFG_4X25G = '{
    num_ports:       4,
    port_bytes:      8,
    conn_count:      4096,
    seg_rows:        16384,
    buf_count:       4096,
    pool0_bufs:      1024,
    pool1_bufs:      160,
    pool2_bufs:      49,
    pool_reserve:    16,
    port_fifo_bytes: 16384,
    lookup_buckets:  2048,
    lookup_slots:    2,
    lookup_stash:    4,
    lookup_cache:    16,
    lookup_moves:    32,
    frag_contexts:   64,
    frag_holes:      8,
    islands:         4,
    tx_buf_bytes:    32768,
    max_reads:       32,
    axi_id_bits:     6
  };

  // Buffer and state memories at 1/16 size, for layout
  localparam cfg_t CFG_100G_SMALL = '{
    num_ports:       1,
    port_bytes:      32,
    conn_count:      256,
    seg_rows:        1024,
    buf_count:       256,
    pool0_bufs:      64,
    pool1_bufs:      10,
    pool2_bufs:      3,
    pool_reserve:    2,
    port_fifo_bytes: 1024,
    lookup_buckets:  128,
    lookup_slots:    2,
    lookup_stash:    4,
    lookup_cache:    16,
    lookup_moves:    32,
    frag_contexts:   64,
    frag_holes:      8,
    islands:         4,
    tx_buf_bytes:    32768,
    max_reads:       32,
    axi_id_bits:     6
  };

  localparam cfg_t CFG_4X25G_SMALL = '{
    num_ports:       4,
    port_bytes:      8,
    conn_count:      256,
    seg_rows:        1024,
    buf_count:       256,
    pool0_bufs:      64,
    pool1_bufs:      10,
    pool2_bufs:      3,
    pool_reserve:    2,
    port_fifo_bytes: 1024,
    lookup_buckets:  128,
    lookup_slots:    2,
    lookup_stash:    4,
    lookup_cache:    16,
    lookup_moves:    32,
    frag_contexts:   64,
    frag_holes:      8,
    islands:         4,
    tx_buf_bytes:    32768,
    max_reads:       32,
    axi_id_bits:     6
  };

  // Build selector of the top level: 0 100G, 1 4 x 25G, 2 and 3 their 1/16 layout sizes
  function automatic cfg_t build_cfg(int unsigned build);
    unique case (build)
      1: return CFG_4X25G;
      2: return CFG_100G_SMALL;
      3: return CFG_4X25G_SMALL;
      default: return CFG_100G;
    endcase
  endfunction

  // FIXED WIDTHS
  // Types carry the full-size widths in every build. A reduced build uses
  // the low bits of an index and keeps the rest zero.
  localparam int unsigned BeatBytes = 32;
  localparam int unsigned BeatBits = BeatBytes * 8;
  localparam int unsigned RowBytes = 64;
  localparam int unsigned RowBits = RowBytes * 8;
  localparam int unsigned Banks = 4;
  localparam int unsigned MaxPorts = 4;
  localparam int unsigned ConnBits = 12;
  localparam int unsigned GenBits = 4;
  localparam int unsigned BufBits = 12;
  localparam int unsigned RowAddrBits = 14;
  localparam int unsigned FrameLenBits = 14;  // up to 16,383 bytes
  localparam int unsigned MaxFrameBytes = 9018;
  localparam int unsigned MinFrameBytes = 64;
  localparam int unsigned Pools = 3;
  localparam int unsigned AxiAddrBits = 64;
  localparam int unsigned AxiDataBits = 256;
  localparam int unsigned AxiLenBits = 8;
  localparam int unsigned ApbAddrBits = 16;

  localparam int unsigned PoolBytes[Pools] = '{256, 2048, 9216};
  localparam int unsigned PoolRows[Pools] = '{4, 32, 144};

  typedef logic [ConnBits-1:0] conn_id_t;
  typedef logic [GenBits-1:0] gen_t;
  typedef logic [BufBits-1:0] buf_num_t;
  typedef logic [1:0] port_t;
  typedef logic [1:0] pool_t;
  typedef logic [FrameLenBits-1:0] frame_len_t;
  typedef logic [31:0] seq_t;

  // ACK fields a are ahead of b: a later ACK number modulo 2^32, or the same one with a larger window.
  // Segmentation and the ACK generator order data segments and pure ACKs by this one rule.
  function automatic logic ack_fields_ahead(seq_t ack_a, logic [15:0] window_a, seq_t ack_b,
                                            logic [15:0] window_b);
    seq_t ahead;
    ahead = ack_a - ack_b;
    return ahead == '0 ? window_a > window_b : !ahead[31];
  endfunction

  // TSval a is later than b modulo 2^32 (RFC 7323 section 5.2)
  function automatic logic ts_later(logic [31:0] value, logic [31:0] mark);
    return $signed(value - mark) > 0;
  endfunction

  typedef struct packed {
    gen_t     gen;
    conn_id_t id;
  } conn_ref_t;

  // INGRESS STREAM
  // Byte 0 of the frame is data[7:0]. Every beat but the last is full.
  typedef struct packed {
    logic [BeatBits-1:0] data;
    logic [5:0]          bytes;  // valid bytes, 1 to 32
    logic                first;
    logic                last;
    logic                error;  // MAC reported a bad frame (last beat)
    port_t               port;
  } beat_t;

  // Beat towards the segment buffer writer. The pool is chosen on the
  // first beat from the L2 header length and the IP length.
  typedef struct packed {
    beat_t beat;
    pool_t pool;
  } wr_beat_t;

  // CONNECTION TUPLE
  // Remote is the peer, local is this engine. IPv4 addresses sit in
  // bits [31:0] with the upper bits zero.
  typedef struct packed {
    port_t         port;
    logic [11:0]   vlan_id;  // outer VLAN ID, zero when untagged
    logic          ipv6;
    logic [127:0]  remote_addr;
    logic [127:0]  local_addr;
    logic [15:0]   remote_port;
    logic [15:0]   local_port;
  } tuple_t;

  // FRAME CLASSES
  typedef enum logic [2:0] {
    CLS_TCP       = 3'd0,  // TCP over IPv4 or IPv6, not fragmented
    CLS_UDP       = 3'd1,  // UDP, not fragmented
    CLS_IPV4_FRAG = 3'd2,  // IPv4 fragment (MF set or offset nonzero)
    CLS_IP_OTHER  = 3'd3,  // other IP protocol, IPv6 fragment, bad IP header
    CLS_NON_IP    = 3'd4   // anything else
  } frame_class_e;

  // TCP flag bits in header order (bit 0 is FIN)
  localparam int unsigned TcpFin = 0;
  localparam int unsigned TcpSyn = 1;
  localparam int unsigned TcpRst = 2;
  localparam int unsigned TcpPsh = 3;
  localparam int unsigned TcpAck = 4;
  localparam int unsigned TcpUrg = 5;
  localparam int unsigned TcpEce = 6;
  localparam int unsigned TcpCwr = 7;

  typedef struct packed {
    logic [31:0] left;
    logic [31:0] right;
  } sack_block_t;

  // TCP header fields and options as received
  typedef struct packed {
    seq_t           seq;
    seq_t           ack;
    logic [31:0]    word4;         // data offset, flags, window as on the wire
    logic [3:0]     data_offset;
    logic [8:0]     flags;         // NS and the eight flag bits
    logic [15:0]    window;
    logic [15:0]    urgent;
    logic           mss_valid;
    logic [15:0]    mss;
    logic           wscale_valid;
    logic [3:0]     wscale;
    logic           sack_ok;
    logic           ts_valid;
    logic [31:0]    ts_val;
    logic [31:0]    ts_ecr;
    logic [2:0]     sack_count;    // 0 to 4
    sack_block_t [3:0] sack;       // block 0 first on the wire
    logic           option_error;  // malformed option list
  } tcp_info_t;

  // HEADER DESCRIPTOR
  // Emitted by the parser once the headers are parsed. Offsets count
  // bytes from the first byte of the destination MAC address.
  typedef struct packed {
    port_t          port;
    frame_class_e   cls;
    logic [1:0]     vlan_count;
    logic [11:0]    outer_vid;
    logic           ipv6;
    logic [4:0]     l3_offset;      // 14, 18 or 22
    logic [7:0]     l4_offset;
    logic [7:0]     payload_offset;
    logic [15:0]    ip_len;         // IPv4 total length, IPv6 40 plus payload length
    frame_len_t     payload_len;    // L4 payload bytes from the IP length
    logic [7:0]     ip_proto;       // last next-header value for IPv6
    logic [15:0]    ip_id;
    logic           more_frags;
    logic [12:0]    frag_offset;    // in 8-byte units
    tuple_t         tuple;
    tcp_info_t      tcp;
  } hdr_desc_t;

  // VERDICT
  // Emitted at the last beat of every frame, in frame order.
  typedef struct packed {
    frame_len_t  frame_len;   // bytes received including the FCS
    logic        fcs_ok;
    logic        ip_csum_ok;  // true when there is no IPv4 header
    logic        l4_csum_ok;  // TCP or UDP checksum with pseudo-header
    logic        len_ok;      // IP length fits the frame
    logic        truncated;   // frame ended inside the headers
    logic        mac_error;
    logic [15:0] l4_sum;      // folded one's-complement sum of the L4 bytes
  } verdict_t;

  // BUFFERS
  typedef enum logic [2:0] {
    OWN_FREE     = 3'd0,
    OWN_INFLIGHT = 3'd1,  // written by ingress, not yet decided
    OWN_CONN     = 3'd2,  // island buffer of a connection
    OWN_FRAG     = 3'd3,  // reassembly context
    OWN_HOST     = 3'd4   // queued for an exception or pass-through write
  } owner_kind_e;

  typedef struct packed {
    owner_kind_e kind;
    conn_id_t    id;      // connection or context number
    gen_t        gen;     // generation, or the free epoch for a free buffer
  } owner_t;

  typedef struct packed {
    logic     valid;
    buf_num_t num;
  } buf_link_t;

  typedef struct packed {
    buf_link_t  next;
    buf_link_t  prev;
    frame_len_t offset;   // first byte of interest
    frame_len_t length;
    owner_t     owner;
  } buf_desc_t;

  typedef struct packed {
    pool_t    pool;
    buf_num_t num;
  } buf_ref_t;

  // Per-frame result of the ingress writer, in frame order
  typedef struct packed {
    logic       dropped;      // no buffer, or the frame overran it
    logic       provisional;  // taken from the pool reserve
    buf_ref_t   buffer;
    frame_len_t length;
  } alloc_result_t;

  // CONNECTION EVENTS
  typedef enum logic [2:0] {
    EV_COMMIT     = 3'd0,
    EV_PLACE_FAIL = 3'd1,
    EV_COMMAND    = 3'd2,
    EV_TX_GRANT   = 3'd3,
    EV_TIMER      = 3'd4,
    EV_CREDIT     = 3'd5,
    EV_READ_FAIL  = 3'd6,  // buffer read error after commit
    EV_SEND_TAIL  = 3'd7   // doorbell, the new send tail in seq
  } event_kind_e;

  typedef struct packed {
    conn_ref_t     conn;
    hdr_desc_t     hdr;
    verdict_t      verdict;
    alloc_result_t buffer;
  } commit_event_t;

  // Frame for the pass-through receive ring, with its check status
  typedef struct packed {
    port_t        port;
    frame_class_e cls;
    buf_ref_t     buffer;
    frame_len_t   length;
    logic         ip_csum_ok;
    logic         l4_csum_ok;
  } pass_frame_t;

  // PLACEMENT
  typedef enum logic [1:0] {
    JOB_RING   = 2'd0,
    JOB_EXCEPT = 2'd1,
    JOB_PASS   = 2'd2
  } job_queue_e;

  typedef struct packed {
    job_queue_e destination;
    conn_ref_t  conn;
    buf_num_t   head;        // first buffer of the chain
    logic [7:0] offset;      // first payload byte in the first buffer
    seq_t       seq;         // stream position of the first byte
    frame_len_t length;      // payload bytes of a single-buffer job
    logic       chain;       // island drain, walk the descriptor links
    seq_t       end_seq;     // stream position after the last byte
    logic       datagram;    // reassembled datagram, its chain owned by OWN_INFLIGHT
  } place_job_t;

  localparam int unsigned AckSackBlocks = 3;

  typedef struct packed {
    conn_ref_t   conn;
    seq_t        ack;        // requested ACK number
    logic        immediate;
    logic [15:0] window;     // scaled window to advertise, recomputed by placement at release
    seq_t        rcv_limit;  // receive credit plus ring bytes
    logic [3:0]  wscale;     // receive window scale
    logic        ts_valid;
    logic [31:0] ts_val;
    logic [31:0] ts_ecr;
    seq_t        seq;        // snd_nxt
    logic [1:0]  sack_count;  // 0 to 3
    sack_block_t [AckSackBlocks-1:0] sack;  // block 0 first on the wire
  } ack_req_t;

  // HOST RINGS
  // Base and log2 of the entry count, as configured
  typedef struct packed {
    logic [AxiAddrBits-1:0] base;
    logic [4:0]             log2_entries;
  } ring_cfg_t;

  // AXI
  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } axi_resp_e;

  // AXI CLIENT PORTS
  // Default request and response types of flt_axi. A burst is INCR with
  // 32-byte beats, and len is the beat count minus one.
  localparam int unsigned AxiStrbBits = AxiDataBits / 8;
  localparam int unsigned AxiMaxBeats = 16;
  localparam int unsigned AxiTagBits = 16;

  typedef logic [AxiTagBits-1:0] axi_tag_t;

  typedef struct packed {
    logic [AxiAddrBits-1:0] addr;
    logic [3:0]             len;
    axi_tag_t               tag;
  } axi_wr_req_t;

  typedef struct packed {
    logic [AxiDataBits-1:0] data;
    logic [AxiStrbBits-1:0] strb;
  } axi_wr_beat_t;

  typedef struct packed {
    axi_tag_t  tag;
    axi_resp_e resp;
  } axi_wr_rsp_t;

  typedef struct packed {
    logic [AxiAddrBits-1:0] addr;
    logic [3:0]             len;
    axi_tag_t               tag;
  } axi_rd_req_t;

  typedef struct packed {
    axi_tag_t               tag;
    logic [3:0]             beat;  // beat index within the burst
    logic                   last;
    axi_resp_e              resp;
    logic [AxiDataBits-1:0] data;
  } axi_rd_rsp_t;

  // PLACEMENT PORTS
  // Header-phase event of an offloaded TCP frame, for speculative placement.
  // The buffer is the one the ingress writer opened for the frame.
  typedef struct packed {
    conn_ref_t  conn;
    port_t      port;
    buf_ref_t   buffer;
    seq_t       seq;
    logic [7:0] payload_offset;  // first payload byte in the frame
    frame_len_t payload_len;
    logic       plain;           // ACK set, no SYN, RST, FIN or URG
  } place_spec_t;

  // Ingress writer progress: the port's current frame is readable up to bytes
  typedef struct packed {
    port_t      port;
    buf_num_t   buffer;
    frame_len_t bytes;  // bytes of the frame now in the banks
    logic       last;   // frame ended, whole or cut short
  } buf_progress_t;

  // One ring-data write burst, from placement control to the data mover
  localparam int unsigned PlaceEntryBits = 5;  // outstanding bursts, 32
  localparam int unsigned PlaceBurstBytes = 512;

  typedef struct packed {
    logic [PlaceEntryBits-1:0] entry;         // outstanding-table entry
    conn_ref_t                 conn;
    port_t                     port;          // ingress port, for the progress wait
    buf_num_t                  buffer;
    frame_len_t                src_offset;    // first byte in the buffer
    logic [AxiAddrBits-1:0]    addr;          // host address of the first byte
    logic [9:0]                bytes;         // 1 to 512, no 4 KiB or ring-end crossing
    logic                      wait_data;     // frame may still be arriving
    logic                      digest;        // fold the bytes into CRC-32C
    logic                      digest_chain;  // start from the last digest burst's end state
    logic [31:0]               digest_state;  // start state when not chained
  } place_burst_t;

  typedef struct packed {
    logic [PlaceEntryBits-1:0] entry;
    axi_resp_e                 resp;
    logic                      read_error;    // uncorrectable row, its beats not written
    logic [31:0]               digest_state;  // CRC-32C state after the burst
  } place_burst_rsp_t;

  // Receive completion record, as flt_place asks for it
  typedef struct packed {
    conn_ref_t  conn;
    logic [4:0] flags;        // [0] ERROR, [1] DIGEST0, [2] DIGEST1, [3] DIGEST_LATE, [4] TX_ERROR
    seq_t       confirmed;
    seq_t       snd_una;
    logic [31:0] digest0;
    seq_t       digest0_end;
    logic [31:0] digest1;
    seq_t       digest1_end;
  } rx_cmpl_t;

  // Placement context commands from the command queue
  typedef enum logic [1:0] {
    PCTX_INSTALL = 2'd0,
    PCTX_REMOVE  = 2'd1,  // retrieve or abort: drop jobs, wait for old writes
    PCTX_DIGEST  = 2'd2   // replace the digest ranges
  } place_ctx_op_e;

  typedef struct packed {
    place_ctx_op_e          op;
    conn_ref_t              conn;          // generation after the command
    logic [AxiAddrBits-1:0] ring_base;
    logic [4:0]             ring_log2;     // log2 ring bytes, 12 to 30
    seq_t                   irs;
    seq_t                   rcv_nxt;
    seq_t                   credit;        // host has consumed the ring up to here
    seq_t                   snd_una;
    logic [1:0]             digest_valid;
    seq_t [1:0]             digest_start;
    seq_t [1:0]             digest_end;
  } place_ctx_cmd_t;

  typedef struct packed {
    place_ctx_op_e op;
    conn_id_t      id;
    seq_t          confirmed;  // confirmed receive sequence after the command
  } place_ctx_rsp_t;

  // Doorbell write of one connection (SEND_TAIL or RX_CREDIT)
  typedef struct packed {
    conn_id_t id;
    seq_t     value;
  } doorbell_t;

  // EGRESS PORTS
  // Largest frame the egress accepts, without FCS, and its beats with FCS. It is the longest frame
  // the receive side passes whole, so the host can send back any pass-through frame it received.
  localparam int unsigned EgressMaxBytes = PoolBytes[Pools-1] - 4;
  localparam int unsigned EgressMaxBeats = (PoolBytes[Pools-1] + BeatBytes - 1) / BeatBytes;
  localparam int unsigned EgressClasses = 4;

  typedef enum logic [1:0] {
    EG_ACK  = 2'd0,
    EG_RTX  = 2'd1,
    EG_NEW  = 2'd2,
    EG_PASS = 2'd3
  } egress_class_e;

  // ACK GENERATOR PORTS
  // Header template of one connection, as installed. Byte 0 on the wire is
  // the top byte of each field. IPv4 addresses sit in bits [31:0].
  typedef struct packed {
    gen_t          gen;
    port_t         port;
    logic [47:0]   peer_mac;
    logic [47:0]   local_mac;
    logic [1:0]    vlan_count;     // 0 to 2
    logic [15:0]   outer_tpid;
    logic [15:0]   outer_tci;
    logic [15:0]   inner_tpid;
    logic [15:0]   inner_tci;
    logic          ipv6;
    logic [7:0]    hop_limit;      // IPv4 TTL or IPv6 hop limit
    logic [7:0]    traffic_class;  // IPv4 TOS or IPv6 traffic class
    logic [19:0]   flow_label;
    logic [127:0]  remote_addr;
    logic [127:0]  local_addr;
    logic [15:0]   remote_port;
    logic [15:0]   local_port;
    logic          ts_on;
    logic          sack_ok;
  } ack_template_t;

  // BUFFER MANAGER PORTS
  // Default request and response types of flt_bufmgr
  localparam int unsigned BufRowBits = 8;  // row within a buffer, up to 143
  localparam int unsigned BufReadTagBits = 8;

  typedef struct packed {
    buf_num_t                  num;
    logic [BufRowBits-1:0]     row;
    logic [BufReadTagBits-1:0] tag;
  } buf_read_req_t;

  typedef struct packed {
    logic [RowBits-1:0]        data;
    logic                      corrected;
    logic                      uncorrectable;
    logic [BufReadTagBits-1:0] tag;
  } buf_read_rsp_t;

  typedef enum logic [1:0] {
    DESC_READ  = 2'd0,
    DESC_WRITE = 2'd1,  // replace the selected fields
    DESC_FREE  = 2'd2   // compare-and-free
  } buf_desc_op_e;

  typedef struct packed {
    logic next;
    logic prev;
    logic offset;
    logic length;
    logic owner;
  } buf_desc_fields_t;

  typedef struct packed {
    buf_desc_op_e     op;
    buf_num_t         num;
    buf_desc_fields_t fields;    // fields a write replaces
    buf_desc_t        data;      // new field values
    owner_t           expected;  // owner a free must find
  } buf_desc_req_t;

  typedef struct packed {
    buf_desc_op_e op;
    buf_num_t     num;
    buf_desc_t    data;           // descriptor before the operation
    logic         done;           // written, or freed
    logic         uncorrectable;  // descriptor unreadable, left unchanged
    logic         link_ok;        // next link readable, even when uncorrectable is set
  } buf_desc_rsp_t;

  typedef struct packed {
    buf_num_t head;
    owner_t   owner;
  } buf_walk_req_t;

  // GLOBAL COUNTERS
  // Index i is read at APB offset 0x100 + 4 * i.
  typedef enum int unsigned {
    CTR_RX_FRAMES         = 0,
    CTR_RX_DROP_FIFO      = 1,
    CTR_RX_DROP_OVERSIZE  = 2,
    CTR_RX_DROP_NOBUF     = 3,
    CTR_RX_DROP_OVERRUN   = 4,
    CTR_RX_BAD_FCS        = 5,
    CTR_RX_BAD_IP_CSUM    = 6,
    CTR_RX_BAD_L4_CSUM    = 7,
    CTR_RX_BAD_LENGTH     = 8,
    CTR_RX_MAC_ERROR      = 9,
    CTR_LOOKUP_MISS       = 10,
    CTR_PASS_DROP         = 11,
    CTR_EXC_DROP          = 12,
    CTR_STALE_GEN         = 13,
    CTR_QUAR_DROP         = 14,
    CTR_ECC_CORRECTED     = 15,
    CTR_ECC_UNCORRECTABLE = 16,
    CTR_DOUBLE_FREE       = 17,
    CTR_FRAG_DROP         = 18,
    CTR_FRAG_TIMEOUT      = 19,
    CTR_OOO_DROP          = 20,
    CTR_STEALS            = 21,
    CTR_AUDIT_RETURNED    = 22,
    CTR_TX_FRAMES         = 23,
    CTR_TX_ACKS           = 24,
    CTR_TX_RETRANSMITS    = 25,
    CTR_INSTALL_FAIL      = 26,
    CTR_CHALLENGE_SENT    = 27,
    CTR_CHALLENGE_DROP    = 28
  } counter_e;

  localparam int unsigned GlobalCounters = 29;
  localparam int unsigned CounterIncBits = 3;  // up to seven events a cycle

  // INTERRUPTS
  localparam int unsigned IrqSources = 6;  // CMD_DONE to ERROR
  localparam int unsigned ErrCauses = 8;   // STATE_ECC to CMD_AXI
  localparam int unsigned IrqError = 5;

  // CARRY-SAVE TREES
  // Each level turns every group of three rows into two and passes the rest through.
  function automatic int unsigned csa_rows_at(int unsigned inputs, int unsigned level);
    int unsigned rows;
    rows = inputs;
    for (int unsigned i = 0; i < level; i++) begin
      rows = 2 * (rows / 3) + rows % 3;
    end
    return rows;
  endfunction

  function automatic int unsigned csa_levels(int unsigned inputs);
    int unsigned levels;
    levels = 0;
    for (int unsigned rows = inputs; rows > 2; rows = 2 * (rows / 3) + rows % 3) begin
      levels++;
    end
    return levels;
  endfunction

  // SECDED
  localparam int unsigned EccDataBits = 64;
  localparam int unsigned EccCodeBits = 72;

  // Hsiao-style (72,64) code. The data bit columns are the 56 eight-bit
  // patterns of weight three, then the first 8 of weight five, in
  // ascending order. Check bit r has the column with only bit r set.
  typedef logic [EccCodeBits-EccDataBits-1:0] ecc_check_t;
  typedef ecc_check_t [EccDataBits-1:0] ecc_columns_t;
  typedef logic [EccCodeBits-EccDataBits-1:0][EccDataBits-1:0] ecc_rows_t;

  typedef struct packed {
    logic [EccDataBits-1:0] data;
    logic                   corrected;
    logic                   uncorrectable;
  } ecc_result_t;

  function automatic ecc_columns_t ecc_column_table();
    ecc_columns_t columns;
    int unsigned  found;
    found = 0;
    for (int unsigned weight = 3; weight <= 5; weight += 2) begin
      for (int unsigned pattern = 0; pattern < 256; pattern++) begin
        if ($countones(pattern) == weight && found < EccDataBits) begin
          columns[found] = pattern[7:0];
          found++;
        end
      end
    end
    return columns;
  endfunction

  function automatic ecc_rows_t ecc_row_table(ecc_columns_t columns);
    ecc_rows_t rows;
    for (int unsigned row = 0; row < EccCodeBits - EccDataBits; row++) begin
      for (int unsigned column = 0; column < EccDataBits; column++) begin
        rows[row][column] = columns[column][row];
      end
    end
    return rows;
  endfunction

  localparam ecc_columns_t EccColumns = ecc_column_table();
  localparam ecc_rows_t EccRows = ecc_row_table(EccColumns);

  function automatic ecc_check_t ecc_check(logic [EccDataBits-1:0] data);
    ecc_check_t check;
    for (int unsigned row = 0; row < EccCodeBits - EccDataBits; row++) begin
      check[row] = ^(data & EccRows[row]);
    end
    return check;
  endfunction

  function automatic logic [EccCodeBits-1:0] ecc_encode(logic [EccDataBits-1:0] data);
    return {ecc_check(data), data};
  endfunction

  function automatic ecc_check_t ecc_syndrome(logic [EccCodeBits-1:0] code);
    return code[EccCodeBits-1:EccDataBits] ^ ecc_check(code[EccDataBits-1:0]);
  endfunction

  // A zero syndrome is clean, a data column or a single check bit is one
  // error, and anything else (every even weight) is uncorrectable.
  function automatic ecc_result_t ecc_decode(logic [EccCodeBits-1:0] code);
    ecc_result_t result;
    ecc_check_t  syndrome;
    logic        data_hit;
    syndrome = ecc_syndrome(code);
    data_hit = 1'b0;
    result.data = code[EccDataBits-1:0];
    for (int unsigned column = 0; column < EccDataBits; column++) begin
      if (syndrome == EccColumns[column]) begin
        result.data[column] = ~result.data[column];
        data_hit = 1'b1;
      end
    end
    result.corrected = data_hit || $countones(syndrome) == 1;
    result.uncorrectable = syndrome != '0 && !result.corrected;
    return result;
  endfunction

  // LOOKUP PORTS
  typedef logic [7:0] lookup_tag_t;

  typedef struct packed {
    tuple_t      tuple;
    lookup_tag_t tag;
  } lookup_req_t;

  typedef struct packed {
    logic        hit;
    conn_ref_t   conn;
    lookup_tag_t tag;
  } lookup_resp_t;

  typedef enum logic {
    LOOKUP_INSERT = 1'b0,
    LOOKUP_DELETE = 1'b1
  } lookup_op_e;

  typedef struct packed {
    lookup_op_e op;
    tuple_t     tuple;
    conn_ref_t  conn;  // not used by a delete
  } lookup_cmd_t;

  // CONNECTION PIPELINE PORTS
  // Connection state, eight SECDED lanes with lane 0 in bits [63:0]
  typedef struct packed {
    logic       installed;
    logic       ts_on;
    logic       sack_ok;
    logic       ack_owed;   // one full-sized segment not yet acknowledged
    logic       fin_seen;
    logic       rst_seen;
    logic       paused;     // placement error, waiting for a resume
    logic       in_recovery;
    logic       tx_paused;   // send-ring read error, waiting for a transmit resume
    logic       dack_armed;  // delayed-ACK timer armed and not yet fired
    logic       probe_new;   // the last zero-window probe sent a new byte
    logic       spare;
  } conn_flags_t;

  localparam int unsigned CwndBits = 24;  // cwnd and ssthresh, 16 MiB

  typedef struct packed {
    logic                spare;          // bit 511 stays zero for the exception record's phase bit
    logic [4:0]          rcv_ring_log2;
    logic [3:0]          rcv_wscale;
    logic [3:0]          snd_wscale;
    seq_t                send_tail;
    seq_t                rcv_limit;      // receive credit plus ring bytes
    seq_t                last_ack;       // ACK number of the last immediate request
    logic [1:0]          dupacks;
    seq_t                recover;        // snd_max when recovery began
    logic [CwndBits-1:0] cwnd;
    logic [CwndBits-1:0] ssthresh;
    logic [7:0]          reserved;       // written as zero
    seq_t                snd_max;        // after the highest byte sent
    logic [CwndBits-1:0] bytes_acked;    // RFC 5681 section 3.1 byte count
    logic [31:0]         ts_recent;
    logic [31:0]         ts_offset;
    logic [31:0]         expected_word;  // [31:16] SND.WL1 bits 15:0, [15:0] largest window field
    logic [31:0]         snd_wnd;        // peer window in bytes, scaled
    seq_t                snd_nxt;
    seq_t                snd_una;
    conn_flags_t         flags;
    gen_t                gen;
    logic [15:0]         mss;
    seq_t                rcv_nxt;
  } conn_state_t;

  localparam int unsigned ConnStateLanes = 8;

  // Other events: placement and read failures carry the rollback point in
  // seq, credits carry the new receive credit and doorbells the send tail.
  typedef struct packed {
    event_kind_e kind;
    conn_ref_t   conn;
    seq_t        seq;
  } conn_other_t;

  // Send-ring read error of flt_tso, the connection stopped before seq
  typedef struct packed {
    conn_ref_t conn;
    seq_t      seq;
  } conn_tx_error_t;

  typedef enum logic [3:0] {
    DEC_COMPLETE   = 4'd0,  // in-order data accepted
    DEC_ACK        = 4'd1,  // pure ACK accepted
    DEC_REJECT     = 4'd2,  // failed check or no buffer
    DEC_PAWS       = 4'd3,  // old timestamp, or none on a timestamp connection
    DEC_EXCEPTION  = 4'd4,  // posted to the exception queue
    DEC_EXC_DROP   = 4'd5,  // no exception credit
    DEC_STALE      = 4'd6,
    DEC_QUARANTINE = 4'd7,
    DEC_STOPPED    = 4'd8,  // after FIN or RST, or paused
    DEC_ROLLBACK   = 4'd9,
    DEC_CREDIT     = 4'd10,
    DEC_ISLAND     = 4'd11, // above rcv_nxt, given to the out-of-order store
    DEC_OLD        = 4'd12, // every byte below rcv_nxt
    DEC_UNACCEPT   = 4'd13, // outside the receive window otherwise
    DEC_CHALLENGE  = 4'd14, // dropped, challenge ACK unless the limit is reached
    DEC_DROP       = 4'd15  // RST outside the window
  } conn_outcome_e;

  typedef struct packed {
    event_kind_e   kind;
    conn_ref_t     conn;
    conn_outcome_e outcome;
    seq_t          seq;
    seq_t          end_seq;
    seq_t          rcv_nxt;         // after the event
    seq_t          snd_una;         // after the event
    frame_len_t    payload_offset;  // past any bytes trimmed below rcv_nxt
    frame_len_t    payload_len;
    alloc_result_t buffer;
  } conn_decision_t;

  typedef struct packed {
    buf_ref_t buffer;
    logic     keep;    // placed or posted, otherwise free it
  } conn_buf_t;

  typedef enum logic [2:0] {
    EXC_RST          = 3'd1,
    EXC_FIN          = 3'd2,
    EXC_SYN          = 3'd3,
    EXC_URG          = 3'd4,
    EXC_UNCLASSIFIED = 3'd5,
    EXC_QUARANTINE   = 3'd6
  } exc_reason_e;

  typedef struct packed {
    exc_reason_e reason;
    conn_ref_t   conn;
    port_t       port;
    logic        has_frame;
    buf_ref_t    buffer;
    frame_len_t  frame_len;   // as received, FCS included
    logic        ip_csum_ok;
    logic        l4_csum_ok;
    logic        len_ok;
    conn_state_t state;       // as the event found it
  } conn_exception_t;

  // Connection block fields the pipeline keeps
  typedef struct packed {
    logic        ts_on;
    logic        sack_ok;
    seq_t        irs;
    seq_t        iss;
    seq_t        rcv_nxt;
    seq_t        snd_una;
    seq_t        snd_nxt;
    logic [31:0] snd_wnd;
    logic [3:0]  snd_wscale;
    logic [3:0]  rcv_wscale;
    logic [15:0] mss;
    logic [31:0] ts_recent;
    logic [31:0] ts_offset;
    logic [31:0] cwnd;
    logic [31:0] ssthresh;
    logic [4:0]  rcv_ring_log2;
    seq_t        send_tail;
    seq_t        rcv_credit;
  } conn_block_t;

  typedef enum logic [2:0] {
    CMD_INSTALL  = 3'd1,
    CMD_MODIFY   = 3'd2,
    CMD_RETRIEVE = 3'd3,
    CMD_ABORT    = 3'd4
  } conn_cmd_op_e;

  typedef enum logic [2:0] {
    CMD_OK       = 3'd0,
    CMD_BAD_CONN = 3'd1
  } conn_cmd_status_e;

  typedef struct packed {
    conn_cmd_op_e op;
    conn_id_t     id;
    logic         resume;     // modify mask bit 0
    logic         tx_resume;  // modify mask bit 3
    conn_block_t  block;
  } conn_cmd_t;

  typedef struct packed {
    conn_cmd_op_e     op;
    conn_id_t         id;
    conn_cmd_status_e status;
    gen_t             gen;          // after the command
    logic             quarantined;
    conn_state_t      state;        // after the command, as read for a retrieve
  } conn_cmd_rsp_t;

endpackage
