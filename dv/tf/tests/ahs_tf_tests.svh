// ============================================================================
// ahs_tf_tests.svh : track finder tests, stimulus and checks
// ============================================================================
/*verilator coverage_off*/

// ============================================================================
// Register map
// ============================================================================
localparam bit [11:0] R_ID        = 12'h000;
localparam bit [11:0] R_BUILD     = 12'h004;
localparam bit [11:0] R_CTRL      = 12'h008;
localparam bit [11:0] R_STATUS    = 12'h00C;
localparam bit [11:0] R_WT        = 12'h010;
localparam bit [11:0] R_WP_IN     = 12'h014;
localparam bit [11:0] R_WZ_IN     = 12'h018;
localparam bit [11:0] R_WP_OUT    = 12'h01C;
localparam bit [11:0] R_WZ_OUT    = 12'h020;
localparam bit [11:0] R_KAPPA_MAX = 12'h024;
localparam bit [11:0] R_DZ_MAX    = 12'h028;
localparam bit [11:0] R_CAND_MAX  = 12'h02C;
localparam bit [11:0] R_WP_PAIR   = 12'h030;
localparam bit [11:0] R_WZ_PAIR   = 12'h034;
localparam bit [11:0] R_RATIO_PHI = 12'h038;
localparam bit [11:0] R_RATIO_Z   = 12'h03C;
localparam bit [11:0] R_COUNT     = 12'h040;
localparam bit [11:0] R_GEOM      = 12'h400;

// ============================================================================
// Stream state and step records
// ============================================================================
int        cur_epoch;
bit [29:0] cur_bucket;
bit [29:0] cur_seq;

// Generated tracks: key of the step that must find each, and its slice
string     track_keys[$];
int        track_slice[$];
bit        track_whole[$];   // every hit in the slice of the step
bit [95:0] track_triple[$];  // hit words, outer to inner
int        slices_built;
int        pending_skip;

// Slices of stream() kept for sending again, with their start schedule
bit        stream_keep;
tf_slice_t stream_kept[$];

// Per-step counts for bounds around a counter clear in traffic
typedef struct {
  longint hdr_cycle;
  longint out_cycle;
  longint counts[COUNTERS];
} step_counts_t;
step_counts_t step_log[$];

// ============================================================================
// Set-up
// ============================================================================
task automatic set_enable(input bit enable, input int charge = -1);
  if (charge < 0) charge = settings.charge;
  reg_write(R_CTRL, {29'd0, 2'(charge), enable});
endtask

task automatic write_geometry();
  for (int l = 0; l < LINKS; l++)
    for (int w = 0; w < 8; w++) reg_write(R_GEOM + 12'(32 * l + 4 * w), test_geom_word(l, w));
endtask

// Ratios of the pair cut, written with the geometry while idle
task automatic write_ratios(input int ratio_phi = TEST_RATIO_PHI, input int ratio_z = TEST_RATIO_Z);
  reg_write(R_RATIO_PHI, ratio_phi);
  reg_write(R_RATIO_Z, ratio_z);
endtask

// Releases the reset pin, writes the test geometry and enables. The ratios
// of the test geometry are written when asked; left at zero, the pair cut
// is off.
task automatic start(input bit enable = 1'b1, input bit ratios = 1'b0);
  repeat (3) @(negedge clk);
  rst_n = 1'b1;
  repeat (4) @(negedge clk);
  write_geometry();
  if (ratios) write_ratios();
  if (enable) set_enable(1'b1);
  cur_epoch  = 0;
  cur_bucket = 30'(rnd_range(0, 1000));
  cur_seq    = 30'(rnd_range(0, 1000));
endtask

// ============================================================================
// Slices
// ============================================================================
function automatic tf_slice_t next_slice(input bit [31:0] words[$]);
  tf_slice_t s;
  s.epoch        = cur_epoch;
  s.bucket       = cur_bucket;
  s.skipped      = 32'(pending_skip);
  s.seq          = cur_seq;
  s.lost         = 1'b0;
  s.malformation = MAL_NONE;
  s.dirty        = 1'b0;
  s.words        = words;
  cur_bucket++;
  cur_seq++;
  slices_built++;
  pending_skip = 0;
  return s;
endfunction

// Skips buckets ahead of the next slice; the sorter reports them in the header
function automatic int skip_buckets(input int count);
  cur_bucket += 30'(count);
  cur_seq    += 30'(count);
  return count;
endfunction

task automatic send(input tf_slice_t s, input int gap_max = 0, input longint not_before = 0);
  tf_beat_t q[$];
  tf_gen::slice_beats(s, q);
  foreach (q[i]) q[i].gap = (gap_max > 0) ? rnd_range(0, gap_max) : 0;
  q[0].not_before = not_before;
  foreach (q[i]) src_q.push_back(q[i]);
endtask

task automatic send_words(input bit [31:0] words[$], input int gap_max = 0);
  send(next_slice(words), gap_max);
endtask

function automatic void shuffle(inout bit [31:0] words[$]);
  bit [31:0] t;
  int        j;
  for (int i = words.size() - 1; i > 0; i--) begin
    j = rnd_range(0, i);
    t = words[i];
    words[i] = words[j];
    words[j] = t;
  end
endfunction

// Tracks and noise over a run of buckets, one slice each. Hits are placed by
// time, so a track near a bucket edge spans two slices.
typedef struct {
  int     buckets;
  real    tracks;      // per bucket, Poisson
  real    noise;       // per bucket, Poisson
  int     noise_links; // noise link numbers 0 to this - 1
  int     gap_max;
  real    period;      // clocks between slice starts, 0 for as soon as possible
  bit     dirty;
  int     fixed_hits;  // hits per slice, topped up with noise, when not 0
  bit     good;        // only tracks that pass the reset cuts
} stream_t;

function automatic stream_t stream_default();
  stream_t st;
  st.buckets     = 20;
  st.tracks      = 1.0;
  st.noise       = 0.0;
  st.noise_links = LINKS;
  st.gap_max     = 0;
  st.period      = 0.0;
  st.dirty       = 1'b0;
  st.fixed_hits  = 0;
  st.good        = 1'b0;
  return st;
endfunction

task automatic stream(input stream_t st);
  bit [31:0] words[][$];
  bit [29:0] base;
  int        slice_base;
  int        tries;
  int        n;
  longint    start_cycle;
  words      = new[st.buckets];
  base       = cur_bucket;
  slice_base = slices_built;
  for (int b = 0; b < st.buckets; b++) begin
    n = rnd_poisson(st.tracks);
    for (int k = 0; k < n; k++) begin
      tf_track_t t;
      int        t0;
      int        th[3];
      int        bb[3];
      int        bmax;
      bit        in_run;
      t      = st.good ? good_track() : tf_gen::accepted_track(tries);
      t0     = 4 * b + rnd_range(0, 3);
      in_run = 1'b1;
      bmax   = -1;
      for (int l = 0; l < 3; l++) begin
        th[l] = t0 + t.dtick[l];
        bb[l] = (th[l] < 0) ? -1 : th[l] / 4;
        if (bb[l] < 0 || bb[l] >= st.buckets) in_run = 1'b0;
        if (bb[l] > bmax) bmax = bb[l];
      end
      if (!in_run) continue;
      begin
        bit [31:0] w[3];
        for (int l = 0; l < 3; l++) begin
          w[l] = hit_word(t.link[l], t.col[l], t.row[l], th[l] % 4, st.dirty);
          words[bb[l]].push_back(w[l]);
        end
        track_keys.push_back(track_key(base + 30'(bmax), w[0], w[1], w[2],
                                       {bb[2] < bmax, bb[1] < bmax, bb[0] < bmax}));
        track_slice.push_back(slice_base + bmax);
        track_triple.push_back({w[2], w[1], w[0]});
        track_whole.push_back(bb[0] == bmax && bb[1] == bmax && bb[2] == bmax);
      end
    end
  end
  for (int b = 0; b < st.buckets; b++) begin
    n = (st.fixed_hits > 0) ? st.fixed_hits - words[b].size() : rnd_poisson(st.noise);
    for (int k = 0; k < n; k++) words[b].push_back(noise_word(st.noise_links, st.dirty));
  end
  start_cycle = cycle + 4;
  for (int b = 0; b < st.buckets; b++) begin
    tf_slice_t s;
    shuffle(words[b]);
    s       = next_slice(words[b]);
    s.dirty = st.dirty;
    if (stream_keep) stream_kept.push_back(s);
    send(s, st.gap_max, (st.period > 0.0) ? start_cycle + longint'($floor(b * st.period)) : 0);
  end
endtask

// The kept slices again, with the same numbers and on the same schedule
task automatic resend(input real period);
  longint start_cycle;
  start_cycle = cycle + 4;
  foreach (stream_kept[b])
    send(stream_kept[b], 0, (period > 0.0) ? start_cycle + longint'($floor(b * period)) : 0);
endtask

// ============================================================================
// Waits and checks
// ============================================================================
task automatic wait_source(input int timeout = 200000);
  int waited;
  waited = 0;
  while ((src_q.size() > 0 || s_axis_tvalid === 1'b1) && waited < timeout) begin
    @(negedge clk);
    waited++;
  end
  check(waited < timeout, $sformatf("source not drained in %0d clocks (%0d beats left)", timeout, src_q.size()));
endtask

task automatic wait_packets(input int timeout = 200000);
  int waited;
  waited = 0;
  while ((model.pending.size() > 0 || out_packets.size() > 0) && waited < timeout) begin
    @(negedge clk);
    waited++;
  end
  check(waited < timeout, $sformatf("%0d packets missing after %0d clocks", model.pending.size(), timeout));
endtask

task automatic wait_idle(input int tries = 2000);
  bit [31:0] status;
  int        n;
  n = 0;
  do begin
    reg_read(R_STATUS, status);
    n++;
  end while (!status[0] && n < tries);
  check(status[0] == 1'b1, $sformatf("STATUS idle after disable (0x%08x)", status));
  check(status[9:2] == 8'd0, $sformatf("every slot free while idle (STATUS 0x%08x)", status));
  check(status[1] == 1'b1, $sformatf("input held while idle (STATUS 0x%08x)", status));
endtask

task automatic check_counters(input string tag);
  bit [31:0] value;
  longint    low;
  longint    high;
  for (int k = 0; k < COUNTERS; k++) begin
    reg_read(R_COUNT + 12'(4 * k), value);
    if (k == C_CUT && cut_below + cut_above > 0) begin
      // a range left by settings writes, taken as read once checked
      low  = model.count[k] - cut_below;
      high = model.count[k] + cut_above;
      if (high > 64'hFFFF_FFFF) high = 64'hFFFF_FFFF;
      if (low > 64'hFFFF_FFFF) low = 64'hFFFF_FFFF;
      check(longint'(value) >= low && longint'(value) <= high,
            $sformatf("%s: counter %0d reads %0d, model %0d to %0d", tag, k, value, low, high));
      if (model.count[k] <= 64'hFFFF_FFFF) model.count[k] = longint'(value);
      cut_below = 0;
      cut_above = 0;
    end else begin
      check(longint'(value) == model.counter_value(k),
            $sformatf("%s: counter %0d reads %0d, model %0d", tag, k, value, model.counter_value(k)));
    end
  end
endtask

// Everything sent, every packet checked, block idle with all slots free, and
// every counter equal to the model; leaves the block enabled when asked
task automatic settle(input string tag, input bit enable_after = 1'b1);
  wait_source();
  wait_packets();
  set_enable(1'b0);
  wait_idle();
  wait_packets();
  check_counters(tag);
  if (enable_after) set_enable(1'b1);
endtask

// Generated tracks found in the output, over those of slices from first on
function automatic void tracks_found(input int first, output int total, output int hits);
  total = 0;
  hits  = 0;
  foreach (track_keys[i]) begin
    if (track_slice[i] < first) continue;
    total++;
    if (found.exists(track_keys[i])) hits++;
  end
endfunction

function automatic void print_figures(input string tag);
  $display("%s: %0d packets, %0d tracks, %0d checked against double precision, worst latency %0d clocks",
           tag, packets_checked, tracks_checked, accuracy_applied, latency_max);
endfunction

function automatic void note_step(input tf_step s, input tf_packet exp, input longint out_cycle);
  step_counts_t r;
  r.hdr_cycle = s.hdr_cycle;
  r.out_cycle = out_cycle;
  for (int k = 0; k < COUNTERS; k++) r.counts[k] = 0;
  r.counts[C_SLICES]     = 1;
  r.counts[C_HITS]       = s.hits;
  r.counts[C_UNUSED]     = s.unused;
  r.counts[C_DROP_IN]    = s.drops[0];
  r.counts[C_DROP_MID]   = s.drops[1];
  r.counts[C_DROP_OUT]   = s.drops[2];
  r.counts[C_TAKEN]      = s.slot[0].size() + s.slot[1].size() + s.slot[2].size();
  r.counts[C_SEEDS]      = exp.seeds;
  r.counts[C_CANDS]      = exp.cands;
  r.counts[C_CAP]        = exp.cap;
  r.counts[C_REJ_KAPPA]  = exp.rej[0];
  r.counts[C_REJ_DZ]     = exp.rej[1];
  r.counts[C_REJ_CHARGE] = exp.rej[2];
  r.counts[C_TRACKS]     = exp.ntracks;
  r.counts[C_CUT]        = exp.cut;
  step_log.push_back(r);
endfunction
