// ============================================================================
// ahs_tb_pkg.sv : testbench records, clocks, CRC and random numbers
// ============================================================================
package ahs_tb_pkg;

  // ==========================================================================
  // Clock periods (ps)
  // ==========================================================================
  localparam longint LINK_PERIOD = 8000;
  localparam longint LINK_HALF   = 4000;
  localparam longint SORT_PERIOD = 2222;
  localparam longint SORT_HALF   = 1111;

  // ==========================================================================
  // Frame kinds as sent, before the receiver's lock state is applied
  // ==========================================================================
  localparam int FK_GOOD     = 0;
  localparam int FK_CRC      = 1;
  localparam int FK_CODE     = 2;
  localparam int FK_CODE_LOL = 3;

  // ==========================================================================
  // Hit outcomes (bit positions of a possible-outcome set)
  // ==========================================================================
  localparam int OC_STORED   = 0;
  localparam int OC_MASKED   = 1;
  localparam int OC_RANGE    = 2;
  localparam int OC_LATE     = 3;
  localparam int OC_EARLY    = 4;
  localparam int OC_QUOTA    = 5;
  localparam int OC_OVERFLOW = 6;
  localparam int OC_ABSENT   = 7;   // never forwarded, not in any sort count
  localparam int OC_VANISH   = 8;   // forwarded, then lost by a reset
  localparam int OC_N        = 9;

  // Directed faults for one frame
  localparam int FAULT_NONE  = 0;
  localparam int FAULT_CRC   = 1;
  localparam int FAULT_JUMP  = 2;
  localparam int FAULT_SYM   = 3;
  localparam int FAULT_TRUNC = 4;
  localparam int FAULT_EPOCH = 5;
  localparam int FAULT_LOL   = 6;
  localparam int FAULT_SYM_RUN = 7;   // 16 symbol errors in a row from byte 1

  // Trailer causes, in trailer word order 1..6
  localparam int CAUSE_N = 6;

  // ==========================================================================
  // Records
  // ==========================================================================
  typedef struct packed {
    int      link;
    int      epoch;        // true epoch the timestamp belongs to
    int      t_true;       // reference time at which the hit was recorded
    int      frame;        // index into frame_log, -1 until sent
    byte     column;
    byte     row;
    bit [4:0] tot;
    bit [10:0] ts;         // timestamp as sent
  } hit_rec_t;

  typedef struct packed {
    int      link;
    int      kind;         // FK_*
    int      first_hit;    // index into frame_hits
    int      nhits;        // hits in the frame as built
    int      parsed;       // complete hits before the frame ended
    longint  comma_edge;   // link edge sampling the comma
    longint  last_edge;    // link edge sampling the last byte
    int      epoch;        // true epoch of its hits
    bit      epoch_bit;    // epoch bit as sent
    byte     counter;
    bit      wild;         // outcome cannot be predicted (babble)
  } frame_rec_t;

  typedef struct packed {
    longint  at_edge;      // acceptance edge
    int      code;
  } cmd_rec_t;

  typedef struct packed {
    int      q;
    int      b;
    int      epoch_hdr;
    int      epoch_true;
    int      count;
    int      skipped;
    int      first_word;   // index into out_words
    int      words;
    bit      lost;
    longint  t_header;
    longint  t_last_data;
    longint  t_trailer;
  } slice_rec_t;

  typedef struct packed {
    longint  t;            // ps
    int      value;
  } obs_rec_t;

  // ==========================================================================
  // Shared state written by the BFMs and the testbench
  // ==========================================================================
  hit_rec_t   hit_log[$];
  frame_rec_t frame_log[$];
  int         frame_hits[$];     // hit_log indices, frame by frame
  cmd_rec_t   cmd_log[$];
  slice_rec_t slice_log[$];
  int         out_words[$];
  longint     trailer_sum[CAUSE_N];

  // True epochs: the edge after which R restarts at 0, and the sensor epoch bit.
  // An epoch begins at epoch_begin, which differs from its start only when the
  // testbench sets the tick counter.
  longint     epoch_start[$];
  longint     epoch_begin[$];
  bit         epoch_bit_of[$];
  bit         epoch_known[$];

  // Header epoch to true epoch: the epoch current at the last sort-domain
  // reset, then one per TS_RESET
  int         hdr_epochs[$];

  // Resets seen by the model (ps of assertion and release)
  longint     sort_reset_on[$];
  longint     sort_reset_off[$];
  longint     link_reset_on[$];
  longint     link_reset_off[$];

  // Router inputs held low by the testbench (ps), and the banks held
  longint     hold_on[$];
  longint     hold_off[$];
  bit [15:0]  hold_banks[$];

  // Sort clock stops long enough for the time base to jump (ps)
  longint     time_jump_at[$];

  // Output ready driven low (ps), and link edges that begin and end a time
  // with run_cmd_ready low outside reset and at all
  longint     axis_low_at[$];
  longint     cmd_busy_from[$];
  longint     cmd_busy_to[$];
  longint     ready_low_from[$];
  longint     ready_low_to[$];

  // Statistics of both domains cleared while idle (ps, 0 never), and the
  // symbol errors sent by then
  longint     stat_clear_at[16];
  longint     symbols_at_clear[16];

  // LINK_ENABLE written while idle (ps) and the value written
  longint     enable_at[$];
  bit [15:0]  enable_mask[$];

  // READ_SEQ observations for backpressure bounds
  obs_rec_t   read_seq_obs[$];

  // Configuration shadows for the model
  int         cfg_links;
  int         cfg_banks;
  int         cfg_buckets;
  int         cfg_slots;
  int         cfg_lateness;
  int         cfg_quota;
  bit [7:0]   cfg_col_min[16];
  bit [7:0]   cfg_col_max[16];
  bit [7:0]   cfg_row_min[16];
  bit [7:0]   cfg_row_max[16];
  bit [16:0]  cfg_mask[16][16];
  bit         cfg_backpressure;   // use observed pointer bounds, not the close rule
  bit [15:0]  cfg_wild_links;     // links whose traffic is not predicted
  int         cfg_lock_frames;

  // Link BFM knobs and status, indexed by link
  real        bfm_rate[16];        // hits per link clock
  int         bfm_late_max[16];    // ticks
  int         bfm_wait[16];        // ticks the oldest queued hit may wait
  bit         bfm_gen[16];
  bit         bfm_babble[16];
  real        bfm_crc_rate[16];
  real        bfm_jump_rate[16];
  real        bfm_sym_rate[16];
  real        bfm_trunc_rate[16];
  real        bfm_epoch_rate[16];
  real        bfm_lol_rate[16];
  bit         bfm_hold[16];        // build no frame
  bit         bfm_flush[16];       // send what is queued now
  int         bfm_next_fault[16];  // fault of the next frame, FAULT_*
  int         bfm_empty_frames[16];
  int         bfm_queued[16];      // hits waiting or queued
  bit         bfm_busy_now[16];    // frame in progress
  longint     bfm_busy[16];
  longint     bfm_slots[16];
  longint     bfm_hits_sent[16];
  longint     bfm_symbols[16];
  bit         bfm_util_on;
  int         inject_q[$];         // hit_log indices queued at once

  // Output stream sink
  real        axis_ready_prob = 1.0;
  bit         axis_stall;
  bit         seq_relax;           // next slice may jump (RUN_START, reset)
  longint     axis_beats;
  longint     axis_hits;
  longint     axis_last_beat_t;

  // Checks
  int         checks_passed;
  int         checks_failed;

  // ==========================================================================
  // Check reporting
  // ==========================================================================
  function automatic void check(input bit ok, input string what);
    if (ok) begin
      checks_passed++;
    end else begin
      checks_failed++;
      $display("[%0t] CHECK FAILED: %s", $time, what);
    end
  endfunction

  // ==========================================================================
  // Link clock edges
  // ==========================================================================
  // Edge n of the link clock is at LINK_HALF + (n - 1) * LINK_PERIOD.
  function automatic longint link_edge_time(input longint n);
    return LINK_HALF + (n - 1) * LINK_PERIOD;
  endfunction

  // Last link edge at or before t
  function automatic longint link_edge_at(input longint t);
    if (t < LINK_HALF) return 0;
    return (t - LINK_HALF) / LINK_PERIOD + 1;
  endfunction

  // Reference time of epoch e right after edge n
  function automatic longint ref_time(input int e, input longint n);
    return n - epoch_start[e];
  endfunction

  // ==========================================================================
  // CRC-16-CCITT, MSB first
  // ==========================================================================
  function automatic bit [15:0] crc_byte(input bit [15:0] crc, input bit [7:0] data);
    bit [15:0] c;
    c = crc ^ {data, 8'h00};
    for (int i = 0; i < 8; i++) begin
      c = c[15] ? ((c << 1) ^ 16'h1021) : (c << 1);
    end
    return c;
  endfunction

  // ==========================================================================
  // Random numbers (xorshift64*, identical in every simulator)
  // ==========================================================================
  // State update and output; callers keep the state themselves
  function automatic longint unsigned rng_next(input longint unsigned state);
    longint unsigned s;
    s = state ^ (state >> 12);
    s = s ^ (s << 25);
    s = s ^ (s >> 27);
    return s;
  endfunction

  function automatic longint unsigned rng_out(input longint unsigned state);
    return state * 64'h2545F4914F6CDD1D;
  endfunction

  // Uniform in [0, 1) from an output value
  function automatic real rng_to_real(input longint unsigned v);
    return real'(v[63:11]) / 9007199254740992.0;
  endfunction

  function automatic longint unsigned seed_mix(input longint unsigned seed, input int salt);
    longint unsigned s;
    s = seed * 64'h9E3779B97F4A7C15 + longint'(salt) * 64'hBF58476D1CE4E5B9 + 1;
    if (s == 0) s = 1;
    return s;
  endfunction

  // ==========================================================================
  // True epochs
  // ==========================================================================
  function automatic int epoch_now();
    return epoch_start.size() - 1;
  endfunction

  function automatic void epoch_new(input longint start_edge, input bit bit_value, input bit known);
    epoch_start.push_back(start_edge);
    epoch_begin.push_back(start_edge);
    epoch_bit_of.push_back(bit_value);
    epoch_known.push_back(known);
  endfunction

  // Epoch of a hit recorded right after edge n
  function automatic int epoch_at(input longint n);
    for (int e = epoch_start.size() - 1; e > 0; e--) begin
      if (epoch_begin[e] <= n) return e;
    end
    return 0;
  endfunction

endpackage
