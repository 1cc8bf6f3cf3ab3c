// Out-of-order store: island records beside the connection pipeline, with steals in the odd slots.
module flt_ooo #(
    parameter flt_pkg::cfg_t CFG = flt_pkg::CFG_100G,
    parameter type event_t = flt_ooo_pkg::ooo_event_t,
    parameter type result_t = flt_ooo_pkg::ooo_result_t,
    parameter type steal_req_t = flt_ooo_pkg::ooo_steal_req_t,
    parameter type steal_rsp_t = flt_ooo_pkg::ooo_steal_rsp_t,
    parameter type desc_req_t = flt_pkg::buf_desc_req_t,
    parameter type desc_rsp_t = flt_pkg::buf_desc_rsp_t,
    parameter type walk_req_t = flt_pkg::buf_walk_req_t
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    output logic                  init_done_o,
    // events, read stage
    input  logic                  ev_valid_i,
    output logic                  ev_ready_o,
    input  event_t                ev_i,
    input  logic                  next_valid_i,        // event issuing in the next cycle
    input  flt_pkg::conn_id_t     next_id_i,
    // check and update stages
    input  flt_pkg::seq_t         rcv_nxt_i,
    input  flt_ooo_pkg::ooo_act_e act_i,
    output logic                  holds_o,
    // output stage
    output logic                  res_valid_o,
    output result_t               res_o,
    // steals
    input  logic                  steal_valid_i,
    output logic                  steal_ready_o,
    input  steal_req_t            steal_i,
    output logic                  steal_done_o,
    output steal_rsp_t            steal_rsp_o,
    output logic                  steal_issue_o,       // a steal operation takes this cycle
    // buffer manager
    output logic                  desc_req_valid_o,
    input  logic                  desc_req_ready_i,
    output desc_req_t             desc_req_o,
    input  logic                  desc_rsp_valid_i,
    // Only read responses are used, for a steal
    // verilator lint_off UNUSEDSIGNAL
    input  desc_rsp_t             desc_rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    output flt_ooo_pkg::fence_t   desc_retired_o,
    output logic                  walk_valid_o,
    input  logic                  walk_ready_i,
    output walk_req_t             walk_o,
    // counts
    output logic                  ooo_drop_o,
    output logic                  ecc_corrected_o,
    output logic                  ecc_uncorrectable_o
);

  import flt_pkg::*;
  import flt_ooo_pkg::*;

  localparam int unsigned Depth = CFG.conn_count;
  localparam int unsigned AddrBits = $clog2(Depth);
  localparam int unsigned RecordBits = $bits(ooo_record_t);

  typedef logic [AddrBits-1:0] addr_t;

  typedef enum logic [2:0] {
    STEAL_IDLE,
    STEAL_PROBE_WAIT,
    STEAL_PROBE_RUN,
    STEAL_READ_WAIT,
    STEAL_APPLY_WAIT,
    STEAL_APPLY_RUN
  } steal_state_e;

  // INIT AND SLOT
  // Records are cleared after reset, so every connection starts with no islands.
  logic  init_busy;
  addr_t init_addr;
  logic  slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy <= 1'b1;
      init_addr <= '0;
      slot      <= 1'b0;
    end else begin
      if (init_busy) begin
        init_addr <= init_addr + 1'b1;
        if (32'(init_addr) == Depth - 1) init_busy <= 1'b0;
      end
      slot <= !slot;
    end
  end

  assign init_done_o = !init_busy;

  // ISSUE
  // Events take the slot cycles. A steal operation takes a cycle between them, never next to an
  // event of its own connection, because a result one cycle old cannot be forwarded.
  logic         room;
  logic         issue_event;
  logic         issue_steal;
  logic         issue;
  ooo_op_t      issue_op;
  steal_state_e steal_state;
  steal_req_t   steal_held;
  buf_num_t     victim;
  seq_t         victim_end;
  buf_link_t    victim_prev;
  frame_len_t   victim_length;
  logic         last_event_valid;
  conn_id_t     last_event_id;
  logic         steal_waiting;
  logic         steal_clear;

  assign ev_ready_o = slot && !init_busy && room;
  assign issue_event = ev_valid_i && ev_ready_o;

  assign steal_waiting = steal_state == STEAL_PROBE_WAIT || steal_state == STEAL_APPLY_WAIT;
  assign steal_clear = !(last_event_valid && last_event_id == steal_held.conn.id) &&
      !(next_valid_i && next_id_i == steal_held.conn.id);
  assign issue_steal = !slot && !init_busy && room && steal_waiting && steal_clear;
  assign issue = issue_event || issue_steal;
  assign steal_issue_o = issue_steal;

  // The operation follows the slot parity, so the late event valid drives no field of it
  always_comb begin
    issue_op = '0;
    if (slot) begin
      issue_op.kind   = OP_EVENT;
      issue_op.conn   = ev_i.conn;
      issue_op.seq    = ev_i.seq;
      issue_op.length = ev_i.length;
      issue_op.offset = ev_i.offset;
      issue_op.buffer = ev_i.buffer;
    end else begin
      issue_op.kind        = steal_state == STEAL_APPLY_WAIT ? OP_APPLY : OP_PROBE;
      issue_op.conn        = steal_held.conn;
      issue_op.length      = victim_length;
      issue_op.buffer      = victim;
      issue_op.victim_prev = victim_prev;
      issue_op.victim_end  = victim_end;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_event_valid <= 1'b0;
      last_event_id    <= '0;
    end else begin
      last_event_valid <= issue_event;
      last_event_id    <= ev_i.conn.id;
    end
  end

  // RECORD RAM
  logic  [ RecordBits-1:0] ram_rdata;
  logic  [RecordLanes-1:0] ram_corrected;
  logic  [RecordLanes-1:0] ram_uncorrectable;
  logic                    ram_rvalid;
  logic                    ram_we;
  addr_t                   ram_waddr;
  logic  [ RecordBits-1:0] ram_wdata;

  flt_ram_ecc_1r1w #(
      .DEPTH(Depth),
      .LANES(RecordLanes)
  ) u_records (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rd_en_i        (issue),
      .rd_addr_i      (addr_t'(issue_op.conn.id)),
      .rd_data_o      (ram_rdata),
      .rd_valid_o     (ram_rvalid),
      .corrected_o    (ram_corrected),
      .uncorrectable_o(ram_uncorrectable),
      .wr_en_i        (ram_we),
      .wr_addr_i      (ram_waddr),
      .wr_data_i      (ram_wdata)
  );

  // PIPELINE REGISTERS
  logic                         ecc_valid;
  ooo_op_t                      ecc_op;
  logic                         check_valid;
  ooo_op_t                      check_op;
  seq_t                         check_end;
  logic        [           3:0] check_source;  // forward from distance 2, 3, 4 or 5
  logic                         update_valid;
  ooo_op_t                      update_op;
  seq_t                         update_end;
  ooo_record_t                  update_record;
  seq_t                         update_off_start;
  seq_t                         update_off_end;
  seq_t        [MaxIslands-1:0] update_off_s;
  seq_t        [MaxIslands-1:0] update_off_e;
  seq_t        [MaxIslands-1:0] update_cut_end;
  logic                         update_corrected;
  logic                         update_uncorrectable;
  logic                         out_valid;
  ooo_op_e                      out_kind;
  conn_ref_t                    out_conn;
  ooo_record_t                  out_record;
  // The probe's island end is taken in the update stage, and the old record's spare bits not at all
  // verilator lint_off UNUSEDSIGNAL
  ooo_record_t                  out_old_record;
  ooo_plan_t                    out_plan;
  // verilator lint_on UNUSEDSIGNAL
  ooo_result_t                  out_result;
  logic                         write_valid;
  addr_t                        write_addr;
  ooo_record_t                  write_record;
  logic                         hold_valid;
  addr_t                        hold_addr;
  ooo_record_t                  hold_record;
  ooo_record_t                  hold2_record;

  // ECC STAGE
  // Matches are found a cycle ahead of the merge against the stage each source will be in then.
  logic        [           3:0] ecc_match;

  assign ecc_match[0] = update_valid && update_op.conn.id == ecc_op.conn.id;
  assign ecc_match[1] = out_valid && out_conn.id == ecc_op.conn.id;
  assign ecc_match[2] = write_valid && write_addr == addr_t'(ecc_op.conn.id);
  assign ecc_match[3] = hold_valid && hold_addr == addr_t'(ecc_op.conn.id);

  // CHECK STAGE
  ooo_record_t                  merged;
  logic                         from_ram;
  logic                         ram_lost;
  seq_t        [MaxIslands-1:0] off_s;
  seq_t        [MaxIslands-1:0] off_e;
  seq_t        [MaxIslands-1:0] cut_end;

  assign from_ram = check_source == '0;
  assign ram_lost = from_ram && |ram_uncorrectable;

  // A record with a double-bit error is taken as empty and its buffers are left to the audit.
  always_comb begin
    if (check_source[0]) merged = out_record;
    else if (check_source[1]) merged = write_record;
    else if (check_source[2]) merged = hold_record;
    else if (check_source[3]) merged = hold2_record;
    else if (ram_lost) merged = '0;
    else merged = ooo_record_t'(ram_rdata);
  end

  always_comb begin
    for (int i = 0; i < MaxIslands; i++) begin
      off_s[i]   = merged.island[i].start - rcv_nxt_i;
      off_e[i]   = merged.island[i].end_seq - rcv_nxt_i;
      cut_end[i] = merged.island[i].end_seq - seq_t'(check_op.length);
    end
  end

  // UPDATE STAGE
  ooo_record_t    next_record;
  ooo_plan_t      plan;
  ooo_result_t    result;
  logic           merge_steal_done;
  ooo_steal_rsp_t merge_steal;

  flt_ooo_merge #(
      .CFG(CFG)
  ) u_merge (
      .op_i        (update_op),
      .act_i       (update_op.kind == OP_EVENT ? act_i : ACT_NONE),
      .end_i       (update_end),
      .record_i    (update_record),
      .off_start_i (update_off_start),
      .off_end_i   (update_off_end),
      .off_s_i     (update_off_s),
      .off_e_i     (update_off_e),
      .cut_end_i   (update_cut_end),
      .record_o    (next_record),
      .plan_o      (plan),
      .result_o    (result),
      .steal_done_o(merge_steal_done),
      .steal_o     (merge_steal)
  );

  // The record is a data register, so the flag is qualified by the stage valid to be known after reset
  always_comb begin
    holds_o = 1'b0;
    for (int i = 0; i < MaxIslands; i++) holds_o |= update_record.island[i].valid;
    holds_o &= update_valid;
  end

  // CONTROL REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_valid    <= 1'b0;
      check_valid  <= 1'b0;
      update_valid <= 1'b0;
      out_valid    <= 1'b0;
      write_valid  <= 1'b0;
      hold_valid   <= 1'b0;
      check_source <= '0;
    end else begin
      ecc_valid    <= issue;
      check_valid  <= ecc_valid;
      update_valid <= check_valid;
      out_valid    <= update_valid;
      write_valid  <= out_valid;
      hold_valid   <= write_valid;
      check_source <= '0;
      if (ecc_valid) begin
        if (ecc_match[0]) check_source <= 4'b0001;
        else if (ecc_match[1]) check_source <= 4'b0010;
        else if (ecc_match[2]) check_source <= 4'b0100;
        else if (ecc_match[3]) check_source <= 4'b1000;
      end
    end
  end

  // DATA REGISTERS
  always_ff @(posedge clk_i) begin
    ecc_op               <= issue_op;
    check_op             <= ecc_op;
    check_end            <= ecc_op.seq + seq_t'(ecc_op.length);
    update_op            <= check_op;
    update_end           <= check_end;
    update_record        <= merged;
    update_off_start     <= check_op.seq - rcv_nxt_i;
    update_off_end       <= check_end - rcv_nxt_i;
    update_off_s         <= off_s;
    update_off_e         <= off_e;
    update_cut_end       <= cut_end;
    update_corrected     <= check_valid && from_ram && |ram_corrected;
    update_uncorrectable <= check_valid && ram_lost;
    out_kind             <= update_op.kind;
    out_conn             <= update_op.conn;
    out_record           <= next_record;
    out_old_record       <= update_record;
    out_plan             <= plan;
    out_result           <= result;
    write_addr           <= addr_t'(out_conn.id);
    write_record         <= out_record;
    hold_addr            <= write_addr;
    hold_record          <= write_record;
    hold2_record         <= hold_record;
  end

  // WRITE-BACK
  always_comb begin
    if (init_busy) begin
      ram_we    = 1'b1;
      ram_waddr = init_addr;
      ram_wdata = '0;
    end else begin
      ram_we    = write_valid;
      ram_waddr = write_addr;
      ram_wdata = RecordBits'(write_record);
    end
  end

  // OUTPUT STAGE
  // Trimming changes the descriptor by less than the segment, so the low bits of the
  // sequence numbers give the new offset and length.
  frame_len_t               trim_offset;
  frame_len_t               trim_length;
  owner_t                   buffer_owner;
  owner_t                   island_owner;
  desc_req_t  [DescOps-1:0] group;
  logic       [DescOps-1:0] group_mask;
  logic                     group_valid;
  walk_req_t                walk;
  fence_t                   fence;

  assign trim_offset  = out_plan.offset + frame_len_t'(out_plan.trimmed_start - out_plan.seq);
  assign trim_length  = frame_len_t'(out_plan.trimmed_end - out_plan.trimmed_start);
  assign buffer_owner = '{kind: OWN_CONN, id: out_conn.id, gen: out_conn.gen};
  assign island_owner = '{kind: OWN_CONN, id: out_conn.id, gen: out_old_record.gen};

  always_comb begin
    desc_req_t candidate      [DescOps+MaxIslands-1];
    logic      candidate_valid[DescOps+MaxIslands-1];
    int        used;

    for (int c = 0; c < DescOps + MaxIslands - 1; c++) begin
      candidate[c]       = '0;
      candidate[c].op    = DESC_WRITE;
      candidate_valid[c] = 1'b0;
    end

    // new buffer, probe read or unlink
    candidate_valid[0] = out_plan.buffer_write || out_plan.probe_read || out_plan.unlink;
    if (out_plan.buffer_write) begin
      candidate[0].num         = out_plan.buffer;
      candidate[0].fields      = '1;
      candidate[0].data.next   = out_plan.next;
      candidate[0].data.prev   = out_plan.prev;
      candidate[0].data.offset = trim_offset;
      candidate[0].data.length = trim_length;
      candidate[0].data.owner  = buffer_owner;
    end else if (out_plan.probe_read) begin
      candidate[0].op  = DESC_READ;
      candidate[0].num = out_plan.probe_num;
    end else begin
      candidate[0].num         = out_plan.unlink_num;
      candidate[0].fields.next = 1'b1;
    end

    // neighbour links
    candidate_valid[1]       = out_plan.left_link;
    candidate[1].num         = out_plan.left_tail;
    candidate[1].fields.next = 1'b1;
    candidate[1].data.next   = '{valid: 1'b1, num: out_plan.buffer};
    candidate_valid[2]       = out_plan.right_link;
    candidate[2].num         = out_plan.right_head;
    candidate[2].fields.prev = 1'b1;
    candidate[2].data.prev   = '{valid: 1'b1, num: out_plan.buffer};

    // released islands joined into one chain
    for (int k = 0; k < MaxIslands - 1; k++) begin
      candidate_valid[3+k]       = out_plan.chain_link[k];
      candidate[3+k].num         = out_old_record.island[k].tail;
      candidate[3+k].fields.next = 1'b1;
      candidate[3+k].data.next   = '{valid: 1'b1, num: out_old_record.island[k+1].head};
    end

    group      = '0;
    group_mask = '0;
    used       = 0;
    for (int c = 0; c < DescOps + MaxIslands - 1; c++) begin
      if (candidate_valid[c] && used < DescOps) begin
        group[used]      = candidate[c];
        group_mask[used] = 1'b1;
        used++;
      end
    end
  end

  assign group_valid = out_valid && group_mask != '0;
  assign walk = '{head: out_plan.walk_head, owner: island_owner};

  flt_ooo_queue #(
      .desc_req_t(desc_req_t),
      .walk_req_t(walk_req_t)
  ) u_queue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .group_valid_i   (group_valid),
      .group_mask_i    (group_mask),
      .group_i         (group),
      .walk_valid_i    (out_valid && out_plan.walk),
      .walk_i          (walk),
      .fence_o         (fence),
      .retired_o       (desc_retired_o),
      .room_o          (room),
      .desc_req_valid_o(desc_req_valid_o),
      .desc_req_ready_i(desc_req_ready_i),
      .desc_req_o      (desc_req_o),
      .walk_valid_o    (walk_valid_o),
      .walk_ready_i    (walk_ready_i),
      .walk_o          (walk_o)
  );

  // RESULT
  always_comb begin
    int count;
    res_valid_o = out_valid && out_kind == OP_EVENT;
    res_o       = out_result;
    res_o.fence = fence;
    if (out_result.keep) begin
      res_o.offset = trim_offset;
      res_o.length = trim_length;
    end
    count = 0;
    for (int i = 0; i < MaxIslands; i++) count += int'(out_record.island[i].valid);
    res_o.islands    = island_count_t'(count);
    res_o.sack_count = count > AckSackBlocks ? 2'(AckSackBlocks) : 2'(count);
    for (int b = 0; b < AckSackBlocks; b++) begin
      for (int i = 0; i < MaxIslands; i++) begin
        if (out_record.island[i].valid && 32'(out_record.island[i].rank) == b) begin
          res_o.sack[b] = '{
              left: out_record.island[i].start,
              right: out_record.island[i].end_seq
          };
        end
      end
    end
  end

  assign ooo_drop_o = res_valid_o && out_result.ooo_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_corrected_o     <= 1'b0;
      ecc_uncorrectable_o <= 1'b0;
    end else begin
      ecc_corrected_o     <= update_valid && update_corrected;
      ecc_uncorrectable_o <= update_valid && update_uncorrectable;
    end
  end

  // STEALS
  // One steal at a time: a probe finds the victim, its descriptor read gives the link and length,
  // and the apply unlinks it if the island still ends where the probe saw it.
  logic victim_read;
  logic victim_owned;

  assign steal_ready_o = steal_state == STEAL_IDLE && !init_busy;
  assign victim_read = steal_state == STEAL_READ_WAIT && desc_rsp_valid_i && desc_rsp_i.op == DESC_READ;
  assign victim_owned = !desc_rsp_i.uncorrectable && desc_rsp_i.data.owner == owner_t'{
          kind: OWN_CONN,
          id: steal_held.conn.id,
          gen: steal_held.conn.gen
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      steal_state  <= STEAL_IDLE;
      steal_done_o <= 1'b0;
    end else begin
      steal_done_o <= 1'b0;
      unique case (steal_state)
        STEAL_IDLE:       if (steal_valid_i && steal_ready_o) steal_state <= STEAL_PROBE_WAIT;
        STEAL_PROBE_WAIT: if (issue_steal) steal_state <= STEAL_PROBE_RUN;
        STEAL_PROBE_RUN: begin
          if (update_valid && update_op.kind == OP_PROBE) begin
            steal_state  <= plan.probe_read ? STEAL_READ_WAIT : STEAL_IDLE;
            steal_done_o <= merge_steal_done;
          end
        end
        STEAL_READ_WAIT: begin
          if (victim_read) begin
            steal_state  <= victim_owned ? STEAL_APPLY_WAIT : STEAL_IDLE;
            steal_done_o <= !victim_owned;
          end
        end
        STEAL_APPLY_WAIT: if (issue_steal) steal_state <= STEAL_APPLY_RUN;
        STEAL_APPLY_RUN: begin
          if (update_valid && update_op.kind == OP_APPLY) begin
            steal_state  <= STEAL_IDLE;
            steal_done_o <= 1'b1;
          end
        end
        default:          steal_state <= STEAL_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (steal_ready_o && steal_valid_i) steal_held <= steal_i;
    if (update_valid && update_op.kind == OP_PROBE) begin
      victim     <= plan.probe_num;
      victim_end <= plan.probe_end;
    end
    if (victim_read) begin
      victim_prev   <= desc_rsp_i.data.prev;
      victim_length <= desc_rsp_i.data.length;
    end
    if (update_valid && update_op.kind != OP_EVENT) steal_rsp_o <= merge_steal;
    else if (victim_read) steal_rsp_o <= '{conn: steal_held.conn, default: '0};
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  initial begin
    assert (RecordBits == RecordLanes * EccDataBits)
    else $fatal(1, "flt_ooo: record is %0d bits", RecordBits);
    assert (CFG.islands >= 1 && CFG.islands <= MaxIslands)
    else $fatal(1, "flt_ooo: %0d islands per connection not supported", CFG.islands);
  end

  a_event_in_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ev_valid_i && ev_ready_o |-> slot)
  else $error("flt_ooo: event outside its slot");

  a_no_adjacent_same :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue && ecc_valid |-> issue_op.conn.id != ecc_op.conn.id)
  else $error("flt_ooo: operations of one connection in adjacent cycles");

  a_next_announced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_event && $past(
      issue_steal
  ) |-> $past(
      next_valid_i
  ) && $past(
      next_id_i
  ) == ev_i.conn.id)
  else $error("flt_ooo: event issued after a steal without being announced");

  a_read_returns :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_valid == ram_rvalid)
  else $error("flt_ooo: record read out of step with the pipeline");

  a_conn_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> 32'(issue_op.conn.id) < Depth)
  else $error("flt_ooo: connection %0d out of range", issue_op.conn.id);

  a_insert_above :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    update_valid && update_op.kind == OP_EVENT && act_i == ACT_INSERT |->
      update_off_start != '0 && !update_off_start[31] && update_op.length != '0)
  else $error("flt_ooo: insert of a segment that is not above rcv_nxt");

  a_advance_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    update_valid && update_op.kind == OP_EVENT && act_i == ACT_ADVANCE |->
      update_off_end != '0 && !update_off_end[31])
  else $error("flt_ooo: advance that does not move rcv_nxt forward");

  a_islands_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    update_valid && update_op.kind == OP_EVENT && act_i != ACT_NONE |->
      (update_record.island[1].valid -> update_record.island[0].valid &&
        update_off_e[0] < update_off_s[1]) &&
      (update_record.island[2].valid -> update_record.island[1].valid &&
        update_off_e[1] < update_off_s[2]) &&
      (update_record.island[3].valid -> update_record.island[2].valid &&
        update_off_e[2] < update_off_s[3]))
  else $error("flt_ooo: islands out of order, touching or with gaps");

  a_desc_ops :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid |-> 32'($countones(
      {out_plan.buffer_write || out_plan.probe_read || out_plan.unlink,
        out_plan.left_link, out_plan.right_link, out_plan.chain_link}
  )) <= DescOps)
  else $error("flt_ooo: more descriptor requests than a group holds");

  a_steal_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    steal_valid_i && !steal_ready_o && steal_state == STEAL_IDLE |=> steal_valid_i && $stable(
      steal_i
  ))
  else $error("flt_ooo: steal request changed while waiting");

  // Ranks are distinct, and no buffer ends two chains
  logic record_sound;

  always_comb begin
    record_sound = 1'b1;
    for (int i = 0; i < MaxIslands; i++) begin
      for (int j = 0; j < i; j++) begin
        if (out_record.island[i].valid && out_record.island[j].valid &&
            (out_record.island[i].rank == out_record.island[j].rank ||
             out_record.island[i].head == out_record.island[j].head ||
             out_record.island[i].tail == out_record.island[j].tail ||
             out_record.island[i].head == out_record.island[j].tail ||
             out_record.island[i].tail == out_record.island[j].head)) begin
          record_sound = 1'b0;
        end
      end
    end
  end

  a_record_sound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid |-> record_sound)
  else $error("flt_ooo: record with repeated ranks or shared chain ends");

  a_steal_issue_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_steal |-> !issue_event)
  else $error("flt_ooo: steal and event in one cycle");

  a_outputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {res_valid_o, steal_done_o, desc_req_valid_o, walk_valid_o, ev_ready_o, steal_ready_o}
  ))
  else $error("flt_ooo: unknown output valid");

  // COVER
  c_forward_2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) check_valid && check_source[0]);
  c_forward_3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) check_valid && check_source[1]);
  c_forward_4 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) check_valid && check_source[2]);
  c_forward_5 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) check_valid && check_source[3]);
`endif

endmodule
