// ============================================================================
// ahs_cdb_model_pkg.sv : hit buffer reference model
// ============================================================================
/*verilator coverage_off*/
package ahs_cdb_model_pkg;

  // ==========================================================================
  // Register offsets and counter indices
  // ==========================================================================
  localparam bit [11:0] CDB_ID          = 12'h000;
  localparam bit [11:0] CDB_BUILD       = 12'h004;
  localparam bit [11:0] CDB_CTRL        = 12'h008;
  localparam bit [11:0] CDB_STATUS      = 12'h00C;
  localparam bit [11:0] CDB_LATENCY     = 12'h010;
  localparam bit [11:0] CDB_WINDOW      = 12'h014;
  localparam bit [11:0] CDB_AGE_LIMIT   = 12'h018;
  localparam bit [11:0] CDB_FRAME_MAX   = 12'h01C;
  localparam bit [11:0] CDB_IDLE_FRAME  = 12'h020;
  localparam bit [11:0] CDB_PAIR_ENABLE = 12'h030;
  localparam bit [11:0] CDB_COUNTER     = 12'h040;

  localparam int C_HITS_READ      = 0;
  localparam int C_SENT           = 1;
  localparam int C_DISCARDED      = 2;
  localparam int C_DISABLED       = 3;
  localparam int C_MASKED         = 4;
  localparam int C_LATE           = 5;
  localparam int C_OLD_EPOCH      = 6;
  localparam int C_OVERFLOW       = 7;
  localparam int C_FLUSHED        = 8;
  localparam int C_EXPIRED        = 9;
  localparam int C_EMPTY_READS    = 10;
  localparam int C_TRIGGERS       = 11;
  localparam int C_TRIGGERS_OFF   = 12;
  localparam int C_FRAMES         = 13;
  localparam int C_PEAK_LEVEL     = 14;
  localparam int COUNTERS         = 15;

  // ==========================================================================
  // Figures of the specification
  // ==========================================================================
  localparam bit [31:0] ID_VALUE         = 32'h4148_4342;
  localparam int        HEAD_DELAY       = 3;
  localparam int        OUT_DEPTH        = 32;
  localparam int        COUNT_DELAY      = 2;
  localparam int        RING             = 2048;
  localparam int        WINDOW_LIMIT     = 32;
  localparam int        LATENCY_RESET    = 400;
  localparam int        WINDOW_RESET     = 4;
  localparam int        AGE_LIMIT_RESET  = 496;
  localparam int        FRAME_MAX_RESET  = 16;
  localparam int        IDLE_FRAME_RESET = 256;
  localparam int        IDLE_COUNT_MAX   = 65535;

  // Frame of n hits starting in clock s: hit i leaves the output FIFO at the
  // end of s + HIT_LEAVE + 4i, the last CRC byte is on the link in
  // s + LAST_BYTE + 4n, and s + NEXT_START + 4n can start the next frame
  localparam int        HIT_LEAVE        = 5;
  localparam int        LAST_BYTE        = 4;
  localparam int        NEXT_START       = 5;

  // Observations arriving later than this many clocks are refused
  localparam int        REPLAY_LAG       = 200;

  // Read records of the same word older than this at a frame are not the
  // hit sent in it
  localparam int        STALE_AGE        = 4095;

  // Places where the specification leaves a choice, with what the model
  // accepts:
  // * The first clock out of reset is two or three clocks after the pin
  //   rises. The model takes it from the timestamp bus when ts_bus is
  //   reported, and otherwise from the synchronizer's two flops.
  // * A reset with no falling edge, as from power-up or from a random start
  //   state whose synchronizer starts low, sets the outputs only at the
  //   first rising edge. The timestamp bus is therefore checked to be 0 from
  //   the second edge of a reset on.
  localparam int        SNAPSHOTS        = 8;

  // ==========================================================================
  // Observation records
  // ==========================================================================
  typedef struct {
    longint    clock;
    bit [11:0] addr;
    bit [31:0] data;
    bit [3:0]  strb;
    bit        slverr;
    bit        write;
  } cdb_apb_t;

  typedef struct {
    longint    clock;
    int        pair;
    bit        valid;
    bit [31:0] hit;
    bit        epoch;
  } cdb_return_t;

  typedef struct {
    longint    clock;       // edge that samples the comma
    longint    end_clock;   // edge that samples the last CRC byte
    bit [7:0]  counter;
    bit        epoch;
    bit [31:0] hits[$];
  } cdb_frame_t;

  typedef struct {
    longint    clock;
    bit [11:0] value;
  } cdb_bus_t;

  // A kept hit on its way through the buffer and the output FIFO
  typedef struct {
    bit [31:0] hit;
    int        pair;
    bit        epoch;
    longint    ret;          // clock of its return
    longint    birth;        // clock in which it was recorded
    longint    written;      // clock in which it was written to the buffer
    longint    seq;          // valid returns before it since reset
  } cdb_kept_t;

  // A frame as the model predicts it
  typedef struct {
    longint    start;
    bit [7:0]  counter;
    bit        epoch;
    int        n;
    cdb_kept_t hits[$];
  } cdb_pframe_t;

  // A valid return, for the checks that do not rest on the prediction
  typedef struct {
    longint    ret;
    longint    birth;
    longint    classified;
  } cdb_read_t;

  // A hit that left the block, as the model saw it go
  typedef struct {
    bit [31:0] hit;
    longint    read_clock;
    longint    frame_clock;
    int        age;          // true age in clocks at the last byte of its frame
    bit        epoch;
  } cdb_sent_t;

  // ==========================================================================
  // Model
  // ==========================================================================
  class cdb_model;
    string        name;
    int           pairs;
    int           depth;

    // Results and figures
    int           checks_passed;
    int           checks_failed;
    int           max_reports = 20;
    cdb_sent_t    sent_log[$];
    int           peak_level;
    int           worst_age;
    int           frames_checked;
    longint       hits_checked;

    // Observations not yet replayed
    longint       reset_on[$];
    longint       reset_off[$];
    cdb_apb_t     apb_q[$];
    longint       ts_reset_q[$];
    longint       trigger_q[$];
    cdb_return_t  return_q[$];
    cdb_frame_t   frame_q[$];
    cdb_bus_t     bus_q[$];
    longint       replayed;

    // Reset state
    bit           in_reset;
    longint       reset_edge;
    longint       first_clock;
    longint       release_edge;

    // Time base
    int           tick;
    bit           epoch_bit;
    bit           event_now;

    // Settings as used in the present clock
    bit           enable;
    bit           mode;
    int           latency;
    int           window;
    int           age_limit;
    int           frame_max;
    int           idle_frame;
    int           decide_age;
    bit   [31:0]  pair_enable[4];

    // Decision ring, trigger history, and every trigger and clear since reset
    bit           ring[RING];
    longint       history[$];
    int           history_tick[$];
    longint       clear_at;
    longint       trigger_log[$];
    longint       clear_log[$];

    // Pipeline, buffer and output FIFO
    bit           write_valid;
    cdb_kept_t    write_hit;
    cdb_kept_t    buffer[$];
    cdb_kept_t    out_fifo[$];
    longint       valid_seq;

    // Framer
    bit           in_frame;
    longint       frame_start;
    int           frame_n;
    int           frame_left;
    longint       frame_free;
    bit   [7:0]   frame_counter;
    int           idle_count;
    cdb_pframe_t  frames_expected[$];

    // Counters, events of the two clocks before, and snapshots by clock
    longint       count[COUNTERS];
    int           events_now[COUNTERS];
    int           events_1[COUNTERS];
    int           events_2[COUNTERS];
    longint       peak;
    longint       snap_clock[SNAPSHOTS];
    longint       snap_count[SNAPSHOTS][COUNTERS];
    bit   [31:0]  snap_status[SNAPSHOTS];
    longint       snap_peak[SNAPSHOTS];
    bit           snap_enable[SNAPSHOTS];
    bit           snap_idle[SNAPSHOTS];

    // Valid returns by {epoch, hit}, for the exactly-once and window checks
    cdb_read_t    reads[bit [32:0]][$];

    // Counters read by the testbench since the last clear of any of them
    longint       seen_value[COUNTERS];
    longint       seen_clock[COUNTERS];
    longint       last_event;
    bit           identity_open;

    function new(input string name_of, input int pairs_of, input int depth_of);
      name     = name_of;
      pairs    = pairs_of;
      depth    = depth_of;
      replayed = 0;
      in_reset = 1'b1;
      reset_edge = -1;
      first_clock = -1;
      release_edge = -1;
      worst_age = 0;
      peak_level = 0;
      power_on();
    endfunction

    // ------------------------------------------------------------------------
    // Checks
    // ------------------------------------------------------------------------
    function void check(input bit ok, input string what);
      if (ok) begin
        checks_passed++;
      end else begin
        checks_failed++;
        if (checks_failed <= max_reports) $display("[%0t] CHECK FAILED: %s: %s", $time, name, what);
      end
    endfunction

    // ------------------------------------------------------------------------
    // Observations, each with the number of the clock edge that samples it
    // ------------------------------------------------------------------------
    function void late_check(input longint clock, input string what);
      if (clock <= replayed) check(1'b0, $sformatf("%s of edge %0d reported after the model replayed edge %0d",
                                                   what, clock, replayed));
    endfunction

    function void reset_assert(input longint clock);
      late_check(clock, "reset");
      reset_on.push_back(clock);
    endfunction

    function void reset_release(input longint clock);
      late_check(clock, "reset release");
      reset_off.push_back(clock);
    endfunction

    function void apb_write(input longint clock, input bit [11:0] addr, input bit [31:0] data,
                            input bit [3:0] strb, input bit slverr);
      cdb_apb_t a;
      late_check(clock, "APB write");
      a.clock  = clock;
      a.addr   = addr;
      a.data   = data;
      a.strb   = strb;
      a.slverr = slverr;
      a.write  = 1'b1;
      apb_q.push_back(a);
    endfunction

    function void apb_read(input longint clock, input bit [11:0] addr, input bit [31:0] data,
                           input bit slverr);
      cdb_apb_t a;
      late_check(clock, "APB read");
      a.clock  = clock;
      a.addr   = addr;
      a.data   = data;
      a.strb   = 4'h0;
      a.slverr = slverr;
      a.write  = 1'b0;
      apb_q.push_back(a);
    endfunction

    function void ts_reset(input longint clock);
      late_check(clock, "TS_RESET");
      ts_reset_q.push_back(clock);
    endfunction

    function void trigger(input longint clock);
      late_check(clock, "trigger");
      trigger_q.push_back(clock);
    endfunction

    function void read_return(input longint clock, input int pair, input bit valid, input bit [31:0] hit,
                              input bit epoch);
      cdb_return_t r;
      late_check(clock, "read return");
      r.clock = clock;
      r.pair  = pair;
      r.valid = valid;
      r.hit   = hit;
      r.epoch = epoch;
      return_q.push_back(r);
    endfunction

    function void frame(input longint clock, input longint end_clock, input bit [7:0] counter, input bit epoch,
                        input bit [31:0] hits[$]);
      cdb_frame_t f;
      late_check(clock, "frame");
      f.clock     = clock;
      f.end_clock = end_clock;
      f.counter   = counter;
      f.epoch     = epoch;
      f.hits      = hits;
      frame_q.push_back(f);
    endfunction

    function void ts_bus(input longint clock, input bit [11:0] value);
      cdb_bus_t v;
      late_check(clock, "timestamp bus");
      v.clock = clock;
      v.value = value;
      bus_q.push_back(v);
    endfunction

    // ------------------------------------------------------------------------
    // Replay
    // ------------------------------------------------------------------------
    function void step(input longint clock);
      while (replayed < clock - REPLAY_LAG) begin
        replayed++;
        do_clock(replayed - 1);
      end
    endfunction

    function void finish(input longint clock);
      while (replayed < clock) begin
        replayed++;
        do_clock(replayed - 1);
      end
      end_checks(clock - 1);
    endfunction

    function longint counter_value(input int k);
      return count[k];
    endfunction

    // ------------------------------------------------------------------------
    // Reset values
    // ------------------------------------------------------------------------
    function void power_on();
      tick          = 0;
      epoch_bit     = 1'b0;
      event_now     = 1'b0;
      enable        = 1'b0;
      mode          = 1'b0;
      latency       = LATENCY_RESET;
      window        = WINDOW_RESET;
      age_limit     = AGE_LIMIT_RESET;
      frame_max     = FRAME_MAX_RESET;
      idle_frame    = IDLE_FRAME_RESET;
      decide_age    = LATENCY_RESET + WINDOW_RESET - 1;
      for (int w = 0; w < 4; w++) pair_enable[w] = stored_pairs(w);
      for (int x = 0; x < RING; x++) ring[x] = 1'b0;
      history.delete();
      history_tick.delete();
      clear_at      = -1;
      write_valid   = 1'b0;
      buffer.delete();
      out_fifo.delete();
      valid_seq     = 0;
      in_frame      = 1'b0;
      frame_left    = 0;
      frame_counter = 8'd0;
      idle_count    = 0;
      peak          = 0;
      for (int c = 0; c < COUNTERS; c++) begin
        count[c]      = 0;
        events_now[c] = 0;
        events_1[c]   = 0;
        events_2[c]   = 0;
        seen_value[c] = -1;
        seen_clock[c] = -1;
      end
      for (int i = 0; i < SNAPSHOTS; i++) snap_clock[i] = -1;
      reads.delete();
      identity_open = 1'b1;
      last_event    = -1;
    endfunction

    function bit [31:0] stored_pairs(input int w);
      bit [31:0] m;
      for (int p = 0; p < 32; p++) m[p] = (32 * w + p < pairs);
      return m;
    endfunction

    // ------------------------------------------------------------------------
    // Events, counted at the end of the clock COUNT_DELAY later
    // ------------------------------------------------------------------------
    function void event_add(input int c, input int n = 1);
      events_now[c] += n;
      if (c <= C_EXPIRED) last_event = replayed - 1;
    endfunction

    // ------------------------------------------------------------------------
    // One clock: clock k is the clock that starts at edge k
    // ------------------------------------------------------------------------
    function void do_clock(input longint k);
      int          level_now;
      int          out_now;
      bit          written_now;
      bit          classifying;
      bit          idle_now;
      bit          pulse;
      bit          trig;
      int          decide_next;
      bit          move;
      bit          left;
      cdb_kept_t   moved;
      cdb_kept_t   kept;
      cdb_return_t r;
      bit          have_return;
      bit          next_valid;
      cdb_kept_t   next_hit;
      cdb_apb_t    access;
      bit          have_access;
      bit          peak_write;
      int          slot;
      int          n;
      int          age;
      int          x;
      bit          bit_value;

      // Reset pin
      while (reset_on.size() > 0 && reset_on[0] - 1 <= k) begin
        reset_edge = reset_on.pop_front();
        enter_reset();
      end
      if (in_reset && reset_off.size() > 0 && reset_off[0] <= k) begin
        release_edge = reset_off.pop_front();
        first_clock  = resolve_first_clock(release_edge);
      end
      if (in_reset && first_clock >= 0 && k >= first_clock) begin
        in_reset = 1'b0;
        power_on();
      end
      if (in_reset) begin
        drop_observations(k);
        return;
      end

      // State in clock k
      if (k % 4096 == 0) purge_reads(k);
      level_now   = buffer.size();
      out_now     = out_fifo.size();
      written_now = write_valid;
      next_valid  = 1'b0;
      check_bus(k);

      // Pins sampled at the end of clock k
      pulse = 1'b0;
      while (ts_reset_q.size() > 0 && ts_reset_q[0] - 1 <= k) begin
        if (ts_reset_q[0] - 1 == k) pulse = 1'b1;
        void'(ts_reset_q.pop_front());
      end
      trig = 1'b0;
      while (trigger_q.size() > 0 && trigger_q[0] - 1 <= k) begin
        if (trigger_q[0] - 1 == k) trig = 1'b1;
        void'(trigger_q.pop_front());
      end
      if (trig) begin
        event_add(C_TRIGGERS);
        if (!enable) event_add(C_TRIGGERS_OFF);
        history.push_back(k);
        history_tick.push_back(tick);
        trigger_log.push_back(k);
      end

      // Classification of the return of clock k - 1
      have_return = 1'b0;
      while (return_q.size() > 0 && return_q[0].clock <= k) begin
        r = return_q.pop_front();
        if (r.clock == k && r.clock - 1 >= first_clock + 2) have_return = 1'b1;
      end
      classifying = 1'b0;
      if (have_return) begin
        if (!r.valid) begin
          event_add(C_EMPTY_READS);
        end else begin
          event_add(C_HITS_READ);
          classifying = enable;
          age = int'((tick - int'(r.hit[15:5])) & 32'h7FF);
          note_read(r, k, age);
          if (!enable) event_add(C_DISABLED);
          else if (!pair_enabled(r.pair)) event_add(C_MASKED);
          else if (r.epoch != epoch_bit) event_add(C_OLD_EPOCH);
          else if (age > age_limit) event_add(C_LATE);
          else if (level_now + int'(written_now) == depth) event_add(C_OVERFLOW);
          else begin
            next_valid     = 1'b1;
            next_hit.hit   = r.hit;
            next_hit.pair  = r.pair;
            next_hit.epoch = r.epoch;
            next_hit.ret   = r.clock - 1;
            next_hit.birth = k - age;
            next_hit.seq   = valid_seq;
          end
          valid_seq++;
        end
      end

      // Buffer write of the hit kept in clock k - 1
      if (written_now) begin
        if (event_now) begin
          event_add(C_FLUSHED);
        end else begin
          kept = write_hit;
          kept.written = k;
          buffer.push_back(kept);
        end
      end

      // Head decision, or the flush of a TS_RESET event
      move = 1'b0;
      if (event_now) begin
        if (level_now > 0) event_add(C_FLUSHED, level_now);
        for (int i = 0; i < level_now; i++) void'(buffer.pop_front());
      end else if (level_now > 0 && buffer[0].written + HEAD_DELAY <= k) begin
        age  = int'(k - buffer[0].birth);
        left = 1'b1;
        if (age > age_limit) begin
          event_add(C_EXPIRED);
          void'(buffer.pop_front());
        end else if (!mode && age <= decide_age) begin
          left = 1'b0;
        end else if (!mode && !ring[buffer[0].hit[15:5]]) begin
          event_add(C_DISCARDED);
          void'(buffer.pop_front());
        end else if (out_now < OUT_DEPTH) begin
          move  = 1'b1;
          moved = buffer.pop_front();
        end else begin
          left = 1'b0;
        end

        // Behind a head that leaves, an expired hit leaves as well
        if (left && level_now > 1 && buffer[0].written + HEAD_DELAY <= k && k - buffer[0].birth > age_limit) begin
          event_add(C_EXPIRED);
          void'(buffer.pop_front());
        end
      end

      // Output FIFO flush outside the frame on the link
      if (event_now) begin
        n = out_fifo.size() - (in_frame ? frame_left : 0);
        if (n > 0) event_add(C_FLUSHED, n);
        while (out_fifo.size() > (in_frame ? frame_left : 0)) void'(out_fifo.pop_back());
      end

      // Framer
      if (in_frame && k >= frame_free) in_frame = 1'b0;
      if (in_frame && frame_left > 0 && k == frame_start + HIT_LEAVE + 4 * (frame_n - frame_left)) begin
        event_add(C_SENT);
        void'(out_fifo.pop_front());
        frame_left--;
      end
      if (in_frame && k == frame_start + LAST_BYTE + 4 * frame_n) compare_frame(k);
      if (!in_frame && !event_now && (out_now != 0 || (idle_frame != 0 && idle_count >= idle_frame)))
        start_frame(k, out_now);
      else idle_count = (idle_count < IDLE_COUNT_MAX) ? idle_count + 1 : IDLE_COUNT_MAX;
      if (in_frame && frame_start == k) idle_count = 1;

      // Status and snapshots of clock k
      idle_now = (level_now == 0) && (out_now == 0) && !written_now && !classifying;
      slot = int'(k % SNAPSHOTS);
      snap_clock[slot]  = k;
      snap_status[slot] = {3'b000, 13'(level_now), 14'd0, idle_now, enable};
      snap_peak[slot]   = peak;
      snap_enable[slot] = enable;
      snap_idle[slot]   = idle_now;
      for (int c = 0; c < COUNTERS; c++) snap_count[slot][c] = count[c];
      if (level_now > peak_level) peak_level = level_now;

      // End of clock k: decision ring and trigger history
      x = int'((tick - decide_age) & 32'h7FF);
      bit_value = 1'b0;
      foreach (history[i]) begin
        if (history[i] >= k - window + 1 && selects(history_tick[i], x)) bit_value = 1'b1;
      end
      ring[x] = bit_value;
      while (history.size() > 0 && history[0] < k - WINDOW_LIMIT) begin
        void'(history.pop_front());
        void'(history_tick.pop_front());
      end
      if (event_now || clear_at == k) begin
        for (int i = 0; i < RING; i++) ring[i] = 1'b0;
        history.delete();
        history_tick.delete();
        clear_log.push_back(k);
      end

      // Register access whose access cycle is clock k, taking effect at its
      // end
      decide_next = latency + window - 1;
      have_access = 1'b0;
      while (apb_q.size() > 0 && apb_q[0].clock - 1 <= k) begin
        access = apb_q.pop_front();
        if (access.clock - 1 == k) have_access = 1'b1;
        else check(1'b0, $sformatf("APB access at edge %0d out of order", access.clock));
      end
      peak_write = 1'b0;
      if (have_access) begin
        if (access.write) apb_do_write(k, access, peak_write);
        else apb_do_read(k, access);
      end

      // End of clock k: buffer, output FIFO, pipeline
      if (move) out_fifo.push_back(moved);
      write_valid = next_valid;
      write_hit   = next_hit;

      // End of clock k: counters
      for (int c = 0; c < COUNTERS - 1; c++) begin
        count[c] += events_2[c];
        if (count[c] > 64'hFFFF_FFFF) count[c] = 64'hFFFF_FFFF;
      end
      apb_clear_end(access, have_access);
      events_2 = events_1;
      events_1 = events_now;
      for (int c = 0; c < COUNTERS; c++) events_now[c] = 0;
      if (peak_write) peak = level_now;
      else if (level_now > peak) peak = level_now;
      count[C_PEAK_LEVEL] = peak;

      // End of clock k: time base
      decide_age = decide_next;
      if (pulse) begin
        tick      = 0;
        epoch_bit = ~epoch_bit;
      end else begin
        tick = (tick + 1) % RING;
      end
      event_now = pulse;
    endfunction

    // ------------------------------------------------------------------------
    // Reset
    // ------------------------------------------------------------------------
    // Frames not yet complete are cut
    function void enter_reset();
      in_reset    = 1'b1;
      first_clock = -1;
      in_frame    = 1'b0;
      frames_expected.delete();
    endfunction

    // Returns and pulses of clocks spent in reset are ignored
    function void drop_observations(input longint k);
      cdb_apb_t a;
      while (return_q.size() > 0 && return_q[0].clock - 1 <= k) void'(return_q.pop_front());
      while (ts_reset_q.size() > 0 && ts_reset_q[0] - 1 <= k) void'(ts_reset_q.pop_front());
      while (trigger_q.size() > 0 && trigger_q[0] - 1 <= k) void'(trigger_q.pop_front());
      while (bus_q.size() > 0 && bus_q[0].clock - 1 <= k) begin
        if (bus_q[0].clock != reset_edge)
          check(bus_q[0].value == 12'd0, $sformatf("timestamp bus 0x%03x in reset at edge %0d", bus_q[0].value,
                                                   bus_q[0].clock));
        void'(bus_q.pop_front());
      end
      while (apb_q.size() > 0 && apb_q[0].clock - 1 <= k) begin
        a = apb_q.pop_front();
        check(1'b0, $sformatf("APB access at edge %0d answered while the block was in reset", a.clock));
      end
      while (frame_q.size() > 0 && frame_q[0].clock - 1 <= k) begin
        check(1'b0, $sformatf("frame with its comma at edge %0d while the block was in reset", frame_q[0].clock));
        void'(frame_q.pop_front());
      end
    endfunction

    // The first clock out of reset is two or three clocks after the pin
    // rises; the timestamp bus tells which, where it was reported. The bus
    // is 0 up to the first clock with a tick of 1, or with the epoch bit set
    // by a TS_RESET pulse in the first clock.
    function longint resolve_first_clock(input longint rise);
      longint f;
      foreach (bus_q[i]) begin
        if (bus_q[i].clock <= rise) continue;
        if (bus_q[i].value == 12'd0) continue;
        f = bus_q[i].clock - 1 - longint'(gray_to_tick(bus_q[i].value[10:0])) - longint'(bus_q[i].value[11]);
        check(f == rise + 1 || f == rise + 2,
              $sformatf("first clock out of reset %0d, pin high from edge %0d", f, rise));
        return f;
      end
      return rise + 1;
    endfunction

    // ------------------------------------------------------------------------
    // Time base
    // ------------------------------------------------------------------------
    function bit [10:0] gray_to_tick(input bit [10:0] gray);
      bit [10:0] t;
      t[10] = gray[10];
      for (int i = 9; i >= 0; i--) t[i] = t[i+1] ^ gray[i];
      return t;
    endfunction

    function void check_bus(input longint k);
      bit [10:0] t;
      while (bus_q.size() > 0 && bus_q[0].clock - 1 <= k) begin
        if (bus_q[0].clock - 1 == k) begin
          t = 11'(tick);
          check(bus_q[0].value == {epoch_bit, t ^ (t >> 1)},
                $sformatf("timestamp bus 0x%03x in clock %0d, expected tick %0d epoch bit %0d", bus_q[0].value, k,
                          tick, epoch_bit));
        end
        void'(bus_q.pop_front());
      end
    endfunction

    // ------------------------------------------------------------------------
    // Classification and decision helpers
    // ------------------------------------------------------------------------
    function bit pair_enabled(input int pair);
      if (pair < 0 || pair >= pairs) return 1'b0;
      return pair_enable[pair / 32][pair % 32];
    endfunction

    // A trigger in a clock of tick t selects tick x
    function bit selects(input int t, input int x);
      return int'((t - latency - x) & 32'h7FF) <= window - 1;
    endfunction

    function void note_read(input cdb_return_t r, input longint k, input int age);
      cdb_read_t rd;
      rd.ret        = r.clock - 1;
      rd.birth      = k - age;
      rd.classified = k;
      reads[{r.epoch, r.hit}].push_back(rd);
    endfunction

    // ------------------------------------------------------------------------
    // Framer
    // ------------------------------------------------------------------------
    function void start_frame(input longint k, input int out_now);
      cdb_pframe_t f;
      f.start   = k;
      f.counter = frame_counter;
      f.epoch   = epoch_bit;
      f.n       = (out_now < frame_max) ? out_now : frame_max;
      for (int i = 0; i < f.n; i++) f.hits.push_back(out_fifo[i]);
      frames_expected.push_back(f);
      frame_counter = frame_counter + 8'd1;
      in_frame      = 1'b1;
      frame_start   = k;
      frame_n       = f.n;
      frame_left    = f.n;
      frame_free    = k + NEXT_START + 4 * f.n;
      event_add(C_FRAMES);
    endfunction

    // A predicted frame against the observed one, once its last byte is out
    function void compare_frame(input longint k);
      cdb_pframe_t p;
      cdb_frame_t  f;
      bit          same;
      string       diff;
      p = frames_expected.pop_front();
      while (frame_q.size() > 0 && frame_q[0].clock - 1 < p.start) begin
        f = frame_q.pop_front();
        check(1'b0, $sformatf("unexpected frame with its comma at edge %0d, counter %0d, %0d hits", f.clock,
                              f.counter, f.hits.size()));
      end
      if (frame_q.size() == 0 || frame_q[0].clock - 1 != p.start) begin
        check(1'b0, $sformatf("frame %0d with %0d hits expected with its comma at edge %0d, next seen at edge %0d",
                              p.counter, p.n, p.start + 1, frame_q.size() > 0 ? frame_q[0].clock : -1));
        return;
      end
      f = frame_q.pop_front();
      same = (f.counter == p.counter) && (f.epoch == p.epoch) && (f.hits.size() == p.n) &&
             (f.end_clock == p.start + LAST_BYTE + 4 * p.n + 1);
      diff = "";
      if (f.hits.size() == p.n) begin
        foreach (p.hits[i]) begin
          if (f.hits[i] != p.hits[i].hit) begin
            same = 1'b0;
            if (diff.len() == 0) diff = $sformatf(", hit %0d 0x%08x expected 0x%08x", i, f.hits[i], p.hits[i].hit);
          end
        end
      end
      check(same, $sformatf("frame at edge %0d: counter %0d epoch %0d n %0d end %0d, expected %0d %0d %0d %0d%s",
                            f.clock, f.counter, f.epoch, f.hits.size(), f.end_clock, p.counter, p.epoch, p.n,
                            p.start + LAST_BYTE + 4 * p.n + 1, diff));
      frames_checked++;
      foreach (f.hits[i]) check_sent(f.hits[i], f.epoch, p.start, k);
    endfunction

    // ------------------------------------------------------------------------
    // Sent hits: read once, sent once, in a trigger window, not too old
    // ------------------------------------------------------------------------
    // First trigger at or after clock c
    function int first_trigger(input longint c);
      int lo;
      int hi;
      int mid;
      lo = 0;
      hi = trigger_log.size();
      while (lo < hi) begin
        mid = (lo + hi) / 2;
        if (trigger_log[mid] < c) lo = mid + 1;
        else hi = mid;
      end
      return lo;
    endfunction

    // Records of hits that were dropped are let go once they are too old to
    // be sent
    function void purge_reads(input longint k);
      bit [32:0] keys[$];
      foreach (reads[key]) keys.push_back(key);
      foreach (keys[i]) begin
        while (reads[keys[i]].size() > 0 && k - reads[keys[i]][0].birth > STALE_AGE)
          void'(reads[keys[i]].pop_front());
        if (reads[keys[i]].size() == 0) reads.delete(keys[i]);
      end
    endfunction

    function int framer_bound();
      return (5 + 4 * frame_max) * (1 + (32 + frame_max - 1) / frame_max) - 7;
    endfunction

    function void check_sent(input bit [31:0] hit, input bit epoch, input longint start, input longint last);
      cdb_read_t rd;
      cdb_sent_t s;
      int        age;
      bit        found;
      hits_checked++;

      // A record of the same word too old to be this hit was dropped
      while (reads.exists({epoch, hit}) && reads[{epoch, hit}].size() > 0 &&
             last - reads[{epoch, hit}][0].birth > STALE_AGE)
        void'(reads[{epoch, hit}].pop_front());
      if (!reads.exists({epoch, hit}) || reads[{epoch, hit}].size() == 0) begin
        check(1'b0, $sformatf("sent hit 0x%08x epoch %0d was never read, or was sent before", hit, epoch));
        return;
      end
      rd = reads[{epoch, hit}].pop_front();
      if (reads[{epoch, hit}].size() == 0) reads.delete({epoch, hit});
      age = int'(last - rd.birth);
      if (age > worst_age) worst_age = age;
      check(age <= age_limit + framer_bound(),
            $sformatf("hit 0x%08x sent at age %0d, above AGE_LIMIT %0d plus the framer bound %0d", hit, age,
                      age_limit, framer_bound()));
      if (!mode) begin
        found = 1'b0;
        for (int i = first_trigger(rd.birth + latency); i < trigger_log.size(); i++) begin
          if (trigger_log[i] > rd.birth + latency + window - 1) break;
          found = 1'b1;
          foreach (clear_log[j]) if (clear_log[j] >= trigger_log[i] && clear_log[j] < start) found = 1'b0;
          if (found) break;
        end
        check(found, $sformatf("hit 0x%08x recorded in clock %0d sent with no trigger in clocks %0d to %0d", hit,
                               rd.birth, rd.birth + latency, rd.birth + latency + window - 1));
      end
      s.hit         = hit;
      s.read_clock  = rd.ret;
      s.frame_clock = start;
      s.age         = age;
      s.epoch       = epoch;
      sent_log.push_back(s);
    endfunction

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------
    function bit mapped(input bit [11:0] addr);
      bit [11:0] a;
      a = {addr[11:2], 2'b00};
      return a <= CDB_IDLE_FRAME || (a >= CDB_PAIR_ENABLE && a <= 12'h03C) ||
             (a >= CDB_COUNTER && a <= CDB_COUNTER + 4 * (COUNTERS - 1));
    endfunction

    // Register value in the snapshot of clock slot, or the settings now
    function bit [31:0] reg_value(input bit [11:0] addr, input int slot);
      bit [11:0] a;
      int        k;
      a = {addr[11:2], 2'b00};
      if (a >= CDB_COUNTER && a <= CDB_COUNTER + 4 * (COUNTERS - 1)) begin
        k = (a - CDB_COUNTER) / 4;
        return (k == C_PEAK_LEVEL) ? 32'(snap_peak[slot]) : 32'(snap_count[slot][k]);
      end
      if (a >= CDB_PAIR_ENABLE && a <= 12'h03C) return pair_enable[(a - CDB_PAIR_ENABLE) / 4];
      case (a)
        CDB_ID:         return ID_VALUE;
        CDB_BUILD:      return {8'd0, 16'(depth), 8'(pairs)};
        CDB_CTRL:       return {30'd0, mode, enable};
        CDB_STATUS:     return snap_status[slot];
        CDB_LATENCY:    return 32'(latency);
        CDB_WINDOW:     return 32'(window);
        CDB_AGE_LIMIT:  return 32'(age_limit);
        CDB_FRAME_MAX:  return 32'(frame_max);
        CDB_IDLE_FRAME: return 32'(idle_frame);
        default:        return 32'd0;
      endcase
    endfunction

    function void apb_do_read(input longint k, input cdb_apb_t a);
      bit        ok;
      int        slot;
      bit [11:0] w;
      w = {a.addr[11:2], 2'b00};
      if (!mapped(a.addr)) begin
        check(a.slverr && a.data == 32'd0, $sformatf("read of unmapped 0x%03x: PSLVERR %0d data 0x%08x", a.addr,
                                                      a.slverr, a.data));
        return;
      end
      check(!a.slverr, $sformatf("read of 0x%03x answered PSLVERR", a.addr));
      slot = int'((k - 1) % SNAPSHOTS);
      ok   = (snap_clock[slot] == k - 1) && (reg_value(a.addr, slot) == a.data);
      check(ok, $sformatf("read of 0x%03x with access cycle %0d: 0x%08x, expected 0x%08x", a.addr, k, a.data,
                          reg_value(a.addr, slot)));
      if (w >= CDB_COUNTER && w < CDB_COUNTER + 4 * C_PEAK_LEVEL) begin
        seen_value[(w - CDB_COUNTER) / 4] = a.data;
        seen_clock[(w - CDB_COUNTER) / 4] = k;
      end
    endfunction

    // Rules are checked against the setup cycle k - 1
    function void apb_do_write(input longint k, input cdb_apb_t a, output bit peak_write);
      bit [31:0] mask;
      bit [31:0] v;
      bit [11:0] w;
      bit        busy;
      bit        err;
      int        slot;
      peak_write = 1'b0;
      w    = {a.addr[11:2], 2'b00};
      mask = {{8{a.strb[3]}}, {8{a.strb[2]}}, {8{a.strb[1]}}, {8{a.strb[0]}}};
      slot = int'((k - 1) % SNAPSHOTS);
      busy = (snap_clock[slot] != k - 1) || snap_enable[slot] || !snap_idle[slot];
      v    = (reg_value(a.addr, int'(k % SNAPSHOTS)) & ~mask) | (a.data & mask);
      err  = 1'b0;
      if (!mapped(a.addr)) err = 1'b1;
      else if (w == CDB_CTRL) err = (v[1] != mode) && busy;
      else if (w == CDB_LATENCY) err = busy || v < 1 || v > 511 || v + window > age_limit;
      else if (w == CDB_WINDOW) err = busy || v < 1 || v > WINDOW_LIMIT || latency + v > age_limit;
      else if (w == CDB_AGE_LIMIT) err = busy || v > 2047 || latency + window > v;
      else if (w == CDB_FRAME_MAX) err = v < 1 || v > 16;
      check(err == a.slverr, $sformatf("write 0x%08x to 0x%03x (strobes %b) in clock %0d: PSLVERR %0d, expected %0d",
                                       a.data, a.addr, a.strb, k, a.slverr, err));

      // The block's answer decides what the model follows
      if (a.slverr) return;
      if (w == CDB_CTRL) begin
        if (v[1] != mode) clear_at = k + 1;
        enable = v[0];
        mode   = v[1];
      end else if (w == CDB_LATENCY) begin
        latency  = int'(v);
        clear_at = k + 1;
      end else if (w == CDB_WINDOW) begin
        window   = int'(v);
        clear_at = k + 1;
      end else if (w == CDB_AGE_LIMIT) begin
        age_limit = int'(v);
      end else if (w == CDB_FRAME_MAX) begin
        frame_max = int'(v);
      end else if (w == CDB_IDLE_FRAME) begin
        idle_frame = int'(v[15:0]);
      end else if (w >= CDB_PAIR_ENABLE && w <= 12'h03C) begin
        pair_enable[(w - CDB_PAIR_ENABLE) / 4] = v & stored_pairs((w - CDB_PAIR_ENABLE) / 4);
      end else if (w == CDB_COUNTER + 4 * C_PEAK_LEVEL) begin
        peak_write = 1'b1;
      end
    endfunction

    // A counter clear removes every event counted up to the end of its
    // access cycle
    function void apb_clear_end(input cdb_apb_t a, input bit have_access);
      bit [11:0] w;
      int        c;
      if (!have_access || !a.write || a.slverr) return;
      w = {a.addr[11:2], 2'b00};
      if (w < CDB_COUNTER || w >= CDB_COUNTER + 4 * C_PEAK_LEVEL) return;
      c = (w - CDB_COUNTER) / 4;
      count[c] = 0;
      if (c <= C_EXPIRED) identity_open = 1'b0;
    endfunction

    // ------------------------------------------------------------------------
    // End of the test
    // ------------------------------------------------------------------------
    function void end_checks(input longint k);
      longint sum;
      longint first;
      bit     all;
      while (frame_q.size() > 0 && frame_q[0].clock - 1 <= k) begin
        check(1'b0, $sformatf("unexpected frame with its comma at edge %0d", frame_q[0].clock));
        void'(frame_q.pop_front());
      end

      // Hits read equal hits sent plus counted drops, in the model
      sum = 0;
      for (int c = C_SENT; c <= C_EXPIRED; c++) sum += count[c];
      if (identity_open && buffer.size() == 0 && out_fifo.size() == 0 && !write_valid && k > last_event + 3)
        check(count[C_HITS_READ] == sum,
              $sformatf("model: HITS_READ %0d, sent and drops %0d", count[C_HITS_READ], sum));

      // And in the counters read last, when every one of them was read after
      // the last event
      all   = identity_open;
      first = k;
      sum   = 0;
      for (int c = C_HITS_READ; c <= C_EXPIRED; c++) begin
        if (seen_clock[c] < 0) all = 1'b0;
        else if (seen_clock[c] < first) first = seen_clock[c];
        if (c > C_HITS_READ) sum += seen_value[c];
      end
      if (all && first > last_event + COUNT_DELAY + 1) begin
        check(seen_value[C_HITS_READ] == sum,
              $sformatf("counters read: HITS_READ %0d, SENT and drops %0d", seen_value[C_HITS_READ], sum));
      end
      $display("[%0t] %s model: %0d frames and %0d sent hits checked, worst age %0d, peak level %0d", $time, name,
               frames_checked, hits_checked, worst_age, peak_level);
    endfunction

  endclass

endpackage
