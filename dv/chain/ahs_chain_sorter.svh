// ============================================================================
// ahs_chain_sorter.svh : sorter, link models and checks of chained testbenches
// ============================================================================
// Included in the body of a chained testbench. The testbench declares the
// sorter's parameters, LATENESS, the clocks and reset pins, sorter_sort_rst_n,
// BFM_FIRST_LINK, SORTER_BACKPRESSURE and WATCHDOG_US_DEFAULT ahead of the
// include, and its own run_command and lock_links.

// ==========================================================================
// Sorter
// ==========================================================================
logic [8*LINKS-1:0] phy_data;
logic [  LINKS-1:0] phy_k;
logic [  LINKS-1:0] phy_code_err;
logic [  LINKS-1:0] phy_disp_err;
logic               run_cmd_valid = 1'b0;
logic               run_cmd_ready;
logic [        1:0] run_cmd = 2'd0;
logic               run_active;
logic               sort_psel;
logic               sort_penable;
logic               sort_pwrite;
logic [       11:0] sort_paddr;
logic [       31:0] sort_pwdata;
logic [        3:0] sort_pstrb;
logic [        2:0] sort_pprot;
logic [       31:0] sort_prdata;
logic               sort_pready;
logic               sort_pslverr;

// Slice stream out of the sorter
logic               slice_tvalid;
logic               slice_tready;
logic [      255:0] slice_tdata;
logic [       31:0] slice_tkeep;
logic               slice_tlast;
logic [        1:0] slice_tuser;

ahs_top #(
    .LINKS  (LINKS),
    .BANKS  (BANKS),
    .BUCKETS(BUCKETS),
    .SLOTS  (SLOTS)
) u_sorter (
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
    .sort_rst_n   (sorter_sort_rst_n),
    .apb_psel     (sort_psel),
    .apb_penable  (sort_penable),
    .apb_pwrite   (sort_pwrite),
    .apb_paddr    (sort_paddr),
    .apb_pwdata   (sort_pwdata),
    .apb_pstrb    (sort_pstrb),
    .apb_pprot    (sort_pprot),
    .apb_prdata   (sort_prdata),
    .apb_pready   (sort_pready),
    .apb_pslverr  (sort_pslverr),
    .m_axis_tvalid(slice_tvalid),
    .m_axis_tready(slice_tready),
    .m_axis_tdata (slice_tdata),
    .m_axis_tkeep (slice_tkeep),
    .m_axis_tlast (slice_tlast),
    .m_axis_tuser (slice_tuser)
);

// ==========================================================================
// Link models and the sorter's register master
// ==========================================================================
longint seed;
string  test_name;

for (genvar l = BFM_FIRST_LINK; l < LINKS; l++) begin : g_link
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

ahs_apb_master u_sort_apb (
    .clk    (sort_clk),
    .psel   (sort_psel),
    .penable(sort_penable),
    .pwrite (sort_pwrite),
    .paddr  (sort_paddr),
    .pwdata (sort_pwdata),
    .pstrb  (sort_pstrb),
    .pprot  (sort_pprot),
    .prdata (sort_prdata),
    .pready (sort_pready),
    .pslverr(sort_pslverr)
);

// ==========================================================================
// Watchdog
// ==========================================================================
longint watchdog_us;

initial begin
  if (!$value$plusargs("WATCHDOG_US=%d", watchdog_us)) watchdog_us = WATCHDOG_US_DEFAULT;
  #(watchdog_us * 1000 * 1000);
  $display("[%0t] watchdog: test %s did not finish in %0d us", $time, test_name, watchdog_us);
  $display("%0d passed, %0d failed", checks_passed, checks_failed + 1);
  $fatal(1, "watchdog expired");
end

// ==========================================================================
// Sorter register access
// ==========================================================================
task automatic sort_write(input bit [11:0] addr, input bit [31:0] data);
  bit err;
  u_sort_apb.apb_write(addr, data, err);
  check(!err, $sformatf("sorter write 0x%03x answered PSLVERR", addr));
endtask

task automatic sort_read(input bit [11:0] addr, output bit [31:0] data);
  bit err;
  u_sort_apb.apb_read(addr, data, err);
  check(!err, $sformatf("sorter read 0x%03x answered PSLVERR", addr));
endtask

// ==========================================================================
// Sorter set-up and command tracking
// ==========================================================================
task automatic sorter_defaults();
  cfg_links        = LINKS;
  cfg_banks        = BANKS;
  cfg_buckets      = BUCKETS;
  cfg_slots        = SLOTS;
  cfg_lateness     = (4 * BUCKETS - 36 < LATENESS) ? 4 * BUCKETS - 36 : LATENESS;
  cfg_quota        = SLOTS / 2;
  cfg_lock_frames  = 2;
  cfg_wild_links   = '0;
  cfg_backpressure = SORTER_BACKPRESSURE;
  for (int l = 0; l < 16; l++) begin
    cfg_col_min[l]      = 8'd0;
    cfg_col_max[l]      = 8'd255;
    cfg_row_min[l]      = 8'd0;
    cfg_row_max[l]      = 8'd255;
    for (int e = 0; e < 16; e++) cfg_mask[l][e] = '0;
    bfm_rate[l]         = 0.0;
    bfm_late_max[l]     = 0;
    bfm_wait[l]         = 60;
    bfm_gen[l]          = 1'b0;
    bfm_babble[l]       = 1'b0;
    bfm_crc_rate[l]     = 0.0;
    bfm_jump_rate[l]    = 0.0;
    bfm_sym_rate[l]     = 0.0;
    bfm_trunc_rate[l]   = 0.0;
    bfm_epoch_rate[l]   = 0.0;
    bfm_lol_rate[l]     = 0.0;
    bfm_hold[l]         = 1'b0;
    bfm_flush[l]        = 1'b0;
    bfm_next_fault[l]   = FAULT_NONE;
    bfm_empty_frames[l] = 0;
  end
  axis_ready_prob = 1.0;
  axis_stall      = 1'b0;
endtask

// Times with a command pending, for the barrier bounds of the model
bit cmd_busy_q;
bit ready_low_q;

always @(posedge link_clk) begin
  bit busy;
  bit low;
  busy = (run_cmd_ready !== 1'b1) && link_rst_n && sorter_sort_rst_n;
  if (busy && !cmd_busy_q) cmd_busy_from.push_back(link_edge_at($time));
  if (!busy && cmd_busy_q) cmd_busy_to.push_back(link_edge_at($time));
  cmd_busy_q = busy;
  low = (run_cmd_ready !== 1'b1);
  if (low && !ready_low_q) ready_low_from.push_back(link_edge_at($time));
  if (!low && ready_low_q) ready_low_to.push_back(link_edge_at($time));
  ready_low_q = low;
end

task automatic wait_cmd_done();
  int waited;
  waited = 0;
  while (run_cmd_ready !== 1'b1 && waited < 100000) begin
    @(posedge link_clk);
    waited++;
  end
  check(run_cmd_ready === 1'b1, "run_cmd_ready did not return after a command");
endtask

// ==========================================================================
// Sorter statistics against its model
// ==========================================================================
// After a sort-domain reset the sort counters restart and the link-side
// ones do not, so only the sort side is compared
task automatic check_sorter_stats(input bit link_side = 1'b1);
  bit [31:0] v[16];
  longint    sort_sum;
  for (int l = 0; l < LINKS; l++) begin
    for (int c = 0; c < 16; c++) sort_read(12'(AHS_REG_STAT_BASE + 64 * l + 4 * c), v[c]);
    sort_sum = 0;
    for (int c = 9; c < 16; c++) sort_sum += v[c];
    if (link_side) begin
      check(longint'(v[0]) - v[1] - v[2] - v[3] - v[4] == sort_sum,
            $sformatf("link %0d: HITS_IN %0d less link drops differs from the sort counters' sum %0d", l, v[0],
                      sort_sum));
      for (int c = 0; c < 9; c++) begin
        if (c == 6) continue;
        check(v[c] >= link_lo[l][c] && v[c] <= link_hi[l][c],
              $sformatf("link %0d counter %0d is %0d, model %0d to %0d", l, c, v[c], link_lo[l][c],
                        link_hi[l][c]));
      end
      check(longint'(v[6]) == bfm_symbols[l], $sformatf("link %0d SYMBOL %0d, sent %0d", l, v[6],
                                                        bfm_symbols[l]));
    end
    check(longint'(v[15]) == out_per_link_rst[l],
          $sformatf("link %0d STORED %0d, output %0d", l, v[15], out_per_link_rst[l]));
    for (int c = 9; c < 15; c++) begin
      check(v[c] >= sort_lo[l][c-9] && v[c] <= sort_hi[l][c-9],
            $sformatf("link %0d counter %0d is %0d, model %0d to %0d", l, c, v[c], sort_lo[l][c-9],
                      sort_hi[l][c-9]));
    end
  end
endtask

// ==========================================================================
// Test arguments, run start, DRAIN and the result line
// ==========================================================================
// Sorter as in use case 1
task automatic sorter_start();
  sort_write(AHS_REG_LATENESS, LATENESS);
  cfg_lateness = LATENESS;
  lock_links();
  run_command(AHS_CMD_TS_RESET);
  wait_cmd_done();
  run_command(AHS_CMD_RUN_START);
  wait_cmd_done();
  check(run_active === 1'b1, "run_active not set after RUN_START");
endtask

// Record of a command at its acceptance edge, then the offer is withdrawn
task automatic command_taken(input bit [1:0] code);
  cmd_rec_t c;
  c.at_edge = link_edge_at($time);
  c.code    = int'(code);
  cmd_log.push_back(c);
  if (code == AHS_CMD_TS_RESET) begin
    epoch_new(c.at_edge, ~epoch_bit_of[epoch_now()], 1'b1);
    hdr_epochs.push_back(epoch_now());
  end
  if (code == AHS_CMD_RUN_START) seq_relax = 1'b1;
  @(negedge link_clk);
  run_cmd_valid = 1'b0;
  run_cmd       = 2'd0;
endtask

task automatic sorter_drain(input longint clocks);
  longint waited;
  run_command(AHS_CMD_DRAIN);
  waited = 0;
  while (run_active === 1'b1 && waited < clocks) begin
    @(posedge link_clk);
    waited++;
  end
  check(run_active === 1'b0, "run_active still set after DRAIN");
endtask

task automatic check_sorter_stopped();
  bit [31:0] value;
  sort_read(AHS_REG_STATUS, value);
  check(value[AHS_STATUS_RUNNING] == 1'b0, "sorter still running after DRAIN");
endtask

function automatic void test_args(input string default_name);
  longint s;
  if (!$value$plusargs("SEED=%d", s)) s = 1;
  seed = s;
  if (!$value$plusargs("TEST=%s", test_name)) test_name = default_name;
endfunction

task automatic finish_test();
  $display("%0d passed, %0d failed", checks_passed, checks_failed);
  if (checks_failed > 0) $fatal(1, "test %s failed", test_name);
  $finish;
endtask
