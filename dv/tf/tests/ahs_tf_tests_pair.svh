// ============================================================================
// ahs_tf_tests_pair.svh : pair cut test cases
// ============================================================================
/*verilator coverage_off*/

// ============================================================================
// Helpers
// ============================================================================
localparam int NARROW_DEPTH = 9;

function automatic bit [31:0] near_word(input tf_track_t t, input int layer, input int tick, input int dcol,
                                        input int drow);
  int col;
  int row;
  col = t.col[layer] + dcol;
  row = t.row[layer] + drow;
  if (col < 0) col = 0;
  if (col > 255) col = 255;
  if (row < 0) row = 0;
  if (row > 255) row = 255;
  return hit_word(t.link[layer], col, row, tick);
endfunction

function automatic tf_hit_t place(input bit [31:0] word);
  return tf_calc::hit_place(model.geom, LINKS, word);
endfunction

// Packet that the model predicts for a slice, after an adjacent one when
// prev_words is given, at the present settings and ratios
function automatic tf_packet predict_words(input bit [31:0] words[$], input bit adjacent = 1'b0,
                                           input bit [31:0] prev_words[$] = '{});
  tf_step  s;
  tf_hit_t h;
  s = new();
  s.adjacent  = adjacent;
  s.geom      = model.geom;
  s.ratio_phi = model.ratio_phi;
  s.ratio_z   = model.ratio_z;
  s.drops     = '{0, 0, 0};
  foreach (words[i]) begin
    h = place(words[i]);
    if (h.layer != 0 && s.slot[h.layer-1].size() < H) s.slot[h.layer-1].push_back(h);
  end
  if (adjacent) begin
    foreach (prev_words[i]) begin
      h      = place(prev_words[i]);
      h.prev = 1'b1;
      if (h.layer != 0 && s.prev_slot[h.layer-1].size() < H) s.prev_slot[h.layer-1].push_back(h);
    end
  end
  return tf_calc::predict(s, settings, H);
endfunction

// Window matches, with each hit's place in B - 1 or B
function automatic bit layer_match(input bit [31:0] word, input bit word_prev, input bit [31:0] seed,
                                   input bit seed_prev, input bit outer);
  tf_hit_t h;
  tf_hit_t m;
  h      = place(word);
  m      = place(seed);
  h.prev = word_prev;
  m.prev = seed_prev;
  if (outer) return tf_calc::in_window(h, m, settings.wp_out, settings.wz_out, settings.wt);
  return tf_calc::in_window(h, m, settings.wp_in, settings.wz_in, settings.wt);
endfunction

function automatic bit inner_match(input bit [31:0] inner, input bit [31:0] seed, input bit inner_prev = 1'b0,
                                   input bit seed_prev = 1'b0);
  return layer_match(inner, inner_prev, seed, seed_prev, 1'b0);
endfunction

function automatic bit outer_match(input bit [31:0] outer, input bit [31:0] seed, input bit outer_prev = 1'b0,
                                   input bit seed_prev = 1'b0);
  return layer_match(outer, outer_prev, seed, seed_prev, 1'b1);
endfunction

// Same pixel of the same link
function automatic bit has_pixel(input bit [31:0] words[$], input bit [31:0] w);
  foreach (words[i]) if (words[i][31:12] == w[31:12]) return 1'b1;
  return 1'b0;
endfunction

function automatic bit passes(input bit [31:0] inner, input bit [31:0] seed, input bit [31:0] outer);
  return tf_calc::pair_pass(place(inner), place(seed), place(outer), model.ratio_phi, model.ratio_z,
                            settings.wp_pair, settings.wz_pair);
endfunction

// Matching inner hits around a track, all in one tick, added to words
function automatic void inner_cluster(input tf_track_t t, input bit [31:0] seed, input int count, input int tick,
                                      input int spread, ref bit [31:0] words[$], input bit inner_prev = 1'b0,
                                      input bit seed_prev = 1'b0);
  int        first;
  bit [31:0] w;
  int        tries;
  tries = 0;
  first = words.size();
  while (words.size() - first < count && tries < 20000) begin
    tries++;
    w = near_word(t, 0, tick, rnd_range(-spread, spread), rnd_range(-spread, spread));
    if (!inner_match(w, seed, inner_prev, seed_prev) || has_pixel(words, w)) continue;
    words.push_back(w);
  end
endfunction

// Pair windows and ratios back to the test values, from idle
task automatic pair_defaults();
  reg_write(R_CAND_MAX, settings_reset().cand_max);
  reg_write(R_WP_PAIR, settings_reset().wp_pair);
  reg_write(R_WZ_PAIR, settings_reset().wz_pair);
endtask

// ============================================================================
// pair_none: seeds with many matching inner hits and every pair cut
// ============================================================================
// Each case is sent twice on its own, behind a skip so that no step is
// adjacent: once with its outer hits outside the outer window, which gives
// no pair and so no enumerator clock, and once with outer hits inside it
// whose every pair is cut. The second may take at most the clocks of the
// specification's bound for one record longer than the first.
task automatic pair_none_case(input int count, input int split);
  tf_track_t t;
  bit [31:0] seed;
  bit [31:0] inner_prev[$];
  bit [31:0] inner_cur[$];
  bit [31:0] inner_all[$];
  bit [31:0] outer_in[$];
  bit [31:0] outer_out[$];
  bit [31:0] w;
  bit [31:0] prev_words[$];
  bit [31:0] words[$];
  bit        cut_all;
  int        tries;
  tf_packet  pk;
  longint    latency[2];
  int        bucket;

  t    = good_track();
  seed = track_word(t, 1, 0);
  inner_cluster(t, seed, split, 3, 40, inner_prev, 1'b1);
  inner_cluster(t, seed, count - split, 0, 40, inner_cur);
  inner_all = {inner_prev, inner_cur};

  // outer hits in the window whose pairs are all cut, and the same hits
  // three ticks later, outside the time window
  tries = 0;
  while (outer_in.size() < 4 && tries < 50000) begin
    tries++;
    w = hit_word(t.link[2], rnd_range(0, 255), rnd_range(0, 255), 0);
    if (!outer_match(w, seed) || has_pixel(outer_in, w)) continue;
    cut_all = 1'b1;
    foreach (inner_all[i]) if (passes(inner_all[i], seed, w)) cut_all = 1'b0;
    if (!cut_all) continue;
    outer_in.push_back(w);
    w[6:5] = 2'd3;
    outer_out.push_back(w);
  end
  check(inner_all.size() == count && outer_in.size() == 4 && outer_out.size() == 4,
        $sformatf("pair_none: %0d inner hits, %0d outer hits in and %0d outside the window built", inner_all.size(),
                  outer_in.size(), outer_out.size()));

  for (int pass = 0; pass < 2; pass++) begin
    prev_words = inner_prev;
    words      = {inner_cur, seed};
    if (pass == 0) words = {words, outer_out};
    else words = {words, outer_in};
    pk         = predict_words(words, split > 0, prev_words);
    if (pass == 0) check(pk.pairs == 0, $sformatf("pair_none: baseline with %0d pairs", pk.pairs));
    else
      check(pk.seeds_all_cut == 1 && pk.cands == 0 && pk.cut == 4 * count && pk.inner_max == count,
            $sformatf("pair_none: %0d inner hits, %0d pairs cut, %0d candidates", pk.inner_max, pk.cut, pk.cands));
    pending_skip = skip_buckets(3);
    if (split > 0) send_words(prev_words);
    bucket = int'(cur_bucket);
    send_words(words);
    wait_source();
    wait_packets();
    latency[pass] = latency_of.exists(bucket) ? latency_of[bucket] : -1;
  end
  $display("pair_none: %0d matching inner hits (%0d in B - 1), every pair cut: %0d clocks, no pair: %0d clocks",
           count, split, latency[1], latency[0]);
  check(latency[0] >= 0 && latency[1] >= 0, "pair_none: both packets seen");
  check(latency[1] - latency[0] <= count + settings.cand_max - 1 + NARROW_DEPTH,
        $sformatf("pair_none: %0d inner hits with every pair cut cost %0d clocks, bound %0d", count,
                  latency[1] - latency[0], count + settings.cand_max - 1 + NARROW_DEPTH));
endtask

task automatic test_pair_none();
  start(1'b1, 1'b1);
  pair_none_case(2, 0);
  pair_none_case(8, 0);
  pair_none_case(16, 0);
  pair_none_case(16, 8);
  pair_none_case(24, 12);
  pair_none_case(H, H / 2);
  settle("pair_none");
  print_figures("pair_none");
endtask

// ============================================================================
// pair_cap: the cap reached between two candidates of one inner hit
// ============================================================================
task automatic test_pair_cap();
  tf_track_t t;
  bit [31:0] seed;
  bit [31:0] inner[$];
  bit [31:0] outer[$];
  bit [31:0] w;
  bit [31:0] words[$];
  tf_packet  pk;
  int        sent;
  int        tries;
  int        caps[3] = '{2, 3, 5};
  start(1'b1, 1'b1);
  foreach (caps[c]) begin
    wait_source();
    wait_packets();
    reg_write(R_CAND_MAX, caps[c]);
    sent  = 0;
    tries = 0;
    while (sent < 4 && tries < 2000) begin
      tries++;
      t    = good_track();
      seed = track_word(t, 1, 1);
      inner.delete();
      outer.delete();
      inner_cluster(t, seed, rnd_range(2, 4), 1, 8, inner);
      for (int guard = 0; guard < 5000 && outer.size() < 8; guard++) begin
        w = near_word(t, 2, 1, rnd_range(-120, 120), rnd_range(-60, 60));
        if (outer_match(w, seed) && !has_pixel(outer, w)) outer.push_back(w);
      end
      words = {inner, seed, outer};
      pk    = predict_words(words);
      if (pk.cap_mid == 0 || pk.cut == 0) continue;
      pending_skip = skip_buckets(3);
      send_words(words);
      sent++;
    end
    check(sent == 4, $sformatf("pair_cap: %0d slices at CAND_MAX %0d with the cap inside an inner hit's pairs",
                               sent, caps[c]));
  end
  wait_source();
  wait_packets();
  pair_defaults();
  settle("pair_cap");
  print_figures("pair_cap");
endtask

// ============================================================================
// pair_prev: seeds of B - 1 whose inner hits lie in B - 1, with outer hits in
// both slots that pass the cut
// ============================================================================
task automatic test_pair_prev();
  tf_track_t t;
  bit [31:0] seed;
  bit [31:0] inner[$];
  bit [31:0] outer_prev[$];
  bit [31:0] outer_cur[$];
  bit [31:0] w;
  bit [31:0] prev_words[$];
  bit [31:0] words[$];
  tf_packet  pk;
  int        sent;
  int        tries;
  start(1'b1, 1'b1);
  sent  = 0;
  tries = 0;
  while (sent < 12 && tries < 4000) begin
    tries++;
    t    = good_track();
    seed = track_word(t, 1, 3);
    inner.delete();
    outer_prev.delete();
    outer_cur.delete();
    inner_cluster(t, seed, rnd_range(1, 4), 3, 6, inner, 1'b1, 1'b1);
    for (int guard = 0; guard < 5000 && outer_prev.size() < 3; guard++) begin
      w = near_word(t, 2, 3, rnd_range(-60, 60), rnd_range(-40, 40));
      if (outer_match(w, seed, 1'b1, 1'b1) && !has_pixel(outer_prev, w)) outer_prev.push_back(w);
    end
    for (int guard = 0; guard < 5000 && outer_cur.size() < 3; guard++) begin
      w = near_word(t, 2, 0, rnd_range(-60, 60), rnd_range(-40, 40));
      if (outer_match(w, seed, 1'b0, 1'b1) && !has_pixel(outer_cur, w)) outer_cur.push_back(w);
    end
    prev_words = {inner, seed, outer_prev};
    words      = outer_cur;
    pk         = predict_words(words, 1'b1, prev_words);
    if (pk.prev_narrow == 0 || pk.prev_masked == 0 || pk.cut == 0) continue;
    pending_skip = skip_buckets(3);
    send_words(prev_words);
    send_words(words);
    sent++;
  end
  check(sent == 12, $sformatf("pair_prev: %0d pairs of slices with a narrowed inner hit of B - 1", sent));
  settle("pair_prev");
  print_figures("pair_prev");
endtask

// ============================================================================
// pair_markers: narrowing seeds back to back with empty steps, so that inner
// hits are narrowed while header and trailer markers issue
// ============================================================================
function automatic void narrow_slice(input int seeds, ref bit [31:0] words[$]);
  tf_track_t t;
  bit [31:0] seed;
  for (int k = 0; k < seeds; k++) begin
    t    = good_track();
    seed = track_word(t, 1, 1);
    inner_cluster(t, seed, rnd_range(3, 12), 1, 30, words);
    words.push_back(seed);
    for (int o = 0; o < 4; o++) words.push_back(near_word(t, 2, 1, rnd_range(-80, 80), rnd_range(-40, 40)));
  end
endfunction

task automatic test_pair_markers();
  bit [31:0] words[$];
  bit [31:0] none[$];
  start(1'b1, 1'b1);
  for (int round = 0; round < 2; round++) begin
    sink_ready_prob = (round == 0) ? 1.0 : 0.5;
    for (int k = 0; k < 60; k++) begin
      words.delete();
      case (rnd_range(0, 3))
        0: send_words(none);
        1: begin
          narrow_slice(1, words);
          send_words(words);
          send_words(none);
        end
        default: begin
          narrow_slice(rnd_range(1, 3), words);
          send_words(words);
        end
      endcase
    end
    wait_source();
    wait_packets();
  end
  sink_ready_prob = 1.0;
  settle("pair_markers");
  print_figures("pair_markers");
endtask

// ============================================================================
// pair_credits: output held while narrowed seeds issue, so that the credits
// run out inside a seed
// ============================================================================
task automatic test_pair_credits();
  tf_track_t t;
  bit [31:0] words[$];
  bit [31:0] all[$];
  tf_packet  pk;
  int        issued;
  longint    beats0;
  start(1'b1, 1'b1);
  for (int round = 0; round < 3; round++) begin
    sink_stall = 1'b1;
    issued     = 0;
    for (int s = 0; s < 6; s++) begin
      t = good_track();
      words.delete();
      for (int d = -3; d <= 3; d++) words.push_back(track_word(t, 0, 1, d));
      for (int d = -2; d <= 2; d++) words.push_back(track_word(t, 1, 1, d));
      for (int d = -3; d <= 3; d++) words.push_back(track_word(t, 2, 1, 4 * d));
      for (int n = 0; n < 4; n++) words.push_back(near_word(t, 2, 1, rnd_range(-150, 150), rnd_range(-80, 80)));
      pk = predict_words(words);
      issued += pk.cands + 2;
      send_words(words);
    end
    check(issued > OUT_DEPTH, $sformatf("pair_credits: %0d items for %0d credits", issued, OUT_DEPTH));
    beats0 = sink_beats;
    repeat (1500 + 500 * round) @(negedge clk);
    check(sink_beats == beats0, "pair_credits: no beat leaves while the output is held");
    sink_stall = 1'b0;
    wait_source();
    wait_packets();
  end

  // random ready under a continuing stream of narrowed seeds
  sink_ready_prob = 0.3;
  for (int k = 0; k < 20; k++) begin
    words.delete();
    narrow_slice(rnd_range(1, 4), words);
    send_words(words);
  end
  wait_source();
  wait_packets();
  sink_ready_prob = 1.0;
  settle("pair_credits");
  print_figures("pair_credits");
endtask

// ============================================================================
// pair_ratio_write: ratio writes only while idle
// ============================================================================
task automatic test_pair_ratio_write();
  stream_t   st;
  bit [31:0] words[$];
  tf_slice_t s;
  tf_beat_t  q[$];
  bit [31:0] status;
  start(1'b1, 1'b1);

  // enabled, and then disabled with a slice in flight: refused
  reg_write(R_RATIO_PHI, 32'd1000, 1);
  reg_write(R_RATIO_Z, 32'd1000, 1);
  reg_expect(R_RATIO_PHI, TEST_RATIO_PHI, '1, "RATIO_PHI after a write while enabled");
  reg_expect(R_RATIO_Z, TEST_RATIO_Z, '1, "RATIO_Z after a write while enabled");
  st = stream_default();
  st.buckets = 6;
  st.noise   = 4.0;
  stream(st);
  for (int k = 0; k < 20; k++) words.push_back(noise_word(LINKS));
  s = next_slice(words);
  tf_gen::slice_beats(s, q);
  src_q.push_back(q.pop_front());
  src_q.push_back(q.pop_front());
  wait_source();
  set_enable(1'b0);
  reg_read(R_STATUS, status);
  check(status[0] == 1'b0, $sformatf("STATUS not idle with a slice in flight (0x%08x)", status));
  reg_write(R_RATIO_PHI, 32'd0, 1);
  reg_write(R_RATIO_Z, 32'd0, 1, 4'b0001);
  reg_expect(R_RATIO_PHI, TEST_RATIO_PHI, '1, "RATIO_PHI after a write while draining");
  reg_expect(R_RATIO_Z, TEST_RATIO_Z, '1, "RATIO_Z after a write while draining");
  while (q.size() > 0) src_q.push_back(q.pop_front());
  wait_source();
  wait_packets();
  wait_idle();

  // idle: taken, with byte strobes
  reg_write(R_RATIO_PHI, 32'hFFFF_1234, 0, 4'b0001);
  reg_expect(R_RATIO_PHI, {16'd0, 8'(TEST_RATIO_PHI >> 8), 8'h34}, '1, "RATIO_PHI low byte written");
  reg_write(R_RATIO_PHI, 32'h0000_5600, 0, 4'b0010);
  reg_expect(R_RATIO_PHI, 32'h0000_5634, '1, "RATIO_PHI high byte written");
  reg_write(R_RATIO_Z, 32'h0001_0000);
  reg_expect(R_RATIO_Z, 32'h0, '1, "RATIO_Z bits 31:16 read zero");

  // the values taken are the ones the steps use
  set_enable(1'b1);
  stream(st);
  wait_source();
  wait_packets();
  set_enable(1'b0);
  wait_idle();
  write_ratios();
  set_enable(1'b1);
  stream(st);
  settle("pair_ratio_write");
  print_figures("pair_ratio_write");
endtask

// ============================================================================
// pair_count: CUT_PAIRS against the model, and pairs as the sum of
// candidates, cap drops and pairs cut
// ============================================================================
task automatic check_pair_sum(input string tag);
  bit [31:0] cands;
  bit [31:0] cap;
  bit [31:0] cut;
  reg_read(R_COUNT + 12'(4 * C_CANDS), cands);
  reg_read(R_COUNT + 12'(4 * C_CAP), cap);
  reg_read(R_COUNT + 12'(4 * C_CUT), cut);
  $display("%s: %0d pairs, %0d candidates, %0d cap drops, %0d cut", tag, pairs_total, cands, cap, cut);
  check(pairs_total == longint'(cands) + longint'(cap) + longint'(cut),
        $sformatf("%s: %0d pairs, CANDIDATES + CAP_DROPS + CUT_PAIRS %0d", tag, pairs_total,
                  longint'(cands) + longint'(cap) + longint'(cut)));
  check(cut > 0, $sformatf("%s: pairs cut", tag));
endtask

task automatic test_pair_count();
  stream_t   st;
  longint    start_cycle, done_cycle;
  longint    low, high;
  longint    values[COUNTERS];
  bit [31:0] value;
  start(1'b1, 1'b1);
  st = stream_default();
  st.buckets = 200;
  st.noise   = 9.6 - 3.0;
  st.period  = 14.4;
  stream(st);
  settle("pair_count at the reset windows");
  check_pair_sum("pair_count at the reset windows");

  // pair windows changed while steps run, then CAND_MAX small
  stream(st);
  for (int k = 0; k < 20; k++) begin
    repeat (rnd_range(20, 120)) @(negedge clk);
    if (rnd_range(0, 1)) reg_write(R_WP_PAIR, rnd_range(100, 4000));
    else reg_write(R_WZ_PAIR, rnd_range(50, 3000));
  end
  reg_write(R_CAND_MAX, 2);
  stream(st);
  settle("pair_count at other windows");
  check_pair_sum("pair_count at other windows");

  // a clear of CUT_PAIRS in traffic lies within its bounds
  pair_defaults();
  stream(st);
  repeat (rnd_range(100, 400)) @(negedge clk);
  counters_quiet = 1'b0;
  start_cycle    = cycle;
  reg_write(R_COUNT + 12'(4 * C_CUT), 32'd0);
  done_cycle     = cycle;
  counters_quiet = 1'b1;
  wait_source();
  wait_packets();
  set_enable(1'b0);
  wait_idle();
  low  = 0;
  high = 0;
  foreach (step_log[i]) begin
    if (step_log[i].hdr_cycle > done_cycle) low += step_log[i].counts[C_CUT];
    if (step_log[i].out_cycle >= start_cycle) high += step_log[i].counts[C_CUT];
  end
  reg_read(R_COUNT + 12'(4 * C_CUT), value);
  check(longint'(value) >= low && longint'(value) <= high,
        $sformatf("CUT_PAIRS cleared in traffic reads %0d, allowed %0d to %0d", value, low, high));

  // exact again after a clear while idle
  reg_write(R_COUNT + 12'(4 * C_CUT), 32'd0);
  set_enable(1'b1);
  stream(st);
  settle("pair_count after the clears", 1'b0);

  // CUT_PAIRS preloaded two below the top and pushed past it
  for (int k = 0; k < COUNTERS; k++) values[k] = model.count[k];
  values[C_CUT] = 64'hFFFF_FFFD;
  preload_counters(values);
  set_enable(1'b1);
  stream(st);
  settle("pair_count past the top");
  reg_read(R_COUNT + 12'(4 * C_CUT), value);
  check(value == 32'hFFFF_FFFF, $sformatf("CUT_PAIRS saturated at 0x%08x", value));
  print_figures("pair_count");
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_pair_test(input string name);
  case (name)
    "pair_none":        test_pair_none();
    "pair_cap":         test_pair_cap();
    "pair_prev":        test_pair_prev();
    "pair_markers":     test_pair_markers();
    "pair_credits":     test_pair_credits();
    "pair_ratio_write": test_pair_ratio_write();
    "pair_count":       test_pair_count();
    default:            check(1'b0, {"unknown test ", name});
  endcase
endtask
