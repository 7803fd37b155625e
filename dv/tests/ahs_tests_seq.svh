// ============================================================================
// ahs_tests_seq.svh : close races, sequencer waits, epochs and reset drops
// ============================================================================

// ============================================================================
// Helpers
// ============================================================================
// Cycles with a late drop at a router's second check, over every bank
int recheck_late;

`ifndef AHS_GATES
for (genvar b = 0; b < BANKS; b++) begin : g_recheck
  always @(posedge sort_clk) if (|u_dut.g_bank[b].u_router.ev_late) recheck_late++;
end
`endif

// Sort clocks in which the sequencer showed each behaviour of its cover
// points: close target back behind C in a full ring, skip check without a
// target, a token waiting for a bank, RUN_START taken within 16 sort clocks
// of the time base becoming steady
int seq_seen[4];

`ifndef AHS_GATES
always @(posedge sort_clk) begin
  if (u_dut.u_readout_seq.u_cov.full_target_back === 1'b1) seq_seen[0]++;
  if (u_dut.u_readout_seq.u_cov.skip_no_target === 1'b1) seq_seen[1]++;
  if (u_dut.u_readout_seq.u_cov.token_wait === 1'b1) seq_seen[2]++;
  if (u_dut.u_readout_seq.u_cov.start_soon === 1'b1) seq_seen[3]++;
end
`endif

// Header epochs of the slices in the order they first appear
function automatic string epochs_in_order(output int seen[$]);
  seen.delete();
  foreach (slice_log[i]) begin
    if (seen.size() == 0 || seen[$] != slice_log[i].epoch_hdr) seen.push_back(slice_log[i].epoch_hdr);
  end
  return $sformatf("%p", seen);
endfunction

// ============================================================================
// Hits of bucket C waiting at their router as C closes
// ============================================================================
// Every link sends one 16-hit frame per round, all frames ending in the same
// link clock, so each router has 48 hits queued at once. Ten hits of each
// frame belong to the bucket that closes next and come first, the other six
// to the bucket after it. The last bytes fall 2 to 40 ticks before the close
// time 4 (B + 1) + L, so some of the queued hits pass the window check and
// then meet the close at the router, while those of the rounds 34 ticks or
// more ahead must all be stored.
task automatic test_close_burst();
  longint r;
  longint close_at;
  int     b;
  int     lead;
  bring_up(750);
  recheck_late = 0;

  for (int round = 0; round < 20; round++) begin
    lead     = 2 + 2 * round;
    r        = r_now();
    b        = int'((r + 200 - cfg_lateness) >>> 2);
    close_at = 4 * longint'(b + 1) + cfg_lateness;

    // The frame starts at the next link clock and its last byte is sampled
    // 68 link clocks later
    while (r_now() < close_at - lead - 70) @(negedge link_clk);
    for (int l = 0; l < LINKS; l++) begin
      for (int i = 0; i < 16; i++)
        inject(l, (i < 10) ? 4 * b + (i % 4) : 4 * (b + 1) + (i % 4), 8'(round), 8'(16 * l + i));
    end
    for (int l = 0; l < LINKS; l++) bfm_flush[l] = 1'b1;
    wait_links_idle();
  end
  repeat (cfg_lateness + 100) @(posedge link_clk);
  drain_run();
  run_model();
  check_stats();
  $display("[%0t] close burst: %0d router cycles with a late drop at the second check", $time, recheck_late);
  check(recheck_late > 0, "no hit met the close of its own bucket at a router");
endtask

// ============================================================================
// TS_RESET cancelled by a link-domain reset
// ============================================================================
// Bank 0 stops taking hits, so the markers of the TS_RESET cannot reach the
// heads of its links and the barrier is never taken. A link-domain reset
// then cancels the command, which starts no epoch. The block is realigned,
// runs under traffic and takes a further TS_RESET, and the header epochs
// must follow without a gap.
task automatic test_ts_reset_cancel();
  bit [31:0] v;
  longint    k;
  int        seen[$];
  string     text;
  bring_up(750);
  traffic(25.0, 250);
  #(longint'(6) * 1000000);

  hold_routers(16'b0001);
  #(longint'(500) * 1000);
  run_command(AHS_CMD_TS_RESET, k);
  repeat (20) @(posedge link_clk);
  check(run_cmd_ready !== 1'b1, "TS_RESET completed while bank 0 took no hit");
  reg_read(AHS_REG_STATUS, v);
  check(v[AHS_STATUS_BARRIER] == 1'b0, $sformatf("STATUS 0x%02x: barrier taken while bank 0 took no hit", v));
  @(negedge link_clk);
  link_reset_pulse(100000);
  repeat (40) @(posedge link_clk);
  release_routers();
  wait_stream_quiet();
  check(run_active === 1'b0, "run_active set after a link-domain reset");
  reg_expect(AHS_REG_EPOCH, 32'd1, 32'hFF, "EPOCH after a TS_RESET cancelled by a link-domain reset");

  // Realign, run, and a further TS_RESET under traffic
  run_command(AHS_CMD_TS_RESET, k);
  wait_cmd_done();
  lock_links();
  run_command(AHS_CMD_RUN_START, k);
  wait_cmd_done();
  #(longint'(8) * 1000000);
  run_command(AHS_CMD_TS_RESET, k);
  wait_cmd_done();
  #(longint'(8) * 1000000);
  quiesce();
  drain_run();
  reg_expect(AHS_REG_EPOCH, 32'd3, 32'hFF, "EPOCH after the realigned run");
  run_model();
  check_stats(1'b0);

  text = epochs_in_order(seen);
  check(seen.size() == 3 && seen[0] == 1 && seen[1] == 2 && seen[2] == 3,
        $sformatf("header epochs seen %s, expected 1, 2, 3", text));
endtask

// ============================================================================
// Close target behind C while the ring is full
// ============================================================================
// The output stalls until the ring is full and closes are overdue at the
// LATENESS of 100 ticks. LATENESS is then raised to 750, which moves the
// close target more than 150 buckets back behind C. In lateness_full it is
// lowered again before the output is released, so the skip check finds a
// target ahead and skips the empty stretch. In skip_no_target it stays, so
// the skip check finds no target ahead and closing resumes one bucket at a
// time once the close target passes C. The model keeps the lower LATENESS,
// which bounds the close target from above.
task automatic full_ring_overdue(input int overdue_ns);
  bit [31:0] v;
  longint    t0;
  int        fill;
  axis_stall = 1'b1;
  fill = 0;
  t0 = $time;
  while (fill < BUCKETS && $time - t0 < longint'(30) * 1000000) begin
    observe_read_seq();
    reg_read(AHS_REG_RING_FILL, v);
    fill = int'(v[9:0]);
    #(longint'(100) * 1000);
  end
  check(fill == BUCKETS, $sformatf("ring fill %0d, expected %0d", fill, BUCKETS));
  #(longint'(overdue_ns) * 1000);
  observe_read_seq();
endtask

task automatic test_full_lateness(input bit lower_again);
  bit [31:0]  v;
  int         low;
  int         skips;
  slice_rec_t prev;

  // The readout of a full ring takes about 150 buckets, so without a
  // second change the close target must fall further behind C than that
  low = lower_again ? 100 : 40;
  bring_up(low);
  cfg_backpressure = 1'b1;
  for (int i = 0; i < 4; i++) seq_seen[i] = 0;
  traffic(2.0, 50);
  #(longint'(6) * 1000000);
  observe_read_seq();
  full_ring_overdue(lower_again ? 1000 : 100);

  reg_write(AHS_REG_LATENESS, 750);
  if (lower_again) begin
    for (int i = 0; i < 2; i++) begin
      observe_read_seq();
      #(longint'(500) * 1000);
    end
    reg_read(AHS_REG_RING_FILL, v);
    check(v[9:0] == BUCKETS, $sformatf("ring fill %0d after LATENESS was raised, expected %0d", v[9:0],
                                       BUCKETS));
    reg_write(AHS_REG_LATENESS, low);

    // Release with no new hits, so the probe finds every bank empty
    quiesce();
  end else begin
    repeat (8) @(posedge sort_clk);
  end
  observe_read_seq();
  axis_stall = 1'b0;
  for (int i = 0; i < 16; i++) begin
    observe_read_seq();
    #(longint'(500) * 1000);
  end
  reg_write(AHS_REG_LATENESS, low);
  traffic(2.0, 50);
  #(longint'(4) * 1000000);
  quiesce();
  drain_run();
  run_model();
  check_stats();

  skips = 0;
  foreach (slice_log[i]) begin
    if (i > 0 && slice_log[i].epoch_hdr == prev.epoch_hdr)
      check(slice_log[i].b == prev.b + 1 + slice_log[i].skipped,
            $sformatf("slice B %0d skipped %0d after B %0d", slice_log[i].b, slice_log[i].skipped, prev.b));
    if (slice_log[i].skipped > 0) skips++;
    prev = slice_log[i];
  end
  $display("[%0t] full ring: target behind C for %0d sort clocks, %0d skip checks without a target, %0d skips",
           $time, seq_seen[0], seq_seen[1], skips);
  check(seq_seen[0] > 0, "the close target never fell behind C while the ring was full");
  if (lower_again) begin
    check(skips == 1, $sformatf("%0d skips after LATENESS was lowered again, expected 1", skips));
  end else begin
    check(seq_seen[1] > 0, "no skip check found the close target at or behind C");
    check(skips == 0, $sformatf("%0d skips with the close target behind C", skips));
  end
endtask

// ============================================================================
// Sequencer tokens waiting for a busy bank
// ============================================================================
// The links of one bank send aligned 16-hit frames under full traffic, and
// a TS_RESET is accepted as their last bytes arrive, so its barrier comes
// right behind 48 hits at the router while buckets are being read. The
// flush that follows sends its probe and its closes to a router whose
// queue the hits and the reads keep full.
task automatic test_token_wait();
  longint e;
  longint k;
  bring_up(750);
  for (int i = 0; i < 4; i++) seq_seen[i] = 0;
  traffic(25.0, 250);
  #(longint'(8) * 1000000);
  for (int round = 0; round < 12; round++) begin
    aligned_burst(round % BANKS, e);
    if (e >= 0) while (link_edge_at($time) < e - 2) @(posedge link_clk);
    run_command(AHS_CMD_TS_RESET, k);
    wait_cmd_done();
    repeat (1500 + 100 * round) @(posedge link_clk);
  end
  quiesce();
  drain_run();
  run_model();
  check_stats();
  $display("[%0t] token wait: %0d sort clocks with a flush close or a request waiting for a bank", $time,
           seq_seen[2]);
  check(seq_seen[2] > 0, "no sequencer token waited for a busy bank");
endtask

// ============================================================================
// RUN_START barrier right after a reset
// ============================================================================
// A RUN_START is offered from the first cycle after a link-domain reset
// with every link idle, so its barrier is taken as soon as the sort side of
// the crossing is released. Then a sort-domain reset during a quiet run
// makes the receivers write the resynchronizing RUN_START marker. Both
// barriers must be taken within 16 sort clocks of the time base becoming
// steady, and traffic resumes after each.
task automatic test_start_after_reset();
  longint k;
  longint t_rise;
  int     taken;
  bring_up(750);
  for (int i = 0; i < 4; i++) seq_seen[i] = 0;
  traffic(10.0, 200);
  #(longint'(5) * 1000000);
  quiesce();
  drain_run();

  // Link-domain reset while idle, RUN_START as the first command
  @(negedge link_clk);
  link_reset_pulse(20000);
  run_command(AHS_CMD_RUN_START, k);
  wait_cmd_done();
  check(run_active === 1'b1, "run_active not set after the RUN_START that followed a link-domain reset");
  taken = seq_seen[3];
  check(taken > 0, "RUN_START barrier after the link-domain reset not taken right after the time base was steady");
  traffic(10.0, 200);
  #(longint'(2) * 1000000);
  quiesce();
  drain_run();

  // Realigned run, then a sort-domain reset in mid-traffic
  run_command(AHS_CMD_TS_RESET, k);
  wait_cmd_done();
  lock_links();
  run_command(AHS_CMD_RUN_START, k);
  wait_cmd_done();
  traffic(10.0, 200);
  #(longint'(5) * 1000000);
  quiesce();
  @(negedge sort_clk);
  sort_reset_pulse(20000);
  set_lateness(750);
  wait_cmd_done();
  check(seq_seen[3] > taken, "resynchronizing RUN_START barrier not taken right after the time base was steady");
  traffic(10.0, 200);
  #(longint'(6) * 1000000);
  quiesce();
  drain_run();
  run_model();
  check_stats(1'b0);
  $display("[%0t] RUN_START barriers taken right after the time base became steady: %0d", $time, seq_seen[3]);
endtask

// ============================================================================
// Overflow drops lost with a sort-domain reset
// ============================================================================
// The links of bank 0 send 12 hits each into one bucket while the output is
// stalled, so the bank drops 4 of them as overflow and no trailer can carry
// the drops. A sort-domain reset then loses the bucket and the drops, and
// the trailers after it must not report them.
task automatic test_reset_sort_overflow();
  longint r;
  int     bank_links;
  bring_up(750);
  cfg_backpressure = 1'b1;
  set_quota(SLOTS);
  #(longint'(2) * 1000000);

  axis_stall = 1'b1;
  observe_read_seq();
  repeat (20) @(posedge link_clk);
  bank_links = 0;
  r = r_now();
  for (int l = 0; l < LINKS; l += BANKS) begin
    for (int i = 0; i < 12; i++) inject(l, int'(r) - 4, 8'(8'h70 + l), 8'(i));
    bank_links++;
  end
  for (int l = 0; l < LINKS; l += BANKS) bfm_flush[l] = 1'b1;
  wait_links_idle();
  repeat (100) @(posedge link_clk);
  check(axis_beats == 0 || axis_last_beat_t < link_edge_time(link_edge_at($time) - 150),
        "a beat was accepted while the output was stalled");

  @(negedge sort_clk);
  sort_reset_pulse(20000);
  axis_stall = 1'b0;
  set_lateness(750);
  wait_cmd_done();
  traffic(10.0, 200);
  #(longint'(6) * 1000000);
  quiesce();
  drain_run();
  run_model();
  check_stats(1'b0);
  $display("[%0t] %0d hits sent into one bucket of bank 0, overflow drops in trailers %0d", $time,
           12 * bank_links, trailer_sum[5]);
  check(12 * bank_links > SLOTS, "the hits sent do not overflow the bucket");
  check(trailer_sum[5] == 0, $sformatf("trailers report %0d overflow drops lost with the sort-domain reset",
                                       trailer_sum[5]));
endtask
