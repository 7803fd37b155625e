// ============================================================================
// ahs_cdb_tb_pkg.sv : hit buffer testbench records, knobs and shared state
// ============================================================================
/*verilator coverage_off*/
package ahs_cdb_tb_pkg;
  import ahs_tb_pkg::*;

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam bit [11:0] R_ID          = 12'h000;
  localparam bit [11:0] R_BUILD       = 12'h004;
  localparam bit [11:0] R_CTRL        = 12'h008;
  localparam bit [11:0] R_STATUS      = 12'h00C;
  localparam bit [11:0] R_LATENCY     = 12'h010;
  localparam bit [11:0] R_WINDOW      = 12'h014;
  localparam bit [11:0] R_AGE_LIMIT   = 12'h018;
  localparam bit [11:0] R_FRAME_MAX   = 12'h01C;
  localparam bit [11:0] R_IDLE_FRAME  = 12'h020;
  localparam bit [11:0] R_PAIR_ENABLE = 12'h030;
  localparam bit [11:0] R_COUNT       = 12'h040;

  localparam bit [31:0] ID_VALUE = 32'h4148_4342;

  // Counter index k at R_COUNT + 4k
  localparam int CNT_HITS_READ         = 0;
  localparam int CNT_SENT              = 1;
  localparam int CNT_DISCARDED         = 2;
  localparam int CNT_DISABLED          = 3;
  localparam int CNT_MASKED            = 4;
  localparam int CNT_LATE              = 5;
  localparam int CNT_OLD_EPOCH         = 6;
  localparam int CNT_OVERFLOW          = 7;
  localparam int CNT_FLUSHED           = 8;
  localparam int CNT_EXPIRED           = 9;
  localparam int CNT_EMPTY_READS       = 10;
  localparam int CNT_TRIGGERS          = 11;
  localparam int CNT_TRIGGERS_DISABLED = 12;
  localparam int CNT_FRAMES            = 13;
  localparam int CNT_PEAK_LEVEL        = 14;
  localparam int CNT_N            = 15;

  localparam string COUNTER_NAME[CNT_N] = '{
      "HITS_READ", "SENT", "DISCARDED", "DISABLED", "MASKED", "LATE", "OLD_EPOCH", "OVERFLOW",
      "FLUSHED", "EXPIRED", "EMPTY_READS", "TRIGGERS", "TRIGGERS_DISABLED", "FRAMES", "PEAK_LEVEL"
  };

  // Reset values and ranges of the settings
  localparam int LATENCY_RESET    = 400;
  localparam int WINDOW_RESET     = 4;
  localparam int AGE_LIMIT_RESET  = 496;
  localparam int FRAME_MAX_RESET  = 16;
  localparam int IDLE_FRAME_RESET = 256;
  localparam int LATENCY_MAX      = 511;
  localparam int WINDOW_MAX       = 32;
  localparam int AGE_LIMIT_MAX    = 2047;
  localparam int FRAME_MAX_MAX    = 16;
  localparam int IDLE_FRAME_MASK  = 32'h0000_FFFF;

  // ==========================================================================
  // Interface constants
  // ==========================================================================
  localparam longint PERIOD       = 8000;   // ps, 125 MHz
  localparam int     READ_LATENCY = 2;
  localparam int     T_COL        = 64;      // pixel to EoC, at most
  localparam int     E_DEPTH      = 8;       // hits in one EoC
  localparam int     OUT_DEPTH    = 32;
  localparam byte    K28_5        = 8'hBC;

  // ==========================================================================
  // Records
  // ==========================================================================
  // One hit from its pixel to its outcome
  typedef struct {
    bit [31:0] word;
    bit        epoch_bit;
    int        epoch;          // epoch bit changes on the bus before the hit
    int        pair;
    longint    hit_cycle;      // cycle in which the pixel latched the bus
    longint    eoc_cycle;      // first cycle in its EoC
    longint    read_cycle;     // cycle of the read strobe, -1 until read
    longint    return_cycle;   // cycle with eoc_rvalid high
    longint    sent_cycle;     // cycle of the last byte of its frame, -1 until sent
    int        sent_count;
  } cdb_hit_t;

  // One return at the read port, valid or empty
  typedef struct {
    longint    cycle;          // cycle with the return on the pins
    longint    read_cycle;
    int        pair;
    bit        valid;
    bit [31:0] word;
    bit        epoch_bit;
    int        id;             // index into hits, -1 for an empty read
  } tb_return_t;

  // One parsed frame
  typedef struct {
    bit [7:0]  counter;
    bit        epoch_bit;
    int        count;
    bit [31:0] words[$];
    longint    comma_cycle;
    longint    end_cycle;      // cycle of the CRC low byte
  } tb_frame_t;

  // ==========================================================================
  // Shared state
  // ==========================================================================
  longint      cycle = 0;
  cdb_hit_t    hits[$];
  tb_return_t  returns_q[$];   // returns not yet taken by the testbench
  tb_frame_t   frames_q[$];    // frames not yet taken by the testbench

  // Matrix knobs
  real         hit_rate    = 0.0;       // hits per clock over the whole matrix
  int          drain_min   = 2;         // clocks from the pixel to its EoC
  int          drain_max   = T_COL;
  int          gen_pair_lo = 0;         // pairs that new hits go to
  int          gen_pair_hi = -1;        // -1 for every pair
  real         ghost_rate  = 0.0;       // per clock, a pending flag with no hit
  int          eoc_depth   = E_DEPTH;   // hits an EoC holds; later ones are lost
  bit          matrix_hold = 1'b0;      // no new hit

  // Matrix figures
  longint      reads_total      = 0;
  longint      reads_empty      = 0;
  longint      reads_unpending  = 0;
  longint      ghosts_made      = 0;
  longint      matrix_lost      = 0;
  int          eoc_peak         = 0;

  // Trigger source knobs
  real         trigger_rate = 0.0;  // per clock
  longint      trigger_at[$];       // directed trigger cycles

  // Link monitor state
  int          frame_max_now     = FRAME_MAX_RESET;
  int          frame_max_before  = FRAME_MAX_RESET;
  longint      frame_max_changed = -1000;
  bit [7:0]    counter_expect    = 8'd0;
  longint      link_frames       = 0;
  longint      link_hits         = 0;
  longint      link_busy         = 0;   // clocks carrying frame bytes
  longint      link_clocks       = 0;
  longint      link_empty_frames = 0;
  longint      link_errors       = 0;
  longint      link_gap_max      = 0;   // longest run of idle commas
  bit          link_watch        = 1'b0;

  // ==========================================================================
  // Random numbers (xorshift64*, the same in every simulator)
  // ==========================================================================
  class cdb_rng;
    longint unsigned state;

    function new(input longint unsigned seed, input int salt);
      state = seed_mix(seed, salt);
    endfunction

    function int unsigned next32();
      state = rng_next(state);
      return 32'(rng_out(state) >> 32);
    endfunction

    function real uniform();
      state = rng_next(state);
      return rng_to_real(rng_out(state));
    endfunction

    function int range(input int lo, input int hi);
      if (hi <= lo) return lo;
      return lo + int'(next32() % 32'(hi - lo + 1));
    endfunction

    function int poisson(input real mean);
      real limit;
      real prod;
      int  n;
      limit = $exp(-mean);
      prod  = uniform();
      n     = 0;
      while (prod > limit) begin
        prod = prod * uniform();
        n++;
      end
      return n;
    endfunction
  endclass

  // ==========================================================================
  // Timestamp bus and frames
  // ==========================================================================
  function automatic bit [10:0] gray_decode(input bit [10:0] g);
    bit [10:0] b;
    b[10] = g[10];
    for (int i = 9; i >= 0; i--) b[i] = b[i+1] ^ g[i];
    return b;
  endfunction

  function automatic bit [10:0] gray_encode(input bit [10:0] b);
    return b ^ (b >> 1);
  endfunction

  function automatic bit [15:0] frame_crc(input bit [7:0] counter, input bit [7:0] count_byte,
                                          input bit [31:0] words[$]);
    bit [15:0] c;
    c = crc_byte(16'hFFFF, counter);
    c = crc_byte(c, count_byte);
    foreach (words[i]) for (int b = 3; b >= 0; b--) c = crc_byte(c, words[i][8*b+:8]);
    return c;
  endfunction

  function automatic string hit_text(input int id);
    return $sformatf("hit %0d (0x%08x epoch %0d pair %0d, at %0d, EoC %0d, read %0d)", id, hits[id].word,
                     hits[id].epoch_bit, hits[id].pair, hits[id].hit_cycle, hits[id].eoc_cycle,
                     hits[id].read_cycle);
  endfunction

endpackage
