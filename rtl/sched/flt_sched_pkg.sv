// Types of the transmit scheduler and the send-side connection update.
package flt_sched_pkg;

  import flt_pkg::*;

  // SIZES
  localparam int unsigned GrantBits = 17;  // grant lengths, up to 65,536 bytes
  localparam logic [GrantBits-1:0] MaxGrant = GrantBits'(65536);
  localparam int unsigned WindowBits = 24;  // cwnd and ssthresh
  localparam logic [WindowBits-1:0] WindowMax = '1;

  // SEND-SIDE EVENTS
  typedef enum logic [2:0] {
    SEND_NONE    = 3'd0,
    SEND_ACK     = 3'd1,  // acceptable ACK field of a segment
    SEND_GRANT   = 3'd2,  // new data grant request from the scheduler
    SEND_RETX    = 3'd3,  // retransmit grant request from the scheduler
    SEND_TAIL    = 3'd4,  // send tail doorbell
    SEND_RTO     = 3'd5,  // retransmission timer expired
    SEND_PERSIST = 3'd6,  // persist timer expired
    SEND_SENT    = 3'd7   // segment handed to egress
  } send_op_e;

  // Send-side fields of the connection state
  typedef struct packed {
    seq_t                  snd_una;
    seq_t                  snd_nxt;
    seq_t                  snd_max;      // after the highest byte sent
    logic [31:0]           snd_wnd;      // peer window in bytes, scaled
    seq_t                  send_tail;
    seq_t                  recover;
    logic [WindowBits-1:0] cwnd;
    logic [WindowBits-1:0] ssthresh;
    logic [WindowBits-1:0] bytes_acked;  // congestion avoidance count
    logic [1:0]            dupacks;
    logic                  in_recovery;
    logic [15:0]           mss;
    logic [3:0]            snd_wscale;
  } send_state_t;

  // SCHEDULER PORTS
  typedef enum logic {
    GRANT_NEW  = 1'b0,
    GRANT_RETX = 1'b1
  } grant_kind_e;

  // Grant request towards the connection pipeline. The generation is not
  // known here, and the pipeline answers with its own.
  typedef struct packed {
    conn_id_t             conn;
    grant_kind_e          kind;
    logic [GrantBits-1:0] budget;  // most bytes the grant may give, 1 to 65,536
  } grant_req_t;

  // Answer of the connection pipeline, one per request and in request order
  typedef struct packed {
    conn_ref_t            conn;
    grant_kind_e          kind;
    logic [GrantBits-1:0] bytes;   // 0 to budget
    logic                 more;    // sendable data left after the grant
    seq_t                 seq;
    seq_t                 ack;
    logic [15:0]          window;
    logic [31:0]          ts_val;
    logic [31:0]          ts_ecr;
  } grant_rsp_t;

  // The connection may have something to send
  typedef struct packed {
    conn_id_t conn;
    logic     new_data;
    logic     retransmit;
  } sched_wake_t;

endpackage
