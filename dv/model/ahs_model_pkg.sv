// ============================================================================
// ahs_model_pkg.sv : reference model and scoreboard of the sorter
// ============================================================================
package ahs_model_pkg;
  import ahs_tb_pkg::*;

  // ==========================================================================
  // Allowances
  // ==========================================================================
  // Link ticks from a frame's last byte to the window check of its hits. The
  // classification of a hit may use any pointer value seen in that span.
  localparam int DT_TICKS     = 150;
  // Buckets by which the read pointer may trail the close target with no
  // backpressure
  localparam int LAG_BUCKETS  = 8;
  // Link ticks around a reset in which any outcome is allowed
  localparam int RESET_BEFORE = 200;
  localparam int RESET_AFTER  = 600;

  // Link counter indices used by the model
  localparam int AHS_STAT_JUMP_I = 5;
  localparam int AHS_STAT_LOSS_I = 7;
  localparam int AHS_STAT_CRCF_I = 8;

  localparam int LK_HUNT   = 0;
  localparam int LK_VERIFY = 1;
  localparam int LK_LOCKED = 2;

  localparam int OUT_GOOD = 0;
  localparam int OUT_CODE = 1;
  localparam int OUT_CRC  = 2;
  localparam int OUT_SYNC = 3;

  localparam bit [OC_N-1:0] SET_ANY = '1;

  // ==========================================================================
  // Predictions
  // ==========================================================================
  bit [OC_N-1:0] hit_set[];         // possible outcomes, per hit_log index
  int            hit_bucket[];      // epoch-relative bucket B
  int            hit_place[];       // epoch the hit is placed in
  bit            hit_predicted[];   // taken part in a forwarded frame

  // Link counters 0..8: low and high bound per link
  longint        link_lo[16][9];
  longint        link_hi[16][9];
  bit            link_known[16];
  // Sort counters 9..15 (index - 9): low and high bound per link
  longint        sort_lo[16][7];
  longint        sort_hi[16][7];
  // Trailer causes: low and high bound
  longint        cause_lo[CAUSE_N];
  longint        cause_hi[CAUSE_N];
  longint        fwd_lo;
  longint        fwd_hi;
  longint        out_per_link[16];
  longint        out_per_link_rst[16];   // since the last sort-domain reset
  longint        hits_total;
  int            worst_latency;
  int            latency_count;
  int            latency_over;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic longint edge_of(input longint t);
    return link_edge_at(t);
  endfunction

  function automatic int unwrap(input bit [10:0] ts, input longint r);
    bit [10:0] d;
    d = ts - r[10:0];
    if (d <= 11'd16) return int'(r + d);
    return int'(r + d - 2048);
  endfunction

  // Floor division by 4 of a signed value
  function automatic int bucket_of(input longint t);
    return int'(t >>> 2);
  endfunction

  // Close target in bucket units of epoch e at link edge n
  function automatic int close_target(input int e, input longint n);
    longint r;
    r = n - epoch_start[e] - cfg_lateness;
    return int'(r >>> 2);
  endfunction

  // Run input of a frame whose comma is sampled at edge ce: 0 no, 1 yes, 2 either
  function automatic int run_input(input longint ce);
    bit     active;
    bit     either;
    int     li;
    longint lr_edge;
    active = 1'b0;
    either = 1'b0;
    li     = 0;
    foreach (cmd_log[i]) begin
      if (cmd_log[i].at_edge >= ce) break;
      while (li < link_reset_on.size() && edge_of(link_reset_on[li]) <= cmd_log[i].at_edge) begin
        active = 1'b0;
        either = 1'b0;
        li++;
      end
      if ((cmd_log[i].code == 1 && !active) || (cmd_log[i].code == 3 && active)) begin
        active = ~active;
        either = (cmd_log[i].at_edge == ce - 1);
      end
    end
    while (li < link_reset_on.size() && edge_of(link_reset_on[li]) <= ce) begin
      active = 1'b0;
      either = 1'b0;
      li++;
    end
    if (either) return 2;
    return active ? 1 : 0;
  endfunction

  // Expected epoch of a frame with comma at ce: e_before, e_after, and whether
  // the frame sits on a TS_RESET boundary (comma at k + 1)
  function automatic void frame_epoch(input longint ce, output int e_before, output int e_after);
    e_before = 0;
    e_after  = 0;
    for (int e = epoch_start.size() - 1; e >= 0; e--) begin
      if (e == 0 || epoch_start[e] + 2 <= ce) begin
        e_after = e;
        break;
      end
    end
    e_before = e_after;
    for (int e = epoch_start.size() - 1; e > 0; e--) begin
      if (epoch_known[e] && epoch_start[e] + 1 == ce) begin
        e_after = e;
        break;
      end
    end
  endfunction

  // Is edge n near a reset of the given list (ps)
  function automatic bit near_reset(input longint n, input longint on_t[$], input longint off_t[$]);
    foreach (on_t[i]) begin
      if (n >= edge_of(on_t[i]) - RESET_BEFORE && n <= edge_of(off_t[i]) + RESET_AFTER) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit before_reset(input longint n, input longint on_t[$]);
    foreach (on_t[i]) begin
      if (n < edge_of(on_t[i])) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Pointer bounds from the output under backpressure
  // ==========================================================================
  int base_of[int];     // Q - B per true epoch, from the slices

  // 1 + B of the newest slice of epoch e whose trailer was accepted before t
  function automatic int read_low(input int e, input longint t);
    int lo;
    int best;
    lo   = -1000000;
    best = lo;
    foreach (slice_log[i]) begin
      if (slice_log[i].t_trailer >= t) break;
      if (slice_log[i].epoch_true == e && slice_log[i].b + 1 > best) best = slice_log[i].b + 1;
    end
    if (base_of.exists(e)) begin
      foreach (read_seq_obs[i]) begin
        if (read_seq_obs[i].t >= t) break;
        if (read_seq_obs[i].value - base_of[e] > best) best = read_seq_obs[i].value - base_of[e];
      end
    end
    return best;
  endfunction

  function automatic int read_high(input int e, input longint t);
    int best;
    best = close_target(e, edge_of(t)) + 1;
    if (base_of.exists(e)) begin
      for (int i = read_seq_obs.size() - 1; i >= 0; i--) begin
        if (read_seq_obs[i].t <= t) break;
        if (read_seq_obs[i].value - base_of[e] < best) best = read_seq_obs[i].value - base_of[e];
      end
    end
    return best;
  endfunction

  // ==========================================================================
  // Sort-domain classification of one forwarded hit
  // ==========================================================================
  function automatic bit [OC_N-1:0] classify(input int hi, input frame_rec_t fr, input int pe,
                                             output int b);
    hit_rec_t      h;
    bit [16:0]     m;
    longint        r_last;
    int            t_lo;
    int            t_hi;
    int            x;
    bit [OC_N-1:0] s;
    longint        t_first;
    longint        t_late;
    int            p_lo;
    int            p_hi;
    int            ct_late;

    h = hit_log[hi];
    b = 0;
    for (int e = 0; e < 16; e++) begin
      m = cfg_mask[h.link][e];
      if (m[16] && m[15:8] == h.column && m[7:0] == h.row) return (1 << OC_MASKED);
    end
    if (h.column < cfg_col_min[h.link] || h.column > cfg_col_max[h.link] ||
        h.row < cfg_row_min[h.link] || h.row > cfg_row_max[h.link])
      return (1 << OC_RANGE);
    if (!epoch_known[pe]) return (1 << OC_LATE);

    r_last = fr.last_edge - epoch_start[pe];
    t_lo   = unwrap(h.ts, r_last);
    t_hi   = unwrap(h.ts, r_last + DT_TICKS);
    b      = bucket_of(t_lo);
    if (t_lo != t_hi) return (1 << OC_LATE) | (1 << OC_EARLY) | (1 << OC_STORED);
    if (b < 0) return (1 << OC_LATE);

    s = '0;
    if (!cfg_backpressure) begin
      x = 4 * (b + 1) + cfg_lateness;
      if (r_last >= x + 1) return (1 << OC_LATE);
      if (r_last > x - 33) s |= (1 << OC_LATE);
      s |= (1 << OC_STORED);
      if (b >= close_target(pe, fr.last_edge + DT_TICKS) - LAG_BUCKETS + cfg_buckets)
        s |= (1 << OC_EARLY);
      return s;
    end

    // Backpressure: bounds from what left the block
    t_first = link_edge_time(fr.last_edge);
    t_late  = link_edge_time(fr.last_edge + DT_TICKS);
    p_lo    = read_low(pe, t_first);
    p_hi    = read_high(pe, t_late);
    ct_late = close_target(pe, fr.last_edge + DT_TICKS);
    if (b < p_lo) return (1 << OC_LATE);
    if (b <= ct_late) s |= (1 << OC_LATE);
    if (b >= p_hi + cfg_buckets) return s | (1 << OC_EARLY);
    if (b >= p_lo + cfg_buckets - 1) s |= (1 << OC_EARLY);
    s |= (1 << OC_STORED);
    return s;
  endfunction

  // ==========================================================================
  // Prediction
  // ==========================================================================
  function automatic void predict();
    int            state[16];
    int            good_run[16];
    int            bad_run[16];
    byte           expect_cnt[16];
    int            last_comma[16];
    int            lr_seen[16];
    frame_rec_t    fr;
    int            l;
    int            began;
    int            outcome;
    int            ri;
    int            e_before;
    int            e_after;
    bit            unknown;
    bit [OC_N-1:0] s;
    bit [OC_N-1:0] s_after;
    int            b;
    int            b_after;
    int            hi;
    longint        keys[$];
    int            nh;

    nh = hit_log.size();
    hit_set       = new[nh];
    hit_bucket    = new[nh];
    hit_place     = new[nh];
    hit_predicted = new[nh];
    for (int i = 0; i < nh; i++) begin
      hit_set[i]       = (1 << OC_ABSENT);
      hit_bucket[i]    = 0;
      hit_place[i]     = hit_log[i].epoch;
      hit_predicted[i] = 1'b0;
    end
    for (int i = 0; i < 16; i++) begin
      state[i]      = LK_HUNT;
      good_run[i]   = 0;
      bad_run[i]    = 0;
      expect_cnt[i] = 0;
      lr_seen[i]    = 0;
      link_known[i] = !cfg_wild_links[i];
      for (int c = 0; c < 9; c++) begin
        link_lo[i][c] = 0;
        link_hi[i][c] = 0;
      end
      for (int c = 0; c < 7; c++) begin
        sort_lo[i][c] = 0;
        sort_hi[i][c] = 0;
      end
    end
    foreach (base_of[e]) base_of.delete(e);
    foreach (slice_log[i]) begin
      if (slice_log[i].epoch_true >= 0) base_of[slice_log[i].epoch_true] = slice_log[i].q - slice_log[i].b;
    end

    // Frames, link by link in order
    foreach (frame_log[fi]) begin
      fr = frame_log[fi];
      l  = fr.link;

      // Link-domain reset: back to HUNT, counters cleared
      unknown = 1'b0;
      while (lr_seen[l] < link_reset_on.size() && edge_of(link_reset_on[lr_seen[l]]) <= fr.last_edge + 2) begin
        if (edge_of(link_reset_on[lr_seen[l]]) >= fr.comma_edge - 1) unknown = 1'b1;
        state[l]      = LK_HUNT;
        good_run[l]   = 0;
        bad_run[l]    = 0;
        link_known[l] = 1'b0;
        lr_seen[l]++;
      end

      // Lock state and outcome
      began = (state[l] == LK_HUNT) ? LK_VERIFY : state[l];
      case (fr.kind)
        FK_CRC: outcome = OUT_CRC;
        FK_CODE, FK_CODE_LOL: outcome = OUT_CODE;
        default: outcome = (began == LK_VERIFY) ? OUT_SYNC : OUT_GOOD;
      endcase
      if (outcome == OUT_GOOD || outcome == OUT_SYNC) begin
        if (outcome == OUT_GOOD && fr.counter != expect_cnt[l]) begin
          link_lo[l][AHS_STAT_JUMP_I] += 1;
          link_hi[l][AHS_STAT_JUMP_I] += 1;
        end
        expect_cnt[l] = fr.counter + 8'd1;
      end else begin
        expect_cnt[l] = expect_cnt[l] + 8'd1;
      end
      if (outcome == OUT_CRC) begin
        link_lo[l][AHS_STAT_CRCF_I] += 1;
        link_hi[l][AHS_STAT_CRCF_I] += 1;
      end
      state[l] = began;
      if (began == LK_VERIFY) begin
        if (outcome == OUT_SYNC) begin
          good_run[l]++;
          if (good_run[l] >= cfg_lock_frames) begin
            state[l]   = LK_LOCKED;
            bad_run[l] = 0;
          end
        end else begin
          state[l]    = LK_HUNT;
          good_run[l] = 0;
        end
      end else begin
        if (outcome == OUT_GOOD) bad_run[l] = 0;
        else bad_run[l]++;
        if (fr.kind == FK_CODE_LOL || bad_run[l] >= 3) begin
          state[l]    = LK_HUNT;
          good_run[l] = 0;
          bad_run[l]  = 0;
          link_lo[l][AHS_STAT_LOSS_I] += 1;
          link_hi[l][AHS_STAT_LOSS_I] += 1;
        end
      end

      // Run input and link-domain counts
      ri = run_input(fr.comma_edge);
      if (unknown || near_reset(fr.last_edge, sort_reset_on, sort_reset_off)) begin
        // outcome may turn into fifo overflow
        if (ri != 0) begin
          link_hi[l][0] += fr.parsed;
          link_hi[l][4] += fr.parsed;
        end
      end
      if (ri != 0) begin
        if (ri == 1 && !unknown) link_lo[l][0] += fr.parsed;
        link_hi[l][0] += fr.parsed;
        if (outcome != OUT_GOOD) begin
          if (ri == 1 && !unknown) link_lo[l][outcome] += fr.parsed;
          link_hi[l][outcome] += fr.parsed;
        end
      end
      if (unknown) link_known[l] = 1'b0;

      // Forwarded hits
      if (unknown) begin
        for (int j = 0; j < fr.nhits; j++) begin
          hi = frame_hits[fr.first_hit + j];
          hit_predicted[hi] = 1'b1;
          s = classify(hi, fr, fr.epoch, b);
          hit_set[hi] = SET_ANY;
          hit_place[hi] = fr.epoch;
          hit_bucket[hi] = b;
        end
        continue;
      end
      if (outcome != OUT_GOOD || ri == 0) continue;
      frame_epoch(fr.comma_edge, e_before, e_after);
      for (int j = 0; j < fr.nhits; j++) begin
        hi = frame_hits[fr.first_hit + j];
        hit_predicted[hi] = 1'b1;
        // Epoch bit against the expected one, on each side of a boundary
        if (fr.epoch_bit != epoch_bit_of[e_before]) s = (1 << OC_LATE);
        else if (fr.epoch != e_before) s = SET_ANY;
        else s = classify(hi, fr, e_before, b);
        hit_place[hi]  = e_before;
        hit_bucket[hi] = b;
        if (e_after != e_before) begin
          if (fr.epoch_bit != epoch_bit_of[e_after]) s_after = (1 << OC_LATE);
          else if (fr.epoch != e_after) s_after = SET_ANY;
          else begin
            s_after = classify(hi, fr, e_after, b_after);
            if (s_after[OC_STORED]) begin
              hit_place[hi]  = e_after;
              hit_bucket[hi] = b_after;
            end
          end
          s = s | s_after;
        end
        if (ri == 2) s = s | (1 << OC_ABSENT);
        if (unknown || near_reset(fr.last_edge, sort_reset_on, sort_reset_off) ||
            near_reset(fr.last_edge, link_reset_on, link_reset_off))
          s = SET_ANY;
        else if (before_reset(fr.last_edge, sort_reset_on)) s = s | (1 << OC_VANISH);
        if (cfg_wild_links[l]) s = SET_ANY;
        hit_set[hi] = s;
      end
    end

    // Quota and overflow, per epoch, bucket and bank in arrival order
    foreach (frame_hits[k]) begin
      hi = frame_hits[k];
      if (hit_predicted[hi] && hit_set[hi][OC_STORED]) begin
        keys.push_back({8'(hit_place[hi]), 24'(hit_bucket[hi] + 24'h40_0000),
                        4'(hit_log[hi].link % cfg_banks), 28'(k)});
      end
    end
    keys.sort();
    group_quota(keys);
  endfunction

  // Overflow bounds per group, and the groups themselves
  longint ovf_lo;
  longint ovf_hi;
  int     grp_lost_must[longint];   // {epoch, bucket} that must report lost
  int     grp_lost_may[longint];    // {epoch, bucket} that may report lost
  int     grp_bank_lo[longint];     // {epoch, bucket, bank}: stored bounds
  int     grp_bank_hi[longint];

  function automatic longint bucket_key(input int e, input int b);
    return {8'(e), 32'(b)};
  endfunction

  function automatic void group_quota(input longint keys[$]);
    int     i;
    int     j;
    longint gk;
    longint kv;
    int     idx;
    int     cnt_cert[16];
    int     cnt_poss[16];
    int     pass_cert;
    int     pass_poss;
    int     hi;
    int     l;
    bit     window_cert;
    bit     q_cert;
    bit     q_poss;
    longint bk;

    ovf_lo = 0;
    ovf_hi = 0;
    grp_lost_must.delete();
    grp_lost_may.delete();
    grp_bank_lo.delete();
    grp_bank_hi.delete();
    i = 0;
    while (i < keys.size()) begin
      gk = keys[i] >> 28;
      for (int k = 0; k < 16; k++) begin
        cnt_cert[k] = 0;
        cnt_poss[k] = 0;
      end
      pass_cert = 0;
      pass_poss = 0;
      j = i;
      while (j < keys.size() && (keys[j] >> 28) == gk) begin
        kv = keys[j];
        idx = int'(kv[27:0]);
        hi  = frame_hits[idx];
        l  = hit_log[hi].link;
        window_cert = (hit_set[hi] == (1 << OC_STORED));
        q_cert = window_cert && (cnt_cert[l] >= cfg_quota);
        q_poss = (cnt_poss[l] >= cfg_quota);
        if (q_cert) hit_set[hi] = (1 << OC_QUOTA);
        else if (q_poss) hit_set[hi] |= (1 << OC_QUOTA);
        if (window_cert && !q_poss) cnt_cert[l]++;
        if (!q_cert) cnt_poss[l]++;
        if (hit_set[hi] == (1 << OC_STORED)) pass_cert++;
        if (hit_set[hi][OC_STORED]) pass_poss++;
        j++;
      end
      bk = bucket_key(int'(gk >> 28), int'((gk >> 4) & 64'hFF_FFFF) - 32'h40_0000);
      if (pass_poss > cfg_slots) begin
        for (int k = i; k < j; k++) begin
          kv = keys[k];
          idx = int'(kv[27:0]);
        hi  = frame_hits[idx];
          if (hit_set[hi][OC_STORED]) hit_set[hi] |= (1 << OC_OVERFLOW);
        end
        ovf_lo += (pass_cert > cfg_slots) ? pass_cert - cfg_slots : 0;
        ovf_hi += pass_poss - cfg_slots;
        grp_bank_lo[{bk[39:0], 4'(gk)}] = (pass_cert > cfg_slots) ? cfg_slots : pass_cert;
        grp_bank_hi[{bk[39:0], 4'(gk)}] = cfg_slots;
        grp_lost_may[bk] = 1;
        if (pass_cert > cfg_slots) grp_lost_must[bk] = 1;
      end
      for (int k = i; k < j; k++) begin
        kv = keys[k];
        idx = int'(kv[27:0]);
        hi  = frame_hits[idx];
        if (hit_set[hi] == (1 << OC_QUOTA)) grp_lost_must[bk] = 1;
        if (hit_set[hi][OC_QUOTA]) grp_lost_may[bk] = 1;
      end
      i = j;
    end
  endfunction

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  function automatic longint hit_key(input int e, input int b, input int word);
    return {5'(e), 24'(b), 3'b000, 32'(word)};
  endfunction

  function automatic int word_of_hit(input int hi, input int b);
    hit_rec_t h;
    int       t;
    h = hit_log[hi];
    t = unwrap_fine(hi);
    return {4'(h.link), h.column, h.row, h.tot, 2'(t), 5'b0};
  endfunction

  // Fine time T[1:0] of a hit equals its sent timestamp's low bits
  function automatic int unwrap_fine(input int hi);
    return int'(hit_log[hi].ts[1:0]);
  endfunction

  // Compares the prediction with the output; returns the number of failures
  function automatic int score(input bit quiet = 0);
    int     pred_poss[longint];
    int     pred_cert[longint];
    int     out_cnt[longint];
    int     bank_cnt[longint];
    longint k;
    int     w;
    int     fails;
    int     shown;
    longint c_lo[OC_N];
    longint c_hi[OC_N];
    longint seen_slice[longint];
    longint bk;
    slice_rec_t sl;
    int     l;
    longint out_total;
    longint drops_total;
    bit     any_wild;

    fails = 0;
    shown = 0;
    any_wild = (cfg_wild_links != 0);
    for (int c = 0; c < OC_N; c++) begin
      c_lo[c] = 0;
      c_hi[c] = 0;
    end
    fwd_lo = 0;
    fwd_hi = 0;
    hits_total = 0;
    for (int i = 0; i < 16; i++) out_per_link[i] = 0;
    for (int i = 0; i < 16; i++) out_per_link_rst[i] = 0;

    // Predicted multisets and cause bounds
    foreach (hit_set[hi]) begin
      if (hit_log[hi].frame < 0) continue;
      if (cfg_wild_links[hit_log[hi].link]) continue;
      hits_total++;
      k = hit_key(hit_place[hi], hit_bucket[hi], word_of_hit(hi, hit_bucket[hi]));
      if (hit_set[hi][OC_STORED]) begin
        pred_poss[k] = pred_poss.exists(k) ? pred_poss[k] + 1 : 1;
        if (hit_set[hi] == (1 << OC_STORED)) pred_cert[k] = pred_cert.exists(k) ? pred_cert[k] + 1 : 1;
      end
      for (int c = 0; c < OC_N; c++) begin
        if (hit_set[hi][c]) c_hi[c]++;
        if (hit_set[hi] == (1 << c)) c_lo[c]++;
      end
      if ((hit_set[hi] & ((1 << OC_ABSENT) | (1 << OC_VANISH))) == 0) fwd_lo++;
      if ((hit_set[hi] & ~((1 << OC_ABSENT) | (1 << OC_VANISH))) != 0) fwd_hi++;
      l = hit_log[hi].link;
      for (int c = 0; c < 7; c++) begin
        if (c < 6) begin
          if (hit_set[hi][c + 1]) sort_hi[l][c]++;
          if (hit_set[hi] == (1 << (c + 1))) sort_lo[l][c]++;
        end else begin
          if (hit_set[hi][OC_STORED]) sort_hi[l][c]++;
          if (hit_set[hi] == (1 << OC_STORED)) sort_lo[l][c]++;
        end
      end
    end

    // Output multiset
    out_total = 0;
    foreach (slice_log[si]) begin
      sl = slice_log[si];
      if (sl.epoch_true < 0) begin
        fails++;
        check(1'b0, $sformatf("slice Q %0d has header epoch %0d that no TS_RESET made", sl.q, sl.epoch_hdr));
        continue;
      end
      if (seen_slice.exists(bucket_key(sl.epoch_true, sl.b))) begin
        fails++;
        check(1'b0, $sformatf("bucket %0d of epoch %0d sent twice", sl.b, sl.epoch_hdr));
      end
      seen_slice[bucket_key(sl.epoch_true, sl.b)] = si;
      check(sl.words == sl.count, $sformatf("slice B %0d header count %0d, %0d words", sl.b, sl.count, sl.words));
      for (int i = 0; i < sl.words; i++) begin
        w = out_words[sl.first_word + i];
        l = w[31:28];
        out_per_link[l]++;
        if (sort_reset_off.size() == 0 || sl.t_header > sort_reset_off[sort_reset_off.size() - 1])
          out_per_link_rst[l]++;
        out_total++;
        if (cfg_wild_links[l]) continue;
        k = hit_key(sl.epoch_true, sl.b, w);
        out_cnt[k] = out_cnt.exists(k) ? out_cnt[k] + 1 : 1;
        bk = {bucket_key(sl.epoch_true, sl.b) << 4} | longint'(l % cfg_banks);
        bank_cnt[bk] = bank_cnt.exists(bk) ? bank_cnt[bk] + 1 : 1;
      end
      // Lost flag
      if (grp_lost_must.exists(bucket_key(sl.epoch_true, sl.b)) && !sl.lost) begin
        fails++;
        check(1'b0, $sformatf("slice B %0d lost hits to quota or overflow but its trailer flag is clear", sl.b));
      end
      if (!grp_lost_may.exists(bucket_key(sl.epoch_true, sl.b)) && sl.lost && !any_wild) begin
        fails++;
        check(1'b0, $sformatf("slice B %0d trailer lost flag set with no quota or overflow possible", sl.b));
      end
    end

    // Every output hit predicted, never more often than allowed
    foreach (out_cnt[key]) begin
      if (!pred_poss.exists(key) || out_cnt[key] > pred_poss[key]) begin
        fails++;
        if (shown < 10) begin
          shown++;
          $display("  unexpected output hit: epoch %0d B %0d word 0x%08x seen %0d allowed %0d", key[63:59],
                   int'(32'(key[58:35]) << 8 >>> 8), key[31:0], out_cnt[key], pred_poss.exists(key) ? pred_poss[key] : 0);
        end
      end
    end
    foreach (pred_cert[key]) begin
      if (!out_cnt.exists(key) || out_cnt[key] < pred_cert[key]) begin
        fails++;
        if (shown < 20) begin
          shown++;
          $display("  missing output hit: epoch %0d B %0d word 0x%08x seen %0d expected %0d", key[63:59],
                   int'(32'(key[58:35]) << 8 >>> 8), key[31:0], out_cnt.exists(key) ? out_cnt[key] : 0,
                   pred_cert[key]);
        end
      end
    end
    check(fails == 0, $sformatf("%0d output hits differ from the model", fails));
    if (fails > 0) explain_misses(out_cnt, pred_poss);

    // Banks that reached SLOTS
    foreach (grp_bank_lo[key]) begin
      w = bank_cnt.exists(key) ? bank_cnt[key] : 0;
      check(w >= grp_bank_lo[key] && w <= grp_bank_hi[key],
            $sformatf("bank %0d of bucket %0d stored %0d hits, expected %0d to %0d", key[3:0],
                      int'(key[35:4]), w, grp_bank_lo[key], grp_bank_hi[key]));
    end

    // Drops by cause
    c_lo[OC_OVERFLOW] = ovf_lo;
    c_hi[OC_OVERFLOW] = ovf_hi;
    for (int c = 0; c < CAUSE_N; c++) begin
      cause_lo[c] = c_lo[c + 1];
      cause_hi[c] = c_hi[c + 1];
    end
    drops_total = 0;
    for (int c = 0; c < CAUSE_N; c++) begin
      drops_total += trailer_sum[c];
      if (!quiet) $display("  %s drops: trailers %0d, model %0d to %0d", cause_name(c), trailer_sum[c],
                           cause_lo[c], cause_hi[c]);
      check(trailer_sum[c] >= cause_lo[c] && (any_wild || trailer_sum[c] <= cause_hi[c]),
            $sformatf("%s drops in trailers %0d, model allows %0d to %0d", cause_name(c), trailer_sum[c],
                      cause_lo[c], cause_hi[c]));
    end

    // Conservation
    if (!any_wild) begin
      if (!quiet) $display("  forwarded hits %0d to %0d, output %0d + drops %0d = %0d", fwd_lo, fwd_hi,
                           out_total, drops_total, out_total + drops_total);
      check(out_total + drops_total >= fwd_lo && out_total + drops_total <= fwd_hi,
            $sformatf("output %0d + drops %0d outside forwarded %0d to %0d", out_total, drops_total, fwd_lo,
                      fwd_hi));
    end
    return fails;
  endfunction

  // Prints the sent hits behind the first unexpected output words
  function automatic void explain_misses(input int out_cnt[longint], input int pred_poss[longint]);
    int     shown;
    longint k;
    int     w;
    frame_rec_t fr;
    shown = 0;
    foreach (out_cnt[key]) begin
      if (pred_poss.exists(key) && out_cnt[key] <= pred_poss[key]) continue;
      w = int'(key[31:0]);
      foreach (hit_log[hi]) begin
        if (hit_log[hi].link == w[31:28] && hit_log[hi].column == w[27:20] && hit_log[hi].row == w[19:12] &&
            hit_log[hi].tot == w[11:7] && shown < 5) begin
          shown++;
          if (hit_log[hi].frame >= 0) fr = frame_log[hit_log[hi].frame];
          else fr = '0;
          $display("    sent: link %0d epoch %0d T %0d frame %0d (kind %0d comma %0d last %0d R_last %0d) set 0x%03x B %0d placed in %0d",
                   hit_log[hi].link, hit_log[hi].epoch, hit_log[hi].t_true, hit_log[hi].frame, fr.kind,
                   fr.comma_edge, fr.last_edge, fr.last_edge - epoch_start[hit_log[hi].epoch], hit_set[hi],
                   hit_bucket[hi], hit_place[hi]);
        end
      end
    end
  endfunction

  function automatic string cause_name(input int c);
    case (c)
      0: return "masked";
      1: return "range";
      2: return "late";
      3: return "early";
      4: return "quota";
      default: return "overflow";
    endcase
  endfunction

  // ==========================================================================
  // Latency of each slice against its close time
  // ==========================================================================
  // Sort clocks from the link edge at which R reaches 4 (B + 1) + L to the
  // last data beat; slices without hits and slices closed by a flush are
  // skipped.
  function automatic void latency(input longint from_t, input longint to_t);
    longint t_close;
    longint d;
    slice_rec_t sl;
    worst_latency = -1000000;
    latency_count = 0;
    latency_over  = 0;
    foreach (slice_log[i]) begin
      sl = slice_log[i];
      if (sl.count == 0 || sl.epoch_true < 0) continue;
      if (!epoch_known[sl.epoch_true]) continue;
      t_close = link_edge_time(epoch_start[sl.epoch_true] + 4 * (sl.b + 1) + cfg_lateness);
      if (t_close < from_t || t_close > to_t) continue;
      if (sl.t_last_data < t_close) continue;
      d = (sl.t_last_data - t_close + SORT_PERIOD - 1) / SORT_PERIOD;
      latency_count++;
      if (d > worst_latency) worst_latency = int'(d);
      if (d > 96) latency_over++;
    end
  endfunction

endpackage
