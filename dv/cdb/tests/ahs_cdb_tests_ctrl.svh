// ============================================================================
// ahs_cdb_tests_ctrl.svh : settings, enables, TS_RESET, keepalive and reset
// ============================================================================
/*verilator coverage_off*/

// Every sent hit was read no older than AGE_LIMIT
function automatic void check_read_ages(input int limit, input string what);
  int over;
  over = 0;
  foreach (hits[id]) begin
    if (hits[id].sent_count == 0) continue;
    if (hits[id].return_cycle + 1 - hits[id].hit_cycle > limit && over++ < 5)
      check(1'b0, $sformatf("%s: %s sent though classified at age %0d", what, hit_text(id),
                            hits[id].return_cycle + 1 - hits[id].hit_cycle));
  end
  check(over == 0, $sformatf("%s: %0d sent hits read older than AGE_LIMIT %0d", what, over, limit));
endfunction

// ============================================================================
// settings: LATENCY, WINDOW and AGE_LIMIT at their limits
// ============================================================================
task automatic test_settings();
  longint value[CNT_N];
  longint from;
  start();

  // ranges and the decision age against AGE_LIMIT, disabled and idle
  reg_write(R_AGE_LIMIT, AGE_LIMIT_MAX);
  reg_write(R_LATENCY, LATENCY_MAX);
  reg_write(R_WINDOW, WINDOW_MAX);
  reg_write(R_AGE_LIMIT, LATENCY_MAX + WINDOW_MAX - 1, 1);
  reg_expect(R_AGE_LIMIT, AGE_LIMIT_MAX, '1, "AGE_LIMIT after a refused write");
  reg_write(R_AGE_LIMIT, LATENCY_MAX + WINDOW_MAX);
  reg_write(R_WINDOW, WINDOW_MAX + 1, 1);
  reg_write(R_WINDOW, 0, 1);
  reg_write(R_LATENCY, LATENCY_MAX + 1, 1);
  reg_write(R_LATENCY, 0, 1);
  reg_write(R_LATENCY, 1);
  reg_write(R_LATENCY, LATENCY_MAX);
  reg_write(R_AGE_LIMIT, 0, 1);
  reg_write(R_AGE_LIMIT, 32'h800, 1);
  reg_write(R_AGE_LIMIT, 32'h8000_0000 | (LATENCY_MAX + WINDOW_MAX), 1);
  reg_expect(R_LATENCY, LATENCY_MAX, '1, "LATENCY");
  reg_expect(R_WINDOW, WINDOW_MAX, '1, "WINDOW");
  reg_expect(R_AGE_LIMIT, LATENCY_MAX + WINDOW_MAX, '1, "AGE_LIMIT");

  // refused while enabled, then while hits wait in the buffer
  set_ctrl(1'b1, 1'b0);
  reg_write(R_LATENCY, 100, 1);
  reg_write(R_WINDOW, 8, 1);
  reg_write(R_AGE_LIMIT, AGE_LIMIT_MAX, 1);
  set_ctrl(1'b1, 1'b1, 1);
  hit_rate     = RATE_TRIGGERED;
  trigger_rate = RATE_TRIGGER * 4;
  from         = cycle;
  repeat (3000) @(negedge clk);
  hit_rate = 0.0;
  repeat (50) @(negedge clk);
  set_ctrl(1'b0, 1'b0);
  reg_write(R_LATENCY, 100, 1);
  reg_write(R_WINDOW, 8, 1);
  reg_write(R_AGE_LIMIT, AGE_LIMIT_MAX, 1);
  set_ctrl(1'b0, 1'b1, 1);
  drain();

  // A hit is due at an age of LATENCY + WINDOW and expires above AGE_LIMIT,
  // so with the two equal only a hit at the head in its due clock is sent.
  score_windows(from, cycle, "settings at LATENCY 511, WINDOW 32, AGE_LIMIT 543", 1'b0);
  check_read_ages(set_age_limit, "settings");

  // the largest decision age with room to wait
  reg_write(R_AGE_LIMIT, AGE_LIMIT_MAX);
  set_ctrl(1'b1, 1'b0);
  hit_rate     = RATE_TRIGGERED;
  trigger_rate = RATE_TRIGGER;
  from         = cycle;
  repeat (3000) @(negedge clk);
  hit_rate = 0.0;
  drain();
  score_windows(from, cycle, "settings at LATENCY 511, WINDOW 32, AGE_LIMIT 2047");

  // the smallest window, first with room to wait, then at the smallest limit
  set_ctrl(1'b0, 1'b0);
  reg_write(R_LATENCY, 1);
  reg_write(R_WINDOW, 1);
  set_ctrl(1'b1, 1'b0);
  hit_rate     = 0.3;
  trigger_rate = 0.05;
  from         = cycle;
  repeat (3000) @(negedge clk);
  hit_rate = 0.0;
  drain();
  score_windows(from, cycle, "settings at LATENCY 1, WINDOW 1, AGE_LIMIT 2047");
  set_ctrl(1'b0, 1'b0);
  reg_write(R_AGE_LIMIT, 2);
  reg_write(R_AGE_LIMIT, 1, 1);
  set_ctrl(1'b1, 1'b0);
  hit_rate     = 0.3;
  trigger_rate = 0.05;
  from         = cycle;
  repeat (2000) @(negedge clk);
  hit_rate = 0.0;
  drain();
  score_windows(from, cycle, "settings at LATENCY 1, WINDOW 1, AGE_LIMIT 2", 1'b0);

  // the reset values again, accepted while disabled and idle
  set_ctrl(1'b0, 1'b0);
  reg_write(R_LATENCY, 1024, 1);
  reg_write(R_AGE_LIMIT, AGE_LIMIT_RESET);
  reg_write(R_LATENCY, LATENCY_RESET);
  reg_write(R_WINDOW, WINDOW_RESET);
  set_ctrl(1'b1, 1'b0);
  hit_rate     = RATE_TRIGGERED;
  trigger_rate = RATE_TRIGGER;
  from         = cycle;
  repeat (3000) @(negedge clk);
  hit_rate = 0.0;
  drain();
  score_windows(from, cycle, "settings at the reset values");
  check_counters("settings", value);
endtask

// ============================================================================
// enable_wait: ENABLE cleared and set again behind an undecided head
// ============================================================================
task automatic test_enable_wait();
  longint value[CNT_N];
  int     late_ids[$];
  int     head_ids[$];
  start();
  set_ctrl(1'b1, 1'b0);
  for (int round = 0; round < 6; round++) begin
    longint t0;
    int     gap;
    late_ids.delete();
    head_ids.delete();
    t0 = cycle;

    // longest drain: latched first, read last; shortest drain: latched 40
    // clocks later, read first, so it heads the buffer
    for (int i = 0; i < 8; i++) late_ids.push_back(u_matrix.inject(tb_rng.range(0, PAIRS - 1), T_COL));
    repeat (40) @(negedge clk);
    for (int i = 0; i < 4; i++) head_ids.push_back(u_matrix.inject(tb_rng.range(0, PAIRS - 1), 1));

    // triggers select the early hits, and in odd rounds the head too
    u_trigger.at(t0 + set_latency + 1);
    if (round % 2 == 1) u_trigger.at(t0 + 40 + set_latency + 1);
    while (cycle < t0 + set_latency + set_window + 8 + 5 * round) @(negedge clk);

    // the early hits are decidable and matched, the head is not
    gap = (round < 3) ? 10 : tb_rng.range(1, 60);
    set_ctrl(1'b0, 1'b0);
    repeat (gap) @(negedge clk);
    set_ctrl(1'b1, 1'b0);
    repeat (800) @(negedge clk);
    foreach (late_ids[i])
      check(hits[late_ids[i]].sent_count == 1,
            $sformatf("enable_wait round %0d: %s matched behind the head, sent %0d times", round,
                      hit_text(late_ids[i]), hits[late_ids[i]].sent_count));
    foreach (head_ids[i])
      check(hits[head_ids[i]].sent_count == ((round % 2 == 1) ? 1 : 0),
            $sformatf("enable_wait round %0d: head %s sent %0d times", round, hit_text(head_ids[i]),
                      hits[head_ids[i]].sent_count));
  end

  // the same under load, with triggers while disabled
  hit_rate     = RATE_TRIGGERED;
  trigger_rate = RATE_TRIGGER * 2;
  for (int round = 0; round < 5; round++) begin
    repeat (tb_rng.range(600, 1500)) @(negedge clk);
    set_ctrl(1'b0, 1'b0);
    repeat (tb_rng.range(1, 200)) @(negedge clk);
    set_ctrl(1'b1, 1'b0);
  end
  hit_rate = 0.0;
  drain();
  check_counters("enable_wait", value);
endtask

// ============================================================================
// enable_traffic: disable and enable under traffic, settings refused and
// accepted
// ============================================================================
task automatic test_enable_traffic();
  longint value[CNT_N];
  start();
  for (int round = 0; round < 4; round++) begin
    bit mode;
    mode = round[0];
    set_ctrl(1'b1, mode);
    hit_rate     = mode ? RATE_TRIGGERLESS : RATE_TRIGGERED;
    trigger_rate = mode ? 0.0 : RATE_TRIGGER;
    repeat (tb_rng.range(2000, 4000)) @(negedge clk);
    // Triggered hits wait at least 404 clocks in the buffer, so these are
    // refused. In triggerless mode the buffer and the output FIFO may have
    // drained already, and the model decides.
    set_ctrl(1'b0, mode);
    reg_write(R_LATENCY, 300, mode ? 2 : 1);
    reg_write(R_WINDOW, 6, mode ? 2 : 1);
    reg_write(R_AGE_LIMIT, AGE_LIMIT_RESET + 1, mode ? 2 : 1);
    set_ctrl(1'b0, !mode, mode ? 2 : 1);
    repeat (tb_rng.range(100, 600)) @(negedge clk);
    reg_write(R_FRAME_MAX, tb_rng.range(1, 16));
    hit_rate = 0.0;
    drain();
    reg_write(R_AGE_LIMIT, AGE_LIMIT_RESET + 1);
    reg_write(R_LATENCY, (round < 2) ? 300 : LATENCY_RESET);
    reg_write(R_WINDOW, (round < 2) ? 6 : WINDOW_RESET);
    set_ctrl(1'b0, !mode);
  end
  reg_write(R_FRAME_MAX, FRAME_MAX_RESET);
  set_ctrl(1'b1, ctrl_mode);
  hit_rate     = RATE_TRIGGERED;
  trigger_rate = RATE_TRIGGER;
  repeat (3000) @(negedge clk);
  hit_rate = 0.0;
  drain();
  check_counters("enable_traffic", value);
  check_read_ages(AGE_LIMIT_RESET + 1, "enable_traffic");
endtask

// ============================================================================
// races: register accesses that meet traffic, frames and TS_RESET
// ============================================================================
task automatic test_races();
  longint    value[CNT_N];
  bit [31:0] data;
  start();

  // counters, STATUS and PEAK_LEVEL read, cleared and written under load
  set_ctrl(1'b1, 1'b0);
  hit_rate     = RATE_TRIGGERED;
  trigger_rate = RATE_TRIGGER * 2;
  for (int i = 0; i < 60; i++) begin
    int k;
    k = tb_rng.range(0, CNT_N - 1);
    reg_read(R_COUNT + 12'(4 * k), data);
    reg_read(R_STATUS, data);
    if (i % 3 == 0) reg_write(R_COUNT + 12'(4 * k), tb_rng.next32());
    if (i % 7 == 0) reg_write(R_COUNT + 12'(4 * CNT_PEAK_LEVEL), 32'd0);
    repeat (tb_rng.range(5, 60)) @(negedge clk);
  end

  // FRAME_MAX rewritten while frames are on the link
  set_ctrl(1'b0, 1'b0);
  hit_rate = 0.0;
  drain();
  configure(1'b1);
  set_ctrl(1'b1, 1'b1);
  hit_rate = 0.3;
  for (int i = 0; i < 40; i++) begin
    while (u_link.state != u_link.S_HITS) @(negedge clk);
    repeat (tb_rng.range(0, 20)) @(negedge clk);
    reg_write(R_FRAME_MAX, tb_rng.range(1, 16));
  end
  reg_write(R_FRAME_MAX, FRAME_MAX_RESET);

  // TS_RESET pulses in consecutive clocks under load
  for (int i = 0; i < 3; i++) begin
    repeat (tb_rng.range(1200, 1500)) @(negedge clk);
    @(negedge clk);
    ts_reset = 1'b1;
    repeat (2 + i) @(negedge clk);
    ts_reset = 1'b0;
  end
  set_ctrl(1'b0, 1'b1);
  hit_rate = 0.0;
  drain();

  // settings writes around a TS_RESET event clock, disabled and idle
  for (int offset = 0; offset < 6; offset++) begin
    repeat (1200) @(negedge clk);
    fork
      begin
        repeat (offset) @(negedge clk);
        pulse_ts_reset();
      end
      reg_write(R_LATENCY, (offset % 2 == 0) ? 300 : LATENCY_RESET);
    join
    reg_write(R_WINDOW, (offset % 2 == 0) ? 8 : WINDOW_RESET);
  end

  // byte strobes on the settings
  reg_write(R_LATENCY, 32'h0000_0064, 0, 4'b0001);
  reg_write(R_LATENCY, 32'h0000_0100, 0, 4'b0010);
  reg_write(R_AGE_LIMIT, 32'h0000_0300, 0, 4'b0010);
  reg_write(R_WINDOW, 32'h0000_4010, 1, 4'b0011);
  reg_write(R_WINDOW, 32'h0000_4010, 0, 4'b0001);
  reg_read(R_LATENCY, data);
  reg_read(R_WINDOW, data);
  reg_read(R_AGE_LIMIT, data);
  configure(1'b0);
  clear_counters();
  set_ctrl(1'b1, 1'b0);
  hit_rate     = RATE_TRIGGERED;
  trigger_rate = RATE_TRIGGER;
  repeat (3000) @(negedge clk);
  hit_rate = 0.0;
  drain();
  check_counters("races", value);
endtask

// ============================================================================
// pair_enable: pairs disabled and enabled under traffic
// ============================================================================
task automatic test_pair_enable();
  longint value[CNT_N];
  int     words;
  words = (PAIRS + 31) / 32;
  start();
  configure(1'b1);
  set_ctrl(1'b1, 1'b1);
  hit_rate = RATE_TRIGGERLESS * 2;
  figures_start();
  for (int round = 0; round < 6; round++) begin
    for (int w = 0; w < words; w++) reg_write(R_PAIR_ENABLE + 12'(4 * w), tb_rng.next32());
    repeat (tb_rng.range(500, 3000)) @(negedge clk);
  end
  for (int w = 0; w < words; w++) reg_write(R_PAIR_ENABLE + 12'(4 * w), 32'd0);
  repeat (3000) @(negedge clk);
  for (int w = 0; w < words; w++) reg_write(R_PAIR_ENABLE + 12'(4 * w), 32'hFFFF_FFFF);
  repeat (2000) @(negedge clk);
  figures_on = 1'b0;
  hit_rate   = 0.0;
  drain();
  check_counters("pair_enable", value);
  check(value[CNT_MASKED] > 0, $sformatf("pair_enable: masked hits counted (%0d)", value[CNT_MASKED]));
  check_read_ages(set_age_limit, "pair_enable");
  print_rate("pair_enable");
endtask

// ============================================================================
// buffer_full: the buffer full for longer than 2,048 clocks
// ============================================================================
// A full buffer stays full only while a hit there waits less than AGE_LIMIT,
// or the expired front drains it. A trigger every 100 clocks with WINDOW 32
// matches 32 % of the hits, more than the link's 0.23 hits per clock, so a
// matched head waits for room and the head is decided at about 0.72 hits
// per clock, below the reads. A full buffer is then passed in about 1,420
// clocks, and hits read at most 324 clocks old never expire.
bit periodic_on = 1'b0;

task automatic test_buffer_full();
  longint value[CNT_N];
  start();
  configure(1'b0, LATENCY_MAX, WINDOW_MAX, AGE_LIMIT_MAX);
  set_ctrl(1'b1, 1'b0);

  // short EoCs, so that hits are read young
  eoc_depth = 2;
  hit_rate  = 1.2;
  figures_start();
  full_watch = 1'b1;
  periodic_on = 1'b1;
  fork
    watch_full();
    while (periodic_on) begin
      u_trigger.at(cycle + 1);
      repeat (100) @(negedge clk);
    end
  join_none
  repeat (run_clocks(20000)) @(negedge clk);
  full_watch = 1'b0;
  figures_on = 1'b0;

  // disabled and enabled again while full
  set_ctrl(1'b0, 1'b0);
  repeat (500) @(negedge clk);
  set_ctrl(1'b1, 1'b0);
  repeat (3000) @(negedge clk);
  periodic_on = 1'b0;
  hit_rate    = 0.0;
  eoc_depth   = E_DEPTH;
  drain(400000);
  check_counters("buffer_full", value);
  check(full_longest > 2048, $sformatf("buffer_full: buffer full for %0d clocks", full_longest));
  check(value[CNT_OVERFLOW] > 0, $sformatf("buffer_full: overflow counted (%0d)", value[CNT_OVERFLOW]));
  check_read_ages(set_age_limit, "buffer_full");
  check_sent_ages(set_age_limit + framer_bound_of(set_frame_max), "buffer_full");
  print_rate("buffer_full");
  $display("buffer_full: buffer full for up to %0d clocks, peak %0d of DEPTH %0d", full_longest,
           value[CNT_PEAK_LEVEL], DEPTH);
endtask

// ============================================================================
// ts_reset: TS_RESET under full traffic, reads in flight, frame on the wire
// ============================================================================
task automatic pulse_ts_reset();
  @(negedge clk);
  ts_reset = 1'b1;
  @(negedge clk);
  ts_reset = 1'b0;
endtask

task automatic test_ts_reset();
  longint value[CNT_N];
  start();
  for (int round = 0; round < 6; round++) begin
    bit mode;
    int waited;
    mode = (round >= 3);
    if (round == 3) begin
      set_ctrl(1'b0, 1'b0);
      hit_rate = 0.0;
      drain();
      configure(1'b1);
    end
    set_ctrl(1'b1, mode);
    hit_rate     = mode ? 1.0 : RATE_TRIGGERED;
    trigger_rate = mode ? 0.0 : RATE_TRIGGER * 4;
    repeat (tb_rng.range(1500, 3000)) @(negedge clk);
    waited = 0;
    while (!(u_link.state == u_link.S_HITS && eoc_read === 1'b1) && waited < 10000) begin
      @(negedge clk);
      waited++;
    end
    check(waited < 10000, "ts_reset: a frame on the wire and a read in flight");
    pulse_ts_reset();
    if (round == 2) begin
      // two pulses close together
      repeat (tb_rng.range(3, 40)) @(negedge clk);
      pulse_ts_reset();
    end
  end
  repeat (3000) @(negedge clk);
  hit_rate = 0.0;
  drain();
  check_counters("ts_reset", value);
  check(value[CNT_FLUSHED] > 0, $sformatf("ts_reset: flushed hits counted (%0d)", value[CNT_FLUSHED]));
endtask

// ============================================================================
// keepalive: empty frames after IDLE_FRAME clocks
// ============================================================================
task automatic test_keepalive();
  longint gap;
  int     values[5];
  longint frames_before;
  start();
  values = '{IDLE_FRAME_RESET, 1, 37, 500, 3000};
  foreach (values[i]) begin
    reg_write(R_IDLE_FRAME, values[i]);
    repeat (values[i] + 40) @(negedge clk);
    void'(u_link.take_start_gap());
    frames_before = link_frames;
    repeat (3 * values[i] + 200) @(negedge clk);
    gap = u_link.take_start_gap();
    check(link_frames - frames_before >= 2,
          $sformatf("keepalive: IDLE_FRAME %0d, %0d frames", values[i], link_frames - frames_before));
    check(gap == ((values[i] > 5) ? values[i] : 5),
          $sformatf("keepalive: IDLE_FRAME %0d, frames %0d clocks apart", values[i], gap));
    $display("keepalive: IDLE_FRAME %0d, frame starts up to %0d clocks apart", values[i], gap);
  end

  // off
  reg_write(R_IDLE_FRAME, 0);
  repeat (50) @(negedge clk);
  frames_before = link_frames;
  repeat (70000) @(negedge clk);
  check(link_frames == frames_before, $sformatf("keepalive: IDLE_FRAME 0, %0d frames", link_frames - frames_before));

  // between sparse hits
  reg_write(R_IDLE_FRAME, 200);
  configure(1'b1);
  set_ctrl(1'b1, 1'b1);
  hit_rate = 0.004;
  repeat (6000) @(negedge clk);
  hit_rate = 0.0;
  drain();
endtask

// ============================================================================
// latency_write_due: hits due at once after a clear of the decision ring
// ============================================================================
int tick_of[longint];   // tick on the bus, by clock
bit tick_watch = 1'b0;

task automatic watch_ticks();
  while (tick_watch) begin
    @(negedge clk);
    tick_of[cycle] = int'(gray_decode(ts_gray[10:0]));
  end
endtask

// Every kept hit of a run is either sent or discarded, or expired behind a
// head that waits
task automatic check_discarded(input string what, input longint value[CNT_N], input int kept, input int behind);
  check(value[CNT_DISCARDED] + value[CNT_SENT] + value[CNT_EXPIRED] == kept,
        $sformatf("%s: DISCARDED %0d, SENT %0d and EXPIRED %0d for %0d hits kept at their read", what,
                  value[CNT_DISCARDED], value[CNT_SENT], value[CNT_EXPIRED], kept));
  check(behind > 0, $sformatf("%s: %0d hits due at once with their ring bit cleared and not written since", what,
                              behind));
  $display("%s: %0d hits kept, %0d of them due at once with their ring bit cleared, %0d discarded, %0d sent", what,
           kept, behind, value[CNT_DISCARDED], value[CNT_SENT]);
endtask

// LATENCY written while disabled and idle clears the ring at the end of
// clock a + 1, so a hit of clock h with h + LATENCY + WINDOW - 1 <= a + 1
// finds its bit cleared and never written again when it is read after
// ENABLE is set. After a reset the ring is clear, and an older hit still in
// the matrix can be read at an age above DECIDE_AGE plus the ticks since
// the reset, with its bit never written since.
task automatic test_latency_write_due();
  longint value[CNT_N];
  longint from;
  longint clear_clock[$];
  longint enable_clock[$];
  int     kept;
  int     behind;
  int     reset_ticks[5];
  start();
  tick_watch = 1'b1;
  fork
    watch_ticks();
  join_none
  drain_min = 60;
  drain_max = T_COL;
  hit_rate  = 0.3;
  repeat (200) @(negedge clk);

  // LATENCY 20 written while idle, then ENABLE set, no triggers; the last
  // round with triggers
  from = cycle;
  for (int round = 0; round < 5; round++) begin
    set_ctrl(1'b0, 1'b0);
    wait_idle();
    reg_write(R_LATENCY, 20);
    clear_clock.push_back(clear_at[$]);
    set_ctrl(1'b1, 1'b0);
    enable_clock.push_back(enable_hist[$].access + 1);
    if (round == 4) trigger_rate = 0.02;
    repeat ((round == 4) ? 3000 : tb_rng.range(300, 600)) @(negedge clk);
  end
  hit_rate = 0.0;
  drain();
  check_counters("latency_write_due after the write", value);
  kept   = 0;
  behind = 0;
  foreach (hits[id]) begin
    int round;
    if (hits[id].return_cycle < from || hit_kept(id) != 1) continue;
    kept++;
    round = -1;
    foreach (enable_clock[i]) if (enable_clock[i] <= hits[id].return_cycle + 1) round = i;
    if (round >= 0 && hits[id].hit_cycle + set_latency + set_window - 1 <= clear_clock[round]) behind++;
  end
  check_discarded("latency_write_due after the write", value, kept, behind);
  score_windows(enable_clock[4], cycle, "latency_write_due after the write");

  // ENABLE set in the first clocks after a reset, the EoCs kept through it.
  // The reset falls at the given tick, so that the older hits are read at
  // ages around 2,110 minus that tick, at most AGE_LIMIT and above
  // DECIDE_AGE.
  reset_ticks = '{1625, 1640, 1655, 1670, 1685};
  foreach (reset_ticks[round]) begin
    string  name;
    longint reset_at;
    name     = $sformatf("latency_write_due reset at tick %0d", reset_ticks[round]);
    hit_rate = 0.3;
    wait_tick(reset_ticks[round]);
    reset_at = cycle;
    pin_reset(2);
    set_ctrl(1'b1, 1'b0);
    repeat (600) @(negedge clk);
    hit_rate = 0.0;
    drain();
    check_counters(name, value);
    kept   = 0;
    behind = 0;
    foreach (hits[id]) begin
      longint    r;
      int        age;
      bit [31:0] ctrl;
      r = hits[id].return_cycle;
      if (hits[id].read_cycle <= reset_at || r < 0) continue;
      ctrl = enable_word_at(-1, r + 1);
      if (!ctrl[0]) continue;
      if (hits[id].epoch_bit != bus_epoch_of[(r + 1) % 4096]) continue;
      age = (tick_of[r + 1] - int'(hits[id].word[15:5])) & 11'h7FF;
      if (age > set_age_limit) continue;
      kept++;
      if (age - (set_latency + set_window - 1) > tick_of[r + 1]) behind++;
    end
    check(value[CNT_SENT] == 0, $sformatf("%s: no hit sent with no trigger (%0d)", name, value[CNT_SENT]));
    check_discarded(name, value, kept, behind);
  end
  tick_watch = 1'b0;
  drain_min  = 2;
endtask

// ============================================================================
// ts_reset_keepalive: TS_RESET around the end of a frame with a keepalive due
// ============================================================================
typedef struct {
  longint comma;
  int     count;
  bit     epoch_bit;
} frame_start_t;

frame_start_t frame_starts[$];
bit           start_watch = 1'b0;

// Frame starts taken from the monitor once the count byte is parsed
task automatic watch_starts();
  longint last;
  bit     waiting;
  last    = u_link.last_start;
  waiting = 1'b0;
  while (start_watch) begin
    @(negedge clk);
    if (waiting && u_link.state != u_link.S_COUNT) begin
      frame_start_t f;
      f.comma     = last;
      f.count     = u_link.frame.count;
      f.epoch_bit = u_link.frame.epoch_bit;
      frame_starts.push_back(f);
      waiting = 1'b0;
    end
    if (u_link.last_start != last) begin
      last    = u_link.last_start;
      waiting = 1'b1;
    end
  end
endtask

// Triggerless at one hit per clock, so that frames of 16 hits run back to
// back, 69 clocks apart, and with IDLE_FRAME 54 a keepalive frame is due at
// every frame end. The pulse p is swept from four clocks before the clock L
// of a frame's CRC low byte to four after it. No frame starts in the event
// clock e = p + 1. A pulse in L - 4 to L leaves the output FIFO empty, so a
// keepalive frame with the new epoch bit starts at the next comma, in L + 1,
// or in e + 1 when e is that comma.
task automatic test_ts_reset_keepalive();
  longint value[CNT_N];
  longint pulses[$];
  longint crc_lows[$];
  bit     new_epoch[$];
  start();
  configure(1'b1);
  reg_write(R_IDLE_FRAME, 54);
  set_ctrl(1'b1, 1'b1);
  hit_rate    = 1.0;
  start_watch = 1'b1;
  fork
    watch_starts();
  join_none
  repeat (1500) @(negedge clk);

  // pulses more than A_READ_MAX apart
  for (int offset = -4; offset <= 4; offset++) begin
    while (!(u_link.state == u_link.S_HITS && u_link.bytes_left == 3)) @(negedge clk);
    crc_lows.push_back(cycle + 4);
    repeat (4 + offset) @(negedge clk);
    ts_reset = 1'b1;
    pulses.push_back(cycle);
    @(negedge clk);
    ts_reset = 1'b0;
    new_epoch.push_back(ts_gray[11]);
    repeat (1300) @(negedge clk);
  end
  hit_rate = 0.0;
  drain(400000);
  start_watch = 1'b0;
  check_counters("ts_reset_keepalive", value);
  check(value[CNT_FLUSHED] > 0, $sformatf("ts_reset_keepalive: flushed hits counted (%0d)", value[CNT_FLUSHED]));

  foreach (pulses[i]) begin
    longint event_clock;
    longint crc_low;
    int     offset;
    int     next;
    string  name;
    event_clock = pulses[i] + 1;
    crc_low     = crc_lows[i];
    offset      = int'(pulses[i] - crc_low);
    name        = $sformatf("ts_reset_keepalive: pulse %0d clocks from a CRC low byte", offset);
    next        = -1;
    foreach (frame_starts[j]) begin
      check(frame_starts[j].comma != event_clock,
            $sformatf("%s: frame started in the event clock %0d", name, event_clock));
      if (next < 0 && frame_starts[j].comma > event_clock) next = j;
    end
    if (next < 0) begin
      check(1'b0, $sformatf("%s: a frame after the event clock %0d", name, event_clock));
      continue;
    end
    check(frame_starts[next].epoch_bit == new_epoch[i],
          $sformatf("%s: first frame after the event, comma in %0d, with the new epoch bit", name,
                    frame_starts[next].comma));
    if (offset <= 0) begin
      longint expect_comma;
      expect_comma = (offset == 0) ? event_clock + 1 : crc_low + 1;
      check(frame_starts[next].comma == expect_comma && frame_starts[next].count == 0,
            $sformatf("%s: frame with its comma in %0d and %0d hits, keepalive expected in %0d", name,
                      frame_starts[next].comma, frame_starts[next].count, expect_comma));
    end
  end
  $display("ts_reset_keepalive: %0d pulses, %0d frame starts checked", pulses.size(), frame_starts.size());
endtask

// ============================================================================
// reset: the block reset in mid-traffic, then an access at every port in the
// first clocks after it
// ============================================================================
task automatic first_cycle_access(input int offset);
  bit [31:0] data;
  repeat (offset) @(negedge clk);
  for (int i = 0; i < 4; i++) void'(u_matrix.inject(tb_rng.range(0, PAIRS - 1), 1));
  u_trigger.at(cycle + 1);
  fork
    pulse_ts_reset();
    reg_read(R_ID, data);
    set_ctrl(1'b1, 1'b0);
  join
  repeat (6) @(negedge clk);
  reg_read(R_STATUS, data);
endtask

// The pixel matrix shares the chip's reset in the reset test, so its EoCs are
// empty when the block leaves reset; reset_eoc_kept keeps them.
task automatic test_reset(input bit keep_eoc = 1'b0);
  longint value[CNT_N];
  start();
  set_ctrl(1'b1, 1'b0);
  hit_rate     = RATE_TRIGGERED;
  trigger_rate = RATE_TRIGGER * 4;
  for (int round = 0; round < 6; round++) begin
    int waited;
    repeat (tb_rng.range(1000, 3000)) @(negedge clk);
    waited = 0;
    while (!(u_link.state == u_link.S_HITS) && waited < 10000) begin
      @(negedge clk);
      waited++;
    end
    if (!keep_eoc) u_matrix.clear();
    pin_reset(2 + round);
    first_cycle_access(round % 4);
  end
  repeat (2000) @(negedge clk);
  hit_rate = 0.0;
  drain();
  check_counters("reset", value);
endtask

// No port takes or offers a transfer while the reset pin is low, nor at the
// first two edges after it rises, which the synchronizer still holds. The
// first edge of a run is skipped, because a flop that starts at a random
// value clears only at the falling edge of the pin.
int since_rise = 0;

always @(posedge clk) begin
  since_rise = (rst_n === 1'b1) ? since_rise + 1 : 0;
  if ($time > PERIOD && (rst_n === 1'b0 || since_rise <= 2)) begin
    check(apb_pready !== 1'b1, $sformatf("apb_pready low in reset (%0d edges after the pin)", since_rise));
    check(eoc_read !== 1'b1, $sformatf("eoc_read low in reset (%0d edges after the pin)", since_rise));
    check(link_k === 1'b1 && link_data === K28_5, $sformatf("K28.5 on the link in reset (%0d edges after the pin)", since_rise));
    check(ts_gray === 12'd0, $sformatf("ts_gray 0 in reset (%0d edges after the pin)", since_rise));
  end
end
