// ============================================================================
// ahs_tests_reset.svh : resets with hits held inside the sort domain
// ============================================================================

// ============================================================================
// Link-domain reset with hits held before the routers
// ============================================================================
// Banks 0 and 2 stop taking hits 3 us before the reset, so their filters,
// extender queues and crossing FIFOs are full when it comes. They are let go
// 40 link clocks after the pin rises. The next run lasts more than a lap of
// the ring plus the lateness, so a held hit left in the ring would come out
// in one of its slices.
task automatic test_reset_link_held();
  bit [31:0] v;
  longint    k;
  bring_up(750);
  traffic(25.0, 250);
  #(longint'(8) * 1000000);

  hold_routers(16'b0101);
  #(longint'(3) * 1000000);
  @(negedge link_clk);
  link_reset_pulse(100000);
  repeat (40) @(posedge link_clk);
  release_routers();
  wait_stream_quiet();
  check(run_active === 1'b0, "run_active set after a link-domain reset");
  reg_read(AHS_REG_STATUS, v);
  check(v[AHS_STATUS_RUNNING] == 1'b0 && v[AHS_STATUS_FLUSHING] == 1'b0,
        $sformatf("STATUS 0x%02x after the link-domain reset flush, expected idle", v));

  run_command(AHS_CMD_TS_RESET, k);
  wait_cmd_done();
  lock_links();
  run_command(AHS_CMD_RUN_START, k);
  wait_cmd_done();
  #(longint'(16) * 1000000);
  quiesce();
  drain_run();
  run_model();
  check_stats(1'b0);
endtask

// ============================================================================
// A transfer presented at the first clock edge after each reset pin rises
// ============================================================================
// The reset pin rises 100 ps after the falling edge at which the transfer is
// driven, so the transfer is there at the next rising edge, while the logic
// behind the port is still in reset.
task automatic test_reset_first_cycle();
  bit [31:0] v;
  bit        err;
  longint    k;
  longint    t_rise;
  longint    first_edge;
  bring_up(750);
  traffic(10.0, 200);
  #(longint'(5) * 1000000);

  // Sort-domain register read over the release of the sort reset
  @(negedge sort_clk);
  sort_reset_assert();
  repeat (10) @(negedge sort_clk);
  #1;
  fork
    u_apb.apb_read(AHS_REG_ID, v, err);
    begin
      @(negedge sort_clk);
      #100;
      sort_reset_release();
    end
  join
  check(!err && v == AHS_ID_VALUE, $sformatf("ID read over the sort reset release: 0x%08x PSLVERR %0d", v, err));
  check(u_apb.last_cycles >= 2, $sformatf("ID read over the sort reset release took %0d access cycles",
                                          u_apb.last_cycles));
  set_lateness(750);
  #(longint'(5) * 1000000);

  // Command over the release of the link reset
  @(negedge link_clk);
  link_reset_assert();
  repeat (10) @(posedge link_clk);
  #1;
  fork
    run_command(AHS_CMD_TS_RESET, k);
    begin
      @(negedge link_clk);
      #100;
      link_reset_release();
      t_rise = $time;
    end
  join
  first_edge = link_edge_at(t_rise) + 1;
  check(k > first_edge, "command accepted at the first link edge after the reset pin rose");
  check(link_edge_time(k) - t_rise <= 17 * LINK_PERIOD,
        $sformatf("command accepted %0d link clocks after the reset pin rose",
                  (link_edge_time(k) - t_rise) / LINK_PERIOD));
  wait_cmd_done();
  wait_stream_quiet();

  // Link-domain register read over the release of the link reset
  @(negedge link_clk);
  link_reset_assert();
  repeat (10) @(negedge sort_clk);
  #1;
  fork
    u_apb.apb_read(AHS_REG_LINK_ENABLE, v, err);
    begin
      @(negedge sort_clk);
      #100;
      link_reset_release();
      t_rise = $time;
    end
  join
  check(err || v == all_links(), $sformatf("LINK_ENABLE read over the link reset release: 0x%08x", v));
  if (err) check($time - t_rise <= 17 * LINK_PERIOD, "PSLVERR after the bound of a link reset release");

  // A new run after realignment
  wait_link_bound(t_rise);
  run_command(AHS_CMD_TS_RESET, k);
  wait_cmd_done();
  lock_links();
  run_command(AHS_CMD_RUN_START, k);
  wait_cmd_done();
  #(longint'(6) * 1000000);
  quiesce();
  drain_run();
  run_model();
  check_stats(1'b0);
endtask

// ============================================================================
// Sort-domain reset while a DRAIN is pending
// ============================================================================
// The output stalls so that the DRAIN cannot finish. The reset cancels it,
// which ends the run, and a new run follows.
task automatic test_reset_sort_drain();
  longint k;
  int     waited;
  bring_up(750);
  cfg_backpressure = 1'b1;
  traffic(25.0, 250);
  #(longint'(6) * 1000000);

  axis_stall = 1'b1;
  observe_read_seq();
  quiesce();
  run_command(AHS_CMD_DRAIN, k);
  #(longint'(2) * 1000000);
  check(run_active === 1'b1 && run_cmd_ready !== 1'b1, "DRAIN finished with the output stalled");
  @(negedge sort_clk);
  sort_reset_pulse(20000);
  axis_stall = 1'b0;
  waited = 0;
  while (run_active === 1'b1 && waited < 64) begin
    @(posedge link_clk);
    waited++;
  end
  check(run_active === 1'b0, "run_active still set after a sort reset cancelled the DRAIN");
  wait_cmd_done();
  set_lateness(750);
  wait_stream_quiet();

  traffic(25.0, 250);
  run_command(AHS_CMD_TS_RESET, k);
  wait_cmd_done();
  run_command(AHS_CMD_RUN_START, k);
  wait_cmd_done();
  #(longint'(8) * 1000000);
  quiesce();
  drain_run();
  run_model();
  check_stats(1'b0);
endtask

// ============================================================================
// Link-domain reset while a DRAIN barrier is in progress
// ============================================================================
// The output stalls so that the DRAIN barrier stays busy. The link reset
// cancels the command and ends the run, and the flush completes once the
// output moves again.
task automatic test_reset_link_barrier();
  bit [31:0] v;
  longint    k;
  longint    t0;
  bring_up(750);
  cfg_backpressure = 1'b1;
  traffic(25.0, 250);
  #(longint'(6) * 1000000);

  axis_stall = 1'b1;
  observe_read_seq();
  quiesce();
  run_command(AHS_CMD_DRAIN, k);
  #(longint'(2) * 1000000);
  reg_read(AHS_REG_STATUS, v);
  check(v[AHS_STATUS_BARRIER] == 1'b1,
        $sformatf("STATUS 0x%02x with a DRAIN held by the output, expected barrier busy", v));
  @(negedge link_clk);
  link_reset_pulse(100000);
  repeat (40) @(posedge link_clk);
  check(run_active === 1'b0, "run_active set after a link-domain reset");
  axis_stall = 1'b0;
  wait_cmd_done();

  // The flush reads out every closed bucket once the output moves
  t0 = $time;
  do begin
    #(longint'(1) * 1000000);
    reg_read(AHS_REG_STATUS, v);
  end while ((v[AHS_STATUS_RUNNING] || v[AHS_STATUS_BARRIER] || v[AHS_STATUS_FLUSHING]) &&
             $time - t0 < longint'(100) * 1000000);
  check(v[AHS_STATUS_RUNNING] == 1'b0 && v[AHS_STATUS_BARRIER] == 1'b0 && v[AHS_STATUS_FLUSHING] == 1'b0,
        $sformatf("STATUS 0x%02x 100 us after the flush of a link-domain reset began, expected idle", v));
  wait_stream_quiet();

  // A block that stays busy takes no further command, so the test ends here
  if (v[AHS_STATUS_BARRIER] || v[AHS_STATUS_FLUSHING]) return;
  run_command(AHS_CMD_TS_RESET, k);
  wait_cmd_done();
  lock_links();
  traffic(25.0, 250);
  run_command(AHS_CMD_RUN_START, k);
  wait_cmd_done();
  #(longint'(8) * 1000000);
  quiesce();
  drain_run();
  run_model();
  check_stats(1'b0);
endtask
