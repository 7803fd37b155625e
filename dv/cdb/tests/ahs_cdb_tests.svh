// ============================================================================
// ahs_cdb_tests.svh : hit buffer test helpers, smoke and register tests
// ============================================================================
/*verilator coverage_off*/

cdb_rng tb_rng;
longint unsure_at_clear = 0;

// ============================================================================
// Start, reset and settings
// ============================================================================
function automatic bit [31:0] pair_word_all(input int w);
  if (PAIRS >= 32 * (w + 1)) return 32'hFFFF_FFFF;
  if (PAIRS <= 32 * w) return 32'd0;
  return (32'd1 << (PAIRS - 32 * w)) - 32'd1;
endfunction

function automatic void shadows_reset();
  ctrl_enable    = 1'b0;
  ctrl_mode      = 1'b0;
  set_latency    = LATENCY_RESET;
  set_window     = WINDOW_RESET;
  set_age_limit  = AGE_LIMIT_RESET;
  set_frame_max  = FRAME_MAX_RESET;
  set_idle_frame = IDLE_FRAME_RESET;
  frame_max_now  = FRAME_MAX_RESET;
  frame_max_before = FRAME_MAX_RESET;
  for (int w = 0; w < 4; w++) set_pair_enable[w] = pair_word_all(w);
  returns_at_clear  = returns_valid;
  empty_at_clear    = returns_empty;
  triggers_at_clear = triggers_seen;
  unsure_at_clear   = triggers_unsure;
  frames_seen_at_clear = frames_checked;
  sent_at_clear     = sent_total;
endfunction

// Releases the reset pin and waits for the synchronizer
task automatic start();
  repeat (3) @(negedge clk);
  shadows_reset();
  rst_n = 1'b1;
  repeat (4) @(negedge clk);
  link_watch = 1'b1;
endtask

// Pin low for the given clocks from a falling edge. Hits in the EoCs stay,
// reads in flight are answered and a frame on the wire is cut.
task automatic pin_reset(input int clocks);
  @(negedge clk);
  while (frames_q.size() > 0) take_frame(frames_q.pop_front());
  rst_n      = 1'b0;
  link_watch = 1'b0;
  shadows_reset();
  last_sent_return = -1;
  unsent.delete();
  @(negedge clk);
  link_watch = 1'b1;
  repeat (clocks - 1) @(negedge clk);
  rst_n = 1'b1;
endtask

task automatic set_ctrl(input bit enable, input bit mode, input int expect_err = 0);
  reg_write(R_CTRL, {30'd0, mode, enable}, expect_err);
endtask

// Settings written while the block is disabled and idle
task automatic configure(input bit mode, input int latency = LATENCY_RESET, input int window = WINDOW_RESET,
                         input int age_limit = AGE_LIMIT_RESET);
  set_ctrl(1'b0, ctrl_mode);
  wait_idle();
  if (age_limit >= set_age_limit) begin
    reg_write(R_AGE_LIMIT, age_limit);
    reg_write(R_LATENCY, latency);
    reg_write(R_WINDOW, window);
  end else begin
    reg_write(R_LATENCY, latency);
    reg_write(R_WINDOW, window);
    reg_write(R_AGE_LIMIT, age_limit);
  end
  if (mode != ctrl_mode) set_ctrl(1'b0, mode);
endtask

// ============================================================================
// Waits
// ============================================================================
// STATUS.IDLE with an empty buffer, then the frame on the wire finished
task automatic wait_idle(input int tries = 20000);
  bit [31:0] status;
  int        n;
  n = 0;
  do begin
    reg_read(R_STATUS, status);
    n++;
  end while (!(status[1] && status[28:16] == 0) && n < tries);
  check(status[1] && status[28:16] == 0, $sformatf("block idle (STATUS 0x%08x)", status));
  wait_link_quiet();
endtask

task automatic wait_link_quiet(input int timeout = 20000);
  int waited;
  waited = 0;
  while (u_link.state != u_link.S_IDLE && waited < timeout) begin
    @(negedge clk);
    waited++;
  end
  repeat (2) @(negedge clk);
  while (frames_q.size() > 0) take_frame(frames_q.pop_front());
endtask

// No new hits; every hit in the matrix read
task automatic wait_matrix_empty(input int timeout = 200000);
  int waited;
  matrix_hold = 1'b1;
  waited      = 0;
  while ((u_matrix.total_waiting() > 0 || count_pending() > 0) && waited < timeout) begin
    @(negedge clk);
    waited++;
  end
  check(waited < timeout, $sformatf("matrix read empty in %0d clocks (%0d hits left)", timeout,
                                    u_matrix.total_waiting()));
  repeat (READ_LATENCY + 2) @(negedge clk);
endtask

// Matrix empty, then the block idle
task automatic drain(input int timeout = 200000);
  trigger_rate = 0.0;
  wait_matrix_empty(timeout);
  wait_idle();
  matrix_hold = 1'b0;
endtask

// ============================================================================
// Counters
// ============================================================================
// A keepalive frame can start while the counters are read, so the frames
// parsed are noted right after FRAMES is read
longint frames_at_read = 0;

task automatic read_counters(output longint value[CNT_N]);
  bit [31:0] data;
  for (int k = 0; k < CNT_N; k++) begin
    reg_read(R_COUNT + 12'(4 * k), data);
    value[k] = longint'(data);
    if (k == CNT_FRAMES) frames_at_read = frames_checked;
  end
endtask

// With the block idle: counters against the testbench's own counts
task automatic check_counters(input string what, output longint value[CNT_N]);
  longint outcomes;
  read_counters(value);
  outcomes = 0;
  for (int k = CNT_SENT; k <= CNT_EXPIRED; k++) outcomes += value[k];
  check(value[CNT_HITS_READ] == returns_valid - returns_at_clear,
        $sformatf("%s: HITS_READ %0d, valid returns %0d", what, value[CNT_HITS_READ], returns_valid - returns_at_clear));
  check(value[CNT_EMPTY_READS] == returns_empty - empty_at_clear,
        $sformatf("%s: EMPTY_READS %0d, empty returns %0d", what, value[CNT_EMPTY_READS],
                  returns_empty - empty_at_clear));
  check(value[CNT_TRIGGERS] >= triggers_seen - triggers_at_clear &&
        value[CNT_TRIGGERS] <= triggers_seen + triggers_unsure - triggers_at_clear - unsure_at_clear,
        $sformatf("%s: TRIGGERS %0d, pulses %0d and %0d in the first clocks after a reset", what,
                  value[CNT_TRIGGERS], triggers_seen - triggers_at_clear, triggers_unsure - unsure_at_clear));
  check(value[CNT_FRAMES] >= frames_at_read - frames_seen_at_clear &&
        value[CNT_FRAMES] <= frames_at_read - frames_seen_at_clear + 1,
        $sformatf("%s: FRAMES %0d, frames parsed %0d and one on the link at most", what, value[CNT_FRAMES],
                  frames_at_read - frames_seen_at_clear));
  check(value[CNT_SENT] == sent_total - sent_at_clear,
        $sformatf("%s: SENT %0d, hits parsed %0d", what, value[CNT_SENT], sent_total - sent_at_clear));
  check(outcomes == value[CNT_HITS_READ],
        $sformatf("%s: hits read %0d = sent + counted drops %0d", what, value[CNT_HITS_READ], outcomes));
  $display("%s: counters", what);
  for (int k = 0; k < CNT_N; k++) $display("  %s %0d", padded(COUNTER_NAME[k], 18), value[k]);
endtask

function automatic string padded(input string text, input int width);
  string result;
  result = text;
  while (result.len() < width) result = {result, " "};
  return result;
endfunction

task automatic clear_counters();
  for (int k = 0; k < CNT_N; k++) reg_write(R_COUNT + 12'(4 * k), 32'd0);
  returns_at_clear  = returns_valid;
  empty_at_clear    = returns_empty;
  triggers_at_clear = triggers_seen;
  unsure_at_clear   = triggers_unsure;
  frames_seen_at_clear = frames_checked;
  sent_at_clear     = sent_total;
endtask

// ============================================================================
// Trigger windows, independently of the model
// ============================================================================
// ENABLE (word -1) or a PAIR_ENABLE word in clock k: the last accepted write
// whose access cycle lies before k, since the last reset
function automatic bit [31:0] enable_word_at(input int word, input longint k);
  for (int i = enable_hist.size() - 1; i >= 0; i--) begin
    if (enable_hist[i].access >= k) continue;
    if (enable_hist[i].word == -2) return (word < 0) ? 32'd0 : pair_word_all(word);
    if (enable_hist[i].word == word) return enable_hist[i].value;
  end
  return (word < 0) ? 32'd0 : pair_word_all(word);
endfunction

function automatic int epoch_at(input longint k);
  int n;
  n = 0;
  foreach (epoch_change[i]) if (epoch_change[i] <= k) n++;
  return n;
endfunction

// 1 when the hit was kept at its classification, 0 when it was dropped there,
// -1 when a reset fell between its pixel and its read
function automatic int hit_kept(input int id);
  longint    r;
  longint    h;
  bit [31:0] ctrl;
  bit [31:0] pairs;
  r = hits[id].return_cycle;
  h = hits[id].hit_cycle;
  foreach (enable_hist[i])
    if (enable_hist[i].word == -2 && enable_hist[i].access > h - 8 && enable_hist[i].access <= r + 1) return -1;
  ctrl  = enable_word_at(-1, r + 1);
  pairs = enable_word_at(hits[id].pair / 32, r + 1);
  if (!ctrl[0]) return 0;
  if (!pairs[hits[id].pair % 32]) return 0;
  if (epoch_at(r + 1) != hits[id].epoch) return 0;
  if (r + 1 - h > set_age_limit) return 0;
  return 1;
endfunction

// Place of a hit against the triggers of its epoch: 1 inside a window, 0
// outside every window, -1 when a clear of the ring may have taken a
// selecting trigger away
function automatic int window_class(input int id, input int latency, input int window);
  int      lo;
  int      hi;
  longint  h;
  bit      unsure;
  unsure = 1'b0;
  h      = hits[id].hit_cycle;
  lo     = 0;
  hi     = triggers.size();
  while (lo < hi) begin
    int mid;
    mid = (lo + hi) / 2;
    if (triggers[mid].cycle < h + latency - 2) lo = mid + 1;
    else hi = mid;
  end
  for (int i = lo; i < triggers.size() && triggers[i].cycle <= h + latency + window + 2; i++) begin
    int  distance;
    bit  cleared;
    if (triggers[i].epoch != hits[id].epoch) continue;
    distance = int'((triggers[i].tick - hits[id].word[15:5]) & 11'h7FF);
    if (distance < latency || distance > latency + window - 1) continue;
    cleared = 1'b0;
    foreach (clear_at[c])
      if (clear_at[c] >= triggers[i].cycle && clear_at[c] <= triggers[i].cycle + 2100) cleared = 1'b1;
    if (!cleared) return 1;
    unsure = 1'b1;
  end
  return unsure ? -1 : 0;
endfunction

// Every hit returned in [from, to): a dropped hit is never sent; a kept hit
// in a window is sent exactly once when nothing else could drop it
// (strict), a kept hit outside every window never
function automatic void score_windows(input longint from, input longint to, input string what,
                                      input bit strict = 1'b1);
  longint counts[6];
  int     failures;
  failures = 0;
  foreach (counts[i]) counts[i] = 0;
  foreach (hits[id]) begin
    int  kept;
    int  place;
    bit  ok;
    if (hits[id].return_cycle < from || hits[id].return_cycle >= to) continue;
    kept  = hit_kept(id);
    place = (kept == 1) ? window_class(id, set_latency, set_window) : -1;
    if (kept == 0) begin
      counts[0]++;
      ok = (hits[id].sent_count == 0);
    end else if (kept < 0 || place < 0) begin
      counts[1]++;
      ok = (hits[id].sent_count <= 1);
    end else if (place == 1) begin
      counts[2]++;
      if (hits[id].sent_count == 1) counts[3]++;
      ok = strict ? (hits[id].sent_count == 1) : (hits[id].sent_count <= 1);
    end else begin
      counts[4]++;
      ok = (hits[id].sent_count == 0);
    end
    if (!ok && failures++ < 10)
      check(1'b0, $sformatf("%s: %s (%s), sent %0d times", what, hit_text(id),
                            (kept == 0) ? "dropped at its read" : (place == 1) ? "in a trigger window" :
                            (place == 0) ? "outside every window" : "not predicted", hits[id].sent_count));
  end
  check(failures == 0, $sformatf("%s: %0d hits against the trigger windows", what, failures));
  $display("%s: %0d hits in a window (%0d sent once), %0d outside every window (none sent), %0d dropped at their read, %0d left to the model",
           what, counts[2], counts[3], counts[4], counts[0], counts[1]);
endfunction

// ============================================================================
// Figures
// ============================================================================
function automatic void figures_start();
  figures_on     = 1'b1;
  rate_clocks    = 0;
  rate_reads     = 0;
  pair_wait_max  = 0;
  pair_wait_pair = -1;
  for (int p = 0; p < PAIRS; p++) pending_since[p] = -1;
endfunction

function automatic void print_latency(input string what);
  longint running;
  $display("%s: latency of %0d sent hits: mean %0.1f, max %0d clocks, %0d above %0d", what, latency_count,
           (latency_count > 0) ? real'(latency_sum) / real'(latency_count) : 0.0, latency_max, latency_over,
           latency_limit);
  running = 0;
  for (int b = 0; b < 16; b++) begin
    running += latency_hist[b];
    if (latency_hist[b] > 0)
      $display("  %s%4d to %4d clocks: %0d (%0.2f %% up to here)", (b == 15) ? ">= " : "   ", 16 * b,
               (b == 15) ? 9999 : 16 * b + 15, latency_hist[b], 100.0 * real'(running) / real'(latency_count));
  end
endfunction

function automatic void print_rate(input string what);
  $display("%s: read rate %0d reads in %0d clocks after one with three or more pairs pending (%0.3f)", what,
           rate_reads, rate_clocks, (rate_clocks > 0) ? real'(rate_reads) / real'(rate_clocks) : 1.0);
  $display("%s: longest wait of a pending pair for its read %0d clocks (pair %0d), bound %0d", what,
           pair_wait_max, pair_wait_pair, PAIRS + 2);
  check(rate_reads == rate_clocks, $sformatf("%s: a read in every clock after one with three or more pairs pending",
                                             what));
  check(pair_wait_max <= PAIRS + 2, $sformatf("%s: every pending pair read within PAIRS + 2 clocks (%0d)", what,
                                              pair_wait_max));
endfunction

function automatic void print_link(input string what);
  $display("%s: link utilization %0.3f (frame bytes per clock), %0.3f (hit bytes per clock), %0d frames, %0d empty",
           what, (link_clocks > 0) ? real'(link_busy) / real'(link_clocks) : 0.0,
           (link_clocks > 0) ? 4.0 * real'(link_hits) / real'(link_clocks) : 0.0, link_frames, link_empty_frames);
endfunction

function automatic void check_crc_examples();
  bit [31:0] none[$];
  bit [31:0] one[$];
  bit [15:0] c;
  string     digits;
  digits = "123456789";
  c = 16'hFFFF;
  for (int i = 0; i < 9; i++) c = crc_byte(c, digits[i]);
  check(c == 16'h29B1, $sformatf("CRC check value 0x%04x", c));
  one.push_back(32'h1234_5678);
  check(frame_crc(8'h2A, 8'h81, one) == 16'h81B7, "CRC of the worked one-hit frame");
  check(frame_crc(8'h2A, 8'h00, none) == 16'hF422, "CRC of the worked empty frame");
  check(frame_crc(8'h2A, 8'h80, none) == 16'h65AA, "CRC of the worked empty frame, epoch bit set");
endfunction

// Framer bound of the specification for FRAME_MAX f
function automatic int framer_bound_of(input int f);
  return (5 + 4 * f) * (1 + (32 + f - 1) / f) - 7;
endfunction

// Stops stimulus, waits for the block to go idle, and hands the rest to the model
task automatic finish_test();
  hit_rate     = 0.0;
  trigger_rate = 0.0;
  ghost_rate   = 0.0;
  repeat (8) @(negedge clk);
  while (frames_q.size() > 0) take_frame(frames_q.pop_front());
  model.finish(cycle);
  $display("%s: %0d hits read, %0d empty reads, %0d triggers, %0d frames with %0d hits parsed", test_name,
           returns_valid, returns_empty, triggers_seen, link_frames, link_hits);
  $display("%s: %0d clocks of reads checked against the round robin", test_name, rr_checked);
  $display("%s: matrix: %0d reads, %0d empty, %0d of pairs not pending, %0d hits lost in full EoCs, %0d flags with no hit, at most %0d hits in the EoCs",
           test_name, reads_total, reads_empty, reads_unpending, matrix_lost, ghosts_made, eoc_peak);
  $display("%s: link: %0d frame errors, longest idle run %0d clocks", test_name, link_errors, link_gap_max);
endtask

// ============================================================================
// smoke: a few hits in both modes
// ============================================================================
task automatic test_smoke();
  longint value[CNT_N];
  longint from;
  start();
  configure(1'b1);
  set_ctrl(1'b1, 1'b1);
  for (int i = 0; i < 40; i++) begin
    int unused;
    unused = u_matrix.inject(tb_rng.range(0, PAIRS - 1), tb_rng.range(1, 30));
    repeat (tb_rng.range(0, 6)) @(negedge clk);
  end
  drain();
  check_counters("smoke triggerless", value);
  check(value[CNT_SENT] == 40, $sformatf("smoke: 40 hits sent in triggerless mode (%0d)", value[CNT_SENT]));

  set_ctrl(1'b0, 1'b1);
  configure(1'b0);
  set_ctrl(1'b1, 1'b0);
  from         = cycle;
  hit_rate     = 0.2;
  trigger_rate = 0.002;
  repeat (5000) @(negedge clk);
  hit_rate = 0.0;
  drain();
  check_counters("smoke triggered", value);
  score_windows(from, cycle, "smoke triggered");
endtask

task automatic reg_expect_error(input bit [11:0] addr);
  bit [31:0] data;
  reg_read(addr, data, 1'b1);
  check(data == 32'd0, $sformatf("unmapped 0x%03x reads 0x%08x", addr, data));
endtask

// ============================================================================
// regs: map, reset values, ranges and clear on write
// ============================================================================
task automatic test_regs();
  bit [31:0] data;
  bit        err;
  start();
  reg_expect(R_ID, ID_VALUE, '1, "ID");
  reg_expect(R_BUILD, {8'd0, 16'(DEPTH), 8'(PAIRS)}, 32'h00FF_FFFF, "BUILD");
  reg_expect(R_CTRL, 32'd0, '1, "CTRL");
  reg_expect(R_STATUS, 32'h0000_0002, 32'h1FFF_0003, "STATUS");
  reg_expect(R_LATENCY, LATENCY_RESET, '1, "LATENCY");
  reg_expect(R_STATUS, 32'h0000_0002, '1, "STATUS");
  reg_expect(R_WINDOW, WINDOW_RESET, '1, "WINDOW");
  reg_expect(R_AGE_LIMIT, AGE_LIMIT_RESET, '1, "AGE_LIMIT");
  reg_expect(R_FRAME_MAX, FRAME_MAX_RESET, '1, "FRAME_MAX");
  reg_expect(R_IDLE_FRAME, IDLE_FRAME_RESET, '1, "IDLE_FRAME");
  for (int w = 0; w < 4; w++) reg_expect(R_PAIR_ENABLE + 12'(4 * w), pair_word_all(w), '1, "PAIR_ENABLE");
  for (int k = 0; k < CNT_N; k++) reg_expect(R_COUNT + 12'(4 * k), 32'd0, '1, COUNTER_NAME[k]);

  // read-only words keep their value
  reg_write(R_ID, 32'h0);
  reg_write(R_BUILD, 32'h0);
  reg_write(R_STATUS, 32'hFFFF_FFFF);
  reg_expect(R_ID, ID_VALUE, '1, "ID after a write");
  reg_expect(R_BUILD, {8'd0, 16'(DEPTH), 8'(PAIRS)}, 32'h00FF_FFFF, "BUILD after a write");

  // ranges
  for (int i = 0; i < 3; i++) begin
    int v;
    v = (i == 0) ? 1 : (i == 1) ? 7 : 16;
    reg_write(R_FRAME_MAX, v);
    reg_expect(R_FRAME_MAX, v, '1, "FRAME_MAX");
  end
  reg_write(R_FRAME_MAX, 0, 1);
  reg_write(R_FRAME_MAX, 17, 1);
  reg_expect(R_FRAME_MAX, 16, '1, "FRAME_MAX after refused writes");
  reg_write(R_IDLE_FRAME, 32'h0000_FFFF);
  reg_expect(R_IDLE_FRAME, 32'h0000_FFFF, '1, "IDLE_FRAME");
  reg_write(R_IDLE_FRAME, 0);
  reg_expect(R_IDLE_FRAME, 0, '1, "IDLE_FRAME");
  reg_write(R_IDLE_FRAME, IDLE_FRAME_RESET);
  for (int w = 0; w < 4; w++) begin
    reg_write(R_PAIR_ENABLE + 12'(4 * w), 32'hA5A5_5A5A);
    reg_expect(R_PAIR_ENABLE + 12'(4 * w), 32'hA5A5_5A5A & pair_word_all(w), '1, "PAIR_ENABLE");
    reg_write(R_PAIR_ENABLE + 12'(4 * w), 32'hFFFF_FFFF);
  end

  // settings at their limits while disabled and idle
  reg_write(R_LATENCY, 0, 1);
  reg_write(R_LATENCY, 512, 1);
  reg_write(R_WINDOW, 0, 1);
  reg_write(R_WINDOW, 33, 1);
  reg_write(R_LATENCY, 1);
  reg_expect(R_LATENCY, 1, '1, "LATENCY");
  reg_write(R_WINDOW, 32);
  reg_expect(R_WINDOW, 32, '1, "WINDOW");
  reg_write(R_LATENCY, LATENCY_RESET);
  reg_write(R_WINDOW, WINDOW_RESET);

  // byte strobes merge with the old value
  reg_write(R_IDLE_FRAME, 32'h0000_1234, 0, 4'b0001);
  reg_expect(R_IDLE_FRAME, 32'h0000_0134, '1, "IDLE_FRAME after a one-byte write");
  reg_write(R_LATENCY, 32'h0000_0203, 1, 4'b0011);
  reg_write(R_LATENCY, 32'h0000_0103, 0, 4'b0001);
  reg_expect(R_LATENCY, 32'h0000_0103, '1, "LATENCY after a one-byte write");
  reg_write(R_AGE_LIMIT, 32'h0100_0000, 1, 4'b1000);
  reg_write(R_IDLE_FRAME, IDLE_FRAME_RESET);
  reg_write(R_LATENCY, LATENCY_RESET);

  // unmapped words answer PSLVERR and read zero
  reg_expect_error(12'h024);
  reg_expect_error(12'h02C);
  reg_expect_error(12'h07C);
  reg_expect_error(12'h400);
  reg_expect_error(12'hFFC);
  reg_write(12'h028, 32'hFFFF_FFFF, 1);
  reg_write(12'h800, 32'hFFFF_FFFF, 1);
  reg_expect(12'h003, ID_VALUE, '1, "ID at an address with bits 1:0 set");

  // MODE changes only while ENABLE is clear; a write may change MODE and set
  // ENABLE together
  set_ctrl(1'b0, 1'b1);
  reg_expect(R_CTRL, 32'h2, '1, "CTRL with MODE");
  set_ctrl(1'b1, 1'b0);
  reg_expect(R_CTRL, 32'h1, '1, "CTRL with MODE changed and ENABLE set");
  reg_expect(R_STATUS, 32'h1, 32'h1, "STATUS.ENABLE");
  set_ctrl(1'b1, 1'b1, 1);
  set_ctrl(1'b0, 1'b1, 1);
  reg_expect(R_CTRL, 32'h1, '1, "CTRL after refused writes");
  reg_write(R_LATENCY, 300, 1);
  reg_write(R_WINDOW, 8, 1);
  reg_write(R_AGE_LIMIT, 1500, 1);

  // reads answer OKAY while the write rules refuse
  reg_expect(R_CTRL, 32'h1, '1, "CTRL read while enabled");
  reg_expect(R_LATENCY, LATENCY_RESET, '1, "LATENCY read while enabled");
  reg_expect(R_WINDOW, WINDOW_RESET, '1, "WINDOW read while enabled");
  reg_expect(R_AGE_LIMIT, AGE_LIMIT_RESET, '1, "AGE_LIMIT read while enabled");
  reg_write(R_FRAME_MAX, 8);
  reg_expect(R_FRAME_MAX, 8, '1, "FRAME_MAX written while enabled");
  set_ctrl(1'b0, 1'b0);
  set_ctrl(1'b0, 1'b1);

  // counters clear on a write
  set_ctrl(1'b1, 1'b1);
  for (int i = 0; i < 10; i++) begin
    int unused;
    unused = u_matrix.inject(i % PAIRS, 3);
  end
  trigger_rate = 0.01;
  repeat (300) @(negedge clk);
  trigger_rate = 0.0;
  drain();
  for (int k = 0; k < CNT_N; k++) begin
    reg_read(R_COUNT + 12'(4 * k), data);
    reg_write(R_COUNT + 12'(4 * k), 32'hFFFF_FFFF);
    reg_read(R_COUNT + 12'(4 * k), data);
  end
endtask
