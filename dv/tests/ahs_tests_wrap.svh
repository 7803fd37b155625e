// ============================================================================
// ahs_tests_wrap.svh : reference time and sequence numbers at their wrap
// ============================================================================

// ============================================================================
// Helpers
// ============================================================================
function automatic bit [31:0] gray_of(input bit [31:0] value);
  return value ^ (value >> 1);
endfunction

// Sets the link-domain tick counter so that R is r_value from this link edge
// on, and starts a true epoch of the same epoch bit and header epoch so that
// the sensors' time follows. The write and its gray copy go in between two
// edges, so the sort domain sees one jump. The run-control checker's step
// assertions are off for the edge after the write, because the jump breaks
// them on purpose.
task automatic deposit_time(input longint r_value);
  bit [31:0] offset;
  bit [31:0] tick;
  reg_read(AHS_REG_OFFSET, offset);
  tick = 32'(r_value) + offset;
  @(negedge link_clk);
`ifdef AHS_GATES
  check(1'b0, "the tick counter cannot be set in a netlist");
`else
  $assertoff(0, u_dut.u_run_ctrl.u_chk);
  u_dut.u_run_ctrl.tick_q      = tick;
  u_dut.u_run_ctrl.tick_gray_q = gray_of(tick + 32'd1);
`endif
  epoch_new(link_edge_at($time) - r_value, epoch_bit_of[epoch_now()], 1'b1);
  epoch_begin[epoch_now()] = link_edge_at($time);
  hdr_epochs[hdr_epochs.size() - 1] = epoch_now();
  $display("[%0t] tick counter set to 0x%08x, R 0x%08x", $time, tick, 32'(r_value));
  @(negedge link_clk);
`ifndef AHS_GATES
  $asserton(0, u_dut.u_run_ctrl.u_chk);
`endif
  repeat (8) @(negedge link_clk);
endtask

// TICK through the bridge lies between R at the start and at the end of the read
task automatic expect_tick();
  bit [31:0] offset;
  bit [31:0] tick;
  longint    r_before;
  longint    r_after;
  reg_read(AHS_REG_OFFSET, offset);
  r_before = r_now();
  reg_read(AHS_REG_TICK, tick);
  r_after = r_now();
  check(32'(tick - offset - 32'(r_before)) <= 32'(r_after - r_before),
        $sformatf("TICK 0x%08x with OFFSET 0x%08x outside R 0x%08x to 0x%08x", tick, offset, 32'(r_before),
                  32'(r_after)));
endtask

task automatic expect_time_valid(input bit value, input string what);
  bit [31:0] v;
  reg_read(AHS_REG_STATUS, v);
  check(v[AHS_STATUS_TIME_VALID] == value, $sformatf("STATUS time base valid %0d %s, expected %0d",
                                                     v[AHS_STATUS_TIME_VALID], what, value));
endtask

task automatic wait_time(input longint r_value);
  while (r_now() < r_value) @(negedge link_clk);
endtask

// Slices on both sides of a sequence number, in one epoch, one after the other
task automatic expect_slices_across(input int q_next);
  int before_at;
  int after_at;
  int q_before;
  before_at = -1;
  after_at  = -1;
  q_before  = (q_next - 1) & B_MASK;
  foreach (slice_log[i]) begin
    if (slice_log[i].q == q_before) before_at = i;
    if (slice_log[i].q == q_next) after_at = i;
  end
  if (!(before_at >= 0 && after_at == before_at + 1)) begin
    foreach (slice_log[i]) begin
      if (((slice_log[i].q - q_next + 4) & B_MASK) < 8)
        $display("  slice %0d: Q 0x%08x B 0x%08x epoch %0d count %0d skipped %0d", i, slice_log[i].q,
                 slice_log[i].b, slice_log[i].epoch_hdr, slice_log[i].count, slice_log[i].skipped);
    end
  end
  check(before_at >= 0 && after_at == before_at + 1,
        $sformatf("slices of sequence numbers 0x%08x and 0x%08x at %0d and %0d, expected in a row", q_before,
                  q_next, before_at, after_at));
endtask

// ============================================================================
// Use case 1 across a reference time point
// ============================================================================
// Traffic starts about 16 us before the point, a TS_RESET follows 400 ticks
// after it so that its flush crosses the sequence number of the point, and a
// DRAIN ends the run. Eight hits straddle the 11-bit wrap at the point.
localparam longint WRAP_LEAD  = 2000;
localparam longint WRAP_AFTER = 400;

task automatic wrap_run(input longint point);
  longint k;
  deposit_time(point - WRAP_LEAD);
  expect_time_valid(1'b0, "after the tick counter jumped");
  expect_tick();
  run_command(AHS_CMD_RUN_START, k);
  wait_cmd_done();
  expect_time_valid(1'b1, "after RUN_START");
  traffic(25.0, 250);

  wait_time(point + 6);
  for (int i = 0; i < 8; i++) inject(1, int'(point - 4 + i), 8'(i), 8'h22);
  send_injected(1);
  expect_tick();

  wait_time(point + WRAP_AFTER);
  run_command(AHS_CMD_TS_RESET, k);
  wait_cmd_done();
  #(longint'(8) * 1000000);
  quiesce();
  drain_run();
endtask

task automatic wrap_bring_up();
  defaults();
  reset_all();
  set_lateness(750);
  lock_links();
endtask

// R across 2^31, sequence numbers across 2^29
task automatic test_wrap31();
  wrap_bring_up();
  wrap_run(64'h8000_0000);
  run_model();
  check_stats();
  expect_slices_across(32'h2000_0000);
endtask

// R across 2^32, sequence numbers across 2^30. A short run just below 2^31
// brings C there first, because C never moves back and a jump of more than
// 2^29 buckets would look like one backwards. Its DRAIN flushes a few hits
// with C and the newest sequence numbers between 2^28 and 2^29.
task automatic test_wrap32();
  longint k;
  longint r;
  wrap_bring_up();
  deposit_time(64'h8000_0000 - 1500);
  run_command(AHS_CMD_RUN_START, k);
  wait_cmd_done();
  r = r_now();
  for (int l = 0; l < LINKS; l += 3) begin
    for (int i = 0; i < 4; i++) inject(l, int'(r - 20 + 8 * i), 8'(i), 8'(8'h70 + l));
  end
  for (int l = 0; l < LINKS; l++) bfm_flush[l] = 1'b1;
  wait_links_idle();
  #(longint'(1) * 1000000);
  drain_run();
  wrap_run(64'h1_0000_0000);
  run_model();
  check_stats();
  expect_slices_across(0);
endtask

// ============================================================================
// Sort-domain reset alone 100 ticks before R reaches 2^32
// ============================================================================
// The run starts with no traffic, so the close pointer can stay behind. The
// reset then sets C = P = CT just below the 2^30 wrap of the sequence
// numbers, since R - L is more than one lateness below zero, and the hits
// that follow are stored in buckets across the wrap.
task automatic test_wrap_sort_reset();
  longint k;
  longint point;
  point = 64'h1_0000_0000;
  wrap_bring_up();
  deposit_time(point - 1100);
  run_command(AHS_CMD_RUN_START, k);
  wait_cmd_done();
  wait_time(point - 100);
  @(negedge sort_clk);
  sort_reset_pulse(20000);
  set_lateness(750);
  traffic(25.0, 250);

  wait_time(point + 6);
  for (int i = 0; i < 8; i++) inject(2, int'(point - 4 + i), 8'(i), 8'h2A);
  send_injected(2);
  wait_time(point + 900);
  quiesce();
  drain_run();
  run_model();
  check_stats();
  expect_slices_across(0);
endtask
