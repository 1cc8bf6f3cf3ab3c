// Segment buffer and buffer manager.
module flt_bufmgr #(
    parameter flt_pkg::cfg_t CFG = flt_pkg::CFG_100G,
    parameter type read_req_t = flt_pkg::buf_read_req_t,
    parameter type read_rsp_t = flt_pkg::buf_read_rsp_t,
    parameter type desc_req_t = flt_pkg::buf_desc_req_t,
    parameter type desc_rsp_t = flt_pkg::buf_desc_rsp_t,
    parameter type walk_req_t = flt_pkg::buf_walk_req_t,
    localparam int unsigned CountBits = flt_pkg::BufBits + 1
) (
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    // configuration
    input  logic                                                       enable_i,
    input  logic                   [flt_pkg::Pools-1:0][CountBits-1:0] pool_bufs_i,
    output logic                                                       cfg_error_o,
    output logic                                                       init_done_o,
    // ingress writer
    input  logic                                                       wr_valid_i,
    output logic                                                       wr_ready_o,
    input  flt_pkg::wr_beat_t                                          wr_beat_i,
    output logic                                                       start_valid_o,
    output flt_pkg::buf_ref_t                                          start_o,
    output flt_pkg::port_t                                             start_port_o,
    output logic                                                       result_valid_o,
    output flt_pkg::alloc_result_t                                     result_o,
    output flt_pkg::port_t                                             result_port_o,
    output logic                                                       progress_valid_o,
    output flt_pkg::buf_progress_t                                     progress_o,
    // host-bound reads
    input  logic                                                       rd_req_valid_i,
    output logic                                                       rd_req_ready_o,
    input  read_req_t                                                  rd_req_i,
    output logic                                                       rd_rsp_valid_o,
    input  logic                                                       rd_rsp_ready_i,
    output read_rsp_t                                                  rd_rsp_o,
    // descriptor table
    input  logic                                                       desc_req_valid_i,
    output logic                                                       desc_req_ready_o,
    input  desc_req_t                                                  desc_req_i,
    output logic                                                       desc_rsp_valid_o,
    output desc_rsp_t                                                  desc_rsp_o,
    // release walker
    input  logic                                                       walk_valid_i,
    output logic                                                       walk_ready_o,
    input  walk_req_t                                                  walk_i,
    output logic                                                       walk_done_o,
    output logic                   [flt_pkg::BufBits:0]                walk_freed_o,
    output logic                                                       walk_stopped_o,
    // counters
    output logic                   [flt_pkg::Pools-1:0]                drop_nobuf_o,
    output logic                                                       drop_overrun_o,
    output logic                   [               1:0]                ecc_corrected_o,
    output logic                   [               1:0]                ecc_uncorrectable_o,
    output logic                                                       double_free_o,
    output logic                   [flt_pkg::Pools-1:0][CountBits-1:0] free_count_o
);

  import flt_pkg::*;

  localparam int unsigned BankRowBits = $clog2(CFG.seg_rows / Banks);

  // CONFIGURATION
  logic                                  start;
  logic                                  configured;
  logic     [Pools-1:0][  CountBits-1:0] pool_bufs;
  buf_num_t [Pools-1:0]                  pool_base;
  logic     [Pools-1:0][  CountBits-1:0] pool_end;
  logic     [Pools-1:0][BankRowBits-1:0] pool_offset;

  flt_bufmgr_cfg #(
      .CFG(CFG)
  ) u_cfg (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (enable_i),
      .pool_bufs_i  (pool_bufs_i),
      .start_o      (start),
      .configured_o (configured),
      .cfg_error_o  (cfg_error_o),
      .pool_bufs_o  (pool_bufs),
      .pool_base_o  (pool_base),
      .pool_end_o   (pool_end),
      .pool_offset_o(pool_offset)
  );

  // FREE LISTS
  logic                                    alloc_valid;
  pool_t                                   alloc_pool;
  logic     [      Pools-1:0]              alloc_avail;
  buf_num_t [      Pools-1:0]              alloc_num;
  logic                                    push_valid;
  pool_t                                   push_pool;
  buf_num_t                                push_num;
  logic                                    push_free;
  logic                                    list_stall;
  logic                                    init_valid;
  logic                                    init_urgent;
  logic                                    init_ready;
  buf_num_t                                init_num;
  logic                                    list_valid;
  logic                                    list_write;
  logic     [            1:0]              list_bank;
  logic     [BankRowBits-1:0]              list_row;
  logic     [    RowBits-1:0]              list_data;
  logic     [      Banks-1:0]              list_grant;
  logic     [      Banks-1:0][RowBits-1:0] bank_rdata;
  logic     [      Banks-1:0]              bank_corrected;
  logic     [      Banks-1:0]              bank_uncorrectable;
  logic                                    list_corrected;
  logic                                    list_uncorrectable;

  flt_bufmgr_freelist #(
      .CFG(CFG)
  ) u_freelist (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .start_i             (start),
      .pool_bufs_i         (pool_bufs),
      .pool_base_i         (pool_base),
      .pool_end_i          (pool_end),
      .pool_offset_i       (pool_offset),
      .init_done_o         (init_done_o),
      .alloc_valid_i       (alloc_valid),
      .alloc_pool_i        (alloc_pool),
      .alloc_avail_o       (alloc_avail),
      .alloc_num_o         (alloc_num),
      .push_valid_i        (push_valid),
      .push_pool_i         (push_pool),
      .push_num_i          (push_num),
      .push_free_i         (push_free),
      .stall_o             (list_stall),
      .init_valid_o        (init_valid),
      .init_urgent_o       (init_urgent),
      .init_ready_i        (init_ready),
      .init_num_o          (init_num),
      .list_valid_o        (list_valid),
      .list_write_o        (list_write),
      .list_bank_o         (list_bank),
      .list_row_o          (list_row),
      .list_data_o         (list_data),
      .list_grant_i        (|list_grant),
      .bank_rdata_i        (bank_rdata),
      .bank_corrected_i    (bank_corrected),
      .bank_uncorrectable_i(bank_uncorrectable),
      .free_count_o        (free_count_o),
      .ecc_corrected_o     (list_corrected),
      .ecc_uncorrectable_o (list_uncorrectable)
  );

  // DESCRIPTOR TABLE AND WALKER
  logic       walk_op_valid;
  logic       walk_op_ready;
  buf_num_t   walk_op_num;
  owner_t     walk_op_owner;
  logic       walk_seen;
  logic       walk_seen_freed;
  logic       walk_seen_error;
  buf_link_t  walk_seen_next;
  logic       writer_op_valid;
  logic       writer_op_ready;
  buf_num_t   writer_op_num;
  logic       writer_op_release;
  frame_len_t writer_op_length;
  logic       desc_corrected;
  logic       desc_uncorrectable;

  flt_bufmgr_desc #(
      .CFG       (CFG),
      .desc_req_t(desc_req_t),
      .desc_rsp_t(desc_rsp_t)
  ) u_desc (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .configured_i       (configured),
      .init_done_i        (init_done_o),
      .pool_base_i        (pool_base[Pools-1:1]),
      .stall_i            (list_stall),
      .walk_valid_i       (walk_op_valid),
      .walk_ready_o       (walk_op_ready),
      .walk_num_i         (walk_op_num),
      .walk_owner_i       (walk_op_owner),
      .walk_seen_o        (walk_seen),
      .walk_freed_o       (walk_seen_freed),
      .walk_error_o       (walk_seen_error),
      .walk_next_o        (walk_seen_next),
      .writer_valid_i     (writer_op_valid),
      .writer_ready_o     (writer_op_ready),
      .writer_num_i       (writer_op_num),
      .writer_release_i   (writer_op_release),
      .writer_length_i    (writer_op_length),
      .init_valid_i       (init_valid),
      .init_urgent_i      (init_urgent),
      .init_ready_o       (init_ready),
      .init_num_i         (init_num),
      .req_valid_i        (desc_req_valid_i),
      .req_ready_o        (desc_req_ready_o),
      .req_i              (desc_req_i),
      .rsp_valid_o        (desc_rsp_valid_o),
      .rsp_o              (desc_rsp_o),
      .push_valid_o       (push_valid),
      .push_pool_o        (push_pool),
      .push_num_o         (push_num),
      .push_free_o        (push_free),
      .double_free_o      (double_free_o),
      .ecc_corrected_o    (desc_corrected),
      .ecc_uncorrectable_o(desc_uncorrectable)
  );

  flt_bufmgr_walker #(
      .walk_req_t(walk_req_t)
  ) u_walker (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (init_done_o),
      .walk_valid_i(walk_valid_i),
      .walk_ready_o(walk_ready_o),
      .walk_i      (walk_i),
      .done_o      (walk_done_o),
      .freed_o     (walk_freed_o),
      .stopped_o   (walk_stopped_o),
      .op_valid_o  (walk_op_valid),
      .op_ready_i  (walk_op_ready),
      .op_num_o    (walk_op_num),
      .op_owner_o  (walk_op_owner),
      .seen_i      (walk_seen),
      .seen_freed_i(walk_seen_freed),
      .seen_error_i(walk_seen_error),
      .seen_next_i (walk_seen_next)
  );

  // INGRESS WRITER
  logic                       write_valid;
  logic     [            1:0] write_bank;
  logic     [BankRowBits-1:0] write_row;
  logic     [    RowBits-1:0] write_data;
  buf_num_t                   check_num;
  logic     [ BufRowBits-1:0] check_row;
  logic                       check_blocked;

  flt_bufmgr_writer #(
      .CFG(CFG)
  ) u_writer (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (init_done_o),
      .pool_base_i     (pool_base[Pools-1:1]),
      .pool_offset_i   (pool_offset),
      .in_valid_i      (wr_valid_i),
      .in_ready_o      (wr_ready_o),
      .in_beat_i       (wr_beat_i),
      .alloc_valid_o   (alloc_valid),
      .alloc_pool_o    (alloc_pool),
      .alloc_avail_i   (alloc_avail),
      .alloc_num_i     (alloc_num),
      .start_valid_o   (start_valid_o),
      .start_o         (start_o),
      .start_port_o    (start_port_o),
      .result_valid_o  (result_valid_o),
      .result_o        (result_o),
      .result_port_o   (result_port_o),
      .progress_valid_o(progress_valid_o),
      .progress_o      (progress_o),
      .op_valid_o      (writer_op_valid),
      .op_ready_i      (writer_op_ready),
      .op_num_o        (writer_op_num),
      .op_release_o    (writer_op_release),
      .op_length_o     (writer_op_length),
      .write_valid_o   (write_valid),
      .write_bank_o    (write_bank),
      .write_row_o     (write_row),
      .write_data_o    (write_data),
      .check_num_i     (check_num),
      .check_row_i     (check_row),
      .check_blocked_o (check_blocked),
      .drop_nobuf_o    (drop_nobuf_o),
      .drop_overrun_o  (drop_overrun_o)
  );

  // READER
  logic [      Banks-1:0] read_valid;
  logic [BankRowBits-1:0] read_row;
  logic [      Banks-1:0] read_grant;
  logic                   read_corrected;
  logic                   read_uncorrectable;

  flt_bufmgr_reader #(
      .CFG       (CFG),
      .read_req_t(read_req_t),
      .read_rsp_t(read_rsp_t)
  ) u_reader (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .enable_i            (init_done_o),
      .pool_base_i         (pool_base[Pools-1:1]),
      .pool_offset_i       (pool_offset),
      .req_valid_i         (rd_req_valid_i),
      .req_ready_o         (rd_req_ready_o),
      .req_i               (rd_req_i),
      .rsp_valid_o         (rd_rsp_valid_o),
      .rsp_ready_i         (rd_rsp_ready_i),
      .rsp_o               (rd_rsp_o),
      .check_num_o         (check_num),
      .check_row_o         (check_row),
      .check_blocked_i     (check_blocked),
      .bank_valid_o        (read_valid),
      .bank_row_o          (read_row),
      .bank_grant_i        (read_grant),
      .bank_rdata_i        (bank_rdata),
      .bank_corrected_i    (bank_corrected),
      .bank_uncorrectable_i(bank_uncorrectable),
      .ecc_corrected_o     (read_corrected),
      .ecc_uncorrectable_o (read_uncorrectable)
  );

  // BANKS
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    flt_bufmgr_bank #(
        .CFG(CFG)
    ) u_bank (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .write_valid_i  (write_valid && write_bank == 2'(bank)),
        .write_row_i    (write_row),
        .write_data_i   (write_data),
        .read_valid_i   (read_valid[bank]),
        .read_row_i     (read_row),
        .read_grant_o   (read_grant[bank]),
        .list_valid_i   (list_valid && list_bank == 2'(bank)),
        .list_write_i   (list_write),
        .list_row_i     (list_row),
        .list_data_i    (list_data),
        .list_grant_o   (list_grant[bank]),
        .rdata_o        (bank_rdata[bank]),
        .corrected_o    (bank_corrected[bank]),
        .uncorrectable_o(bank_uncorrectable[bank])
    );
  end

  // ECC COUNTS
  assign ecc_corrected_o = 2'(read_corrected) + 2'(list_corrected) + 2'(desc_corrected);
  assign ecc_uncorrectable_o = 2'(read_uncorrectable) + 2'(list_uncorrectable) + 2'(desc_uncorrectable);

  // ASSERTIONS
  a_no_traffic_before_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !init_done_o |-> !wr_ready_o && !rd_req_ready_o && !desc_req_ready_o && !walk_ready_o)
  else $error("flt_bufmgr: transfer accepted before init");

  a_init_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_done_o |=> init_done_o)
  else $error("flt_bufmgr: init_done fell without a reset");

  a_error_disables :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_error_o |-> !init_done_o)
  else $error("flt_bufmgr: enabled with a bad configuration");

endmodule
