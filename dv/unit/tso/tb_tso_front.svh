  // SEGMENTS THAT A REPORT ENTERED BEFORE THEIR DECISION
  // Frames decided before a report can still start after it, but only the
  // frames streaming or prepared at that time. Counted in cycles with the
  // path's output ready, that is at most one frame of 283 beats ahead, a full
  // output queue and the six cycles of preparation, so any frame that starts
  // UnaToFrameReady such cycles after a report must not hold a byte below it.
  localparam int UnaToFrameReady = 400;

  longint ready_cycles     [2];
  longint first_ready      [2];  // ready cycles at the first beat of the frame being collected
  longint una_ready_at     [int];
  seq_t   una_last         [int];
  int     front_checked = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      una_ready_at.delete();
      una_last.delete();
    end else begin
      if (out_ready) ready_cycles[0]++;
      if (retx_out_ready) ready_cycles[1]++;
      if (out_valid && out_ready && out_beat.first) first_ready[0] = ready_cycles[0];
      if (retx_out_valid && retx_out_ready && retx_out_beat.first) first_ready[1] = ready_cycles[1];
      if (una_valid) begin
        una_last[int'(una_conn.id)] = una_seq;
        una_ready_at[int'(una_conn.id)] = ready_cycles[retx_conn.exists(int'(una_conn.id))];
      end
    end
  end

  function automatic void check_front(int c, bit on_retx, seq_t seq, int payload);
    if (!una_last.exists(c) || $signed(una_last[c] - seq) <= 0) return;
    front_checked++;
    if (first_ready[on_retx] - una_ready_at[c] > UnaToFrameReady)
      fail($sformatf(
           "connection %0d: segment 0x%h to 0x%h starts %0d ready cycles after snd_una 0x%h was reported",
           c,
           seq,
           seq + 32'(payload),
           first_ready[on_retx] - una_ready_at[c],
           una_last[c]
           ));
  endfunction

  // Segments wait whole in the buffer behind a stopped output while reports
  // step into them, ahead of two long frames of another connection that were
  // decided before. The output then opens and the reports go on while the
  // segments leave.
  task automatic phase_front();
    int   trimmed_before;
    seq_t base;
    $display("phase front");
    trimmed_before = frames_trimmed;
    for (int round = 0; round < 2; round++) begin
      int ahead;
      int target;
      ahead  = round == 0 ? 97 : 98;
      target = round == 0 ? 98 : 97;
      set_traffic(0, 100, 100, 100, 533, 0);
      install(97, 1, 1, 1, 8920, 20, 0);
      install(98, 0, 0, 1, 1460, 20, 0);
      add_grant(ahead, 2 * int'(conns[ahead].ctx.mss));
      base = conns[target].next_seq;
      add_grant(target, 6 * int'(conns[target].ctx.mss) + 700);
      repeat (3000) @(posedge clk);

      // Inside the first segment, then further inside it two cycles later,
      // then into the third past the second
      report_una(target, base + 32'd1001);
      report_una(target, base + 32'd1334);
      repeat (700) @(posedge clk);
      report_una(target, base + 2 * 32'(conns[target].ctx.mss) + 32'd77);
      repeat (700) @(posedge clk);
      set_traffic(100, 100, 100, 100, 533, 0);

      // Reports land while the frames ahead of them stream
      repeat (400) @(posedge clk);
      report_una(target, base + 3 * 32'(conns[target].ctx.mss) + 32'd2);
      repeat (200) @(posedge clk);
      report_una(target, base + 4 * 32'(conns[target].ctx.mss) + 32'd513);
      wait_drained("front trims");
      $display("  round %0d: %0d segments started at a report inside them", round,
               frames_trimmed - trimmed_before);
      if (frames_trimmed == trimmed_before) fail("front phase: no segment started at a report");
      trimmed_before = frames_trimmed;
    end
    $display("  %0d frames checked against the last report", front_checked);
  endtask
