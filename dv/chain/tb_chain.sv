// ============================================================================
// tb_chain.sv : sorter feeding the track finder
// ============================================================================
/*verilator coverage_off*/
`timescale 1ps / 1ps

module tb_chain;
  import ahs_tb_pkg::*;
  import ahs_model_pkg::*;
  import ahs_tf_model_pkg::*;
  import ahs_tf_accuracy_pkg::*;
  import ahs_tf_tb_pkg::*;

  parameter int LINKS     = 12;
  parameter int BANKS     = 4;
  parameter int BUCKETS   = 256;
  parameter int SLOTS     = 32;
  parameter int H         = 32;
  parameter int OUT_DEPTH = 64;

  `include "ahs_defs.vh"
  `include "ahs_regs.vh"

  // Use case 1: 25 Mhit/s per link, one track per bucket, lateness to 2 us
  localparam real TRACKS_PER_TICK = 0.25;
  localparam real HITS_PER_TICK   = 0.2;
  localparam int  LATE_MAX        = 250;
  localparam int  LATENESS        = 750;

  // Link models on every link. The finder can hold ready low, so the
  // sorter's pointer bounds come from its output.
  localparam int BFM_FIRST_LINK      = 0;
  localparam bit SORTER_BACKPRESSURE = 1'b1;
  localparam int WATCHDOG_US_DEFAULT = 300;

  // Track finder registers
  localparam bit [11:0] TF_CTRL   = 12'h008;
  localparam bit [11:0] TF_STATUS = 12'h00C;
  localparam bit [11:0] TF_RATIO_PHI = 12'h038;
  localparam bit [11:0] TF_RATIO_Z   = 12'h03C;
  localparam bit [11:0] TF_COUNT  = 12'h040;
  localparam bit [11:0] TF_GEOM   = 12'h400;

  // ==========================================================================
  // Clocks and reset pins
  // ==========================================================================
  logic link_clk = 1'b0;
  logic sort_clk = 1'b0;
  logic link_rst_n = 1'b1;
  logic sort_rst_n = 1'b1;

  // The sorter's sort-domain pin follows sort_rst_n, and can be pulled low alone
  logic sorter_reset = 1'b0;
  wire  sorter_sort_rst_n = sort_rst_n & ~sorter_reset;

  always #(LINK_HALF) link_clk = ~link_clk;
  always #(SORT_HALF) sort_clk = ~sort_clk;

  // A falling edge on both pins clears every asynchronously reset flop
  initial begin
    #1;
    link_rst_n = 1'b0;
    sort_rst_n = 1'b0;
  end

  always @(posedge sort_clk) cycle <= cycle + 1;

`include "ahs_chain_sorter.svh"

  // ==========================================================================
  // Track finder
  // ==========================================================================
  // The finder's pin follows the sort-domain pin, and can be pulled low alone
  logic         finder_reset = 1'b0;
  wire          finder_rst_n = sort_rst_n & ~finder_reset;
  logic         track_tvalid;
  logic         track_tready;
  logic [255:0] track_tdata;
  logic [ 31:0] track_tkeep;
  logic         track_tlast;
  logic [  1:0] track_tuser;
  logic         tf_psel;
  logic         tf_penable;
  logic         tf_pwrite;
  logic [ 11:0] tf_paddr;
  logic [ 31:0] tf_pwdata;
  logic [  3:0] tf_pstrb;
  logic [  2:0] tf_pprot;
  logic [ 31:0] tf_prdata;
  logic         tf_pready;
  logic         tf_pslverr;

  ahs_tf_top #(
      .LINKS    (LINKS),
      .H        (H),
      .OUT_DEPTH(OUT_DEPTH)
  ) u_finder (
      .clk          (sort_clk),
      .rst_n        (finder_rst_n),
      .s_axis_tvalid(slice_tvalid),
      .s_axis_tready(slice_tready),
      .s_axis_tdata (slice_tdata),
      .s_axis_tkeep (slice_tkeep),
      .s_axis_tlast (slice_tlast),
      .s_axis_tuser (slice_tuser),
      .m_axis_tvalid(track_tvalid),
      .m_axis_tready(track_tready),
      .m_axis_tdata (track_tdata),
      .m_axis_tkeep (track_tkeep),
      .m_axis_tlast (track_tlast),
      .m_axis_tuser (track_tuser),
      .apb_psel     (tf_psel),
      .apb_penable  (tf_penable),
      .apb_pwrite   (tf_pwrite),
      .apb_paddr    (tf_paddr),
      .apb_pwdata   (tf_pwdata),
      .apb_pstrb    (tf_pstrb),
      .apb_pprot    (tf_pprot),
      .apb_prdata   (tf_prdata),
      .apb_pready   (tf_pready),
      .apb_pslverr  (tf_pslverr)
  );

  // ==========================================================================
  // Bus-functional models
  // ==========================================================================
  ahs_apb_master u_tf_apb (
      .clk    (sort_clk),
      .psel   (tf_psel),
      .penable(tf_penable),
      .pwrite (tf_pwrite),
      .paddr  (tf_paddr),
      .pwdata (tf_pwdata),
      .pstrb  (tf_pstrb),
      .pprot  (tf_pprot),
      .prdata (tf_prdata),
      .pready (tf_pready),
      .pslverr(tf_pslverr)
  );

  // The sorter's sink parses the slices that the finder accepts. It sees a
  // beat only in the clock of its transfer and its own ready stays high, so
  // it drives nothing back.
  logic monitor_valid;
  logic monitor_ready;

  assign monitor_valid = slice_tvalid & slice_tready;

  ahs_axis_sink #(
      .LINKS(LINKS)
  ) u_slice_monitor (
      .clk      (sort_clk),
      .rst_pin_n(sorter_sort_rst_n),
      .seed     (seed),
      .tvalid   (monitor_valid),
      .tready   (monitor_ready),
      .tdata    (slice_tdata),
      .tkeep    (slice_tkeep),
      .tlast    (slice_tlast),
      .tuser    (slice_tuser)
  );

  ahs_tf_track_sink u_track_sink (
      .clk   (sort_clk),
      .rst_n (finder_rst_n),
      .seed  (seed),
      .tvalid(track_tvalid),
      .tready(track_tready),
      .tdata (track_tdata),
      .tkeep (track_tkeep),
      .tlast (track_tlast),
      .tuser (track_tuser)
  );

  // ==========================================================================
  // Slice stream monitor
  // ==========================================================================
  tf_model      model;
  tf_settings_t settings;
  bit           tf_enable;
  longint       slice_held_cycles;
  longint       run_cycles;
  bit           run_window;

  // Beat on hold, which must stay stable until the finder takes it
  bit           hold_valid;
  logic [255:0] hold_data;
  logic [ 31:0] hold_keep;
  logic         hold_last;
  logic [  1:0] hold_user;

  always @(posedge sort_clk) begin
    if (sort_rst_n === 1'b1 && $time > SORT_PERIOD) begin
      if (hold_valid) begin
        check(slice_tvalid === 1'b1 && slice_tdata === hold_data && slice_tkeep === hold_keep &&
              slice_tlast === hold_last && slice_tuser === hold_user,
              "slice beat changed or withdrawn while the finder held ready low");
      end
      if (run_window) run_cycles++;
      if (sorter_sort_rst_n === 1'b1 && slice_tready !== 1'b1) axis_low_at.push_back($time);
      if (run_window && slice_tvalid === 1'b1 && slice_tready !== 1'b1) slice_held_cycles++;
      hold_valid = (slice_tvalid === 1'b1) && (slice_tready !== 1'b1);
      hold_data  = slice_tdata;
      hold_keep  = slice_tkeep;
      hold_last  = slice_tlast;
      hold_user  = slice_tuser;
      if (slice_tvalid === 1'b1 && slice_tready === 1'b1)
        model.beat(slice_tdata, slice_tkeep, slice_tlast, slice_tuser, cycle);
      if (!tf_enable) model.enable_break = 1'b1;
    end else begin
      hold_valid = 1'b0;
    end
  end

  // ==========================================================================
  // Track packet checks
  // ==========================================================================
  int     packets_checked;
  int     tracks_checked;
  int     accuracy_applied;
  int     mismatch_reports;

  // Resets in mid-traffic, and the steps and packets they cost
  int     finder_resets;
  int     sorter_resets;
  int     link_resets;
  int     steps_before_reset;
  int     packets_lost;
  bit     found[string];
  int     triple_count[string];
  tf_step step_of[string];

  function automatic string step_key(input int epoch, input bit [29:0] bucket);
    return $sformatf("%0d %0d", epoch, bucket);
  endfunction

  function automatic string triple_key(input bit [31:0] inner, input bit [31:0] middle, input bit [31:0] outer);
    return $sformatf("%07x %07x %07x", inner[31:5], middle[31:5], outer[31:5]);
  endfunction

  function automatic string track_key(input int epoch, input bit [29:0] bucket, input bit [31:0] inner,
                                      input bit [31:0] middle, input bit [31:0] outer, input bit [2:0] prev);
    return $sformatf("%s %s %0d", step_key(epoch, bucket), triple_key(inner, middle, outer), prev);
  endfunction

  function automatic bit same_packet(input tf_packet a, input tf_packet b);
    bit [255:0] ta[$];
    bit [255:0] tb[$];
    if (a.header != b.header || a.trailer != b.trailer) return 1'b0;
    if (a.tracks.size() != b.tracks.size()) return 1'b0;
    ta = a.tracks;
    tb = b.tracks;
    ta.sort();
    tb.sort();
    foreach (ta[i]) if (ta[i] != tb[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void report_difference(input tf_step s, input tf_packet exp, input tf_packet got);
    bit [255:0] tb[$];
    int         at[$];
    if (mismatch_reports >= 10) return;
    mismatch_reports++;
    $display("[%0t] step %0d (B %0d, epoch %0d, adjacent %0d) differs from the model", $time, s.index,
             s.bucket, s.epoch, s.adjacent);
    if (exp.header != got.header) $display("  header  got %h\n          exp %h", got.header, exp.header);
    for (int w = 0; w < 8; w++)
      if (word_of(exp.trailer, w) != word_of(got.trailer, w))
        $display("  trailer word %0d got %08x exp %08x", w, word_of(got.trailer, w), word_of(exp.trailer, w));
    tb = got.tracks;
    $display("  tracks got %0d exp %0d", got.tracks.size(), exp.tracks.size());
    foreach (exp.tracks[i]) begin
      at = tb.find_first_index(x) with (x == exp.tracks[i]);
      if (at.size() == 0) $display("  missing %h", exp.tracks[i]);
      else tb.delete(at[0]);
    end
    foreach (tb[i]) $display("  extra   %h", tb[i]);
  endfunction

  function automatic void check_packet(input tf_packet got);
    tf_step   s;
    tf_packet exp;
    string    reason;
    bit       applied;
    bit       ok;
    if (model.pending.size() == 0) begin
      check(1'b0, $sformatf("packet of B %0d without an accepted slice", got.header[61:32]));
      return;
    end
    s   = model.pending.pop_front();
    exp = tf_calc::predict(s, settings, H);
    if (same_packet(exp, got)) begin
      check(1'b1, "packet equals the model");
    end else begin
      report_difference(s, exp, got);
      check(1'b0, $sformatf("packet of step %0d (B %0d) equals the model", s.index, s.bucket));
    end
    model.add_step_counts(exp);
    step_of[step_key(s.epoch, s.bucket)] = s;

    // Accuracy, independently of the model
    foreach (got.tracks[i]) begin
      ok = tf_accuracy::check_track(s.geom, got.tracks[i], reason, applied);
      if (applied) accuracy_applied++;
      check(ok, $sformatf("track accuracy in B %0d:%s", s.bucket, reason));
      found[track_key(s.epoch, s.bucket, word_of(got.tracks[i], 0), word_of(got.tracks[i], 1),
                      word_of(got.tracks[i], 2), got.tracks[i][98:96])] = 1'b1;
      reason = triple_key(word_of(got.tracks[i], 0), word_of(got.tracks[i], 1), word_of(got.tracks[i], 2));
      triple_count[reason] = triple_count.exists(reason) ? triple_count[reason] + 1 : 1;
    end
    packets_checked++;
    tracks_checked += got.tracks.size();
  endfunction

  always @(negedge sort_clk) while (out_packets.size() > 0) check_packet(out_packets.pop_front());

  // ==========================================================================
  // Generated tracks
  // ==========================================================================
  typedef struct {
    int        epoch;       // header epoch
    int        hit[3];      // hit_log index, inner to outer
    int        bucket[3];
    bit [31:0] word[3];     // hit word as the sorter sends it
  } chain_track_t;

  chain_track_t tracks[$];
  bit           tracks_on;
  int           track_pend_hit[$];
  longint       track_pend_rel[$];

  // Hits are recorded now and reach their link after a uniform lateness
  always @(posedge link_clk) begin
    longint       now_edge;
    longint       r;
    longint       release_edge;
    int           count;
    int           tries;
    int           at;
    tf_track_t    t;
    hit_rec_t     h;
    chain_track_t ct;

    now_edge = link_edge_at($time);
    if (tracks_on) begin
      r     = now_edge - epoch_start[epoch_now()];
      count = rnd_poisson(TRACKS_PER_TICK);
      for (int k = 0; k < count; k++) begin
        t = tf_gen::accepted_track(tries);
        ct.epoch = hdr_epochs.size() - 1;
        for (int l = 0; l < 3; l++) begin
          h.link   = t.link[l];
          h.epoch  = epoch_now();
          h.t_true = int'(r - 1 + t.dtick[l]);
          h.frame  = -1;
          h.column = 8'(t.col[l]);
          h.row    = 8'(t.row[l]);
          h.tot    = 5'(rnd32());
          h.ts     = 11'(h.t_true);
          hit_log.push_back(h);
          ct.hit[l]    = hit_log.size() - 1;
          ct.bucket[l] = h.t_true >>> 2;
          ct.word[l]   = {4'(h.link), h.column, h.row, h.tot, h.ts[1:0], 5'd0};

          // Pending hits stay sorted by release edge
          release_edge = now_edge + rnd_range(0, LATE_MAX);
          at = track_pend_rel.size();
          while (at > 0 && track_pend_rel[at-1] > release_edge) at--;
          track_pend_rel.insert(at, release_edge);
          track_pend_hit.insert(at, hit_log.size() - 1);
        end
        tracks.push_back(ct);
      end
    end

    // The link BFM takes injected hits at the next falling edge
    while (track_pend_rel.size() > 0 && track_pend_rel[0] <= now_edge) begin
      inject_q.push_back(track_pend_hit.pop_front());
      void'(track_pend_rel.pop_front());
    end
  end

  // ==========================================================================
  // Register access
  // ==========================================================================
  task automatic tf_write(input bit [11:0] addr, input bit [31:0] data);
    bit err;
    u_tf_apb.apb_write(addr, data, err);
    check(!err, $sformatf("finder write 0x%03x answered PSLVERR", addr));
    if (!err && addr >= TF_GEOM && addr < TF_GEOM + 32 * LINKS)
      model.geom_write((addr - TF_GEOM) / 32, (addr % 32) / 4, data, 4'hF);
    if (!err && (addr == TF_RATIO_PHI || addr == TF_RATIO_Z)) model.ratio_write(addr == TF_RATIO_Z, data, 4'hF);
    if (!err && addr == TF_CTRL) tf_enable = data[0];
  endtask

  task automatic tf_read(input bit [11:0] addr, output bit [31:0] data);
    bit err;
    u_tf_apb.apb_read(addr, data, err);
    check(!err, $sformatf("finder read 0x%03x answered PSLVERR", addr));
  endtask

  // ==========================================================================
  // Sorter set-up and run control
  // ==========================================================================
  task automatic defaults();
    sorter_defaults();
    sink_ready_prob = 1.0;
    sink_stall      = 1'b0;
  endtask

  task automatic reset_all();
    if ($time < 2) #2;
    link_rst_n = 1'b0;
    sort_rst_n = 1'b0;
    repeat (4) @(posedge link_clk);
    @(negedge sort_clk);
    sort_rst_n = 1'b1;
    @(negedge link_clk);
    link_rst_n = 1'b1;
    repeat (8) @(posedge link_clk);
  endtask

  task automatic run_command(input bit [1:0] code);
    int       waited;
    @(negedge link_clk);
    run_cmd_valid = 1'b1;
    run_cmd       = code;
    waited        = 0;
    forever begin
      @(posedge link_clk);
      if (run_cmd_ready === 1'b1) break;
      waited++;
      if (waited >= 20000) break;
    end
    check(run_cmd_ready === 1'b1, $sformatf("run command %0d not accepted", code));
    command_taken(code);
  endtask

  task automatic lock_links();
    int waited;
    bit busy;
    for (int l = 0; l < LINKS; l++) bfm_empty_frames[l] = 3;
    waited = 0;
    do begin
      @(posedge link_clk);
      busy = 1'b0;
      for (int l = 0; l < LINKS; l++) if (bfm_empty_frames[l] > 0) busy = 1'b1;
      waited++;
    end while (busy && waited < 100000);
    check(!busy, "link BFMs did not send their lock frames");
    repeat (8) @(posedge link_clk);
  endtask

  task automatic wait_links_idle();
    int waited;
    bit busy;
    waited = 0;
    do begin
      @(posedge link_clk);
      busy = (track_pend_rel.size() > 0);
      for (int l = 0; l < LINKS; l++)
        if (bfm_empty_frames[l] > 0 || bfm_busy_now[l] || bfm_queued[l] > 0) busy = 1'b1;
      waited++;
    end while (busy && waited < 100000);
    check(!busy, "link BFMs did not finish sending");
    repeat (4) @(posedge link_clk);
  endtask

  // ==========================================================================
  // Track finder counters against its model
  // ==========================================================================
  task automatic check_finder_counters();
    bit [31:0] value;
    int        waited;
    tf_write(TF_CTRL, 32'd0);
    waited = 0;
    do begin
      tf_read(TF_STATUS, value);
      waited++;
    end while (!value[0] && waited < 2000);
    check(value[0] && value[9:2] == 8'd0, $sformatf("finder idle with every slot free (STATUS 0x%08x)", value));
    for (int k = 0; k < COUNTERS; k++) begin
      tf_read(TF_COUNT + 12'(4 * k), value);
      check(longint'(value) == model.counter_value(k),
            $sformatf("finder counter %0d reads %0d, model %0d", k, value, model.counter_value(k)));
    end
  endtask

  // ==========================================================================
  // Acceptance of the generated tracks
  // ==========================================================================
  // Why a delivered track is missing from the finder's output, from the step
  // record that the model checked bit for bit
  localparam int MISS_CUTS     = 0;
  localparam int MISS_STEP     = 1;
  localparam int MISS_ADJACENT = 2;
  localparam int MISS_STORE    = 3;
  localparam int MISS_CAP      = 4;
  localparam int MISS_PAIR_CUT = 5;
  localparam int MISS_UNKNOWN  = 6;
  localparam int MISS_KINDS    = 7;

  function automatic string miss_name(input int kind);
    case (kind)
      MISS_CUTS:     return "outside the windows or cuts";
      MISS_STEP:     return "no step for its bucket";
      MISS_ADJACENT: return "steps not adjacent";
      MISS_STORE:    return "store drop";
      MISS_CAP:      return "cap drop";
      MISS_PAIR_CUT: return "removed by the pair cut";
      default:       return "no counted cause";
    endcase
  endfunction

  int miss_pairs;
  int miss_place;

  function automatic int miss_reason(input chain_track_t ct);
    tf_hit_t h[3];
    tf_fit_t f;
    tf_step  s;
    tf_hit_t seeds[$];
    tf_hit_t inner[$];
    tf_hit_t outer[$];
    int      top;
    int      at[3];

    // Alone, the triplet must pass the windows and cuts
    top = ct.bucket[0];
    for (int l = 1; l < 3; l++) if (ct.bucket[l] > top) top = ct.bucket[l];
    for (int l = 0; l < 3; l++) begin
      h[l]      = tf_calc::hit_place(model.geom, LINKS, ct.word[l]);
      h[l].prev = (ct.bucket[l] < top);
    end
    f = tf_calc::fit(h[0], h[1], h[2]);
    if (!tf_calc::in_window(h[0], h[1], settings.wp_in, settings.wz_in, settings.wt) ||
        !tf_calc::in_window(h[2], h[1], settings.wp_out, settings.wz_out, settings.wt) ||
        abs64(f.kappa) > settings.kappa_max || abs64(f.dz) > settings.dz_max)
      return MISS_CUTS;

    // Its step, and the hits in that step's slots
    if (!step_of.exists(step_key(ct.epoch, 30'(top)))) return MISS_STEP;
    s = step_of[step_key(ct.epoch, 30'(top))];
    if ((h[0].prev || h[1].prev || h[2].prev) && !s.adjacent) return MISS_ADJACENT;
    if (s.adjacent) begin
      for (int k = 0; k < s.prev_slot[1].size(); k++) seeds.push_back(s.prev_slot[1][k]);
      for (int k = 0; k < s.prev_slot[0].size(); k++) inner.push_back(s.prev_slot[0][k]);
      for (int k = 0; k < s.prev_slot[2].size(); k++) outer.push_back(s.prev_slot[2][k]);
    end
    for (int k = 0; k < s.slot[1].size(); k++) seeds.push_back(s.slot[1][k]);
    for (int k = 0; k < s.slot[0].size(); k++) inner.push_back(s.slot[0][k]);
    for (int k = 0; k < s.slot[2].size(); k++) outer.push_back(s.slot[2][k]);
    at[0] = -1;
    at[1] = -1;
    at[2] = -1;
    foreach (inner[i]) if (inner[i].word[31:5] == ct.word[0][31:5] && inner[i].prev == h[0].prev) at[0] = i;
    foreach (seeds[i]) if (seeds[i].word[31:5] == ct.word[1][31:5] && seeds[i].prev == h[1].prev) at[1] = i;
    foreach (outer[i]) if (outer[i].word[31:5] == ct.word[2][31:5] && outer[i].prev == h[2].prev) at[2] = i;
    if (at[0] < 0 || at[1] < 0 || at[2] < 0) return MISS_STORE;

    // Pairs of its seed, and its place among them
    miss_pairs = 0;
    miss_place = -1;
    foreach (inner[i]) begin
      if (!tf_calc::in_window(inner[i], seeds[at[1]], settings.wp_in, settings.wz_in, settings.wt)) continue;
      foreach (outer[o]) begin
        if (!tf_calc::in_window(outer[o], seeds[at[1]], settings.wp_out, settings.wz_out, settings.wt)) continue;
        if (seeds[at[1]].prev && inner[i].prev && outer[o].prev) continue;
        if (!tf_calc::pair_pass(inner[i], seeds[at[1]], outer[o], s.ratio_phi, s.ratio_z, settings.wp_pair,
                                settings.wz_pair)) begin
          if (i == at[0] && o == at[2]) return MISS_PAIR_CUT;
          continue;
        end
        if (i == at[0] && o == at[2]) miss_place = miss_pairs;
        miss_pairs++;
      end
    end
    if (miss_place >= settings.cand_max) return MISS_CAP;
    return MISS_UNKNOWN;
  endfunction

  task automatic check_tracks();
    int     delivered[longint];
    longint key;
    int     total;
    int     whole;
    int     hits;
    int     top;
    int     missed[MISS_KINDS];
    int     shown;
    int     kind;
    bit     all_in;
    string  triple;
    slice_rec_t sl;

    foreach (slice_log[i]) begin
      sl = slice_log[i];
      for (int w = 0; w < sl.words; w++) begin
        key = {2'(sl.epoch_hdr), 30'(sl.b), 32'(out_words[sl.first_word + w])};
        delivered[key] = delivered.exists(key) ? delivered[key] + 1 : 1;
      end
    end

    total = 0;
    whole = 0;
    hits  = 0;
    shown = 0;
    for (int k = 0; k < MISS_KINDS; k++) missed[k] = 0;
    foreach (tracks[i]) begin
      total++;
      all_in = 1'b1;
      top    = tracks[i].bucket[0];
      for (int l = 0; l < 3; l++) begin
        key = {2'(tracks[i].epoch), 30'(tracks[i].bucket[l]), tracks[i].word[l]};
        if (!delivered.exists(key)) all_in = 1'b0;
        if (tracks[i].bucket[l] > top) top = tracks[i].bucket[l];
      end
      triple = triple_key(tracks[i].word[0], tracks[i].word[1], tracks[i].word[2]);
      check(!triple_count.exists(triple) || triple_count[triple] == 1,
            $sformatf("track %s found %0d times", triple, triple_count.exists(triple) ? triple_count[triple] : 0));
      if (!all_in) continue;
      whole++;
      if (found.exists(track_key(tracks[i].epoch, 30'(top), tracks[i].word[0], tracks[i].word[1],
                                 tracks[i].word[2], {tracks[i].bucket[2] < top, tracks[i].bucket[1] < top,
                                                     tracks[i].bucket[0] < top}))) begin
        hits++;
        continue;
      end
      kind = miss_reason(tracks[i]);
      missed[kind]++;
      if (kind == MISS_CAP)
        check(tf_calc::predict(step_of[step_key(tracks[i].epoch, 30'(top))], settings, H).cap > 0,
              $sformatf("track %s lost to the cap in a step without cap drops", triple));
      if (kind != MISS_CUTS && shown < 10) begin
        shown++;
        $display("  delivered track not found (%s): %s in buckets %0d %0d %0d, pair %0d of %0d of its seed",
                 miss_name(kind), triple, tracks[i].bucket[0], tracks[i].bucket[1], tracks[i].bucket[2],
                 miss_place + 1, miss_pairs);
      end
      check(kind != MISS_UNKNOWN && kind != MISS_PAIR_CUT && (kind != MISS_STEP || finder_resets + sorter_resets > 0),
            $sformatf("delivered track %s not found, %s", triple, miss_name(kind)));
    end

    $display("[%0t] tracks: %0d generated, %0d delivered whole by the sorter, %0d found by the finder", $time,
             total, whole, hits);
    for (int k = 0; k < MISS_KINDS; k++)
      if (missed[k] > 0) $display("  delivered and not found, %s: %0d", miss_name(k), missed[k]);
    check(total > 0 && hits > 0, "no generated track found");
  endtask

  // ==========================================================================
  // Finder reset in mid-traffic
  // ==========================================================================

  // A sort-domain reset of the sorter alone cuts the slice on its output;
  // the bookkeeping is that of the sorter's own testbench
  task automatic sorter_reset_pulse(input int clocks);
    @(negedge sort_clk);
    sort_reset_on.push_back($time);
    sorter_reset = 1'b1;
    sorter_resets++;
    repeat (clocks) @(negedge sort_clk);
    sorter_reset = 1'b0;
    sort_reset_off.push_back($time);
    hdr_epochs.delete();
    hdr_epochs.push_back(epoch_now());
    seq_relax = 1'b1;
    sort_write(AHS_REG_LATENESS, LATENESS);
    $display("[%0t] sorter reset %0d: pin low %0d clocks", $time, sorter_resets, clocks);
  endtask

  // A link-domain reset of the sorter ends its run, and the ring is flushed
  // into the finder. The run is set up again as the sorter's own testbench
  // does, with a TS_RESET to realign the sensors, lock and RUN_START.
  task automatic link_reset_pulse(input int clocks);
    bit [31:0] value;
    int        waited;
    @(negedge link_clk);
    link_reset_on.push_back($time);
    link_rst_n = 1'b0;
    link_resets++;
    repeat (clocks) @(negedge link_clk);
    link_rst_n = 1'b1;
    link_reset_off.push_back($time);
    epoch_new(link_edge_at($time) + 3, 1'b0, 1'b0);
    $display("[%0t] sorter link-domain reset %0d: pin low %0d link clocks", $time, link_resets, clocks);

    // Flush of the ring, then a new run
    repeat (17) @(posedge link_clk);
    check(run_active === 1'b0, "run_active set after a link-domain reset");
    waited = 0;
    do begin
      sort_read(AHS_REG_STATUS, value);
      waited++;
    end while ((value[AHS_STATUS_RUNNING] || value[AHS_STATUS_FLUSHING] || value[AHS_STATUS_LINK_RESET]) &&
               waited < 20000);
    check(!value[AHS_STATUS_RUNNING] && !value[AHS_STATUS_FLUSHING] && !value[AHS_STATUS_LINK_RESET],
          $sformatf("sorter STATUS 0x%02x after the flush of a link-domain reset, expected idle", value));
    run_command(AHS_CMD_TS_RESET);
    wait_cmd_done();
    lock_links();
    run_command(AHS_CMD_RUN_START);
    wait_cmd_done();
    check(run_active === 1'b1, "run_active not set after RUN_START following a link-domain reset");
  endtask

  // Steps taken before the reset and packets that never left are kept apart,
  // and the finder is set up again from the first clock after the pin rises,
  // while the sorter offers its stream
  task automatic finder_reset_pulse(input int clocks);
    @(negedge sort_clk);
    while (out_packets.size() > 0) check_packet(out_packets.pop_front());
    finder_reset = 1'b1;
    finder_resets++;
    steps_before_reset += model.steps;
    packets_lost += model.pending.size();
    model.reset();
    tf_enable = 1'b0;
    repeat (clocks) @(negedge sort_clk);
    finder_reset = 1'b0;
    for (int l = 0; l < LINKS; l++)
      for (int w = 0; w < 8; w++) tf_write(TF_GEOM + 12'(32 * l + 4 * w), test_geom_word(l, w));
    tf_write(TF_RATIO_PHI, TEST_RATIO_PHI);
    tf_write(TF_RATIO_Z, TEST_RATIO_Z);
    tf_write(TF_CTRL, 32'd1);
    $display("[%0t] finder reset %0d: pin low %0d clocks, %0d packets lost in resets so far", $time, finder_resets,
             clocks, packets_lost);
  endtask

  // ==========================================================================
  // The chained run
  // ==========================================================================
  localparam int RESET_FINDER      = 0;
  localparam int RESET_SORTER_SORT = 1;
  localparam int RESET_SORTER_LINK = 2;

  task automatic test_chain(input real track_ready, input int resets = 0, input int side = RESET_FINDER);
    int     traffic_us;
    longint waited;
    int     quiet;

    if (!$value$plusargs("TRAFFIC_US=%d", traffic_us)) traffic_us = 16;
    defaults();
    sink_ready_prob = track_ready;
    reset_all();

    // Track finder: test geometry, reset windows and cuts, enabled
    for (int l = 0; l < LINKS; l++)
      for (int w = 0; w < 8; w++) tf_write(TF_GEOM + 12'(32 * l + 4 * w), test_geom_word(l, w));
    tf_write(TF_RATIO_PHI, TEST_RATIO_PHI);
    tf_write(TF_RATIO_Z, TEST_RATIO_Z);
    tf_write(TF_CTRL, 32'd1);

    sorter_start();

    // Tracks and noise at 25 Mhit/s per link
    for (int l = 0; l < LINKS; l++) begin
      bfm_rate[l]     = HITS_PER_TICK - 3.0 * TRACKS_PER_TICK / 12.0;
      bfm_late_max[l] = LATE_MAX;
      bfm_gen[l]      = 1'b1;
    end
    tracks_on = 1'b1;

    // Slices with hits leave the sorter from one lateness on
    #(longint'(LATENESS) * LINK_PERIOD);
    run_window = 1'b1;
    for (int r = 0; r < resets; r++) begin
      #((longint'(traffic_us) * 1000000 - longint'(LATENESS) * LINK_PERIOD) / (resets + 1));
      case (side)
        RESET_SORTER_SORT: sorter_reset_pulse(2 + 7 * r);
        RESET_SORTER_LINK: begin
          link_reset_pulse(2 + 30 * r);
          // Slices with hits leave again one lateness after RUN_START
          #(longint'(LATENESS) * LINK_PERIOD);
        end
        default: finder_reset_pulse(2 + 7 * r);
      endcase
    end
    #((longint'(traffic_us) * 1000000 - longint'(LATENESS) * LINK_PERIOD) / (resets + 1));
    $display("[%0t] traffic: %0d hits in %0d us, %0d tracks", $time, hit_log.size(), traffic_us, tracks.size());

    // Sensors stop, everything queued is sent, then DRAIN
    tracks_on  = 1'b0;
    run_window = 1'b0;
    for (int l = 0; l < LINKS; l++) bfm_gen[l] = 1'b0;
    for (int l = 0; l < LINKS; l++) bfm_flush[l] = 1'b1;
    wait_links_idle();
    sorter_drain(100000);

    // Every slice through the finder and every packet checked
    waited = 0;
    quiet  = 0;
    while (quiet < 200 && waited < 200000) begin
      @(negedge sort_clk);
      quiet = (slice_tvalid === 1'b1 || track_tvalid === 1'b1 || model.pending.size() > 0 ||
               out_packets.size() > 0) ? 0 : quiet + 1;
      waited++;
    end
    check(model.pending.size() == 0, $sformatf("%0d packets missing", model.pending.size()));

    // Sorter: output against its model, trailers and statistics
    run_model();
    check_sorter_stats(sorter_resets == 0 && link_resets == 0);
    check_sorter_stopped();

    // Finder: every slice taken as a step, no format failure, counters. A
    // reset may cut the slice in flight and, once the finder is enabled again,
    // the one it joins in the middle.
    check(steps_before_reset + model.steps <= slice_log.size() &&
          steps_before_reset + model.steps + 2 * finder_resets >= slice_log.size(),
          $sformatf("finder took %0d steps of %0d slices across %0d resets", steps_before_reset + model.steps,
                    slice_log.size(), finder_resets));
    check(model.fmt_events <= finder_resets + sorter_resets,
          $sformatf("%0d sorter slices failed the finder's format checks", model.fmt_events));
    check(packets_checked == steps_before_reset + model.steps - packets_lost,
          $sformatf("%0d packets for %0d steps, %0d lost in resets", packets_checked,
                    steps_before_reset + model.steps, packets_lost));
    check_finder_counters();

    $display("[%0t] chain: %0d slices, %0d hits out of the sorter, %0d packets, %0d tracks, %0d checked against double precision",
             $time, slice_log.size(), out_words.size(), packets_checked, tracks_checked, accuracy_applied);
    $display("[%0t] chain: a slice beat waited for the finder in %0.2f %% of the %0d clocks of full slices", $time,
             100.0 * real'(slice_held_cycles) / real'(run_cycles > 0 ? run_cycles : 1), run_cycles);
    if (track_ready < 1.0)
      $display("[%0t] chain: track output ready low in %0d clocks", $time, sink_low_cycles);
    check_tracks();
  endtask

  task automatic run_model();
    int fails;
    predict();
    fails = score();
    $display("[%0t] sorter model: %0d hits sent in %0d frames, %0d slices, %0d hits out, %0d output mismatches",
             $time, hit_log.size(), frame_log.size(), slice_log.size(), out_words.size(), fails);
  endtask

  initial begin
    test_args("chain");
    rng_seed(seed, 5);
    geo_links = LINKS;
    model     = new(LINKS, H);
    settings  = settings_reset();
    epoch_new(0, 1'b0, 1'b0);
    hdr_epochs.push_back(0);
    $display("[%0t] test %s seed %0d LINKS %0d BUCKETS %0d SLOTS %0d H %0d OUT_DEPTH %0d", $time, test_name, seed,
             LINKS, BUCKETS, SLOTS, H, OUT_DEPTH);
    case (test_name)
      "chain":    test_chain(1.0);
      "chain_bp": test_chain(0.25);
      "chain_reset": test_chain(1.0, 2);
      "chain_reset_sorter": test_chain(1.0, 2, RESET_SORTER_SORT);
      "chain_reset_link": test_chain(1.0, 2, RESET_SORTER_LINK);
      default:    check(1'b0, $sformatf("no test named %s", test_name));
    endcase
    finish_test();
  end

endmodule
