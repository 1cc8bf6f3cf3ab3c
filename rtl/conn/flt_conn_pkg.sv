// Types private to the connection pipeline.
package flt_conn_pkg;

  // Event as it travels down the pipeline
  typedef struct packed {
    flt_pkg::event_kind_e kind;
    flt_pkg::conn_ref_t conn;
    flt_pkg::seq_t seq;
    flt_pkg::seq_t ack;
    logic [31:0] word4;
    logic ts_valid;
    logic [31:0] ts_val;
    flt_pkg::frame_len_t payload_len;
    logic [7:0] payload_offset;
    logic verdict_ok;
    logic ip_csum_ok;
    logic l4_csum_ok;
    logic len_ok;
    flt_pkg::frame_len_t frame_len;
    flt_pkg::port_t port;
    flt_pkg::alloc_result_t buffer;
    logic [31:0] tick;
    logic [31:0] ts_ecr;
    logic [2:0] sack_count;
    flt_pkg::sack_block_t [flt_rtx_pkg::SackBlocks-1:0] sack;
    logic retx;  // grant request for a retransmission
    logic [16:0] budget;  // grant request
    flt_rtx_pkg::timer_mask_t expired;  // timer firing
    logic tx_error;  // send-ring read error, stop sequence in seq
    logic sent;  // segment handed to egress, its end in seq and its start in ack
    logic datagram;  // reassembled datagram, its payload in a buffer chain
  } conn_event_t;

  // Comparisons made in the check stage against the merged state
  typedef struct packed {
    flt_pkg::seq_t       end_seq;
    logic                seq_match;
    logic                ack_zero;
    logic                ack_ahead;
    logic                ack_within;
    logic                ack_within_recover;  // ack at or below recover
    logic                ack_within_max;      // ack at or below snd_max
    logic                ack_floor_ok;        // ack at or above snd_una less MAX.SND.WND
    logic                paws_ok;
    logic                seq_acked;
    logic [31:0]         room_new;
    logic [31:0]         room_now;
    logic                wnd_zero;            // room_now zero or negative
    logic                seq_below_limit;     // segment starts below rcv_limit
    logic                wl1_ok;              // segment not older than SND.WL1
    logic                wnd_larger;          // window field above max_wnd
    logic                full_plain;          // untrimmed payload full-sized
    logic                full_left;           // payload less the left trim full-sized
    logic                full_right;          // payload less the right trim full-sized
    logic [31:0]         ts_val;
    flt_pkg::seq_t       new_limit;
    logic                seq_ahead;           // segment starts above rcv_nxt
    logic                end_old;             // segment ends at or below rcv_nxt
    logic                seq_behind;          // segment starts below rcv_nxt
    flt_pkg::frame_len_t trim;                // bytes below rcv_nxt
    flt_pkg::frame_len_t len_left;            // payload from rcv_nxt to the end
    flt_pkg::frame_len_t len_right;           // payload from seq to rcv_limit
    logic [31:0]         credit_growth;       // new limit less the old one
    logic [31:0]         credit_room;         // new limit less rcv_nxt
    logic [31:0]         credit_step;         // least growth worth an ACK
  } conn_checks_t;

endpackage
