// ============================================================================
// ahs_tests_more.svh : directed tests of epochs and timestamp resets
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

  // Keep the hits clear of the model's reset allowance
  while (link_edge_at($time) < link_edge_at(t_rise) + RESET_AFTER + 20) @(posedge link_clk);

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
