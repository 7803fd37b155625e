// ============================================================================
// ahs_tf_model_pkg.sv : track finder reference model
// ============================================================================
/*verilator coverage_off*/
package ahs_tf_model_pkg;

  // ==========================================================================
  // Codes and sizes
  // ==========================================================================
  localparam int LAYERS = 3;  // index 0 inner, 1 middle, 2 outer

  localparam int BEAT_DATA    = 0;
  localparam int BEAT_HEADER  = 1;
  localparam int BEAT_TRAILER = 2;

  // Counter indices
  localparam int C_SLICES     = 0;
  localparam int C_HITS       = 1;
  localparam int C_FMT_ORDER  = 2;
  localparam int C_FMT_MARKER = 3;
  localparam int C_FMT_COUNT  = 4;
  localparam int C_FMT_KEEP   = 5;
  localparam int C_FMT_LAST   = 6;
  localparam int C_FMT_MATCH  = 7;
  localparam int C_UNUSED     = 8;
  localparam int C_DROP_IN    = 9;
  localparam int C_DROP_MID   = 10;
  localparam int C_DROP_OUT   = 11;
  localparam int C_SEEDS      = 12;
  localparam int C_CANDS      = 13;
  localparam int C_CAP        = 14;
  localparam int C_REJ_KAPPA  = 15;
  localparam int C_REJ_DZ     = 16;
  localparam int C_REJ_CHARGE = 17;
  localparam int C_TRACKS     = 18;
  localparam int C_TAKEN      = 19;
  localparam int C_CUT        = 20;
  localparam int COUNTERS     = 21;

  // Test geometry ratios of the pair cut
  localparam int TEST_RATIO_PHI = 27790;
  localparam int TEST_RATIO_Z   = 27790;

  // Receiver states
  localparam int RX_BETWEEN = 0;
  localparam int RX_INSIDE  = 1;
  localparam int RX_SKIP    = 2;

  // ==========================================================================
  // Records
  // ==========================================================================
  typedef struct {
    int        wt;
    int        wp_in;
    int        wz_in;
    int        wp_out;
    int        wz_out;
    longint    kappa_max;
    longint    dz_max;
    int        cand_max;
    int        charge;
    int        wp_pair;
    int        wz_pair;
  } tf_settings_t;

  typedef struct {
    bit [31:0] word;
    int        layer;     // 1 inner, 2 middle, 3 outer
    int        x;
    int        y;
    int        z;
    int        phi;
    int        tick;
    bit        prev;      // lies in B - 1
  } tf_hit_t;

  typedef struct {
    longint    kappa;
    longint    tanl;
    longint    dz;
  } tf_fit_t;

  function automatic tf_settings_t settings_reset();
    tf_settings_t s;
    s.wt        = 2;
    s.wp_in     = 1400;
    s.wz_in     = 768;
    s.wp_out    = 6144;
    s.wz_out    = 4096;
    s.kappa_max = 64'h000D_0000;
    s.dz_max    = 64'h0000_8000;
    s.cand_max  = 15;
    s.charge    = 0;
    s.wp_pair   = 1536;
    s.wz_pair   = 768;
    return s;
  endfunction

  function automatic string settings_text(input tf_settings_t s);
    return $sformatf({"WT %0d WP_IN %0d WZ_IN %0d WP_OUT %0d WZ_OUT %0d KAPPA_MAX %0d DZ_MAX %0d CAND_MAX %0d ",
                      "CHARGE %0d WP_PAIR %0d WZ_PAIR %0d"}, s.wt, s.wp_in, s.wz_in, s.wp_out, s.wz_out, s.kappa_max,
                     s.dz_max, s.cand_max, s.charge, s.wp_pair, s.wz_pair);
  endfunction

  // One accepted slice with everything the steps need from it
  class tf_step;
    int        index;
    int        epoch;
    bit [29:0] bucket;
    bit [31:0] skipped;
    bit [29:0] seq;
    bit        adjacent;
    bit        lost;
    int        hits;
    int        unused;
    int        drops[LAYERS];
    tf_hit_t   slot[LAYERS][$];
    tf_hit_t   prev_slot[LAYERS][$];
    bit [31:0] geom[16][8];
    int        ratio_phi;
    int        ratio_z;
    longint    hdr_cycle;
    longint    trl_cycle;
  endclass

  // One packet, as predicted or as seen on the output
  class tf_packet;
    bit [255:0] header;
    bit [255:0] trailer;
    bit [255:0] tracks[$];
    longint     hdr_cycle;
    longint     trl_cycle;
    // step counts of a prediction
    int         seeds;
    int         cands;
    int         cap;
    int         rej[3];
    int         ntracks;
    int         cut;
    // cases of the pair cut that the step reached
    int         pairs;
    int         narrowed;      // matching inner hits of seeds with a pair
    int         inner_max;     // most matching inner hits of one seed with a pair
    int         seeds_all_cut; // seeds with two or more matching inner hits and every pair cut
    int         cap_mid;       // seeds capped between two candidates of one inner hit
    int         prev_narrow;   // inner hits of B - 1 under a seed of B - 1 that keep a pair
    int         prev_masked;   // of those, ones whose B - 1 outer hits would pass the cut
  endclass

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic bit [31:0] word_of(input bit [255:0] data, input int i);
    return data[32*i+:32];
  endfunction

  function automatic longint sat16(input longint v);
    return (v > 65535) ? 65535 : v;
  endfunction

  function automatic longint sat_s32(input longint v);
    if (v > 64'sd2147483647) return 64'sd2147483647;
    if (v < -64'sd2147483647) return -64'sd2147483647;
    return v;
  endfunction

  // Full 32-bit signed range; kappa alone stops at -(2^31 - 1)
  function automatic longint clamp_s32(input longint v);
    if (v > 64'sd2147483647) return 64'sd2147483647;
    if (v < -64'sd2147483648) return -64'sd2147483648;
    return v;
  endfunction

  function automatic longint wrap_s16(input longint v);
    bit [15:0] w;
    w = v[15:0];
    return longint'($signed(w));
  endfunction

  function automatic longint abs64(input longint v);
    return (v < 0) ? -v : v;
  endfunction

  // Arithmetic right shift that rounds toward minus infinity
  function automatic longint asr(input longint v, input int n);
    return v >>> n;
  endfunction

  // ==========================================================================
  // Hit position (integer path)
  // ==========================================================================

  // ==========================================================================
  // Fit (integer path)
  // ==========================================================================
  longint rsqrt_table[256];
  longint recip_table[256];
  bit     tables_built;

  function automatic void build_tables();
    for (int k = 0; k < 256; k++) begin
      rsqrt_table[k] = (k < 64) ? 0 : longint'($floor(524288.0 / $sqrt(real'(k) + 0.5) + 0.5));
      recip_table[k] = longint'($floor(16777216.0 / (256.0 + real'(k) + 0.5) + 0.5));
    end
    tables_built = 1'b1;
  endfunction

  function automatic int leading_zeros(input longint v, input int width);
    int n;
    n = 0;
    for (int b = width - 1; b >= 0; b--) begin
      if (v[b]) break;
      n++;
    end
    return n;
  endfunction

  // Reciprocal square root of a 34-bit square: y, e and len


  // ==========================================================================
  // Windows
  // ==========================================================================

  // ==========================================================================
  // Step prediction
  // ==========================================================================


  // Kept in a class so that the simulator does not inline them at every call
  class tf_calc;
    static function tf_hit_t hit_place(input bit [31:0] geom[16][8], input int links,
                                          input bit [31:0] word);
      tf_hit_t h;
      int      link;
      longint  col;
      longint  row;
      longint  x0, y0, z0, ux, uy, vz, phi0, dphi;
      h.word  = word;
      link    = int'(word[31:28]);
      col     = longint'(word[27:20]);
      row     = longint'(word[19:12]);
      h.tick  = int'(word[6:5]);
      h.prev  = 1'b0;
      h.layer = (link < links) ? int'(geom[link][0][1:0]) : 0;
      if (h.layer == 0) return h;
      x0   = longint'($signed(geom[link][1][15:0]));
      y0   = longint'($signed(geom[link][2][15:0]));
      z0   = longint'($signed(geom[link][3][15:0]));
      ux   = longint'($signed(geom[link][4][15:0]));
      uy   = longint'($signed(geom[link][5][15:0]));
      vz   = longint'($signed(geom[link][6][15:0]));
      phi0 = longint'(geom[link][7][15:0]);
      dphi = longint'($signed(geom[link][7][31:16]));
      h.x   = int'(wrap_s16(x0 + asr(col * ux, 8)));
      h.y   = int'(wrap_s16(y0 + asr(col * uy, 8)));
      h.z   = int'(wrap_s16(z0 + asr(row * vz, 8)));
      h.phi = int'((phi0 + asr(col * dphi, 8)) & 64'hFFFF);
      return h;
    endfunction

    static function void rsqrt(input longint n, output longint y, output int e, output longint len);
      int     s;
      longint m;
      longint m18;
      longint y0;
      longint q;
      longint r;
      if (!tables_built) build_tables();
      if (n == 0) n = 1;
      s   = leading_zeros(n, 34) & ~1;
      e   = s / 2;
      m   = n << s;
      m18 = m >> 16;
      y0  = rsqrt_table[m >> 26];
      q   = (y0 * y0) >> 14;
      r   = 3 * (64'sd1 << 34) - m18 * q;
      y   = asr(y0 * asr(r, 18), 16);
      len = asr(m18 * y, 13 + e);
    endfunction

    static function tf_fit_t fit(input tf_hit_t a, input tf_hit_t b, input tf_hit_t c);
      tf_fit_t f;
      longint  ux, uy, vx, vy, wx, wy, dzba, dzca;
      longint  yu, yv, yw, lenu, lenv, lenw;
      int      eu, ev, ew;
      longint  hux, huy, hvx, hvy, sn, sum, d, g0, r, g, frac, prod;
      int      p;
      if (!tables_built) build_tables();

      // vectors
      ux   = longint'(b.x) - longint'(a.x);
      uy   = longint'(b.y) - longint'(a.y);
      vx   = longint'(c.x) - longint'(b.x);
      vy   = longint'(c.y) - longint'(b.y);
      wx   = longint'(c.x) - longint'(a.x);
      wy   = longint'(c.y) - longint'(a.y);
      dzba = longint'(b.z) - longint'(a.z);
      dzca = longint'(c.z) - longint'(a.z);
      tf_calc::rsqrt(ux * ux + uy * uy, yu, eu, lenu);
      tf_calc::rsqrt(vx * vx + vy * vy, yv, ev, lenv);
      tf_calc::rsqrt(wx * wx + wy * wy, yw, ew, lenw);

      // curvature
      hux     = asr(ux * yu, 17 - eu);
      huy     = asr(uy * yu, 17 - eu);
      hvx     = asr(vx * yv, 17 - ev);
      hvy     = asr(vy * yv, 17 - ev);
      sn      = asr(hux * hvy - huy * hvx, 16);
      f.kappa = sat_s32(asr(sn * yw, 16 - ew));

      // dip and residual
      sum = lenu + lenv;
      if (sum == 0) sum = 1;
      p    = leading_zeros(sum, 23);
      d    = sum << p;
      g0   = recip_table[(d >> 14) & 255];
      r    = (64'sd1 << 34) - (d >> 5) * g0;
      g    = asr(g0 * asr(r, 16), 16);
      prod = dzca * g;
      if (p <= 19) f.tanl = clamp_s32(asr(prod, 19 - p));
      else f.tanl = clamp_s32(prod <<< (p - 19));
      frac = (((lenu << p) >> 5) * g) >> 18;
      f.dz = longint'($signed(32'((dzba <<< 8) - asr(dzca * frac, 8))));
      return f;
    endfunction

    static function bit in_window(input tf_hit_t h, input tf_hit_t m, input int wp, input int wz,
                                     input int wt);
      longint dphi;
      longint dz;
      longint dt;
      dphi = wrap_s16(longint'(h.phi) - longint'(m.phi));
      dz   = longint'(h.z) - longint'(m.z);
      dt   = longint'(h.prev ? h.tick : h.tick + 4) - longint'(m.prev ? m.tick : m.tick + 4);
      return abs64(dphi) <= wp && abs64(dz) <= wz && abs64(dt) <= wt;
    endfunction

    // Pair cut of section 6.3: outer hit o against the prediction from seed
    // m and inner hit i
    static function bit pair_pass(input tf_hit_t i, input tf_hit_t m, input tf_hit_t o, input int ratio_phi,
                                     input int ratio_z, input int wp_pair, input int wz_pair);
      longint a;
      longint pphi;
      longint ephi;
      longint b;
      longint pz;
      longint ez;
      bit     phi_ok;
      bit     z_ok;
      a      = wrap_s16(longint'(m.phi) - longint'(i.phi));
      pphi   = (longint'(m.phi) + asr(a * longint'(ratio_phi), 12)) & 64'hFFFF;
      ephi   = wrap_s16(longint'(o.phi) - pphi);
      b      = longint'(m.z) - longint'(i.z);
      pz     = longint'(m.z) + asr(b * longint'(ratio_z), 12);
      ez     = longint'(o.z) - pz;
      phi_ok = (ratio_phi == 0) || (abs64(ephi) <= wp_pair);
      z_ok   = (ratio_z == 0) || (abs64(ez) <= wz_pair);
      return phi_ok && z_ok;
    endfunction

    static function bit [255:0] track_beat(input tf_hit_t a, input tf_hit_t b, input tf_hit_t c,
                                              input tf_fit_t f);
      bit [255:0] beat;
      beat           = '0;
      beat[31:5]     = a.word[31:5];
      beat[63:37]    = b.word[31:5];
      beat[95:69]    = c.word[31:5];
      beat[96]       = a.prev;
      beat[97]       = b.prev;
      beat[98]       = c.prev;
      beat[159:128]  = f.kappa[31:0];
      beat[191:160]  = f.tanl[31:0];
      beat[223:192]  = f.dz[31:0];
      return beat;
    endfunction

    static function tf_packet predict(input tf_step s, input tf_settings_t st, input int h);
      tf_packet   pk;
      tf_hit_t    seeds[$];
      tf_hit_t    inner[$];
      tf_hit_t    outer[$];
      int         im[$];
      int         om[$];
      int         issued;
      int         seed_pairs;
      int         last_inner;
      int         inner_pairs;
      int         inner_kept;
      int         inner_masked;
      bit         seed_capped;
      tf_fit_t    f;
      bit [255:0] w;

      pk = new();
      pk.seeds = 0;
      pk.cands = 0;
      pk.cap   = 0;
      pk.rej   = '{0, 0, 0};
      pk.ntracks = 0;
      pk.cut   = 0;
      pk.pairs = 0;
      pk.narrowed = 0;
      pk.inner_max = 0;
      pk.seeds_all_cut = 0;
      pk.cap_mid = 0;
      pk.prev_narrow = 0;
      pk.prev_masked = 0;

      // hits of the step, numbered B - 1 first
      if (s.adjacent) begin
        for (int k = 0; k < s.prev_slot[1].size(); k++) seeds.push_back(s.prev_slot[1][k]);
        for (int k = 0; k < s.prev_slot[0].size(); k++) inner.push_back(s.prev_slot[0][k]);
        for (int k = 0; k < s.prev_slot[2].size(); k++) outer.push_back(s.prev_slot[2][k]);
      end
      for (int k = 0; k < s.slot[1].size(); k++) seeds.push_back(s.slot[1][k]);
      for (int k = 0; k < s.slot[0].size(); k++) inner.push_back(s.slot[0][k]);
      for (int k = 0; k < s.slot[2].size(); k++) outer.push_back(s.slot[2][k]);

      // seeds, pairs and fit
      foreach (seeds[si]) begin
        pk.seeds++;
        im.delete();
        om.delete();
        foreach (inner[i]) if (tf_calc::in_window(inner[i], seeds[si], st.wp_in, st.wz_in, st.wt)) im.push_back(i);
        foreach (outer[o]) if (tf_calc::in_window(outer[o], seeds[si], st.wp_out, st.wz_out, st.wt)) om.push_back(o);
        issued     = 0;
        seed_pairs = 0;
        last_inner = -1;
        seed_capped = 1'b0;
        foreach (im[a]) begin
          inner_pairs  = 0;
          inner_kept   = 0;
          inner_masked = 0;
          foreach (om[c]) begin
            if (seeds[si].prev && inner[im[a]].prev && outer[om[c]].prev) begin
              if (tf_calc::pair_pass(inner[im[a]], seeds[si], outer[om[c]], s.ratio_phi, s.ratio_z, st.wp_pair,
                                     st.wz_pair))
                inner_masked++;
              continue;
            end
            inner_pairs++;
            if (!tf_calc::pair_pass(inner[im[a]], seeds[si], outer[om[c]], s.ratio_phi, s.ratio_z, st.wp_pair,
                                    st.wz_pair)) begin
              pk.cut++;
              continue;
            end
            inner_kept++;
            if (issued >= st.cand_max) begin
              if (!seed_capped && last_inner == a) pk.cap_mid++;
              seed_capped = 1'b1;
              pk.cap++;
              continue;
            end
            issued++;
            last_inner = a;
            pk.cands++;
            f = tf_calc::fit(inner[im[a]], seeds[si], outer[om[c]]);
            if (abs64(f.kappa) > st.kappa_max) pk.rej[0]++;
            else if (abs64(f.dz) > st.dz_max) pk.rej[1]++;
            else if ((st.charge == 1 && f.kappa < 0) || (st.charge == 2 && f.kappa > 0)) pk.rej[2]++;
            else begin
              pk.ntracks++;
              pk.tracks.push_back(tf_calc::track_beat(inner[im[a]], seeds[si], outer[om[c]], f));
            end
          end
          seed_pairs += inner_pairs;
          if (seeds[si].prev && inner[im[a]].prev && inner_kept > 0) begin
            pk.prev_narrow++;
            if (inner_masked > 0) pk.prev_masked++;
          end
        end
        pk.pairs += seed_pairs;
        if (seed_pairs > 0) pk.narrowed += im.size();
        if (seed_pairs > 0 && im.size() > pk.inner_max) pk.inner_max = im.size();
        if (seed_pairs > 0 && im.size() >= 2 && issued == 0) pk.seeds_all_cut++;
      end

      // header
      w = '0;
      w[31:24]   = 8'hB4;
      w[23:16]   = s.epoch[7:0];
      w[0]       = s.adjacent;
      w[61:32]   = s.bucket;
      w[95:64]   = s.skipped;
      w[125:96]  = s.seq;
      pk.header  = w;

      // trailer
      w = '0;
      w[31:24]   = 8'h4B;
      w[23:16]   = s.epoch[7:0];
      w[15:0]    = 16'(sat16(pk.ntracks));
      w[32+:7]   = 7'(s.slot[0].size());
      w[40+:7]   = 7'(s.slot[1].size());
      w[48+:7]   = 7'(s.slot[2].size());
      w[56]      = s.lost;
      w[57]      = s.adjacent;
      w[64+:16]  = 16'(sat16(s.drops[0]));
      w[80+:16]  = 16'(sat16(s.drops[1]));
      w[96+:16]  = 16'(sat16(s.drops[2]));
      w[112+:16] = 16'(sat16(s.unused));
      w[128+:16] = 16'(sat16(pk.seeds));
      w[144+:16] = 16'(sat16(pk.cands));
      w[160+:16] = 16'(sat16(pk.cap));
      w[176+:16] = 16'(sat16(pk.rej[0]));
      w[192+:16] = 16'(sat16(pk.rej[1]));
      w[208+:16] = 16'(sat16(pk.rej[2]));
      w[224+:30] = s.bucket;
      pk.trailer = w;
      return pk;
    endfunction
  endclass

  // ==========================================================================
  // Receiver, slots and counters
  // ==========================================================================
  class tf_model;
    int           links;
    int           h;
    bit [31:0]    geom[16][8];
    int           ratio_phi;
    int           ratio_z;
    longint       count[COUNTERS];

    // receiver
    int           rx_state;
    int           rx_epoch;
    bit [29:0]    rx_bucket;
    bit [31:0]    rx_skipped;
    bit [29:0]    rx_seq;
    int           rx_count;
    int           rx_beats_due;
    bit [31:0]    rx_words[$];
    longint       rx_hdr_cycle;
    bit           rx_enable_ok;

    // adjacency
    bit           have_last;
    tf_step       last;
    bit           failed_since;
    bit           enable_break;

    // steps accepted and not yet matched to a packet
    tf_step       pending[$];
    int           steps;
    int           fmt_events;

    function new(input int links_in, input int h_in);
      links = links_in;
      h     = h_in;
      reset();
    endfunction

    function void reset();
      for (int l = 0; l < 16; l++) for (int w = 0; w < 8; w++) geom[l][w] = '0;
      ratio_phi = 0;
      ratio_z   = 0;
      for (int k = 0; k < COUNTERS; k++) count[k] = 0;
      rx_state     = RX_BETWEEN;
      have_last    = 1'b0;
      last         = null;
      failed_since = 1'b0;
      enable_break = 1'b0;
      pending.delete();
      steps        = 0;
    endfunction

    function void geom_write(input int link, input int word, input bit [31:0] data, input bit [3:0] strb);
      bit [31:0] mask;
      bit [31:0] value;
      case (word)
        0:       mask = 32'h0000_0003;
        7:       mask = 32'hFFFF_FFFF;
        default: mask = 32'h0000_FFFF;
      endcase
      value = geom[link][word];
      for (int b = 0; b < 4; b++) if (strb[b]) value[8*b+:8] = data[8*b+:8];
      geom[link][word] = value & mask;
    endfunction

    // RATIO_PHI (which 0) or RATIO_Z (which 1), written with the geometry
    function void ratio_write(input int which, input bit [31:0] data, input bit [3:0] strb);
      bit [31:0] value;
      value = (which == 0) ? 32'(ratio_phi) : 32'(ratio_z);
      for (int b = 0; b < 4; b++) if (strb[b]) value[8*b+:8] = data[8*b+:8];
      if (which == 0) ratio_phi = int'(value[15:0]);
      else ratio_z = int'(value[15:0]);
    endfunction

    function void add_count(input int k, input longint n);
      count[k] += n;
    endfunction

    function void fail(input int counter);
      add_count(counter, 1);
      failed_since = 1'b1;
      fmt_events++;
    endfunction

    function void start_slice(input bit [255:0] data, input longint cycle);
      rx_epoch     = int'(data[23:16]);
      rx_count     = int'(data[15:0]);
      rx_bucket    = data[61:32];
      rx_skipped   = data[95:64];
      rx_seq       = data[125:96];
      rx_beats_due = (rx_count + 7) / 8;
      rx_words.delete();
      rx_hdr_cycle = cycle;
      rx_enable_ok = !enable_break;
      enable_break = 1'b0;
      rx_state     = RX_INSIDE;
    endfunction

    // Header checks from between slices; returns the counter that fails or -1
    function int header_check(input bit [255:0] data, input bit [31:0] keep, input bit last_flag);
      if (data[31:24] != 8'hA5) return C_FMT_MARKER;
      if (keep != '1) return C_FMT_KEEP;
      if (last_flag) return C_FMT_LAST;
      return -1;
    endfunction

    function void take_header(input bit [255:0] data, input bit [31:0] keep, input bit last_flag,
                              input longint cycle);
      int fail_at;
      fail_at = header_check(data, keep, last_flag);
      if (fail_at < 0) start_slice(data, cycle);
      else begin
        fail(fail_at);
        rx_state = last_flag ? RX_BETWEEN : RX_SKIP;
      end
    endfunction

    // One beat accepted at the input
    function void beat(input bit [255:0] data, input bit [31:0] keep, input bit last_flag,
                       input bit [1:0] user, input longint cycle);
      int        fail_at;
      int        words;
      bit [31:0] keep_exp;
      case (rx_state)
        RX_SKIP: begin
          if (user == BEAT_HEADER) take_header(data, keep, last_flag, cycle);
          else if (last_flag) rx_state = RX_BETWEEN;
        end
        RX_BETWEEN: begin
          if (user == BEAT_HEADER) take_header(data, keep, last_flag, cycle);
          else begin
            fail(C_FMT_ORDER);
            rx_state = last_flag ? RX_BETWEEN : RX_SKIP;
          end
        end
        default: begin
          fail_at = -1;
          if (user == BEAT_HEADER) begin
            fail(C_FMT_ORDER);
            take_header(data, keep, last_flag, cycle);
            return;
          end
          if (user == 2'd3) fail_at = C_FMT_ORDER;
          else if (user == BEAT_TRAILER && rx_beats_due > 0) fail_at = C_FMT_COUNT;
          else if (user == BEAT_DATA && rx_beats_due == 0) fail_at = C_FMT_COUNT;
          else if (user == BEAT_TRAILER && data[31:24] != 8'h5A) fail_at = C_FMT_MARKER;
          else begin
            if (user == BEAT_DATA) begin
              words    = (rx_beats_due == 1) ? rx_count - 8 * ((rx_count + 7) / 8 - 1) : 8;
              keep_exp = '0;
              for (int i = 0; i < words; i++) keep_exp[4*i+:4] = 4'hF;
            end else begin
              keep_exp = '1;
            end
            if (keep != keep_exp) fail_at = C_FMT_KEEP;
            else if (user == BEAT_DATA && last_flag) fail_at = C_FMT_LAST;
            else if (user == BEAT_TRAILER && !last_flag) fail_at = C_FMT_LAST;
            else if (user == BEAT_TRAILER && (int'(data[23:16]) != rx_epoch || data[253:224] != rx_bucket))
              fail_at = C_FMT_MATCH;
          end
          if (fail_at >= 0) begin
            fail(fail_at);
            rx_state = last_flag ? RX_BETWEEN : RX_SKIP;
            return;
          end
          if (user == BEAT_DATA) begin
            for (int i = 0; i < words; i++) rx_words.push_back(data[32*i+:32]);
            rx_beats_due--;
          end else begin
            accept(data[0], cycle);
            rx_state = RX_BETWEEN;
          end
        end
      endcase
    endfunction

    // Trailer passed: the slice becomes a step
    function void accept(input bit lost, input longint cycle);
      tf_step  s;
      tf_hit_t hit;
      s = new();
      s.index     = steps;
      s.epoch     = rx_epoch;
      s.bucket    = rx_bucket;
      s.skipped   = rx_skipped;
      s.seq       = rx_seq;
      s.lost      = lost;
      s.hdr_cycle = rx_hdr_cycle;
      s.trl_cycle = cycle;
      s.geom      = geom;
      s.ratio_phi = ratio_phi;
      s.ratio_z   = ratio_z;
      s.adjacent  = have_last && !failed_since && rx_enable_ok && last.epoch == rx_epoch &&
                    30'(last.bucket + 1) == rx_bucket && rx_skipped == 0;
      s.hits      = rx_words.size();
      s.unused    = 0;
      s.drops     = '{0, 0, 0};
      foreach (rx_words[i]) begin
        hit = tf_calc::hit_place(geom, links, rx_words[i]);
        if (hit.layer == 0) s.unused++;
        else if (s.slot[hit.layer-1].size() >= h) s.drops[hit.layer-1]++;
        else s.slot[hit.layer-1].push_back(hit);
      end
      if (s.adjacent) begin
        for (int l = 0; l < LAYERS; l++) begin
          for (int k = 0; k < last.slot[l].size(); k++) begin
            hit = last.slot[l][k];
            hit.prev = 1'b1;
            s.prev_slot[l].push_back(hit);
          end
        end
      end
      add_count(C_SLICES, 1);
      add_count(C_HITS, s.hits);
      add_count(C_UNUSED, s.unused);
      add_count(C_DROP_IN, s.drops[0]);
      add_count(C_DROP_MID, s.drops[1]);
      add_count(C_DROP_OUT, s.drops[2]);
      add_count(C_TAKEN, s.slot[0].size() + s.slot[1].size() + s.slot[2].size());
      pending.push_back(s);
      last         = s;
      have_last    = 1'b1;
      failed_since = 1'b0;
      steps++;
    endfunction

    // Counts of a packet that was matched to its step
    function void add_step_counts(input tf_packet pk);
      add_count(C_SEEDS, pk.seeds);
      add_count(C_CANDS, pk.cands);
      add_count(C_CAP, pk.cap);
      add_count(C_REJ_KAPPA, pk.rej[0]);
      add_count(C_REJ_DZ, pk.rej[1]);
      add_count(C_REJ_CHARGE, pk.rej[2]);
      add_count(C_TRACKS, pk.ntracks);
      add_count(C_CUT, pk.cut);
    endfunction

    function longint counter_value(input int k);
      return (count[k] > 64'hFFFF_FFFF) ? 64'hFFFF_FFFF : count[k];
    endfunction
  endclass


endpackage
