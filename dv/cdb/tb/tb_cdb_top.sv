// ============================================================================
// tb_cdb_top.sv : top-level testbench of ahs_cdb_top
// ============================================================================
/*verilator coverage_off*/
`timescale 1ps / 1ps

module tb_cdb_top;
  import ahs_tb_pkg::*;
  import ahs_cdb_tb_pkg::*;

  parameter int PAIRS = 128;
  parameter int DEPTH = 1024;

  localparam int PAIR_W = (PAIRS > 1) ? $clog2(PAIRS) : 1;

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
  logic              ts_reset = 1'b0;
  logic              trigger;
  logic [      11:0] ts_gray;
  logic [ PAIRS-1:0] eoc_pending;
  logic              eoc_read;
  logic [PAIR_W-1:0] eoc_addr;
  logic              eoc_rvalid;
  logic [      31:0] eoc_rhit;
  logic              eoc_repoch;
  logic [       7:0] link_data;
  logic              link_k;
  logic              apb_psel;
  logic              apb_penable;
  logic              apb_pwrite;
  logic [      11:0] apb_paddr;
  logic [      31:0] apb_pwdata;
  logic [       3:0] apb_pstrb;
  logic [       2:0] apb_pprot;
  logic [      31:0] apb_prdata;
  logic              apb_pready;
  logic              apb_pslverr;

`ifdef AHS_GATES
  // A netlist is synthesized for one parameter set and takes none
  ahs_cdb_top u_dut (
`else
  ahs_cdb_top #(
      .PAIRS(PAIRS),
      .DEPTH(DEPTH)
  ) u_dut (
`endif
      .clk        (clk),
      .rst_n      (rst_n),
      .ts_reset   (ts_reset),
      .trigger    (trigger),
      .ts_gray    (ts_gray),
      .eoc_pending(eoc_pending),
      .eoc_read   (eoc_read),
      .eoc_addr   (eoc_addr),
      .eoc_rvalid (eoc_rvalid),
      .eoc_rhit   (eoc_rhit),
      .eoc_repoch (eoc_repoch),
      .link_data  (link_data),
      .link_k     (link_k),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr)
  );

  // ==========================================================================
  // Bus-functional models
  // ==========================================================================
  longint seed;
  string  test_name;

  ahs_cdb_matrix #(
      .PAIRS (PAIRS),
      .PAIR_W(PAIR_W)
  ) u_matrix (
      .clk        (clk),
      .rst_n      (rst_n),
      .ts_gray    (ts_gray),
      .eoc_pending(eoc_pending),
      .eoc_read   (eoc_read),
      .eoc_addr   (eoc_addr),
      .eoc_rvalid (eoc_rvalid),
      .eoc_rhit   (eoc_rhit),
      .eoc_repoch (eoc_repoch)
  );

  ahs_cdb_trigger_src u_trigger (
      .clk    (clk),
      .trigger(trigger)
  );

  ahs_cdb_link_mon u_link (
      .clk      (clk),
      .link_data(link_data),
      .link_k   (link_k)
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
  // Reference model and register shadows
  // ==========================================================================
  ahs_cdb_model_pkg::cdb_model model;

  bit        ctrl_enable    = 1'b0;
  bit        ctrl_mode      = 1'b0;
  int        set_latency    = LATENCY_RESET;
  int        set_window     = WINDOW_RESET;
  int        set_age_limit  = 0;
  int        set_frame_max  = FRAME_MAX_RESET;
  int        set_idle_frame = 0;
  bit [31:0] set_pair_enable[4];

  // ==========================================================================
  // Pin monitors, sampled at the rising edge; clock numbers are edge numbers
  // ==========================================================================
  typedef struct {
    longint    cycle;
    bit [10:0] tick;         // decoded bus in that cycle
    int        epoch;        // epoch count of the bus
  } trigger_rec_t;

  class id_list;
    int ids[$];
  endclass

  trigger_rec_t triggers[$];
  id_list       unsent[bit [32:0]];
  int           bus_epoch            = 0;
  bit           bus_epoch_bit        = 1'b0;
  bit           bus_seen             = 1'b0;
  bit           in_reset             = 1'b0;
  longint       reset_cycle          = 0;
  longint       release_cycle        = 0;
  longint       returns_valid        = 0;
  longint       returns_empty        = 0;
  longint       triggers_seen        = 0;
  longint       triggers_unsure      = 0;   // where the block may still be in reset
  longint       last_sent_return     = -1;
  longint       frames_checked       = 0;
  longint       frames_full          = 0;   // frames of FRAME_MAX hits
  longint       sent_total           = 0;
  longint       returns_at_clear     = 0;
  longint       empty_at_clear       = 0;
  longint       triggers_at_clear    = 0;
  longint       frames_seen_at_clear = 0;
  longint       sent_at_clear        = 0;

  // Histories for the window scores: ENABLE and PAIR_ENABLE values with the
  // access cycle of their write, clocks at whose end the ring is cleared, and
  // the first clock of every epoch on the bus
  typedef struct {
    longint    access;
    int        word;       // -1 for CTRL.ENABLE
    bit [31:0] value;
  } enable_rec_t;

  enable_rec_t  enable_hist[$];
  bit           bus_epoch_of[4096];   // epoch bit on the bus, by clock modulo 4096
  longint       clear_at[$];
  longint       epoch_change[$];

  // Round-robin prediction
  bit           rr_known        = 1'b0;
  int           rr_last         = 0;
  int           rr_read_k       = -1;
  int           rr_read_k1      = -1;
  bit           rr_flags[];
  longint       rr_checked      = 0;
  int           rr_reports      = 0;

  // Read-rate and pair-wait figures
  longint       rate_clocks     = 0;   // clocks after one with three or more flags up
  longint       rate_reads      = 0;
  longint       pending_since[];
  longint       last_read_at[];
  longint       pair_wait_max   = 0;
  int           pair_wait_pair  = -1;
  int           pending_last    = 0;
  bit           figures_on      = 1'b0;

  // Latency of sent hits
  longint       latency_hist[16];
  longint       latency_max     = 0;
  longint       latency_sum     = 0;
  longint       latency_count   = 0;
  longint       latency_over    = 0;
  int           latency_limit   = 160;
  bit           latency_on      = 1'b0;
  bit           latency_check   = 1'b1;   // the limit is a target of the triggered load only

  function automatic int count_pending();
    int n;
    n = 0;
    for (int p = 0; p < PAIRS; p++) if (eoc_pending[p] === 1'b1) n++;
    return n;
  endfunction

  always @(posedge clk) begin
    longint clock;
    clock = cycle + 1;

    // reset pin
    if (rst_n !== 1'b1 && !in_reset) begin
      in_reset    = 1'b1;
      reset_cycle = cycle;
      model.reset_assert(clock);
    end else if (rst_n === 1'b1 && in_reset) begin
      enable_rec_t e;
      in_reset      = 1'b0;
      release_cycle = cycle;
      if (cycle > 10) $display("[%0t] reset pin high in clock %0d", $time, cycle);
      clear_at.push_back(cycle + 4);
      e.access = cycle + 4;
      e.word   = -2;
      e.value  = '0;
      enable_hist.push_back(e);
      rr_known = 1'b0;
      model.reset_release(clock);
    end

    model.ts_bus(clock, ts_gray);

    // epoch of the timestamp bus
    bus_epoch_of[cycle % 4096] = (ts_gray[11] === 1'b1);
    if (!$isunknown(ts_gray)) begin
      if (bus_seen && ts_gray[11] != bus_epoch_bit) begin
        bus_epoch++;
        epoch_change.push_back(cycle);
      end
      bus_epoch_bit = ts_gray[11];
      bus_seen      = 1'b1;
    end

    if (ts_reset === 1'b1 && rst_n === 1'b1) begin
      if (cycle < reset_cycle + 12) $display("[%0t] TS_RESET pulse in clock %0d", $time, cycle);
      model.ts_reset(clock);
      clear_at.push_back(cycle + 1);
    end else if (ts_reset === 1'b1) begin
      model.ts_reset(clock);
    end

    if (trigger === 1'b1) begin
      trigger_rec_t t;
      t.cycle   = cycle;
      t.tick    = gray_decode(ts_gray[10:0]);
      t.epoch   = bus_epoch;
      triggers.push_back(t);
      if (cycle <= release_cycle + 2) triggers_unsure++;
      else triggers_seen++;
      model.trigger(clock);
    end

    // returns on the pins in this cycle
    while (returns_q.size() > 0 && returns_q[0].cycle <= cycle) begin
      tb_return_t r;
      r = returns_q.pop_front();
      check(r.cycle == cycle, $sformatf("read return of cycle %0d handled at %0d", r.cycle, cycle));
      check(eoc_rvalid === r.valid && (!r.valid || (eoc_rhit === r.word && eoc_repoch === r.epoch_bit)),
            "read return on the pins as the matrix drove it");
      model.read_return(clock, r.pair, r.valid, r.word, r.epoch_bit);
      if (r.read_cycle < reset_cycle) begin
        // issued before the last reset, lost
      end else if (r.valid) begin
        bit [32:0] key;
        key = {r.epoch_bit, r.word};
        if (!unsent.exists(key)) unsent[key] = new();
        unsent[key].ids.push_back(r.id);
        returns_valid++;
      end else begin
        returns_empty++;
      end
    end

    // read rate and pair waits
    if (figures_on && rst_n === 1'b1) begin
      if (pending_last >= 3) begin
        rate_clocks++;
        if (eoc_read === 1'b1) rate_reads++;
      end
      for (int p = 0; p < PAIRS; p++) begin
        if (eoc_read === 1'b1 && eoc_addr == PAIR_W'(p)) begin
          if (pending_since[p] >= 0 && cycle - pending_since[p] > pair_wait_max) begin
            pair_wait_max  = cycle - pending_since[p];
            pair_wait_pair = p;
          end
          pending_since[p] = -1;
          last_read_at[p]  = cycle;
        end else if (eoc_pending[p] === 1'b1 && pending_since[p] < 0 && cycle - last_read_at[p] >= READ_LATENCY) begin
          pending_since[p] = cycle;
        end else if (eoc_pending[p] !== 1'b1) begin
          pending_since[p] = -1;
        end
      end
    end
    pending_last = count_pending();

    // round robin: the read of this clock from the flags of the last
    if (rst_n === 1'b1) begin
      int expect_pair;
      bit reading;
      reading = (eoc_read === 1'b1);
      if (rr_known) begin
        expect_pair = -1;
        for (int i = 1; i <= PAIRS && expect_pair < 0; i++) begin
          int p;
          p = (rr_last + i) % PAIRS;
          if (rr_flags[p] && p != rr_read_k && p != rr_read_k1) expect_pair = p;
        end
        rr_checked++;
        if (!(reading == (expect_pair >= 0) && (!reading || int'(eoc_addr) == expect_pair)) && rr_reports++ < 10)
          check(1'b0, $sformatf("read in clock %0d: %s, round robin gives %s", cycle,
                                reading ? $sformatf("pair %0d", eoc_addr) : "none",
                                (expect_pair >= 0) ? $sformatf("pair %0d", expect_pair) : "none"));
      end
      rr_read_k1 = rr_read_k;
      rr_read_k  = reading ? int'(eoc_addr) : -1;
      if (reading) begin
        rr_last  = int'(eoc_addr);
        rr_known = 1'b1;
      end
      for (int p = 0; p < PAIRS; p++) rr_flags[p] = (eoc_pending[p] === 1'b1);
    end else begin
      rr_known   = 1'b0;
      rr_read_k  = -1;
      rr_read_k1 = -1;
    end
  end

  // ==========================================================================
  // Frames, taken at the falling edge after the monitor parsed them
  // ==========================================================================
  // Frame end against the later of the due clock and the classification clock
  function automatic void note_latency(input int id);
    longint due;
    longint from;
    longint latency;
    int     bin;
    due     = hits[id].hit_cycle + set_latency + set_window;
    from    = hits[id].return_cycle + 1;
    if (!ctrl_mode && due > from) from = due;
    latency = hits[id].sent_cycle - from;
    bin     = int'(latency / 16);
    if (bin > 15) bin = 15;
    if (bin < 0) bin = 0;
    latency_hist[bin]++;
    latency_sum += latency;
    latency_count++;
    if (latency > latency_max) latency_max = latency;
    if (latency > latency_limit) begin
      latency_over++;
      if (latency_check && latency_over <= 5)
        check(1'b0, $sformatf("%s: frame ends %0d clocks after its due or classification clock, above %0d",
                              hit_text(id), latency, latency_limit));
    end
  endfunction

  function automatic void take_frame(input tb_frame_t f);
    frames_checked++;
    check(f.epoch_bit == bus_epoch_of[f.comma_cycle % 4096],
          $sformatf("frame 0x%02x with its comma in clock %0d carries epoch bit %0d, the bus shows %0d", f.counter,
                    f.comma_cycle, f.epoch_bit, bus_epoch_of[f.comma_cycle % 4096]));
    if (f.count == set_frame_max) frames_full++;
    model.frame(f.comma_cycle + 1, f.end_cycle + 1, f.counter, f.epoch_bit, f.words);
    foreach (f.words[i]) begin
      bit [32:0] key;
      int        id;
      key = {f.epoch_bit, f.words[i]};
      sent_total++;
      if (!unsent.exists(key) || unsent[key].ids.size() == 0) begin
        check(1'b0, $sformatf("sent hit 0x%08x (epoch %0d) was never read or was sent before", f.words[i],
                              f.epoch_bit));
        continue;
      end
      id = unsent[key].ids.pop_front();
      if (unsent[key].ids.size() == 0) unsent.delete(key);
      hits[id].sent_count++;
      hits[id].sent_cycle = f.end_cycle;
      check(hits[id].return_cycle > last_sent_return,
            $sformatf("%s sent in read order (last sent hit returned at %0d)", hit_text(id), last_sent_return));
      last_sent_return = hits[id].return_cycle;
      if (latency_on) note_latency(id);
    end
  endfunction

  always @(negedge clk) begin
    while (frames_q.size() > 0) take_frame(frames_q.pop_front());
    if (cycle % 256 == 0) model.step(cycle);
  end

  // ==========================================================================
  // Register access, one process for every access
  // ==========================================================================
  typedef struct {
    bit        write;
    bit [11:0] addr;
    bit [31:0] data;
    bit [3:0]  strb;
    int        id;
  } apb_request_t;

  apb_request_t apb_requests[$];
  int           apb_issued = 0;
  int           apb_served = 0;
  bit [31:0]    apb_data   = '0;
  bit           apb_error  = 1'b0;
  longint       apb_clock  = 0;

  function automatic void shadow_write(input bit [11:0] addr, input bit [31:0] data);
    case (addr)
      R_CTRL: begin
        ctrl_enable = data[0];
        ctrl_mode   = data[1];
      end
      R_LATENCY:    set_latency = int'(data[8:0]);
      R_WINDOW:     set_window = int'(data[5:0]);
      R_AGE_LIMIT:  set_age_limit = int'(data[10:0]);
      R_FRAME_MAX: begin
        frame_max_before  = frame_max_now;
        frame_max_now     = int'(data[4:0]);
        frame_max_changed = cycle;
        set_frame_max     = int'(data[4:0]);
      end
      R_IDLE_FRAME: set_idle_frame = int'(data[15:0]);
      default: begin
        if (addr >= R_PAIR_ENABLE && addr < R_PAIR_ENABLE + 16)
          set_pair_enable[(addr - R_PAIR_ENABLE) / 4] = data & pair_word_all((addr - R_PAIR_ENABLE) / 4);
      end
    endcase
  endfunction

  // An accepted write with the access cycle apb_clock - 1
  function automatic void note_write(input bit [11:0] addr, input bit [31:0] data, input bit [3:0] strb);
    longint    access;
    bit [31:0] merged;
    access = apb_clock - 1;
    merged = register_value(addr);
    for (int b = 0; b < 4; b++) if (strb[b]) merged[8*b+:8] = data[8*b+:8];
    if (addr == R_CTRL) begin
      enable_rec_t e;
      e.access = access;
      e.word   = -1;
      e.value  = merged;
      enable_hist.push_back(e);
      if (merged[1] != ctrl_mode) clear_at.push_back(access + 1);
    end
    if (addr == R_LATENCY || addr == R_WINDOW) clear_at.push_back(access + 1);
    if (addr >= R_PAIR_ENABLE && addr < R_PAIR_ENABLE + 16) begin
      enable_rec_t e;
      e.access = access;
      e.word   = int'((addr - R_PAIR_ENABLE) / 4);
      e.value  = merged;
      enable_hist.push_back(e);
    end
    shadow_write(addr, merged);
  endfunction

  function automatic bit [31:0] register_value(input bit [11:0] addr);
    case (addr)
      R_CTRL:       return {30'd0, ctrl_mode, ctrl_enable};
      R_LATENCY:    return 32'(set_latency);
      R_WINDOW:     return 32'(set_window);
      R_AGE_LIMIT:  return 32'(set_age_limit);
      R_FRAME_MAX:  return 32'(set_frame_max);
      R_IDLE_FRAME: return 32'(set_idle_frame);
      default: begin
        if (addr >= R_PAIR_ENABLE && addr < R_PAIR_ENABLE + 16) return set_pair_enable[(addr - R_PAIR_ENABLE) / 4];
        return 32'd0;
      end
    endcase
  endfunction

  initial begin
    apb_request_t r;
    forever begin
      wait (apb_requests.size() > 0);
      r = apb_requests.pop_front();
      if (r.write) u_apb.apb_write(r.addr, r.data, apb_error, r.strb);
      else u_apb.apb_read(r.addr, apb_data, apb_error);
      apb_clock = cycle;
      if (r.write) begin
        model.apb_write(apb_clock, r.addr, r.data, r.strb, apb_error);
        if (!apb_error) note_write({r.addr[11:2], 2'b00}, r.data, r.strb);
      end else begin
        model.apb_read(apb_clock, r.addr, apb_data, apb_error);
      end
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
      check(err == expect_err[0], $sformatf("write 0x%08x to 0x%03x: PSLVERR %0d, expected %0d", data, addr, err,
                                            expect_err));
  endtask

  task automatic reg_write_err(input bit [11:0] addr, input bit [31:0] data, output bit err);
    bit [31:0] unused;
    reg_access(1'b1, addr, data, 4'hF, unused, err);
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
  // Watchdog
  // ==========================================================================
  longint watchdog_cycles = 0;

  always @(posedge clk) begin
    if (watchdog_cycles > 0 && cycle > watchdog_cycles) begin
      $display("[%0t] watchdog: test %s did not finish in %0d clocks", $time, test_name, watchdog_cycles);
      $display("%0d passed, %0d failed", checks_passed + model.checks_passed,
               checks_failed + model.checks_failed + 1);
      $fatal(1, "watchdog expired");
    end
  end

  // ==========================================================================
  // Tests
  // ==========================================================================
  `include "ahs_cdb_tests.svh"
  `include "ahs_cdb_tests_load.svh"
  `include "ahs_cdb_tests_ctrl.svh"
  `include "ahs_cdb_tests_corners.svh"

  initial begin
    longint s;
    if (!$value$plusargs("SEED=%d", s)) s = 1;
    seed = s;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("WATCHDOG=%d", watchdog_cycles)) watchdog_cycles = 2000000;
    pending_since = new[PAIRS];
    rr_flags      = new[PAIRS];
    last_read_at  = new[PAIRS];
    for (int p = 0; p < PAIRS; p++) begin
      pending_since[p] = -1;
      last_read_at[p]  = -100;
    end
    foreach (latency_hist[i]) latency_hist[i] = 0;
    for (int w = 0; w < 4; w++) set_pair_enable[w] = pair_word_all(w);
    u_matrix.seed(s);
    u_trigger.seed(s);
    tb_rng = new(s, 5);
    model = new("cdb", PAIRS, DEPTH);
    $display("[%0t] test %s seed %0d PAIRS %0d DEPTH %0d", $time, test_name, seed, PAIRS, DEPTH);
    check_crc_examples();
    run_test(test_name);
    finish_test();
    if (target_alone) begin
      $display("%s: other checks of this run, %0d passed and %0d failed, are the verdict of test %s", test_name,
               checks_passed + model.checks_passed - target_passed,
               checks_failed + model.checks_failed - target_failed, target_other);
      $display("%0d passed, %0d failed", target_passed, target_failed);
      if (target_failed > 0) $fatal(1, "test %s failed", test_name);
      $finish;
    end
    $display("%0d passed, %0d failed", checks_passed + model.checks_passed, checks_failed + model.checks_failed);
    if (checks_failed + model.checks_failed > 0) $fatal(1, "test %s failed", test_name);
    $finish;
  end

endmodule
