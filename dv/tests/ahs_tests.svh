// ============================================================================
// ahs_tests.svh : top-level tests, included in tb_top
// ============================================================================

// ============================================================================
// Register access
// ============================================================================
task automatic reg_write(input bit [11:0] addr, input bit [31:0] data, input bit expect_err = 1'b0,
                         input bit [3:0] strb = 4'hF);
  bit err;
  u_apb.apb_write(addr, data, err, strb);
  check(err == expect_err, $sformatf("write 0x%03x: PSLVERR %0d, expected %0d", addr, err, expect_err));
endtask

task automatic reg_read(input bit [11:0] addr, output bit [31:0] data, input bit expect_err = 1'b0);
  bit err;
  u_apb.apb_read(addr, data, err);
  check(err == expect_err, $sformatf("read 0x%03x: PSLVERR %0d, expected %0d", addr, err, expect_err));
endtask

task automatic reg_expect(input bit [11:0] addr, input bit [31:0] value, input bit [31:0] mask = '1,
                          input string what = "");
  bit [31:0] data;
  reg_read(addr, data);
  check((data & mask) == (value & mask), $sformatf("%s 0x%03x reads 0x%08x, expected 0x%08x (mask 0x%08x)",
                                                   what, addr, data, value, mask));
endtask

function automatic int lateness_limit();
  return (4 * BUCKETS - 36 < 750) ? 4 * BUCKETS - 36 : 750;
endfunction

task automatic set_lateness(input int value);
  reg_write(AHS_REG_LATENESS, value);
  cfg_lateness = (value > lateness_limit()) ? lateness_limit() : value;
endtask

task automatic set_quota(input int value);
  reg_write(AHS_REG_QUOTA, value);
  cfg_quota = (value < 1) ? 1 : (value > SLOTS) ? SLOTS : value;
endtask

// ============================================================================
// Set-up
// ============================================================================
task automatic defaults();
  cfg_lateness     = lateness_limit();
  cfg_quota        = SLOTS / 2;
  cfg_lock_frames  = 2;
  cfg_backpressure = 1'b0;
  cfg_wild_links   = '0;
  for (int l = 0; l < 16; l++) begin
    cfg_col_min[l]        = 8'd0;
    cfg_col_max[l]        = 8'd255;
    cfg_row_min[l]        = 8'd0;
    cfg_row_max[l]        = 8'd255;
    for (int e = 0; e < 16; e++) cfg_mask[l][e] = '0;
    bfm_rate[l]           = 0.0;
    bfm_late_max[l]       = 0;
    bfm_wait[l]           = 60;
    bfm_gen[l]            = 1'b0;
    bfm_babble[l]         = 1'b0;
    bfm_crc_rate[l]       = 0.0;
    bfm_jump_rate[l]      = 0.0;
    bfm_sym_rate[l]       = 0.0;
    bfm_trunc_rate[l]     = 0.0;
    bfm_epoch_rate[l]     = 0.0;
    bfm_lol_rate[l]       = 0.0;
    bfm_hold[l]           = 1'b0;
    bfm_flush[l]          = 1'b0;
    bfm_next_fault[l]     = FAULT_NONE;
    bfm_empty_frames[l]   = 0;
  end
  axis_ready_prob = 1.0;
  axis_stall      = 1'b0;
endtask

// Both resets, then idle clocks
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

// Every link sends empty frames until the receivers lock
task automatic lock_links(input int frames = 3);
  int waited;
  bit busy;
  for (int l = 0; l < LINKS; l++) bfm_empty_frames[l] = frames;
  waited = 0;
  do begin
    @(posedge link_clk);
    busy = 1'b0;
    for (int l = 0; l < LINKS; l++) if (bfm_empty_frames[l] > 0) busy = 1'b1;
    waited++;
  end while (busy && waited < 100000);
  check(!busy, "link BFMs did not send their lock frames");
  // the last lock frame is at most 5 bytes
  repeat (8) @(posedge link_clk);
endtask

// Injected hits of one link sent while other traffic may go on
task automatic send_injected(input int link);
  int  waited;
  bit  pending;
  bfm_flush[link] = 1'b1;
  waited = 0;
  do begin
    @(posedge link_clk);
    pending = bfm_busy_now[link];
    foreach (inject_q[i]) if (hit_log[inject_q[i]].link == link) pending = 1'b1;
    waited++;
  end while ((pending || bfm_flush[link]) && waited < 100000);
  check(!pending, $sformatf("injected hits of link %0d not sent", link));
  repeat (2) @(posedge link_clk);
endtask

task automatic wait_links_idle(input int timeout_ticks = 100000);
  int  waited;
  bit  busy;
  waited = 0;
  do begin
    @(posedge link_clk);
    busy = 1'b0;
    for (int l = 0; l < LINKS; l++) begin
      if (bfm_empty_frames[l] > 0 || bfm_busy_now[l] || bfm_queued[l] > 0) busy = 1'b1;
    end
    waited++;
  end while (busy && waited < timeout_ticks);
  check(!busy, "link BFMs did not finish sending");
  repeat (4) @(posedge link_clk);
endtask

task automatic start_run();
  longint k;
  run_command(AHS_CMD_TS_RESET, k);
  wait_cmd_done();
  run_command(AHS_CMD_RUN_START, k);
  wait_cmd_done();
  check(run_active === 1'b1, "run_active not set after RUN_START");
endtask

task automatic traffic(input real mhit_per_s, input int late_max_ticks, input bit on = 1'b1);
  for (int l = 0; l < LINKS; l++) begin
    bfm_rate[l]     = mhit_per_s * 8.0e-3;
    bfm_late_max[l] = late_max_ticks;
    bfm_gen[l]      = on;
  end
endtask

// Stop the sensors and send everything queued
task automatic quiesce();
  for (int l = 0; l < LINKS; l++) bfm_gen[l] = 1'b0;
  for (int l = 0; l < LINKS; l++) bfm_flush[l] = 1'b1;
  wait_links_idle();
endtask

// DRAIN and wait for the run to end and the stream to go quiet
task automatic drain_run(input int timeout_us = 200);
  longint k;
  longint t0;
  run_command(AHS_CMD_DRAIN, k);
  t0 = $time;
  while (run_active === 1'b1 && ($time - t0) < longint'(timeout_us) * 1000000) @(posedge link_clk);
  check(run_active === 1'b0, "run_active still set after DRAIN");
  wait_stream_quiet();
endtask

task automatic wait_stream_quiet(input int quiet_ns = 3000, input int timeout_us = 400);
  longint t0;
  t0 = $time;
  do @(posedge sort_clk);
  while (($time - axis_last_beat_t) < longint'(quiet_ns) * 1000 && ($time - t0) < longint'(timeout_us) * 1000000);
endtask

task automatic run_model(input bit quiet = 1'b0);
  int fails;
  predict();
  fails = score(quiet);
  $display("[%0t] model: %0d hits sent in %0d frames, %0d slices, %0d hits out, %0d output mismatches",
           $time, hit_log.size(), frame_log.size(), slice_log.size(), out_words.size(), fails);
endtask

// Statistics of every link against the model
task automatic check_stats(input bit link_side = 1'b1);
  bit [31:0] v[16];
  longint    fwd;
  longint    sort_sum;
  for (int l = 0; l < LINKS; l++) begin
    for (int c = 0; c < 16; c++) begin
      if (c < 9 && !link_side) begin
        v[c] = 0;
        continue;
      end
      reg_read(12'(AHS_REG_STAT_BASE + 64 * l + 4 * c), v[c]);
    end
    sort_sum = 0;
    for (int c = 9; c < 16; c++) sort_sum += v[c];
    if (link_side) begin
      fwd = longint'(v[0]) - v[1] - v[2] - v[3] - v[4];
      check(fwd == sort_sum, $sformatf("link %0d: HITS_IN %0d - link drops = %0d, sort counters sum %0d", l,
                                       v[0], fwd, sort_sum));
      if (link_known[l]) begin
        for (int c = 0; c < 9; c++) begin
          if (c == 6) continue;
          check(v[c] >= link_lo[l][c] && v[c] <= link_hi[l][c],
                $sformatf("link %0d counter %0d is %0d, model %0d to %0d", l, c, v[c], link_lo[l][c],
                          link_hi[l][c]));
        end
        check(longint'(v[6]) == bfm_symbols[l] - symbols_at_clear[l],
              $sformatf("link %0d SYMBOL %0d, sent %0d", l, v[6], bfm_symbols[l] - symbols_at_clear[l]));
      end
    end
    check(longint'(v[15]) == out_per_link_rst[l], $sformatf("link %0d STORED %0d, output %0d", l, v[15],
                                                            out_per_link_rst[l]));
    if (!cfg_wild_links[l]) begin
      for (int c = 9; c < 15; c++) begin
        check(v[c] >= sort_lo[l][c-9] && v[c] <= sort_hi[l][c-9],
              $sformatf("link %0d counter %0d is %0d, model %0d to %0d", l, c, v[c], sort_lo[l][c-9],
                        sort_hi[l][c-9]));
      end
    end
  end
endtask

// Link utilization and rates over a window
task automatic report_rates(input longint t0, input longint t1, input longint sent0, input longint sent1,
                            input longint out0, input longint out1);
  real us;
  real worst;
  us = real'(t1 - t0) / 1.0e6;
  $display("[%0t] input %0.1f Mhit/s, output %0.1f Mhit/s over %0.1f us", $time, real'(sent1 - sent0) / us,
           real'(out1 - out0) / us, us);
  worst = 0.0;
  for (int l = 0; l < LINKS; l++) begin
    if (bfm_slots[l] > 0 && real'(bfm_busy[l]) / real'(bfm_slots[l]) > worst)
      worst = real'(bfm_busy[l]) / real'(bfm_slots[l]);
  end
  $display("[%0t] link utilization: link 0 %0.1f %%, highest %0.1f %%", $time,
           100.0 * real'(bfm_busy[0]) / real'(bfm_slots[0] > 0 ? bfm_slots[0] : 1), 100.0 * worst);
  check(worst < 1.0, "a link BFM could not keep up with its hits");
endtask

function automatic longint sent_total();
  longint n;
  n = 0;
  for (int l = 0; l < LINKS; l++) n += bfm_hits_sent[l];
  return n;
endfunction

// Common start: resets, configuration, lock, run
task automatic bring_up(input int lateness = 750);
  defaults();
  reset_all();
  set_lateness(lateness);
  lock_links();
  start_run();
endtask

// ============================================================================
// (a) One hit through to the output
// ============================================================================
task automatic test_smoke();
  hit_rec_t   h;
  longint     r;
  int         found;
  slice_rec_t sl;
  bit [31:0]  expect_word;

  bring_up(750);
  repeat (20) @(negedge link_clk);

  // One hit on link 0, 5 ticks old
  r = link_edge_at($time) - epoch_start[epoch_now()];
  h.link   = 0;
  h.epoch  = epoch_now();
  h.t_true = int'(r - 5);
  h.frame  = -1;
  h.column = 8'h12;
  h.row    = 8'h34;
  h.tot    = 5'h18;
  h.ts     = 11'(h.t_true);
  hit_log.push_back(h);
  inject_q.push_back(hit_log.size() - 1);
  bfm_flush[0] = 1'b1;
  wait_links_idle();

  // Closed by time after L plus a bucket
  repeat (cfg_lateness + 64) @(posedge link_clk);
  found = 0;
  expect_word = {4'd0, 8'h12, 8'h34, 5'h18, 2'(h.t_true), 5'd0};
  foreach (slice_log[i]) begin
    sl = slice_log[i];
    if (sl.count > 0) begin
      found++;
      check(sl.b == (h.t_true >>> 2), $sformatf("smoke: hit in bucket %0d, expected %0d", sl.b, h.t_true >>> 2));
      check(sl.count == 1 && out_words[sl.first_word] == expect_word,
            $sformatf("smoke: slice holds %0d hits, first 0x%08x, expected 0x%08x", sl.count,
                      out_words[sl.first_word], expect_word));
      check(sl.epoch_hdr == 1, $sformatf("smoke: header epoch %0d, expected 1", sl.epoch_hdr));
    end
  end
  check(found == 1, $sformatf("smoke: %0d slices with hits before DRAIN, expected 1", found));
  check(slice_log.size() > 0, "smoke: no slice at all");
  drain_run();
  run_model();
endtask

// ============================================================================
// (b, c, d) Use case 1 at 25 Mhit/s per link
// ============================================================================
task automatic test_uc1(input real ready_prob, input bit latency_fail, input int measure_us);
  longint t0, t1, s0, s1, o0, o1;
  bring_up(750);
  axis_ready_prob  = ready_prob;
  cfg_backpressure = (ready_prob < 1.0);
  traffic(25.0, 250);

  // Warm-up
  #(longint'(10) * 1000000);
  bfm_util_on = 1'b1;
  t0 = $time;
  s0 = sent_total();
  o0 = axis_hits;
  #(longint'(measure_us) * 1000000);
  t1 = $time;
  s1 = sent_total();
  o1 = axis_hits;
  bfm_util_on = 1'b0;
  quiesce();
  drain_run();
  report_rates(t0, t1, s0, s1, o0, o1);
  run_model();
  check_stats();
  latency(t0, t1);
  $display("[%0t] latency: %0d slices, worst %0d sort clocks, %0d above 96", $time, latency_count,
           worst_latency, latency_over);
  if (latency_fail) begin
    check(latency_count >= 2000, $sformatf("latency measured over %0d slices, need 2000", latency_count));
    check(latency_over == 0, $sformatf("worst latency %0d sort clocks above 96", worst_latency));
  end
  check(out_words.size() > 0, "no hit left the block");
endtask

// ============================================================================
// (e) Long backpressure: ring fills, early drops, recovery
// ============================================================================
task automatic observe_read_seq();
  bit [31:0] v;
  obs_rec_t  o;
  bit        err;
  longint    t;
  t = $time;
  u_apb.apb_read(AHS_REG_READ_SEQ, v, err);
  if (!err) begin
    // P never goes back, so the value holds for the whole access
    o.t     = t;
    o.value = int'(v[29:0]);
    read_seq_obs.push_back(o);
  end
endtask

task automatic test_long_bp();
  bit [31:0] fill;
  int        max_fill;
  longint    t0;
  bit        err;
  bring_up(750);
  cfg_backpressure = 1'b1;
  traffic(25.0, 250);
  #(longint'(10) * 1000000);

  // Stall for twice the ring
  axis_stall = 1'b1;
  max_fill = 0;
  t0 = $time;
  while ($time - t0 < longint'(20) * 1000000) begin
    observe_read_seq();
    u_apb.apb_read(AHS_REG_RING_FILL, fill, err);
    if (int'(fill[9:0]) > max_fill) max_fill = int'(fill[9:0]);
    #(longint'(500) * 1000);
  end
  $display("[%0t] ring fill reached %0d of %0d", $time, max_fill, BUCKETS);
  check(max_fill == BUCKETS, $sformatf("ring fill reached %0d, expected %0d", max_fill, BUCKETS));
  axis_stall = 1'b0;

  // Recovery under traffic
  t0 = $time;
  while ($time - t0 < longint'(20) * 1000000) begin
    observe_read_seq();
    #(longint'(500) * 1000);
  end
  quiesce();
  drain_run();
  run_model();
  check(trailer_sum[3] > 0, "no early drop was reported after the ring filled");
  check_stats();
endtask

// ============================================================================
// (f) Run control under traffic
// ============================================================================
task automatic expect_illegal(input bit value);
  bit [31:0] v;
  reg_read(AHS_REG_RUN_STATUS, v);
  check(v[AHS_RUN_ILLEGAL] == value, $sformatf("RUN_STATUS.ILLEGAL %0d, expected %0d", v[AHS_RUN_ILLEGAL], value));
  if (value) begin
    reg_write(AHS_REG_RUN_STATUS, 32'h100);
    reg_read(AHS_REG_RUN_STATUS, v);
    check(v[AHS_RUN_ILLEGAL] == 1'b0, "RUN_STATUS.ILLEGAL not cleared by writing 1");
  end
endtask

task automatic test_run_ctrl();
  longint k;
  bring_up(750);
  traffic(25.0, 250);
  #(longint'(8) * 1000000);

  // Illegal while running
  run_command(AHS_CMD_RUN_START, k);
  wait_cmd_done();
  check(run_active === 1'b1, "RUN_START while running stopped the run");
  expect_illegal(1'b1);

  // TS_RESET under full traffic
  run_command(AHS_CMD_TS_RESET, k);
  wait_cmd_done();
  #(longint'(10) * 1000000);

  // DRAIN under full traffic, then illegal DRAIN while idle
  run_command(AHS_CMD_DRAIN, k);
  wait_cmd_done();
  while (run_active === 1'b1) @(posedge link_clk);
  #(longint'(2) * 1000000);
  run_command(AHS_CMD_DRAIN, k);
  wait_cmd_done();
  check(run_active === 1'b0, "DRAIN while idle started something");
  expect_illegal(1'b1);

  // RUN_START after DRAIN
  run_command(AHS_CMD_RUN_START, k);
  wait_cmd_done();
  #(longint'(8) * 1000000);

  // TS_RESET and RUN_START right after it while running is illegal
  run_command(AHS_CMD_TS_RESET, k);
  wait_cmd_done();
  run_command(AHS_CMD_RUN_START, k);
  wait_cmd_done();
  expect_illegal(1'b1);
  #(longint'(8) * 1000000);

  // DRAIN, TS_RESET while idle, RUN_START after it
  run_command(AHS_CMD_DRAIN, k);
  wait_cmd_done();
  while (run_active === 1'b1) @(posedge link_clk);
  run_command(AHS_CMD_TS_RESET, k);
  wait_cmd_done();
  run_command(AHS_CMD_RUN_START, k);
  wait_cmd_done();
  #(longint'(8) * 1000000);
  quiesce();
  drain_run();
  run_model();
  check_stats();
endtask

// ============================================================================
// (g) Use case 2: babble, CRC errors and counter jumps
// ============================================================================
task automatic test_uc2();
  bit [31:0] v;
  int        frames;
  bit        locked;
  bring_up(750);
  cfg_wild_links[0] = 1'b1;
  bfm_babble[0] = 1'b1;
  for (int l = 1; l <= 2; l++) begin
    bfm_crc_rate[l]  = 0.01;
    bfm_jump_rate[l] = 0.01;
  end
  traffic(25.0, 250);
  #(longint'(50) * 1000000);

  // Link 0 stops babbling and must lock within 4 good frames
  bfm_babble[0] = 1'b0;
  bfm_gen[0]    = 1'b0;
  locked = 1'b0;
  for (frames = 1; frames <= 6 && !locked; frames++) begin
    bfm_empty_frames[0] = 1;
    while (bfm_empty_frames[0] > 0 || bfm_busy_now[0]) @(posedge link_clk);
    repeat (4) @(posedge link_clk);
    reg_read(AHS_REG_LOCK_STATE, v);
    locked = v[0];
    if (locked) $display("[%0t] link 0 locked after %0d good frames", $time, frames);
  end
  check(locked, "link 0 did not lock after babble");
  check(frames - 1 <= 4, $sformatf("link 0 needed %0d good frames to lock", frames - 1));
  quiesce();
  drain_run();
  run_model();
  check_stats();
endtask

// Every fault of the link BFM on its own link
task automatic test_faults();
  bring_up(750);
  bfm_crc_rate[1]   = 0.05;
  bfm_jump_rate[2]  = 0.05;
  bfm_sym_rate[3]   = 0.05;
  bfm_trunc_rate[4] = 0.05;
  bfm_epoch_rate[5] = 0.05;
  bfm_lol_rate[6]   = 0.03;
  traffic(25.0, 250);
  #(longint'(40) * 1000000);
  quiesce();
  drain_run();
  run_model();
  check_stats();
endtask

// ============================================================================
// (h) Reset of one domain alone in mid-traffic
// ============================================================================
task automatic test_reset_sort();
  bit [31:0] v;
  bit        err;
  longint    k;
  longint    t_rise;
  bring_up(750);
  cfg_backpressure = 1'b1;
  traffic(25.0, 250);
  #(longint'(12) * 1000000);

  // Short pulse, then an APB access in the first cycle after the pin rises
  @(negedge sort_clk);
  sort_reset_pulse(1000);
  u_apb.apb_read(AHS_REG_ID, v, err);
  check(!err && v == AHS_ID_VALUE, $sformatf("ID after sort reset 0x%08x err %0d", v, err));
  reg_expect(AHS_REG_LATENESS, lateness_limit(), 32'h3FF, "LATENESS after sort reset");
  set_lateness(750);
  check(run_active === 1'b1, "sort-domain reset alone ended the run");
  #(longint'(12) * 1000000);

  // Long reset: run_cmd_ready low from the fourth link edge after the pin falls
  @(negedge sort_clk);
  fork
    sort_reset_pulse(3000000);
    begin
      repeat (3) @(posedge link_clk);
      repeat (20) begin
        @(posedge link_clk);
        check(run_cmd_ready !== 1'b1, "run_cmd_ready high 3 link clocks after the sort reset pin fell");
      end
    end
  join
  t_rise = $time;

  // First cycle after the reset: a link register through the bridge; PSLVERR
  // is allowed only up to 16 link clocks after the pin rose
  do begin
    u_apb.apb_read(AHS_REG_LINK_ENABLE, v, err);
    if (err) check($time - t_rise <= 17 * LINK_PERIOD,
                   $sformatf("link register PSLVERR %0d ns after the sort reset ended", ($time - t_rise) / 1000));
  end while (err && $time - t_rise < 40 * LINK_PERIOD);
  check(!err && v == (1 << LINKS) - 1, $sformatf("LINK_ENABLE after sort reset 0x%08x err %0d", v, err));
  set_lateness(750);
  #(longint'(12) * 1000000);
  quiesce();
  drain_run();
  run_model();
  check_stats(1'b0);
endtask

task automatic test_reset_link();
  bit [31:0] v;
  bit        err;
  longint    k;
  longint    t_rise;
  longint    t_fall;
  bring_up(750);
  traffic(25.0, 250);
  #(longint'(12) * 1000000);

  // Link-domain reset alone ends the run and flushes the ring; a command is
  // offered from the first cycle after the pin rises
  @(negedge link_clk);
  link_reset_pulse(500);
  t_rise = $time;
  run_command(AHS_CMD_TS_RESET, k);
  check(link_edge_time(k) - t_rise <= 17 * LINK_PERIOD,
        $sformatf("first command after a link reset taken %0d link clocks after the pin rose",
                  (link_edge_time(k) - t_rise) / LINK_PERIOD));
  check(run_active === 1'b0, "run_active set after a link-domain reset");
  wait_cmd_done();
  wait_stream_quiet();
  lock_links();
  run_command(AHS_CMD_RUN_START, k);
  wait_cmd_done();
  #(longint'(12) * 1000000);

  // Link domain held in reset: an access started at the fall ends with
  // PSLVERR within 4 access cycles, one started once STATUS bit 3 is set in
  // the first access cycle
  @(negedge sort_clk);
  link_rst_n = 1'b0;
  link_reset_on.push_back($time);
  t_fall = $time;
  u_apb.apb_read(AHS_REG_LINK_ENABLE, v, err);
  check(err, "link register read answered OKAY when the link reset pin fell");
  check(u_apb.last_cycles <= 4, $sformatf("PSLVERR came after %0d access cycles, expected at most 4",
                                         u_apb.last_cycles));
  reg_expect(AHS_REG_STATUS, 32'h8, 32'h8, "STATUS bit 3 during link reset");
  u_apb.apb_read(AHS_REG_LINK_ENABLE, v, err);
  check(err && u_apb.last_cycles == 1, $sformatf("link register read in reset: PSLVERR %0d after %0d cycles",
                                                err, u_apb.last_cycles));
  u_apb.apb_write(AHS_REG_LINK_ENABLE, 32'h0, err);
  check(err && u_apb.last_cycles == 1, $sformatf("link register write in reset: PSLVERR %0d after %0d cycles",
                                                err, u_apb.last_cycles));
  #(longint'(1) * 1000000);
  @(negedge link_clk);
  link_rst_n = 1'b1;
  link_reset_off.push_back($time);
  epoch_new(link_edge_at($time) + 3, 1'b0, 1'b0);
  t_rise = $time;

  // Access in the first cycle after the reset; PSLVERR only within the bound
  do begin
    u_apb.apb_read(AHS_REG_LINK_ENABLE, v, err);
    if (err) check($time - t_rise <= 17 * LINK_PERIOD,
                   $sformatf("link register PSLVERR %0d ns after the link reset ended", ($time - t_rise) / 1000));
  end while (err && $time - t_rise < 40 * LINK_PERIOD);
  check(!err && v == (1 << LINKS) - 1, $sformatf("LINK_ENABLE after link reset 0x%08x err %0d (write in reset must not act)",
                                                 v, err));
  run_command(AHS_CMD_TS_RESET, k);
  wait_cmd_done();
  lock_links();
  run_command(AHS_CMD_RUN_START, k);
  wait_cmd_done();
  #(longint'(8) * 1000000);
  quiesce();
  drain_run();
  run_model();
endtask

// ============================================================================
// (i) Corner cases
// ============================================================================
task automatic inject(input int link, input int t_true, input byte col, input byte row, input int tot = 1);
  hit_rec_t h;
  h.link   = link;
  h.epoch  = epoch_now();
  h.t_true = t_true;
  h.frame  = -1;
  h.column = col;
  h.row    = row;
  h.tot    = 5'(tot);
  h.ts     = 11'(t_true);
  hit_log.push_back(h);
  inject_q.push_back(hit_log.size() - 1);
endtask

function automatic longint r_now();
  return link_edge_at($time) - epoch_start[epoch_now()];
endfunction

task automatic test_corners();
  longint r;
  int     b;
  int     bank_links;
  int     quota_used;
  bring_up(750);

  // Hits straddling the 11-bit wrap: wait until R is just past 2048
  while (r_now() < 2048 + 6) @(negedge link_clk);
  for (int i = 0; i < 8; i++) inject(1, 2044 + i, 8'(i), 8'h22);
  bfm_flush[1] = 1'b1;
  wait_links_idle();
  while (r_now() < 4096 + 3) @(negedge link_clk);
  for (int i = 0; i < 6; i++) inject(2, 4093 + i, 8'(i), 8'h33);
  bfm_flush[2] = 1'b1;
  wait_links_idle();

  // Hits meeting their bucket's close: last byte near 4 (B + 1) + L
  for (int d = -40; d <= 8; d += 4) begin
    r = r_now();
    b = int'((r + 10 - cfg_lateness) >>> 2);
    // frame of one hit takes 9 bytes; its last byte lands about r + 10
    inject(3, 4 * b + 1, 8'(d + 64), 8'h44);
    inject(3, 4 * b + 3 + d, 8'(d + 64), 8'h45);
    bfm_flush[3] = 1'b1;
    wait_links_idle();
  end

  // Quota and a full bank together on bank 0. With one link in the bank the
  // quota is SLOTS and the hit after SLOTS meets both limits; with more links
  // each sends the quota and the last one hit more, so the bank overflows and
  // the last hit meets both.
  bank_links = 0;
  for (int l = 0; l < LINKS; l += BANKS) bank_links++;
  quota_used = (bank_links == 1) ? SLOTS : (SLOTS * 3) / 4;
  set_quota(quota_used);
  r = r_now();
  for (int l = 0; l < LINKS; l += BANKS) begin
    for (int i = 0; i < quota_used + ((l + BANKS >= LINKS) ? 1 : 0); i++) inject(l, int'(r) - 4, 8'(i), 8'(8'h50 + l));
  end
  for (int l = 0; l < LINKS; l++) bfm_flush[l] = 1'b1;
  wait_links_idle();
  repeat (cfg_lateness + 100) @(posedge link_clk);
  quiesce();
  drain_run();
  run_model();
  check(trailer_sum[4] == 1, $sformatf("quota drops %0d in the quota and full bank case, expected 1", trailer_sum[4]));
  check(trailer_sum[5] == longint'(bank_links * quota_used - SLOTS),
        $sformatf("overflow drops %0d in the quota and full bank case, expected %0d", trailer_sum[5],
                  bank_links * quota_used - SLOTS));
  check_stats();
endtask

// A timestamp far ahead aliasing onto an unread bucket while the output stalls
task automatic test_alias();
  bring_up(750);
  cfg_backpressure = 1'b1;
  traffic(5.0, 100);
  #(longint'(5) * 1000000);
  axis_stall = 1'b1;
  observe_read_seq();
  // read pointer now trails; wait until it trails by more than 70 buckets
  #(longint'(4) * 1000000);
  observe_read_seq();
  for (int i = 0; i < 8; i++) inject(5, int'(r_now()) + 12, 8'(i), 8'h66);
  send_injected(5);
  #(longint'(1) * 1000000);
  observe_read_seq();
  axis_stall = 1'b0;
  #(longint'(5) * 1000000);
  quiesce();
  drain_run();
  run_model();
  check(trailer_sum[3] >= 8, $sformatf("aliasing hits: %0d early drops, expected at least 8", trailer_sum[3]));
endtask

// ============================================================================
// (j) Registers
// ============================================================================
task automatic test_regs();
  bit [31:0] v;
  int        lb;
  int        link_edges;
  defaults();
  reset_all();

  // reset_all returns 8 link clocks after the later pin rose
  link_edges = 8;
  fork
    forever @(posedge link_clk) link_edges++;
  join_none

  // Reset values
  reg_expect(AHS_REG_ID, AHS_ID_VALUE, '1, "ID");
  lb = 0;
  while ((1 << lb) < BUCKETS) lb++;
  v = LINKS | (2 << 8) | (lb << 16);
  lb = 0;
  while ((1 << lb) < SLOTS) lb++;
  v = v | (lb << 24);
  reg_expect(AHS_REG_BUILD, v, '1, "BUILD");
  reg_expect(AHS_REG_LATENESS, lateness_limit(), '1, "LATENESS reset");
  reg_expect(AHS_REG_QUOTA, SLOTS / 2, '1, "QUOTA reset");
  reg_expect(AHS_REG_RING_FILL, 0, '1, "RING_FILL reset");
  reg_expect(AHS_REG_EPOCH, 0, '1, "EPOCH reset");
  reg_expect(AHS_REG_STAT_CLR_S, 0, '1, "STAT_CLR_S reads");

  // Link-domain registers answer once STATUS bit 3 clears, within 20 link
  // clocks of a release after both resets (section 2.2)
  do begin
    reg_read(AHS_REG_STATUS, v);
  end while (v[3] && link_edges < 64);
  disable fork;
  check(!v[3] && link_edges <= 20,
        $sformatf("link-domain registers ready %0d link clocks after the reset", link_edges));
  reg_expect(AHS_REG_LINK_ENABLE, (1 << LINKS) - 1, '1, "LINK_ENABLE reset");
  reg_expect(AHS_REG_LOCK_CFG, 32'h432, '1, "LOCK_CFG reset");
  reg_expect(AHS_REG_EPOCH_EXPECT, 0, '1, "EPOCH_EXPECT reset");
  reg_expect(AHS_REG_RUN_STATUS, 0, '1, "RUN_STATUS reset");
  reg_expect(AHS_REG_OFFSET, 0, '1, "OFFSET reset");
  reg_expect(AHS_REG_STAT_CLR_L, 0, '1, "STAT_CLR_L reads");
  for (int l = 0; l < LINKS; l++) begin
    reg_expect(12'(AHS_REG_RANGE_BASE + 8 * l), 32'hFF00, '1, $sformatf("COL_RANGE[%0d]", l));
    reg_expect(12'(AHS_REG_RANGE_BASE + 8 * l + 4), 32'hFF00, '1, $sformatf("ROW_RANGE[%0d]", l));
    reg_expect(12'(AHS_REG_MASK_BASE + 64 * l + 4 * (l % 16)), 0, '1, $sformatf("MASK[%0d]", l));
    reg_expect(12'(AHS_REG_STAT_BASE + 64 * l), 0, '1, $sformatf("STAT[%0d][0]", l));
    reg_expect(12'(AHS_REG_STAT_BASE + 64 * l + 60), 0, '1, $sformatf("STAT[%0d][15]", l));
  end

  // TICK counts link clocks
  begin
    bit [31:0] t0, t1;
    reg_read(AHS_REG_TICK, t0);
    #(longint'(1) * 1000000);
    reg_read(AHS_REG_TICK, t1);
    check(t1 - t0 >= 120 && t1 - t0 <= 135, $sformatf("TICK advanced %0d in 1 us", t1 - t0));
  end

  // RW with clamping
  reg_write(AHS_REG_LATENESS, 32'h3FF);
  reg_expect(AHS_REG_LATENESS, lateness_limit(), '1, "LATENESS clamped");
  reg_write(AHS_REG_LATENESS, 100);
  reg_expect(AHS_REG_LATENESS, 100, '1, "LATENESS");
  reg_write(AHS_REG_QUOTA, 0);
  reg_expect(AHS_REG_QUOTA, 1, '1, "QUOTA clamped low");
  reg_write(AHS_REG_QUOTA, 127);
  reg_expect(AHS_REG_QUOTA, SLOTS, '1, "QUOTA clamped high");
  reg_write(AHS_REG_LOCK_CFG, 32'h0);
  reg_expect(AHS_REG_LOCK_CFG, 32'h111, '1, "LOCK_CFG clamped low");
  reg_write(AHS_REG_LOCK_CFG, 32'hFFF);
  reg_expect(AHS_REG_LOCK_CFG, 32'hF74, '1, "LOCK_CFG clamped high");
  reg_write(AHS_REG_LOCK_CFG, 32'h432);
  reg_write(12'(AHS_REG_RANGE_BASE + 8), 32'hC020);
  reg_expect(12'(AHS_REG_RANGE_BASE + 8), 32'hC020, '1, "COL_RANGE[1]");
  reg_write(12'(AHS_REG_MASK_BASE + 64 + 12), 32'h1_ABCD);
  reg_expect(12'(AHS_REG_MASK_BASE + 64 + 12), 32'h1_ABCD, '1, "MASK[1][3]");

  // Byte strobes
  reg_write(12'(AHS_REG_RANGE_BASE + 12), 32'h0000_7711, 1'b0, 4'b0001);
  reg_expect(12'(AHS_REG_RANGE_BASE + 12), 32'hFF11, '1, "ROW_RANGE[1] after a byte write");
  reg_write(AHS_REG_LATENESS, 32'h0000_0211, 1'b0, 4'b0010);
  reg_expect(AHS_REG_LATENESS, 32'h264, '1, "LATENESS after a byte 1 write");
  reg_write(AHS_REG_LATENESS, 32'h0000_0311, 1'b0, 4'b0001);
  reg_expect(AHS_REG_LATENESS, 32'h211, '1, "LATENESS after a byte 0 write");
  reg_write(AHS_REG_EPOCH_EXPECT, 32'h5, 1'b0, 4'b0001);
  reg_expect(AHS_REG_EPOCH_EXPECT, 32'h5, '1, "EPOCH_EXPECT");
  reg_write(AHS_REG_EPOCH_EXPECT, 32'h0);

  // Address bits 1:0 ignored
  reg_expect(12'(AHS_REG_ID + 3), AHS_ID_VALUE, '1, "ID at byte address 3");

  // Read-only writes ignored with OKAY
  reg_write(AHS_REG_ID, 32'h0);
  reg_expect(AHS_REG_ID, AHS_ID_VALUE, '1, "ID after a write");
  reg_write(AHS_REG_LOCK_STATE, 32'hFFFF);
  reg_write(AHS_REG_STAT_BASE, 32'h1234);
  reg_expect(AHS_REG_STAT_BASE, 0, '1, "STAT[0][0] after a write");

  // Unmapped addresses
  begin
    bit [11:0] bad[$];
    bad.push_back(12'h028);
    bad.push_back(12'h0FC);
    bad.push_back(12'h124);
    bad.push_back(12'h1FC);
    bad.push_back(12'h300);
    if (LINKS < 16) begin
      bad.push_back(12'(AHS_REG_RANGE_BASE + 8 * LINKS));
      bad.push_back(12'(AHS_REG_MASK_BASE + 64 * LINKS));
      bad.push_back(12'(AHS_REG_STAT_BASE + 64 * LINKS));
      bad.push_back(12'(AHS_REG_STAT_BASE + 64 * LINKS + 40));
    end
    foreach (bad[i]) begin
      reg_read(bad[i], v, 1'b1);
      check(v == 0, $sformatf("unmapped read 0x%03x returned 0x%08x", bad[i], v));
      reg_write(bad[i], 32'hFFFF_FFFF, 1'b1);
    end
  end

  // Sort-domain timing: write in the first access cycle, read in the second
  reg_write(AHS_REG_QUOTA, 4);
  check(u_apb.last_cycles == 1, $sformatf("sort register write took %0d access cycles", u_apb.last_cycles));
  reg_read(AHS_REG_QUOTA, v);
  check(u_apb.last_cycles == 2, $sformatf("sort register read took %0d access cycles", u_apb.last_cycles));
endtask

`include "ahs_tests_more.svh"
`include "ahs_tests_wrap.svh"
`include "ahs_tests_reset.svh"
`include "ahs_tests_cover.svh"
`include "ahs_tests_ctrl.svh"
`include "ahs_tests_epoch.svh"
`include "ahs_tests_seq.svh"
`include "ahs_tests_resync.svh"

// ============================================================================
// Test selection
// ============================================================================
task automatic run_test(input string name);
  case (name)
    "smoke":      test_smoke();
    "uc1":        test_uc1(1.0, 1'b0, 54);
    "uc1_bp":     test_uc1(0.6, 1'b0, 50);
    "latency":    test_uc1(1.0, 1'b1, 70);
    "long_bp":    test_long_bp();
    "run_ctrl":   test_run_ctrl();
    "uc2":        test_uc2();
    "faults":     test_faults();
    "reset_sort": test_reset_sort();
    "reset_link": test_reset_link();
    "corners":    test_corners();
    "alias":      test_alias();
    "regs":       test_regs();
    "epoch_align": test_epoch_align();
    "barrier_busy": test_barrier_busy();
    "unlock_run": test_unlock_run();
    "skip_hold": test_skip_hold();
    "latency_aligned": test_latency_aligned();
    "two_ts_reset_bp": test_two_ts_reset_bp();
    "wrap31": test_wrap31();
    "wrap32": test_wrap32();
    "wrap_sort_reset": test_wrap_sort_reset();
    "reset_link_held": test_reset_link_held();
    "filters": test_filters();
    "unwrap_race": test_unwrap_race();
    "time_invalid": test_time_invalid();
    "reset_first_cycle": test_reset_first_cycle();
    "lock_verify": test_lock_verify();
    "reset_sort_drain": test_reset_sort_drain();
    "stat_clear": test_stat_clear();
    "link_enable": test_link_enable();
    "close_race": test_close_race();
    "reset_link_barrier": test_reset_link_barrier();
    "stat_clear_run": test_stat_clear_run();
    "enable_idle": test_enable_idle();
    "lock_cfg": test_lock_cfg();
    "six_ts_reset": test_six_ts_reset();
    "ts_reset_burst": test_ts_reset_burst();
    "close_burst": test_close_burst();
    "ts_reset_cancel": test_ts_reset_cancel();
    "lateness_full": test_full_lateness(1'b1);
    "skip_no_target": test_full_lateness(1'b0);
    "token_wait": test_token_wait();
    "start_after_reset": test_start_after_reset();
    "reset_sort_overflow": test_reset_sort_overflow();
    "resync_hold": test_resync_hold();
    "reset_sort_twice": test_reset_sort_twice();
    "reset_near_lateness": test_reset_near_lateness();
    default: begin
      check(1'b0, {"unknown test ", name});
    end
  endcase
endtask
