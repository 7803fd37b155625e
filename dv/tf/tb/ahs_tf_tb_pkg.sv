// ============================================================================
// ahs_tf_tb_pkg.sv : track finder stimulus, generator and shared state
// ============================================================================
/*verilator coverage_off*/
package ahs_tf_tb_pkg;
  import ahs_tb_pkg::*;
  import ahs_tf_model_pkg::*;

  // ==========================================================================
  // Beats and slices
  // ==========================================================================
  typedef struct {
    bit [255:0] data;
    bit [31:0]  keep;
    bit         last;
    bit [1:0]   user;
    longint     not_before;  // first cycle the beat may be offered
    int         gap;         // idle cycles ahead of the beat
  } tf_beat_t;

  // Malformations of one slice
  localparam int MAL_NONE        = 0;
  localparam int MAL_TYPE3       = 1;   // ORDER: a data beat sent with type 3
  localparam int MAL_NO_TRAILER  = 2;   // ORDER at the next header
  localparam int MAL_COUNT_SHORT = 3;   // COUNT: trailer while data is due
  localparam int MAL_COUNT_LONG  = 4;   // COUNT: extra data beat
  localparam int MAL_MARKER_HDR  = 5;
  localparam int MAL_MARKER_TRL  = 6;
  localparam int MAL_KEEP_DATA   = 7;
  localparam int MAL_KEEP_HDR    = 8;
  localparam int MAL_KEEP_TRL    = 9;
  localparam int MAL_LAST_DATA   = 10;
  localparam int MAL_LAST_HDR    = 11;
  localparam int MAL_LAST_TRL    = 12;  // trailer without tlast
  localparam int MAL_MATCH_EPOCH = 13;
  localparam int MAL_MATCH_BKT   = 14;
  localparam int MAL_KINDS       = 15;

  typedef struct {
    int         epoch;
    bit [29:0]  bucket;
    bit [31:0]  skipped;
    bit [29:0]  seq;
    bit         lost;
    int         malformation;
    bit         dirty;       // random values in every ignored bit
    bit [31:0]  words[$];
  } tf_slice_t;

  // ==========================================================================
  // Shared state
  // ==========================================================================
  tf_beat_t   src_q[$];
  tf_packet   out_packets[$];
  longint     cycle;

  // output sink knobs and figures
  real        sink_ready_prob = 1.0;
  bit         sink_stall;
  longint     sink_beats;
  longint     sink_low_cycles;

  // input figures
  longint     in_beats;
  longint     in_held;       // cycles with tvalid high and tready low
  longint     in_valid;

  // source figures
  longint     src_late_max;  // cycles a first beat waited past its schedule

  // ==========================================================================
  // Random numbers
  // ==========================================================================
  longint unsigned rng_state = 1;

  function automatic void rng_seed(input longint unsigned seed, input int salt);
    rng_state = seed_mix(seed, salt);
  endfunction

  function automatic int unsigned rnd32();
    longint unsigned v;
    rng_state = rng_next(rng_state);
    v = rng_out(rng_state);
    return v[63:32];
  endfunction

  function automatic real rnd_real();
    rng_state = rng_next(rng_state);
    return rng_to_real(rng_out(rng_state));
  endfunction

  function automatic int rnd_range(input int lo, input int hi);
    if (hi <= lo) return lo;
    return lo + int'(rnd32() % (hi - lo + 1));
  endfunction

  function automatic real rnd_uniform(input real lo, input real hi);
    return lo + (hi - lo) * rnd_real();
  endfunction

  function automatic int rnd_poisson(input real mean);
    real limit;
    real prod;
    int  n;
    limit = $exp(-mean);
    prod  = rnd_real();
    n     = 0;
    while (prod > limit) begin
      prod = prod * rnd_real();
      n++;
    end
    return n;
  endfunction

  // ==========================================================================
  // Test geometry
  // ==========================================================================
  // LAYER, X0, Y0, Z0, UX, UY, VZ, PHI0, DPHI
  int test_table[12][9] = '{
      '{1, 2205, -2395, -2616, 1055, 2400, 2621, 56913, 8642},
      '{1, 3256, 5, -2616, -1055, 2400, 2621, 15, 8642},
      '{1, 2205, -2395, 5, 1055, 2400, 2621, 56913, 8642},
      '{1, 3256, 5, 5, -1055, 2400, 2621, 15, 8642},
      '{2, 3183, -2474, -2616, 852, 2479, 2621, 58644, 6906},
      '{2, 4032, 5, -2616, -852, 2479, 2621, 13, 6906},
      '{2, 3183, -2474, 5, 852, 2479, 2621, 58644, 6906},
      '{2, 4032, 5, 5, -852, 2479, 2621, 13, 6906},
      '{3, 9190, -2592, -2616, 360, 2597, 2621, 62669, 2872},
      '{3, 9549, 5, -2616, -360, 2597, 2621, 6, 2872},
      '{3, 9190, -2592, 5, 360, 2597, 2621, 62669, 2872},
      '{3, 9549, 5, 5, -360, 2597, 2621, 6, 2872}
  };

  // Sensor of each link in builds of fewer than 12 links, one of every layer
  // first, so that a 4-link build still sees triplets
  int small_map[12] = '{0, 4, 8, 1, 5, 9, 2, 6, 10, 3, 7, 11};

  int geo_links;

  function automatic int sensor_of(input int link);
    if (link >= 12 || link >= geo_links) return -1;
    return (geo_links >= 12) ? link : small_map[link];
  endfunction

  // The eight register words of a link's entry in the test geometry
  function automatic bit [31:0] test_geom_word(input int link, input int word);
    int s;
    s = sensor_of(link);
    if (s < 0) return 32'd0;
    case (word)
      0:       return 32'(test_table[s][0]);
      7:       return {16'(test_table[s][8]), 16'(test_table[s][7])};
      default: return {16'd0, 16'(test_table[s][word])};
    endcase
  endfunction

  // ==========================================================================
  // Track generator
  // ==========================================================================
  localparam real PI = 3.14159265358979;

  typedef struct {
    real       pt;
    int        charge;
    real       phi0;
    real       cot;
    real       zv;
    bit        accepted;
    int        link[3];
    int        col[3];
    int        row[3];
    int        dtick[3];
  } tf_track_t;

  // Crossing of the helix with one sensor within the first half turn

  // Crossings of every layer; accepted when all three are crossed


  // A track in the acceptance; tries counts the draws it took

  function automatic bit [31:0] hit_word(input int link, input int col, input int row, input int tick,
                                         input bit dirty = 1'b0);
    bit [31:0] w;
    w = {4'(link), 8'(col), 8'(row), 5'(rnd32()), 2'(tick), 5'd0};
    if (dirty) w[4:0] = 5'(rnd32());
    return w;
  endfunction

  function automatic bit [31:0] noise_word(input int links, input bit dirty = 1'b0);
    return hit_word(rnd_range(0, links - 1), rnd_range(0, 255), rnd_range(0, 255), rnd_range(0, 3), dirty);
  endfunction

  // ==========================================================================
  // Slice beats
  // ==========================================================================
  function automatic bit [255:0] random_256();
    bit [255:0] v;
    for (int i = 0; i < 8; i++) v[32*i+:32] = rnd32();
    return v;
  endfunction

  function automatic tf_beat_t make_beat(input bit [255:0] data, input bit [31:0] keep, input bit last,
                                         input bit [1:0] user);
    tf_beat_t b;
    b.data       = data;
    b.keep       = keep;
    b.last       = last;
    b.user       = user;
    b.not_before = 0;
    b.gap        = 0;
    return b;
  endfunction

  // Appends the beats of a slice to q

  // Random beats that are not a header, the last one with tlast

  // Kept in a class so that the simulator does not inline them at every call
  class tf_gen;
    static function bit cross_sensor(input tf_track_t t, input int s, output real arc,
                                        output int col, output int row);
      real radius, cx, cy, px0, py0, tx, ty, pitch, nx, ny, delta, fx, fy, half, a0, a, turn;
      real px, py, colf, rowf, z, best;
      bit  found;
      radius = t.pt / 0.299792458;
      cx     = t.charge * radius * $sin(t.phi0);
      cy     = -t.charge * radius * $cos(t.phi0);
      px0    = test_table[s][1] / 128.0;
      py0    = test_table[s][2] / 128.0;
      tx     = test_table[s][4] / 32768.0;
      ty     = test_table[s][5] / 32768.0;
      pitch  = $sqrt(tx * tx + ty * ty);
      tx     = tx / pitch;
      ty     = ty / pitch;
      nx     = ty;
      ny     = -tx;
      delta  = (nx * px0 + ny * py0) - (nx * cx + ny * cy);
      found  = 1'b0;
      best   = 1.0e9;
      if (delta > radius || delta < -radius) return 1'b0;
      fx   = cx + delta * nx;
      fy   = cy + delta * ny;
      half = $sqrt(radius * radius - delta * delta);
      a0   = $atan2(-cy, -cx);
      for (int side = -1; side <= 1; side += 2) begin
        px = fx + side * half * tx;
        py = fy + side * half * ty;
        a  = $atan2(py - cy, px - cx);
        turn = (t.charge > 0) ? a0 - a : a - a0;
        while (turn < 0.0) turn += 2.0 * PI;
        while (turn >= 2.0 * PI) turn -= 2.0 * PI;
        if (turn <= 0.0 || turn > PI) continue;
        colf = ((px - px0) * tx + (py - py0) * ty) / pitch;
        z    = t.zv + radius * turn * t.cot;
        rowf = (z - test_table[s][3] / 128.0) / (test_table[s][6] / 32768.0);
        if (colf < -0.5 || colf >= 255.5 || rowf < -0.5 || rowf >= 255.5) continue;
        if (radius * turn < best) begin
          best  = radius * turn;
          col   = int'($floor(colf + 0.5));
          row   = int'($floor(rowf + 0.5));
          found = 1'b1;
        end
      end
      arc = best;
      return found;
    endfunction

    static function void track_hits(inout tf_track_t t);
      real arc, best;
      int  col, row;
      t.accepted = 1'b1;
      for (int layer = 1; layer <= 3; layer++) begin
        best = 1.0e9;
        t.link[layer-1] = -1;
        for (int link = 0; link < geo_links && link < 12; link++) begin
          if (test_table[sensor_of(link)][0] != layer) continue;
          if (tf_gen::cross_sensor(t, sensor_of(link), arc, col, row) && arc < best) begin
            best = arc;
            t.link[layer-1] = link;
            t.col[layer-1]  = col;
            t.row[layer-1]  = row;
          end
        end
        if (t.link[layer-1] < 0) t.accepted = 1'b0;
      end
    endfunction

    static function tf_track_t new_track();
      tf_track_t t;
      t.pt     = rnd_uniform(15.0, 53.0);
      t.charge = (rnd32() & 1) ? 1 : -1;
      t.phi0   = rnd_uniform(-60.0, 60.0) * PI / 180.0;
      t.cot    = rnd_uniform(-0.5, 0.5);
      t.zv     = rnd_uniform(-10.0, 10.0);
      for (int l = 0; l < 3; l++) t.dtick[l] = rnd_range(-1, 1);
      tf_gen::track_hits(t);
      return t;
    endfunction

    static function tf_track_t accepted_track(output int tries);
      tf_track_t t;
      tries = 0;
      do begin
        t = tf_gen::new_track();
        tries++;
      end while (!t.accepted && tries < 100000);
      return t;
    endfunction

    static function void slice_beats(input tf_slice_t s, ref tf_beat_t q[$]);
      bit [255:0] data;
      bit [31:0]  keep;
      int         n;
      int         beats;
      int         words;
      tf_beat_t   b;
      n     = s.words.size();
      beats = (n + 7) / 8;

      // header
      data = s.dirty ? random_256() : '0;
      data[31:0]   = {8'hA5, 8'(s.epoch), 16'(n)};
      data[61:32]  = s.bucket;
      data[95:64]  = s.skipped;
      data[125:96] = s.seq;
      if (s.malformation == MAL_MARKER_HDR) data[31:24] = 8'hA4;
      keep = '1;
      if (s.malformation == MAL_KEEP_HDR) keep[31:28] = 4'h0;
      q.push_back(make_beat(data, keep, s.malformation == MAL_LAST_HDR, 2'd1));

      // data
      for (int k = 0; k < beats; k++) begin
        if (s.malformation == MAL_COUNT_SHORT && k == beats - 1) break;
        words = (k == beats - 1) ? n - 8 * k : 8;
        data  = s.dirty ? random_256() : '0;
        keep  = '0;
        for (int i = 0; i < words; i++) begin
          data[32*i+:32] = s.words[8*k+i];
          keep[4*i+:4]   = 4'hF;
        end
        if (s.malformation == MAL_KEEP_DATA && k == beats - 1) keep = (words == 8) ? 32'h0FFF_FFFF : '1;
        b = make_beat(data, keep, s.malformation == MAL_LAST_DATA && k == beats - 1, 2'd0);
        if (s.malformation == MAL_TYPE3 && k == beats - 1) b.user = 2'd3;
        q.push_back(b);
      end
      if (s.malformation == MAL_COUNT_LONG) q.push_back(make_beat(random_256(), '1, 1'b0, 2'd0));
      if (s.malformation == MAL_NO_TRAILER) return;

      // trailer
      data = s.dirty ? random_256() : '0;
      data[31:0]    = {8'h5A, 8'(s.epoch), 15'(s.dirty ? rnd32() : 0), s.lost};
      data[253:224] = s.bucket;
      if (s.malformation == MAL_MARKER_TRL) data[31:24] = 8'h5B;
      if (s.malformation == MAL_MATCH_EPOCH) data[23:16] = 8'(s.epoch + 1);
      if (s.malformation == MAL_MATCH_BKT) data[253:224] = s.bucket + 30'd2;
      keep = '1;
      if (s.malformation == MAL_KEEP_TRL) keep[0] = 1'b0;
      q.push_back(make_beat(data, keep, s.malformation != MAL_LAST_TRL, 2'd2));
    endfunction

    static function void garbage_beats(input int count, ref tf_beat_t q[$]);
      tf_beat_t b;
      for (int k = 0; k < count; k++) begin
        b = make_beat(random_256(), rnd32(), k == count - 1, 2'(rnd_range(0, 2) == 1 ? 3 : rnd_range(0, 1) * 2));
        q.push_back(b);
      end
    endfunction
  endclass

endpackage
