// Types of the buffer manager's admission, stealing, scrubber and audit.
package flt_bufmgr_ext_pkg;

  localparam int unsigned CountBits = flt_pkg::BufBits + 1;

  typedef logic [CountBits-1:0] count_t;

  // ADMISSION
  typedef struct packed {
    flt_pkg::conn_id_t conn;
    flt_pkg::pool_t    pool;
  } admit_req_t;

  typedef struct packed {
    flt_pkg::conn_id_t conn;
    flt_pkg::pool_t    pool;
    logic              admit;
    count_t            held;   // island buffers of the pool before the segment
  } admit_rsp_t;

  // One island buffer joined (up) or left a connection
  typedef struct packed {
    flt_pkg::conn_ref_t conn;
    flt_pkg::pool_t     pool;
    logic               up;
  } hold_update_t;

  // Move between adjacent holder lists, from count to count plus or minus one
  typedef struct packed {
    flt_pkg::conn_ref_t conn;
    flt_pkg::pool_t     pool;
    count_t from;
    logic               up;
  } hold_move_t;

  // STEALING
  typedef struct packed {
    flt_pkg::conn_ref_t conn;   // head of the Highest list, generation of its last move
    count_t             count;  // Highest
  } steal_victim_t;

  typedef struct packed {
    logic               valid;
    flt_pkg::conn_ref_t conn;
  } holder_link_t;

  // AUDIT
  // The audit's descriptor operations. Free and reclaim push the buffer onto
  // its pool's free list when they succeed.
  typedef enum logic [1:0] {
    AUDIT_READ    = 2'd0,
    AUDIT_FREE    = 2'd1,  // compare-and-free, the free value takes stamp
    AUDIT_RESTAMP = 2'd2,  // a free descriptor takes stamp, nothing is pushed
    AUDIT_RECLAIM = 2'd3   // a free descriptor equal to expected takes stamp and is pushed
  } audit_op_e;

  typedef struct packed {
    audit_op_e         op;
    flt_pkg::buf_num_t num;
    flt_pkg::owner_t   expected;
    flt_pkg::owner_t   stamp;     // OWN_FREE with the pool's free epoch
  } audit_desc_req_t;

  typedef struct packed {
    audit_op_e         op;
    flt_pkg::buf_num_t num;
    flt_pkg::owner_t   owner;          // before the operation
    logic              done;
    logic              uncorrectable;
  } audit_desc_rsp_t;

  // Buffer still reachable after a free list was truncated
  typedef struct packed {
    flt_pkg::pool_t    pool;
    flt_pkg::buf_num_t num;
    logic              has_num;  // clear for an empty set, with last set
    logic              last;
  } restamp_t;

  typedef struct packed {
    flt_pkg::owner_t   owner;  // as the audit found it
    flt_pkg::pool_t    pool;
    flt_pkg::buf_num_t num;
  } audit_return_t;

endpackage
