// ============================================================================
// tb_top.sv : top-level testbench of ahs_top
// ============================================================================
`timescale 1ps / 1ps

module tb_top;
  import ahs_tb_pkg::*;
  import ahs_model_pkg::*;

  parameter int LINKS   = 12;
  parameter int BANKS   = 4;
  parameter int BUCKETS = 256;
  parameter int SLOTS   = 32;

  `include "ahs_defs.vh"
  `include "ahs_regs.vh"

  // ==========================================================================
  // Clocks and reset pins
  // ==========================================================================
  logic link_clk = 1'b0;
  logic sort_clk = 1'b0;
  logic link_rst_n = 1'b1;
  logic sort_rst_n = 1'b1;
  int   sort_jitter_ps;
  bit   sort_clk_hold;

  always #(LINK_HALF) link_clk = ~link_clk;

  // A falling edge on both pins clears every asynchronously reset flop
  initial begin
    #1;
    link_rst_n = 1'b0;
    sort_rst_n = 1'b0;
  end

  initial begin
    if (!$value$plusargs("JITTER=%d", sort_jitter_ps)) sort_jitter_ps = 0;
    forever begin
      if (sort_jitter_ps > 0) #(SORT_HALF + ($urandom % (sort_jitter_ps + 1)) - sort_jitter_ps / 2);
      else #(SORT_HALF);
      if (!sort_clk) while (sort_clk_hold) #(SORT_HALF);
      sort_clk = ~sort_clk;
    end
  end

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic [8*LINKS-1:0] phy_data;
  logic [  LINKS-1:0] phy_k;
  logic [  LINKS-1:0] phy_code_err;
  logic [  LINKS-1:0] phy_disp_err;
  logic               run_cmd_valid = 1'b0;
  logic               run_cmd_ready;
  logic [        1:0] run_cmd = 2'd0;
  logic               run_active;
  logic               apb_psel;
  logic               apb_penable;
  logic               apb_pwrite;
  logic [       11:0] apb_paddr;
  logic [       31:0] apb_pwdata;
  logic [        3:0] apb_pstrb;
  logic [        2:0] apb_pprot;
  logic [       31:0] apb_prdata;
  logic               apb_pready;
  logic               apb_pslverr;
  logic               m_axis_tvalid;
  logic               m_axis_tready;
  logic [      255:0] m_axis_tdata;
  logic [       31:0] m_axis_tkeep;
  logic               m_axis_tlast;
  logic [        1:0] m_axis_tuser;

`ifdef AHS_GATES
  // A netlist is synthesized for one parameter set and takes none
  ahs_top u_dut (
`else
  ahs_top #(
      .LINKS  (LINKS),
      .BANKS  (BANKS),
      .BUCKETS(BUCKETS),
      .SLOTS  (SLOTS)
  ) u_dut (
`endif
      .link_clk     (link_clk),
      .link_rst_n   (link_rst_n),
      .phy_data     (phy_data),
      .phy_k        (phy_k),
      .phy_code_err (phy_code_err),
      .phy_disp_err (phy_disp_err),
      .run_cmd_valid(run_cmd_valid),
      .run_cmd_ready(run_cmd_ready),
      .run_cmd      (run_cmd),
      .run_active   (run_active),
      .sort_clk     (sort_clk),
      .sort_rst_n   (sort_rst_n),
      .apb_psel     (apb_psel),
      .apb_penable  (apb_penable),
      .apb_pwrite   (apb_pwrite),
      .apb_paddr    (apb_paddr),
      .apb_pwdata   (apb_pwdata),
      .apb_pstrb    (apb_pstrb),
      .apb_pprot    (apb_pprot),
      .apb_prdata   (apb_prdata),
      .apb_pready   (apb_pready),
      .apb_pslverr  (apb_pslverr),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser)
  );

  // ==========================================================================
  // Bus-functional models
  // ==========================================================================
  longint seed;
  string  test_name;

  for (genvar l = 0; l < LINKS; l++) begin : g_link
    ahs_link_bfm #(
        .LINK(l)
    ) u_bfm (
        .clk         (link_clk),
        .rst_n       (link_rst_n),
        .seed        (seed),
        .phy_data    (phy_data[8*l+:8]),
        .phy_k       (phy_k[l]),
        .phy_code_err(phy_code_err[l]),
        .phy_disp_err(phy_disp_err[l])
    );
  end

  ahs_apb_master u_apb (
      .clk    (sort_clk),
      .psel   (apb_psel),
      .penable(apb_penable),
      .pwrite (apb_pwrite),
      .paddr  (apb_paddr),
      .pwdata (apb_pwdata),
      .pstrb  (apb_pstrb),
      .pprot  (apb_pprot),
      .prdata (apb_prdata),
      .pready (apb_pready),
      .pslverr(apb_pslverr)
  );

  ahs_axis_sink #(
      .LINKS(LINKS)
  ) u_sink (
      .clk      (sort_clk),
      .rst_pin_n(sort_rst_n),
      .seed     (seed),
      .tvalid   (m_axis_tvalid),
      .tready   (m_axis_tready),
      .tdata    (m_axis_tdata),
      .tkeep    (m_axis_tkeep),
      .tlast    (m_axis_tlast),
      .tuser    (m_axis_tuser)
  );

  // ==========================================================================
  // Router input stall
  // ==========================================================================
  // Forcing a router's ready outputs low holds hits in the filters and
  // extenders of its bank.
  logic [BANKS-1:0] router_hold = '0;

`ifndef AHS_GATES
  for (genvar b = 0; b < BANKS; b++) begin : g_hold
    always @(router_hold[b]) begin
      if (router_hold[b]) force u_dut.g_bank[b].u_router.in_ready = '0;
      else release u_dut.g_bank[b].u_router.in_ready;
    end
  end
`endif

  task automatic hold_routers(input bit [15:0] banks);
    @(negedge sort_clk);
    hold_on.push_back($time);
    hold_banks.push_back(banks);
    router_hold = BANKS'(banks);
  endtask

  task automatic release_routers();
    @(negedge sort_clk);
    router_hold = '0;
    hold_off.push_back($time);
  endtask

  // ==========================================================================
  // Watchdog
  // ==========================================================================
  longint watchdog_us;

  initial begin
    if (!$value$plusargs("WATCHDOG_US=%d", watchdog_us)) watchdog_us = 3000;
    #(watchdog_us * 1000 * 1000);
    $display("[%0t] watchdog: test %s did not finish in %0d us", $time, test_name, watchdog_us);
    $display("%0d passed, %0d failed", checks_passed, checks_failed + 1);
    $fatal(1, "watchdog expired");
  end

  // ==========================================================================
  // Run control
  // ==========================================================================
  longint last_cmd_edge;

  // TS_RESET whose barrier has not completed, and one that met a link reset
  bit     ts_reset_open;
  int     ts_reset_hdr;
  bit     epoch_unsettled;
  int     epoch_unsettled_hdr;

  // Offers a command until it is accepted; returns the acceptance edge or -1
  task automatic run_command(input bit [1:0] code, output longint accept_edge,
                             input int timeout_cycles = 20000);
    int waited;
    accept_edge = -1;
    settle_epochs();
    @(negedge link_clk);
    run_cmd_valid = 1'b1;
    run_cmd       = code;
    waited        = 0;
    forever begin
      @(posedge link_clk);
      if (run_cmd_ready === 1'b1) begin
        accept_edge = link_edge_at($time);
        note_command(code, accept_edge);
        break;
      end
      waited++;
      if (waited >= timeout_cycles) begin
        check(1'b0, $sformatf("run command %0d not accepted in %0d link cycles", code, timeout_cycles));
        break;
      end
    end
    @(negedge link_clk);
    run_cmd_valid = 1'b0;
    run_cmd       = 2'd0;
  endtask

  function automatic void note_command(input bit [1:0] code, input longint accept_edge);
    cmd_rec_t c;
    c.at_edge = accept_edge;
    c.code = int'(code);
    cmd_log.push_back(c);
    last_cmd_edge = accept_edge;
    if (code == AHS_CMD_TS_RESET) begin
      epoch_new(accept_edge, ~epoch_bit_of[epoch_now()], 1'b1);
      hdr_epochs.push_back(epoch_now());
      ts_reset_open = 1'b1;
      ts_reset_hdr  = hdr_epochs.size() - 1;
    end
    if (code == AHS_CMD_RUN_START) seq_relax = 1'b1;
  endfunction

  // Times with a command pending, for the outcome bounds of a link reset
  bit cmd_busy_q;
  bit ready_low_q;

  always @(posedge link_clk) begin
    bit busy;
    bit low;
    busy = (run_cmd_ready !== 1'b1) && link_rst_n && sort_rst_n;
    if (busy && !cmd_busy_q) cmd_busy_from.push_back(link_edge_at($time));
    if (!busy && cmd_busy_q) cmd_busy_to.push_back(link_edge_at($time));
    if (!busy && cmd_busy_q && run_cmd_ready === 1'b1) ts_reset_open = 1'b0;
    cmd_busy_q = busy;
    low = (run_cmd_ready !== 1'b1);
    if (low && !ready_low_q) ready_low_from.push_back(link_edge_at($time));
    if (!low && ready_low_q) ready_low_to.push_back(link_edge_at($time));
    ready_low_q = low;
  end

  // ==========================================================================
  // Header epochs after a cancelled TS_RESET
  // ==========================================================================
  // A TS_RESET still pending when a link-domain reset falls starts its epoch
  // only if the sort domain had taken its barrier. EPOCH tells which once
  // that barrier and the flush of the reset are over, and the header epoch
  // of a cancelled one is taken out before the next command.
  task automatic settle_epochs();
    bit [31:0] v;
    bit        err;
    int        waited;
    if (!epoch_unsettled) return;
    repeat (16) @(posedge sort_clk);
    waited = 0;
    do begin
      u_apb.apb_read(AHS_REG_STATUS, v, err);
      waited++;
    end while ((err || v[AHS_STATUS_BARRIER] || v[AHS_STATUS_FLUSHING]) && waited < 200000);
    u_apb.apb_read(AHS_REG_EPOCH, v, err);
    epoch_unsettled = 1'b0;
    if (!err && v[7:0] == 8'(epoch_unsettled_hdr - 1)) begin
      hdr_epochs.delete(epoch_unsettled_hdr);
      $display("[%0t] TS_RESET cancelled by the link-domain reset, EPOCH %0d", $time, v[7:0]);
    end else begin
      check(!err && v[7:0] == 8'(epoch_unsettled_hdr),
            $sformatf("EPOCH %0d after a TS_RESET met a link-domain reset, expected %0d or %0d", v[7:0],
                      epoch_unsettled_hdr - 1, epoch_unsettled_hdr));
    end
  endtask

  task automatic wait_cmd_done(input int timeout_cycles = 100000);
    int waited;
    waited = 0;
    while (run_cmd_ready !== 1'b1 && waited < timeout_cycles) begin
      @(posedge link_clk);
      waited++;
    end
    check(run_cmd_ready === 1'b1, "run_cmd_ready did not return after a command");
  endtask

  // ==========================================================================
  // Resets
  // ==========================================================================
  longint trailer_sum_at_reset[CAUSE_N];

  task automatic link_reset_assert();
    link_reset_on.push_back($time);
    link_rst_n = 1'b0;
    if (ts_reset_open) begin
      epoch_unsettled     = 1'b1;
      epoch_unsettled_hdr = ts_reset_hdr;
      ts_reset_open       = 1'b0;
    end
  endtask

  task automatic link_reset_release();
    link_rst_n = 1'b1;
    link_reset_off.push_back($time);
    epoch_new(link_edge_at($time) + 3, 1'b0, 1'b0);
  endtask

  task automatic link_reset_pulse(input longint width_ps);
    link_reset_assert();
    #(width_ps);
    link_reset_release();
  endtask

  task automatic sort_reset_assert();
    sort_reset_on.push_back($time);
    sort_rst_n = 1'b0;
  endtask

  task automatic sort_reset_release();
    sort_rst_n = 1'b1;
    sort_reset_off.push_back($time);
    hdr_epochs.delete();
    hdr_epochs.push_back(epoch_now());
    ts_reset_open   = 1'b0;
    epoch_unsettled = 1'b0;
    seq_relax = 1'b1;
    for (int c = 0; c < CAUSE_N; c++) trailer_sum_at_reset[c] = trailer_sum[c];
  endtask

  task automatic sort_reset_pulse(input longint width_ps);
    sort_reset_assert();
    #(width_ps);
    sort_reset_release();
  endtask

  // ==========================================================================
  // CRC against the specification's examples
  // ==========================================================================
  task automatic crc_self_check();
    bit [15:0] c;
    string     text;
    text = "123456789";
    c = 16'hFFFF;
    for (int i = 0; i < text.len(); i++) c = crc_byte(c, text[i]);
    if (c != 16'h29B1) $fatal(1, "CRC of \"123456789\" is 0x%04x, expected 0x29B1", c);
    c = 16'hFFFF;
    c = crc_byte(c, 8'h2A);
    c = crc_byte(c, 8'h81);
    c = crc_byte(c, 8'h12);
    c = crc_byte(c, 8'h34);
    c = crc_byte(c, 8'h56);
    c = crc_byte(c, 8'h78);
    if (c != 16'h81B7) $fatal(1, "CRC of the worked example frame is 0x%04x, expected 0x81B7", c);
    // The empty example frame gives 0x65AA with the epoch bit set (0x80)
    c = 16'hFFFF;
    c = crc_byte(c, 8'h2A);
    c = crc_byte(c, 8'h80);
    if (c != 16'h65AA) $fatal(1, "CRC of the empty example frame is 0x%04x, expected 0x65AA", c);
    check(1'b1, "CRC examples");
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  `include "ahs_tests.svh"
  `include "ahs_tests_reset_x.svh"

  initial begin
    longint s;
    if (!$value$plusargs("SEED=%d", s)) s = 1;
    seed = s;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    cfg_links   = LINKS;
    cfg_banks   = BANKS;
    cfg_buckets = BUCKETS;
    cfg_slots   = SLOTS;
    epoch_new(0, 1'b0, 1'b0);
    hdr_epochs.push_back(0);
    crc_self_check();
    $display("[%0t] test %s seed %0d LINKS %0d BUCKETS %0d SLOTS %0d", $time, test_name, seed,
             LINKS, BUCKETS, SLOTS);
    if (test_name == "reset_x") test_reset_x();
    else run_test(test_name);
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed > 0) $fatal(1, "test %s failed", test_name);
    $finish;
  end

endmodule
