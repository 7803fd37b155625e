// ============================================================================
// ahs_tests_resync.svh : resynchronizing markers and sort resets near L
// ============================================================================

// ============================================================================
// Helpers
// ============================================================================
longint unsigned resync_rng;
bit              resync_feed_on;
real             resync_feed_rate;
int              resync_age_min;
int              resync_age_max;

function automatic int resync_rand(input int n);
  longint unsigned v;
  resync_rng = rng_next(resync_rng);
  v = rng_out(resync_rng);
  return int'(v[63:32] % n);
endfunction

// One hit on a link, recorded age ticks before now
task automatic resync_hit(input int link, input int age);
  inject(link, int'(r_now()) - age, 8'(resync_rand(256)), 8'(resync_rand(256)), resync_rand(32));
endtask

function automatic int resync_age();
  return resync_age_min + resync_rand(resync_age_max - resync_age_min + 1);
endfunction

// Sensor hits queued from the test, so that their age is set exactly. Every
// link clock each link queues one hit with probability resync_feed_rate.
task automatic resync_feed_start(input int salt);
  resync_rng     = seed_mix(seed, salt);
  resync_feed_on = 1'b0;
  for (int l = 0; l < LINKS; l++) bfm_wait[l] = 0;
  fork
    forever begin
      @(posedge link_clk);
      if (resync_feed_on) begin
        for (int l = 0; l < LINKS; l++) begin
          if (real'(resync_rand(1 << 20)) < resync_feed_rate * real'(1 << 20)) resync_hit(l, resync_age());
        end
      end
    end
  join_none
endtask

task automatic wait_edge(input longint n);
  while (link_edge_at($time) < n) @(posedge link_clk);
endtask

task automatic wait_r(input longint r);
  while (r_now() < r) @(posedge link_clk);
endtask

// Sort-domain reset pin low for the given number of sort clocks, falling
// offset_ps after link edge fall_edge
task automatic resync_sort_pulse(input longint fall_edge, input int offset_ps, input int clocks);
  wait_edge(fall_edge);
  #(offset_ps);
  sort_reset_assert();
  #(longint'(clocks) * SORT_PERIOD);
  sort_reset_release();
endtask

// Link-domain and sort-domain counters of every link since the last reset
// of each domain, once the block has drained. Link-side counts go against
// the model, every link must account for each forwarded hit, and every
// stored hit must have left, so the ring holds none while idle.
task automatic resync_check_links(input string what, input bit identity);
  bit [31:0] v[16];
  longint    fwd;
  longint    sort_sum;
  longint    out_link[16];
  longint    since;
  int        w;
  predict();
  since = (sort_reset_off.size() > 0) ? sort_reset_off[sort_reset_off.size() - 1] : 0;
  for (int l = 0; l < 16; l++) out_link[l] = 0;
  foreach (slice_log[i]) begin
    if (slice_log[i].t_header <= since) continue;
    for (int j = 0; j < slice_log[i].words; j++) begin
      w = out_words[slice_log[i].first_word + j];
      out_link[w[31:28]]++;
    end
  end
  for (int l = 0; l < LINKS; l++) begin
    for (int c = 0; c < 16; c++) reg_read(12'(AHS_REG_STAT_BASE + 64 * l + 4 * c), v[c]);
    check(longint'(v[15]) == out_link[l], $sformatf("%s: link %0d STORED %0d, output %0d since the sort reset",
                                                    what, l, v[15], out_link[l]));
    if (identity) begin
      sort_sum = 0;
      for (int c = 9; c < 16; c++) sort_sum += v[c];
      fwd = longint'(v[0]) - v[1] - v[2] - v[3] - v[4];
      check(fwd == sort_sum, $sformatf("%s: link %0d HITS_IN %0d - link drops = %0d, sort counters sum %0d", what,
                                       l, v[0], fwd, sort_sum));
    end
    if (link_known[l]) begin
      for (int c = 0; c < 9; c++) begin
        if (c == 6) continue;
        check(v[c] >= link_lo[l][c] && v[c] <= link_hi[l][c],
              $sformatf("%s: link %0d counter %0d is %0d, model %0d to %0d", what, l, c, v[c], link_lo[l][c],
                        link_hi[l][c]));
      end
    end
  end
endtask

// Slices whose header came after t: bucket 0 first, then each next bucket,
// with Q = B in epoch 0
task automatic resync_from_zero(input longint t, input int least, input string what);
  int n;
  int bad;
  int expect_b;
  n        = 0;
  bad      = 0;
  expect_b = 0;
  foreach (slice_log[i]) begin
    if (slice_log[i].t_header <= t) continue;
    if (slice_log[i].b != expect_b || slice_log[i].q != slice_log[i].b || slice_log[i].epoch_hdr != 0) begin
      if (bad == 0)
        check(1'b0, $sformatf("%s: slice %0d after the sort reset has B 0x%08x Q 0x%08x epoch %0d, expected B = Q = %0d",
                              what, n, slice_log[i].b, slice_log[i].q, slice_log[i].epoch_hdr, expect_b));
      bad++;
    end
    expect_b = slice_log[i].b + 1;
    n++;
  end
  check(bad == 0 && n >= least, $sformatf("%s: %0d slices after the sort reset, %0d out of order, expected %0d or more",
                                          what, n, bad, least));
endtask

// ============================================================================
// RUN_START accepted inside the reaction window of a sort-domain reset
// ============================================================================
// The run is idle with R at 850 to 980 after a link-domain reset, so F is
// below 2048 and a hit that crossed ahead of its link's resynchronizing
// marker would be stored against offset 0. Before the sort reset every link
// sends six 16-hit frames back to back, timed so that the comma of the
// third one on link l is sampled 3 + l ticks after the pin falls. On some
// links that frame begins inside the crossing hold, after the RUN_START was
// accepted, and the next one begins after the hold. Hits are 700 to 900
// ticks old when their frame begins, so most are late once the RUN_START
// barrier has adopted O.
task automatic test_resync_hold();
  longint k;
  longint fall_edge;
  longint ready_edge;
  longint comma;
  int     target;
  int     delay;
  int     round;

  defaults();
  reset_all();
  set_lateness(750);
  resync_feed_start(301);
  resync_feed_rate = 0.05;
  resync_age_min   = 700;
  resync_age_max   = 900;

  for (round = 0; round < 28; round++) begin
    target = 850 + 10 * (round / 2);
    delay  = 2 + round % 2;

    // Quiet link-domain reset so that F restarts, then realign and lock
    wait_links_idle();
    repeat (300) @(posedge link_clk);
    @(negedge link_clk);
    link_reset_pulse(100000);
    run_command(AHS_CMD_TS_RESET, k);
    wait_cmd_done();
    lock_links();
    resync_feed_on = 1'b1;

    // Every link idle, then the frame trains
    wait_r(target - 200);
    resync_feed_on = 1'b0;
    wait_links_idle();
    check(r_now() < target - 140, $sformatf("resync_hold round %0d: links busy at R = %0d", round, r_now()));
    fall_edge = epoch_start[epoch_now()] + target;

    fork
      for (int l = 0; l < LINKS; l++) begin
        wait_edge(fall_edge + 2 + l - 138);
        for (int f = 0; f < 6; f++) begin
          comma = fall_edge + 3 + l + 69 * (f - 2);
          for (int i = 0; i < 16; i++)
            inject(l, int'(comma - epoch_start[epoch_now()]) - resync_age(), 8'(resync_rand(256)),
                   8'(resync_rand(256)), resync_rand(32));
        end
      end
      resync_sort_pulse(fall_edge, 1000, 2);
      begin
        wait_edge(fall_edge + delay - 1);
        run_command(AHS_CMD_RUN_START, k);
      end
    join
    $display("[%0t] resync_hold round %0d: sort reset at R = %0d, RUN_START accepted %0d link clocks after the pin fell",
             $time, round, target, k - fall_edge);
    wait_cmd_done();
    ready_edge = link_edge_at($time);
    check(run_active === 1'b1, $sformatf("resync_hold round %0d: run_active low after the RUN_START", round));

    // Run on, then drain
    wait_links_idle();
    resync_feed_on = 1'b1;
    wait_edge(ready_edge + 500);
    resync_feed_on = 1'b0;
    wait_links_idle();
    drain_run();
    resync_check_links($sformatf("resync_hold round %0d", round), 1'b1);
  end

  run_model();
  check_stats(1'b0);
endtask

// ============================================================================
// Two sort-domain resets in short succession under traffic
// ============================================================================
// The second pulse falls 50 to 80 sort clocks after the first rises, so
// frames that began between the two, or before the first resynchronizing
// marker, meet the second crossing hold. With no backpressure and hits at
// most 250 ticks old, no hit can be early, so EARLY stays zero.
task automatic test_reset_sort_twice();
  bit [31:0] v;
  int        round;
  int        first;
  int        second;
  int        gap;
  bring_up(750);
  traffic(25.0, 250);
  #(longint'(5) * 1000000);

  round = 0;
  for (first = 2; first <= 4; first++) begin
    for (second = 2; second <= 4; second++) begin
      for (gap = 50; gap <= 80; gap += 6) begin
        @(negedge sort_clk);
        sort_reset_pulse(longint'(first) * SORT_PERIOD);
        repeat (gap) @(negedge sort_clk);
        sort_reset_pulse(longint'(second) * SORT_PERIOD);
        wait_cmd_done();
        repeat (300) @(posedge link_clk);
        for (int l = 0; l < LINKS; l++) begin
          reg_read(12'(AHS_REG_STAT_BASE + 64 * l + 4 * AHS_STAT_EARLY), v);
          check(v == 0, $sformatf("reset_sort_twice round %0d (pulses %0d and %0d sort clocks, %0d apart): link %0d EARLY %0d",
                                  round, first, second, gap, l, v));
        end
        round++;
      end
    end
  end

  quiesce();
  drain_run();
  run_model();
  check_stats(1'b0);
  resync_check_links("reset_sort_twice", 1'b0);
endtask

// ============================================================================
// Sort-domain reset just before R reaches L
// ============================================================================
// Each round starts a new time base with a TS_RESET and pulses the sort
// reset d = 27 to 39 ticks before R reaches L, at several offsets inside the
// link clock. Traffic stops before the reset, and every link starts a 16-hit
// frame 44 ticks before the pin falls, so the resynchronizing markers are
// written 25 ticks after it, between 14 and 2 ticks before R reaches L. The
// first slice after the reset must then be bucket 0. The same follows with
// the run idle and a RUN_START offered right after the reset.
task automatic resync_near_round(input int d, input int offset, input bit idle, input string what);
  longint k;
  longint fall_edge;
  longint t_rise;
  fall_edge = epoch_start[epoch_now()] + cfg_lateness - d;
  wait_edge(fall_edge - 400);
  traffic(18.75, 250, 1'b0);
  wait_links_idle();
  check(link_edge_at($time) < fall_edge - 45, $sformatf("%s: links busy %0d ticks before the sort reset", what,
                                                        fall_edge - link_edge_at($time)));
  wait_edge(fall_edge - 45);
  for (int l = 0; l < LINKS; l++) begin
    for (int i = 0; i < 16; i++) inject(l, int'(r_now()) - 8, 8'(l), 8'(i));
  end
  resync_sort_pulse(fall_edge, offset, 2);
  t_rise = $time;
  traffic(18.75, 250);
  if (idle) begin
    run_command(AHS_CMD_RUN_START, k);
    wait_cmd_done();
  end
  wait_r(cfg_lateness + 64);
  resync_from_zero(t_rise, 12, what);
endtask

task automatic test_reset_near_lateness();
  longint k;
  int     d;
  int     offset;
  bring_up(750);
  traffic(18.75, 250);
  #(longint'(2) * 1000000);

  // Running
  for (int round = 0; round < 52; round++) begin
    d      = 27 + round % 13;
    offset = 1000 + 2000 * (round / 13);
    run_command(AHS_CMD_TS_RESET, k);
    wait_cmd_done();
    resync_near_round(d, offset, 1'b0, $sformatf("reset_near_lateness running, d %0d, offset %0d ps", d, offset));
  end
  drain_run();

  // Idle, RUN_START right after the reset
  for (int round = 0; round < 26; round++) begin
    d      = 27 + round % 13;
    offset = 1000 + 4000 * (round / 13);
    run_command(AHS_CMD_TS_RESET, k);
    wait_cmd_done();
    resync_near_round(d, offset, 1'b1, $sformatf("reset_near_lateness idle, d %0d, offset %0d ps", d, offset));
    drain_run();
  end

  quiesce();
  run_model();
  check_stats(1'b0);
  resync_check_links("reset_near_lateness", 1'b0);
endtask
