// ============================================================================
// ahs_tests_ctrl.svh : statistics clears, link enable, lock and epochs
// ============================================================================

// ============================================================================
// Helpers
// ============================================================================
// Statistics of every link against the model, except the links in skip. The
// links in no_symbol are checked without SYMBOL.
task automatic check_stats_some(input bit [15:0] skip, input bit [15:0] no_symbol = '0);
  bit [31:0] v[16];
  longint    fwd;
  longint    sort_sum;
  for (int l = 0; l < LINKS; l++) begin
    if (skip[l]) continue;
    for (int c = 0; c < 16; c++) reg_read(12'(AHS_REG_STAT_BASE + 64 * l + 4 * c), v[c]);
    sort_sum = 0;
    for (int c = 9; c < 16; c++) sort_sum += v[c];
    fwd = longint'(v[0]) - v[1] - v[2] - v[3] - v[4];
    check(fwd == sort_sum, $sformatf("link %0d: HITS_IN %0d - link drops = %0d, sort counters sum %0d", l, v[0],
                                     fwd, sort_sum));
    if (link_known[l]) begin
      for (int c = 0; c < 9; c++) begin
        if (c == 6) continue;
        check(v[c] >= link_lo[l][c] && v[c] <= link_hi[l][c],
              $sformatf("link %0d counter %0d is %0d, model %0d to %0d", l, c, v[c], link_lo[l][c],
                        link_hi[l][c]));
      end
      if (!no_symbol[l])
        check(longint'(v[6]) == bfm_symbols[l] - symbols_at_clear[l],
              $sformatf("link %0d SYMBOL %0d, sent %0d", l, v[6], bfm_symbols[l] - symbols_at_clear[l]));
    end
    check(longint'(v[15]) == out_per_link_rst[l], $sformatf("link %0d STORED %0d, output %0d", l, v[15],
                                                            out_per_link_rst[l]));
    for (int c = 9; c < 15; c++) begin
      check(v[c] >= sort_lo[l][c-9] && v[c] <= sort_hi[l][c-9],
            $sformatf("link %0d counter %0d is %0d, model %0d to %0d", l, c, v[c], sort_lo[l][c-9],
                      sort_hi[l][c-9]));
    end
  end
endtask

// Symbol errors on idle bytes, forced on the link model's error pin
bit [15:0] symbol_force = '0;

for (genvar l = 0; l < LINKS; l++) begin : g_symbol_force
  always @(symbol_force[l]) begin
    if (symbol_force[l]) force g_link[l].u_bfm.phy_code_err = 1'b1;
    else release g_link[l].u_bfm.phy_code_err;
  end
end

// Errors on exactly count bytes of the given links. The release comes just
// after the last sampling edge, and the link model drives the pin low again
// at the next falling edge.
task automatic symbol_run(input bit [15:0] links, input int count, output longint first_edge);
  @(negedge link_clk);
  first_edge   = link_edge_at($time) + 1;
  symbol_force = links;
  repeat (count) @(posedge link_clk);
  #1;
  symbol_force = '0;
endtask

// Empty frames on the given links until each reports LOCKED
task automatic relock(input bit [15:0] links, input int frames);
  bit busy;
  int waited;
  for (int l = 0; l < LINKS; l++) if (links[l]) bfm_empty_frames[l] = frames;
  waited = 0;
  do begin
    @(posedge link_clk);
    busy = 1'b0;
    for (int l = 0; l < LINKS; l++) if (links[l] && (bfm_empty_frames[l] > 0 || bfm_busy_now[l])) busy = 1'b1;
    waited++;
  end while (busy && waited < 10000);
  check(!busy, "link BFMs did not send their lock frames");
  for (int l = 0; l < LINKS; l++) if (links[l]) expect_locked(l, 1'b1, "relock after a symbol-error run");
endtask

// Hits of the link that can make a count between link edges first and last,
// whether a hit is counted at its own last byte or at the end of its frame
function automatic longint hits_between(input int link, input longint first, input longint last);
  longint n;
  longint hit_end;
  n = 0;
  foreach (frame_log[i]) begin
    if (frame_log[i].link != link) continue;
    if (frame_log[i].last_edge >= first && frame_log[i].last_edge <= last) begin
      n += frame_log[i].parsed;
      continue;
    end
    for (int h = 0; h < frame_log[i].parsed; h++) begin
      hit_end = frame_log[i].comma_edge + 2 + 4 * (h + 1);
      if (hit_end >= first && hit_end <= last) n++;
    end
  end
  return n;
endfunction

function automatic longint hits_ending(input int link, input longint first, input longint last);
  longint n;
  n = 0;
  foreach (frame_log[i]) begin
    if (frame_log[i].link == link && frame_log[i].last_edge >= first && frame_log[i].last_edge <= last)
      n += frame_log[i].parsed;
  end
  return n;
endfunction

function automatic longint hits_after(input int link, input longint first);
  longint n;
  n = 0;
  foreach (frame_log[i]) if (frame_log[i].link == link && frame_log[i].comma_edge > first) n += frame_log[i].parsed;
  return n;
endfunction

// ============================================================================
// Statistics cleared while traffic runs
// ============================================================================
// Links 1 and 2 drop every hit as range, and their RANGE counters are read
// and cleared through STAT_CLR_S at 96 sort clock phases. Links 4 and 5 are
// read and cleared through STAT_CLR_L the same way for HITS_IN. The sum of
// the values read just before each clear and the final value must lie
// between the total count and the total less the events that can fall
// between the read and the clear. Links 6 and 7 are cleared inside runs of
// symbol errors on every byte, so the clear always meets an event, while
// link 8 takes the same runs uncleared.
task automatic test_stat_clear_run();
  longint    start_edge;
  longint    sum[16];
  longint    slack[16];
  longint    t_read[16];
  longint    t_write;
  longint    first;
  longint    total;
  bit [31:0] v;
  bit [31:0] drops[5];
  longint    symbol[16];
  longint    loss[16];
  longint    symbol_ref;
  longint    loss_ref;
  longint    count;
  int        offsets[$];
  int        edges_after;
  int        edges_before;
  longint    t_start;
  longint    t_end;
  localparam int RUN_BYTES = 48;

  bring_up(750);
  set_ranges(1, 8'hFF, 8'h00, 8'h00, 8'hFF);
  set_ranges(2, 8'hFF, 8'h00, 8'h00, 8'hFF);
  start_edge = last_cmd_edge;
  for (int l = 0; l < 16; l++) begin
    sum[l]   = 0;
    slack[l] = 0;
  end
  traffic(25.0, 250);
  for (int l = 6; l <= 8; l++) bfm_gen[l] = 1'b0;
  #(longint'(3) * 1000000);

  // Sort-domain clears swept over sort clock phases. A range drop is counted
  // some sort clocks after its frame ends, so the hits of frames that end up
  // to 20 link clocks before the read bound the counts the clear can take.
  for (int i = 0; i < 96; i++) begin
    repeat (i % 17) @(posedge sort_clk);
    for (int l = 1; l <= 2; l++) begin
      reg_read(12'(AHS_REG_STAT_BASE + 64 * l + 4 * AHS_STAT_RANGE), v);
      t_read[l] = $time;
      sum[l] += v;
    end
    reg_write(AHS_REG_STAT_CLR_S, 32'h6);
    t_write = $time;
    for (int l = 1; l <= 2; l++) slack[l] += hits_ending(l, link_edge_at(t_read[l]) - 21, link_edge_at(t_write) + 1);
  end

  // Link-domain clears swept the same way, one link at a time
  for (int i = 0; i < 48; i++) begin
    repeat (i % 13) @(posedge sort_clk);
    for (int l = 4; l <= 5; l++) begin
      t_read[l] = $time;
      reg_read(12'(AHS_REG_STAT_BASE + 64 * l + 4 * AHS_STAT_HITS_IN), v);
      sum[l] += v;
      reg_write(AHS_REG_STAT_CLR_L, 32'(1) << l);
      t_write = $time;
      slack[l] += hits_between(l, link_edge_at(t_read[l]) - 6, link_edge_at(t_write) + 2);
    end
  end

  // Clears inside runs of symbol errors, from before the run to after it
  offsets = '{-24, 0, 1, 2, 3, 4, 5, 11, 17, 26, 38, 70};
  foreach (offsets[i]) begin
    relock(16'h01C0, 3);
    link_stat(8, AHS_STAT_SYMBOL, symbol_ref);
    link_stat(8, AHS_STAT_LOCK_LOSS, loss_ref);
    fork
      begin
        repeat (24) @(posedge link_clk);
        symbol_run(16'h01C0, RUN_BYTES, first);
      end
      begin
        repeat (24 + offsets[i]) @(posedge link_clk);
        t_start = $time;
        reg_write(AHS_REG_STAT_CLR_L, 32'hC0);
        t_end = $time;
      end
    join
    repeat (8) @(posedge link_clk);
    for (int l = 6; l <= 7; l++) begin
      link_stat(l, AHS_STAT_SYMBOL, symbol[l]);
      link_stat(l, AHS_STAT_LOCK_LOSS, loss[l]);
    end
    link_stat(8, AHS_STAT_SYMBOL, count);
    check(count - symbol_ref == RUN_BYTES, $sformatf("link 8 SYMBOL rose by %0d in a run of %0d errors",
                                                    count - symbol_ref, RUN_BYTES));
    link_stat(8, AHS_STAT_LOCK_LOSS, count);
    check(count - loss_ref == 1, $sformatf("link 8 LOCK_LOSS rose by %0d in a run of %0d errors", count - loss_ref,
                                          RUN_BYTES));
    check(symbol[6] == symbol[7] && loss[6] == loss[7],
          $sformatf("clear at offset %0d: SYMBOL %0d and %0d, LOCK_LOSS %0d and %0d on links 6 and 7",
                    offsets[i], symbol[6], symbol[7], loss[6], loss[7]));

    // The clear acts between the APB setup and PREADY; a byte is counted at
    // most four link clocks after it was sampled
    edges_after  = 0;
    edges_before = 0;
    for (longint e = first; e < first + RUN_BYTES; e++) begin
      if (e > link_edge_at(t_end)) edges_after++;
      if (e >= link_edge_at(t_start) - 4) edges_before++;
    end
    check(symbol[6] >= edges_after && symbol[6] <= edges_before,
          $sformatf("clear at offset %0d: SYMBOL %0d after the clear, expected %0d to %0d", offsets[i], symbol[6],
                    edges_after, edges_before));
    check(loss[6] <= 1, $sformatf("clear at offset %0d: LOCK_LOSS %0d", offsets[i], loss[6]));
    if (symbol[6] == RUN_BYTES)
      check(loss[6] == 1, $sformatf("clear before the whole run at offset %0d: LOCK_LOSS %0d", offsets[i], loss[6]));
    if (symbol[6] + 12 <= RUN_BYTES)
      check(loss[6] == 0, $sformatf("clear late in the run at offset %0d: LOCK_LOSS %0d", offsets[i], loss[6]));
    $display("[%0t] clear at offset %0d: SYMBOL %0d, LOCK_LOSS %0d", $time, offsets[i], symbol[6], loss[6]);
  end
  relock(16'h01C0, 3);

  #(longint'(2) * 1000000);
  quiesce();
  drain_run();
  run_model();
  check_stats_some(16'h01F6);

  // RANGE of links 1 and 2 against their forwarded hits
  for (int l = 1; l <= 2; l++) begin
    reg_read(12'(AHS_REG_STAT_BASE + 64 * l + 4 * AHS_STAT_RANGE), v);
    sum[l] += v;
    for (int c = 0; c < 5; c++) reg_read(12'(AHS_REG_STAT_BASE + 64 * l + 4 * c), drops[c]);
    total = longint'(drops[0]) - drops[1] - drops[2] - drops[3] - drops[4];
    check(total == hits_after(l, start_edge) && total > 0,
          $sformatf("link %0d forwarded %0d hits, sent %0d", l, total, hits_after(l, start_edge)));
    $display("[%0t] link %0d RANGE: %0d counted over 96 clears, %0d forwarded, slack %0d", $time, l, sum[l], total,
             slack[l]);
    check(sum[l] <= total && sum[l] >= total - slack[l],
          $sformatf("link %0d RANGE over 96 clears sums to %0d, expected %0d to %0d", l, sum[l], total - slack[l],
                    total));
    for (int c = 9; c < 16; c++) begin
      if (c == AHS_STAT_RANGE) continue;
      reg_read(12'(AHS_REG_STAT_BASE + 64 * l + 4 * c), v);
      check(v == 0, $sformatf("link %0d counter %0d is %0d with every hit out of range", l, c, v));
    end
  end

  // HITS_IN of links 4 and 5 against the hits sent
  for (int l = 4; l <= 5; l++) begin
    reg_read(12'(AHS_REG_STAT_BASE + 64 * l + 4 * AHS_STAT_HITS_IN), v);
    sum[l] += v;
    total = hits_after(l, start_edge);
    $display("[%0t] link %0d HITS_IN: %0d counted over 48 clears, %0d sent, slack %0d", $time, l, sum[l], total,
             slack[l]);
    check(sum[l] <= total && sum[l] >= total - slack[l] && total > 0,
          $sformatf("link %0d HITS_IN over 48 clears sums to %0d, expected %0d to %0d", l, sum[l], total - slack[l],
                    total));
  end
endtask

// ============================================================================
// A link disabled while idle
// ============================================================================
// Links 2 and 3 take the same frames while idle, with crc, counter jump,
// symbol and lock loss faults. Link 3 is disabled, so it stays in HUNT and
// counts nothing, while link 2 counts counters 5 to 8. A TS_RESET with link 3
// disabled must complete, and link 3 must relock once enabled.
task automatic test_enable_idle();
  bit [31:0] idle_counts[9];
  bit [31:0] enabled_counts[9];
  int        idle_events[9];
  bit [31:0] v;
  longint    k;
  bring_up(750);
  traffic(25.0, 250);
  #(longint'(3) * 1000000);
  quiesce();
  drain_run();

  // JUMP, SYMBOL, LOCK_LOSS and CRC_FRAME of link 2 for the frames below
  idle_events = '{0, 0, 0, 0, 0, 1, 17, 1, 1};
  set_link_enable(16'(all_links() & ~32'h8));
  reg_expect(AHS_REG_LINK_ENABLE, all_links() & ~32'h8, all_links(), "LINK_ENABLE after clearing bit 3");
  for (int c = 0; c < 9; c++) reg_read(12'(AHS_REG_STAT_BASE + 64 * 3 + 4 * c), idle_counts[c]);
  for (int c = 5; c < 9; c++) reg_read(12'(AHS_REG_STAT_BASE + 64 * 2 + 4 * c), enabled_counts[c]);
  for (int l = 2; l <= 3; l++) begin
    send_one_frame(l, 2, FAULT_CRC, 8'h71);
    send_one_frame(l, 1, FAULT_JUMP, 8'h72);
    send_one_frame(l, 3, FAULT_SYM, 8'h73);
    send_one_frame(l, 4, FAULT_SYM_RUN, 8'h74);
    send_one_frame(l, 0, FAULT_NONE, 8'h00);
    send_one_frame(l, 0, FAULT_NONE, 8'h00);
    send_one_frame(l, 0, FAULT_NONE, 8'h00);
  end
  for (int c = 5; c < 9; c++) begin
    reg_read(12'(AHS_REG_STAT_BASE + 64 * 2 + 4 * c), v);
    check(v - enabled_counts[c] == idle_events[c], $sformatf("idle link 2 counter %0d rose by %0d, expected %0d", c,
                                                              v - enabled_counts[c], idle_events[c]));
  end
  expect_locked(3, 1'b0, "disabled link 3 after good frames");
  expect_locked(2, 1'b1, "link 2 after its faults and good frames");
  for (int c = 0; c < 9; c++) begin
    reg_read(12'(AHS_REG_STAT_BASE + 64 * 3 + 4 * c), v);
    check(v == idle_counts[c], $sformatf("disabled link 3 counter %0d moved from %0d to %0d", c, idle_counts[c], v));
  end

  // Every receiver writes its marker, enabled or not
  command_bounded(AHS_CMD_TS_RESET, 1000, k);
  reg_expect(AHS_REG_EPOCH, 32'd2, 32'hFF, "EPOCH after a TS_RESET with link 3 disabled");

  set_link_enable(16'(all_links()));
  lock_links();
  expect_locked(3, 1'b1, "link 3 enabled again");
  run_command(AHS_CMD_RUN_START, k);
  wait_cmd_done();
  traffic(25.0, 250);
  #(longint'(4) * 1000000);
  quiesce();
  drain_run();
  run_model();
  check_stats_some(16'h0000, 16'h0008);
endtask

// ============================================================================
// Lock with LOCK_FRAMES 4 and SYM_RUN 15
// ============================================================================
// Links 5 and 6 lose lock to 16 symbol errors, then see a crc or a code frame
// in VERIFY and need four fresh good frames. Link 7 takes symbol-error runs of
// 14, 15 and 40 bytes on idle commas.
task automatic test_lock_cfg();
  longint    symbol0;
  longint    loss0;
  longint    count;
  bit [31:0] v;
  longint    first;
  int        runs[3];
  int        losses[3];
  defaults();
  reset_all();
  set_lateness(750);
  // wait out the link-side release before a link register write
  repeat (24) @(posedge link_clk);
  reg_write(AHS_REG_LOCK_CFG, 32'hF34);
  reg_expect(AHS_REG_LOCK_CFG, 32'hF34, '1, "LOCK_CFG");
  cfg_lock_frames = 4;
  lock_links(5);
  for (int l = 0; l < LINKS; l++) expect_locked(l, 1'b1, "after five good frames");
  start_run();

  // Crc frame in VERIFY
  send_one_frame(5, 4, FAULT_SYM_RUN, 8'h51);
  expect_locked(5, 1'b0, "after 16 symbol errors with SYM_RUN 15");
  link_stat(5, AHS_STAT_LOCK_LOSS, count);
  check(count == 1, $sformatf("link 5 LOCK_LOSS %0d after one run of 16 errors", count));
  link_stat(5, AHS_STAT_SYMBOL, count);
  check(count == 16, $sformatf("link 5 SYMBOL %0d after one run of 16 errors", count));
  send_one_frame(5, 1, FAULT_NONE, 8'h52);
  send_one_frame(5, 1, FAULT_CRC, 8'h53);
  for (int i = 0; i < 3; i++) send_one_frame(5, 1, FAULT_NONE, 8'h54);
  expect_locked(5, 1'b0, "three good frames after a crc frame in VERIFY");
  send_one_frame(5, 1, FAULT_NONE, 8'h55);
  expect_locked(5, 1'b1, "four good frames after a crc frame in VERIFY");

  // Code frames in VERIFY, one truncated and one after three good frames
  send_one_frame(6, 4, FAULT_SYM_RUN, 8'h61);
  expect_locked(6, 1'b0, "after 16 symbol errors with SYM_RUN 15");
  send_one_frame(6, 1, FAULT_NONE, 8'h62);
  send_one_frame(6, 3, FAULT_TRUNC, 8'h63);
  for (int i = 0; i < 3; i++) send_one_frame(6, 1, FAULT_NONE, 8'h64);
  send_one_frame(6, 2, FAULT_SYM, 8'h65);
  for (int i = 0; i < 3; i++) send_one_frame(6, 1, FAULT_NONE, 8'h66);
  expect_locked(6, 1'b0, "three good frames after a code frame in VERIFY");
  send_one_frame(6, 1, FAULT_NONE, 8'h67);
  expect_locked(6, 1'b1, "four good frames after a code frame in VERIFY");

  // Runs on idle bytes below, at and above SYM_RUN
  runs   = '{14, 15, 40};
  losses = '{0, 1, 1};
  foreach (runs[i]) begin
    link_stat(7, AHS_STAT_SYMBOL, symbol0);
    link_stat(7, AHS_STAT_LOCK_LOSS, loss0);
    symbol_run(16'h0080, runs[i], first);
    expect_locked(7, 1'(1 - losses[i]), $sformatf("after a run of %0d symbol errors", runs[i]));
    link_stat(7, AHS_STAT_SYMBOL, count);
    check(count - symbol0 == runs[i], $sformatf("link 7 SYMBOL rose by %0d in a run of %0d", count - symbol0,
                                                runs[i]));
    link_stat(7, AHS_STAT_LOCK_LOSS, count);
    check(count - loss0 == losses[i], $sformatf("link 7 LOCK_LOSS rose by %0d in a run of %0d, expected %0d",
                                                count - loss0, runs[i], losses[i]));
    relock(16'h0080, 4);
  end

  traffic(25.0, 250);
  bfm_gen[7] = 1'b0;
  #(longint'(4) * 1000000);
  quiesce();
  drain_run();
  run_model();
  check_stats_some(16'h0080);
endtask

// ============================================================================
// Six timestamp resets with the output stalled
// ============================================================================
// Epochs 1 to 4 take hits and close them at their TS_RESET flush while the
// output is stalled. Epoch 5 takes no hit and lasts under L + 32 ticks, so it
// closes no bucket and takes no place. Epoch 6 takes hits, and the TS_RESET
// that would start epoch 7 finds five epochs with closed buckets unread, so
// it must wait until epoch 1 has been read.
task automatic epoch_hits(input int span_ticks);
  longint r;
  r = r_now();
  for (int l = 0; l < 4; l++) begin
    for (int i = 0; i < 6; i++) inject(l, int'(r) - 4 - (i * span_ticks) / 6, 8'(8'h10 * l + i), 8'(epoch_now()));
  end
  for (int l = 0; l < 4; l++) bfm_flush[l] = 1'b1;
  wait_links_idle();
endtask

task automatic test_six_ts_reset();
  longint     k;
  longint     k_prev;
  longint     t_ready;
  longint     t_epoch1_done;
  int         waited;
  int         worst;
  int         seen[$];
  int         expect_seen[$];
  bit         ok;
  slice_rec_t sl;
  slice_rec_t prev;

  bring_up(750);
  cfg_backpressure = 1'b1;
  axis_stall = 1'b1;
  worst = 0;

  // Epochs 1 to 4, then an empty epoch 5
  for (int e = 1; e <= 5; e++) begin
    if (e < 5) begin
      while (r_now() < 120) @(negedge link_clk);
      epoch_hits(100);
    end
    run_command(AHS_CMD_TS_RESET, k);
    waited = 0;
    while (run_cmd_ready !== 1'b1 && waited < 1000) begin
      @(posedge link_clk);
      waited++;
    end
    check(run_cmd_ready === 1'b1, $sformatf("TS_RESET %0d pending %0d link clocks with %0d epochs placed", e,
                                            waited, (e < 5) ? e : 4));
    if (waited > worst) worst = waited;
    if (e == 5) check(k - k_prev < cfg_lateness + 32, $sformatf("epoch 5 lasted %0d ticks", k - k_prev));
    k_prev = k;
  end
  reg_expect(AHS_REG_EPOCH, 32'd6, 32'hFF, "EPOCH after five TS_RESETs");

  // Epoch 6 takes the fifth place, so the next TS_RESET must wait
  while (r_now() < 120) @(negedge link_clk);
  epoch_hits(100);
  check(2 * worst < 500, $sformatf("a TS_RESET with places free took %0d link clocks", worst));
  run_command(AHS_CMD_TS_RESET, k);
  waited = 0;
  while (run_cmd_ready !== 1'b1 && waited < 500) begin
    @(posedge link_clk);
    waited++;
  end
  check(run_cmd_ready !== 1'b1, $sformatf("TS_RESET with five epochs unread done after %0d link clocks", waited));
  reg_expect(AHS_REG_EPOCH, 32'd6, 32'hFF, "EPOCH while the sixth TS_RESET waits");

  // Reading epoch 1 frees its place
  axis_stall = 1'b0;
  waited = 0;
  while (run_cmd_ready !== 1'b1 && waited < 20000) begin
    @(posedge link_clk);
    waited++;
  end
  t_ready = $time;
  check(run_cmd_ready === 1'b1, "the sixth TS_RESET never completed after the output was released");
  $display("[%0t] TS_RESET with a free place done in at most %0d link clocks, the waiting one %0d after release",
           $time, worst, waited);
  reg_expect(AHS_REG_EPOCH, 32'd7, 32'hFF, "EPOCH after six TS_RESETs");

  while (r_now() < 120) @(negedge link_clk);
  epoch_hits(100);
  #(longint'(2) * 1000000);
  quiesce();
  drain_run();
  run_model();
  check_stats();

  // The waiting barrier ended only after the last slice of epoch 1
  t_epoch1_done = -1;
  foreach (slice_log[i]) if (slice_log[i].epoch_hdr == 1) t_epoch1_done = slice_log[i].t_trailer;
  check(t_epoch1_done > 0 && t_epoch1_done < t_ready,
        $sformatf("sixth TS_RESET done at %0t, last slice of epoch 1 accepted at %0t", t_ready, t_epoch1_done));

  // Header epochs 1, 2, 3, 4, 6, 7 with B from 0 and Q without a gap
  foreach (slice_log[i]) begin
    sl = slice_log[i];
    if (i == 0) begin
      check(sl.b == 0 && sl.epoch_hdr == 1, $sformatf("first slice epoch %0d B %0d", sl.epoch_hdr, sl.b));
      seen.push_back(sl.epoch_hdr);
    end else if (sl.epoch_hdr == prev.epoch_hdr) begin
      check(sl.b == prev.b + 1 && sl.skipped == 0 && sl.q == prev.q + 1,
            $sformatf("epoch %0d: slice B %0d Q %0d after B %0d Q %0d", sl.epoch_hdr, sl.b, sl.q, prev.b, prev.q));
    end else begin
      check(sl.b == 0 && sl.q == prev.q + 1, $sformatf("epoch %0d starts at B %0d Q %0d after Q %0d", sl.epoch_hdr,
                                                        sl.b, sl.q, prev.q));
      seen.push_back(sl.epoch_hdr);
    end
    prev = sl;
  end
  expect_seen = '{1, 2, 3, 4, 6, 7};
  ok = (seen.size() == expect_seen.size());
  foreach (seen[i]) if (ok && seen[i] != expect_seen[i]) ok = 1'b0;
  check(ok, $sformatf("header epochs seen %p, expected %p", seen, expect_seen));
endtask
