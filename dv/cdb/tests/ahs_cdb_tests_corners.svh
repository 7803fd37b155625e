// ============================================================================
// ahs_cdb_tests_corners.svh : corner cases and test dispatch
// ============================================================================
/*verilator coverage_off*/

// Waits for the given tick on the bus, at a falling edge
task automatic wait_tick(input int tick);
  while (gray_decode(ts_gray[10:0]) != 11'(tick)) @(negedge clk);
endtask

// ============================================================================
// corners: the plan's corner cases, each directed
// ============================================================================
task automatic corner_wrap();
  longint from;
  int     ids[$];
  from = cycle;
  configure(1'b0, 20, 8);
  set_ctrl(1'b1, 1'b0);
  wait_tick(2030);
  for (int i = 0; i < 30; i++) begin
    ids.push_back(u_matrix.inject(tb_rng.range(0, PAIRS - 1), tb_rng.range(1, 12)));
    if (i == 10 || i == 22) u_trigger.at(cycle + set_latency + 3);
    @(negedge clk);
  end
  repeat (300) @(negedge clk);
  drain();
  score_windows(from, cycle, "corner wrap");
endtask

// A hit whose read lands in the clock its tick's ring bit becomes final
// (the end of clock h + LATENCY + WINDOW - 1 for a hit of clock h), and in
// the four clocks on either side. A pair is read in the clock after its
// flag rises when no other pair is pending.
task automatic corner_final();
  longint from;
  from = cycle;
  configure(1'b0, 40, 4);
  set_ctrl(1'b1, 1'b0);
  for (int offset = -4; offset <= 4; offset++) begin
    int id;
    id = u_matrix.inject(offset + 4, set_latency + set_window - 2 + offset);
    u_trigger.at(cycle + set_latency + 1 + (offset & 1));
    repeat (200) @(negedge clk);
    check(hits[id].read_cycle - hits[id].hit_cycle == set_latency + set_window - 1 + offset,
          $sformatf("corner final: %s read %0d clocks from its ring bit's final clock", hit_text(id),
                    hits[id].read_cycle - hits[id].hit_cycle - (set_latency + set_window - 1)));
    check(hits[id].sent_count == 1,
          $sformatf("corner final: %s read at age %0d, sent %0d times", hit_text(id),
                    hits[id].return_cycle - hits[id].hit_cycle, hits[id].sent_count));
  end
  drain();
  score_windows(from, cycle, "corner final");
endtask

task automatic corner_overlap();
  longint from;
  from = cycle;
  configure(1'b0, 100, 8);
  set_ctrl(1'b1, 1'b0);
  hit_rate = 0.5;
  repeat (200) @(negedge clk);
  for (int i = 0; i < 20; i++) begin
    u_trigger.at(cycle + 1);
    u_trigger.at(cycle + 1 + tb_rng.range(1, 7));
    repeat (tb_rng.range(20, 40)) @(negedge clk);
  end
  hit_rate = 0.0;
  drain();
  score_windows(from, cycle, "corner overlap");
endtask

task automatic corner_empty();
  longint value[CNT_N];
  configure(1'b1);
  set_ctrl(1'b1, 1'b1);
  clear_counters();
  for (int i = 0; i < 20; i++) begin
    u_matrix.make_ghost(tb_rng.range(0, PAIRS - 1));
    if (i % 3 == 0) void'(u_matrix.inject(tb_rng.range(0, PAIRS - 1), 1));
    repeat (tb_rng.range(0, 4)) @(negedge clk);
  end
  ghost_rate = 0.05;
  hit_rate   = 0.3;
  repeat (2000) @(negedge clk);
  ghost_rate = 0.0;
  hit_rate   = 0.0;
  drain();
  check_counters("corner empty", value);
  check(value[CNT_EMPTY_READS] >= 20, $sformatf("corner empty: %0d empty reads", value[CNT_EMPTY_READS]));
endtask

// Output FIFO and buffer full together
task automatic corner_both_full();
  longint value[CNT_N];
  configure(1'b1, LATENCY_RESET, WINDOW_RESET, AGE_LIMIT_MAX);
  reg_write(R_FRAME_MAX, 1);
  set_ctrl(1'b1, 1'b1);
  clear_counters();
  eoc_depth = 2;
  hit_rate  = 1.5;
  repeat (2 * DEPTH + 1000) @(negedge clk);
  hit_rate  = 0.0;
  eoc_depth = E_DEPTH;
  drain(400000);
  reg_write(R_FRAME_MAX, FRAME_MAX_RESET);
  check_counters("corner both full", value);

  // The head leaves once it is older than AGE_LIMIT and at most one hit is
  // read per clock, so the buffer holds at most about AGE_LIMIT hits and one
  // of 4,096 never fills.
  if (DEPTH < AGE_LIMIT_MAX) begin
    check(value[CNT_PEAK_LEVEL] == DEPTH, $sformatf("corner both full: buffer peak %0d", value[CNT_PEAK_LEVEL]));
    check(value[CNT_OVERFLOW] > 0, $sformatf("corner both full: overflow %0d", value[CNT_OVERFLOW]));
  end else begin
    $display("corner both full: buffer peak %0d of DEPTH %0d, which the age limit keeps from filling",
             value[CNT_PEAK_LEVEL], DEPTH);
  end
endtask

// A pair enabled after hits waited in it while it was disabled
task automatic corner_pair_wait();
  int word;
  int bit_index;
  int pair;
  int old_ids[$];
  int new_ids[$];
  pair      = tb_rng.range(0, PAIRS - 1);
  word      = pair / 32;
  bit_index = pair % 32;
  configure(1'b1);
  set_ctrl(1'b1, 1'b1);
  reg_write(R_PAIR_ENABLE + 12'(4 * word), ~(32'd1 << bit_index));
  for (int i = 0; i < 12; i++) begin
    old_ids.push_back(u_matrix.inject(pair, tb_rng.range(1, 400)));
    repeat (tb_rng.range(0, 30)) @(negedge clk);
  end
  hit_rate = 0.3;
  repeat (600) @(negedge clk);
  reg_write(R_PAIR_ENABLE + 12'(4 * word), 32'hFFFF_FFFF);
  for (int i = 0; i < 12; i++) begin
    new_ids.push_back(u_matrix.inject(pair, tb_rng.range(1, 40)));
    repeat (tb_rng.range(0, 30)) @(negedge clk);
  end
  hit_rate = 0.0;
  drain();
  foreach (old_ids[i])
    check(hits[old_ids[i]].sent_count == 0 && hits[old_ids[i]].return_cycle >= 0,
          $sformatf("corner pair wait: %s read while its pair was disabled and not sent", hit_text(old_ids[i])));
  foreach (new_ids[i])
    check(hits[new_ids[i]].sent_count == 1,
          $sformatf("corner pair wait: %s sent once after its pair was enabled", hit_text(new_ids[i])));
endtask

task automatic test_corners();
  longint value[CNT_N];
  start();
  corner_wrap();
  corner_final();
  corner_overlap();
  set_ctrl(1'b0, 1'b0);
  corner_empty();
  set_ctrl(1'b0, 1'b1);
  corner_both_full();
  set_ctrl(1'b0, 1'b1);
  corner_pair_wait();
  check_counters("corners", value);
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_test(input string name);
  case (name)
    "smoke":                   test_smoke();
    "regs":                    test_regs();
    "triggered":               test_triggered();
    "triggerless":             test_triggerless();
    "overload_triggerless":    test_overload_triggerless();
    "overload_triggered":      test_overload_triggered();
    "overload_triggered_busy": test_overload_triggered_busy();
    "expiry":                  test_expiry();
    "settings":                test_settings();
    "enable_wait":             test_enable_wait();
    "enable_traffic":          test_enable_traffic();
    "pair_enable":             test_pair_enable();
    "buffer_full":             test_buffer_full();
    "ts_reset":                test_ts_reset();
    "keepalive":               test_keepalive();
    "latency_write_due":       test_latency_write_due();
    "ts_reset_keepalive":      test_ts_reset_keepalive();
    "races":                   test_races();
    "reset":                   test_reset();
    "reset_eoc_kept":          test_reset(1'b1);
    "corners":                 test_corners();
    default: check(1'b0, $sformatf("no test named %s", name));
  endcase
endtask
