// ============================================================================
// ahs_tests_more.svh : directed tests of epochs, barriers, lock, skip and latency
// ============================================================================

// ============================================================================
// Helpers
// ============================================================================
function automatic bit [31:0] all_links();
  return (LINKS >= 32) ? '1 : (32'd1 << LINKS) - 1;
endfunction

// Sort-domain counter c of every link
task automatic read_sort_stat(input int c, output longint value[16]);
  bit [31:0] v;
  for (int l = 0; l < 16; l++) value[l] = 0;
  for (int l = 0; l < LINKS; l++) begin
    reg_read(12'(AHS_REG_STAT_BASE + 64 * l + 4 * c), v);
    value[l] = longint'(v);
  end
endtask

// A command whose barrier must complete within a bound, also while the
// output is stalled
task automatic command_bounded(input bit [1:0] code, input int bound_cycles, output longint accept_edge);
  int waited;
  run_command(code, accept_edge);
  waited = 0;
  while (run_cmd_ready !== 1'b1 && waited < bound_cycles) begin
    @(posedge link_clk);
    waited++;
  end
  check(run_cmd_ready === 1'b1, $sformatf("command %0d still pending %0d link clocks after acceptance", code,
                                          bound_cycles));
endtask

// Waits until the link domain answers, at most 16 link clocks after the pin rose
task automatic wait_link_bound(input longint t_rise);
  while ($time - t_rise < 17 * LINK_PERIOD) @(posedge link_clk);
endtask

// ============================================================================
// Epoch bits realigned after a link-domain reset alone
// ============================================================================
task automatic test_epoch_align();
  bit [31:0] v;
  bit [31:0] seen;
  bit        err;
  longint    k;
  longint    t_rise;
  longint    sent0[16];
  longint    late0[16];
  longint    late1[16];
  longint    stored0[16];
  longint    stored1[16];
  longint    out0;
  longint    sent_phase;
  longint    late_phase;

  bring_up(750);

  // Sensors and block at epoch 1, bit 1
  reg_expect(AHS_REG_EPOCH_EXPECT, all_links(), all_links(), "EPOCH_EXPECT after the first TS_RESET");

  // Link-domain reset alone. The sensors keep epoch 1 and its bit, while the
  // model's epoch after the reset has bit 0, so every frame is sent with the
  // bit inverted from here on.
  for (int l = 0; l < LINKS; l++) bfm_epoch_rate[l] = 1.0;
  @(negedge link_clk);
  link_reset_pulse(20000);
  t_rise = $time;

  // First access once the bound has passed
  wait_link_bound(t_rise);
  u_apb.apb_read(AHS_REG_EPOCH_EXPECT, v, err);
  check(!err, $sformatf("EPOCH_EXPECT read PSLVERR %0d ns after the link reset ended", ($time - t_rise) / 1000));
  check(v[LINKS-1:0] == '0, $sformatf("EPOCH_EXPECT 0x%08x after a link-domain reset, expected 0", v));
  check(run_active === 1'b0, "run_active set after a link-domain reset");
  wait_stream_quiet();

  // Relock; the sensors still send bit 1
  lock_links();
  reg_expect(AHS_REG_EPOCH_SEEN, all_links(), all_links(), "EPOCH_SEEN before realignment");

  // Traffic starts well clear of the reset
  while (link_edge_at($time) < link_edge_at(t_rise) + 620) @(posedge link_clk);

  // Misaligned: block goes to bit 1, sensors to bit 0
  run_command(AHS_CMD_TS_RESET, k);
  wait_cmd_done();
  reg_expect(AHS_REG_EPOCH_EXPECT, all_links(), all_links(), "EPOCH_EXPECT after TS_RESET");
  run_command(AHS_CMD_RUN_START, k);
  wait_cmd_done();
  check(run_active === 1'b1, "run_active not set after RUN_START");

  // Good traffic, every hit late
  read_sort_stat(int'(AHS_STAT_LATE), late0);
  read_sort_stat(int'(AHS_STAT_STORED), stored0);
  for (int l = 0; l < LINKS; l++) sent0[l] = bfm_hits_sent[l];
  out0 = axis_hits;
  traffic(10.0, 200);
  #(longint'(4) * 1000000);
  quiesce();
  repeat (cfg_lateness + 100) @(posedge link_clk);
  read_sort_stat(int'(AHS_STAT_LATE), late1);
  read_sort_stat(int'(AHS_STAT_STORED), stored1);
  sent_phase = 0;
  late_phase = 0;
  for (int l = 0; l < LINKS; l++) begin
    sent_phase += bfm_hits_sent[l] - sent0[l];
    late_phase += late1[l] - late0[l];
    check(late1[l] - late0[l] == bfm_hits_sent[l] - sent0[l],
          $sformatf("misaligned epoch: link %0d LATE grew by %0d, %0d hits sent", l, late1[l] - late0[l],
                    bfm_hits_sent[l] - sent0[l]));
    check(stored1[l] == stored0[l], $sformatf("misaligned epoch: link %0d stored %0d hits", l,
                                              stored1[l] - stored0[l]));
  end
  $display("[%0t] misaligned epoch: %0d hits sent, %0d counted late", $time, sent_phase, late_phase);
  check(sent_phase > 0, "misaligned epoch: no hit was sent");
  check(axis_hits == out0, $sformatf("misaligned epoch: %0d hits left the block", axis_hits - out0));
  drain_run();

  // Realign while idle: EPOCH_EXPECT takes the bits last seen
  reg_read(AHS_REG_EPOCH_SEEN, seen);
  check(seen[LINKS-1:0] == '0, $sformatf("EPOCH_SEEN 0x%08x after the misaligned run, expected 0", seen));
  reg_expect(AHS_REG_EPOCH_EXPECT, all_links(), all_links(), "EPOCH_EXPECT before realignment");
  reg_write(AHS_REG_EPOCH_EXPECT, seen & all_links());
  reg_expect(AHS_REG_EPOCH_EXPECT, 32'h0, all_links(), "EPOCH_EXPECT after the write");
  // The model's expected bit follows the load; nothing is sent until the next
  // TS_RESET, so the load is kept as an epoch of its own
  epoch_new(link_edge_at($time) + 1, 1'b0, 1'b0);
  for (int l = 0; l < LINKS; l++) bfm_epoch_rate[l] = 0.0;

  // Aligned: both go to bit 1
  run_command(AHS_CMD_TS_RESET, k);
  wait_cmd_done();
  reg_expect(AHS_REG_EPOCH_EXPECT, all_links(), all_links(), "EPOCH_EXPECT after the aligned TS_RESET");
  run_command(AHS_CMD_RUN_START, k);
  wait_cmd_done();
  check(run_active === 1'b1, "run_active not set after the second RUN_START");

  // Good traffic, nothing late, all of it out
  read_sort_stat(int'(AHS_STAT_LATE), late0);
  for (int l = 0; l < LINKS; l++) sent0[l] = bfm_hits_sent[l];
  out0 = axis_hits;
  traffic(10.0, 200);
  #(longint'(6) * 1000000);
  quiesce();
  repeat (cfg_lateness + 100) @(posedge link_clk);
  read_sort_stat(int'(AHS_STAT_LATE), late1);
  sent_phase = 0;
  for (int l = 0; l < LINKS; l++) begin
    sent_phase += bfm_hits_sent[l] - sent0[l];
    check(late1[l] == late0[l], $sformatf("aligned epoch: link %0d lost %0d hits as late", l, late1[l] - late0[l]));
  end
  $display("[%0t] aligned epoch: %0d hits sent, %0d out", $time, sent_phase, axis_hits - out0);
  check(sent_phase > 0, "aligned epoch: no hit was sent");
  check(axis_hits - out0 == sent_phase, $sformatf("aligned epoch: %0d hits out, %0d sent", axis_hits - out0,
                                                  sent_phase));
  drain_run();
  run_model();
  check_stats();
endtask

// ============================================================================
// Two timestamp resets while the output is stalled
// ============================================================================
task automatic test_two_ts_reset_bp();
  longint     k;
  longint     t_first;
  longint     stored[16];
  longint     total;
  longint     beats0;
  bit [31:0]  v;
  slice_rec_t sl;
  slice_rec_t prev;
  int         newest[int];
  int         newest_sure[int];
  int         last_b[int];
  int         first_q[int];
  int         last_q[int];
  int         epochs_seen[$];
  bit         ok;

  bring_up(750);
  cfg_backpressure = 1'b1;

  // Hits of epoch 1 stored behind a stalled output
  axis_stall = 1'b1;
  repeat (4) @(posedge sort_clk);
  beats0 = axis_beats;
  observe_read_seq();
  traffic(10.0, 100);
  #(longint'(1500) * 1000);
  quiesce();
  observe_read_seq();
  repeat (100) @(posedge link_clk);
  read_sort_stat(int'(AHS_STAT_STORED), stored);
  total = 0;
  for (int l = 0; l < LINKS; l++) total += stored[l];
  check(total > 0, "no hit stored before the first TS_RESET");

  // First TS_RESET; its barrier must not wait for the stalled output
  command_bounded(AHS_CMD_TS_RESET, 1000, k);
  t_first = link_edge_time(k);
  observe_read_seq();

  // New hits, and the second TS_RESET 3 us after the first under traffic,
  // so hits of epoch 2 still arrive after it
  traffic(10.0, 100);
  while ($time - t_first < longint'(3) * 1000000) begin
    observe_read_seq();
    #(longint'(500) * 1000);
  end
  command_bounded(AHS_CMD_TS_RESET, 1000, k);
  observe_read_seq();
  #(longint'(1500) * 1000);
  quiesce();
  observe_read_seq();
  reg_expect(AHS_REG_EPOCH, 32'd3, 32'hFF, "EPOCH after two TS_RESETs");
  check(axis_beats == beats0, "a beat was accepted while m_axis_tready was low");

  // Release the output, let epoch 3 close by time, then drain
  axis_stall = 1'b0;
  for (int i = 0; i < 20; i++) begin
    observe_read_seq();
    #(longint'(500) * 1000);
  end
  drain_run();
  run_model();
  check_stats();

  // Newest bucket holding a stored hit per true epoch, certain and possible
  foreach (hit_set[hi]) begin
    if (hit_log[hi].frame < 0 || !hit_set[hi][OC_STORED]) continue;
    if (!newest.exists(hit_place[hi]) || hit_bucket[hi] > newest[hit_place[hi]])
      newest[hit_place[hi]] = hit_bucket[hi];
    if (hit_set[hi] != (1 << OC_STORED)) continue;
    if (!newest_sure.exists(hit_place[hi]) || hit_bucket[hi] > newest_sure[hit_place[hi]])
      newest_sure[hit_place[hi]] = hit_bucket[hi];
  end

  // Slices: sequence order, header epochs in order, B from 0 without gaps
  // inside an epoch, and the next epoch right after the flush
  foreach (slice_log[i]) begin
    sl = slice_log[i];
    if (i > 0) begin
      check(30'(sl.q - prev.q) != 0 && 30'(sl.q - prev.q) < 30'h2000_0000,
            $sformatf("slice Q %0d after Q %0d", sl.q, prev.q));
      if (sl.epoch_hdr == prev.epoch_hdr) begin
        check(sl.b == prev.b + 1 + sl.skipped && sl.q - sl.b == prev.q - prev.b,
              $sformatf("epoch %0d: slice B %0d Q %0d after B %0d Q %0d", sl.epoch_hdr, sl.b, sl.q, prev.b,
                        prev.q));
      end else begin
        check(sl.epoch_hdr == prev.epoch_hdr + 1,
              $sformatf("header epoch %0d after %0d", sl.epoch_hdr, prev.epoch_hdr));
        check(sl.b == 0 && 30'(sl.q - prev.q) == 30'd1,
              $sformatf("epoch %0d starts at B %0d Q %0d, previous epoch ended at Q %0d", sl.epoch_hdr, sl.b,
                        sl.q, prev.q));
      end
    end else begin
      check(sl.b == 0, $sformatf("first slice has B %0d", sl.b));
    end
    if (!first_q.exists(sl.epoch_hdr)) begin
      first_q[sl.epoch_hdr] = sl.q;
      epochs_seen.push_back(sl.epoch_hdr);
    end
    last_q[sl.epoch_hdr] = sl.q;
    last_b[sl.epoch_hdr] = sl.b;
    prev = sl;
  end

  // Epochs 1 and 2 were closed by their flush, up to their newest hit
  ok = (epochs_seen.size() == 3);
  foreach (epochs_seen[i]) if (epochs_seen[i] != i + 1) ok = 1'b0;
  check(ok, $sformatf("header epochs seen %p, expected 1, 2, 3", epochs_seen));
  for (int e = 1; e <= 2; e++) begin
    if (!last_b.exists(e) || !newest_sure.exists(e)) begin
      check(1'b0, $sformatf("epoch %0d has no slice or no stored hit", e));
      continue;
    end
    check(last_b[e] >= newest_sure[e] && last_b[e] <= newest[e],
          $sformatf("epoch %0d: last slice B %0d, newest stored hit in B %0d to %0d", e, last_b[e],
                    newest_sure[e], newest[e]));
  end
  $display("[%0t] slices by epoch: 1 Q %0d..%0d, 2 Q %0d..%0d, 3 Q %0d..%0d", $time,
           first_q.exists(1) ? first_q[1] : -1, last_q.exists(1) ? last_q[1] : -1,
           first_q.exists(2) ? first_q[2] : -1, last_q.exists(2) ? last_q[2] : -1,
           first_q.exists(3) ? first_q[3] : -1, last_q.exists(3) ? last_q[3] : -1);
endtask

// ============================================================================
// Barrier busy in STATUS while a barrier waits for the output
// ============================================================================
task automatic test_barrier_busy();
  bit [31:0] v;
  longint    k;
  longint    stored[16];
  longint    total;
  longint    t0;
  int        busy_reads;
  int        reads;

  bring_up(750);
  cfg_backpressure = 1'b1;
  traffic(5.0, 100);
  #(longint'(3) * 1000000);

  // Hits stored behind a stalled output
  axis_stall = 1'b1;
  observe_read_seq();
  #(longint'(2) * 1000000);
  quiesce();
  observe_read_seq();
  repeat (cfg_lateness + 100) @(posedge link_clk);
  read_sort_stat(int'(AHS_STAT_STORED), stored);
  total = 0;
  for (int l = 0; l < LINKS; l++) total += stored[l];
  check(total > 0, "barrier busy: no hit stored before the commands");
  reg_expect(AHS_REG_STATUS, 32'h1, 32'h5, "STATUS while running with no command");

  // TS_RESET: busy is sampled while the command is pending
  run_command(AHS_CMD_TS_RESET, k);
  reads = 0;
  busy_reads = 0;
  t0 = $time;
  while (run_cmd_ready !== 1'b1 && $time - t0 < longint'(20) * 1000000) begin
    reg_read(AHS_REG_STATUS, v);
    reads++;
    if (v[AHS_STATUS_BARRIER]) busy_reads++;
  end
  check(run_cmd_ready === 1'b1, "barrier busy: TS_RESET still pending after 20 us");
  $display("[%0t] TS_RESET pending for %0d STATUS reads, barrier busy in %0d", $time, reads, busy_reads);
  check(busy_reads > 0, "STATUS bit 2 never set while the TS_RESET barrier was pending");
  observe_read_seq();
  reg_expect(AHS_REG_STATUS, 32'h1, 32'h5, "STATUS after the TS_RESET completed");

  // Hits of the new epoch, still stalled
  traffic(5.0, 100);
  #(longint'(2) * 1000000);
  quiesce();
  observe_read_seq();
  repeat (cfg_lateness + 100) @(posedge link_clk);

  // DRAIN cannot complete while the output is stalled
  run_command(AHS_CMD_DRAIN, k);
  for (int i = 0; i < 4; i++) begin
    #(longint'(1) * 1000000);
    observe_read_seq();
    reg_read(AHS_REG_STATUS, v);
    check(v[AHS_STATUS_BARRIER] == 1'b1,
          $sformatf("STATUS 0x%08x %0d us after DRAIN under a stalled output, bit 2 clear", v, i + 1));
    check(run_cmd_ready === 1'b0, "run_cmd_ready high while the DRAIN barrier waits for the output");
    check(run_active === 1'b1, "run_active fell while the DRAIN barrier waits for the output");
  end

  // Release: the barrier completes and the run ends
  axis_stall = 1'b0;
  t0 = $time;
  while (run_active === 1'b1 && $time - t0 < longint'(200) * 1000000) @(posedge link_clk);
  check(run_active === 1'b0, "run_active still set 200 us after the output was released");
  wait_cmd_done();
  reg_read(AHS_REG_STATUS, v);
  check(v[AHS_STATUS_BARRIER] == 1'b0 && v[AHS_STATUS_RUNNING] == 1'b0,
        $sformatf("STATUS 0x%08x after the DRAIN completed, bits 0 and 2 must be clear", v));
  wait_stream_quiet();
  run_model();
  check_stats();
endtask

// ============================================================================
// Loss of lock after exactly UNLOCK_FRAMES bad frames
// ============================================================================
// One frame of n hits on a link, with a fault, sent on its own
task automatic send_one_frame(input int link, input int n, input int fault, input byte tag);
  longint r;
  r = r_now();
  for (int i = 0; i < n; i++) inject(link, int'(r) - 4, tag, 8'(i));
  bfm_next_fault[link] = fault;
  if (n == 0) bfm_empty_frames[link] = 1;
  else bfm_flush[link] = 1'b1;
  wait_links_idle();
endtask

task automatic link_stat(input int link, input int c, output longint value);
  bit [31:0] v;
  reg_read(12'(AHS_REG_STAT_BASE + 64 * link + 4 * c), v);
  value = longint'(v);
endtask

task automatic expect_locked(input int link, input bit value, input string what);
  bit [31:0] v;
  // the lock state reaches the register a few link clocks after the frame
  repeat (16) @(posedge link_clk);
  reg_read(AHS_REG_LOCK_STATE, v);
  check(v[link] == value, $sformatf("%s: LOCK_STATE bit %0d is %0d, expected %0d", what, link, v[link], value));
endtask

task automatic test_unlock_run();
  int     lost_link;
  int     kept_link;
  longint loss0[2];
  longint loss1[2];
  longint sync0[2];
  longint sync1[2];
  longint crcf0[2];
  longint crcf1[2];
  longint stored0[2];
  longint stored1[2];
  int     links[2];

  bring_up(750);
  reg_expect(AHS_REG_LOCK_CFG, 32'h432, '1, "LOCK_CFG default");
  lost_link = 1;
  kept_link = 2 % LINKS;
  links[0]  = lost_link;
  links[1]  = kept_link;
  for (int i = 0; i < 2; i++) begin
    link_stat(links[i], int'(AHS_STAT_LOCK_LOSS), loss0[i]);
    link_stat(links[i], int'(AHS_STAT_SYNC), sync0[i]);
    link_stat(links[i], int'(AHS_STAT_CRC_FRAME), crcf0[i]);
    link_stat(links[i], int'(AHS_STAT_STORED), stored0[i]);
  end

  // Good frame in LOCKED, then exactly UNLOCK_FRAMES CRC-bad frames
  send_one_frame(lost_link, 2, FAULT_NONE, 8'h10);
  expect_locked(lost_link, 1'b1, "after a good frame");
  for (int i = 0; i < 3; i++) begin
    send_one_frame(lost_link, 1, FAULT_CRC, 8'(8'h20 + i));
    expect_locked(lost_link, i < 2, $sformatf("after %0d CRC-bad frames", i + 1));
  end
  link_stat(lost_link, int'(AHS_STAT_LOCK_LOSS), loss1[0]);
  check(loss1[0] == loss0[0] + 1, $sformatf("LOCK_LOSS grew by %0d after 3 bad frames, expected 1",
                                            loss1[0] - loss0[0]));

  // Relock: LOCK_FRAMES sync frames, then hits flow again
  for (int i = 0; i < 3; i++) begin
    send_one_frame(lost_link, 1, FAULT_NONE, 8'(8'h30 + i));
    expect_locked(lost_link, i >= 1, $sformatf("after %0d good frames in relock", i + 1));
  end
  link_stat(lost_link, int'(AHS_STAT_SYNC), sync1[0]);
  check(sync1[0] == sync0[0] + 2, $sformatf("SYNC grew by %0d during relock, expected 2", sync1[0] - sync0[0]));

  // Good frame, two bad frames, good frame: lock kept
  send_one_frame(kept_link, 2, FAULT_NONE, 8'h40);
  for (int i = 0; i < 2; i++) begin
    send_one_frame(kept_link, 1, FAULT_CRC, 8'(8'h50 + i));
    expect_locked(kept_link, 1'b1, $sformatf("after %0d CRC-bad frames", i + 1));
  end
  send_one_frame(kept_link, 1, FAULT_NONE, 8'h60);
  expect_locked(kept_link, 1'b1, "after 2 bad frames and a good one");
  send_one_frame(kept_link, 1, FAULT_CRC, 8'h61);
  send_one_frame(kept_link, 1, FAULT_CRC, 8'h62);
  send_one_frame(kept_link, 1, FAULT_NONE, 8'h63);
  expect_locked(kept_link, 1'b1, "after a second pair of bad frames and a good one");
  link_stat(kept_link, int'(AHS_STAT_LOCK_LOSS), loss1[1]);
  link_stat(kept_link, int'(AHS_STAT_SYNC), sync1[1]);
  check(loss1[1] == loss0[1], $sformatf("LOCK_LOSS grew by %0d with two bad frames at a time", loss1[1] - loss0[1]));
  check(sync1[1] == sync0[1], $sformatf("SYNC grew by %0d with two bad frames at a time", sync1[1] - sync0[1]));

  // Stored hits: good frames in LOCKED only
  repeat (cfg_lateness + 100) @(posedge link_clk);
  for (int i = 0; i < 2; i++) begin
    link_stat(links[i], int'(AHS_STAT_CRC_FRAME), crcf1[i]);
    link_stat(links[i], int'(AHS_STAT_STORED), stored1[i]);
  end
  check(crcf1[0] - crcf0[0] == 3 && crcf1[1] - crcf0[1] == 4,
        $sformatf("CRC_FRAME grew by %0d and %0d, expected 3 and 4", crcf1[0] - crcf0[0], crcf1[1] - crcf0[1]));
  check(stored1[0] - stored0[0] == 3, $sformatf("link %0d stored %0d hits, expected 3", lost_link,
                                                stored1[0] - stored0[0]));
  check(stored1[1] - stored0[1] == 4, $sformatf("link %0d stored %0d hits, expected 4", kept_link,
                                                stored1[1] - stored0[1]));
  drain_run();
  run_model();
  check_stats();
endtask

// ============================================================================
// No skip after a full ring while a bank holds a hit at or beyond C
// ============================================================================
task automatic test_skip_hold();
  bit [31:0]  v;
  longint     t0;
  int         base;
  int         c_seq;
  int         p_seq;
  int         fill;
  int         hold_links;
  int         marks[$];
  int         want_b;
  bit [31:0]  want_word;
  int         found;
  int         stored_marks;
  slice_rec_t sl;
  slice_rec_t prev;
  bit         seen_c;
  hit_rec_t   h;

  bring_up(750);
  cfg_backpressure = 1'b1;
  traffic(2.0, 50);
  #(longint'(9) * 1000000);
  observe_read_seq();
  check(slice_log.size() > 0, "skip hold: no slice before the stall");
  base = (slice_log.size() > 0) ? slice_log[$].q - slice_log[$].b : 0;

  // Stall until the ring is full, then let closes fall 2 us overdue
  axis_stall = 1'b1;
  fill = 0;
  t0 = $time;
  while (fill < BUCKETS && $time - t0 < longint'(30) * 1000000) begin
    observe_read_seq();
    reg_read(AHS_REG_RING_FILL, v);
    fill = int'(v[9:0]);
    #(longint'(200) * 1000);
  end
  check(fill == BUCKETS, $sformatf("skip hold: ring fill %0d, expected %0d", fill, BUCKETS));
  for (int i = 0; i < 4; i++) begin
    observe_read_seq();
    #(longint'(500) * 1000);
  end
  reg_read(AHS_REG_CLOSE_SEQ, v);
  c_seq = int'(v[29:0]);
  reg_read(AHS_REG_READ_SEQ, v);
  p_seq = int'(v[29:0]);
  check(c_seq - p_seq == BUCKETS, $sformatf("skip hold: C %0d P %0d while full", c_seq, p_seq));
  check(c_seq - base < close_target(epoch_now(), link_edge_at($time)),
        $sformatf("skip hold: bucket %0d closes are not overdue", c_seq - base));

  // Release, and once the window has opened send hits at and after C
  axis_stall = 1'b0;
  t0 = $time;
  do begin
    observe_read_seq();
    p_seq = read_seq_obs[$].value;
  end while (p_seq < c_seq - BUCKETS + 16 && $time - t0 < longint'(20) * 1000000);
  check(p_seq >= c_seq - BUCKETS + 16 && p_seq < c_seq - 8,
        $sformatf("skip hold: P %0d when the hits were sent, C %0d", p_seq, c_seq));
  hold_links = (LINKS < BANKS) ? LINKS : BANKS;
  for (int l = 0; l < hold_links; l++) begin
    for (int i = 0; i < 2; i++) begin
      inject(l, 4 * (c_seq - base + l + 2 * i) + 1 + i, 8'(8'hC0 + l), 8'(8'hA0 + i), 7);
      marks.push_back(hit_log.size() - 1);
    end
    bfm_flush[l] = 1'b1;
  end
  for (int l = 0; l < hold_links; l++) begin
    t0 = $time;
    while ((bfm_flush[l] || bfm_busy_now[l]) && $time - t0 < longint'(5) * 1000000) @(posedge link_clk);
  end
  observe_read_seq();
  $display("[%0t] skip hold: C %0d, P %0d when %0d hits at and after C were sent, P %0d now", $time, c_seq,
           p_seq, marks.size(), read_seq_obs[$].value);

  // Recovery under traffic
  for (int i = 0; i < 20; i++) begin
    observe_read_seq();
    #(longint'(500) * 1000);
  end
  quiesce();
  drain_run();
  run_model();
  check_stats();

  // Each marked hit once, in its own bucket
  stored_marks = 0;
  foreach (marks[m]) begin
    h = hit_log[marks[m]];
    want_b = h.t_true >>> 2;
    want_word = {4'(h.link), h.column, h.row, h.tot, 2'(h.t_true), 5'd0};
    found = 0;
    foreach (slice_log[i]) begin
      for (int w = 0; w < slice_log[i].count; w++) begin
        if (out_words[slice_log[i].first_word + w] == want_word) begin
          found++;
          check(slice_log[i].b == want_b, $sformatf("skip hold: hit of bucket %0d left in bucket %0d", want_b,
                                                    slice_log[i].b));
        end
      end
    end
    check(found == 1, $sformatf("skip hold: hit 0x%08x of bucket %0d left %0d times", want_word, want_b, found));
    if (found > 0) stored_marks++;
  end
  check(stored_marks == marks.size(), $sformatf("skip hold: %0d of %0d hits at or after C stored", stored_marks,
                                                marks.size()));

  // Sequence order, and no skip over bucket C
  seen_c = 1'b0;
  foreach (slice_log[i]) begin
    sl = slice_log[i];
    if (i > 0) begin
      check(30'(sl.q - prev.q) != 0 && 30'(sl.q - prev.q) < 30'h2000_0000,
            $sformatf("skip hold: slice Q %0d after Q %0d", sl.q, prev.q));
      if (sl.epoch_hdr == prev.epoch_hdr)
        check(sl.b == prev.b + 1 + sl.skipped, $sformatf("skip hold: slice B %0d skipped %0d after B %0d", sl.b,
                                                         sl.skipped, prev.b));
    end
    if (sl.skipped > 0) $display("skip hold: slice Q %0d B %0d after a skip of %0d", sl.q, sl.b, sl.skipped);
    if (sl.q == c_seq) begin
      seen_c = 1'b1;
      check(sl.skipped == 0, $sformatf("skip hold: bucket C %0d reached by a skip of %0d", c_seq, sl.skipped));
    end
    prev = sl;
  end
  check(seen_c, $sformatf("skip hold: no slice for bucket C %0d", c_seq));
endtask

// ============================================================================
// Latency with one bank's links sending aligned full frames
// ============================================================================
// Ready hits of every link BFM, sampled between its falling-edge updates
int ready_now[16];

for (genvar l = 0; l < LINKS; l++) begin : g_ready
  always @(posedge link_clk) ready_now[l] = g_link[l].u_bfm.ready_hit.size();
end

// Holds the links of one bank until each is idle with a full frame ready,
// then releases them together, so their 16-hit frames end in the same link
// clock. Returns the edge of that last byte, or -1 if the frames differ.
task automatic aligned_burst(input int bank, output longint last_edge);
  int         waited;
  bit         ready;
  int         first_frame;
  int         seen;
  frame_rec_t fr;

  for (int l = bank; l < LINKS; l += BANKS) bfm_hold[l] = 1'b1;
  waited = 0;
  do begin
    @(posedge link_clk);
    ready = 1'b1;
    for (int l = bank; l < LINKS; l += BANKS) begin
      if (bfm_busy_now[l] || ready_now[l] < 16) ready = 1'b0;
    end
    waited++;
  end while (!ready && waited < 2000);
  first_frame = frame_log.size();
  for (int l = bank; l < LINKS; l += BANKS) bfm_hold[l] = 1'b0;
  check(ready, $sformatf("aligned burst: bank %0d links not ready after %0d link clocks", bank, waited));

  // Every link of the bank starts a full frame at the next edge
  repeat (3) @(posedge link_clk);
  last_edge = -1;
  seen = 0;
  for (int i = first_frame; i < frame_log.size(); i++) begin
    fr = frame_log[i];
    if (fr.link % BANKS != bank) continue;
    if (seen == 0) last_edge = fr.last_edge;
    if (fr.nhits != 16 || fr.kind != FK_GOOD || fr.last_edge != last_edge) last_edge = -1;
    seen++;
  end
  if (seen != (LINKS - bank + BANKS - 1) / BANKS) last_edge = -1;
  check(last_edge >= 0, $sformatf("aligned burst: bank %0d frames not aligned (%0d frames)", bank, seen));
endtask

task automatic test_latency_aligned(input int measure_us = 80);
  longint     t0, t1, s0, s1, o0, o1;
  longint     burst_edge[$];
  int         burst_bank[$];
  longint     e;
  bit         stop;
  int         bank;
  longint     close_edge;
  longint     d;
  int         worst_after;
  int         count_after;
  int         over_after;
  int         per_bank[16];
  bit         after;
  slice_rec_t sl;

  bring_up(750);
  traffic(25.0, 250);

  // Warm-up
  #(longint'(10) * 1000000);
  bfm_util_on = 1'b1;
  t0 = $time;
  s0 = sent_total();
  o0 = axis_hits;

  // Bursts bank by bank, spaced so the links keep up
  stop = 1'b0;
  bank = 0;
  fork
    begin
      #(longint'(measure_us) * 1000000);
      stop = 1'b1;
    end
    while (!stop) begin
      aligned_burst(bank, e);
      if (e >= 0) begin
        burst_edge.push_back(e);
        burst_bank.push_back(bank);
      end
      bank = (bank + 1) % BANKS;
      repeat (300 + $urandom_range(200)) @(posedge link_clk);
    end
  join
  t1 = $time;
  s1 = sent_total();
  o1 = axis_hits;
  bfm_util_on = 1'b0;
  quiesce();
  drain_run();
  report_rates(t0, t1, s0, s1, o0, o1);
  run_model();
  check_stats();

  // Every slice, as the latency test
  latency(t0, t1);
  $display("[%0t] latency: %0d slices, worst %0d sort clocks, %0d above 96", $time, latency_count,
           worst_latency, latency_over);

  // Slices closing within 40 link clocks of an aligned burst's last byte
  worst_after = -1000000;
  count_after = 0;
  over_after  = 0;
  foreach (slice_log[i]) begin
    sl = slice_log[i];
    if (sl.count == 0 || sl.epoch_true < 0) continue;
    if (!epoch_known[sl.epoch_true]) continue;
    close_edge = epoch_start[sl.epoch_true] + 4 * (sl.b + 1) + cfg_lateness;
    if (link_edge_time(close_edge) < t0 || link_edge_time(close_edge) > t1) continue;
    if (sl.t_last_data < link_edge_time(close_edge)) continue;
    after = 1'b0;
    foreach (burst_edge[j]) if (close_edge >= burst_edge[j] && close_edge <= burst_edge[j] + 40) after = 1'b1;
    if (!after) continue;
    d = (sl.t_last_data - link_edge_time(close_edge) + SORT_PERIOD - 1) / SORT_PERIOD;
    count_after++;
    if (d > worst_after) worst_after = int'(d);
    if (d > 96) over_after++;
  end
  for (int b = 0; b < 16; b++) per_bank[b] = 0;
  foreach (burst_bank[j]) per_bank[burst_bank[j]]++;
  $display("[%0t] aligned bursts: %0d, %0d slices after them, worst %0d sort clocks, %0d above 96",
           $time, burst_edge.size(), count_after, worst_after, over_after);

  for (int b = 0; b < BANKS; b++)
    check(per_bank[b] >= 3, $sformatf("bank %0d had %0d aligned bursts, need 3", b, per_bank[b]));
  check(count_after > 0, "no slice closed after an aligned burst");
  check(latency_count >= 2000, $sformatf("latency measured over %0d slices, need 2000", latency_count));
  check(latency_over == 0, $sformatf("worst latency %0d sort clocks above 96", worst_latency));
  check(over_after == 0, $sformatf("worst latency after aligned bursts %0d sort clocks above 96", worst_after));
  check(out_words.size() > 0, "no hit left the block");
endtask
