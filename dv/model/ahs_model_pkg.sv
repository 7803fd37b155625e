// ============================================================================
// ahs_model_pkg.sv : reference model and scoreboard of the sorter
// ============================================================================
package ahs_model_pkg;
  import ahs_tb_pkg::*;

  // ==========================================================================
  // Allowances
  // ==========================================================================
  // Latest window check of a hit in link ticks, the specification's: after
  // the last byte of its frame, or, behind a waiting barrier, after
  // run_cmd_ready returns. The classification of a hit may use any pointer
  // value seen up to then.
  localparam int DT_TICKS     = 150;
  // Link ticks from the start of a sort clock stop to the sort domain seeing
  // the jump of F it causes
  localparam int JUMP_SEEN    = 8;
  // Buckets by which the read pointer may trail the close target with no
  // backpressure
  localparam int LAG_BUCKETS  = 8;

  // Outcome bounds near a reset, in link clock edges from the pin change
  localparam int LINK_RESET_KEPT      = 64;    // last byte at -64 or earlier is never lost
  localparam int LINK_RESET_QUIET     = 256;   // clocks with run_cmd_ready high before it
  localparam int SORT_RESET_KEPT      = 2;     // last byte at +2 or earlier: kept or lost with the ring
  localparam int SORT_RESET_EITHER    = 3;     // last byte at +3: also fifo overflow
  localparam int RESYNC_OVERFLOW      = 8;     // comma at +8 or earlier after the rise: fifo overflow
  localparam int RESYNC_NORMAL        = 15;    // comma at +15 or later: normal
  localparam int RESYNC_NORMAL_JOINT  = 23;    // after resets seen together, from the later rise
  localparam int JOINT_SORT_EDGES     = 64;    // pulses this close are seen together

  // Crossing FIFO behind a waiting barrier, in entries and link edges, the
  // specification's. Frames up to RELEASE_DRAIN after run_cmd_ready returns
  // can still meet the backlog of the barrier.
  localparam int FIFO_COMMITTED       = 48;
  localparam int RELEASE_DRAIN        = 512;

  // Frame against a chain stopped at a marker
  localparam int ST_NONE              = 0;
  localparam int ST_EITHER            = 1;

  // Frame against the first sort-domain reset it meets
  localparam int SR_NONE              = 0;
  localparam int SR_KEPT              = 1;
  localparam int SR_KEPT_OR_OVERFLOW  = 2;
  localparam int SR_OVERFLOW          = 3;
  localparam int SR_NORMAL_OR_OVERFLOW = 4;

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
  int            hit_bucket_alt[];  // second bucket the unwrap allows, or B
  bit            hit_predicted[];   // taken part in a forwarded frame
  int            hit_sort_reset[];  // sort-domain reset that decides the hit, or -1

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

  // Reference time is kept unwrapped here, so it can pass 2^32
  function automatic longint unwrap(input bit [10:0] ts, input longint r);
    bit [10:0] d;
    d = ts - r[10:0];
    if (d <= 11'd16) return r + d;
    return r + d - 2048;
  endfunction

  // Floor division by 4 of a signed value
  function automatic int bucket_of(input longint t);
    return int'(t >>> 2);
  endfunction

  // Bucket number B as the header carries it
  localparam int B_MASK = 32'h3FFF_FFFF;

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
      if (e == 0 || epoch_begin[e] + 2 <= ce) begin
        e_after = e;
        break;
      end
    end
    e_before = e_after;
    for (int e = epoch_start.size() - 1; e > 0; e--) begin
      if (epoch_known[e] && epoch_begin[e] + 1 == ce) begin
        e_after = e;
        break;
      end
    end
  endfunction

  // A disabled link is held in HUNT and counts nothing
  function automatic bit link_enabled(input int l, input longint n);
    bit on;
    on = 1'b1;
    foreach (enable_at[i]) begin
      if (enable_at[i] > link_edge_time(n)) break;
      on = enable_mask[i][l];
    end
    return on;
  endfunction

  // ==========================================================================
  // Resets
  // ==========================================================================
  // First link-domain reset that falls during or after a frame, or -1
  function automatic int link_reset_of(input frame_rec_t fr);
    foreach (link_reset_on[i]) begin
      if (edge_of(link_reset_on[i]) >= fr.comma_edge - 1) return i;
    end
    return -1;
  endfunction

  // The path from the receivers to the routers is bounded only when the
  // output took every beat since the run started and run_cmd_ready stayed
  // high shortly before the reset.
  function automatic bit link_reset_calm(input int i, output longint run_edge);
    longint fall;
    fall     = edge_of(link_reset_on[i]);
    run_edge = 0;
    foreach (cmd_log[c]) begin
      if (cmd_log[c].at_edge > fall) break;
      if (cmd_log[c].code == 1) run_edge = cmd_log[c].at_edge;
    end
    foreach (axis_low_at[a]) begin
      if (axis_low_at[a] > link_reset_on[i]) break;
      if (axis_low_at[a] >= link_edge_time(run_edge)) return 1'b0;
    end
    foreach (ready_low_from[b]) begin
      if (ready_low_from[b] > fall) break;
      if (b >= ready_low_to.size() || ready_low_to[b] > fall - LINK_RESET_QUIET) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Outcomes of a committed frame before a link-domain reset
  function automatic bit [OC_N-1:0] link_reset_outcomes(input frame_rec_t fr, input int i,
                                                        input bit [OC_N-1:0] s);
    longint fall;
    longint run_edge;
    fall = edge_of(link_reset_on[i]);
    if (fr.last_edge > fall - LINK_RESET_KEPT + 1) return s | (1 << OC_VANISH);
    if (!link_reset_calm(i, run_edge) && fr.comma_edge > run_edge) return s | (1 << OC_VANISH);
    return s;
  endfunction

  // Reset pulses of either pin seen together form one group. Each sort-domain
  // reset keeps the earlier and the later rise of its group, and whether it
  // is the first sort-domain reset there.
  longint sort_first_rise[];
  longint sort_last_rise[];
  bit     sort_joint[];
  bit     sort_lead[];

  // Time of the n-th rising edge of sort_clk after t, for the free-running clock
  function automatic longint sort_edge_after(input longint t, input int n);
    if (t < SORT_HALF) return SORT_HALF + (n - 1) * SORT_PERIOD;
    return SORT_HALF + ((t - SORT_HALF) / SORT_PERIOD + n) * SORT_PERIOD;
  endfunction

  function automatic void sort_rise_edges();
    longint on_t[$];
    longint off_t[$];
    int     order[$];
    int     group[];
    int     count[int];
    longint first_rise[int];
    longint last_rise[int];
    bit     led[int];
    int     g;
    longint latest;
    longint rise;
    int     n_sort;

    n_sort = sort_reset_on.size();
    foreach (sort_reset_on[i]) begin
      on_t.push_back(sort_reset_on[i]);
      off_t.push_back((i < sort_reset_off.size()) ? sort_reset_off[i] : 64'h3FFF_FFFF_FFFF_FFFF);
    end
    foreach (link_reset_on[j]) begin
      on_t.push_back(link_reset_on[j]);
      off_t.push_back((j < link_reset_off.size()) ? link_reset_off[j] : 64'h3FFF_FFFF_FFFF_FFFF);
    end
    foreach (on_t[i]) order.push_back(i);
    order.sort() with (on_t[item]);

    // Groups in order of the falls. A pulse joins the group when it falls
    // before the 64th sort clock edge after the latest rise there.
    group  = new[on_t.size()];
    g      = -1;
    latest = 0;
    foreach (order[n]) begin
      if (g < 0 || on_t[order[n]] >= sort_edge_after(latest, JOINT_SORT_EDGES)) begin
        g++;
        latest = 0;
      end
      group[order[n]] = g;
      rise            = edge_of(off_t[order[n]]);
      if (off_t[order[n]] > latest) latest = off_t[order[n]];
      count[g] = count.exists(g) ? count[g] + 1 : 1;
      if (!first_rise.exists(g) || rise < first_rise[g]) first_rise[g] = rise;
      if (!last_rise.exists(g) || rise > last_rise[g]) last_rise[g] = rise;
    end

    sort_first_rise = new[n_sort];
    sort_last_rise  = new[n_sort];
    sort_joint      = new[n_sort];
    sort_lead       = new[n_sort];
    for (int i = 0; i < n_sort; i++) begin
      g = group[i];
      sort_first_rise[i] = first_rise[g];
      sort_last_rise[i]  = last_rise[g];
      sort_joint[i]      = count[g] > 1;
      sort_lead[i]       = !led.exists(g);
      led[g]             = 1'b1;
    end
  endfunction

  // Fate of a frame at the sort-domain resets it meets. The overflow bound
  // of the first reset of a group counts from the earlier rise and that of
  // a later one from its own rise. A frame past the overflow bound may have
  // been handled normally after an early release, and then meets the rows
  // of each later fall as well.
  function automatic int sort_reset_fate(input frame_rec_t fr, output int idx);
    longint fall;
    longint rise;
    longint normal;
    bit     either;
    idx    = -1;
    either = 1'b0;
    foreach (sort_reset_on[i]) begin
      normal = sort_last_rise[i] + (sort_joint[i] ? RESYNC_NORMAL_JOINT : RESYNC_NORMAL);
      if (fr.comma_edge >= normal) continue;
      fall = edge_of(sort_reset_on[i]);
      rise = (i < sort_reset_off.size()) ? edge_of(sort_reset_off[i]) : 64'h3FFF_FFFF_FFFF_FFFF;
      if (sort_lead[i]) rise = sort_first_rise[i];
      idx = i;
      if (fr.last_edge <= fall + SORT_RESET_KEPT) return either ? SR_KEPT_OR_OVERFLOW : SR_KEPT;
      if (fr.last_edge <= fall + SORT_RESET_EITHER) return SR_KEPT_OR_OVERFLOW;
      if (fr.comma_edge <= rise + RESYNC_OVERFLOW) return SR_OVERFLOW;
      either = 1'b1;
    end
    return either ? SR_NORMAL_OR_OVERFLOW : SR_NONE;
  endfunction

  // Link edge at which run_cmd_ready returned after the command accepted at
  // edge k, a far edge if it never did, or -1 for a command that set no
  // barrier
  function automatic longint barrier_end(input longint k);
    int lo;
    int hi;
    int mid;
    lo = 0;
    hi = cmd_busy_from.size();
    while (lo < hi) begin
      mid = (lo + hi) / 2;
      if (cmd_busy_from[mid] <= k + 3) lo = mid + 1;
      else hi = mid;
    end
    if (lo == 0 || cmd_busy_from[lo - 1] < k) return -1;
    return (lo - 1 < cmd_busy_to.size()) ? cmd_busy_to[lo - 1] : 64'h3FFF_FFFF_FFFF_FFFF;
  endfunction

  // Last command accepted at least one edge before edge ce, or -1
  function automatic int command_before(input longint ce);
    int lo;
    int hi;
    int mid;
    lo = 0;
    hi = cmd_log.size();
    while (lo < hi) begin
      mid = (lo + hi) / 2;
      if (cmd_log[mid].at_edge + 1 <= ce) lo = mid + 1;
      else hi = mid;
    end
    return lo - 1;
  endfunction

  // Latest link edge of the window check of a frame's hits. A frame whose
  // comma follows a command can wait behind its barrier and the backlog
  // that the barrier left.
  function automatic longint check_edge(input frame_rec_t fr);
    longint last;
    longint done;
    last = fr.last_edge + DT_TICKS;
    // Barriers end in command order, so the newest one that ended decides
    for (int i = command_before(fr.comma_edge); i >= 0; i--) begin
      done = barrier_end(cmd_log[i].at_edge);
      if (done < 0 || done >= 64'h3FFF_FFFF_FFFF_FFFF - RELEASE_DRAIN) continue;
      if (fr.comma_edge <= done + RELEASE_DRAIN && done + RELEASE_DRAIN > last) last = done + RELEASE_DRAIN;
      break;
    end
    return last;
  endfunction

  // While a barrier waits, the chain of every link stays stopped at its
  // marker and the FIFO fills with the frames after it. A frame always fits
  // while at most 48 entries, the marker included, are committed ahead of
  // it, and beyond that it can end as fifo overflow. fill counts the entries
  // that may be committed behind the marker of command stop_cmd.
  function automatic int stall_fate(input frame_rec_t fr, inout int stop_cmd, inout int fill);
    int     c;
    longint k;
    longint release_edge;
    bit     fits;

    c = command_before(fr.comma_edge);
    if (c < 0) return ST_NONE;
    k  = cmd_log[c].at_edge;
    release_edge = barrier_end(k);
    if (release_edge < 0) return ST_NONE;
    if (fr.comma_edge > release_edge + RELEASE_DRAIN) return ST_NONE;
    if (stop_cmd != c) begin
      stop_cmd = c;
      fill     = 0;
    end

    fits = (fill + 1 <= FIFO_COMMITTED);
    if (fits && fr.comma_edge > release_edge) return ST_NONE;
    fill += fr.nhits;
    return fits ? ST_NONE : ST_EITHER;
  endfunction

  // First accepted trailer of each bucket
  longint first_trailer[longint];

  function automatic void first_trailers();
    longint key;
    first_trailer.delete();
    foreach (slice_log[i]) begin
      key = {8'(slice_log[i].epoch_true), 32'(slice_log[i].b & B_MASK)};
      if (!first_trailer.exists(key)) first_trailer[key] = slice_log[i].t_trailer;
    end
  endfunction

  function automatic bit sent_before(input int e, input int b, input longint t);
    longint key;
    key = {8'(e), 32'(b & B_MASK)};
    return first_trailer.exists(key) && first_trailer[key] < t;
  endfunction

  // Trailers are logged in order, so the first one after t is found by halves
  function automatic bit trailer_between(input longint t_from, input longint t_to);
    int lo;
    int hi;
    int mid;
    lo = 0;
    hi = slice_log.size();
    while (lo < hi) begin
      mid = (lo + hi) / 2;
      if (slice_log[mid].t_trailer <= t_from) lo = mid + 1;
      else hi = mid;
    end
    return lo < slice_log.size() && slice_log[lo].t_trailer < t_to;
  endfunction

  // A stored hit survives a sort-domain reset only in a slice already sent,
  // and a drop only if a trailer sent before the reset can have carried it.
  function automatic bit [OC_N-1:0] sort_reset_outcomes(input int hi, input bit [OC_N-1:0] s);
    longint        fall;
    longint        dropped;
    bit [OC_N-1:0] kept;
    bit [OC_N-1:0] drops;
    bit            sent;
    fall    = sort_reset_on[hit_sort_reset[hi]];
    dropped = link_edge_time(frame_log[hit_log[hi].frame].last_edge);
    kept    = s & ((1 << OC_ABSENT) | (1 << OC_VANISH));
    drops   = s & ~((1 << OC_STORED) | (1 << OC_ABSENT) | (1 << OC_VANISH));
    if (s[OC_STORED]) begin
      sent = sent_before(hit_place[hi], hit_bucket[hi], fall) ||
             sent_before(hit_place[hi], hit_bucket_alt[hi], fall);
      kept |= sent ? (1 << OC_STORED) : (1 << OC_VANISH);
    end
    if (drops != 0) begin
      kept |= (1 << OC_VANISH);
      if (trailer_between(dropped, fall)) kept |= drops;
    end
    return kept;
  endfunction

  // A hit held at a stalled router input meets its router late, so it can be
  // dropped as late instead of stored. A link-domain reset during the stall
  // can also find it still in the crossing FIFO or make its frame overflow.
  function automatic bit [OC_N-1:0] held_outcomes(input frame_rec_t fr, input bit [OC_N-1:0] s);
    bit [OC_N-1:0] held;
    held = s;
    foreach (hold_on[i]) begin
      if (!hold_banks[i][fr.link % cfg_banks]) continue;
      if (fr.last_edge < edge_of(hold_on[i]) - DT_TICKS) continue;
      if (i < hold_off.size() && fr.last_edge > edge_of(hold_off[i])) continue;
      if (s[OC_STORED]) held |= (1 << OC_LATE);
      foreach (link_reset_on[r]) begin
        if (link_reset_on[r] >= hold_on[i] && (i >= hold_off.size() || link_reset_on[r] <= hold_off[i]) &&
            fr.last_edge <= edge_of(link_reset_on[r]))
          held |= (1 << OC_VANISH) | (1 << OC_ABSENT);
      end
    end
    return held;
  endfunction

  // From a jump of the time base seen by the sort domain until the next
  // RUN_START, every hit is late. A hit of a frame that ended shortly before
  // the jump can meet it.
  function automatic bit [OC_N-1:0] jump_outcomes(input frame_rec_t fr, input bit [OC_N-1:0] s);
    longint jump;
    longint restart;
    foreach (time_jump_at[i]) begin
      jump  = edge_of(time_jump_at[i]);
      restart = -1;
      foreach (cmd_log[c]) begin
        if (cmd_log[c].code == 1 && cmd_log[c].at_edge > jump) begin
          restart = cmd_log[c].at_edge;
          break;
        end
      end
      if (fr.last_edge < jump - DT_TICKS || (restart >= 0 && fr.comma_edge > restart)) continue;
      if (fr.last_edge <= jump + JUMP_SEEN) return s | (1 << OC_LATE);
      return (1 << OC_LATE);
    end
    return s;
  endfunction

  // ==========================================================================
  // Pointer bounds from the output under backpressure
  // ==========================================================================
  int base_of[int];     // Q - B per true epoch, from the slices

  // A sort-domain reset restarts the sequence numbers, so a READ_SEQ value
  // bounds only times on the same side of every such reset
  function automatic bit same_sort_span(input longint t1, input longint t2);
    foreach (sort_reset_on[i]) begin
      if ((sort_reset_on[i] > t1) != (sort_reset_on[i] > t2)) return 1'b0;
    end
    return 1'b1;
  endfunction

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
        if (!same_sort_span(read_seq_obs[i].t, t)) continue;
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
        if (!same_sort_span(read_seq_obs[i].t, t)) continue;
        if (read_seq_obs[i].value - base_of[e] < best) best = read_seq_obs[i].value - base_of[e];
      end
    end
    return best;
  endfunction

  // ==========================================================================
  // Sort-domain classification of one forwarded hit
  // ==========================================================================
  // Window outcomes of a hit extended to t and checked at an epoch-relative R
  // from r_from to r_to. The late bound of section 8.1 counts from the last
  // byte at r_last, and a hit checked after r_last + 32 can also meet the
  // close of its bucket.
  function automatic bit [OC_N-1:0] window(input int pe, input longint t, input longint r_last,
                                           input longint r_from, input longint r_to, input bit delayed);
    longint        x;
    bit [OC_N-1:0] s;
    int            b;
    longint        t_first;
    longint        t_late;
    int            p_lo;
    int            p_hi;
    int            ct_late;

    b = bucket_of(t);
    if (b < 0) return (1 << OC_LATE);

    s = '0;
    if (!cfg_backpressure) begin
      x = 4 * longint'(b + 1) + cfg_lateness;
      if (r_from >= x + 1) return (1 << OC_LATE);
      if (r_last > x - 33 || (delayed && r_to >= x)) s |= (1 << OC_LATE);
      s |= (1 << OC_STORED);
      if (b >= close_target(pe, epoch_start[pe] + r_to) - LAG_BUCKETS + cfg_buckets)
        s |= (1 << OC_EARLY);
      return s;
    end

    // Backpressure: bounds from what left the block
    t_first = link_edge_time(epoch_start[pe] + r_from);
    t_late  = link_edge_time(epoch_start[pe] + r_to);
    p_lo    = read_low(pe, t_first);
    p_hi    = read_high(pe, t_late);
    ct_late = close_target(pe, epoch_start[pe] + r_to);
    if (b < p_lo) return (1 << OC_LATE);
    if (b <= ct_late) s |= (1 << OC_LATE);
    if (b >= p_hi + cfg_buckets) return s | (1 << OC_EARLY);
    if (b >= p_lo + cfg_buckets - 1) s |= (1 << OC_EARLY);
    s |= (1 << OC_STORED);
    return s;
  endfunction

  // Outcomes of one hit placed in epoch pe, with its bucket b. When R can
  // pass the unwrap edge of the timestamp between the last byte and the
  // check, as for a hit recorded two epochs back, the extended time is one
  // of two values 2048 ticks apart, and b_alt is the other bucket that can
  // be stored.
  function automatic bit [OC_N-1:0] classify(input int hi, input frame_rec_t fr, input int pe,
                                             output int b, output int b_alt);
    hit_rec_t      h;
    bit [16:0]     m;
    longint        r_last;
    longint        r_check;
    longint        r_edge;
    longint        t_lo;
    longint        t_hi;
    bit [OC_N-1:0] s_lo;
    bit [OC_N-1:0] s_hi;

    h     = hit_log[hi];
    b     = 0;
    b_alt = 0;
    for (int e = 0; e < 16; e++) begin
      m = cfg_mask[h.link][e];
      if (m[16] && m[15:8] == h.column && m[7:0] == h.row) return (1 << OC_MASKED);
    end
    if (h.column < cfg_col_min[h.link] || h.column > cfg_col_max[h.link] ||
        h.row < cfg_row_min[h.link] || h.row > cfg_row_max[h.link])
      return (1 << OC_RANGE);
    if (!epoch_known[pe]) return (1 << OC_LATE);

    r_last = fr.last_edge - epoch_start[pe];
    r_check = check_edge(fr) - epoch_start[pe];
    t_lo   = unwrap(h.ts, r_last);
    t_hi   = unwrap(h.ts, r_check);
    b      = bucket_of(t_lo);
    b_alt  = b;
    if (t_lo == t_hi) return window(pe, t_lo, r_last, r_last, r_check, 1'b0);

    // Unwrap edge: from R = t_hi - 16 on, the hit extends to t_hi
    r_edge = t_hi - 16;
    s_lo   = window(pe, t_lo, r_last, r_last, r_edge - 1, 1'b1);
    s_hi   = window(pe, t_hi, r_last, r_edge, r_check, 1'b1);
    if (!s_lo[OC_STORED]) b = bucket_of(t_hi);
    if (s_hi[OC_STORED]) b_alt = bucket_of(t_hi);
    else b_alt = b;
    return s_lo | s_hi;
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
    int            b_alt;
    int            b_alt_after;
    int            hi;
    longint        keys[$];
    int            nh;
    int            fate;
    int            sr;
    int            lr;
    bit            cleared[16];
    int            stop_cmd[16];
    int            fill[16];
    int            stall;

    sort_rise_edges();
    nh = hit_log.size();
    hit_set       = new[nh];
    hit_bucket    = new[nh];
    hit_place     = new[nh];
    hit_bucket_alt = new[nh];
    hit_predicted = new[nh];
    hit_sort_reset = new[nh];
    for (int i = 0; i < nh; i++) begin
      hit_set[i]       = (1 << OC_ABSENT);
      hit_bucket[i]    = 0;
      hit_place[i]     = hit_log[i].epoch;
      hit_bucket_alt[i] = 0;
      hit_predicted[i] = 1'b0;
      hit_sort_reset[i] = -1;
    end
    for (int i = 0; i < 16; i++) begin
      state[i]      = LK_HUNT;
      good_run[i]   = 0;
      bad_run[i]    = 0;
      expect_cnt[i] = 0;
      lr_seen[i]    = 0;
      cleared[i]    = 1'b0;
      stop_cmd[i]   = -1;
      fill[i]       = 0;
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

      // Statistics clear while idle
      if (!cleared[l] && stat_clear_at[l] > 0 && link_edge_time(fr.comma_edge) > stat_clear_at[l]) begin
        cleared[l] = 1'b1;
        for (int c = 0; c < 9; c++) begin
          link_lo[l][c] = 0;
          link_hi[l][c] = 0;
        end
      end

      if (!link_enabled(l, fr.comma_edge)) begin
        state[l]    = LK_HUNT;
        good_run[l] = 0;
        bad_run[l]  = 0;
        continue;
      end

      // Link-domain reset: back to HUNT, counters restart. A frame on the
      // link while the domain is in reset leaves the counts unknown, and so
      // do symbol errors, which are not logged frame by frame.
      unknown = 1'b0;
      while (lr_seen[l] < link_reset_on.size() && edge_of(link_reset_on[lr_seen[l]]) <= fr.last_edge) begin
        if (edge_of(link_reset_on[lr_seen[l]]) >= fr.comma_edge - 1) unknown = 1'b1;
        if (lr_seen[l] >= link_reset_off.size() || fr.comma_edge <= edge_of(link_reset_off[lr_seen[l]]) + 3)
          unknown = 1'b1;
        state[l]    = LK_HUNT;
        good_run[l] = 0;
        bad_run[l]  = 0;
        for (int c = 0; c < 9; c++) begin
          link_lo[l][c] = 0;
          link_hi[l][c] = 0;
        end
        link_known[l] = !cfg_wild_links[l] && bfm_symbols[l] == 0;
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

      // Run input and link-domain counts; a good frame can become fifo
      // overflow at a sort-domain reset
      ri   = run_input(fr.comma_edge);
      fate = sort_reset_fate(fr, sr);
      stall = ST_NONE;
      if (outcome == OUT_GOOD && ri != 0 && fate != SR_OVERFLOW)
        stall = stall_fate(fr, stop_cmd[l], fill[l]);
      if (ri != 0) begin
        if (ri == 1 && !unknown) link_lo[l][0] += fr.parsed;
        link_hi[l][0] += fr.parsed;
        if (outcome != OUT_GOOD) begin
          if (ri == 1 && !unknown) link_lo[l][outcome] += fr.parsed;
          link_hi[l][outcome] += fr.parsed;
        end else if (fate != SR_NONE && fate != SR_KEPT) begin
          link_hi[l][4] += fr.parsed;
          if (fate == SR_OVERFLOW && ri == 1 && !unknown) link_lo[l][4] += fr.parsed;
        end else if (stall == ST_EITHER) begin
          link_hi[l][4] += fr.parsed;
        end
      end
      if (unknown) link_known[l] = 1'b0;

      // Forwarded hits; a frame still open at a link-domain reset is never
      // committed
      if (outcome != OUT_GOOD || ri == 0 || fate == SR_OVERFLOW) continue;
      lr = link_reset_of(fr);
      if (lr >= 0 && fr.last_edge >= edge_of(link_reset_on[lr])) continue;
      frame_epoch(fr.comma_edge, e_before, e_after);
      for (int j = 0; j < fr.nhits; j++) begin
        hi = frame_hits[fr.first_hit + j];
        hit_predicted[hi] = 1'b1;
        // Epoch bit against the expected one, on each side of a boundary. A
        // hit of another epoch with the same bit is placed against the
        // present time like any other.
        if (fr.epoch_bit != epoch_bit_of[e_before]) s = (1 << OC_LATE);
        else s = classify(hi, fr, e_before, b, b_alt);
        hit_place[hi]      = e_before;
        hit_bucket[hi]     = b;
        hit_bucket_alt[hi] = b_alt;
        if (e_after != e_before) begin
          if (fr.epoch_bit != epoch_bit_of[e_after]) s_after = (1 << OC_LATE);
          else begin
            s_after = classify(hi, fr, e_after, b_after, b_alt_after);
            if (s_after[OC_STORED]) begin
              hit_place[hi]      = e_after;
              hit_bucket[hi]     = b_after;
              hit_bucket_alt[hi] = b_alt_after;
            end
          end
          s = s | s_after;
        end
        if (ri == 2 || stall == ST_EITHER) s = s | (1 << OC_ABSENT);
        s = held_outcomes(fr, s);
        s = jump_outcomes(fr, s);
        if (lr >= 0) s = link_reset_outcomes(fr, lr, s);
        if (fate == SR_KEPT_OR_OVERFLOW || fate == SR_NORMAL_OR_OVERFLOW) s = s | (1 << OC_ABSENT);
        if (fate == SR_KEPT || fate == SR_KEPT_OR_OVERFLOW) hit_sort_reset[hi] = sr;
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
        if (hit_bucket_alt[hi] != hit_bucket[hi])
          keys.push_back({8'(hit_place[hi]), 24'(hit_bucket_alt[hi] + 24'h40_0000),
                          4'(hit_log[hi].link % cfg_banks), 28'(k)});
      end
    end
    keys.sort();
    group_quota(keys);

    // Sort-domain resets, once quota and overflow are known
    first_trailers();
    foreach (hit_set[i]) begin
      if (hit_sort_reset[i] >= 0 && !cfg_wild_links[hit_log[i].link]) hit_set[i] = sort_reset_outcomes(i, hit_set[i]);
    end
  endfunction

  // Overflow bounds per group, and the groups themselves
  longint ovf_lo;
  longint ovf_hi;
  int     grp_lost_must[longint];   // {epoch, bucket} that must report lost
  int     grp_lost_may[longint];    // {epoch, bucket} that may report lost
  int     grp_bank_lo[longint];     // {epoch, bucket, bank}: stored bounds
  int     grp_bank_hi[longint];

  function automatic longint bucket_key(input int e, input int b);
    return {8'(e), 32'(b & B_MASK)};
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
    bit     reset_lost;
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
      reset_lost = 1'b0;
      j = i;
      while (j < keys.size() && (keys[j] >> 28) == gk) begin
        kv = keys[j];
        idx = int'(kv[27:0]);
        hi  = frame_hits[idx];
        l  = hit_log[hi].link;
        if (hit_sort_reset[hi] >= 0) reset_lost = 1'b1;
        window_cert = (hit_set[hi] == (1 << OC_STORED)) && (hit_bucket_alt[hi] == hit_bucket[hi]);
        q_cert = window_cert && (cnt_cert[l] >= cfg_quota);
        q_poss = (cnt_poss[l] >= cfg_quota);
        if (q_cert) hit_set[hi] = (1 << OC_QUOTA);
        else if (q_poss) hit_set[hi] |= (1 << OC_QUOTA);
        if (window_cert && !q_poss) cnt_cert[l]++;
        if (!q_cert) cnt_poss[l]++;
        if (window_cert && hit_set[hi] == (1 << OC_STORED)) pass_cert++;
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
        // A sort-domain reset loses the bucket, its lost flag and every drop
        // that no trailer sent before it carried, and the bucket number can
        // come out again afterwards
        if (!reset_lost) ovf_lo += (pass_cert > cfg_slots) ? pass_cert - cfg_slots : 0;
        ovf_hi += pass_poss - cfg_slots;
        grp_bank_lo[{bk[39:0], 4'(gk)}] = reset_lost ? 0 : (pass_cert > cfg_slots) ? cfg_slots : pass_cert;
        grp_bank_hi[{bk[39:0], 4'(gk)}] = cfg_slots;
        grp_lost_may[bk] = 1;
        if (pass_cert > cfg_slots && !reset_lost) grp_lost_must[bk] = 1;
      end
      for (int k = i; k < j; k++) begin
        kv = keys[k];
        idx = int'(kv[27:0]);
        hi  = frame_hits[idx];
        if (hit_set[hi] == (1 << OC_QUOTA) && !reset_lost) grp_lost_must[bk] = 1;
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
        if (hit_set[hi] == (1 << OC_STORED) && hit_bucket_alt[hi] == hit_bucket[hi])
          pred_cert[k] = pred_cert.exists(k) ? pred_cert[k] + 1 : 1;
        if (hit_bucket_alt[hi] != hit_bucket[hi]) begin
          k = hit_key(hit_place[hi], hit_bucket_alt[hi], word_of_hit(hi, hit_bucket_alt[hi]));
          pred_poss[k] = pred_poss.exists(k) ? pred_poss[k] + 1 : 1;
        end
      end
      for (int c = 0; c < OC_N; c++) begin
        if (hit_set[hi][c]) c_hi[c]++;
        if (hit_set[hi] == (1 << c)) c_lo[c]++;
      end
      if ((hit_set[hi] & ((1 << OC_ABSENT) | (1 << OC_VANISH))) == 0) fwd_lo++;
      if ((hit_set[hi] & ~((1 << OC_ABSENT) | (1 << OC_VANISH))) != 0) fwd_hi++;
      l = hit_log[hi].link;
      if (link_edge_time(frame_log[hit_log[hi].frame].last_edge) < stat_clear_at[l]) continue;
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
        if ((sort_reset_off.size() == 0 || sl.t_header > sort_reset_off[sort_reset_off.size() - 1]) &&
            sl.t_header > stat_clear_at[l])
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
          $display("    sent: link %0d epoch %0d T %0d frame %0d (kind %0d comma %0d last %0d R_last %0d) set 0x%03x B %0d or %0d placed in %0d",
                   hit_log[hi].link, hit_log[hi].epoch, hit_log[hi].t_true, hit_log[hi].frame, fr.kind,
                   fr.comma_edge, fr.last_edge, fr.last_edge - epoch_start[hit_log[hi].epoch], hit_set[hi],
                   hit_bucket[hi], hit_bucket_alt[hi], hit_place[hi]);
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
