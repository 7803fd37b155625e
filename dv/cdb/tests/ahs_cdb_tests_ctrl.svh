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
