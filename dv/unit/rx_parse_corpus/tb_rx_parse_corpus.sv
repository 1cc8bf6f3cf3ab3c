module tb_rx_parse_corpus;
  import flt_pkg::*;
  import flt_ref_pkg::*;

  parameter int BUILD = 0;  // 0: CFG_100G, 1: CFG_4X25G
  localparam cfg_t CFG = (BUILD == 0) ? CFG_100G : CFG_4X25G;
  localparam string CorpusPath = "dv/tests/cases/parse_corpus.txt";
  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned VerdictLatency = 4;
  localparam int unsigned DrainCycles = 2_000;

  class corpus_frame;
    int          index;
    string       name;
    int unsigned corpus_port;
    port_t       port;
    logic        error;
    logic        back_to_back;
    logic        line_rate;
    int unsigned length;
    byte_q_t     bytes;
    hdr_desc_t   desc;
    verdict_t    verdict;
    parse_care_t care;
  endclass

  // CLOCK AND DUT
  logic      clk_i = 1'b0;
  logic      rst_ni = 1'b0;
  logic      in_valid;
  logic      in_ready;
  beat_t     in_beat;
  logic      out_valid;
  logic      out_ready;
  wr_beat_t  out_beat;
  logic      hdr_valid;
  logic      hdr_ready;
  hdr_desc_t hdr;
  logic      verdict_valid;
  logic      verdict_ready;
  verdict_t  verdict;

  always #5 clk_i = ~clk_i;

  flt_rx_parse #(
      .CFG(CFG)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (in_valid),
      .in_ready_o     (in_ready),
      .in_beat_i      (in_beat),
      .out_valid_o    (out_valid),
      .out_ready_i    (out_ready),
      .out_beat_o     (out_beat),
      .hdr_valid_o    (hdr_valid),
      .hdr_ready_i    (hdr_ready),
      .hdr_o          (hdr),
      .verdict_valid_o(verdict_valid),
      .verdict_ready_i(verdict_ready),
      .verdict_o      (verdict)
  );

  // STATE
  corpus_frame corpus           [$];
  corpus_frame hdr_expect       [$];
  corpus_frame verdict_expect   [$];
  beat_t       beat_expect      [$];
  longint      last_beat_cycle  [$];

  longint      cycle;
  logic        in_fire;
  logic        stall_mode;
  logic        reset_mode;
  int          errors;
  int          model_errors;
  int          parser_cases;
  int          hdr_checked;
  int          verdict_checked;
  int          beats_checked;
  int          input_stalls;
  int          line_rate_beats;
  longint      line_rate_cycles;
  int          line_rate_stalls;
  longint      max_latency;
  int          reset_wait;
  int          hdr_flushed;
  int          verdict_flushed;
  int          failed_frame     [int];

  // CORPUS
  function automatic void set_field(corpus_frame frame, string key, logic [127:0] value);
    case (key)
      "port": frame.desc.port = port_t'(value);
      "cls": frame.desc.cls = frame_class_e'(value[2:0]);
      "vlan_count": frame.desc.vlan_count = value;
      "outer_vid": frame.desc.outer_vid = value;
      "ipv6": frame.desc.ipv6 = value;
      "l3_offset": frame.desc.l3_offset = value;
      "l4_offset": frame.desc.l4_offset = value;
      "payload_offset": frame.desc.payload_offset = value;
      "ip_len": frame.desc.ip_len = value;
      "payload_len": frame.desc.payload_len = value;
      "ip_proto": frame.desc.ip_proto = value;
      "ip_id": frame.desc.ip_id = value;
      "more_frags": frame.desc.more_frags = value;
      "frag_offset": frame.desc.frag_offset = value;
      "tuple_port": frame.desc.tuple.port = port_t'(value);
      "tuple_vlan_id": frame.desc.tuple.vlan_id = value;
      "tuple_ipv6": frame.desc.tuple.ipv6 = value;
      "remote_addr": frame.desc.tuple.remote_addr = value;
      "local_addr": frame.desc.tuple.local_addr = value;
      "remote_port": frame.desc.tuple.remote_port = value;
      "local_port": frame.desc.tuple.local_port = value;
      "seq": frame.desc.tcp.seq = value;
      "ack": frame.desc.tcp.ack = value;
      "word4": frame.desc.tcp.word4 = value;
      "data_offset": frame.desc.tcp.data_offset = value;
      "flags": frame.desc.tcp.flags = value;
      "window": frame.desc.tcp.window = value;
      "urgent": frame.desc.tcp.urgent = value;
      "mss_valid": frame.desc.tcp.mss_valid = value;
      "mss": frame.desc.tcp.mss = value;
      "wscale_valid": frame.desc.tcp.wscale_valid = value;
      "wscale": frame.desc.tcp.wscale = value;
      "sack_ok": frame.desc.tcp.sack_ok = value;
      "ts_valid": frame.desc.tcp.ts_valid = value;
      "ts_val": frame.desc.tcp.ts_val = value;
      "ts_ecr": frame.desc.tcp.ts_ecr = value;
      "sack_count": frame.desc.tcp.sack_count = value;
      "sack0_left": frame.desc.tcp.sack[0].left = value;
      "sack0_right": frame.desc.tcp.sack[0].right = value;
      "sack1_left": frame.desc.tcp.sack[1].left = value;
      "sack1_right": frame.desc.tcp.sack[1].right = value;
      "sack2_left": frame.desc.tcp.sack[2].left = value;
      "sack2_right": frame.desc.tcp.sack[2].right = value;
      "sack3_left": frame.desc.tcp.sack[3].left = value;
      "sack3_right": frame.desc.tcp.sack[3].right = value;
      "option_error": frame.desc.tcp.option_error = value;
      "frame_len": frame.verdict.frame_len = value;
      "fcs_ok": frame.verdict.fcs_ok = value;
      "ip_csum_ok": frame.verdict.ip_csum_ok = value;
      "l4_csum_ok": frame.verdict.l4_csum_ok = value;
      "len_ok": frame.verdict.len_ok = value;
      "truncated": frame.verdict.truncated = value;
      "mac_error": frame.verdict.mac_error = value;
      "l4_sum": frame.verdict.l4_sum = value;
      "care_desc": frame.care.desc = value;
      "care_l3": frame.care.l3 = value;
      "care_l4_loc": frame.care.l4_loc = value;
      "care_len": frame.care.len = value;
      "care_csum": frame.care.csum = value;
      "care_sum": frame.care.sum = value;
      default: begin
        $display("%%Error: corpus: unknown field %s in frame %0d", key, frame.index);
        errors++;
      end
    endcase
  endfunction

  task automatic load_corpus();
    int file;
    int fields;
    string line;
    string key;
    string name;
    logic [255:0] chunk;
    logic [127:0] value;
    int number;
    int take;
    corpus_frame frame;

    file = $fopen(CorpusPath, "r");
    if (file == 0) begin
      $display("%%Error: cannot open %s", CorpusPath);
      $display("TEST FAILED");
      $finish;
    end
    forever begin
      if ($fgets(line, file) == 0) break;
      if (line.len() < 2 || line[0] == "#") continue;
      fields = $sscanf(line, "%s", key);
      case (key)
        "frame": begin
          frame = new();
          frame.desc = '0;
          frame.verdict = '0;
          frame.care = '1;
          fields = $sscanf(line, "%s %d %s", key, number, name);
          frame.index = number;
          frame.name = name;
        end
        "error": begin
          fields = $sscanf(line, "%s %d", key, number);
          frame.error = number[0];
        end
        "b2b": begin
          fields = $sscanf(line, "%s %d", key, number);
          frame.back_to_back = (number != 0);
          frame.line_rate = (number == 2);
        end
        "bytes": begin
          fields = $sscanf(line, "%s %d", key, number);
          frame.length = number;
        end
        "data": begin
          fields = $sscanf(line, "%s %h", key, chunk);
          take   = frame.length - frame.bytes.size();
          if (take > BeatBytes) take = BeatBytes;
          for (int i = take - 1; i >= 0; i--) frame.bytes.push_back(chunk[8*i+:8]);
        end
        "end": begin
          if (frame.bytes.size() != frame.length) begin
            $display("%%Error: corpus frame %0d has %0d bytes, header says %0d", frame.index,
                     frame.bytes.size(), frame.length);
            errors++;
          end
          frame.corpus_port = frame.desc.port;
          frame.port = port_t'(frame.corpus_port % CFG.num_ports);
          frame.desc.port = frame.port;
          frame.desc.tuple.port = port_t'(frame.desc.tuple.port % CFG.num_ports);
          corpus.push_back(frame);
        end
        default: begin
          fields = $sscanf(line, "%s %h", key, value);
          set_field(frame, key, value);
        end
      endcase
    end
    $fclose(file);
    if (corpus.size() == 0) begin
      $display("%%Error: no frames in %s", CorpusPath);
      errors++;
    end
  endtask

  // COMPARISON
  `define DIFF(field) \
    if (expected.field !== seen.field) \
      text = {text, $sformatf(" %s=%0h/%0h", `"field`", expected.field, seen.field)};

  function automatic string desc_diff(hdr_desc_t expected, hdr_desc_t seen);
    string text;
    text = "";
    `DIFF(port)
    `DIFF(cls)
    `DIFF(vlan_count)
    `DIFF(outer_vid)
    `DIFF(ipv6)
    `DIFF(l3_offset)
    `DIFF(l4_offset)
    `DIFF(payload_offset)
    `DIFF(ip_len)
    `DIFF(payload_len)
    `DIFF(ip_proto)
    `DIFF(ip_id)
    `DIFF(more_frags)
    `DIFF(frag_offset)
    `DIFF(tuple.port)
    `DIFF(tuple.vlan_id)
    `DIFF(tuple.ipv6)
    `DIFF(tuple.remote_addr)
    `DIFF(tuple.local_addr)
    `DIFF(tuple.remote_port)
    `DIFF(tuple.local_port)
    `DIFF(tcp.seq)
    `DIFF(tcp.ack)
    `DIFF(tcp.word4)
    `DIFF(tcp.data_offset)
    `DIFF(tcp.flags)
    `DIFF(tcp.window)
    `DIFF(tcp.urgent)
    `DIFF(tcp.mss_valid)
    `DIFF(tcp.mss)
    `DIFF(tcp.wscale_valid)
    `DIFF(tcp.wscale)
    `DIFF(tcp.sack_ok)
    `DIFF(tcp.ts_valid)
    `DIFF(tcp.ts_val)
    `DIFF(tcp.ts_ecr)
    `DIFF(tcp.sack_count)
    for (int block = 0; block < 4; block++) begin
      `DIFF(tcp.sack[block].left)
      `DIFF(tcp.sack[block].right)
    end
    `DIFF(tcp.option_error)
    return text;
  endfunction

  function automatic string verdict_diff(verdict_t expected, verdict_t seen);
    string text;
    text = "";
    `DIFF(frame_len)
    `DIFF(fcs_ok)
    `DIFF(ip_csum_ok)
    `DIFF(l4_csum_ok)
    `DIFF(len_ok)
    `DIFF(truncated)
    `DIFF(mac_error)
    `DIFF(l4_sum)
    return text;
  endfunction

  `undef DIFF

  // The SV model must agree with the corpus before the parser is judged against it.
  task automatic check_model(corpus_frame frame);
    hdr_desc_t   model_desc;
    verdict_t    model_verdict;
    parse_care_t model_care;
    hdr_desc_t   corpus_desc;
    verdict_t    corpus_verdict;
    string       text;

    parse_frame(frame.bytes, frame.port, frame.error, model_desc, model_verdict, model_care);
    corpus_desc = frame.desc;
    corpus_verdict = frame.verdict;
    apply_care(model_desc, model_verdict, frame.care);
    apply_care(corpus_desc, corpus_verdict, frame.care);
    text = {desc_diff(corpus_desc, model_desc), verdict_diff(corpus_verdict, model_verdict)};
    if (model_care != frame.care) text = {text, $sformatf(" care=%b/%b", frame.care, model_care)};
    if (text != "") begin
      $display("%%Error: MODEL frame %0d %s: corpus/model%s", frame.index, frame.name, text);
      model_errors++;
    end
  endtask

  function automatic void parser_failure(corpus_frame frame, string what, string text);
    $display("%%Error: PARSER frame %0d %s (%0d bytes, port %0d) %s expected/seen:%s", frame.index,
             frame.name, frame.length, frame.port, what, text);
    if (!failed_frame.exists(frame.index)) parser_cases++;
    failed_frame[frame.index] = 1;
    errors++;
  endfunction

  // MONITOR
  always @(posedge clk_i) begin
    corpus_frame frame;
    hdr_desc_t   expected_desc;
    hdr_desc_t   seen_desc;
    verdict_t    expected_verdict;
    verdict_t    seen_verdict;
    string       text;

    cycle++;
    in_fire = rst_ni && in_valid && in_ready;
    if (!rst_ni) begin
      if (in_ready || out_valid || hdr_valid || verdict_valid) begin
        $display(
            "%%Error: handshake signal asserted in reset (in_ready %b out %b hdr %b verdict %b)",
            in_ready, out_valid, hdr_valid, verdict_valid);
        errors++;
      end
    end else begin
      if (in_fire) begin
        beat_expect.push_back(in_beat);
        if (in_beat.last) last_beat_cycle.push_back(cycle);
      end

      if (out_valid && out_ready) begin
        if (beat_expect.size() == 0) begin
          $display("%%Error: output beat with no input beat outstanding");
          errors++;
        end else begin
          if (out_beat.beat !== beat_expect[0]) begin
            $display("%%Error: output beat %0d differs: expected %h seen %h", beats_checked,
                     beat_expect[0], out_beat.beat);
            errors++;
          end
          void'(beat_expect.pop_front());
          beats_checked++;
        end
      end

      if (hdr_valid && hdr_ready) begin
        if (hdr_expect.size() == 0) begin
          $display("%%Error: descriptor with no frame outstanding: %p", hdr);
          errors++;
        end else begin
          frame = hdr_expect.pop_front();
          expected_desc = frame.desc;
          seen_desc = hdr;
          expected_verdict = '0;
          seen_verdict = '0;
          apply_care(expected_desc, expected_verdict, frame.care);
          apply_care(seen_desc, seen_verdict, frame.care);
          text = desc_diff(expected_desc, seen_desc);
          if (text != "") parser_failure(frame, "descriptor", text);
          hdr_checked++;
        end
      end

      if (verdict_valid && verdict_ready) begin
        if (verdict_expect.size() == 0) begin
          $display("%%Error: verdict with no frame outstanding: %p", verdict);
          errors++;
        end else begin
          frame = verdict_expect.pop_front();
          expected_desc = '0;
          seen_desc = '0;
          expected_verdict = frame.verdict;
          seen_verdict = verdict;
          apply_care(expected_desc, expected_verdict, frame.care);
          apply_care(seen_desc, seen_verdict, frame.care);
          text = verdict_diff(expected_verdict, seen_verdict);
          if (text != "") parser_failure(frame, "verdict", text);
          verdict_checked++;
          if (last_beat_cycle.size() != 0) begin
            if (cycle - last_beat_cycle[0] > max_latency) max_latency = cycle - last_beat_cycle[0];
            if (!stall_mode && cycle - last_beat_cycle[0] > VerdictLatency) begin
              parser_failure(
                  frame, "verdict latency", $sformatf(
                  " cycles after last beat=%0d/%0d", VerdictLatency, cycle - last_beat_cycle[0]));
            end
            void'(last_beat_cycle.pop_front());
          end else begin
            $display("%%Error: verdict for frame %0d before its last beat", frame.index);
            errors++;
          end
        end
      end
    end

    if (cycle > WatchdogCycles) begin
      $display("%%Error: watchdog after %0d cycles (%0d descriptors, %0d verdicts checked)", cycle,
               hdr_checked, verdict_checked);
      $display("TEST FAILED");
      $finish;
    end
  end

  // DOWNSTREAM READY
  always @(negedge clk_i) begin
    if (stall_mode) begin
      out_ready <= ($urandom_range(99) < 70);
      hdr_ready <= ($urandom_range(99) < 60);
      verdict_ready <= ($urandom_range(99) < 60);
    end else begin
      out_ready <= 1'b1;
      hdr_ready <= 1'b1;
      verdict_ready <= 1'b1;
    end
  end

  // DRIVER
  function automatic beat_t make_beat(corpus_frame frame, int offset);
    beat_t beat;
    int    count;
    count = frame.length - offset;
    if (count > BeatBytes) count = BeatBytes;
    for (int i = 0; i < BeatBytes / 4; i++) beat.data[32*i+:32] = $urandom();
    for (int i = 0; i < count; i++) beat.data[8*i+:8] = frame.bytes[offset+i];
    beat.bytes = 6'(count);
    beat.first = (offset == 0);
    beat.last  = (offset + count == frame.length);
    beat.error = beat.last && frame.error;
    beat.port  = frame.port;
    return beat;
  endfunction

  task automatic send_frame(corpus_frame frame, int reset_beat, logic after_reset);
    int beat_index;
    int stalls;
    int reset_stalls;
    hdr_expect.push_back(frame);
    verdict_expect.push_back(frame);
    beat_index = 0;
    stalls = 0;
    reset_stalls = 0;
    for (int offset = 0; offset < frame.length; offset += BeatBytes) begin
      if (beat_index == reset_beat) begin
        pulse_reset();
        return;
      end
      in_valid <= 1'b1;
      in_beat  <= make_beat(frame, offset);
      forever begin
        @(negedge clk_i);
        if (frame.line_rate) line_rate_cycles++;
        if (in_fire) break;
        if (frame.line_rate) line_rate_stalls++;
        if (after_reset && beat_index == 0) reset_stalls++;
        else stalls++;
      end
      if (frame.line_rate) line_rate_beats++;
      beat_index++;
    end
    input_stalls += stalls;
    if (reset_stalls != 0) begin
      $display("note: first beat after reset waited %0d cycles for in_ready", reset_stalls);
      reset_wait = reset_stalls;
    end
    if (!stall_mode && stalls != 0) begin
      parser_failure(frame, "in_ready with every downstream ready high", $sformatf(
                     " stall cycles=0/%0d", stalls));
    end
  endtask

  // Reset in mid-frame for three cycles. Everything in flight is lost, and the next frame starts in
  // the first cycle after reset.
  task automatic pulse_reset();
    in_valid <= 1'b0;
    rst_ni   <= 1'b0;
    repeat (3) @(negedge clk_i);
    hdr_flushed += hdr_expect.size();
    verdict_flushed += verdict_expect.size();
    hdr_expect.delete();
    verdict_expect.delete();
    beat_expect.delete();
    last_beat_cycle.delete();
    rst_ni <= 1'b1;
  endtask

  int unsigned seed;
  int reset_frame;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    stall_mode = $test$plusargs("stall");
    reset_mode = $test$plusargs("reset");
    errors = 0;
    model_errors = 0;
    parser_cases = 0;
    cycle = 0;
    in_fire = 1'b0;
    max_latency = 0;
    reset_wait = 0;
    hdr_flushed = 0;
    verdict_flushed = 0;
    in_valid = 1'b0;
    in_beat = '0;
    out_ready = 1'b0;
    hdr_ready = 1'b0;
    verdict_ready = 1'b0;

    load_corpus();
    foreach (corpus[i]) check_model(corpus[i]);
    $display("corpus: %0d frames, %0d model mismatches, build %s", corpus.size(), model_errors,
             (BUILD == 0) ? "CFG_100G" : "CFG_4X25G");
    reset_frame = -1;
    if (reset_mode) begin
      reset_frame = 150 + int'($urandom_range(40));
      while (corpus[reset_frame].length <= BeatBytes) reset_frame++;
    end

    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;
    foreach (corpus[i]) begin
      if (!corpus[i].back_to_back && i != 0 && i != reset_frame + 1) begin
        in_valid <= 1'b0;
        repeat ($urandom_range(3)) @(negedge clk_i);
      end
      send_frame(corpus[i], (i == reset_frame) ? 1 : -1, i == 0 || i == reset_frame + 1);
    end
    in_valid <= 1'b0;

    fork
      wait (hdr_expect.size() == 0 && verdict_expect.size() == 0 && beat_expect.size() == 0);
      repeat (DrainCycles) @(negedge clk_i);
    join_any
    disable fork;
    repeat (10) @(negedge clk_i);

    if (hdr_expect.size() != 0 || verdict_expect.size() != 0 || beat_expect.size() != 0) begin
      $display("%%Error: outstanding at the end: %0d descriptors, %0d verdicts, %0d beats",
               hdr_expect.size(), verdict_expect.size(), beat_expect.size());
      errors++;
    end
    if (reset_mode && hdr_flushed == 0) begin
      $display("%%Error: the mid-traffic reset did not take place");
      errors++;
    end
    if (hdr_checked + hdr_flushed != corpus.size() || verdict_checked + verdict_flushed != corpus.size()) begin
      $display(
          "%%Error: %0d descriptors and %0d verdicts for %0d frames (%0d and %0d lost to reset)",
          hdr_checked, verdict_checked, corpus.size(), hdr_flushed, verdict_flushed);
      errors++;
    end
    if (!stall_mode && line_rate_stalls != 0) begin
      $display("%%Error: line-rate section stalled %0d cycles", line_rate_stalls);
      errors++;
    end
    $display("frames %0d, descriptors %0d, verdicts %0d, beats %0d, input stall cycles %0d",
             corpus.size(), hdr_checked, verdict_checked, beats_checked, input_stalls);
    $display("line-rate section: %0d beats in %0d cycles, %0d stall cycles", line_rate_beats,
             line_rate_cycles, line_rate_stalls);
    $display("verdict latency max %0d cycles after the last beat", max_latency);
    $display("first access after reset waited %0d cycles", reset_wait);
    $display("parser failures in %0d frames, model mismatches %0d, errors %0d", parser_cases,
             model_errors, errors);
    if (errors == 0 && model_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
