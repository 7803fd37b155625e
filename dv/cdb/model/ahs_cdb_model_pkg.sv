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

  // A hit that left the block, as the model saw it go
  typedef struct {
    bit [31:0] hit;
    longint    read_clock;
    longint    frame_clock;
    int        age;          // true age in ticks at the last byte of its frame
    bit        epoch;
  } cdb_sent_t;

  // ==========================================================================
  // Model
  // ==========================================================================
  class cdb_model;
    string        name;
    int           pairs;
    int           depth;

    // Results
    int           checks_passed;
    int           checks_failed;
    int           max_reports = 20;
    cdb_sent_t    sent_log[$];

    // Observations not yet replayed
    longint       reset_on[$];
    longint       reset_off[$];
    cdb_apb_t     apb_q[$];
    longint       ts_reset_q[$];
    longint       trigger_q[$];
    cdb_return_t  return_q[$];
    cdb_frame_t   frame_q[$];
    longint       replayed;

    function new(input string name, input int pairs, input int depth);
      this.name  = name;
      this.pairs = pairs;
      this.depth = depth;
      replayed   = 0;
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
    function void reset_assert(input longint clock);
      reset_on.push_back(clock);
    endfunction

    function void reset_release(input longint clock);
      reset_off.push_back(clock);
    endfunction

    function void apb_write(input longint clock, input bit [11:0] addr, input bit [31:0] data,
                            input bit [3:0] strb, input bit slverr);
      cdb_apb_t a;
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
      a.clock  = clock;
      a.addr   = addr;
      a.data   = data;
      a.strb   = 4'h0;
      a.slverr = slverr;
      a.write  = 1'b0;
      apb_q.push_back(a);
    endfunction

    function void ts_reset(input longint clock);
      ts_reset_q.push_back(clock);
    endfunction

    function void trigger(input longint clock);
      trigger_q.push_back(clock);
    endfunction

    function void read_return(input longint clock, input int pair, input bit valid, input bit [31:0] hit,
                              input bit epoch);
      cdb_return_t r;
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
      f.clock     = clock;
      f.end_clock = end_clock;
      f.counter   = counter;
      f.epoch     = epoch;
      f.hits      = hits;
      frame_q.push_back(f);
    endfunction

    // ------------------------------------------------------------------------
    // Replay
    // ------------------------------------------------------------------------
    function void step(input longint clock);
    endfunction

    function void finish(input longint clock);
      step(clock);
    endfunction

    function longint counter_value(input int k);
      return 0;
    endfunction

  endclass

endpackage
