// ============================================================================
// regs_sv.sv : hit buffer register values as the testbench uses them
// ============================================================================
module regs_sv;
  import ahs_cdb_tb_pkg::*;

  function automatic void show(input string name, input longint value);
    $display("%-28s %0d", name, value);
  endfunction

  initial begin
    // offsets
    show("ID", R_ID);
    show("BUILD", R_BUILD);
    show("CTRL", R_CTRL);
    show("STATUS", R_STATUS);
    show("LATENCY", R_LATENCY);
    show("WINDOW", R_WINDOW);
    show("AGE_LIMIT", R_AGE_LIMIT);
    show("FRAME_MAX", R_FRAME_MAX);
    show("IDLE_FRAME", R_IDLE_FRAME);
    for (int w = 0; w < 4; w++) show($sformatf("PAIR_ENABLE%0d", w), R_PAIR_ENABLE + 4 * w);
    show("COUNTERS", CNT_N);
    for (int k = 0; k < CNT_N; k++) show({"COUNT_", COUNTER_NAME[k]}, R_COUNT + 4 * k);

    // values and fields
    show("ID_VALUE", ID_VALUE);
    show("CTRL_ENABLE", 1);
    show("CTRL_MODE", 2);
    show("MODE_TRIGGERLESS", 1);
    show("STATUS_ENABLE", 1);
    show("STATUS_IDLE", 2);
    show("STATUS_LEVEL_SHIFT", 16);
    show("BUILD_DEPTH_SHIFT", 8);
    show("LATENCY_RESET", LATENCY_RESET);
    show("LATENCY_MAX", LATENCY_MAX);
    show("WINDOW_RESET", WINDOW_RESET);
    show("WINDOW_MAX", WINDOW_MAX);
    show("AGE_LIMIT_RESET", AGE_LIMIT_RESET);
    show("AGE_LIMIT_MAX", AGE_LIMIT_MAX);
    show("FRAME_MAX_RESET", FRAME_MAX_RESET);
    show("FRAME_MAX_MAX", FRAME_MAX_MAX);
    show("IDLE_FRAME_RESET", IDLE_FRAME_RESET);
    show("IDLE_FRAME_MASK", IDLE_FRAME_MASK);
    $finish;
  end
endmodule
