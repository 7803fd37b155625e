// ============================================================================
// ahs_tests_cover.svh : filter drops, forward unwrap and close races
// ============================================================================

// ============================================================================
// Helpers
// ============================================================================
task automatic set_mask(input int link, input int entry, input bit valid, input byte col, input byte row);
  bit [16:0] value;
  value = {valid, col, row};
  reg_write(12'(AHS_REG_MASK_BASE + 64 * link + 4 * entry), 32'(value));
  cfg_mask[link][entry] = value;
endtask

task automatic set_ranges(input int link, input byte col_min, input byte col_max, input byte row_min,
                          input byte row_max);
  reg_write(12'(AHS_REG_RANGE_BASE + 8 * link), {16'd0, col_max, col_min});
  reg_write(12'(AHS_REG_RANGE_BASE + 8 * link + 4), {16'd0, row_max, row_min});
  cfg_col_min[link] = col_min;
  cfg_col_max[link] = col_max;
  cfg_row_min[link] = row_min;
  cfg_row_max[link] = row_max;
endtask

// ============================================================================
// Mask and range drops under traffic
// ============================================================================
// Link 1 masks two pixels and carries a third that matches an entry without
// its valid bit. Its column range excludes a masked pixel, which must count
// as masked. Links 2 and 3 narrow the column and the row range, and hits at
// both sides of each limit are sent.
task automatic test_filters();
  longint r;
  bring_up(750);
  set_mask(1, 0, 1'b1, 8'h11, 8'h22);
  set_mask(1, 15, 1'b1, 8'h33, 8'h44);
  set_mask(1, 5, 1'b0, 8'h55, 8'h66);
  set_mask(1, 7, 1'b1, 8'h05, 8'h22);
  set_ranges(1, 8'h10, 8'hF0, 8'h00, 8'hFF);
  set_ranges(2, 8'h20, 8'hC0, 8'h00, 8'hFF);
  set_ranges(3, 8'h00, 8'hFF, 8'h10, 8'hF0);
  traffic(25.0, 250);
  #(longint'(6) * 1000000);

  r = r_now();
  for (int i = 0; i < 3; i++) begin
    inject(1, int'(r) - 5 - i, 8'h11, 8'h22);
    inject(1, int'(r) - 5 - i, 8'h33, 8'h44);
    inject(1, int'(r) - 5 - i, 8'h55, 8'h66);
    inject(1, int'(r) - 5 - i, 8'h05, 8'h22);
    inject(2, int'(r) - 5 - i, 8'h1F, 8'(i));
    inject(2, int'(r) - 5 - i, 8'h20, 8'(i));
    inject(2, int'(r) - 5 - i, 8'hC0, 8'(i));
    inject(2, int'(r) - 5 - i, 8'hC1, 8'(i));
    inject(3, int'(r) - 5 - i, 8'(i), 8'h0F);
    inject(3, int'(r) - 5 - i, 8'(i), 8'h10);
    inject(3, int'(r) - 5 - i, 8'(i), 8'hF0);
    inject(3, int'(r) - 5 - i, 8'(i), 8'hF1);
  end
  for (int l = 1; l <= 3; l++) bfm_flush[l] = 1'b1;
  #(longint'(6) * 1000000);
  quiesce();
  drain_run();
  run_model();
  check_stats();
  check(trailer_sum[0] > 0 && trailer_sum[1] > 0,
        $sformatf("masked drops %0d and range drops %0d, expected both", trailer_sum[0], trailer_sum[1]));
endtask

// ============================================================================
// Forward unwrap across the 11-bit wrap and hits meeting their close
// ============================================================================
// Four hits are 2 to 15 ticks ahead of R when their frames end, with R[10:0]
// just below 2047 and their timestamps already wrapped. Then sixteen rounds
// send one-hit frames on every link whose last bytes fall every other link
// clock from 14 before to 8 after the close time 4 (B + 1) + L of their
// bucket.
task automatic test_unwrap_race();
  longint r;
  longint close_at;
  longint want;
  int     b;
  int     ahead[4];
  bring_up(750);

  ahead = '{3, 7, 12, 15};
  while (r_now() % 2048 != 2030) @(negedge link_clk);
  r = r_now();
  for (int i = 0; i < 4; i++) inject(i + 1, int'(r + 9 + ahead[i]), 8'(8'h90 + i), 8'h5A);
  for (int i = 1; i <= 4; i++) bfm_flush[i] = 1'b1;
  wait_links_idle();

  for (int round = 0; round < 16; round++) begin
    r        = r_now();
    b        = int'((r + 40 - cfg_lateness) >>> 2) - 1;
    close_at = 4 * longint'(b + 1) + cfg_lateness;
    for (int l = 0; l < LINKS; l++) begin
      want = close_at - 14 + 2 * (l % 12) - 9;
      while (r_now() < want) @(negedge link_clk);
      inject(l, 4 * b + (l % 4), 8'(8'hA0 + round), 8'(l));
      bfm_flush[l] = 1'b1;
    end
    wait_links_idle();
  end
  repeat (cfg_lateness + 100) @(posedge link_clk);
  quiesce();
  drain_run();
  run_model();
  check_stats();
endtask

// ============================================================================
// Time base made invalid by a stopped sort clock
// ============================================================================
// The sort clock stops for three link clocks in mid-run, so F moves by more
// than one between two sort clocks. Nothing may close and every hit is late
// until the RUN_START barrier after the DRAIN.
task automatic test_time_invalid();
  bit [31:0] close_before;
  bit [31:0] close_after;
  longint    k;
  bring_up(750);
  traffic(25.0, 250);
  #(longint'(6) * 1000000);

  @(negedge sort_clk);
  time_jump_at.push_back($time);
  sort_clk_hold = 1'b1;
  repeat (3) @(posedge link_clk);
  sort_clk_hold = 1'b0;
  repeat (10) @(posedge link_clk);
  expect_time_valid(1'b0, "after the sort clock stopped for three link clocks");
  reg_read(AHS_REG_CLOSE_SEQ, close_before);
  #(longint'(3) * 1000000);
  reg_read(AHS_REG_CLOSE_SEQ, close_after);
  check(close_after == close_before, $sformatf("C moved from 0x%08x to 0x%08x with the time base invalid",
                                               close_before, close_after));

  drain_run();
  run_command(AHS_CMD_RUN_START, k);
  wait_cmd_done();
  expect_time_valid(1'b1, "after RUN_START");
  #(longint'(8) * 1000000);
  quiesce();
  drain_run();
  run_model();
  check_stats();
  check(trailer_sum[2] > 0, "no hit was dropped as late with the time base invalid");
endtask

// ============================================================================
// Bad frames in VERIFY and a long symbol-error run
// ============================================================================
// Link 5 loses lock to 16 symbol errors in a row, longer than the largest
// SYM_RUN. Links 5 and 6 then see a crc and a code frame while in VERIFY and
// must start over with LOCK_FRAMES fresh good frames.
task automatic test_lock_verify();
  bring_up(750);
  send_one_frame(5, 4, FAULT_SYM_RUN, 8'h31);
  expect_locked(5, 1'b0, "after 16 symbol errors in a row");

  send_one_frame(5, 0, FAULT_NONE, 8'h00);
  send_one_frame(5, 1, FAULT_CRC, 8'h32);
  send_one_frame(5, 0, FAULT_NONE, 8'h00);
  expect_locked(5, 1'b0, "one good frame after a crc frame in VERIFY");
  send_one_frame(5, 0, FAULT_NONE, 8'h00);
  expect_locked(5, 1'b1, "two good frames after a crc frame in VERIFY");

  send_one_frame(6, 4, FAULT_LOL, 8'h41);
  expect_locked(6, 1'b0, "after a loss of lock in a frame");
  send_one_frame(6, 0, FAULT_NONE, 8'h00);
  send_one_frame(6, 2, FAULT_SYM, 8'h42);
  send_one_frame(6, 0, FAULT_NONE, 8'h00);
  expect_locked(6, 1'b0, "one good frame after a code frame in VERIFY");
  send_one_frame(6, 0, FAULT_NONE, 8'h00);
  expect_locked(6, 1'b1, "two good frames after a code frame in VERIFY");

  traffic(25.0, 250);
  #(longint'(4) * 1000000);
  quiesce();
  drain_run();
  run_model();
  check_stats();
endtask

// ============================================================================
// Statistics cleared per link between two runs
// ============================================================================
// Links 0 to 5 are cleared in both domains while idle. Their counters must
// read zero and count only the second run, while the other links keep both.
task automatic test_stat_clear();
  bit [31:0] v;
  bit [31:0] hits_in_before[16];
  bit [15:0] links;
  longint    k;
  bring_up(750);
  bfm_sym_rate[2] = 0.05;
  bfm_crc_rate[3] = 0.05;
  traffic(25.0, 250);
  #(longint'(5) * 1000000);
  quiesce();
  drain_run();

  links = 16'h003F;
  for (int l = 0; l < LINKS; l++) reg_read(12'(AHS_REG_STAT_BASE + 64 * l), hits_in_before[l]);
  reg_write(AHS_REG_STAT_CLR_S, 32'(links));
  reg_write(AHS_REG_STAT_CLR_L, 32'(links));
  for (int l = 0; l < LINKS; l++) begin
    if (links[l]) begin
      stat_clear_at[l]    = $time;
      symbols_at_clear[l] = bfm_symbols[l];
    end
  end
  for (int l = 0; l < LINKS; l++) begin
    for (int c = 0; c < 16; c++) begin
      reg_read(12'(AHS_REG_STAT_BASE + 64 * l + 4 * c), v);
      if (links[l]) check(v == 0, $sformatf("link %0d counter %0d is %0d after its clear", l, c, v));
      else if (c == 0)
        check(v == hits_in_before[l] && v != 0, $sformatf("link %0d HITS_IN %0d after another link's clear, was %0d",
                                                          l, v, hits_in_before[l]));
    end
  end

  run_command(AHS_CMD_RUN_START, k);
  wait_cmd_done();
  traffic(25.0, 250);
  #(longint'(5) * 1000000);
  quiesce();
  drain_run();
  run_model();
  check_stats();
endtask

// ============================================================================
// A link disabled while idle
// ============================================================================
// Link 3 is disabled between two runs and keeps sending. It must stay in HUNT
// and count nothing, and it must lock again once enabled.
task automatic set_link_enable(input bit [15:0] mask);
  reg_write(AHS_REG_LINK_ENABLE, 32'(mask));
  enable_at.push_back($time);
  enable_mask.push_back(mask);
  repeat (8) @(posedge link_clk);
endtask

task automatic test_link_enable();
  bit [31:0] counts[16];
  bit [31:0] v;
  longint    k;
  bring_up(750);
  traffic(25.0, 250);
  #(longint'(3) * 1000000);
  quiesce();
  drain_run();

  set_link_enable(16'(all_links() & ~32'h8));
  for (int c = 0; c < 9; c++) reg_read(12'(AHS_REG_STAT_BASE + 64 * 3 + 4 * c), counts[c]);
  run_command(AHS_CMD_RUN_START, k);
  wait_cmd_done();
  traffic(25.0, 250);
  #(longint'(4) * 1000000);
  expect_locked(3, 1'b0, "link 3 disabled");
  expect_locked(2, 1'b1, "link 2 beside a disabled link");
  for (int c = 0; c < 9; c++) begin
    reg_read(12'(AHS_REG_STAT_BASE + 64 * 3 + 4 * c), v);
    check(v == counts[c], $sformatf("disabled link 3 counter %0d moved from %0d to %0d", c, counts[c], v));
  end
  quiesce();
  drain_run();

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
  check_stats();
endtask

// ============================================================================
// Hits meeting the close of their bucket at the router
// ============================================================================
// Sixty rounds on all links, one one-hit frame each, with the last bytes on
// consecutive link clocks from 10 before to 1 after the close time of their
// bucket. The sort clock jitters so that its phase to the link clock walks.
task automatic test_close_race();
  longint r;
  longint close_at;
  longint want;
  int     b;
  bring_up(750);
  sort_jitter_ps = 300;
  for (int round = 0; round < 60; round++) begin
    r        = r_now();
    b        = int'((r + 40 - cfg_lateness) >>> 2) - 1;
    close_at = 4 * longint'(b + 1) + cfg_lateness;
    for (int l = 0; l < LINKS; l++) begin
      want = close_at - 10 + (l % 12) - 9;
      while (r_now() < want) @(negedge link_clk);
      inject(l, 4 * b + ((l + round) % 4), 8'(round), 8'(l));
      bfm_flush[l] = 1'b1;
    end
    wait_links_idle();
  end
  sort_jitter_ps = 0;
  repeat (cfg_lateness + 100) @(posedge link_clk);
  drain_run();
  run_model();
  check_stats();
endtask
