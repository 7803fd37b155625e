// ============================================================================
// ahs_tests_epoch.svh : closely spaced timestamp resets
// ============================================================================

// ============================================================================
// Five TS_RESETs behind a stalled output
// ============================================================================
// The resets come about 50 ticks apart while hits are up to 250 ticks late,
// so frames recorded two epochs back carry the present epoch bit. The fifth
// barrier finds five epochs unread and waits for the output.
task automatic test_ts_reset_burst();
  longint    k;
  longint    t_release;
  longint    fifo_ovf[16];
  longint    total;
  bit [31:0] v;

  bring_up(750);
  cfg_backpressure = 1'b1;
  traffic(25.0, 250);
  #(longint'(6) * 1000000);
  axis_stall = 1'b1;
  observe_read_seq();

  // Four resets with room in the epoch table
  repeat (4) begin
    #(longint'(400) * 1000);
    run_command(AHS_CMD_TS_RESET, k);
    wait_cmd_done();
  end

  // Fifth reset waits for the oldest epoch to be read
  #(longint'(400) * 1000);
  run_command(AHS_CMD_TS_RESET, k);
  #(longint'(2) * 1000000);
  check(run_cmd_ready !== 1'b1, "fifth TS_RESET done with the output stalled");
  reg_read(AHS_REG_STATUS, v);
  $display("[%0t] STATUS 0x%02x while the fifth TS_RESET waits", $time, v);
  axis_stall = 1'b0;
  t_release  = $time;
  wait_cmd_done();
  $display("[%0t] fifth TS_RESET done %0d ns after the output was released", $time, ($time - t_release) / 1000);

  #(longint'(8) * 1000000);
  quiesce();
  drain_run();
  read_sort_stat(int'(AHS_STAT_FIFO_OVF), fifo_ovf);
  total = 0;
  for (int l = 0; l < LINKS; l++) total += fifo_ovf[l];
  $display("[%0t] fifo overflow hits %0d", $time, total);
  run_model();
  check_stats(1'b0);
endtask
