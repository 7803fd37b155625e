// ============================================================================
// tb_chain_cdb.sv : hit buffers feeding the sorter's links
// ============================================================================
/*verilator coverage_off*/
`timescale 1ps / 1ps

module tb_chain_cdb;
  import ahs_tb_pkg::*;
  import ahs_model_pkg::*;
  import ahs_cdb_model_pkg::*;

  parameter int LINKS   = 12;
  parameter int BANKS   = 4;
  parameter int BUCKETS = 256;
  parameter int SLOTS   = 32;
  parameter int BLOCKS  = 2;
  parameter int PAIRS   = 128;
  parameter int DEPTH   = 1024;

  `include "ahs_defs.vh"
  `include "ahs_regs.vh"

  localparam int PAIR_W = (PAIRS > 1) ? $clog2(PAIRS) : 1;

  // Use case 1 on every link, and the triggered load of the hit buffer
  localparam real LINK_HITS_PER_TICK = 0.2;
  localparam int  LATE_MAX           = 250;
  localparam int  LATENESS           = 750;
  localparam real TRIG_HITS_PER_TICK = 0.64;
  localparam real TRIGGERS_PER_TICK  = 0.008;

  // The blocks drive the first links, link models the rest
  localparam int  BFM_FIRST_LINK      = BLOCKS;
  localparam bit  SORTER_BACKPRESSURE = 1'b0;
  localparam int  WATCHDOG_US_DEFAULT = 400;

  // Clocks from a pixel hit to its EoC, up to the specification's T_COL,
  // and hits an EoC holds
  localparam int  PIXEL_DELAY_MAX    = 64;
  localparam int  EOC_DEPTH          = 8;

  // Clocks by which the blocks' TS_RESET pulse follows the offer of the
  // sorter's command. At 0 the pulse is in the clock that ends at the edge
  // accepting the command, so the blocks' tick and the sorter's R are both 0
  // after that edge.
  localparam int  TS_PIN_LEAD        = 0;

  // Hit buffer registers
  localparam bit [11:0] CDB_REG_CTRL   = 12'h008;
  localparam bit [11:0] CDB_REG_STATUS = 12'h00C;
  localparam bit [11:0] CDB_REG_COUNT  = 12'h040;
  localparam int        CDB_COUNTERS   = 15;

  // ==========================================================================
  // Clocks and reset pins
  // ==========================================================================
  logic link_clk = 1'b0;
  logic sort_clk = 1'b0;
  logic link_rst_n = 1'b1;
  logic sort_rst_n = 1'b1;
  logic cdb_rst_n = 1'b1;

  // The sorter's sort-domain pin is sort_rst_n itself
  wire  sorter_sort_rst_n = sort_rst_n;

  always #(LINK_HALF) link_clk = ~link_clk;
  always #(SORT_HALF) sort_clk = ~sort_clk;

  // A falling edge on every pin clears every asynchronously reset flop
  initial begin
    #1;
    link_rst_n = 1'b0;
    sort_rst_n = 1'b0;
    cdb_rst_n  = 1'b0;
  end

`include "ahs_chain_sorter.svh"

  // ==========================================================================
  // Sorter output
  // ==========================================================================
  ahs_axis_sink #(
      .LINKS(LINKS)
  ) u_sink (
      .clk      (sort_clk),
      .rst_pin_n(sort_rst_n),
      .seed     (seed),
      .tvalid   (slice_tvalid),
      .tready   (slice_tready),
      .tdata    (slice_tdata),
      .tkeep    (slice_tkeep),
      .tlast    (slice_tlast),
      .tuser    (slice_tuser)
  );

  // ==========================================================================
  // Hit buffers
  // ==========================================================================
  // One APB master serves every block; apb_target selects the block
  logic              cdb_psel;
  logic              cdb_penable;
  logic              cdb_pwrite;
  logic [      11:0] cdb_paddr;
  logic [      31:0] cdb_pwdata;
  logic [       3:0] cdb_pstrb;
  logic [       2:0] cdb_pprot;
  logic [      31:0] cdb_prdata;
  logic              cdb_pready;
  logic              cdb_pslverr;
  int                apb_target;
  logic [      31:0] block_prdata   [BLOCKS];
  logic [BLOCKS-1:0] block_pready;
  logic [BLOCKS-1:0] block_pslverr;

  assign cdb_prdata  = block_prdata[apb_target];
  assign cdb_pready  = block_pready[apb_target];
  assign cdb_pslverr = block_pslverr[apb_target];

  ahs_apb_master u_cdb_apb (
      .clk    (link_clk),
      .psel   (cdb_psel),
      .penable(cdb_penable),
      .pwrite (cdb_pwrite),
      .paddr  (cdb_paddr),
      .pwdata (cdb_pwdata),
      .pstrb  (cdb_pstrb),
      .pprot  (cdb_pprot),
      .prdata (cdb_prdata),
      .pready (cdb_pready),
      .pslverr(cdb_pslverr)
  );

  // Pins and knobs of every block
  logic   [BLOCKS-1:0] ts_reset_pin = '0;
  logic   [BLOCKS-1:0] trigger_pin = '0;
  bit                  hits_on;
  real                 hit_rate;
  bit                  triggers_on;
  bit     [BLOCKS-1:0] matrix_busy;
  int                  frames_seen    [BLOCKS];
  longint              hits_made      [BLOCKS];
  longint              hits_sent      [BLOCKS];
  int                  worst_age      [BLOCKS];
  longint              eoc_lost       [BLOCKS];
  int                  block_sent_hit [$];
  cdb_model            cdb            [BLOCKS];

  for (genvar b = 0; b < BLOCKS; b++) begin : g_cdb
    logic [      11:0] ts_gray;
    logic [ PAIRS-1:0] eoc_pending;
    logic              eoc_read;
    logic [PAIR_W-1:0] eoc_addr;
    logic              eoc_rvalid;
    logic [      31:0] eoc_rhit;
    logic              eoc_repoch;
    logic [       7:0] link_data;
    logic              link_k;
    logic [      31:0] prdata;
    logic              pready;
    logic              pslverr;

    ahs_cdb_top #(
        .PAIRS(PAIRS),
        .DEPTH(DEPTH)
    ) u_cdb (
        .clk        (link_clk),
        .rst_n      (cdb_rst_n),
        .ts_reset   (ts_reset_pin[b]),
        .trigger    (trigger_pin[b]),
        .ts_gray    (ts_gray),
        .eoc_pending(eoc_pending),
        .eoc_read   (eoc_read),
        .eoc_addr   (eoc_addr),
        .eoc_rvalid (eoc_rvalid),
        .eoc_rhit   (eoc_rhit),
        .eoc_repoch (eoc_repoch),
        .link_data  (link_data),
        .link_k     (link_k),
        .apb_psel   (cdb_psel && apb_target == b),
        .apb_penable(cdb_penable),
        .apb_pwrite (cdb_pwrite),
        .apb_paddr  (cdb_paddr),
        .apb_pwdata (cdb_pwdata),
        .apb_pstrb  (cdb_pstrb),
        .apb_pprot  (cdb_pprot),
        .apb_prdata (prdata),
        .apb_pready (pready),
        .apb_pslverr(pslverr)
    );

    assign block_prdata[b]  = prdata;
    assign block_pready[b]  = pready;
    assign block_pslverr[b] = pslverr;

    // The block drives the link in place of a link model, with no symbol error
    assign phy_data[8*b+:8] = link_data;
    assign phy_k[b]         = link_k;
    assign phy_code_err[b]  = 1'b0;
    assign phy_disp_err[b]  = 1'b0;

    // ------------------------------------------------------------------------
    // Random numbers of this block
    // ------------------------------------------------------------------------
    longint unsigned rng;
    bit              seeded;

    function automatic longint unsigned rnd64();
      rng = rng_next(rng);
      return rng_out(rng);
    endfunction

    function automatic int unsigned rnd32();
      longint unsigned v;
      v = rnd64();
      return v[63:32];
    endfunction

    function automatic real rnd_real();
      return rng_to_real(rnd64());
    endfunction

    function automatic int poisson(input real lambda);
      real u, p, f;
      int  k;
      if (lambda <= 0.0) return 0;
      u = rnd_real();
      p = $exp(-lambda);
      f = p;
      k = 0;
      while (u > f && k < 64) begin
        k++;
        p = p * lambda / k;
        f = f + p;
      end
      return k;
    endfunction

    function automatic bit [10:0] gray_to_tick(input bit [10:0] gray);
      bit [10:0] t;
      t[10] = gray[10];
      for (int i = 9; i >= 0; i--) t[i] = t[i+1] ^ gray[i];
      return t;
    endfunction

    // ------------------------------------------------------------------------
    // Pixel matrix
    // ------------------------------------------------------------------------
    // Each hit is a hit_log entry of link b; its EoC holds hit_log indices
    int     eoc_hits   [PAIRS][$];
    bit     eoc_epoch  [int];
    int     flight_hit [$];
    longint flight_at  [$];
    int     by_word    [bit [31:0]][$];
    logic   read_seen  [2];
    int     read_pair  [2];
    int     return_pair;

    initial begin
      eoc_pending = '0;
      eoc_rvalid  = 1'b0;
      eoc_rhit    = '0;
      eoc_repoch  = 1'b0;
      read_seen   = '{1'b0, 1'b0};
      return_pair = -1;
    end

    // Reads sampled at edge n are answered in the cycle after edge n + 1
    always @(posedge link_clk) begin
      longint n;
      n = link_edge_at($time);
      if (cdb_rst_n !== 1'b1) begin
        read_seen[0] = 1'b0;
        read_seen[1] = 1'b0;
      end else begin
        read_seen[1] = read_seen[0];
        read_pair[1] = read_pair[0];
        read_seen[0] = (eoc_read === 1'b1);
        read_pair[0] = int'(eoc_addr);
        if (cdb[b] != null && return_pair >= 0)
          cdb[b].read_return(n, return_pair, eoc_rvalid, eoc_rhit, eoc_repoch);
      end
    end

    always @(negedge link_clk) begin
      longint    n;
      int        count;
      int        e;
      int        hi;
      int        pair;
      int        at;
      hit_rec_t  h;
      bit [10:0] tick;
      bit [31:0] word;

      if (!seeded) begin
        rng    = seed_mix(seed, 211 + b);
        seeded = 1'b1;
      end
      n = link_edge_at($time);

      // Return of the read sampled one edge earlier
      eoc_rvalid  = 1'b0;
      return_pair = -1;
      if (read_seen[1]) begin
        return_pair = read_pair[1];
        if (read_pair[1] < PAIRS && eoc_hits[read_pair[1]].size() > 0) begin
          hi          = eoc_hits[read_pair[1]].pop_front();
          eoc_rvalid  = 1'b1;
          eoc_rhit    = {hit_log[hi].column, hit_log[hi].row, hit_log[hi].ts, hit_log[hi].tot};
          eoc_repoch  = eoc_epoch[hi];
        end
      end

      // New hits latch the timestamp bus of this cycle
      if (hits_on && cdb_rst_n === 1'b1) begin
        count = poisson(hit_rate);
        e     = epoch_at(n);
        for (int i = 0; i < count; i++) begin
          pair     = int'(rnd32() % PAIRS);
          tick     = gray_to_tick(ts_gray[10:0]);
          h.link   = b;
          h.epoch  = e;
          h.t_true = int'(n - epoch_start[e]);
          h.frame  = -1;
          h.column = 8'({pair, 1'(rnd32())});
          h.row    = 8'(rnd32());
          h.tot    = 5'(rnd32());
          h.ts     = tick;
          check(tick == 11'(h.t_true) && ts_gray[11] == epoch_bit_of[e],
                $sformatf("block %0d timestamp bus %0d epoch %0d in the cycle of R %0d epoch bit %0d", b, tick,
                          ts_gray[11], h.t_true, epoch_bit_of[e]));
          hit_log.push_back(h);
          hi            = hit_log.size() - 1;
          eoc_epoch[hi] = ts_gray[11];
          word          = {h.column, h.row, h.ts, h.tot};
          by_word[word].push_back(hi);
          hits_made[b]++;
          at = flight_at.size();
          flight_at.push_back(n + longint'(rnd32() % (PIXEL_DELAY_MAX + 1)));
          flight_hit.push_back(hi);
          while (at > 0 && flight_at[at-1] > flight_at[at]) begin
            longint ta;
            int     th;
            ta              = flight_at[at-1];
            flight_at[at-1] = flight_at[at];
            flight_at[at]   = ta;
            th              = flight_hit[at-1];
            flight_hit[at-1] = flight_hit[at];
            flight_hit[at]  = th;
            at--;
          end
        end
      end

      // Hits reach their EoC, which drops what it has no room for
      while (flight_at.size() > 0 && flight_at[0] <= n) begin
        hi = flight_hit.pop_front();
        void'(flight_at.pop_front());
        if (eoc_hits[hit_log[hi].column >> 1].size() < EOC_DEPTH) eoc_hits[hit_log[hi].column >> 1].push_back(hi);
        else eoc_lost[b]++;
      end

      matrix_busy[b] = (flight_at.size() > 0);
      for (int p = 0; p < PAIRS; p++) begin
        eoc_pending[p] = (eoc_hits[p].size() > 0);
        if (eoc_hits[p].size() > 0) matrix_busy[b] = 1'b1;
      end

      // Trigger pin, Poisson in time
      trigger_pin[b] = triggers_on && cdb_rst_n === 1'b1 && (rnd_real() < TRIGGERS_PER_TICK);
    end

    // Pins, reset and the timestamp bus to the model
    bit in_reset = 1'b0;

    always @(posedge link_clk) begin
      longint n;
      n = link_edge_at($time);
      if (cdb[b] != null) begin
        if (cdb_rst_n !== 1'b1 && !in_reset) begin
          in_reset = 1'b1;
          cdb[b].reset_assert(n);
        end else if (cdb_rst_n === 1'b1 && in_reset) begin
          in_reset = 1'b0;
          cdb[b].reset_release(n);
        end
        cdb[b].ts_bus(n, ts_gray);
        if (cdb_rst_n === 1'b1) begin
          if (trigger_pin[b] === 1'b1) cdb[b].trigger(n);
          if (ts_reset_pin[b] === 1'b1) cdb[b].ts_reset(n);
        end
        if (n % 256 == 0) cdb[b].step(n);
      end
    end

    // ------------------------------------------------------------------------
    // Link monitor: frames of the block, to both models
    // ------------------------------------------------------------------------
    localparam int MON_HUNT  = 0;
    localparam int MON_COMMA = 1;
    localparam int MON_COUNT = 2;
    localparam int MON_BODY  = 3;

    int        mon_state;
    longint    mon_comma;
    bit [ 7:0] mon_counter;
    bit        mon_epoch;
    int        mon_n;
    bit [ 7:0] mon_bytes[$];
    bit [15:0] mon_crc;

    function automatic void frame_done(input longint n);
      bit   [31:0] words[$];
      bit   [15:0] got;
      frame_rec_t  fr;
      int          hi;
      int          idx[$];
      for (int i = 0; i < mon_n; i++)
        words.push_back({mon_bytes[4*i], mon_bytes[4*i+1], mon_bytes[4*i+2], mon_bytes[4*i+3]});
      got = {mon_bytes[4*mon_n], mon_bytes[4*mon_n+1]};
      check(got == mon_crc, $sformatf("block %0d frame at edge %0d: CRC 0x%04x, computed 0x%04x", b, mon_comma,
                                      got, mon_crc));
      frames_seen[b]++;
      if (got != mon_crc) return;
      if (cdb[b] != null) cdb[b].frame(mon_comma, n, mon_counter, mon_epoch, words);

      // Sent hits back to their matrix records
      for (int i = 0; i < words.size(); i++) begin
        if (by_word.exists(words[i]) && by_word[words[i]].size() > 0) begin
          hi = by_word[words[i]].pop_front();
          idx.push_back(hi);
        end else begin
          check(1'b0, $sformatf("block %0d sent hit 0x%08x that the matrix never made", b, words[i]));
        end
      end
      fr.link       = b;
      fr.kind       = FK_GOOD;
      fr.first_hit  = frame_hits.size();
      fr.nhits      = idx.size();
      fr.parsed     = idx.size();
      fr.comma_edge = mon_comma;
      fr.last_edge  = n;
      fr.epoch      = (idx.size() > 0) ? hit_log[idx[0]].epoch : epoch_at(mon_comma - 1);
      fr.epoch_bit  = mon_epoch;
      fr.counter    = mon_counter;
      fr.wild       = 1'b0;
      for (int i = 0; i < idx.size(); i++) begin
        if (n - epoch_start[hit_log[idx[i]].epoch] - hit_log[idx[i]].t_true > worst_age[b])
          worst_age[b] = int'(n - epoch_start[hit_log[idx[i]].epoch] - hit_log[idx[i]].t_true);
        hit_log[idx[i]].frame = frame_log.size();
        frame_hits.push_back(idx[i]);
        block_sent_hit.push_back(idx[i]);
      end
      frame_log.push_back(fr);
      hits_sent[b] += idx.size();
    endfunction

    always @(posedge link_clk) begin
      longint n;
      bit     comma;
      n = link_edge_at($time);
      if (cdb_rst_n !== 1'b1) begin
        mon_state = MON_HUNT;
      end else begin
        comma = (link_k === 1'b1 && link_data === AHS_K28_5);
        case (mon_state)
          MON_HUNT: begin
            if (comma) begin
              mon_state = MON_COMMA;
              mon_comma = n;
            end
          end
          MON_COMMA: begin
            if (comma) begin
              mon_comma = n;
            end else if (link_k !== 1'b0) begin
              check(1'b0, $sformatf("block %0d: K character 0x%02x after a comma at edge %0d", b, link_data, n));
              mon_state = MON_HUNT;
            end else begin
              mon_counter = link_data;
              mon_crc     = crc_byte(16'hFFFF, link_data);
              mon_state   = MON_COUNT;
            end
          end
          MON_COUNT: begin
            check(link_k === 1'b0 && link_data[6:5] == 2'b00 && link_data[4:0] <= 5'd16,
                  $sformatf("block %0d: count byte 0x%02x (K %0d) at edge %0d", b, link_data, link_k, n));
            mon_epoch = link_data[7];
            mon_n     = int'(link_data[4:0]);
            mon_crc   = crc_byte(mon_crc, link_data);
            mon_bytes.delete();
            mon_state = MON_BODY;
          end
          default: begin
            if (link_k !== 1'b0) begin
              check(1'b0, $sformatf("block %0d: frame at edge %0d cut by a K character at edge %0d", b,
                                    mon_comma, n));
              mon_state = comma ? MON_COMMA : MON_HUNT;
              mon_comma = n;
            end else begin
              mon_bytes.push_back(link_data);
              if (mon_bytes.size() <= 4 * mon_n) mon_crc = crc_byte(mon_crc, link_data);
              if (mon_bytes.size() == 4 * mon_n + 2) begin
                frame_done(n);
                mon_state = MON_HUNT;
              end
            end
          end
        endcase
      end
    end
  end

  // ==========================================================================
  // Register access
  // ==========================================================================
  // Every access of a block goes to its model with the edge that ends it
  task automatic cdb_write(input int b, input bit [11:0] addr, input bit [31:0] data, input bit expect_err = 1'b0);
    bit err;
    apb_target = b;
    u_cdb_apb.apb_write(addr, data, err);
    cdb[b].apb_write(link_edge_at($time), addr, data, 4'hF, err);
    check(err == expect_err, $sformatf("block %0d write 0x%03x: PSLVERR %0d, expected %0d", b, addr, err,
                                       expect_err));
  endtask

  task automatic cdb_read(input int b, input bit [11:0] addr, output bit [31:0] data);
    bit err;
    apb_target = b;
    u_cdb_apb.apb_read(addr, data, err);
    cdb[b].apb_read(link_edge_at($time), addr, data, err);
    check(!err, $sformatf("block %0d read 0x%03x answered PSLVERR", b, addr));
  endtask

  // ==========================================================================
  // Sorter set-up and run control
  // ==========================================================================
  // Both domains of the sorter and every block, released together
  task automatic reset_all();
    if ($time < 2) #2;
    link_rst_n = 1'b0;
    sort_rst_n = 1'b0;
    cdb_rst_n  = 1'b0;
    repeat (4) @(posedge link_clk);
    @(negedge sort_clk);
    sort_rst_n = 1'b1;
    @(negedge link_clk);
    link_rst_n = 1'b1;
    cdb_rst_n  = 1'b1;
    repeat (8) @(posedge link_clk);
  endtask

  // Offers a command until it is accepted. A TS_RESET goes to the blocks'
  // pins at once, so the command is offered only while run_cmd_ready is
  // high and its acceptance edge is known.
  task automatic run_command(input bit [1:0] code);
    int       waited;
    bit       to_blocks;
    to_blocks = (code == AHS_CMD_TS_RESET);
    waited = 0;
    @(negedge link_clk);
    while (run_cmd_ready !== 1'b1 && waited < 20000) begin
      @(negedge link_clk);
      waited++;
    end
    check(run_cmd_ready === 1'b1, $sformatf("run_cmd_ready low for %0d link clocks before command %0d", waited,
                                            code));
    if (to_blocks) fork
      begin
        repeat (TS_PIN_LEAD) @(negedge link_clk);
        ts_reset_pin = '1;
        @(negedge link_clk);
        ts_reset_pin = '0;
      end
    join_none
    run_cmd_valid = 1'b1;
    run_cmd       = code;
    @(posedge link_clk);
    check(run_cmd_ready === 1'b1, $sformatf("run command %0d not accepted at the first edge", code));
    command_taken(code);
  endtask

  // Link models send empty frames, the blocks their keepalive frames, until
  // every receiver is locked
  task automatic lock_links();
    int        waited;
    bit        busy;
    bit [31:0] value;
    for (int l = BLOCKS; l < LINKS; l++) bfm_empty_frames[l] = 3;
    waited = 0;
    do begin
      repeat (64) @(posedge link_clk);
      busy = 1'b0;
      for (int l = BLOCKS; l < LINKS; l++) if (bfm_empty_frames[l] > 0) busy = 1'b1;
      sort_read(AHS_REG_LOCK_STATE, value);
      if (value[LINKS-1:0] != '1) busy = 1'b1;
      waited += 64;
    end while (busy && waited < 400000);
    check(!busy, $sformatf("receivers not locked (LOCK_STATE 0x%03x)", value[LINKS-1:0]));
    repeat (8) @(posedge link_clk);
  endtask

  task automatic wait_links_idle();
    int waited;
    bit busy;
    waited = 0;
    do begin
      @(posedge link_clk);
      busy = 1'b0;
      for (int l = BLOCKS; l < LINKS; l++)
        if (bfm_empty_frames[l] > 0 || bfm_busy_now[l] || bfm_queued[l] > 0) busy = 1'b1;
      waited++;
    end while (busy && waited < 100000);
    check(!busy, "link models did not finish sending");
    repeat (4) @(posedge link_clk);
  endtask

  // Every EoC read and every block idle with an empty buffer
  task automatic wait_blocks_idle();
    int        waited;
    bit        busy;
    bit [31:0] value;
    waited = 0;
    do begin
      repeat (32) @(posedge link_clk);
      busy = (matrix_busy != '0);
      if (!busy) begin
        for (int b = 0; b < BLOCKS; b++) begin
          cdb_read(b, CDB_REG_STATUS, value);
          if (!value[1]) busy = 1'b1;
        end
      end
      waited += 32;
    end while (busy && waited < 200000);
    check(!busy, "hit buffers did not go idle");
  endtask

  // Traffic goes on while every block's STATUS, HITS_READ, SENT and one more
  // counter in turn are read for its model
  int read_turn;

  task automatic traffic_for(input longint ps);
    longint    stop_at;
    bit [31:0] value;
    stop_at = $time + ps;
    while ($time + 200 * LINK_PERIOD < stop_at) begin
      repeat (200) @(posedge link_clk);
      for (int b = 0; b < BLOCKS; b++) begin
        cdb_read(b, CDB_REG_STATUS, value);
        cdb_read(b, CDB_REG_COUNT, value);
        cdb_read(b, CDB_REG_COUNT + 12'd4, value);
        cdb_read(b, CDB_REG_COUNT + 12'(4 * (read_turn % CDB_COUNTERS)), value);
      end
      read_turn++;
    end
    if (stop_at > $time) #(stop_at - $time);
  endtask

  // ==========================================================================
  // Checks of each block and of its hits at the sorter
  // ==========================================================================
  task automatic check_blocks();
    bit [31:0] value;
    bit [31:0] lock;
    bit [31:0] stat[16];
    for (int b = 0; b < BLOCKS; b++) begin
      for (int k = 0; k < CDB_COUNTERS; k++) cdb_read(b, CDB_REG_COUNT + 12'(4 * k), value);
      cdb[b].finish(link_edge_at($time));
      $display("[%0t] block %0d counters: read %0d, sent %0d, discarded %0d, old epoch %0d, flushed %0d, frames %0d",
               $time, b, cdb[b].counter_value(C_HITS_READ), cdb[b].counter_value(C_SENT),
               cdb[b].counter_value(C_DISCARDED), cdb[b].counter_value(C_OLD_EPOCH), cdb[b].counter_value(C_FLUSHED),
               cdb[b].counter_value(C_FRAMES));
      $display("[%0t] block %0d: %0d hits made, %0d lost in full EoCs, %0d sent in %0d frames, model %0d checks passed, %0d failed",
               $time, b, hits_made[b], eoc_lost[b], hits_sent[b], frames_seen[b], cdb[b].checks_passed,
               cdb[b].checks_failed);
      $display("[%0t] block %0d: oldest hit %0d ticks at the sampling of its frame's last byte, limit %0d", $time, b,
               worst_age[b], LATENESS - 31);
      check(worst_age[b] <= LATENESS - 31, $sformatf("block %0d sent a hit %0d ticks old, above %0d", b, worst_age[b],
                                                     LATENESS - 31));
      checks_passed += cdb[b].checks_passed;
      checks_failed += cdb[b].checks_failed;
    end

    // The sorter's receivers took every frame of the blocks
    sort_read(AHS_REG_LOCK_STATE, lock);
    for (int b = 0; b < BLOCKS; b++) begin
      check(lock[b], $sformatf("link %0d of block %0d not locked at the end", b, b));
      for (int c = 0; c < 16; c++) sort_read(12'(AHS_REG_STAT_BASE + 64 * b + 4 * c), stat[c]);
      check(stat[1] == 0 && stat[2] == 0 && stat[3] == 0 && stat[4] == 0 && stat[5] == 0 && stat[6] == 0 &&
            stat[7] == 0 && stat[8] == 0,
            $sformatf("link %0d: code %0d, crc %0d, sync %0d, fifo overflow %0d, jumps %0d, symbols %0d, lock losses %0d, crc frames %0d",
                      b, stat[1], stat[2], stat[3], stat[4], stat[5], stat[6], stat[7], stat[8]));
      check(stat[11] == 0, $sformatf("link %0d: %0d hits of the block late at the sorter", b, stat[11]));
      check(longint'(stat[15]) == hits_sent[b], $sformatf("link %0d: %0d hits stored, %0d sent by the block", b,
                                                          stat[15], hits_sent[b]));
    end
  endtask

  // After the sorter's model ran: every hit of a block is stored for certain
  task automatic check_block_hits();
    int shown;
    int bad;
    shown = 0;
    bad   = 0;
    foreach (block_sent_hit[i]) begin
      if (hit_set[block_sent_hit[i]] != (1 << OC_STORED)) begin
        bad++;
        if (shown < 10) begin
          shown++;
          $display("  block hit link %0d T %0d ts %0d frame %0d: outcomes 0x%03x", hit_log[block_sent_hit[i]].link,
                   hit_log[block_sent_hit[i]].t_true, hit_log[block_sent_hit[i]].ts,
                   hit_log[block_sent_hit[i]].frame, hit_set[block_sent_hit[i]]);
        end
      end
    end
    check(bad == 0, $sformatf("%0d of %0d hits of the blocks are not stored for certain at the sorter", bad,
                              block_sent_hit.size()));
  endtask

  task automatic run_model();
    int fails;
    predict();
    fails = score();
    $display("[%0t] sorter model: %0d hits in %0d frames, %0d slices, %0d hits out, %0d output mismatches", $time,
             hit_log.size(), frame_log.size(), slice_log.size(), out_words.size(), fails);
  endtask

  // ==========================================================================
  // The chained run
  // ==========================================================================
  task automatic test_chain_cdb(input bit triggered, input int ts_resets);
    int traffic_us;

    // Triggers select about one hit in thirty, so the triggered runs are longer
    if (!$value$plusargs("TRAFFIC_US=%d", traffic_us)) traffic_us = triggered ? 48 : 24;
    sorter_defaults();
    reset_all();

    // Blocks at their reset values, in the mode of the test
    for (int b = 0; b < BLOCKS; b++) begin
      cdb_write(b, CDB_REG_CTRL, {30'd0, !triggered, 1'b0});
      cdb_write(b, CDB_REG_CTRL, {30'd0, !triggered, 1'b1});
    end

    sorter_start();

    // Hits on every link, and triggers at the blocks
    for (int l = BLOCKS; l < LINKS; l++) begin
      bfm_rate[l]     = LINK_HITS_PER_TICK;
      bfm_late_max[l] = LATE_MAX;
      bfm_gen[l]      = 1'b1;
    end
    hit_rate    = triggered ? TRIG_HITS_PER_TICK : LINK_HITS_PER_TICK;
    hits_on     = 1'b1;
    triggers_on = triggered;
    for (int r = 0; r < ts_resets; r++) begin
      traffic_for(longint'(traffic_us) * 1000000 / (ts_resets + 1));
      run_command(AHS_CMD_TS_RESET);
      wait_cmd_done();
    end
    traffic_for(longint'(traffic_us) * 1000000 / (ts_resets + 1));
    $display("[%0t] traffic: %0d hits in %0d us", $time, hit_log.size(), traffic_us);

    // Matrix and links stop; everything queued is sent
    hits_on     = 1'b0;
    triggers_on = 1'b0;
    for (int l = BLOCKS; l < LINKS; l++) bfm_gen[l] = 1'b0;
    for (int l = BLOCKS; l < LINKS; l++) bfm_flush[l] = 1'b1;
    wait_blocks_idle();
    wait_links_idle();
    repeat (200) @(posedge link_clk);
    check_blocks();

    sorter_drain(200000);
    repeat (2000) @(posedge link_clk);

    run_model();
    check_sorter_stats();
    check_block_hits();
    check_sorter_stopped();
    for (int b = 0; b < BLOCKS; b++) check(hits_sent[b] > 0, $sformatf("block %0d sent no hit", b));
  endtask

  initial begin
    test_args("chain_cdb");
    for (int b = 0; b < BLOCKS; b++) cdb[b] = new($sformatf("block %0d", b), PAIRS, DEPTH);
    epoch_new(0, 1'b0, 1'b0);
    hdr_epochs.push_back(0);
    $display("[%0t] test %s seed %0d LINKS %0d BLOCKS %0d PAIRS %0d DEPTH %0d", $time, test_name, seed, LINKS,
             BLOCKS, PAIRS, DEPTH);
    case (test_name)
      "chain_cdb":          test_chain_cdb(1'b0, 0);
      "chain_cdb_trig":     test_chain_cdb(1'b1, 0);
      "chain_cdb_ts_reset": test_chain_cdb(1'b0, 2);
      "chain_cdb_trig_ts_reset": test_chain_cdb(1'b1, 2);
      default:              check(1'b0, $sformatf("no test named %s", test_name));
    endcase
    finish_test();
  end

endmodule
