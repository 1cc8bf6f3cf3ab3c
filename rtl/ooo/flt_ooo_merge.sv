// Update stage of the out-of-order store: island compares, merge and the new record.
module flt_ooo_merge #(
    parameter flt_pkg::cfg_t CFG = flt_pkg::CFG_100G
) (
    input flt_ooo_pkg::ooo_op_t op_i,
    input flt_ooo_pkg::ooo_act_e act_i,
    input flt_pkg::seq_t end_i,  // segment end
    input flt_ooo_pkg::ooo_record_t record_i,
    input flt_pkg::seq_t off_start_i,  // offsets from rcv_nxt
    input flt_pkg::seq_t off_end_i,
    input flt_pkg::seq_t [flt_ooo_pkg::MaxIslands-1:0] off_s_i,
    input flt_pkg::seq_t [flt_ooo_pkg::MaxIslands-1:0] off_e_i,
    input flt_pkg::seq_t [flt_ooo_pkg::MaxIslands-1:0] cut_end_i,  // less the victim length
    output flt_ooo_pkg::ooo_record_t record_o,
    output flt_ooo_pkg::ooo_plan_t plan_o,
    output flt_ooo_pkg::ooo_result_t result_o,
    output logic steal_done_o,
    output flt_ooo_pkg::ooo_steal_rsp_t steal_o
);

  import flt_pkg::*;
  import flt_ooo_pkg::*;

  localparam int unsigned Limit = CFG.islands;

  typedef enum logic [1:0] {
    SRC_EMPTY = 2'd0,
    SRC_OLD   = 2'd1,
    SRC_NEW   = 2'd2
  } source_e;

  // COMPARES
  logic [MaxIslands-1:0] valid;
  logic [MaxIslands-1:0] a_lt_s;
  logic [MaxIslands-1:0] a_eq_s;
  logic [MaxIslands-1:0] a_lt_e;
  logic [MaxIslands-1:0] a_eq_e;
  logic [MaxIslands-1:0] b_lt_s;
  logic [MaxIslands-1:0] b_eq_s;
  logic [MaxIslands-1:0] b_lt_e;
  logic [MaxIslands-1:0] b_eq_e;

  always_comb begin
    for (int i = 0; i < MaxIslands; i++) begin
      valid[i]  = record_i.island[i].valid;
      a_lt_s[i] = off_start_i < off_s_i[i];
      a_eq_s[i] = off_start_i == off_s_i[i];
      a_lt_e[i] = off_start_i < off_e_i[i];
      a_eq_e[i] = off_start_i == off_e_i[i];
      b_lt_s[i] = off_end_i < off_s_i[i];
      b_eq_s[i] = off_end_i == off_s_i[i];
      b_lt_e[i] = off_end_i < off_e_i[i];
      b_eq_e[i] = off_end_i == off_e_i[i];
    end
  end

  // CLASSIFICATION
  logic [MaxIslands-1:0] touch;  // overlaps or abuts the segment
  logic [MaxIslands-1:0] enclosing;  // holds the whole segment
  logic [MaxIslands-1:0] below;  // ends before the segment starts
  logic [MaxIslands-1:0] reached;  // starts at or before the in-order end
  int                    count;
  int                    low;
  int                    high;
  int                    place;
  int                    reach;
  int                    top;
  int                    low_index;
  int                    high_index;
  int                    top_index;
  int                    reach_index;

  always_comb begin
    count = 0;
    low   = MaxIslands;
    high  = -1;
    place = 0;
    reach = 0;
    for (int i = 0; i < MaxIslands; i++) begin
      touch[i] = valid[i] && (a_lt_e[i] || a_eq_e[i]) && !b_lt_s[i];
      enclosing[i] = valid[i] && !a_lt_s[i] && (b_lt_e[i] || b_eq_e[i]);
      below[i] = valid[i] && !(a_lt_e[i] || a_eq_e[i]);
      reached[i] = valid[i] && !b_lt_s[i];
      count += int'(valid[i]);
      place += int'(below[i]);
      reach += int'(reached[i]);
    end
    for (int i = MaxIslands - 1; i >= 0; i--) if (touch[i]) low = i;
    for (int i = 0; i < MaxIslands; i++) if (touch[i]) high = i;
    top         = count - 1;
    low_index   = low < MaxIslands ? low : 0;
    high_index  = high >= 0 ? high : 0;
    top_index   = top >= 0 ? top : 0;
    reach_index = reach > 0 ? reach - 1 : 0;
  end

  // MERGE
  // The merged island keeps the left island's chain in front of the buffer and the right island's
  // behind it. Islands between them lie inside the segment and are released as one chain.
  logic                     any_touch;
  logic                     duplicate;
  logic                     left_keep;
  logic                     right_keep;
  int                       cover_first;
  int                       cover_last;
  logic                     refuse;
  logic                     drop_far;
  logic                     drain;
  logic                     steal_hit;
  logic                     steal_empty;
  island_t                  merged;
  int                       promoted;  // old island given rank 0 without moving, or -1
  source_e                  source                                                     [MaxIslands];
  int                       source_old                                                 [MaxIslands];
  logic    [MaxIslands-1:0] survives;

  always_comb begin
    any_touch = |touch;
    duplicate = |enclosing;
    left_keep = any_touch && !a_lt_s[low_index] && !a_eq_s[low_index];
    right_keep = any_touch && b_lt_e[high_index];
    cover_first = low + int'(left_keep);
    cover_last = high - int'(right_keep);
    refuse = !any_touch && count == int'(Limit) && place == count;
    drop_far = !any_touch && count == int'(Limit) && place < count;
    drain = reach > 0 && b_lt_e[reach_index];
    // The victim's link was read after the probe. A victim that was alone then must still be the
    // head, or a segment has joined in front of it since.
    steal_hit   = count > 0 && record_i.island[top_index].tail == op_i.buffer &&
        record_i.island[top_index].end_seq == op_i.victim_end && record_i.gen == op_i.conn.gen &&
        (op_i.victim_prev.valid || record_i.island[top_index].head == op_i.buffer);
    steal_empty = steal_hit && !op_i.victim_prev.valid;

    merged = '0;
    merged.valid = 1'b1;
    merged.start = left_keep ? record_i.island[low_index].start : op_i.seq;
    merged.end_seq = right_keep ? record_i.island[high_index].end_seq : end_i;
    merged.head = left_keep ? record_i.island[low_index].head : op_i.buffer;
    merged.tail = right_keep ? record_i.island[high_index].tail : op_i.buffer;

    promoted = -1;
    for (int i = 0; i < MaxIslands; i++) begin
      source[i]     = valid[i] ? SRC_OLD : SRC_EMPTY;
      source_old[i] = i;
      survives[i]   = valid[i];
    end

    unique case (op_i.kind)
      OP_EVENT: begin
        unique case (act_i)
          ACT_INSERT: begin
            if (duplicate) begin
              for (int i = 0; i < MaxIslands; i++) if (enclosing[i]) promoted = i;
              survives = valid & ~enclosing;
            end else if (any_touch) begin
              for (int i = 0; i < MaxIslands; i++) begin
                if (i < low) begin
                  source[i] = SRC_OLD;
                end else if (i == low) begin
                  source[i] = SRC_NEW;
                end else if (i + high - low < count) begin
                  source[i]     = SRC_OLD;
                  source_old[i] = i + high - low;
                end else begin
                  source[i] = SRC_EMPTY;
                end
                if (i >= low && i <= high) survives[i] = 1'b0;
              end
            end else if (!refuse) begin
              for (int i = 0; i < MaxIslands; i++) begin
                if (i < place) begin
                  source[i] = SRC_OLD;
                end else if (i == place) begin
                  source[i] = SRC_NEW;
                end else if (i - 1 < count && !(drop_far && i - 1 == top)) begin
                  source[i]     = SRC_OLD;
                  source_old[i] = i - 1;
                end else begin
                  source[i] = SRC_EMPTY;
                end
              end
              if (drop_far) survives[top_index] = 1'b0;
            end
          end
          ACT_ADVANCE: begin
            for (int i = 0; i < MaxIslands; i++) begin
              if (i + reach < count) begin
                source[i]     = SRC_OLD;
                source_old[i] = i + reach;
              end else begin
                source[i] = SRC_EMPTY;
              end
              if (i < reach) survives[i] = 1'b0;
            end
          end
          ACT_CLEAR: begin
            for (int i = 0; i < MaxIslands; i++) source[i] = SRC_EMPTY;
            survives = '0;
          end
          default: ;
        endcase
      end
      OP_APPLY: begin
        if (steal_empty) begin
          source[top_index]   = SRC_EMPTY;
          survives[top_index] = 1'b0;
        end
      end
      default: ;
    endcase
  end

  // RANKS AND NEW RECORD
  // The changed island takes rank 0 and the others keep their order, packed from 0 or 1.
  logic                changed;
  logic [RankBits-1:0] rank_of [MaxIslands];

  assign changed = op_i.kind == OP_EVENT && act_i == ACT_INSERT && !refuse;

  always_comb begin
    for (int j = 0; j < MaxIslands; j++) begin
      rank_of[j] = RankBits'(changed);
      for (int k = 0; k < MaxIslands; k++) begin
        if (survives[k] && record_i.island[k].rank < record_i.island[j].rank) begin
          rank_of[j] = rank_of[j] + 1'b1;
        end
      end
    end

    record_o     = record_i;
    record_o.gen = changed ? op_i.conn.gen : record_i.gen;
    for (int i = 0; i < MaxIslands; i++) begin
      unique case (source[i])
        SRC_OLD: begin
          record_o.island[i]      = record_i.island[source_old[i]];
          record_o.island[i].rank = rank_of[source_old[i]];
        end
        SRC_NEW: record_o.island[i] = merged;
        default: record_o.island[i] = '0;
      endcase
      if (promoted == i) record_o.island[i].rank = '0;
    end
    if (op_i.kind == OP_APPLY && steal_hit && !steal_empty) begin
      record_o.island[top_index].tail    = op_i.victim_prev.num;
      record_o.island[top_index].end_seq = cut_end_i[top_index];
    end
  end

  // PLAN
  int released_first;
  int released_last;
  int walk_index;

  always_comb begin
    released_first = 0;
    released_last  = -1;
    if (op_i.kind == OP_EVENT) begin
      unique case (act_i)
        ACT_INSERT: begin
          if (!duplicate && any_touch) begin
            released_first = cover_first;
            released_last  = cover_last;
          end else if (drop_far) begin
            released_first = top;
            released_last  = top;
          end
        end
        ACT_ADVANCE: released_last = reach - 1 - int'(drain);
        ACT_CLEAR: released_last = top;
        default: ;
      endcase
    end

    walk_index = released_first < MaxIslands ? released_first : 0;

    plan_o = '0;
    plan_o.buffer = op_i.buffer;
    plan_o.seq = op_i.seq;
    plan_o.offset = op_i.offset;
    plan_o.trimmed_start = left_keep ? record_i.island[low_index].end_seq : op_i.seq;
    plan_o.trimmed_end = right_keep ? record_i.island[high_index].start : end_i;
    plan_o.buffer_write = changed && !duplicate;
    plan_o.next = '{valid: right_keep, num: right_keep ? record_i.island[high_index].head : '0};
    plan_o.prev = '{valid: left_keep, num: left_keep ? record_i.island[low_index].tail : '0};
    plan_o.left_link = changed && !duplicate && left_keep;
    plan_o.left_tail = record_i.island[low_index].tail;
    plan_o.right_link = changed && !duplicate && right_keep;
    plan_o.right_head = record_i.island[high_index].head;
    for (int k = 0; k < MaxIslands - 1; k++) begin
      plan_o.chain_link[k] = k >= released_first && k < released_last;
    end
    plan_o.walk       = released_last >= released_first;
    plan_o.walk_head  = record_i.island[walk_index].head;
    plan_o.unlink     = op_i.kind == OP_APPLY && steal_hit && !steal_empty;
    plan_o.unlink_num = op_i.victim_prev.num;
    plan_o.probe_read = op_i.kind == OP_PROBE && count > 0 && record_i.gen == op_i.conn.gen;
    plan_o.probe_num  = record_i.island[top_index].tail;
    plan_o.probe_end  = record_i.island[top_index].end_seq;
  end

  // RESULT
  always_comb begin
    result_o        = '0;
    result_o.conn   = op_i.conn;
    result_o.offset = op_i.offset;
    result_o.length = op_i.length;
    if (op_i.kind == OP_EVENT) begin
      unique case (act_i)
        ACT_INSERT: begin
          if (duplicate) begin
            result_o.outcome = OOO_DUPLICATE;
          end else if (refuse) begin
            result_o.outcome  = OOO_REFUSED;
            result_o.ooo_drop = 1'b1;
          end else begin
            result_o.outcome     = any_touch ? OOO_JOINED : OOO_NEW;
            result_o.keep        = 1'b1;
            result_o.trim_start  = left_keep && a_lt_e[low_index];
            result_o.trim_end    = right_keep && !b_lt_s[high_index] && !b_eq_s[high_index];
            result_o.replaced    = any_touch && cover_first <= cover_last;
            result_o.far_dropped = drop_far;
            result_o.ooo_drop    = drop_far;
          end
        end
        ACT_ADVANCE: begin
          result_o.outcome = drain ? OOO_DRAINED : OOO_ADVANCED;
          result_o.rcv_nxt = end_i;
          if (drain) begin
            result_o.jump              = 1'b1;
            result_o.rcv_nxt           = record_i.island[reach_index].end_seq;
            result_o.drain_valid       = 1'b1;
            result_o.drain.destination = JOB_RING;
            result_o.drain.conn        = '{gen: record_i.gen, id: op_i.conn.id};
            result_o.drain.head        = record_i.island[reach_index].head;
            result_o.drain.seq         = record_i.island[reach_index].start;
            result_o.drain.end_seq     = record_i.island[reach_index].end_seq;
            result_o.drain.chain       = 1'b1;
          end
        end
        ACT_CLEAR: result_o.outcome = OOO_CLEARED;
        default:   ;
      endcase
    end

    steal_done_o = (op_i.kind == OP_PROBE && !plan_o.probe_read) || op_i.kind == OP_APPLY;
    steal_o      = '0;
    steal_o.conn = op_i.conn;
    if (op_i.kind == OP_APPLY && steal_hit) begin
      steal_o.found   = 1'b1;
      steal_o.buffer  = op_i.buffer;
      steal_o.start   = cut_end_i[top_index];
      steal_o.end_seq = record_i.island[top_index].end_seq;
    end
  end

endmodule
