// Types of the retransmission and timer unit.
package flt_rtx_pkg;

  import flt_pkg::*;

  // TIMERS
  localparam int unsigned Timers = 3;
  localparam int unsigned TimerRto = 0;
  localparam int unsigned TimerDack = 1;
  localparam int unsigned TimerPersist = 2;

  typedef logic [Timers-1:0] timer_mask_t;

  typedef enum logic [1:0] {
    TOP_KEEP   = 2'd0,
    TOP_ARM    = 2'd1,  // deadline now plus the interval, replacing any armed one
    TOP_CANCEL = 2'd2,
    TOP_START  = 2'd3   // RTO only: as TOP_ARM when the timer is not armed, else nothing
  } timer_op_e;

  // WHEEL
  // Five levels of 64 slots cover 2^30 ticks. Intervals are cut to MaxInterval so that a
  // deadline never aliases with the slot under the wheel pointer.
  localparam int unsigned SlotBits = 6;
  localparam int unsigned SlotsPerLevel = 1 << SlotBits;
  localparam int unsigned Levels = 5;
  localparam int unsigned Slots = Levels * SlotsPerLevel;
  localparam int unsigned LevelBits = 3;
  localparam logic [31:0] MaxInterval = 32'h0FFF_FFFF;

  typedef logic [31:0] time_t;

  typedef struct packed {
    logic [LevelBits-1:0] level;
    logic [SlotBits-1:0]  index;
  } slot_t;

  // TIMESTAMP HISTORY
  // Tick count at the start of each of the last 4,096 timestamp values.
  localparam int unsigned HistoryBits = 12;
  localparam int unsigned HistoryDepth = 1 << HistoryBits;

  // SACK SCOREBOARD
  localparam int unsigned SackBlocks = 4;

  typedef struct packed {
    logic [2:0]                   count;  // 0 to 4, block 0 most recent
    sack_block_t [SackBlocks-1:0] block;
  } scoreboard_t;

  // REQUEST
  // One request per connection-pipeline event at most. The RTT and SACK parts are applied
  // before the timers, so an RTO armed by the request uses the RTO after its own sample.
  typedef struct packed {
    conn_ref_t                    conn;
    timer_op_e [Timers-1:0]       timer_op;
    logic [31:0]                  dack_interval;     // ticks
    logic [31:0]                  persist_interval;  // ticks
    logic                         ts_valid;          // take a timestamp sample
    logic [31:0]                  ts_echo;           // TSecr minus ts_offset
    logic                         ack_valid;         // new cumulative ACK
    seq_t                         ack;
    logic                         time_valid;        // start timing a segment
    seq_t                         time_end;          // sequence after its last byte
    logic                         retransmit;        // Karn: stop timing
    logic                         backoff;           // RTO expired
    logic                         persist_backoff;   // persist expired, double its interval
    logic [2:0]                   sack_count;        // blocks in this ACK, 0 to 4
    sack_block_t [SackBlocks-1:0] sack;              // block 0 first on the wire
  } rtx_req_t;

  // TIMER EVENT
  typedef struct packed {
    conn_ref_t   conn;
    timer_mask_t expired;
  } rtx_event_t;

  // SACK QUERY
  typedef struct packed {
    conn_ref_t conn;
    seq_t      seq;      // first byte the retransmission would send
    seq_t      end_seq;  // sequence after its last byte
  } rtx_query_t;

  typedef struct packed {
    conn_ref_t   conn;
    seq_t        seq;      // first byte the peer does not hold
    seq_t        end_seq;  // end of that hole, at most the query end
    scoreboard_t board;
  } rtx_answer_t;

  // TABLE ENTRIES
  typedef struct packed {
    gen_t               gen;
    timer_mask_t        armed;
    time_t [Timers-1:0] deadline;
    logic               in_wheel;
    slot_t              slot;
    time_t              slot_deadline;
  } timer_record_t;

  typedef struct packed {
    logic        valid;
    gen_t        gen;
    logic        sampled;     // SRTT holds a measurement
    logic [31:0] srtt8;       // SRTT times 8
    logic [31:0] rttvar4;     // RTTVAR times 4
    logic [31:0] rto;
    logic [4:0]  persist_shift;  // persist doublings for the next re-arm
    logic        timing;      // a segment is being timed
    seq_t        time_end;
    time_t       time_start;
  } rtt_entry_t;

  typedef struct packed {
    logic        valid;
    gen_t        gen;
    scoreboard_t board;
  } sack_entry_t;

  typedef struct packed {
    logic                valid;
    logic [ConnBits-1:0] id;
  } link_t;

endpackage
