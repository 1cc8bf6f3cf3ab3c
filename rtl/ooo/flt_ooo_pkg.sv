// Types of the out-of-order store.
package flt_ooo_pkg;

  localparam int unsigned MaxIslands = 4;
  localparam int unsigned RankBits = 2;
  localparam int unsigned RecordLanes = 6;
  localparam int unsigned FenceBits = 16;
  localparam int unsigned DescOps = 4;  // descriptor requests one operation can need

  typedef logic [FenceBits-1:0] fence_t;
  typedef logic [$clog2(MaxIslands+1)-1:0] island_count_t;

  // ISLAND RECORD
  typedef struct packed {
    logic                valid;
    logic [RankBits-1:0] rank;     // 0 is the most recently changed
    flt_pkg::seq_t       start;
    flt_pkg::seq_t       end_seq;
    flt_pkg::buf_num_t   head;
    flt_pkg::buf_num_t   tail;
  } island_t;

  localparam int unsigned IslandBits = $bits(island_t);
  localparam int unsigned SpareBits =
      RecordLanes * flt_pkg::EccDataBits - MaxIslands * IslandBits - flt_pkg::GenBits;

  // Islands in sequence order, island 0 nearest rcv_nxt, valid ones first
  typedef struct packed {
    logic [SpareBits-1:0] spare;
    flt_pkg::gen_t gen;  // generation the island buffers are tagged with
    island_t [MaxIslands-1:0] island;
  } ooo_record_t;

  // EVENT PORT
  // Given in the read stage. The action follows in the update stage.
  typedef struct packed {
    flt_pkg::conn_ref_t  conn;
    flt_pkg::seq_t       seq;     // first payload byte
    flt_pkg::frame_len_t length;  // payload bytes
    flt_pkg::frame_len_t offset;  // first payload byte in the buffer
    flt_pkg::buf_num_t   buffer;
  } ooo_event_t;

  typedef enum logic [1:0] {
    ACT_NONE    = 2'd0,  // read only (SACK blocks), record unchanged
    ACT_ADVANCE = 2'd1,  // in-order data accepted, rcv_nxt moves to the segment end
    ACT_INSERT  = 2'd2,  // data above rcv_nxt accepted
    ACT_CLEAR   = 2'd3   // abort or retrieve, every island released
  } ooo_act_e;

  typedef enum logic [2:0] {
    OOO_NONE      = 3'd0,
    OOO_NEW       = 3'd1,  // segment formed an island of its own
    OOO_JOINED    = 3'd2,  // segment extended, bridged or replaced islands
    OOO_DUPLICATE = 3'd3,  // every byte already held
    OOO_REFUSED   = 3'd4,  // would be a fifth island, farthest from rcv_nxt
    OOO_ADVANCED  = 3'd5,  // in order, no island reached
    OOO_DRAINED   = 3'd6,  // in order, an island reached and handed to placement
    OOO_CLEARED   = 3'd7
  } ooo_outcome_e;

  // RESULT
  // One per event, in the output stage.
  typedef struct packed {
    flt_pkg::conn_ref_t conn;
    ooo_outcome_e outcome;
    logic keep;  // buffer joined an island
    logic trim_start;
    logic trim_end;
    flt_pkg::frame_len_t offset;  // descriptor after trimming
    flt_pkg::frame_len_t length;
    logic replaced;  // covered islands released
    logic far_dropped;  // farthest island dropped
    logic ooo_drop;  // OOO_DROP count
    logic jump;  // rcv_nxt moved past an island
    flt_pkg::seq_t rcv_nxt;  // after the event, ACT_ADVANCE only
    logic drain_valid;
    flt_pkg::place_job_t drain;
    fence_t fence;  // descriptor groups ahead of the drain
    island_count_t islands;  // held after the event
    logic [1:0] sack_count;
    flt_pkg::sack_block_t [flt_pkg::AckSackBlocks-1:0] sack;  // most recent first
  } ooo_result_t;

  // STEAL PORT
  typedef struct packed {flt_pkg::conn_ref_t conn;} ooo_steal_req_t;

  typedef struct packed {
    flt_pkg::conn_ref_t conn;
    logic               found;
    flt_pkg::buf_num_t  buffer;   // taken from the tail of the highest island
    flt_pkg::seq_t      start;    // bytes given up
    flt_pkg::seq_t      end_seq;
  } ooo_steal_rsp_t;

  // PIPELINE
  typedef enum logic [1:0] {
    OP_EVENT = 2'd0,
    OP_PROBE = 2'd1,  // steal, find the victim buffer
    OP_APPLY = 2'd2   // steal, unlink it
  } ooo_op_e;

  typedef struct packed {
    ooo_op_e             kind;
    flt_pkg::conn_ref_t  conn;
    flt_pkg::seq_t       seq;
    flt_pkg::frame_len_t length;
    flt_pkg::frame_len_t offset;
    flt_pkg::buf_num_t   buffer;       // segment buffer, or the victim for OP_APPLY
    flt_pkg::buf_link_t  victim_prev;
    flt_pkg::seq_t       victim_end;   // island end the probe saw
  } ooo_op_t;

  // Work left for the output stage after an update
  typedef struct packed {
    logic                  buffer_write;   // new buffer descriptor
    flt_pkg::buf_num_t     buffer;
    flt_pkg::buf_link_t    next;
    flt_pkg::buf_link_t    prev;
    flt_pkg::seq_t         seq;            // untrimmed start, for the offset change
    flt_pkg::seq_t         trimmed_start;
    flt_pkg::seq_t         trimmed_end;
    flt_pkg::frame_len_t   offset;
    logic                  left_link;      // left tail's next becomes the buffer
    flt_pkg::buf_num_t     left_tail;
    logic                  right_link;     // right head's prev becomes the buffer
    flt_pkg::buf_num_t     right_head;
    logic [MaxIslands-2:0] chain_link;     // tail of island k to head of island k+1, old numbering
    logic                  walk;
    flt_pkg::buf_num_t     walk_head;
    logic                  unlink;         // steal, the new tail's next is cleared
    flt_pkg::buf_num_t     unlink_num;
    logic                  probe_read;     // steal, read the victim descriptor
    flt_pkg::buf_num_t     probe_num;
    flt_pkg::seq_t         probe_end;
  } ooo_plan_t;

endpackage
