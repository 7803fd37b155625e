// ============================================================================
// ahs_cdb_tests_load.svh : load, overload and expiry tests
// ============================================================================
/*verilator coverage_off*/

localparam real RATE_TRIGGERED   = 80.0e6 / 125.0e6;
localparam real RATE_TRIGGERLESS = 25.0e6 / 125.0e6;
localparam real RATE_TRIGGER     = 1.0e6 / 125.0e6;

// Clocks of a load run; +CLOCKS overrides
function automatic int run_clocks(input int clocks);
  int c;
  if ($value$plusargs("CLOCKS=%d", c)) return c;
  return clocks;
endfunction

// Buffer level from STATUS, polled while traffic runs. The buffer counts as
// full while every poll finds it within FULL_SLACK of DEPTH, because a head
// that leaves and a hit that overflows in the same clock keep the level
// moving by one.
localparam int FULL_SLACK = 4;

longint full_since   = -1;
longint full_longest = 0;
bit     full_watch   = 1'b0;

task automatic watch_full();
  bit [31:0] status;
  while (full_watch) begin
    reg_read(R_STATUS, status);
    if (int'(status[28:16]) >= DEPTH - FULL_SLACK) begin
      if (full_since < 0) full_since = cycle;
      if (cycle - full_since > full_longest) full_longest = cycle - full_since;
    end else begin
      full_since = -1;
    end
  end
endtask

// Every sent hit no older than the limit when its frame ended
function automatic void check_sent_ages(input longint limit, input string what);
  int     over;
  longint worst;
  over  = 0;
  worst = 0;
  foreach (hits[id]) begin
    longint age;
    if (hits[id].sent_count == 0) continue;
    age = hits[id].sent_cycle - hits[id].hit_cycle;
    if (age > worst) worst = age;
    if (age > limit && over++ < 5)
      check(1'b0, $sformatf("%s: %s sent at age %0d, above %0d", what, hit_text(id), age, limit));
  end
  check(over == 0, $sformatf("%s: %0d sent hits older than %0d clocks at their frame's end", what, over, limit));
  $display("%s: oldest sent hit %0d clocks from its pixel to its frame's end (limit %0d)", what, worst, limit);
endfunction

// ============================================================================
// triggered: 80 Mhit/s, triggers at 1 MHz, LATENCY 400, WINDOW 4
// ============================================================================
task automatic test_triggered();
  longint value[CNT_N];
  longint from;
  int     clocks;
  clocks = run_clocks(60000);
  start();
  set_ctrl(1'b1, 1'b0);
  hit_rate     = RATE_TRIGGERED;
  trigger_rate = RATE_TRIGGER;
  repeat (1000) @(negedge clk);
  figures_start();
  latency_on = 1'b1;
  from       = cycle;
  repeat (clocks) @(negedge clk);
  figures_on = 1'b0;
  hit_rate   = 0.0;
  drain();
  check_counters("triggered", value);
  if (DEPTH >= 1024) begin
    check(value[CNT_OVERFLOW] == 0, $sformatf("triggered: no overflow (%0d)", value[CNT_OVERFLOW]));
    check(value[CNT_LATE] == 0, $sformatf("triggered: no late drop (%0d)", value[CNT_LATE]));
    check(value[CNT_EXPIRED] == 0, $sformatf("triggered: no expired hit (%0d)", value[CNT_EXPIRED]));
  end
  score_windows(from, cycle, "triggered",
                value[CNT_OVERFLOW] == 0 && value[CNT_LATE] == 0 && value[CNT_EXPIRED] == 0);
  print_rate("triggered");
  $display("triggered: buffer peak %0d of DEPTH %0d", value[CNT_PEAK_LEVEL], DEPTH);
  $display("triggered: overflow %0d, late %0d, expired %0d", value[CNT_OVERFLOW], value[CNT_LATE],
           value[CNT_EXPIRED]);
  print_link("triggered");
  print_latency("triggered");
endtask

// ============================================================================
// triggerless: 25 Mhit/s, every hit sent in read order
// ============================================================================
task automatic test_triggerless();
  longint value[CNT_N];
  int     clocks;
  clocks = run_clocks(40000);
  start();
  configure(1'b1);
  set_ctrl(1'b1, 1'b1);
  hit_rate = RATE_TRIGGERLESS;
  repeat (500) @(negedge clk);
  figures_start();
  latency_on    = 1'b1;
  latency_check = 1'b0;
  link_busy  = 0;
  link_clocks = 0;
  link_hits  = 0;
  repeat (clocks) @(negedge clk);
  print_link("triggerless");
  figures_on = 1'b0;
  hit_rate   = 0.0;
  drain();
  check_counters("triggerless", value);
  check(value[CNT_SENT] == value[CNT_HITS_READ],
        $sformatf("triggerless: every hit read is sent (%0d of %0d)", value[CNT_SENT], value[CNT_HITS_READ]));
  foreach (hits[id])
    if (hits[id].return_cycle >= 0 && hits[id].sent_count != 1)
      check(1'b0, $sformatf("triggerless: %s sent %0d times", hit_text(id), hits[id].sent_count));
  print_rate("triggerless");
  print_latency("triggerless");
endtask

// ============================================================================
// Overload: every EoC pending at once until hits expire
// ============================================================================
// Frames of a saturated link since the last call: busy clocks per clock and
// the share of frames that carry FRAME_MAX hits
longint sat_busy   = 0;
longint sat_clocks = 0;
longint sat_frames = 0;
longint sat_full   = 0;

function automatic void saturation_start();
  sat_busy   = link_busy;
  sat_clocks = link_clocks;
  sat_frames = frames_checked;
  sat_full   = frames_full;
endfunction

// Role of the saturated-link figure at the reset AGE_LIMIT
localparam int BUSY_CHECKED  = 0;   // one check among the others
localparam int BUSY_REPORTED = 1;   // printed, not checked
localparam int BUSY_ALONE    = 2;   // the only check of the verdict

// A target test passes or fails on its target checks alone. Every other
// check of the same run is reported, and decides the verdict of the test
// that runs the same stimulus with the figure reported only.
bit     target_alone  = 1'b0;
int     target_passed = 0;
int     target_failed = 0;
string  target_other  = "";

function automatic void target_check(input bit ok, input string what);
  if (ok) target_passed++;
  else target_failed++;
  check(ok, what);
endfunction

// Two phases with the EoCs kept short, so that hits are read young and the
// link saturates: at the reset AGE_LIMIT the buffer level cannot pass about
// AGE_LIMIT hits and only expiry is reached; at the largest AGE_LIMIT the
// buffer overflows as well.
task automatic overload_run(input bit mode, input string what, input int busy_role = BUSY_CHECKED);
  longint value[CNT_N];
  int     clocks;
  clocks = run_clocks(15000);
  start();
  for (int phase = 0; phase < 2; phase++) begin
    string name;
    real   busy;
    string busy_text;
    name = $sformatf("%s AGE_LIMIT %0d", what, (phase == 0) ? AGE_LIMIT_RESET : AGE_LIMIT_MAX);
    if (mode) configure(1'b1, LATENCY_RESET, WINDOW_RESET, (phase == 0) ? AGE_LIMIT_RESET : AGE_LIMIT_MAX);
    else configure(1'b0, LATENCY_RESET, WINDOW_MAX, (phase == 0) ? AGE_LIMIT_RESET : AGE_LIMIT_MAX);
    clear_counters();
    set_ctrl(1'b1, mode);
    eoc_depth    = 2;
    hit_rate     = 1.5;
    trigger_rate = mode ? 0.0 : 10.0e6 / 125.0e6;
    figures_start();
    full_longest = 0;
    full_watch   = 1'b1;
    fork
      watch_full();
    join_none
    repeat (2000) @(negedge clk);
    saturation_start();
    repeat (clocks) @(negedge clk);
    // a frame's comma is counted with its counter byte, one clock late
    busy = real'(link_busy - sat_busy) / real'(link_clocks - sat_clocks);
    if (busy > 1.0) busy = 1.0;
    full_watch = 1'b0;
    figures_on = 1'b0;
    $display("%s: link busy %0.4f of %0d clocks, %0d frames, %0d of them with FRAME_MAX hits", name, busy,
             link_clocks - sat_clocks, frames_checked - sat_frames, frames_full - sat_full);
    busy_text = $sformatf("%s: frames back to back on the saturated link (%0.4f)", name, busy);
    if (phase == 1 || busy_role == BUSY_CHECKED) check(busy > 0.999, busy_text);
    else if (busy_role == BUSY_ALONE) target_check(busy > 0.999, busy_text);
    hit_rate     = 0.0;
    trigger_rate = 0.0;
    eoc_depth    = E_DEPTH;
    drain(400000);
    set_ctrl(1'b0, mode);
    check_counters(name, value);
    if (phase == 1)
      check(value[CNT_OVERFLOW] > 0, $sformatf("%s: buffer overflow reached (%0d)", name, value[CNT_OVERFLOW]));
    check(value[CNT_EXPIRED] > 0, $sformatf("%s: hits expired (%0d)", name, value[CNT_EXPIRED]));
    check_sent_ages(set_age_limit + framer_bound_of(set_frame_max), name);
    print_rate(name);
    $display("%s: buffer peak %0d of DEPTH %0d, full for up to %0d clocks", name, value[CNT_PEAK_LEVEL], DEPTH,
             full_longest);
  end
endtask

task automatic test_overload_triggerless();
  overload_run(1'b1, "overload_triggerless");
endtask

// The link misses saturation at the reset AGE_LIMIT in triggered mode. That
// figure alone is the verdict of overload_triggered_busy, so that
// overload_triggered still fails on any other check of the same run.
task automatic test_overload_triggered();
  overload_run(1'b0, "overload_triggered", BUSY_REPORTED);
endtask

task automatic test_overload_triggered_busy();
  target_alone = 1'b1;
  target_other = "overload_triggered";
  overload_run(1'b0, "overload_triggered_busy", BUSY_ALONE);
endtask

// ============================================================================
// expiry: FRAME_MAX 1 and a saturated link, at every DEPTH
// ============================================================================
task automatic test_expiry();
  longint value[CNT_N];
  int     clocks;
  clocks = run_clocks(50000);
  start();
  configure(1'b1, LATENCY_RESET, WINDOW_RESET, AGE_LIMIT_MAX);
  reg_write(R_FRAME_MAX, 1);
  set_ctrl(1'b1, 1'b1);
  hit_rate = 1.2;
  full_watch = 1'b1;
  fork
    watch_full();
  join_none
  repeat (clocks) @(negedge clk);
  full_watch = 1'b0;
  hit_rate   = 0.0;
  drain(400000);
  check_counters("expiry", value);
  check(value[CNT_EXPIRED] > 0, $sformatf("expiry: hits expired (%0d)", value[CNT_EXPIRED]));
  check_sent_ages(set_age_limit + framer_bound_of(1), "expiry");
  $display("expiry: buffer peak %0d of DEPTH %0d, full for up to %0d clocks", value[CNT_PEAK_LEVEL], DEPTH,
           full_longest);
endtask
