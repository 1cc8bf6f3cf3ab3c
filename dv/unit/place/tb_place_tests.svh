// Directed and random cases of the placement testbench, included in tb_place.

// Bursts of a ring still waiting for their write response
function automatic int writes_open(longint base, int ring_log2);
  int count;
  count = 0;
  foreach (b_queue[0][i]) begin
    if (b_queue[0][i].addr >= base && b_queue[0][i].addr < base + (longint'(1) << ring_log2))
      count++;
  end
  foreach (open_bursts[0][i]) begin
    longint addr;
    addr = longint'(open_bursts[0][i].req.addr);
    if (addr >= base && addr < base + (longint'(1) << ring_log2)) count++;
  end
  return count;
endfunction

function automatic logic [31:0] at(int c, int offset);
  return model[c].irs + 1 + 32'(offset);
endfunction

task automatic finish_case(string where, int unsigned extra = 400);
  wait_idle(extra);
  check_settled(where);
  check_buffers(where);
endtask

// Waits until a connection has reached a stream offset
task automatic wait_rcv(int c, int offset);
  while (seq_diff(model[c].rcv_nxt, at(c, offset)) < 0) @(posedge clk);
endtask

task automatic test_inorder();
  int conns[$];
  install(3, 16, 32'h1000_0000 - 7);
  conns = '{3};
  stream(conns, 30000, 1, 1460);
  finish_case("cut-through");
  spec_percent = 0;
  stream(conns, 45000, 1, 1460);
  finish_case("in-order jobs");
  spec_percent = 60;
  stream(conns, 90000, 1, 9000);
  finish_case("mixed sizes");
endtask

task automatic test_alternate();
  int conns[$];
  for (int c = 5; c < 9; c++) install(c, 16, $urandom());
  conns = '{5, 6, 7, 8};
  stream(conns, 20000, 1, 1460);
  finish_case("alternating");
  // Back to back on one connection, then strict alternation of two
  for (int i = 0; i < 40; i++) send_next(5, $urandom_range(200, 1));
  finish_case("back to back");
  for (int i = 0; i < 40; i++) send_next(6 + i % 2, $urandom_range(200, 1));
  finish_case("two alternating");
endtask

// Unloaded single segments: last beat to completion write
task automatic test_latency();
  install(4, 16, 32'hFFFF_F000);
  probe_conn = 4;
  for (int i = 0; i < 30; i++) begin
    send(4, model[4].next_send, $urandom_range(1460, 1), 1'b0, 1'b1, 1'b1);
    model[4].next_send = frame_queue[$].seq + 32'(frame_queue[$].len);
    finish_case("latency", 150);
  end
  if (latency_count != 30) fail($sformatf("latency measured %0d times", latency_count));
  if (latency_max > 64)
    fail($sformatf("last beat to completion write took %0d cycles", latency_max));
  $display("latency: worst %0d cycles over %0d segments", latency_max, latency_count);
endtask

// Unloaded segments of 64 to 9,018-byte frames, each sent 200 to 800 cycles after the previous one
// completed. Write responses come 16 cycles after the last data beat of their burst. With paced set,
// beats come at 100 Gb/s and header events come 10 cycles after the fourth beat, as late as the top
// level delivers them to placement.
task automatic test_latency_large(bit paced);
  if (paced) begin
    beat_milli = 1365;
    spec_delay = 10;
  end
  install(4, 20, 32'hFFFF_0000);
  probe_conn = 4;
  for (int i = 0; i < 48; i++) begin
    send(4, model[4].next_send, $urandom_range(9018 - 58, 64 - 58), 1'b0, 1'b1, 1'b1);
    model[4].next_send = frame_queue[$].seq + 32'(frame_queue[$].len);
    while (latency_count != i + 1) @(posedge clk);
    repeat ($urandom_range(800, 200)) @(posedge clk);
  end
  finish_case("large latency", 150);
  if (latency_max > 64)
    fail($sformatf("last beat to completion write took %0d cycles", latency_max));
  $display("FIGURE latency_large: worst %0d cycles, mean %.1f over %0d segments, paced %0d",
           latency_max, real'(latency_total) / real'(latency_count), latency_count, paced);
endtask

// Three-beat frames back to back, above the line rate of 65-byte frames
task automatic test_linerate(int conn_count, int frames);
  int unsigned start;
  int unsigned sent_before;
  for (int c = 0; c < conn_count; c++) install(c, 16, $urandom());
  sent_before = frames_sent;
  start = cycle;
  for (int i = 0; i < frames; i++) begin
    int c;
    c = conn_count == 1 ? 0 : $urandom_range(conn_count - 1);
    while (frame_queue.size() > 4) @(posedge clk);
    send_next(c, header_bytes == 54 ? 6 : $urandom_range(8, 1));
  end
  while (frames_sent - sent_before < frames) @(posedge clk);
  $display("line rate: %0d frames over %0d connections in %0d cycles", frames, conn_count,
           cycle - start);
  finish_case("line rate", 2000);
  if (inorder_jobs != 0) fail($sformatf("%0d frames were not speculated", inorder_jobs));
endtask

// Four streams, one a port, each at 25 Gb/s with frames of 64 to 9,018 bytes, against host memory
// that is 90% ready and answers writes after 4 to 40 cycles. Small frames queue behind the jumbo
// frames of the other ports, which must never cost a rollback.
task automatic test_linerate_ports(int frames);
  int unsigned start;
  int unsigned elapsed;
  int unsigned sent_before;
  int unsigned finished;
  int payload_max;
  real load;
  ingress_ports = MaxPorts;
  axi_ready_percent = 90;
  b_latency_min = 4;
  b_latency_max = 40;
  payload_max = 9018 - int'(header_bytes) - 4;
  finished = 0;
  for (int c = 0; c < MaxPorts; c++) install(c, 16, $urandom());
  sent_before = frames_sent;
  start = cycle;
  // One generator a port keeps a frame waiting behind the one on the wire
  for (int c = 0; c < MaxPorts; c++) begin
    fork
      automatic int k = c;
      begin
        for (int i = 0; i < frames / MaxPorts; i++) begin
          int len;
          randcase
            2: len = $urandom_range(64, 1);
            1: len = $urandom_range(1460, 65);
            1: len = $urandom_range(payload_max, 1461);
          endcase
          while (port_backlog[k] != 0 || frame_queue.size() != 0 || seq_diff(
              model[k].credit + (32'd1 << model[k].ring_log2), model[k].next_send
          ) < len)
            @(posedge clk);
          send_next(k, len);
          @(posedge clk);
        end
        finished++;
      end
    join_none
  end
  while (finished < MaxPorts || frames_sent - sent_before < frames / MaxPorts * MaxPorts)
    @(posedge clk);
  elapsed = cycle - start;
  load = 0.0;
  for (int p = 0; p < MaxPorts; p++)
    load += real'(port_busy[p]) / real'(port_done[p] - longint'(start) * 1000);
  load = load / MaxPorts;
  $display("four ports: %0d frames in %0d cycles, mean port load %.1f%%, %0d in-order jobs",
           frames_sent - sent_before, elapsed, 100.0 * load, inorder_jobs);
  $display("peak use: %0d job slots, %0d issue places, %0d bursts", jobs_peak, queue_peak,
           bursts_peak);
  finish_case("four ports", 4000);
  if (rollbacks != 0) fail($sformatf("%0d rollbacks at line rate", rollbacks));
  if (load < 0.9) fail("the ports were not kept at line rate");
endtask

// One connection's frames arrive on two ports at once, a 8,948-byte segment on port 0 and the three
// segments behind it on port 1, while connections 2 and 3 keep their ports at line rate with small
// segments. Their jobs must overtake the held jobs of the first connection, so none is rolled back.
task automatic test_two_ports(int rounds);
  int a;
  int conns[$];
  ingress_ports = MaxPorts;
  axi_ready_percent = 90;
  b_latency_min = 4;
  b_latency_max = 40;
  a = 0;
  install(a, 16, $urandom());
  conns = '{2, 3};
  foreach (conns[i]) install(conns[i], 16, $urandom());
  generators_stop = 1'b0;
  foreach (conns[i]) begin
    fork
      automatic int k = conns[i];
      while (!generators_stop) begin
        if (port_backlog[k] == 0 && seq_diff(
                model[k].credit + (32'd1 << model[k].ring_log2), model[k].next_send
            ) >= 64) begin
          send_next(k, 64);
        end
        @(posedge clk);
      end
    join_none
  end
  for (int round = 0; round < rounds; round++) begin
    logic [31:0] jumbo_end;
    while (seq_diff(model[a].credit + (32'd1 << model[a].ring_log2), model[a].next_send) < 9300)
      @(posedge clk);
    jumbo_end = model[a].next_send + 32'd8948;
    send(a, model[a].next_send, 8948, 1'b0, 1'b1, 1'b1, -1, 0);
    repeat (60) @(posedge clk);
    for (int i = 0; i < 3; i++) send(a, jumbo_end + 32'(100 * i), 100, 1'b0, 1'b1, 1'b1, -1, 1);
    while (seq_diff(model[a].rcv_nxt, jumbo_end) < 0) @(posedge clk);
    repeat (100) @(posedge clk);
    model[a].next_send = model[a].rcv_nxt;
  end
  generators_stop = 1'b1;
  wait_idle(500);
  model[a].next_send = model[a].rcv_nxt;
  $display("two ports: %0d rollbacks, peaks of %0d job slots and %0d issue places", rollbacks,
           jobs_peak, queue_peak);
  finish_case("two ports", 3000);
  if (rollbacks != 0) fail($sformatf("two ports: %0d rollbacks", rollbacks));
endtask

// Connections 0 and 1 send 8,948-byte segments on ports 0 and 1, and eight connections a port send
// segments of 1 to 1,460 bytes beside them, every port at 25 Gb/s and host memory at line rate.
// Header events of the four ports then meet decisions and each other, and every frame must still be
// speculated, because a jumbo frame placed whole at its commit holds the issuer for its 18 bursts.
// The completion latency of the small connections is reported.
task automatic test_split(int frames_each);
  int port_conns[MaxPorts][$];
  int unsigned finished;
  ingress_ports = MaxPorts;
  finished = 0;
  for (int c = 0; c < 2; c++) install(c, 18, $urandom());
  for (int c = 4; c < 4 + 8 * MaxPorts; c++) begin
    install(c, 16, $urandom());
    port_conns[c%MaxPorts].push_back(c);
    watch_ends[c] = {};
  end
  for (int p = 0; p < MaxPorts; p++) begin
    fork
      automatic int k = p;
      begin
        int sent;
        sent = 0;
        while (sent < frames_each) begin
          int c;
          int len;
          if (k < 2 && $urandom_range(8) == 0) begin
            c = k;
            len = 8948;
          end else begin
            c = port_conns[k][$urandom_range(port_conns[k].size() - 1)];
            len = $urandom_range(1460, 1);
          end
          while (port_backlog[k] != 0 || seq_diff(
              model[c].credit + (32'd1 << model[c].ring_log2), model[c].next_send
          ) < len)
            @(posedge clk);
          send_next(c, len);
          sent++;
          @(posedge clk);
        end
        finished++;
      end
    join_none
  end
  while (finished < MaxPorts) @(posedge clk);
  finish_case("split", 4000);
  $display("split: %0d rollbacks, %0d in-order jobs, completion latency of the small connections worst %0d, mean %.1f over %0d segments, %0d over 64 cycles",
           rollbacks, inorder_jobs, watch_worst, real'(watch_total) / real'(watch_samples), watch_samples,
           watch_over);
  if (rollbacks != 0) fail($sformatf("split: %0d rollbacks", rollbacks));
  if (inorder_jobs != 0) fail($sformatf("split: %0d frames were not speculated", inorder_jobs));
  if (watch_samples < 2000) fail($sformatf("split: %0d latency samples", watch_samples));
endtask

// A segment fills the hole below an island while the issue queue holds 15 jobs behind write
// responses that are held back, so the segment gets the last place and its drain finds none. The
// rollback goes to the segment's end, below the ACK request the decision carried for the island's
// end. A duplicate then asks for an immediate ACK at the rollback point, which must leave although
// the peer sends nothing above it yet.
task automatic test_drain_ack();
  int c;
  int others[$];
  int conns[$];
  int turn;
  int unsigned refused_before;
  int unsigned old_before;
  int unsigned start;
  islands_on = 1'b1;
  reject_acks = 1'b1;
  c = 90;
  install(c, 16, 32'h0123_4000);
  for (int o = 100; o < 104; o++) begin
    install(o, 16, $urandom());
    others.push_back(o);
  end
  send(c, at(c, 0), 1000);
  send_island(c, 2000, 5000, 1000, 1000);
  wait_idle(300);

  // Fill the issue queue to one place short of full
  hold_b = 1'b1;
  turn = 0;
  while (32'(dut.issue_count) != flt_place_pkg::IssueDepth - 1) begin
    if (frames_sent > 400) begin
      fail("drain ACK: the issue queue did not fill");
      return;
    end
    send(others[turn], model[others[turn]].next_send, 64, 1'b0, 1'b1, 1'b1);
    model[others[turn]].next_send += 32'd64;
    turn = (turn + 1) % others.size();
    wait_idle(20);
  end

  refused_before = drains_refused;
  send(c, at(c, 1000), 1000, 1'b0, 1'b1, 1'b1);
  wait_idle(100);
  if (drains_refused != refused_before + 1) fail("drain ACK: the drain found job room");
  hold_b = 1'b0;
  wait_idle(300);
  if (model[c].rcv_nxt != at(c, 2000))
    fail($sformatf("drain ACK: rolled back to %0d", model[c].rcv_nxt - at(c, 0)));

  // A duplicate asks for the ACK at the rollback point
  old_before = old_segments;
  send(c, at(c, 0), 500, 1'b0, 1'b0, 1'b1);
  while (old_segments == old_before) @(posedge clk);
  start = cycle;
  while (model[c].request_open && cycle - start < 500) @(posedge clk);
  if (model[c].request_open)
    fail($sformatf("drain ACK: no ACK at %0d after the rollback, last ACK %0d",
                   model[c].rcv_nxt - at(c, 0), model[c].last_ack - at(c, 0)));

  model[c].next_send = model[c].rcv_nxt;
  conns = '{c};
  stream(conns, 8000, 100, 1460);
  finish_case("drain ACK");
endtask

// A drain waits 3,000 cycles for its descriptor fence while two other connections stream at the
// line rate. Their jobs must pass the waiting chain job, so none of them is rolled back.
task automatic test_drain_wait();
  int c;
  int conns[$];
  int unsigned rollbacks_before;
  islands_on = 1'b1;
  c = 95;
  install(c, 16, 32'h0456_8000);
  install(96, 16, $urandom());
  install(97, 16, $urandom());
  send(c, at(c, 0), 1000);
  send_island(c, 2000, 6000, 1000, 1000);
  wait_idle(300);
  rollbacks_before = rollbacks;
  fence_hold = 3000;
  send(c, at(c, 1000), 1000);
  conns = '{96, 97};
  stream(conns, 200_000, 100, 1460);
  finish_case("drain wait", 4000);
  if (model[c].confirmed != at(c, 6000)) fail("drain wait: the chain was not placed");
  if (rollbacks != rollbacks_before)
    fail($sformatf("drain wait: %0d rollbacks behind the waiting chain", rollbacks - rollbacks_before));
endtask

// P2: a retransmission that was not speculated commits ahead of a corrupt speculated frame
task automatic test_p2();
  int c;
  c = 10;
  install(c, 16, 32'h7FFF_FFF0);
  send(c, at(c, 0), 2000);
  model[c].next_send = at(c, 2000);
  finish_case("P2 setup");
  commit_extra = 60;
  send(c, at(c, 1000), 2000, 1'b0, 1'b0);
  send(c, at(c, 2000), 1000, 1'b1, 1'b1);
  wait_idle(300);
  commit_extra = 0;
  model[c].next_send = model[c].rcv_nxt;
  finish_case("P2");
  if (model[c].rcv_nxt != at(c, 3000)) fail("P2 stream did not reach 3000");
  // The same with a clean speculated frame that overlaps the retransmission: its stale job must not
  // be the one that completes it
  commit_extra = 60;
  send(c, at(c, 2000), 2000, 1'b0, 1'b0);
  send(c, at(c, 3000), 2000, 1'b0, 1'b1);
  wait_idle(300);
  commit_extra = 0;
  model[c].next_send = model[c].rcv_nxt;
  finish_case("P2 overlap");
  if (model[c].rcv_nxt != at(c, 5000)) fail("P2 overlap stream did not reach 5000");
endtask

// P3: a corrupt frame rejected, a stale retransmission and a new speculation, with a digest range
task automatic test_p3();
  int c;
  int conns[$];
  c = 11;
  install(c, 16, 32'h0000_0100);
  set_ranges(c, 1'b1, at(c, 0), at(c, 4000), 1'b0, 0, 0);
  send(c, at(c, 0), 1000);
  finish_case("P3 setup");
  send(c, at(c, 1000), 2000, 1'b1, 1'b1);
  send(c, at(c, 0), 2000, 1'b0, 1'b0);
  send(c, at(c, 1000), 1000, 1'b0, 1'b1);
  wait_idle(300);
  model[c].next_send = model[c].rcv_nxt;
  conns = '{c};
  stream(conns, 4000, 100, 700);
  finish_case("P3");
  if (!model[c].range_done[0] || model[c].range_late[0]) fail("P3 digest not reported");
endtask

// P4 and P5: double-bit buffer errors after and before the commit
task automatic test_read_errors();
  int c;
  int conns[$];
  c = 12;
  install(c, 16, 32'h2000_0000);
  conns = '{c};
  stream(conns, 3000, 100, 500);
  finish_case("read error setup");
  // Before its commit: the cut-through job finds the bad row and its commit rolls back
  send(c, model[c].next_send, 1000, 1'b0, 1'b1, 1'b1, 3);
  model[c].next_send += 1000;
  wait_idle(300);
  if (rollbacks != 1) fail($sformatf("P5: %0d rollbacks", rollbacks));
  model[c].next_send = model[c].rcv_nxt;
  stream(conns, 8000, 100, 500);
  finish_case("P5");
  // After its commit: an in-order job reads the bad row
  send(c, model[c].next_send, 1000, 1'b0, 1'b0, 1'b1, 2);
  model[c].next_send += 1000;
  wait_idle(300);
  if (rollbacks != 2) fail($sformatf("P4: %0d rollbacks", rollbacks));
  model[c].next_send = model[c].rcv_nxt;
  stream(conns, 12000, 100, 500);
  finish_case("P4");
endtask

// An uncorrectable row in the first burst of a committed job, then SLVERR on its second burst. Host
// memory may hold part of the failed write, so the connection must be paused with an ERROR
// completion, not only rolled back.
task automatic test_read_slverr();
  int c;
  int split;
  int conns[$];
  int unsigned fails_before;
  c = 17;
  install(c, 16, 32'h3000_0010);
  send(c, at(c, 0), 1000);
  finish_case("read and write error setup");
  split = 1000 + 512 - int'(ring_addr(c, at(c, 1000)) % 32);
  fault_addr.push_back(ring_addr(c, at(c, split)));
  fails_before = place_fails;
  send(c, at(c, 1000), 1400, 1'b0, 1'b0, 1'b1, 3);
  model[c].next_send = at(c, 2400);
  wait_idle(300);
  if (fault_addr.size() != 0) fail("read and write error: the second burst was not written");
  if (place_fails != fails_before + 1)
    fail($sformatf("read and write error: %0d EV_PLACE_FAIL", place_fails - fails_before));
  if (model[c].rcv_nxt != at(c, 1000)) fail("read and write error: rollback point");
  while (model[c].paused) @(posedge clk);
  model[c].next_send = model[c].rcv_nxt;
  conns = '{c};
  stream(conns, 5000, 100, 1000);
  finish_case("read and write error");
  if (model[c].errors_seen != 0) fail("read and write error: no ERROR completion");
endtask

// P6: SLVERR on the second burst of a committed segment inside a digest range
task automatic test_p6();
  int c;
  int split;
  int conns [$];
  c = 13;
  install(c, 16, 32'hFFFF_FFFF - 24);
  set_ranges(c, 1'b1, at(c, 0), at(c, 4000), 1'b0, 0, 0);
  send(c, at(c, 0), 1000);
  finish_case("P6 setup");
  // The first burst ends at the first 16-beat limit after 1000, which is 1512 when the ring is aligned
  split = 1000 + 512 - int'(ring_addr(c, at(c, 1000)) % 32);
  fault_addr.push_back(ring_addr(c, at(c, split)));
  send(c, at(c, 1000), 1000);
  model[c].next_send = at(c, 2000);
  wait_idle(100);
  while (model[c].paused) @(posedge clk);
  if (model[c].rcv_nxt != at(c, split))
    fail($sformatf("P6: rolled back to %0d", model[c].rcv_nxt - at(c, 0)));
  if (model[c].confirmed != at(c, split)) fail("P6: confirmed is not at the failed burst");
  conns = '{c};
  stream(conns, 4000, 100, 1000);
  finish_case("P6");
  if (model[c].errors_seen != 0) fail("P6: no ERROR completion");
  if (!model[c].range_done[0] || model[c].range_late[0]) fail("P6 digest not reported");
endtask

// P7: write responses 533 cycles late, every request immediate
task automatic test_p7();
  int c;
  int first_acks;
  c = 14;
  install(c, 16, 32'h1234_5678);
  b_latency_min = 533;
  b_latency_max = 533;
  for (int i = 0; i < 60; i++) begin
    while (frame_queue.size() > 2) @(posedge clk);
    send(c, model[c].next_send, 1000, 1'b0, 1'b1, 1'b1);
    model[c].next_send += 1000;
    repeat (40) @(posedge clk);
  end
  // One ACK leaves per write round trip, because newest becomes the next threshold
  first_acks = model[c].acks;
  if (first_acks < 3) fail($sformatf("P7: only %0d ACKs during the stream", first_acks));
  finish_case("P7", 1500);
  b_latency_min = 16;
  b_latency_max = 16;
endtask

// P8: SLVERR on a committed burst while later frames keep committing before the failure is taken
task automatic test_p8();
  int c;
  int conns[$];
  c = 15;
  install(c, 16, 32'h0000_0000);
  send(c, at(c, 0), 1000);
  finish_case("P8 setup");
  fault_addr.push_back(ring_addr(c, at(c, 1000)));
  cap_conn = c;
  cap_seq = at(c, 1000);
  other_ready_percent = 0;
  for (int i = 0; i < 6; i++) begin
    send(c, at(c, 1000 + 500 * i), 500);
  end
  model[c].next_send = at(c, 4000);
  repeat (600) @(posedge clk);
  other_ready_percent = 100;
  while (!model[c].paused) @(posedge clk);
  if (model[c].rcv_nxt != at(c, 1000)) fail("P8: rollback point");
  while (model[c].paused) @(posedge clk);
  cap_conn = -1;
  conns = '{c};
  stream(conns, 6000, 100, 800);
  finish_case("P8");
endtask

// P9: abort and reinstall with frames in flight and writes outstanding
task automatic test_p9();
  int c;
  int conns[$];
  logic [31:0] confirmed;
  longint old_base;
  c = 16;
  install(c, 16, 32'h4000_0000);
  b_latency_min = 150;
  b_latency_max = 250;
  for (int i = 0; i < 8; i++) send_next(c, 900);
  while (frames_sent < 4) @(posedge clk);
  old_gen[c] = model[c].gen;
  old_base   = model[c].ring_base;
  remove(c, confirmed);
  if (writes_open(old_base, model[c].ring_log2) != 0) fail("P9: remove completed with writes open");
  old_gen.delete(c);
  wait_idle(600);
  if (stale_seen == 0) fail("P9: nothing counted as stale");
  install(c, 16, 32'h5000_0000);
  b_latency_min = 16;
  b_latency_max = 16;
  conns = '{c};
  stream(conns, 10000, 100, 1460);
  finish_case("P9");
endtask

// Remove under load: one connection is removed and reinstalled four times while a second one
// streams, with write backpressure, slow responses and corrupt frames that cancel cut-through jobs.
// No write of the removed generation may be open when its remove completes.
task automatic test_remove_busy();
  int a;
  int b;
  int conns[$];
  logic [31:0] confirmed;
  longint old_base;
  a = 22;
  b = 23;
  install(a, 16, 32'h6000_0000);
  axi_ready_percent = 60;
  b_latency_min = 40;
  b_latency_max = 200;
  fork
    begin
      conns = '{a};
      stream(conns, 120000, 64, 1460, 5);
    end
    begin
      for (int round = 0; round < 4; round++) begin
        int sent;
        install(b, 16, 32'h7000_0000 + 32'(round) * 32'h0001_0000);
        for (int i = 0; i < 10; i++) send_next(b, $urandom_range(1460, 200), $urandom_range(9) == 0);
        sent = frames_sent;
        while (frames_sent < sent + 6) @(posedge clk);
        old_gen[b] = model[b].gen;
        old_base   = model[b].ring_base;
        remove(b, confirmed);
        if (writes_open(old_base, model[b].ring_log2) != 0)
          fail($sformatf("remove_busy: round %0d completed with writes open", round));
        old_gen.delete(b);
        repeat (200) @(posedge clk);
      end
    end
  join
  axi_ready_percent = 100;
  b_latency_min = 16;
  b_latency_max = 16;
  finish_case("remove_busy");
endtask

// DR2: a 9,018-byte frame placed cut-through whose FCS fails
task automatic test_dr2();
  int c;
  int conns[$];
  c = 17;
  install(c, 16, 32'h0BAD_0000);
  conns = '{c};
  stream(conns, 2000, 500, 1000);
  finish_case("DR2 setup");
  cap_conn = c;
  cap_seq  = model[c].rcv_nxt;
  send(c, model[c].rcv_nxt, 8948, 1'b1, 1'b1);
  wait_idle(400);
  cap_conn = -1;
  stream(conns, 20000, 8948, 8948);
  finish_case("DR2");
endtask

// DR4: SLVERR on a middle burst with an ACK pending, another connection running
task automatic test_dr4();
  int a;
  int b;
  int conns[$];
  a = 18;
  b = 19;
  install(a, 16, 32'h0000_1000);
  install(b, 16, 32'h0000_2000);
  send(a, at(a, 0), 3000, 1'b0, 1'b1, 1'b0);
  model[a].next_send = at(a, 3000);
  fault_addr.push_back(ring_addr(a, at(a, 1024)));
  conns = '{b};
  stream(conns, 20000, 100, 1460);
  // The segment had not committed when its burst failed, so confirmed was still at its start
  if (model[a].rcv_nxt != at(a, 0))
    fail($sformatf("DR4: rollback to %0d", model[a].rcv_nxt - at(a, 0)));
  if (rollbacks == 0) fail("DR4: no rollback");
  while (model[a].paused) @(posedge clk);
  conns = '{a, b};
  stream(conns, 30000, 100, 1460);
  finish_case("DR4");
  if (model[a].errors_seen != 0) fail("DR4: no ERROR completion");
endtask

// DR8: cut-through resumes after a reject
task automatic test_dr8();
  int c;
  int conns[$];
  int unsigned jobs_before;
  c = 20;
  install(c, 16, 32'h0000_3000);
  conns = '{c};
  stream(conns, 5000, 500, 1000);
  finish_case("DR8 setup");
  send(c, model[c].next_send, 800, 1'b1, 1'b1);
  wait_idle(100);
  jobs_before = inorder_jobs;
  stream(conns, 15000, 500, 1000);
  finish_case("DR8");
  if (inorder_jobs != jobs_before)
    fail($sformatf("DR8: %0d frames not speculated", inorder_jobs - jobs_before));
endtask

// ACK gate: delayed requests leave by the sweep, immediate ones as soon as confirmed
task automatic test_gate();
  localparam int unsigned FireBound = 40;  // cycles from the firing or the completion
  int c;
  int unsigned start;
  int fired;
  c = 21;
  install(c, 16, 32'h0000_4000);
  for (int i = 0; i < 10; i++) begin
    send(c, model[c].next_send, 300, 1'b0, 1'b1, 1'b0);
    model[c].next_send += 300;
  end
  wait_idle(10);
  start = cycle;
  while (model[c].request_open && cycle - start < 8 * Conns + 80) @(posedge clk);
  if (model[c].request_open) fail("delayed ACK not released within the sweep bound");
  send(c, model[c].next_send, 300, 1'b0, 1'b1, 1'b1);
  model[c].next_send += 300;
  wait_idle(10);
  start = cycle;
  while (model[c].request_open && cycle - start < 60) @(posedge clk);
  if (model[c].request_open) fail("immediate ACK late");

  // A delayed-ACK firing releases the ACK at the later of the firing and the completion, long
  // before the sweep comes round. Firings after and before the completion alternate.
  fired = 0;
  for (int i = 0; i < 12; i++) begin
    send(c, model[c].next_send, 300, 1'b0, 1'b1, 1'b0);
    model[c].next_send += 300;
    if (i % 2 == 1) fire_dack(c);
    start = cycle;
    while (model[c].confirmed != model[c].next_send && cycle - start < 20000) @(posedge clk);
    if (model[c].confirmed != model[c].next_send) fail("segment never completed");
    if (i % 2 == 0 && model[c].request_open) fire_dack(c);
    start = cycle;
    while (model[c].request_open && cycle - start < FireBound) @(posedge clk);
    if (model[c].request_open) fail($sformatf("delayed ACK %0d not released by its firing", i));
    else fired++;
  end
  if (fired != 12) fail("firings released too few delayed ACKs");
  finish_case("gate");
endtask

// Fired delayed ACKs whose confirmation meets other firings. The interface bounds each ACK by 120
// cycles plus 66 for every other due ACK after the later of its firing and its completion write.
task automatic test_gate_lost();
  localparam int unsigned Burst = 24;  // fired connections confirmed back to back
  localparam int unsigned Offsets = 16;  // firing offsets tried against one confirmation
  int victims[$];

  // Firings of every connection find their segments unconfirmed, then all confirmations come at
  // once and make the marked connections due faster than sweeps can follow
  hold_b = 1'b1;
  for (int i = 0; i < Burst; i++) begin
    install(40 + i, 16, $urandom());
    send(40 + i, model[40+i].next_send, 100, 1'b0, 1'b1, 1'b0);
    model[40+i].next_send += 100;
    victims.push_back(40 + i);
  end
  wait_idle(100);
  foreach (victims[i]) begin
    fire_dack(victims[i]);
    @(negedge clk);
  end
  repeat (100) @(posedge clk);
  check_fired_acks(victims, 120 + 66 * (Burst - 1), "burst");

  // A confirmation in the cycle of another connection's firing, tried at every offset
  for (int offset = 0; offset < Offsets; offset++) begin
    int c;
    c = 80 + 2 * offset;
    install(c, 16, $urandom());
    install(c + 1, 16, $urandom());
    hold_b = 1'b1;
    send(c, model[c].next_send, 100, 1'b0, 1'b1, 1'b0);
    model[c].next_send += 100;
    wait_idle(100);
    fire_dack(c);
    repeat (50) @(posedge clk);
    victims = '{c};
    fork
      begin
        repeat (offset) @(posedge clk);
        fire_dack(c + 1);
      end
      check_fired_acks(victims, 120, $sformatf("offset %0d", offset));
    join
  end
  finish_case("lost firings");
endtask

// Releases held write responses and checks that each connection's ACK follows its completion
task automatic check_fired_acks(int conns[$], int unsigned bound, string label);
  int open;
  open = conns.size();
  @(posedge clk);
  hold_b = 1'b0;
  foreach (conns[i]) begin
    automatic int c = conns[i];
    fork
      begin
        int unsigned start;
        start = cycle;
        while (model[c].confirmed != model[c].next_send && cycle - start < 20000) @(posedge clk);
        if (model[c].confirmed != model[c].next_send)
          fail($sformatf("%s: segment of %0d never completed", label, c));
        start = cycle;
        while (model[c].request_open && cycle - start < bound) @(posedge clk);
        if (model[c].request_open)
          fail($sformatf("%s: fired delayed ACK of %0d not released within %0d cycles", label, c,
                         bound));
        open--;
      end
    join_none
  end
  while (open != 0) @(posedge clk);
endtask

// Firing of the connection's delayed-ACK timer, as the connection pipeline passes it on
task automatic fire_dack(int c);
  @(negedge clk);
  dack_fire_valid = 1'b1;
  dack_fire_conn = conn_id_t'(c);
  @(negedge clk);
  dack_fire_valid = 1'b0;
endtask

// Ring wrap, 4 KiB splits and the credit window
task automatic test_wrap();
  int c;
  int conns[$];
  logic [31:0] window_end;
  c = 22;
  install(c, 12, 32'h0000_0F00);
  conns = '{c};
  stream(conns, 40000, 1, 1460);
  finish_case("wrap");
  c = 23;
  install(c, 14, 32'hFFFF_FF00);
  conns = '{c};
  stream(conns, 50000, 1000, 1460);
  finish_case("4 KiB splits");
  // Credits withheld: a frame past the window must not be written
  c = 24;
  install(c, 12, 32'h0000_0000);
  credits_off = 1'b1;
  send(c, at(c, 0), 1460);
  send(c, at(c, 1460), 1460);
  finish_case("window setup");
  window_end   = model[c].credit + 4096;
  forbidden_lo = ring_addr(c, window_end);
  forbidden_hi = forbidden_lo + 1460 - 1176;
  send(c, at(c, 2920), 1460);
  wait_idle(300);
  if (model[c].rcv_nxt != at(c, 2920)) fail("segment past the window accepted");
  forbidden_lo = 0;
  forbidden_hi = 0;
  credits_off  = 1'b0;
  credit_queue.push_back('{id: conn_id_t'(c), value: model[c].confirmed});
  model[c].next_send = model[c].rcv_nxt;
  conns = '{c};
  stream(conns, 20000, 500, 1460);
  finish_case("credit window");
endtask

// Digest ranges, one connection and two interleaved, and late ranges
task automatic test_digest();
  int conns[$];
  install(25, 16, 32'h0000_5000);
  install(26, 16, 32'hFFFF_0000);
  set_ranges(25, 1'b1, at(25, 100), at(25, 5000), 1'b1, at(25, 6000), at(25, 9000));
  set_ranges(26, 1'b1, at(26, 0), at(26, 7777), 1'b0, 0, 0);
  conns = '{25};
  stream(conns, 12000, 1, 1460);
  finish_case("digest");
  conns = '{25, 26};
  set_ranges(25, 1'b1, at(25, 11000), at(25, 15000), 1'b1, at(25, 20000), at(25, 21000));
  stream(conns, 24000, 1, 1460);
  finish_case("digest interleaved");
  for (int c = 25; c <= 26; c++) begin
    for (int k = 0; k < 2; k++) begin
      if (model[c].range_valid[k] && !model[c].range_done[k])
        fail($sformatf("digest %0d of %0d missing", k, c));
    end
  end
  if (!model[25].range_late[0]) fail("late range not flagged");
  if (model[25].range_late[1] || model[26].range_late[0]) fail("range flagged late");
  // A range that ends at or below written is reported late at once
  set_ranges(26, 1'b1, at(26, 100), at(26, 500), 1'b0, 0, 0);
  finish_case("digest behind written");
  if (!model[26].range_done[0] || !model[26].range_late[0])
    fail("range behind written not reported late at once");
endtask

// Random traffic with corrupt frames, faults, read errors and backpressure everywhere
task automatic test_random(int unsigned bytes_each);
  int conns[$];
  for (int c = 30; c < 36; c++) begin
    install(c, $urandom_range(16, 12), $urandom());
    conns.push_back(c);
  end
  axi_ready_percent = 70;
  read_ready_percent = 70;
  free_ready_percent = 60;
  ack_ready_percent = 50;
  other_ready_percent = 50;
  b_latency_min = 10;
  b_latency_max = 90;
  spec_percent = 80;
  fault_percent = 3;
  cons_delay = 3;
  fork
    begin
      while (seq_diff(
          model[30].rcv_nxt, model[30].irs + 1
      ) < int'(bytes_each)) begin
        repeat ($urandom_range(3000, 500)) @(posedge clk);
        if (frame_queue.size() < 4)
          send(31, model[31].next_send, 900, 1'b0, 1'b1, 1'b1, $urandom_range(14, 1));
      end
    end
  join_none
  stream(conns, bytes_each, 1, 3000, 5);
  fault_percent = 0;
  finish_case("random", 2000);
  foreach (conns[i]) if (model[conns[i]].errors_seen != 0) fail("ERROR completion missing");
endtask

// Reset in the middle of traffic, with a command presented in the first cycle after it
task automatic test_reset();
  int conns[$];
  place_ctx_cmd_t command;
  for (int c = 40; c < 43; c++) begin
    install(c, 16, $urandom());
    conns.push_back(c);
  end
  fork
    stream(conns, 1_000_000, 1, 1460);
  join_none
  repeat (3000) @(posedge clk);
  @(negedge clk);
  rst_ni = 1'b0;
  reset_epoch++;
  stop_traffic = 1'b1;
  repeat (3) @(posedge clk);
  stop_traffic = 1'b0;
  frame_queue.delete();
  commit_queue.delete();
  other_queue.delete();
  credit_queue.delete();
  fault_addr.delete();
  model.delete();
  request_limits.delete();
  island_valid.delete();
  head_fence.delete();
  reset_buffers();
  memory.delete();
  @(negedge clk);
  // Install on the first cycle after the release; it must wait for the context clear
  model[40] = '{default: 0};
  model[40].gen = 7;
  command = '0;
  command.op = PCTX_INSTALL;
  command.conn = '{gen: 4'd7, id: conn_id_t'(40)};
  command.ring_base = RingArea + longint'(40) * (longint'(1) << 30);
  command.ring_log2 = 5'd16;
  command.irs = 32'h100;
  command.rcv_nxt = 32'h101;
  command.credit = 32'h101;
  ctx_valid = 1'b1;
  ctx = command;
  rst_ni = 1'b1;
  @(posedge clk);
  if (ctx_ready) fail("command taken in the first cycle after reset");
  do @(posedge clk); while (!(ctx_valid && ctx_ready));
  if (!init_done) fail("command taken before the context clear");
  @(negedge clk);
  ctx_valid = 1'b0;
  while (!ctx_done) @(posedge clk);
  model[40] = '{default: 0};
  model[40].installed = 1'b1;
  model[40].gen = 7;
  model[40].irs = 32'h100;
  model[40].rcv_nxt = 32'h101;
  model[40].next_send = 32'h101;
  model[40].confirmed = 32'h101;
  model[40].verified = 32'h101;
  model[40].last_ack = 32'h101;
  model[40].newest_request = 32'h101;
  model[40].credit = 32'h101;
  model[40].ring_log2 = 16;
  model[40].ring_base = command.ring_base;
  conns = '{40};
  stream(conns, 20000, 1, 1460);
  finish_case("after reset");
endtask

// Small frames at line rate against 533-cycle write responses: jobs outrun the outstanding bursts,
// commits find no job room and roll back, and every stream still completes
task automatic test_slow();
  int conns[$];
  for (int c = 50; c < 54; c++) begin
    install(c, 16, $urandom());
    conns.push_back(c);
  end
  b_latency_min = 533;
  b_latency_max = 533;
  stream(conns, 1500, 1, 16);
  finish_case("slow memory", 2000);
  $display("slow memory: %0d rollbacks for lack of job room", rollbacks);
  b_latency_min = 16;
  b_latency_max = 16;
endtask

// Window of ACKs released below the newest request, with credits widening the limit in between
task automatic test_window();
  int conns[$];
  wscale_default = 3;
  for (int c = 60; c < 63; c++) begin
    install(c, 14, $urandom());
    conns.push_back(c);
  end
  immediate_percent = 30;
  b_latency_min = 30;
  b_latency_max = 120;
  cons_delay = 2;
  stream(conns, 60000, 1, 1460);
  finish_case("window", 2000);
  $display("window: %0d ACKs checked, %0d below the newest request", window_checks,
           acks_below_newest);
  if (acks_below_newest == 0) fail("no ACK left below its newest request");
endtask

// Transmit backpressure holds the ACK port for 10,000 cycles under load on every connection
task automatic test_ack_stall();
  int conns[$];
  int unsigned acks_before;
  int unsigned frames_before;
  for (int c = 0; c < Conns; c++) begin
    install(c, 16, $urandom());
    conns.push_back(c);
  end
  fork
    begin
      repeat (1500) @(posedge clk);
      ack_hold = 1'b1;
      acks_before = acks_total;
      frames_before = frames_sent;
      repeat (10_000) @(posedge clk);
      if (acks_total - acks_before > 1) fail("ACKs taken while the port was held");
      $display("ACK stall: %0d frames decided during the hold", frames_sent - frames_before);
      if (frames_sent - frames_before < 1000) fail("too little traffic during the hold");
      ack_hold = 1'b0;
    end
  join_none
  stream(conns, 2000, 1, 400);
  while (ack_hold) @(posedge clk);
  finish_case("ACK stall", 2000);
  foreach (model[c]) begin
    if (model[c].last_ack != model[c].rcv_nxt)
      fail($sformatf("last ACK of %0d is %0d, rcv_nxt %0d", c, model[c].last_ack - model[c].irs,
                     model[c].rcv_nxt - model[c].irs));
  end
endtask

// Sends an island of segments above rcv_nxt, each its own buffer, and moves next_send past it
task automatic send_island(int c, int from, int upto, int len_min, int len_max);
  int position;
  position = from;
  while (position < upto) begin
    int len;
    len = $urandom_range(len_max, len_min);
    if (position + len > upto) len = upto - position;
    send(c, at(c, position), len, 1'b0, 1'b1, $urandom_range(1));
    position += len;
  end
endtask

// Rejected outcomes of the connection pipeline: an island join without buffer output, a refused
// island and a duplicate with their buffers freed, old segments, and a speculated segment that the
// drain of the segment ahead of it turns into DEC_OLD
task automatic test_rejects();
  int c;
  islands_on = 1'b1;
  reject_acks = 1'b1;
  c = 40;
  install(c, 16, 32'hFFFF_FC00);
  send(c, at(c, 0), 1000);
  send_island(c, 2000, 3000, 200, 600);
  send(c, at(c, 4000), 500);
  send(c, at(c, 2000), 300);
  send(c, at(c, 200), 500);
  send(c, at(c, 0), 1000);
  // The island still holds its buffers here
  wait_idle(400);
  check_settled("refused and old");
  if (model[c].rcv_nxt != at(c, 1000)) fail("stream moved past the hole");
  send(c, at(c, 1000), 1000);
  send(c, at(c, 2000), 500);
  send(c, at(c, 2500), 400);
  finish_case("drain ahead of a speculated segment");
  if (model[c].rcv_nxt != at(c, 3000)) fail("drain did not reach 3000");
  model[c].next_send = at(c, 3000);
  for (int i = 0; i < 20; i++) send_next(c, $urandom_range(1460, 1));
  finish_case("after the rejects");
  verify_ring(c, model[c].rcv_nxt, "rejects ring");
  $display("rejects: %0d refused islands, %0d old segments", islands_refused, old_segments);
  if (islands_refused < 2 || old_segments < 3) fail("a reject case did not occur");
endtask

// Island drains: a hole filled exactly, a fill that overlaps the island's first buffer, one that
// covers a whole buffer, a digest range across the chain, and in-order traffic right behind
task automatic test_drain();
  int c;
  int conns[$];
  islands_on = 1'b1;
  fence_max = 20;
  c = 70;
  install(c, 16, 32'hFFFF_F000);
  set_ranges(c, 1'b1, at(c, 500), at(c, 9000), 1'b0, 0, 0);
  send(c, at(c, 0), 1000);
  send_island(c, 2000, 4600, 300, 1460);
  send(c, at(c, 1000), 1000);
  for (int i = 0; i < 5; i++) send(c, at(c, 4600 + 200 * i), 200);
  finish_case("exact fill");
  if (model[c].rcv_nxt != at(c, 5600)) fail("exact fill did not reach 5600");
  send(c, at(c, 6000), 1000);
  send(c, at(c, 7000), 1000);
  send(c, at(c, 5600), 900);
  finish_case("overlapping fill");
  send_island(c, 10000, 10300, 300, 300);
  send_island(c, 10300, 12000, 700, 700);
  send(c, at(c, 8000), 2600);
  model[c].next_send = at(c, 12000);
  finish_case("covering fill");
  if (model[c].rcv_nxt != at(c, 12000)) fail("covering fill did not reach 12000");
  if (!model[c].range_done[0] || model[c].range_late[0]) fail("digest across the chains missing");
  // P1: the fill A and a corrupt D behind it, D's header ahead of A's commit and the writes held
  c = 75;
  install(c, 16, 32'h0000_8000);
  send(c, at(c, 0), 1000);
  send_island(c, 2000, 5000, 400, 1460);
  wait_idle(300);
  hold_b = 1'b1;
  send(c, at(c, 1000), 1000);
  send(c, at(c, 2000), 1000, 1'b1, 1'b1);
  wait_idle(100);
  hold_b = 1'b0;
  model[c].next_send = model[c].rcv_nxt;
  finish_case("P1");
  if (model[c].rcv_nxt != at(c, 5000)) fail("P1 stream did not reach 5000");
  verify_ring(c, at(c, 5000), "P1 ring");
  // Islands on several connections with backpressure everywhere
  for (int k = 76; k < 80; k++) begin
    install(k, $urandom_range(16, 13), $urandom());
    conns.push_back(k);
  end
  axi_ready_percent = 70;
  read_ready_percent = 70;
  free_ready_percent = 60;
  desc_ready_percent = 50;
  b_latency_min = 10;
  b_latency_max = 90;
  fault_percent = 20;
  for (int round = 0; round < 12; round++) begin
    foreach (conns[i]) begin
      int k;
      int base;
      int gap;
      k = conns[i];
      base = seq_diff(model[k].next_send, at(k, 0));
      gap = $urandom_range(1500, 1);
      send_island(k, base + gap, base + gap + $urandom_range(6000, 100), 1, 1460);
      if ($urandom_range(1)) send(k, at(k, base), gap);
      else send(k, at(k, base), gap + $urandom_range(50, 1));
      model[k].next_send = island_end[k];
    end
    stream(conns, 0, 1, 1);
    while (frame_queue.size() > 8) @(posedge clk);
  end
  fault_percent = 0;
  wait_idle(2000);
  foreach (conns[i]) model[conns[i]].next_send = model[conns[i]].rcv_nxt;
  stream(conns, seq_diff(model[conns[0]].rcv_nxt, at(conns[0], 0)) + 2000, 1, 1460);
  finish_case("drains on several connections", 2000);
  foreach (conns[i]) if (model[conns[i]].errors_seen != 0) fail("ERROR completion missing");
  // Small frames against 533-cycle writes, so drains also meet full job tables
  b_latency_min = 533;
  b_latency_max = 533;
  for (int round = 0; round < 6; round++) begin
    foreach (conns[i]) begin
      int k;
      int base;
      k = conns[i];
      base = seq_diff(model[k].next_send, at(k, 0));
      send_island(k, base + 40, base + 400, 1, 16);
      for (int j = 0; j < 40; j += 8) send(k, at(k, base + j), 8);
      model[k].next_send = island_end[k];
    end
    while (frame_queue.size() > 8) @(posedge clk);
  end
  wait_idle(3000);
  foreach (conns[i]) model[conns[i]].next_send = model[conns[i]].rcv_nxt;
  stream(conns, seq_diff(model[conns[0]].rcv_nxt, at(conns[0], 0)) + 500, 1, 16);
  finish_case("drains against slow writes", 3000);
  $display("drains: %0d chains walked, %0d without job room, %0d rollbacks", drains_total,
           drains_refused, rollbacks);
endtask

// Forty islands are filled back to back while the first walk waits for a fence 4,000 groups ahead.
// Commits must wait for walker room instead of overflowing the walk queue.
task automatic test_drain_room();
  int conns[$];
  islands_on = 1'b1;
  for (int k = 100; k < 140; k++) begin
    install(k, 14, $urandom());
    conns.push_back(k);
    send(k, at(k, 0), 200);
    send(k, at(k, 400), 300);
  end
  wait_idle(200);
  fence_hold = 4000;
  foreach (conns[i]) send(conns[i], at(conns[i], 200), 200);
  wait_idle(4500);
  foreach (conns[i]) model[conns[i]].next_send = model[conns[i]].rcv_nxt;
  stream(conns, 1500, 1, 400);
  finish_case("drain room", 2000);
  if (drains_total < conns.size()) fail($sformatf("only %0d drains", drains_total));
  if (room_waits == 0) fail("no commit waited for walker room");
  $display("drain room: %0d drains, %0d cycles waited, %0d without job room, %0d rollbacks",
           drains_total, room_waits, drains_refused, rollbacks);
endtask

// Waits for the placement failure of a connection and for its resume
task automatic wait_place_fail(int c, int unsigned fails_before, string where);
  int unsigned start;
  start = cycle;
  while (place_fails == fails_before && cycle - start < 5000) @(posedge clk);
  if (place_fails != fails_before + 1)
    fail($sformatf("%s: %0d EV_PLACE_FAIL", where, place_fails - fails_before));
  while (model[c].paused) @(posedge clk);
endtask

// A drain whose second descriptor reads uncorrectable, then a drain whose chain ends 500 bytes short
// of its end. Each must be a placement failure of its own connection (rollback to written, pause,
// ERROR completion) while a second connection streams on.
task automatic test_drain_broken();
  int c;
  int other;
  int base;
  int bufs[$];
  int conns[$];
  int unsigned fails_before;
  bit other_done;
  islands_on = 1'b1;
  c = 80;
  other = 81;
  install(c, 16, 32'h0000_7000);
  install(other, 16, 32'h4000_0000);
  send(c, at(c, 0), 1000);
  send_island(c, 2000, 5000, 1000, 1000);
  wait_idle(200);
  bufs = island_bufs[c];
  desc_bad_buffer = bufs[1];
  conns = '{other};
  other_done = 1'b0;
  fork
    begin
      stream(conns, 60000, 100, 1460);
      other_done = 1'b1;
    end
  join_none
  fails_before = place_fails;
  send(c, at(c, 1000), 1000);
  wait_place_fail(c, fails_before, "uncorrectable descriptor");
  if (seq_diff(model[c].rcv_nxt, at(c, 1000)) < 0 || seq_diff(model[c].rcv_nxt, at(c, 3000)) > 0)
    fail($sformatf("uncorrectable descriptor: rolled back to %0d", model[c].rcv_nxt - at(c, 0)));
  desc_bad_buffer = -1;
  // The walk stops at the bad descriptor, so that buffer and the one behind it wait for the audit
  for (int i = 1; i < bufs.size(); i++) begin
    if (buf_state[bufs[i]] != BUF_ISLAND) fail("uncorrectable descriptor: walk went past it");
    buf_state[bufs[i]] = BUF_FREE;
    buf_free_list.push_back(bufs[i]);
  end
  model[c].next_send = model[c].rcv_nxt;
  base = seq_diff(model[c].rcv_nxt, at(c, 0));
  send(c, at(c, base), 1000);
  send_island(c, base + 2000, base + 4000, 1000, 1000);
  wait_rcv(c, base + 1000);
  repeat (100) @(posedge clk);
  drain_short = 500;
  fails_before = place_fails;
  send(c, at(c, base + 1000), 1000);
  wait_place_fail(c, fails_before, "short chain");
  if (seq_diff(model[c].rcv_nxt, at(c, base + 1000)) < 0
      || seq_diff(model[c].rcv_nxt, at(c, base + 4000)) > 0)
    fail($sformatf("short chain: rolled back to %0d", model[c].rcv_nxt - at(c, 0)));
  model[c].next_send = model[c].rcv_nxt;
  conns = '{c};
  stream(conns, base + 8000, 100, 1460);
  while (!other_done) @(posedge clk);
  finish_case("broken drains", 1000);
  if (model[c].errors_seen != 0) fail("broken drains: ERROR completion missing");
  if (model[other].errors_seen != 0 || model[other].paused) fail("broken drains: other connection hit");
endtask

// A job-room rollback at X is answered while a read-error rollback at Y below it is still open. A
// segment committed at X in between must not be placed or rolled back again, so the pipeline ends
// at Y with no rollback above its rcv_nxt.
task automatic test_overlap();
  int c;
  int b;
  int conns[$];
  logic [31:0] low_point;
  logic [31:0] high_point;
  int unsigned rollbacks_before;
  c = 22;
  b = 23;
  install(c, 16, 32'h3000_0000);
  install(b, 16, 32'h6000_0000);
  conns = '{c, b};
  stream(conns, 2000, 100, 500);
  finish_case("overlap setup");

  // A is placed after its commit, reads a bad row and answers late
  other_limit = 0;
  b_latency_min = 2000;
  b_latency_max = 2000;
  low_point = model[c].next_send;
  send(c, low_point, 200, 1'b0, 1'b0, 1'b1, 2);
  model[c].next_send += 200;
  high_point = model[c].next_send;
  while (b_queue[0].size() == 0) @(posedge clk);
  axi_ready_percent = 0;

  // Jobs of b fill the issue queue, so the next segment of c finds no room
  while (dut.issue_count < flt_place_pkg::IssueDepth) begin
    int unsigned sent_before;
    sent_before = frames_sent;
    send(b, model[b].next_send, 100, 1'b0, 1'b0);
    model[b].next_send += 100;
    while (frames_sent == sent_before) @(posedge clk);
    wait_idle(4);
  end
  send(c, high_point, 100, 1'b0, 1'b0);
  model[c].next_send += 100;
  wait_idle(20);
  if (b_queue[0].size() == 0) fail("overlap: A answered before the job-room rollback");
  while (b_queue[0].size() != 0) @(posedge clk);
  repeat (100) @(posedge clk);
  rollbacks_before = rollbacks;

  // Only the job-room rollback is answered, then c commits at X with the queue still full
  other_limit = 1;
  while (rollbacks == rollbacks_before) @(posedge clk);
  if (model[c].rcv_nxt != high_point) fail("overlap: first answer is not the job-room rollback");
  send(c, high_point, 100, 1'b0, 1'b0);
  repeat (200) @(posedge clk);

  // The read-error rollback ends the wait
  other_limit = -1;
  wait_idle(200);
  if (model[c].rcv_nxt != low_point)
    fail($sformatf("overlap: rcv_nxt %0d after the rollbacks, expected %0d",
                   model[c].rcv_nxt - at(c, 0), low_point - at(c, 0)));
  if (rollbacks != rollbacks_before + 2)
    fail($sformatf("overlap: %0d rollbacks answered", rollbacks - rollbacks_before));
  axi_ready_percent = 100;
  b_latency_min = 16;
  b_latency_max = 16;
  model[c].next_send = model[c].rcv_nxt;
  stream(conns, 8000, 100, 500);
  finish_case("overlap");
endtask

// ACK fields of a data segment, answered three cycles after the lookup
task automatic ack_lookup(int c, int gen, output flt_place_pkg::place_ack_answer_t result);
  @(negedge clk);
  lookup_valid = 1'b1;
  lookup = '{gen: gen_t'(gen), id: conn_id_t'(c)};
  @(negedge clk);
  lookup_valid = 1'b0;
  repeat (2) @(negedge clk);
  if (!answer_valid) fail("ACK lookup not answered after three cycles");
  result = answer;
  if (result.conn != lookup) fail("ACK lookup answered for another connection");
endtask

task automatic ack_sent(int c, logic [31:0] number, logic [3:0] tag);
  @(negedge clk);
  sent_valid = 1'b1;
  sent = '{conn: '{gen: gen_t'(model[c].gen), id: conn_id_t'(c)}, ack: number, tag: tag};
  @(negedge clk);
  sent_valid = 1'b0;
endtask

// Looks up until the answer reaches the given sequence
task automatic lookup_until(int c, logic [31:0] upto,
                            output flt_place_pkg::place_ack_answer_t result);
  int unsigned start;
  start = cycle;
  do ack_lookup(c, model[c].gen, result);
  while (seq_diff(result.ack, upto) < 0 && cycle - start < 2000);
  if (seq_diff(result.ack, upto) < 0) fail("lookup never reached the segment");
endtask

// Lookup port for data segments, and a data segment that carries a delayed ACK
task automatic test_ack_lookup();
  int c;
  int conns[$];
  flt_place_pkg::place_ack_answer_t result;
  flt_place_pkg::place_ack_answer_t early;
  logic [31:0] limit;
  int unsigned acks_before;
  c = 24;
  wscale_default = 3;
  install(c, 14, 32'h0100_0000);
  wscale_default = 0;

  // Before any request the ACK number is known and the window is not
  ack_lookup(c, model[c].gen, result);
  if (!result.match || result.known || result.ack != model[c].rcv_nxt)
    fail($sformatf("lookup after install: %p", result));
  ack_lookup(c, model[c].gen + 1, result);
  if (result.match) fail("lookup of another generation matched");

  // Settled stream: confirmed pointer and the newest requested limit
  conns = '{c};
  stream(conns, 6000, 100, 1460);
  finish_case("lookup setup");
  ack_lookup(c, model[c].gen, result);
  limit = request_limits[c][$];
  if (!result.match || !result.known || result.ack != model[c].rcv_nxt)
    fail($sformatf("lookup of a settled stream: %p", result));
  if (result.window != advertised(limit, result.ack, 3))
    fail($sformatf("lookup window %0d, expected %0d", result.window, advertised(
         limit, result.ack, 3)));
  verify_ring(c, result.ack, "lookup");

  // A delayed request answered by a data segment leaves no pure ACK
  send(c, model[c].next_send, 500, 1'b0, 1'b1, 1'b0);
  model[c].next_send += 500;
  lookup_until(c, model[c].next_send, result);
  acks_before = model[c].acks;
  ack_sent(c, result.ack, result.tag);
  repeat (8 * Conns + 200) @(posedge clk);
  if (model[c].acks != acks_before) fail("a pure ACK left after the data segment carried it");
  model[c].request_open = 1'b0;
  model[c].last_ack = result.ack;

  // A request after the lookup keeps the pure ACK
  send(c, model[c].next_send, 500, 1'b0, 1'b1, 1'b0);
  model[c].next_send += 500;
  lookup_until(c, model[c].next_send, early);
  send(c, model[c].next_send, 300, 1'b0, 1'b1, 1'b0);
  model[c].next_send += 300;
  lookup_until(c, model[c].next_send, result);
  if (result.tag == early.tag) fail("request tag did not move");
  acks_before = model[c].acks;
  ack_sent(c, early.ack, early.tag);
  repeat (8 * Conns + 200) @(posedge clk);
  if (model[c].acks == acks_before) fail("the pure ACK was dropped for an older lookup");
  finish_case("lookup");
endtask

// A credit that reopens a closed 4 KiB ring sends the window update at once
task automatic test_window_update();
  int c;
  int conns[$];
  int unsigned acks_before;
  int unsigned start;
  c = 25;
  install(c, 12, 32'h0900_0000);
  credits_off = 1'b1;
  conns = '{c};
  stream(conns, 4096, 100, 1460);
  finish_case("closed ring");
  if (advertised(model[c].credit + 4096, model[c].rcv_nxt, 0) != 0) fail("the ring did not close");

  credit_acks = 1'b1;
  acks_before = model[c].acks;
  credit_queue.push_back('{id: conn_id_t'(c), value: model[c].confirmed});
  start = cycle;
  while (model[c].acks == acks_before && cycle - start < 200) @(posedge clk);
  if (model[c].acks == acks_before) fail("no window update within 200 cycles of the credit");
  else if (model[c].last_edge != model[c].rcv_nxt + 4096)
    fail($sformatf("window update ends at %0d, expected %0d", model[c].last_edge - at(c, 0),
                   model[c].rcv_nxt + 4096 - at(c, 0)));
  credits_off = 1'b0;
  credit_acks = 1'b0;
  model[c].next_send = model[c].rcv_nxt;
  stream(conns, 12000, 100, 1460);
  finish_case("reopened ring");
endtask

// An island of full-sized segments is drained by the segment that fills its hole, and in-order
// segments follow at the 100 Gb/s line rate, one 1,400-byte segment every 63 cycles. They queue
// behind the chain, which the mover writes at one beat a cycle at best. A segment rolled back for
// lack of job room is sent again once the pipeline has answered.
task automatic drain_follow(int c, int island_segments, int followers, string label,
                            output int unsigned drain_cycles, output int unsigned first_refused);
  localparam int Segment = 1400;
  localparam int unsigned Spacing = 63;
  int unsigned start;
  int unsigned refused_before;
  int unsigned rollbacks_before;
  int follow_from;
  send(c, at(c, 0), Segment);
  for (int k = 2; k <= island_segments + 1; k++) send(c, at(c, k * Segment), Segment);
  wait_idle(300);
  refused_before = no_room_total;
  rollbacks_before = rollbacks;
  first_refused = 0;
  follow_from = island_segments + 2;
  send(c, at(c, Segment), Segment);
  start = cycle;
  fork
    for (int k = 0; k < followers; k++) begin
      repeat (Spacing) @(posedge clk);
      send(c, at(c, (follow_from + k) * Segment), Segment);
      if (first_refused == 0 && no_room_total != refused_before) first_refused = k;
    end
    begin
      while (seq_diff(model[c].confirmed, at(c, follow_from * Segment)) < 0 && cycle - start < 100_000)
        @(posedge clk);
      drain_cycles = cycle - start;
    end
  join
  wait_idle(300);
  $display("FIGURE drain_follow %s: %0d-segment island written in %0d cycles, %0d of %0d followers refused, first at %0d, peak issue places %0d",
           label, island_segments, drain_cycles, no_room_total - refused_before, followers, first_refused,
           queue_peak);
  model[c].next_send = model[c].rcv_nxt;
  stream('{c}, (follow_from + followers) * Segment, Segment, Segment);
  finish_case({"drain_follow ", label});
  if (model[c].rcv_nxt != at(c, (follow_from + followers) * Segment))
    fail($sformatf("drain_follow %s: stream ends at %0d", label, seq_diff(model[c].rcv_nxt, at(c, 0))));
  if (rollbacks - rollbacks_before != no_room_total - refused_before)
    fail($sformatf("drain_follow %s: %0d rollbacks for %0d refused segments", label,
                   rollbacks - rollbacks_before, no_room_total - refused_before));
endtask

// A 16-segment island must drain with no follower refused. An 80-segment island, the share of one
// greedy connection at c = 1 on the top-level build, overflows the issue queue as the job-room budget
// of the note says, and the stream still completes.
task automatic test_drain_follow();
  int unsigned drain_cycles;
  int unsigned first_refused;
  islands_on = 1'b1;
  install(72, 18, 32'h2000_0000);
  drain_follow(72, 16, 40, "small", drain_cycles, first_refused);
  if (first_refused != 0 || queue_peak >= flt_place_pkg::IssueDepth)
    fail("drain_follow small: a follower found the issue queue full");
  install(73, 18, 32'h3000_0000);
  drain_follow(73, 80, 20, "large", drain_cycles, first_refused);
endtask

// TRANSMIT ERRORS
// Send-ring read errors offered beside ring data, with the completion ring slow to drain so that
// some wait for room. Each offer holds until taken.
task automatic offer_tx_error(int c, logic [31:0] seq, axi_resp_e resp);
  flt_place_pkg::place_tx_error_t record;
  record = '{conn: '{gen: gen_t'(model[c].gen), id: conn_id_t'(c)}, seq: seq, resp: resp};
  tx_errors_expected.push_back(record);
  @(negedge clk);
  tx_error_valid = 1'b1;
  tx_error = record;
  do @(posedge clk); while (!tx_error_ready);
  @(negedge clk);
  tx_error_valid = 1'b0;
  tx_error = '0;
endtask

task automatic test_tx_error();
  int conns[$];
  int unsigned offered;
  for (int c = 60; c < 64; c++) begin
    install(c, 16, $urandom());
    conns.push_back(c);
  end
  cons_delay = 6;
  axi_ready_percent = 70;
  offered = 0;
  fork
    stream(conns, 40000, 1, 1460);
    begin
      for (int i = 0; i < 40; i++) begin
        int c;
        c = conns[$urandom_range(conns.size() - 1)];
        offer_tx_error(c, $urandom(), $urandom_range(1) ? RESP_SLVERR : RESP_DECERR);
        offered++;
        if (i % 8 != 7) repeat ($urandom_range(400)) @(posedge clk);
      end
    end
  join
  finish_case("transmit errors", 2000);
  if (tx_errors_expected.size() != 0 || tx_errors_seen != offered)
    fail($sformatf("%0d TX_ERROR completions written for %0d offered", tx_errors_seen, offered));
  $display("FIGURE tx_error: %0d TX_ERROR completions among %0d", tx_errors_seen, cmpl_total);
  cons_delay = 0;
  axi_ready_percent = 100;
endtask

// REASSEMBLED DATAGRAMS
// Datagrams of one to six fragments between in-order segments, some starting below rcv_nxt, while
// a second connection streams. Each is committed by one decision and placed from its chain.
task automatic test_datagram();
  int c;
  int other;
  int conns[$];
  int rounds;
  c = 80;
  other = 81;
  rounds = 24;
  install(c, 16, 32'h7000_0000);
  install(other, 16, $urandom());
  conns = '{other};
  fork
    stream(conns, 60000, 1, 1460);
    for (int round = 0; round < rounds; round++) begin
      logic [31:0] start;
      int length;
      int fragments;
      int position;
      int segments;
      segments = $urandom_range(3);
      for (int i = 0; i < segments; i++) send_next(c, $urandom_range(1460, 1));
      while (model[c].rcv_nxt != model[c].next_send) @(posedge clk);
      start = model[c].next_send;
      if (round % 3 == 2 && seq_diff(model[c].rcv_nxt, at(c, 0)) > 600) start -= 32'($urandom_range(500, 1));
      length = $urandom_range(9000, 700);
      fragments = $urandom_range(6, 1);
      datagram_end[c] = start + 32'(length);
      if (verbose)
        $display("%0d: datagram of %0d from %0d to %0d in %0d fragments, rcv_nxt %0d", cycle, c,
                 seq_diff(start, at(c, 0)), seq_diff(start, at(c, 0)) + length, fragments,
                 seq_diff(model[c].rcv_nxt, at(c, 0)));
      position = 0;
      for (int k = 0; k < fragments; k++) begin
        int piece;
        piece = k == fragments - 1 ? length - position : $urandom_range((length - position) / 2, 1);
        send(c, start + 32'(position), piece, 1'b0, 1'b0, $urandom_range(1));
        position += piece;
      end
      model[c].next_send = start + 32'(length);
      while (datagram_end.exists(c)) @(posedge clk);
    end
  join
  finish_case("datagrams", 1000);
  if (datagrams_total != rounds) fail($sformatf("%0d datagrams committed of %0d", datagrams_total, rounds));
  verify_ring(c, model[c].rcv_nxt, "datagram ring");
  $display("FIGURE datagram: %0d datagrams placed from their chains, %0d chains walked", datagrams_total,
           drains_total + datagrams_total);
endtask

task automatic run_test(string name);
  while (!init_done) @(posedge clk);
  case (name)
    "inorder": test_inorder();
    "alternate": test_alternate();
    "latency": test_latency();
    "latency_large": test_latency_large(1'b0);
    "latency_paced": test_latency_large(1'b1);
    "linerate_one": test_linerate(1, 3000);
    "linerate_many": test_linerate(Conns, 4000);
    "linerate_two": begin
      // 64-byte frames of two beats, one every two cycles
      header_bytes = 54;
      test_linerate(1, 3000);
    end
    "linerate_two_many": begin
      header_bytes = 54;
      immediate_percent = 100;
      test_linerate(Conns, 4000);
    end
    "linerate_ports": test_linerate_ports(3000);
    "linerate_two_delayed": begin
      header_bytes = 54;
      test_linerate(Conns, 4000);
    end
    "protocol": begin
      test_p2();
      test_p3();
      test_read_errors();
      test_p6();
      test_p8();
      test_dr2();
      test_dr4();
      test_dr8();
    end
    "p7": test_p7();
    "p9": test_p9();
    "remove_busy": test_remove_busy();
    "gate": test_gate();
    "gate_lost": test_gate_lost();
    "wrap": test_wrap();
    "digest": test_digest();
    "random": test_random(40000);
    "reset": test_reset();
    "slow": test_slow();
    "window": test_window();
    "ack_stall": test_ack_stall();
    "drain": test_drain();
    "rejects": test_rejects();
    "overlap": test_overlap();
    "ack_lookup": test_ack_lookup();
    "window_update": test_window_update();
    "drain_follow": test_drain_follow();
    "drain_room": test_drain_room();
    "read_slverr": test_read_slverr();
    "drain_broken": test_drain_broken();
    "two_ports": test_two_ports(8);
    "split": test_split(600);
    "drain_ack": test_drain_ack();
    "drain_wait": test_drain_wait();
    "tx_error": test_tx_error();
    "datagram": test_datagram();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
