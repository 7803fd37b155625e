// ============================================================================
// tb_tf_top.sv : top-level testbench of ahs_tf_top
// ============================================================================
/*verilator coverage_off*/
`timescale 1ps / 1ps

module tb_tf_top;
  import ahs_tb_pkg::*;
  import ahs_tf_model_pkg::*;
  import ahs_tf_accuracy_pkg::*;
  import ahs_tf_tb_pkg::*;

  parameter int LINKS     = 12;
  parameter int H         = 32;
  parameter int OUT_DEPTH = 64;

  localparam longint PERIOD = 2222;

  // ==========================================================================
  // Clock and reset pin
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #(PERIOD / 2) clk = ~clk;

  // A falling edge clears every asynchronously reset flop
  initial begin
    #1;
    rst_n = 1'b0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic         s_axis_tvalid;
  logic         s_axis_tready;
  logic [255:0] s_axis_tdata;
  logic [ 31:0] s_axis_tkeep;
  logic         s_axis_tlast;
  logic [  1:0] s_axis_tuser;
  logic         m_axis_tvalid;
  logic         m_axis_tready;
  logic [255:0] m_axis_tdata;
  logic [ 31:0] m_axis_tkeep;
  logic         m_axis_tlast;
  logic [  1:0] m_axis_tuser;
  logic         apb_psel;
  logic         apb_penable;
  logic         apb_pwrite;
  logic [ 11:0] apb_paddr;
  logic [ 31:0] apb_pwdata;
  logic [  3:0] apb_pstrb;
  logic [  2:0] apb_pprot;
  logic [ 31:0] apb_prdata;
  logic         apb_pready;
  logic         apb_pslverr;

`ifdef AHS_GATES
  // A netlist is synthesized for one parameter set and takes none
  ahs_tf_top u_dut (
`else
  ahs_tf_top #(
      .LINKS    (LINKS),
      .H        (H),
      .OUT_DEPTH(OUT_DEPTH)
  ) u_dut (
`endif
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .apb_psel     (apb_psel),
      .apb_penable  (apb_penable),
      .apb_pwrite   (apb_pwrite),
      .apb_paddr    (apb_paddr),
      .apb_pwdata   (apb_pwdata),
      .apb_pstrb    (apb_pstrb),
      .apb_pprot    (apb_pprot),
      .apb_prdata   (apb_prdata),
      .apb_pready   (apb_pready),
      .apb_pslverr  (apb_pslverr)
  );

  // ==========================================================================
  // Bus-functional models
  // ==========================================================================
  longint seed;
  string  test_name;

  ahs_tf_slice_src u_src (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(s_axis_tvalid),
      .tready(s_axis_tready),
      .tdata (s_axis_tdata),
      .tkeep (s_axis_tkeep),
      .tlast (s_axis_tlast),
      .tuser (s_axis_tuser)
  );

  ahs_tf_track_sink u_sink (
      .clk   (clk),
      .rst_n (rst_n),
      .seed  (seed),
      .tvalid(m_axis_tvalid),
      .tready(m_axis_tready),
      .tdata (m_axis_tdata),
      .tkeep (m_axis_tkeep),
      .tlast (m_axis_tlast),
      .tuser (m_axis_tuser)
  );

  ahs_apb_master u_apb (
      .clk    (clk),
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

  // ==========================================================================
  // Model and register shadows
  // ==========================================================================
  tf_model      model;
  tf_settings_t settings;       // value of the registers now
  tf_settings_t versions[$];    // one per settings write since the reset
  longint       version_done[$];
  int           version_used;
  bit           ctrl_enable;
  bit           counters_quiet = 1'b1;
  bit           sync_watch;

  // ==========================================================================
  // Input monitor
  // ==========================================================================
  always @(posedge clk) begin
    if (s_axis_tvalid === 1'b1) begin
      in_valid++;
      if (s_axis_tready !== 1'b1) in_held++;
    end
    if (s_axis_tvalid === 1'b1 && s_axis_tready === 1'b1) begin
      in_beats++;
      model.beat(s_axis_tdata, s_axis_tkeep, s_axis_tlast, s_axis_tuser, cycle);
    end
    if (!ctrl_enable) model.enable_break = 1'b1;
  end

  // Track beats on consecutive clocks. With the output always ready the FIFO
  // holds no backlog, so a run of n beats left the fit in n clocks.
  longint track_run;
  longint track_run_max;

  always @(posedge clk) begin
    if (m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1 && m_axis_tuser === 2'd0) track_run++;
    else track_run = 0;
    if (sink_ready_prob >= 1.0 && !sink_stall && track_run > track_run_max) track_run_max = track_run;
  end

  // No port takes or offers a transfer while the reset pin is low, nor at the
  // first two edges after it rises, which the synchronizer still holds. The
  // first edge of a run is skipped, because a flop that starts at a random
  // value without a reset edge at its own input clears only at that edge.
  int since_rise;

  always @(posedge clk) begin
    since_rise = (rst_n === 1'b1) ? since_rise + 1 : 0;
    if ($time > PERIOD && (rst_n === 1'b0 || (since_rise > 0 && since_rise <= 2 && sync_watch))) begin
      check(s_axis_tready !== 1'b1, $sformatf("s_axis_tready high in reset (%0d edges after the pin)", since_rise));
      check(apb_pready !== 1'b1, $sformatf("apb_pready high in reset (%0d edges after the pin)", since_rise));
      check(m_axis_tvalid !== 1'b1, $sformatf("m_axis_tvalid high in reset (%0d edges after the pin)", since_rise));
    end
    if (rst_n === 1'b0) sync_watch = 1'b1;
  end

  // ==========================================================================
  // Packet checks
  // ==========================================================================
  int     packets_checked;
  int     tracks_checked;
  int     accuracy_applied;
  longint latency_max;
  longint latency_sum;
  string  latency_worst;
  longint latency_over;
  longint cands_total;
  longint seeds_total;
  longint span_sum;
  longint header_gap_sum;
  longint header_gaps;
  longint last_header_out;
  bit     found[string];
  bit [255:0] trailer_of[int];
  longint latency_of[int];
  longint pairs_total;
  longint narrowed_total;
  longint cut_below;
  longint cut_above;
  int     triple_seen[string];
  int     mismatch_reports;

  function automatic string track_key(input bit [29:0] bucket, input bit [31:0] inner, input bit [31:0] middle,
                                      input bit [31:0] outer, input bit [2:0] prev);
    return $sformatf("%0d %07x %07x %07x %0d", bucket, inner[31:5], middle[31:5], outer[31:5], prev);
  endfunction

  function automatic bit same_packet(input tf_packet a, input tf_packet b);
    bit [255:0] ta[$];
    bit [255:0] tb[$];
    if (a.header != b.header || a.trailer != b.trailer) return 1'b0;
    if (a.tracks.size() != b.tracks.size()) return 1'b0;
    ta = a.tracks;
    tb = b.tracks;
    ta.sort();
    tb.sort();
    foreach (ta[i]) if (ta[i] != tb[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void report_difference(input tf_step s, input tf_packet exp, input tf_packet got);
    bit [255:0] ta[$];
    bit [255:0] tb[$];
    int         shown;
    if (mismatch_reports >= 10) return;
    mismatch_reports++;
    $display("[%0t] step %0d (B %0d, epoch %0d, adjacent %0d) differs from the model", $time, s.index,
             s.bucket, s.epoch, s.adjacent);
    if (exp.header != got.header) $display("  header  got %h\n          exp %h", got.header, exp.header);
    if (exp.trailer != got.trailer)
      for (int w = 0; w < 8; w++)
        if (word_of(exp.trailer, w) != word_of(got.trailer, w))
          $display("  trailer word %0d got %08x exp %08x", w, word_of(got.trailer, w), word_of(exp.trailer, w));
    ta = exp.tracks;
    tb = got.tracks;
    $display("  tracks got %0d exp %0d", tb.size(), ta.size());
    shown = 0;
    foreach (ta[i]) begin
      int at[$];
      at = tb.find_first_index(x) with (x == ta[i]);
      if (at.size() == 0 && shown < 6) begin
        $display("  missing %h", ta[i]);
        shown++;
      end else if (at.size() > 0) tb.delete(at[0]);
    end
    foreach (tb[i]) if (i < 6) $display("  extra   %h", tb[i]);
  endfunction

  function automatic void check_packet(input tf_packet got);
    tf_step     s;
    tf_packet   exp;
    int         low;
    int         high;
    int         chosen;
    string      reason;
    bit         applied;
    longint     cut_below_step;
    longint     cut_above_step;
    cut_below_step = 0;
    cut_above_step = 0;
    if (model.pending.size() == 0) begin
      check(1'b0, $sformatf("packet of B %0d without an accepted slice", got.header[61:32]));
      return;
    end
    s = model.pending.pop_front();

    // settings: any single switch point the specification allows
    low = version_used;
    for (int v = version_used + 1; v < versions.size(); v++) if (version_done[v] < s.hdr_cycle) low = v;
    high = low;
    for (int v = low + 1; v < versions.size(); v++) if (version_done[v] < got.hdr_cycle) high = v;
    chosen = -1;
    for (int v = low; v <= high && chosen < 0; v++) begin
      exp = tf_calc::predict(s, versions[v], H);
      if (same_packet(exp, got)) chosen = v;
    end
    if (chosen < 0) begin
      exp = tf_calc::predict(s, versions[low], H);
      report_difference(s, exp, got);
      check(1'b0, $sformatf("packet of step %0d (B %0d) equals the model", s.index, s.bucket));
      chosen = low;
    end else begin
      check(1'b1, "packet equals the model");
    end

    // Later sets that give the same packet may still cut other pairs, which
    // only CUT_PAIRS shows, so its count is kept as a range
    for (int v = chosen + 1; v <= high; v++) begin
      tf_packet alt;
      alt = tf_calc::predict(s, versions[v], H);
      if (!same_packet(alt, got)) continue;
      if (alt.cut < exp.cut) cut_below_step = (exp.cut - alt.cut > cut_below_step) ? exp.cut - alt.cut : cut_below_step;
      if (alt.cut > exp.cut) cut_above_step = (alt.cut - exp.cut > cut_above_step) ? alt.cut - exp.cut : cut_above_step;
    end
    cut_below += cut_below_step;
    cut_above += cut_above_step;
    version_used = chosen;
    model.add_step_counts(exp);
    note_step(s, exp, got.trl_cycle);
    cands_total += exp.cands;
    seeds_total += exp.seeds;

    // accuracy, independently of the model
    foreach (got.tracks[i]) begin
      bit ok;
      ok = tf_accuracy::check_track(s.geom, got.tracks[i], reason, applied);
      if (applied) accuracy_applied++;
      check(ok, $sformatf("track accuracy in B %0d:%s", s.bucket, reason));
      found[track_key(s.bucket, word_of(got.tracks[i], 0), word_of(got.tracks[i], 1),
                      word_of(got.tracks[i], 2), got.tracks[i][98:96])] = 1'b1;
      begin
        string key;
        key = $sformatf("%07x %07x %07x", got.tracks[i][31:5], got.tracks[i][63:37], got.tracks[i][95:69]);
        if (triple_seen.exists(key)) triple_seen[key]++;
        else triple_seen[key] = 1;
      end
    end

    // figures
    trailer_of[int'(s.bucket)] = got.trailer;
    packets_checked++;
    tracks_checked += got.tracks.size();
    latency_sum += got.trl_cycle - s.trl_cycle;
    span_sum += got.trl_cycle - got.hdr_cycle;
    if (packets_checked > 1) begin
      header_gap_sum += got.hdr_cycle - last_header_out;
      header_gaps++;
    end
    last_header_out = got.hdr_cycle;
    latency_of[int'(s.bucket)] = got.trl_cycle - s.trl_cycle;
    pairs_total += exp.pairs;
    narrowed_total += exp.narrowed;
    if (got.trl_cycle - s.trl_cycle > 128) latency_over++;
    if (got.trl_cycle - s.trl_cycle > latency_max) begin
      latency_max   = got.trl_cycle - s.trl_cycle;
      latency_worst = $sformatf("step %0d (B %0d, %0d seeds, %0d candidates, %0d hits)", s.index, s.bucket,
                                exp.seeds, exp.cands, s.hits);
    end
  endfunction

  function automatic void drain_packets();
    while (out_packets.size() > 0) check_packet(out_packets.pop_front());
  endfunction

  always @(negedge clk) drain_packets();

  // ==========================================================================
  // Register access
  // ==========================================================================
  function automatic bit is_settings(input bit [11:0] addr);
    return addr >= 12'h008 && addr <= 12'h034 && addr != 12'h00C;
  endfunction

  function automatic bit [31:0] masked(input bit [31:0] old, input bit [31:0] data, input bit [3:0] strb);
    bit [31:0] v;
    v = old;
    for (int b = 0; b < 4; b++) if (strb[b]) v[8*b+:8] = data[8*b+:8];
    return v;
  endfunction

  // Register value expected on read-back of a settings register
  function automatic bit [31:0] settings_word(input bit [11:0] addr);
    case (addr)
      12'h008: return {29'd0, 2'(settings.charge), ctrl_enable};
      12'h010: return 32'(settings.wt);
      12'h014: return 32'(settings.wp_in);
      12'h018: return 32'(settings.wz_in);
      12'h01C: return 32'(settings.wp_out);
      12'h020: return 32'(settings.wz_out);
      12'h024: return 32'(settings.kappa_max);
      12'h028: return 32'(settings.dz_max);
      12'h02C: return 32'(settings.cand_max);
      12'h030: return 32'(settings.wp_pair);
      12'h034: return 32'(settings.wz_pair);
      12'h038: return 32'(model.ratio_phi);
      12'h03C: return 32'(model.ratio_z);
      default: return 32'd0;
    endcase
  endfunction

  function automatic void settings_apply(input bit [11:0] addr, input bit [31:0] data, input bit [3:0] strb);
    bit [31:0] v;
    v = masked(settings_word(addr), data, strb);
    case (addr)
      12'h008: begin
        ctrl_enable     = v[0];
        settings.charge = int'(v[2:1]);
      end
      12'h010: settings.wt = (v[1:0] == 2'd3) ? 2 : int'(v[1:0]);
      12'h014: settings.wp_in = int'(v[15:0]);
      12'h018: settings.wz_in = int'(v[15:0]);
      12'h01C: settings.wp_out = int'(v[15:0]);
      12'h020: settings.wz_out = int'(v[15:0]);
      12'h024: settings.kappa_max = longint'(v);
      12'h028: settings.dz_max = longint'(v);
      12'h02C: settings.cand_max = (v[3:0] == 4'd0) ? 1 : int'(v[3:0]);
      12'h030: settings.wp_pair = int'(v[15:0]);
      12'h034: settings.wz_pair = int'(v[15:0]);
      default: ;
    endcase
  endfunction

  function automatic bit addr_mapped(input bit [11:0] addr);
    if (addr < 12'h040) return 1'b1;
    if (addr >= 12'h040 && addr < 12'h040 + 4 * COUNTERS) return 1'b1;
    if (addr >= 12'h400 && addr < 12'h400 + 32 * LINKS) return 1'b1;
    return 1'b0;
  endfunction

  // Every access goes through one process, which keeps the shadows
  typedef struct {
    bit        write;
    bit [11:0] addr;
    bit [31:0] data;
    bit [3:0]  strb;
    int        id;
  } apb_request_t;

  apb_request_t apb_requests[$];
  int           apb_issued;
  int           apb_served;
  bit [31:0]    apb_data;
  bit           apb_error;

  initial begin
    apb_request_t r;
    bit [11:0]    word_addr;
    forever begin
      wait (apb_requests.size() > 0);
      r = apb_requests.pop_front();
      word_addr = {r.addr[11:2], 2'b00};
      if (r.write) u_apb.apb_write(r.addr, r.data, apb_error, r.strb);
      else u_apb.apb_read(r.addr, apb_data, apb_error);
      if (r.write && !apb_error && is_settings(word_addr)) begin
        settings_apply(word_addr, r.data, r.strb);
        versions.push_back(settings);
        version_done.push_back(cycle - 1);
      end
      if (r.write && !apb_error && (word_addr == 12'h038 || word_addr == 12'h03C))
        model.ratio_write(word_addr == 12'h03C, r.data, r.strb);
      if (r.write && !apb_error && word_addr >= 12'h400 && word_addr < 12'h400 + 32 * LINKS)
        model.geom_write((word_addr - 12'h400) / 32, (word_addr % 32) / 4, r.data, r.strb);
      if (r.write && !apb_error && word_addr >= 12'h040 && word_addr < 12'h040 + 4 * COUNTERS && counters_quiet)
        model.count[(word_addr - 12'h040) / 4] = 0;
      apb_served = r.id;
    end
  end

  task automatic reg_access(input bit write, input bit [11:0] addr, input bit [31:0] data, input bit [3:0] strb,
                            output bit [31:0] rdata, output bit err);
    apb_request_t r;
    r.write = write;
    r.addr  = addr;
    r.data  = data;
    r.strb  = strb;
    r.id    = ++apb_issued;
    apb_requests.push_back(r);
    wait (apb_served == r.id);
    rdata = apb_data;
    err   = apb_error;
  endtask

  // A write; expect_err 2 accepts either answer
  task automatic reg_write(input bit [11:0] addr, input bit [31:0] data, input int expect_err = 0,
                           input bit [3:0] strb = 4'hF);
    bit        err;
    bit [31:0] unused;
    reg_access(1'b1, addr, data, strb, unused, err);
    if (expect_err != 2)
      check(err == expect_err[0], $sformatf("write 0x%03x: PSLVERR %0d, expected %0d", addr, err, expect_err));
  endtask

  task automatic reg_read(input bit [11:0] addr, output bit [31:0] data, input bit expect_err = 1'b0);
    bit err;
    reg_access(1'b0, addr, 32'd0, 4'h0, data, err);
    check(err == expect_err, $sformatf("read 0x%03x: PSLVERR %0d, expected %0d", addr, err, expect_err));
  endtask

  task automatic reg_expect(input bit [11:0] addr, input bit [31:0] value, input bit [31:0] mask = '1,
                            input string what = "");
    bit [31:0] data;
    reg_read(addr, data);
    check((data & mask) == (value & mask),
          $sformatf("%s 0x%03x reads 0x%08x, expected 0x%08x (mask 0x%08x)", what, addr, data, value, mask));
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================
  function automatic void shadows_reset();
    model.reset();
    settings     = settings_reset();
    ctrl_enable  = 1'b0;
    versions.delete();
    version_done.delete();
    versions.push_back(settings);
    version_done.push_back(-1);
    version_used = 0;
    pairs_total  = 0;
    cut_below    = 0;
    cut_above    = 0;
  endfunction

  // Pin low for the given clocks from a falling edge; packets already out
  // are checked, everything in flight is lost
  task automatic pin_reset(input int clocks, input bit flush_source = 1'b1);
    @(negedge clk);
    drain_packets();
    rst_n = 1'b0;
    shadows_reset();
    if (flush_source) u_src.flush();
    repeat (clocks) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // ==========================================================================
  // Watchdog
  // ==========================================================================
  longint watchdog_cycles;

  always @(posedge clk) begin
    if (watchdog_cycles > 0 && cycle > watchdog_cycles) begin
      $display("[%0t] watchdog: test %s did not finish in %0d clocks", $time, test_name, watchdog_cycles);
      $display("%0d passed, %0d failed", checks_passed, checks_failed + 1);
      $fatal(1, "watchdog expired");
    end
  end

  // ==========================================================================
  // Tests
  // ==========================================================================
  `include "ahs_tf_tests.svh"
  `include "ahs_tf_tests_more.svh"
  `include "ahs_tf_tests_slots.svh"
  `include "ahs_tf_tests_pair.svh"

  initial begin
    longint s;
    if (!$value$plusargs("SEED=%d", s)) s = 1;
    seed = s;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("WATCHDOG=%d", watchdog_cycles)) watchdog_cycles = 400000;
    rng_seed(seed, 3);
    geo_links = LINKS;
    model = new(LINKS, H);
    shadows_reset();
    $display("[%0t] test %s seed %0d LINKS %0d H %0d OUT_DEPTH %0d", $time, test_name, seed, LINKS, H,
             OUT_DEPTH);
    run_test(test_name);
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed > 0) $fatal(1, "test %s failed", test_name);
    $finish;
  end

endmodule
