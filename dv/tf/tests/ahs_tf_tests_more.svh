// ============================================================================
// ahs_tf_tests_more.svh : track finder test cases
// ============================================================================
/*verilator coverage_off*/

// ============================================================================
// Helpers for directed hits
// ============================================================================
// A track in the acceptance whose hits pass the reset windows and cuts
function automatic tf_track_t good_track(input real phi_lo = -60.0, input real phi_hi = 60.0);
  tf_track_t t;
  tf_hit_t   h[3];
  tf_fit_t   f;
  int        tries;
  tf_settings_t st;
  st = settings_reset();
  tries = 0;
  forever begin
    tries++;
    t      = tf_gen::new_track();
    t.phi0 = rnd_uniform(phi_lo, phi_hi) * PI / 180.0;
    tf_gen::track_hits(t);
    if (!t.accepted) continue;
    for (int l = 0; l < 3; l++) h[l] = tf_calc::hit_place(model.geom, LINKS, hit_word(t.link[l], t.col[l], t.row[l], 0));
    f = tf_calc::fit(h[0], h[1], h[2]);
    if (abs64(f.kappa) <= st.kappa_max && abs64(f.dz) <= st.dz_max &&
        tf_calc::in_window(h[0], h[1], st.wp_in, st.wz_in, st.wt) &&
        tf_calc::in_window(h[2], h[1], st.wp_out, st.wz_out, st.wt))
      break;
    if (tries > 100000) break;
  end
  return t;
endfunction

function automatic bit [31:0] track_word(input tf_track_t t, input int layer, input int tick, input int dcol = 0);
  int col;
  col = t.col[layer] + dcol;
  if (col < 0) col = 0;
  if (col > 255) col = 255;
  return hit_word(t.link[layer], col, t.row[layer], tick);
endfunction

function automatic string triple_key(input bit [31:0] a, input bit [31:0] b, input bit [31:0] c);
  return $sformatf("%07x %07x %07x", a[31:5], b[31:5], c[31:5]);
endfunction

// Link of a layer for noise confined to one layer
function automatic int link_of_layer(input int layer);
  for (int l = 0; l < LINKS && l < 12; l++) if (test_table[sensor_of(l)][0] == layer) return l;
  return 0;
endfunction

task automatic send_malformed(input int kind, input int hits = 12, input int gap_max = 0);
  bit [31:0] words[$];
  tf_slice_t s;
  for (int k = 0; k < hits; k++) words.push_back(noise_word(LINKS));
  s = next_slice(words);
  s.malformation = kind;
  send(s, gap_max);
endtask

// ============================================================================
// smoke: a few slices with tracks and noise
// ============================================================================
task automatic test_smoke();
  stream_t st;
  int total, hits;
  start();
  st = stream_default();
  st.buckets = 30;
  st.noise   = 3.0;
  stream(st);
  settle("smoke");
  tracks_found(0, total, hits);
  $display("smoke: %0d of %0d generated tracks found", hits, total);
  print_figures("smoke");
endtask

// ============================================================================
// regs: map, reset values, clamps, strobes, errors and access timing
// ============================================================================
task automatic test_regs();
  bit [31:0] value;
  bit [31:0] written;
  bit [11:0] unmapped[$];
  start(1'b0);

  // identity and reset values
  reg_expect(R_ID, 32'h4148_5446, '1, "ID");
  reg_expect(R_BUILD, {16'(OUT_DEPTH), 1'b0, 7'(H), 3'b0, 5'(LINKS)}, '1, "BUILD");
  check(u_apb.last_cycles == 2, $sformatf("read answers in the second access cycle (%0d)", u_apb.last_cycles));
  reg_expect(R_CTRL, 32'd0, '1, "CTRL reset");
  reg_expect(R_STATUS, 32'h3, 32'h3FF, "STATUS after reset");
  reg_expect(R_WT, 32'd2, '1, "WT reset");
  reg_expect(R_WP_IN, 32'd1400, '1, "WP_IN reset");
  reg_expect(R_WZ_IN, 32'd768, '1, "WZ_IN reset");
  reg_expect(R_WP_OUT, 32'd6144, '1, "WP_OUT reset");
  reg_expect(R_WZ_OUT, 32'd4096, '1, "WZ_OUT reset");
  reg_expect(R_KAPPA_MAX, 32'h000D_0000, '1, "KAPPA_MAX reset");
  reg_expect(R_DZ_MAX, 32'h0000_8000, '1, "DZ_MAX reset");
  reg_expect(R_CAND_MAX, 32'(settings_reset().cand_max), '1, "CAND_MAX reset");
  reg_expect(R_WP_PAIR, 32'd1536, '1, "WP_PAIR reset");
  reg_expect(R_WZ_PAIR, 32'd768, '1, "WZ_PAIR reset");
  reg_expect(R_RATIO_PHI, 32'd0, '1, "RATIO_PHI reset");
  reg_expect(R_RATIO_Z, 32'd0, '1, "RATIO_Z reset");
  for (int k = 0; k < COUNTERS; k++) reg_expect(R_COUNT + 12'(4 * k), 32'd0, '1, "counter reset");

  // read-write fields with clamps
  reg_write(R_WT, 32'hFFFF_FFFF);
  check(u_apb.last_cycles == 1, $sformatf("write answers in the first access cycle (%0d)", u_apb.last_cycles));
  reg_expect(R_WT, 32'd2, '1, "WT written 3");
  reg_write(R_WT, 32'd1);
  reg_expect(R_WT, 32'd1, '1, "WT written 1");
  reg_write(R_WT, 32'd0);
  reg_expect(R_WT, 32'd0, '1, "WT written 0");
  reg_write(R_CAND_MAX, 32'hFFFF_FFF0);
  reg_expect(R_CAND_MAX, 32'd1, '1, "CAND_MAX written 0");
  reg_write(R_CAND_MAX, 32'd15);
  reg_expect(R_CAND_MAX, 32'd15, '1, "CAND_MAX written 15");
  for (int k = 0; k < 8; k++) begin
    bit [11:0] addr;
    addr    = (k < 4) ? R_WP_IN + 12'(4 * k) : R_KAPPA_MAX + 12'(4 * (k % 2));
    written = rnd32();
    reg_write(addr, written);
    reg_expect(addr, settings_word(addr), '1, "settings read-back");
  end
  for (int k = 0; k < 8; k++) begin
    bit [11:0] addr;
    addr    = R_WP_PAIR + 12'(4 * (k % 4));
    written = rnd32();
    reg_write(addr, written);
    reg_expect(addr, {16'd0, written[15:0]}, '1, "pair window and ratio read-back");
  end
  reg_write(R_CTRL, 32'hFFFF_FFF8 | 32'd6);
  reg_expect(R_CTRL, 32'd6, '1, "CTRL CHARGE without ENABLE");
  reg_write(R_CTRL, 32'd0);

  // byte strobes
  reg_write(R_KAPPA_MAX, 32'h1122_3344);
  reg_write(R_KAPPA_MAX, 32'hAABB_CCDD, 0, 4'b0101);
  reg_expect(R_KAPPA_MAX, 32'h11BB_33DD, '1, "KAPPA_MAX byte strobes");
  reg_write(R_WP_IN, 32'h0000_5555, 0, 4'b0000);
  reg_expect(R_WP_IN, settings_word(R_WP_IN), '1, "WP_IN with no strobe");
  reg_write(R_WZ_IN + 12'd3, 32'h0000_0123);
  reg_expect(R_WZ_IN, 32'h123, '1, "address bits 1:0 ignored");

  // read-only registers
  reg_write(R_ID, 32'h0);
  reg_write(R_BUILD, 32'h0);
  reg_write(R_STATUS, 32'hFF);
  reg_expect(R_ID, 32'h4148_5446, '1, "ID after a write");
  reg_expect(R_BUILD, {16'(OUT_DEPTH), 1'b0, 7'(H), 3'b0, 5'(LINKS)}, '1, "BUILD after a write");

  // unmapped addresses answer PSLVERR and read zero
  unmapped = '{12'h094, 12'h098, 12'h0FC, 12'h100, 12'h200, 12'h3FC};
  if (LINKS < 16) begin
    unmapped.push_back(R_GEOM + 12'(32 * LINKS));
    unmapped.push_back(12'hFFC);
  end
  foreach (unmapped[i]) begin
    reg_read(unmapped[i], value, 1'b1);
    check(value == 32'd0, $sformatf("read of unmapped 0x%03x returns 0x%08x", unmapped[i], value));
    reg_write(unmapped[i], 32'hFFFF_FFFF, 1);
  end

  // geometry entries, written while idle
  for (int l = 0; l < LINKS; l++) begin
    for (int w = 0; w < 8; w++) begin
      written = rnd32();
      reg_write(R_GEOM + 12'(32 * l + 4 * w), written);
      reg_expect(R_GEOM + 12'(32 * l + 4 * w), model.geom[l][w], '1, "geometry read-back");
    end
  end

  // counters: a write clears, and reads zero with nothing counted
  for (int k = 0; k < COUNTERS; k++) reg_write(R_COUNT + 12'(4 * k), 32'hFFFF_FFFF);
  for (int k = 0; k < COUNTERS; k++) reg_expect(R_COUNT + 12'(4 * k), 32'd0, '1, "counter after clear");
endtask

// ============================================================================
// rate and rate_target: the sorter's use-case-1 load on consecutive clocks
// ============================================================================
// Upper end of a one-sided 95 % Clopper-Pearson interval for a fraction lost
function automatic real loss_bound(input int lost, input int total);
  real lo, hi, p, term, tail;
  if (total <= 0) return 1.0;
  lo = 0.0;
  hi = 1.0;
  for (int it = 0; it < 60; it++) begin
    p    = (lo + hi) / 2.0;
    term = $exp(real'(total) * $ln(1.0 - p));
    tail = term;
    for (int k = 0; k < lost; k++) begin
      term = term * real'(total - k) / real'(k + 1) * p / (1.0 - p);
      tail += term;
    end
    if (tail > 0.05) lo = p;
    else hi = p;
  end
  return hi;
endfunction

// Both tests send the same load from the same seed. rate compares every packet
// and counter with the model and passes or fails on that alone; rate_target
// passes or fails on the throughput and latency targets alone, so that a
// known issue on a target never hides a model mismatch.
task automatic test_rate(input bit target);
  stream_t st;
  longint  cycle0, cycle1, held0, cands0, seeds0, packets0, span0, gaps0, gap_sum0, over0, narrowed0;
  real     held, per_clock, steps, latency_mean;
  int      buckets;
  int      total, hits;
  int      model_passed, model_failed;
  if (!$value$plusargs("BUCKETS=%d", buckets)) buckets = 1500;
  start(1'b1, 1'b1);
  st             = stream_default();
  st.buckets     = buckets;
  st.tracks      = 1.0;
  st.noise       = 9.6 - 3.0;
  st.period      = 14.4;
  cycle0         = cycle;
  held0          = in_held;
  cands0         = cands_total;
  seeds0         = seeds_total;
  narrowed0      = narrowed_total;
  over0          = latency_over;
  packets0       = packets_checked;
  span0          = span_sum;
  gaps0          = header_gaps;
  gap_sum0       = header_gap_sum;
  src_late_max   = 0;
  latency_max    = 0;
  track_run_max  = 0;
  latency_sum    = 0;
  stream(st);
  wait_source(st.buckets * 40);
  cycle1 = cycle;
  wait_packets();
  held         = 100.0 * real'(in_held - held0) / real'(cycle1 - cycle0);
  per_clock    = real'(cands_total - cands0) / real'(cycle1 - cycle0);
  steps        = real'(packets_checked - packets0);
  latency_mean = real'(latency_sum) / steps;
  $display("rate: %0d slices in %0d clocks, input held off %0.2f %% of clocks (target 5 %%)", st.buckets,
           cycle1 - cycle0, held);
  $display("rate: backlog %0d clocks (latest first beat behind its schedule), %0.3f candidates per clock",
           src_late_max, per_clock);
  $display("rate: latency from slice trailer in to packet trailer out, worst %0d clocks (target 128), mean %0.1f",
           latency_max, latency_mean);
  $display("rate: worst latency at %s, %0d steps above 128 clocks", latency_worst, latency_over - over0);
  $display("rate: per step, %0.2f scan records (seeds and two markers), %0.2f enumerator items (candidates and two markers)",
           real'(seeds_total - seeds0) / steps + 2.0, real'(cands_total - cands0) / steps + 2.0);
  $display("rate: per step, %0.2f matching inner hits of seeds with a pair, each narrowed in one clock",
           real'(narrowed_total - narrowed0) / steps);
  $display("rate: longest run of track beats on consecutive clocks %0d, each from a candidate the fit took in its clock",
           track_run_max);
  $display("rate: per step at the output, %0.2f clocks from packet header to trailer, %0.2f clocks between headers",
           real'(span_sum - span0) / steps, real'(header_gap_sum - gap_sum0) / real'(header_gaps - gaps0));
  settle("rate");
  tracks_found(0, total, hits);
  $display("rate: %0d of %0d generated tracks found", hits, total);
  print_figures("rate");
  if (target) begin
    model_passed  = checks_passed;
    model_failed  = checks_failed;
    checks_passed = 0;
    checks_failed = 0;
    $display("rate_target: model checks of this run, %0d passed and %0d failed, are the verdict of test rate",
             model_passed, model_failed);
    check(held <= 5.0, $sformatf("input held off %0.2f %% of clocks, target 5 %%", held));
    check(src_late_max <= 64, $sformatf("backlog of %0d clocks at the nominal load", src_late_max));
    check(latency_max <= 128, $sformatf("worst latency %0d clocks, target 128", latency_max));
  end
endtask

// ============================================================================
// efficiency and efficiency_noise: generated tracks found at the reset
// windows, cuts and CAND_MAX, then again with the pair cut open and, without
// noise, with the ratios left at zero
// ============================================================================
// Tracks found in a and not in b, the first few listed
function automatic int found_missing(ref bit a[string], ref bit b[string], input string what);
  int n;
  n = 0;
  foreach (track_keys[i]) begin
    if (!a.exists(track_keys[i]) || b.exists(track_keys[i])) continue;
    n++;
    if (n <= 10) $display("  %s: %s", what, track_keys[i]);
  end
  return n;
endfunction

// Generated tracks whose own pair the cut removes at the given windows and
// the test ratios, from the model alone
function automatic int tracks_cut(input int wp_pair, input int wz_pair);
  tf_hit_t h[3];
  int      n;
  n = 0;
  foreach (track_triple[k]) begin
    for (int l = 0; l < 3; l++) h[l] = tf_calc::hit_place(model.geom, LINKS, track_triple[k][32*l+:32]);
    if (!tf_calc::pair_pass(h[0], h[1], h[2], TEST_RATIO_PHI, TEST_RATIO_Z, wp_pair, wz_pair)) n++;
  end
  return n;
endfunction

// The kept slices again at other pair windows and ratios, from disabled and
// idle; leaves the block so
task automatic efficiency_pass(input string tag, input int wp_pair, input int wz_pair, input int ratio_phi,
                               input int ratio_z, input real period, output int hits);
  int     total;
  longint cap0;
  longint cut0;
  cap0 = model.count[C_CAP];
  cut0 = model.count[C_CUT];
  reg_write(R_WP_PAIR, wp_pair);
  reg_write(R_WZ_PAIR, wz_pair);
  write_ratios(ratio_phi, ratio_z);
  found.delete();
  set_enable(1'b1);
  resend(period);
  wait_source(stream_kept.size() * 40);
  wait_packets();
  settle(tag, 1'b0);
  tracks_found(0, total, hits);
  $display("%s: %0d of %0d generated tracks found, %0d cap drops and %0d pairs cut in this pass", tag, hits, total,
           model.count[C_CAP] - cap0, model.count[C_CUT] - cut0);
endtask

task automatic test_efficiency(input bit noise);
  stream_t st;
  int      total, hits, hits_open, hits_zero;
  int      lost_open, lost_zero, own_cut;
  real     fraction;
  int      buckets;
  longint  cycle0, cands0;
  string   name;
  bit      found_reset[string];
  bit      found_open[string];
  bit      found_zero[string];
  name = noise ? "efficiency_noise" : "efficiency";
  if (!$value$plusargs("BUCKETS=%d", buckets)) buckets = 3100;
  start(1'b1, 1'b1);
  st         = stream_default();
  st.buckets = buckets;
  st.tracks  = 1.0;
  if (noise) begin
    st.noise  = 9.6 - 3.0;
    st.period = 14.4;
  end
  cycle0      = cycle;
  cands0      = cands_total;
  stream_keep = 1'b1;
  stream(st);
  stream_keep = 1'b0;
  wait_source(st.buckets * 40);
  wait_packets();
  $display("%s: %0.3f candidates per clock", name, real'(cands_total - cands0) / real'(cycle - cycle0));
  settle(name, 1'b0);
  tracks_found(0, total, hits);
  fraction = (total > 0) ? 100.0 * real'(hits) / real'(total) : 0.0;
  $display("%s: %0d of %0d generated tracks in the acceptance found, %0.2f %% (target 99 %%)", name, hits, total,
           fraction);
  $display("%s: %0d lost, 95 %% upper bound of the loss %0.2f %%, cap drops %0d, pairs cut %0d", name, total - hits,
           100.0 * loss_bound(total - hits, total), model.count[C_CAP], model.count[C_CUT]);
  check(total >= 3000, $sformatf("%s sample of %0d tracks, at least 3000 needed", name, total));
  check(fraction >= 99.0, $sformatf("%s %0.2f %%, target 99 %%", name, fraction));
  own_cut = tracks_cut(settings_reset().wp_pair, settings_reset().wz_pair);
  $display("%s: %0d generated tracks whose own pair fails the reset pair windows", name, own_cut);
  check(own_cut == 0, $sformatf("%0d generated tracks in the acceptance fail the reset pair windows", own_cut));
  found_reset = found;

  // Same slices, pair windows open
  efficiency_pass({name, " open"}, 16'hFFFF, 16'hFFFF, TEST_RATIO_PHI, TEST_RATIO_Z, st.period, hits_open);
  found_open = found;
  lost_open  = found_missing(found_open, found_reset, "found with the cut open, not at its reset values");
  $display("%s: %0d found with the cut open, %0d at the reset values, %0d found open and not at the reset values",
           name, hits_open, hits, lost_open);
  check(lost_open == 0, $sformatf("%0d tracks found with the cut open are lost at its reset values", lost_open));

  // Same slices, ratios left at zero
  if (!noise) begin
    efficiency_pass({name, " ratios zero"}, settings_reset().wp_pair, settings_reset().wz_pair, 0, 0, st.period,
                    hits_zero);
    found_zero = found;
    lost_zero  = found_missing(found_open, found_zero, "found with the cut open, not with the ratios at zero");
    $display("%s: %0d found with the ratios at zero, %0d found open and not with the ratios at zero", name,
             hits_zero, lost_zero);
    check(lost_zero == 0, $sformatf("%0d tracks found with the cut open are lost with the ratios at zero",
                                    lost_zero));
  end
  found = found_reset;
  print_figures(name);
endtask

// ============================================================================
// overload: 128-hit slices back to back
// ============================================================================
task automatic test_overload();
  stream_t st;
  longint  cycle0;
  start();
  st            = stream_default();
  st.buckets    = 40;
  st.tracks     = 1.0;
  st.fixed_hits = 128;
  cycle0        = cycle;
  stream(st);
  settle("overload");
  $display("overload: %0d slices in %0d clocks, store drops inner %0d middle %0d outer %0d, cap drops %0d, unused %0d",
           st.buckets, cycle - cycle0, model.count[C_DROP_IN], model.count[C_DROP_MID], model.count[C_DROP_OUT],
           model.count[C_CAP], model.count[C_UNUSED]);
  check(model.count[C_HITS] == 128 * st.buckets, $sformatf("overload sent %0d hits in %0d slices",
                                                         model.count[C_HITS], st.buckets));
  check(model.count[C_DROP_IN] + model.count[C_DROP_MID] + model.count[C_DROP_OUT] > 0,
        "overload reaches the slot capacity");
  print_figures("overload");
endtask

// ============================================================================
// format: every malformation, garbage and a missing trailer
// ============================================================================
task automatic test_format();
  stream_t   st;
  int        follow[$];
  int        total, hits;
  start();
  st = stream_default();
  st.buckets = 2;
  st.good    = 1'b1;
  for (int round = 0; round < 2; round++) begin
    for (int kind = 1; kind < MAL_KINDS; kind++) begin
      stream(st);
      send_malformed(kind, (round == 0) ? 12 : 8, round);
      follow.push_back(slices_built);
      stream(st);
    end
  end

  // garbage between slices, and a missing trailer twice in a row
  stream(st);
  tf_gen::garbage_beats(3, src_q);
  stream(st);
  tf_gen::garbage_beats(1, src_q);
  send_malformed(MAL_NO_TRAILER);
  send_malformed(MAL_NO_TRAILER);
  follow.push_back(slices_built);
  stream(st);
  settle("format");

  // the slice after each malformed one gives its packet and all its tracks
  foreach (follow[i]) begin
    int t, f;
    t = 0;
    f = 0;
    foreach (track_keys[k]) begin
      if (track_slice[k] != follow[i] || !track_whole[k]) continue;
      t++;
      if (found.exists(track_keys[k])) f++;
    end
    check(f == t, $sformatf("slice %0d after a malformed one: %0d of %0d tracks found", follow[i], f, t));
  end
  $display("format: ORDER %0d COUNT %0d MARKER %0d KEEP %0d LAST %0d MATCH %0d", model.count[C_FMT_ORDER],
           model.count[C_FMT_COUNT], model.count[C_FMT_MARKER], model.count[C_FMT_KEEP], model.count[C_FMT_LAST],
           model.count[C_FMT_MATCH]);
  for (int k = C_FMT_ORDER; k <= C_FMT_MATCH; k++) check(model.count[k] > 0, $sformatf("format kind %0d sent", k));
  print_figures("format");
endtask

// ============================================================================
// epoch: epoch changes, skips and discards in a row under traffic
// ============================================================================
task automatic test_epoch();
  stream_t st;
  int      event_kind;
  start();
  st = stream_default();
  st.buckets = 2;
  st.noise   = 3.0;
  for (int e = 0; e < 40; e++) begin
    event_kind = rnd_range(0, 3);
    case (event_kind)
      0: begin
        cur_epoch  = (cur_epoch + 1) % 256;
        cur_bucket = 30'(rnd_range(0, 3));
      end
      1: pending_skip = skip_buckets(rnd_range(1, 5));
      2: send_malformed(rnd_range(1, MAL_KINDS - 1));
      default: begin
        send_malformed(rnd_range(1, MAL_KINDS - 1));
        send_malformed(MAL_NO_TRAILER);
        cur_epoch = (cur_epoch + 1) % 256;
      end
    endcase
    st.buckets = rnd_range(1, 3);
    stream(st);
  end
  settle("epoch");
  print_figures("epoch");
endtask

// ============================================================================
// backpressure: output held for more than 2,000 clocks while empty and full
// slices arrive
// ============================================================================
task automatic test_backpressure();
  stream_t st;
  bit [31:0] none[$];
  longint  beats0;
  int      waited;
  start();
  st = stream_default();
  st.buckets = 3;
  st.noise   = 20.0;
  sink_stall = 1'b1;
  for (int k = 0; k < 25; k++) begin
    if (rnd_range(0, 1)) send_words(none);
    else stream(st);
  end
  beats0 = sink_beats;
  repeat (2500) @(negedge clk);
  check(sink_beats == beats0, "no beat leaves while the output is held");
  $display("backpressure: after 2500 held clocks %0d input beats taken, %0d still queued at the source",
           in_beats, src_q.size());
  sink_stall = 1'b0;
  settle("backpressure held");

  // random ready with empty and full slices
  sink_ready_prob = 0.3;
  for (int k = 0; k < 40; k++) begin
    if (rnd_range(0, 2) == 0) send_words(none);
    else stream(st);
  end
  settle("backpressure random");
  sink_ready_prob = 1.0;
  print_figures("backpressure");
endtask

// ============================================================================
// enable: disable while a slice is in flight, geometry writes
// ============================================================================
task automatic test_enable();
  stream_t   st;
  tf_beat_t  q[$];
  bit [31:0] words[$];
  bit [31:0] status;
  bit [31:0] value;
  bit [31:0] old;
  longint    beats0;
  tf_slice_t s;
  start();
  st = stream_default();
  st.buckets = 6;
  st.noise   = 3.0;
  stream(st);
  wait_source();

  // half a slice in, then disable: the block cannot be idle
  for (int k = 0; k < 20; k++) words.push_back(noise_word(LINKS));
  s = next_slice(words);
  tf_gen::slice_beats(s, q);
  src_q.push_back(q.pop_front());
  src_q.push_back(q.pop_front());
  wait_source();
  set_enable(1'b0);
  reg_read(R_STATUS, status);
  check(status[0] == 1'b0, $sformatf("STATUS not idle with a slice in flight (0x%08x)", status));
  check(status[1] == 1'b0, $sformatf("STATUS input not held with a slice in flight (0x%08x)", status));
  old = model.geom[4][7];
  reg_write(R_GEOM + 12'(32 * 4 + 28), 32'h1234_5678, 1);
  reg_expect(R_GEOM + 12'(32 * 4 + 28), old, '1, "geometry unchanged by a refused write");

  // rest of the slice; the block drains and goes idle
  while (q.size() > 0) src_q.push_back(q.pop_front());
  wait_source();
  wait_packets();
  wait_idle();
  reg_write(R_GEOM + 12'(32 * 4 + 28), 32'h1234_5678, 0);
  reg_expect(R_GEOM + 12'(32 * 4 + 28), 32'h1234_5678, '1, "geometry written while idle");
  reg_write(R_GEOM + 12'(32 * 4 + 28), old, 0);

  // a slice offered while disabled waits
  beats0 = in_beats;
  stream(st);
  repeat (300) @(negedge clk);
  check(in_beats == beats0, "no beat taken while disabled and idle");
  set_enable(1'b1);
  wait_source();
  wait_packets();

  // disable and enable around a running stream
  for (int k = 0; k < 6; k++) begin
    stream(st);
    repeat (rnd_range(5, 80)) @(negedge clk);
    set_enable(1'b0);
    repeat (rnd_range(0, 60)) @(negedge clk);
    if (k % 2 == 1) begin
      wait_idle();
      reg_write(R_GEOM + 12'(32 * 0 + 4), model.geom[0][1], 0);
    end
    set_enable(1'b1);
  end
  wait_source();
  wait_packets();

  // ENABLE cleared and set again inside a slice: the slice after it is not
  // adjacent, although the input was never held
  for (int k = 0; k < 3; k++) begin
    words.delete();
    for (int n = 0; n < 20; n++) words.push_back(noise_word(LINKS));
    s = next_slice(words);
    tf_gen::slice_beats(s, q);
    src_q.push_back(q.pop_front());
    src_q.push_back(q.pop_front());
    wait_source();
    set_enable(1'b0);
    set_enable(1'b1);
    while (q.size() > 0) src_q.push_back(q.pop_front());
    words.delete();
    for (int n = 0; n < 12; n++) words.push_back(noise_word(LINKS));
    s = next_slice(words);
    tf_gen::slice_beats(s, q);
    while (q.size() > 0) src_q.push_back(q.pop_front());
    wait_source();
    wait_packets();
  end
  settle("enable");
  print_figures("enable");
endtask

// ============================================================================
// settings: window, cut and cap changes while steps run
// ============================================================================
task automatic random_setting();
  case (rnd_range(0, 10))
    0: reg_write(R_WT, rnd_range(0, 3));
    1: reg_write(R_WP_IN, rnd_range(200, 3000));
    2: reg_write(R_WZ_IN, rnd_range(100, 2000));
    3: reg_write(R_WP_OUT, rnd_range(1000, 9000));
    4: reg_write(R_WZ_OUT, rnd_range(500, 6000));
    5: reg_write(R_KAPPA_MAX, rnd_range(200000, 1200000));
    6: reg_write(R_DZ_MAX, rnd_range(2000, 60000));
    7: reg_write(R_CAND_MAX, rnd_range(0, 15));
    8: reg_write(R_WP_PAIR, rnd_range(200, 4000));
    9: reg_write(R_WZ_PAIR, rnd_range(100, 3000));
    default: set_enable(1'b1, rnd_range(0, 3));
  endcase
endtask

task automatic test_settings();
  stream_t   st;
  tf_track_t t;
  bit [31:0] words[$];
  start();
  st = stream_default();
  st.buckets = 60;
  st.noise   = 6.0;
  st.gap_max = 2;
  stream(st);
  for (int k = 0; k < 40; k++) begin
    repeat (rnd_range(1, 40)) @(negedge clk);
    random_setting();
  end
  settle("settings random");

  // WT at a step boundary: hits one tick apart need WT 1
  reg_write(R_WT, 0);
  for (int k = 0; k < 4; k++) begin
    t = good_track();
    words = '{track_word(t, 0, 1), track_word(t, 1, 2), track_word(t, 2, 1)};
    send_words(words);
  end
  wait_source();
  wait_packets();
  reg_write(R_WT, 1);
  for (int k = 0; k < 4; k++) begin
    t = good_track();
    words = '{track_word(t, 0, 1), track_word(t, 1, 2), track_word(t, 2, 1)};
    send_words(words);
  end

  // charge selection, one setting per group of slices
  for (int charge = 0; charge < 4; charge++) begin
    wait_source();
    wait_packets();
    set_enable(1'b1, charge);
    for (int k = 0; k < 3; k++) begin
      t = good_track();
      words = '{track_word(t, 0, 1), track_word(t, 1, 1), track_word(t, 2, 1)};
      send_words(words);
    end
  end
  settle("settings");
  print_figures("settings");
endtask

// ============================================================================
// counters: clears while idle and in traffic
// ============================================================================
task automatic test_counters();
  stream_t   st;
  longint    start_cycle, done_cycle;
  longint    low[COUNTERS];
  longint    high[COUNTERS];
  bit [31:0] value;
  int        first;
  start();
  st = stream_default();
  st.buckets = 20;
  st.noise   = 4.0;
  stream(st);
  settle("counters before clear");
  for (int k = 0; k < COUNTERS; k++) reg_write(R_COUNT + 12'(4 * k), 32'd0, 0, 4'(k % 3 == 0 ? 0 : k));
  check_counters("counters cleared while idle, any strobes");

  // one clear of every counter in traffic: the result lies between the events
  // after the clear and the events of steps not finished before it
  stream(st);
  repeat (rnd_range(40, 200)) @(negedge clk);
  counters_quiet = 1'b0;
  first = step_log.size();
  start_cycle = cycle;
  for (int k = 0; k < COUNTERS; k++) reg_write(R_COUNT + 12'(4 * k), 32'd0);
  done_cycle = cycle;
  counters_quiet = 1'b1;
  wait_source();
  wait_packets();
  set_enable(1'b0);
  wait_idle();
  for (int k = 0; k < COUNTERS; k++) begin
    low[k]  = 0;
    high[k] = 0;
  end
  foreach (step_log[i]) begin
    for (int k = 0; k < COUNTERS; k++) begin
      if (step_log[i].hdr_cycle > done_cycle) low[k] += step_log[i].counts[k];
      if (step_log[i].out_cycle >= start_cycle) high[k] += step_log[i].counts[k];
    end
  end
  for (int k = 0; k < COUNTERS; k++) begin
    if (k >= C_FMT_ORDER && k <= C_FMT_MATCH) continue;
    reg_read(R_COUNT + 12'(4 * k), value);
    check(longint'(value) >= low[k] && longint'(value) <= high[k],
          $sformatf("counter %0d cleared in traffic reads %0d, allowed %0d to %0d", k, value, low[k], high[k]));
  end

  // back to exact counts
  for (int k = 0; k < COUNTERS; k++) reg_write(R_COUNT + 12'(4 * k), 32'd0);
  set_enable(1'b1);
  stream(st);
  settle("counters after clears");
  print_figures("counters");
endtask

// ============================================================================
// reset: reset in mid-packet, access at every port right after the reset
// ============================================================================
task automatic first_cycle_access(input int delay);
  bit [31:0] value;
  bit        err;
  stream_t   st;
  bit [31:0] words[$];
  longint    beats0;

  // a slice is offered from the rise of the pin on, and the block is disabled
  for (int k = 0; k < 10; k++) words.push_back(noise_word(LINKS));
  send_words(words);
  beats0 = in_beats;
  repeat (delay) @(negedge clk);
  if (delay % 2 == 0) begin
    reg_access(1'b0, R_ID, 32'd0, 4'h0, value, err);
    check(!err && value == 32'h4148_5446, $sformatf("ID read %0d clocks after reset: 0x%08x err %0d", delay,
                                                    value, err));
  end else begin
    reg_write(R_WT, 1);
    reg_expect(R_WT, 1, '1, "WT written right after reset");
  end
  repeat (20) @(negedge clk);
  check(in_beats == beats0, "no input beat taken after reset before ENABLE");
  write_geometry();
  set_enable(1'b1);
  st = stream_default();
  st.buckets = 5;
  st.noise   = 4.0;
  stream(st);
  settle($sformatf("after reset %0d", delay));
endtask

task automatic test_reset();
  stream_t st;
  int      waited;
  start();
  st = stream_default();
  st.buckets = 10;
  st.noise   = 10.0;
  for (int delay = 0; delay < 5; delay++) begin
    // packets pile up behind a held output, then leave; reset in mid-packet
    sink_stall = 1'b1;
    stream(st);
    repeat (400) @(negedge clk);
    sink_stall = 1'b0;
    waited = 0;
    while (!(u_sink.in_packet && u_sink.cur.tracks.size() > 0) && waited < 5000) begin
      @(negedge clk);
      waited++;
    end
    check(waited < 5000, "a packet with tracks was leaving");
    pin_reset(3 + delay);
    first_cycle_access(delay);
  end

  // reset with the input in mid-slice
  st.buckets = 6;
  stream(st);
  repeat (30) @(negedge clk);
  pin_reset(2);
  first_cycle_access(0);
  print_figures("reset");
endtask

// ============================================================================
// corners
// ============================================================================
task automatic corner_splits();
  tf_track_t t;
  bit [31:0] first[$];
  bit [31:0] second[$];
  bit [31:0] w[3];
  string     keys[8];
  for (int mask = 0; mask < 8; mask++) begin
    t = good_track();
    first.delete();
    second.delete();
    for (int l = 0; l < 3; l++) begin
      w[l] = track_word(t, l, mask[l] ? 3 : 0);
      if (mask[l]) first.push_back(w[l]);
      else second.push_back(w[l]);
    end
    keys[mask] = triple_key(w[0], w[1], w[2]);
    pending_skip = skip_buckets(3);
    send_words(first);
    send_words(second);
  end
  wait_source();
  wait_packets();
  for (int mask = 0; mask < 8; mask++)
    check(triple_seen.exists(keys[mask]) && triple_seen[keys[mask]] == 1,
          $sformatf("triplet with hits in B - 1 by mask %0d taken exactly once (%0d)", mask,
                    triple_seen.exists(keys[mask]) ? triple_seen[keys[mask]] : 0));
endtask

task automatic corner_phi_turn();
  tf_track_t t;
  bit [31:0] words[$];
  int        crossing;
  crossing = 0;
  for (int k = 0; k < 3000 && crossing < 6; k++) begin
    t = good_track(-25.0, 25.0);
    if (sensor_of(t.link[0]) % 2 == sensor_of(t.link[1]) % 2 && sensor_of(t.link[2]) % 2 == sensor_of(t.link[1]) % 2)
      continue;
    crossing++;
    words = '{track_word(t, 0, 2), track_word(t, 1, 2), track_word(t, 2, 2)};
    words.push_back(hit_word(link_of_layer(1), 255, t.row[0], 2));
    words.push_back(hit_word(link_of_layer(2), 0, t.row[1], 2));
    send_words(words);
  end
  check(crossing > 0 || LINKS < 12, "tracks across phi 0 generated");
endtask

task automatic corner_same_clock();
  tf_track_t t;
  bit [31:0] words[$];
  t = good_track();
  words = '{track_word(t, 0, 1), track_word(t, 0, 1, 1), track_word(t, 1, 1), track_word(t, 1, 1, -1),
            track_word(t, 2, 1), track_word(t, 2, 1, 1), track_word(t, 0, 1, 2), track_word(t, 0, 1, -2),
            track_word(t, 1, 1, 2), track_word(t, 2, 1, 3)};
  send_words(words);
endtask

task automatic corner_full_slot();
  tf_track_t t;
  tf_track_t u;
  bit [31:0] words[$];
  t = good_track();
  u = good_track();
  words = '{track_word(t, 0, 1), track_word(t, 1, 1), track_word(t, 2, 1)};
  for (int k = 0; k < H + 7; k++)
    words.push_back(hit_word(link_of_layer(1), rnd_range(0, 255), rnd_range(0, 255), 1));
  words.push_back(track_word(u, 0, 1));
  words.push_back(track_word(u, 1, 1));
  words.push_back(track_word(u, 2, 1));
  send_words(words);
endtask

task automatic corner_cap(input int cand_max);
  tf_track_t t;
  bit [31:0] words[$];
  wait_source();
  wait_packets();
  reg_write(R_CAND_MAX, cand_max);
  t = good_track();
  words.delete();
  for (int d = -2; d <= 2; d++) words.push_back(track_word(t, 0, 1, d));
  words.push_back(track_word(t, 1, 1));
  words.push_back(track_word(t, 1, 1, 1));
  for (int d = -1; d <= 2; d++) words.push_back(track_word(t, 2, 1, d));
  send_words(words);
endtask

task automatic corner_credits();
  tf_track_t t;
  bit [31:0] words[$];
  wait_source();
  wait_packets();
  reg_write(R_CAND_MAX, 15);
  sink_stall = 1'b1;
  for (int s = 0; s < 6; s++) begin
    t = good_track();
    words.delete();
    for (int d = -3; d <= 3; d++) words.push_back(track_word(t, 0, 1, d));
    for (int d = -2; d <= 2; d++) words.push_back(track_word(t, 1, 1, d));
    for (int d = -3; d <= 3; d++) words.push_back(track_word(t, 2, 1, d));
    send_words(words);
  end
  repeat (3000) @(negedge clk);
  sink_stall = 1'b0;
  wait_source();
  wait_packets();
  reg_write(R_CAND_MAX, settings_reset().cand_max);
endtask

task automatic test_corners();
  start();
  corner_splits();
  corner_phi_turn();
  corner_same_clock();
  corner_full_slot();
  corner_cap(8);
  corner_cap(3);
  corner_cap(15);
  corner_credits();
  settle("corners");
  print_figures("corners");
endtask

// ============================================================================
// random: gaps, backpressure, malformations, dirty bits and settings
// ============================================================================
task automatic test_random();
  stream_t st;
  start(1'b0);
  if (rnd_range(0, 3) > 0) write_ratios();
  else write_ratios(rnd_range(0, 65535), rnd_range(0, 65535));
  set_enable(1'b1);
  st = stream_default();
  for (int k = 0; k < 30; k++) begin
    st.buckets = rnd_range(1, 6);
    st.noise   = rnd_uniform(0.0, 20.0);
    st.gap_max = rnd_range(0, 3);
    st.dirty   = rnd_range(0, 1);
    st.noise_links = rnd_range(0, 3) == 0 ? 16 : LINKS;
    sink_ready_prob = rnd_uniform(0.2, 1.0);
    case (rnd_range(0, 5))
      0: send_malformed(rnd_range(1, MAL_KINDS - 1));
      1: tf_gen::garbage_beats(rnd_range(1, 3), src_q);
      2: pending_skip = skip_buckets(rnd_range(1, 3));
      3: random_setting();
      default: ;
    endcase
    stream(st);
    repeat (rnd_range(0, 100)) @(negedge clk);
  end
  sink_ready_prob = 1.0;
  settle("random");
  print_figures("random");
endtask

// ============================================================================
// model: integer fit against the double-precision bounds, without the DUT
// ============================================================================
task automatic test_model();
  tf_track_t  t;
  tf_hit_t    h[3];
  tf_fit_t    f;
  bit [255:0] beat;
  string      reason;
  bit         applied;
  int         n;
  for (int l = 0; l < LINKS; l++) for (int w = 0; w < 8; w++) model.geom_write(l, w, test_geom_word(l, w), 4'hF);
  n = 0;
  for (int k = 0; k < 20000; k++) begin
    t = tf_gen::new_track();
    if (!t.accepted && k % 4 != 0) continue;
    for (int l = 0; l < 3; l++) begin
      if (!t.accepted) begin
        t.link[l] = link_of_layer(l + 1);
        t.col[l]  = rnd_range(0, 255);
        t.row[l]  = rnd_range(0, 255);
      end
      h[l] = tf_calc::hit_place(model.geom, LINKS, track_word(t, l, 0));
    end
    f    = tf_calc::fit(h[0], h[1], h[2]);
    beat = tf_calc::track_beat(h[0], h[1], h[2], f);
    check(tf_accuracy::check_track(model.geom, beat, reason, applied), {"model fit within the bounds:", reason});
    if (applied) n++;
  end
  $display("model: %0d fits checked against double precision", n);
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_test(input string name);
  case (name)
    "smoke":        test_smoke();
    "regs":         test_regs();
    "rate":         test_rate(1'b0);
    "rate_target":  test_rate(1'b1);
    "efficiency":   test_efficiency(1'b0);
    "efficiency_noise": test_efficiency(1'b1);
    "overload":     test_overload();
    "format":       test_format();
    "epoch":        test_epoch();
    "backpressure": test_backpressure();
    "enable":       test_enable();
    "settings":     test_settings();
    "counters":     test_counters();
    "reset":        test_reset();
    "corners":      test_corners();
    "random":       test_random();
    "model":        test_model();
    default:        run_slot_test(name);
  endcase
endtask
