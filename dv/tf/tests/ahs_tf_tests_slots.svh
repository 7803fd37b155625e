// ============================================================================
// ahs_tf_tests_slots.svh : bucket slot state tests
// ============================================================================
/*verilator coverage_off*/

localparam int SLOTS = 4;

// ============================================================================
// Slot states and stimulus
// ============================================================================
function automatic int slots_in_use(input bit [31:0] status);
  int n;
  n = 0;
  for (int k = 0; k < SLOTS; k++) if (status[2+2*k+:2] != 2'd0) n++;
  return n;
endfunction

// Reads STATUS until the given number of slots shows in use
task automatic wait_slots(input int want, input string what, input int tries = 300);
  bit [31:0] status;
  bit [31:0] best;
  int        most;
  int        n;
  most = 0;
  n    = 0;
  do begin
    reg_read(R_STATUS, status);
    if (slots_in_use(status) > most) begin
      most = slots_in_use(status);
      best = status;
    end
    n++;
  end while (most < want && n < tries);
  check(most >= want, $sformatf("%s: %0d slots seen in use, expected %0d (STATUS 0x%08x)", what, most, want, best));
endtask

// One good track and a little noise
function automatic void light_words(output bit [31:0] words[$]);
  tf_track_t t;
  t = good_track();
  words = '{track_word(t, 0, 1), track_word(t, 1, 1), track_word(t, 2, 1)};
  for (int k = 0; k < 3; k++) words.push_back(noise_word(LINKS));
endfunction

// Dense clusters around good tracks; at CAND_MAX 15 one such slice issues
// about 300 candidates, more than the output FIFO holds as tracks
function automatic void heavy_words(output bit [31:0] words[$], input int clusters = 4);
  tf_track_t t;
  words.delete();
  for (int c = 0; c < clusters; c++) begin
    t = good_track();
    for (int d = -3; d <= 3; d++) words.push_back(track_word(t, 0, 1, d));
    for (int d = -2; d <= 2; d++) words.push_back(track_word(t, 1, 1, d));
    for (int d = -3; d <= 3; d++) words.push_back(track_word(t, 2, 1, d));
  end
endfunction

task automatic send_light();
  bit [31:0] words[$];
  light_words(words);
  send_words(words);
endtask

task automatic send_heavy();
  bit [31:0] words[$];
  heavy_words(words);
  send_words(words);
endtask

// Output held and a heavy step stuck behind it, then the given number of
// light slices
task automatic hold_heavy(input int lights);
  sink_stall = 1'b1;
  send_heavy();
  repeat (lights) send_light();
endtask

// Input beats are no longer taken. Light slices are added until one waits at
// the input, so that the check does not depend on the input FIFO's depth.
task automatic check_input_stopped(input string what);
  longint beats0;
  int     added;
  repeat (300) @(negedge clk);
  added = 0;
  while (!(s_axis_tvalid === 1'b1 && s_axis_tready === 1'b0) && added < 30) begin
    send_light();
    added++;
    repeat (40) @(negedge clk);
  end
  beats0 = in_beats;
  repeat (500) @(negedge clk);
  check(in_beats == beats0, $sformatf("%s: %0d input beats taken with every slot in use", what, in_beats - beats0));
  check(s_axis_tvalid === 1'b1 && s_axis_tready === 1'b0, $sformatf("%s: a beat waits at the input", what));
endtask

task automatic release_output(input int held = 300);
  repeat (held) @(negedge clk);
  sink_stall = 1'b0;
endtask

// ============================================================================
// slots_full: all four slots in use, two complete slices behind a long step
// ============================================================================
task automatic test_slots_full();
  longint sink0;
  start();
  reg_write(R_CAND_MAX, 15);

  // long step with the output ready
  for (int k = 0; k < 3; k++) begin
    send_light();
    send_heavy();
    send_light();
    send_light();
    wait_slots(4, "long step with two complete slices queued");
    settle("slots_full long step");
  end

  // step held by the output, two complete slices queued, more waiting
  send_light();
  hold_heavy(6);
  wait_slots(4, "held step with two complete slices queued");
  check_input_stopped("held step");
  sink0 = sink_beats;
  release_output();
  settle("slots_full held step");
  check(sink_beats > sink0, "packets leave once the output is ready");
  print_figures("slots_full");
endtask

// ============================================================================
// slots_discard: a discarded slice at every position of the ring
// ============================================================================
// Runs of 1, 2 and 3 good slices between discards reach every slot position
// whether or not a discarded slice hands its slot to the next one.
task automatic test_slots_discard();
  int kinds[$];
  int runs[$];
  int next_kind;
  kinds = '{MAL_TYPE3, MAL_NO_TRAILER, MAL_COUNT_SHORT, MAL_COUNT_LONG, MAL_MARKER_TRL, MAL_KEEP_DATA,
            MAL_KEEP_TRL, MAL_LAST_DATA, MAL_LAST_TRL, MAL_MATCH_EPOCH, MAL_MATCH_BKT, MAL_MARKER_HDR};
  runs  = '{1, 1, 1, 1, 2, 2, 2, 2, 3, 3, 3, 3};
  next_kind = 0;
  start();
  for (int pass = 0; pass < 3; pass++) begin
    sink_ready_prob = (pass == 0) ? 1.0 : 0.3;
    if (pass == 2) reg_write(R_CAND_MAX, 15);
    foreach (runs[i]) begin
      for (int k = 0; k < runs[i]; k++) begin
        if (pass == 2 && k == 0) send_heavy();
        else send_light();
      end
      send_malformed(kinds[next_kind], 10);
      next_kind = (next_kind + 1) % kinds.size();
    end
    send_light();
    send_light();
    settle($sformatf("slots_discard pass %0d", pass));
  end
  sink_ready_prob = 1.0;
  print_figures("slots_discard");
endtask

// ============================================================================
// slots_events: epoch change and skip with two complete slices queued
// ============================================================================
task automatic test_slots_events();
  start();
  reg_write(R_CAND_MAX, 15);
  for (int variant = 0; variant < 6; variant++) begin
    send_light();
    hold_heavy(2);
    case (variant)
      0: begin
        cur_epoch  = (cur_epoch + 1) % 256;
        cur_bucket = 30'(rnd_range(0, 3));
      end
      1: pending_skip = skip_buckets(rnd_range(1, 5));
      2: begin
        cur_epoch  = (cur_epoch + 1) % 256;
        pending_skip = skip_buckets(2);
      end
      3: begin
        send_malformed(MAL_COUNT_SHORT, 10);
        cur_epoch = (cur_epoch + 1) % 256;
      end
      4: begin
        cur_epoch = (cur_epoch + 1) % 256;
        send_light();
        pending_skip = skip_buckets(1);
      end
      default: begin
        pending_skip = skip_buckets(1);
        send_light();
        cur_epoch = (cur_epoch + 1) % 256;
      end
    endcase
    send_light();
    send_light();
    wait_slots(4, $sformatf("event variant %0d with two complete slices queued", variant));
    release_output();
    settle($sformatf("slots_events variant %0d", variant));
  end
  print_figures("slots_events");
endtask

// ============================================================================
// slots_disable: ENABLE cleared with complete slices queued
// ============================================================================
task automatic test_slots_disable();
  bit [31:0] status;
  bit [31:0] old;
  start();
  reg_write(R_CAND_MAX, 15);
  for (int round = 0; round < 2; round++) begin
    send_light();
    hold_heavy(4);
    wait_slots(4, "slices queued before the disable");
    set_enable(1'b0);
    reg_read(R_STATUS, status);
    check(status[0] == 1'b0, $sformatf("not idle with slices queued (STATUS 0x%08x)", status));
    old = model.geom[0][1];
    reg_write(R_GEOM + 12'd4, old ^ 32'h0000_0100, 1);
    reg_expect(R_GEOM + 12'd4, old, '1, "geometry unchanged by a refused write");
    release_output((round == 0) ? 300 : 1500);
    wait_packets();
    wait_idle();
    wait_packets();
    set_enable(1'b1);
    settle($sformatf("slots_disable round %0d", round));
  end
  print_figures("slots_disable");
endtask

// ============================================================================
// slots_reset: reset with four slots in use, access right after it
// ============================================================================
task automatic test_slots_reset();
  start();
  for (int round = 0; round < 3; round++) begin
    reg_write(R_CAND_MAX, 15);
    send_light();
    hold_heavy(4);
    wait_slots(4, "four slots in use before the reset");

    // the output is ready from the first clock after the reset
    @(negedge clk);
    drain_packets();
    rst_n = 1'b0;
    shadows_reset();
    u_src.flush();
    sink_stall = 1'b0;
    repeat (2 + round) @(negedge clk);
    rst_n = 1'b1;
    first_cycle_access(round);
    reg_expect(R_STATUS, 32'h0, 32'h3FC, "every slot free after the reset");
  end
  print_figures("slots_reset");
endtask

// ============================================================================
// slots_backpressure: output held with the ring full, then random ready
// ============================================================================
task automatic test_slots_backpressure();
  stream_t st;
  longint  sink0;
  start();
  reg_write(R_CAND_MAX, 15);
  st = stream_default();
  st.buckets = 12;
  st.noise   = 8.0;
  send_light();
  hold_heavy(0);
  stream(st);
  wait_slots(4, "ring full under backpressure");
  check_input_stopped("ring full");
  sink0 = sink_beats;
  repeat (1500) @(negedge clk);
  check(sink_beats == sink0, "no beat leaves while the output is held");
  sink_ready_prob = 0.3;
  release_output(0);
  for (int k = 0; k < 3; k++) begin
    send_heavy();
    stream(st);
  end
  settle("slots_backpressure");
  sink_ready_prob = 1.0;
  print_figures("slots_backpressure");
endtask

// ============================================================================
// slots_runs: long runs of empty slices and of seeds with no pair
// ============================================================================
// Middle hits with hits of one other layer only, so that no seed finds a pair
function automatic void lonely_words(output bit [31:0] words[$], input int other);
  words.delete();
  for (int k = 0; k < 4; k++) words.push_back(hit_word(link_of_layer(2), rnd_range(0, 255), rnd_range(0, 255), 1));
  for (int k = 0; k < 4; k++)
    words.push_back(hit_word(link_of_layer(other), rnd_range(0, 255), rnd_range(0, 255), rnd_range(0, 3)));
endfunction

// Every generated track of the slices from first on is found, unless the
// packet of its step reports cap drops
task automatic check_found(input int first, input string what);
  int total, missing, capped, bucket;
  total   = 0;
  missing = 0;
  capped  = 0;
  foreach (track_keys[i]) begin
    if (track_slice[i] < first) continue;
    total++;
    if (found.exists(track_keys[i])) continue;
    missing++;
    void'($sscanf(track_keys[i], "%d", bucket));
    if (trailer_of.exists(bucket) && trailer_of[bucket][175:160] != 0) capped++;
    else $display("  not found: B, inner, middle, outer, B - 1 flags: %s", track_keys[i]);
  end
  check(total > 0 && missing == capped, $sformatf("%s: %0d of %0d tracks found, %0d missing in steps without cap drops",
                                                  what, total - missing, total, missing - capped));
endtask

task automatic test_slots_runs();
  stream_t   st;
  bit [31:0] none[$];
  bit [31:0] words[$];
  int        first;
  start();
  st = stream_default();
  st.buckets = 12;
  st.good    = 1'b1;
  for (int round = 0; round < 2; round++) begin
    // adjacent empty slices, then full ones
    for (int k = 0; k < 60; k++) send_words(none);
    first = slices_built;
    stream(st);
    wait_source();
    wait_packets();
    check_found(first, "after empty slices");

    // slices whose seeds find no pair, then full ones
    for (int k = 0; k < 60; k++) begin
      lonely_words(words, (k % 2 == 0) ? 1 : 3);
      send_words(words);
    end
    first = slices_built;
    stream(st);
    wait_source();
    wait_packets();
    check_found(first, "after slices without pairs");

    // both kinds mixed, back to back with the output held at times
    sink_ready_prob = (round == 0) ? 1.0 : 0.2;
    for (int k = 0; k < 40; k++) begin
      if (k % 3 == 0) send_words(none);
      else begin
        lonely_words(words, (k % 2 == 0) ? 1 : 3);
        send_words(words);
      end
    end
    stream(st);
    settle($sformatf("slots_runs round %0d", round));
    sink_ready_prob = 1.0;
  end
  print_figures("slots_runs");
endtask

// ============================================================================
// slots_nonadjacent: a non-adjacent step held while three slices load
// ============================================================================
task automatic test_slots_nonadjacent();
  int packets0;
  int slices0;
  start();
  reg_write(R_CAND_MAX, 15);
  for (int round = 0; round < 3; round++) begin
    packets0 = packets_checked;
    slices0  = slices_built;
    case (round)
      0: pending_skip = skip_buckets(3);
      1: begin
        cur_epoch  = (cur_epoch + 1) % 256;
        cur_bucket = 30'(rnd_range(0, 3));
      end
      default: send_malformed(MAL_KEEP_DATA, 10);
    endcase
    hold_heavy(7);
    wait_slots(4, "non-adjacent step held with three slices loaded");
    check_input_stopped("non-adjacent step held");
    release_output(1000);
    wait_source();
    wait_packets();
    check(packets_checked - packets0 == slices_built - slices0 - ((round == 2) ? 1 : 0),
          $sformatf("round %0d: %0d packets in step order, expected %0d", round, packets_checked - packets0,
                    slices_built - slices0 - ((round == 2) ? 1 : 0)));
    settle($sformatf("slots_nonadjacent round %0d", round));
  end
  print_figures("slots_nonadjacent");
endtask

// ============================================================================
// geometry: LAYER strobe, and a write right behind the write of ENABLE
// ============================================================================
// Two transfers with no idle clock between them, driven on the master's pins;
// the request process is idle because the test issues no other access
task automatic apb_pair(input bit [11:0] first_addr, input bit [31:0] first_data, input bit [11:0] second_addr,
                        input bit [31:0] second_data, input int idle_clocks, output bit first_err,
                        output bit second_err);
  bit [11:0] addr[2];
  bit [31:0] data[2];
  bit        err[2];
  addr = '{first_addr, second_addr};
  data = '{first_data, second_data};
  wait (apb_requests.size() == 0 && apb_served == apb_issued);
  u_apb.busy = 1'b1;
  for (int k = 0; k < 2; k++) begin
    @(negedge clk);
    u_apb.psel    = 1'b1;
    u_apb.penable = 1'b0;
    u_apb.pwrite  = 1'b1;
    u_apb.paddr   = addr[k];
    u_apb.pwdata  = data[k];
    u_apb.pstrb   = 4'hF;
    @(negedge clk);
    u_apb.penable = 1'b1;
    do @(posedge clk); while (apb_pready !== 1'b1);
    err[k] = (apb_pslverr === 1'b1);
    if (k == 0) begin
      if (!err[k]) begin
        settings_apply(addr[k], data[k], 4'hF);
        versions.push_back(settings);
        version_done.push_back(cycle - 1);
      end
      if (idle_clocks > 0) begin
        @(negedge clk);
        u_apb.psel    = 1'b0;
        u_apb.penable = 1'b0;
        repeat (idle_clocks - 1) @(negedge clk);
      end
    end
  end
  @(negedge clk);
  u_apb.psel    = 1'b0;
  u_apb.penable = 1'b0;
  u_apb.pwrite  = 1'b0;
  u_apb.busy    = 1'b0;
  first_err  = err[0];
  second_err = err[1];
endtask

task automatic test_geometry();
  stream_t   st;
  bit [31:0] old;
  bit [31:0] value;
  bit [31:0] written;
  bit        ctrl_err, geom_err;
  int        link;
  start(1'b0);
  st = stream_default();
  st.buckets = 20;
  st.noise   = 4.0;

  // LAYER keeps its value when strobe bit 0 is clear
  for (int k = 0; k < 4; k++) begin
    link = rnd_range(0, LINKS - 1);
    old  = model.geom[link][0];
    written = {rnd32()} & 32'hFFFF_FFFC;
    reg_write(R_GEOM + 12'(32 * link), written, 0, 4'b1110);
    model.geom_write(link, 0, written, 4'b1110);
    reg_read(R_GEOM + 12'(32 * link), value);
    check(value[1:0] == old[1:0], $sformatf("LAYER of link %0d after a write without strobe 0: %0d, was %0d", link,
                                            value[1:0], old[1:0]));
    check(value == model.geom[link][0], $sformatf("geometry word 0 of link %0d reads 0x%08x, expected 0x%08x", link,
                                                  value, model.geom[link][0]));
  end
  set_enable(1'b1);
  stream(st);
  settle("geometry strobes");

  // a geometry write whose setup follows the clock in which ENABLE is set,
  // without and then with a slice waiting at the input
  for (int round = 0; round < 6; round++) begin
    int idle;
    idle = round % 3;
    set_enable(1'b0);
    wait_idle();
    if (round >= 3) stream(st);
    link    = rnd_range(0, LINKS - 1);
    old     = model.geom[link][1];
    written = old ^ 32'h0000_0040;
    apb_pair(R_CTRL, {29'd0, 2'(settings.charge), 1'b1}, R_GEOM + 12'(32 * link + 4), written, idle, ctrl_err,
             geom_err);
    check(!ctrl_err, "ENABLE write answers OKAY");
    if (!geom_err) model.geom_write(link, 1, written, 4'hF);
    reg_read(R_GEOM + 12'(32 * link + 4), value);
    $display("geometry: write %0d idle clocks after the ENABLE write answers %s", idle, geom_err ? "PSLVERR" : "OKAY");
    check(value == (geom_err ? old : written),
          $sformatf("geometry word after a write that answered %0d reads 0x%08x", geom_err, value));
    if (round < 3) stream(st);
    settle($sformatf("geometry after enable, %0d idle clocks, round %0d", idle, round), 1'b0);
    write_geometry();
  end
  print_figures("geometry");
endtask

// ============================================================================
// saturation: counters preloaded near the top, then pushed past it
// ============================================================================
// The counters start from values written into their flops by the testbench.
// A force and release at a falling edge while the block is idle holds until
// the flops next take an event.
logic [COUNTERS*32-1:0] preload_flops;

task automatic preload_counters(input longint values[COUNTERS]);
  @(negedge clk);
`ifdef AHS_GATES
  check(1'b0, "the counters cannot be preloaded in a netlist");
`else
  preload_flops = u_dut.u_regs.count_q;
  for (int k = 0; k < COUNTERS; k++) preload_flops[32*k+:32] = 32'(values[k]);
  force u_dut.u_regs.count_q = preload_flops;
  #1;
  release u_dut.u_regs.count_q;
`endif
  for (int k = 0; k < COUNTERS; k++) model.count[k] = values[k];
endtask

task automatic test_saturation();
  stream_t   st;
  longint    values[COUNTERS];
  bit [31:0] value;
  start();
  st = stream_default();
  st.buckets = 30;
  st.noise   = 12.0;
  for (int round = 0; round < 2; round++) begin
    set_enable(1'b0);
    wait_idle();
    // a preload below the value held would trip the checker that a counter
    // never goes down without a clear, so the counters are cleared first
    for (int k = 0; k < COUNTERS; k++) reg_write(R_COUNT + 12'(4 * k), 32'd0);
    for (int k = 0; k < COUNTERS; k++) values[k] = 64'hFFFF_FFFF - ((round == 0) ? rnd_range(0, 2) : 64'h40);
    preload_counters(values);
    check_counters($sformatf("counters preloaded, round %0d", round));
    set_enable(1'b1, 1);

    // events of every kind: hits, drops, unused links, format failures, caps
    reg_write(R_CAND_MAX, 2);
    st.noise_links = 16;
    for (int k = 0; k < 3; k++) begin
      stream(st);
      for (int kind = 1; kind < MAL_KINDS; kind++) send_malformed(kind, 6);
      send_heavy();
      send_heavy();
    end
    st.fixed_hits = 128;
    stream(st);
    st.fixed_hits = 0;
    settle($sformatf("counters past the top, round %0d", round));
    for (int k = 0; k < COUNTERS; k++) begin
      reg_read(R_COUNT + 12'(4 * k), value);
      if (model.count[k] > 64'hFFFF_FFFF)
        check(value == 32'hFFFF_FFFF, $sformatf("counter %0d saturated at 0x%08x", k, value));
      else $display("saturation: counter %0d stays below the top at 0x%08x", k, value);
    end
    set_enable(1'b1, 0);
  end

  // a clear after saturation counts from zero again
  for (int k = 0; k < COUNTERS; k++) reg_write(R_COUNT + 12'(4 * k), 32'd0);
  stream(st);
  settle("counters cleared after saturation");
  print_figures("saturation");
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_slot_test(input string name);
  case (name)
    "slots_full":         test_slots_full();
    "slots_discard":      test_slots_discard();
    "slots_events":       test_slots_events();
    "slots_disable":      test_slots_disable();
    "slots_reset":        test_slots_reset();
    "slots_backpressure": test_slots_backpressure();
    "slots_runs":         test_slots_runs();
    "slots_nonadjacent":  test_slots_nonadjacent();
    "geometry":           test_geometry();
    "saturation":         test_saturation();
    default:              run_pair_test(name);
  endcase
endtask
