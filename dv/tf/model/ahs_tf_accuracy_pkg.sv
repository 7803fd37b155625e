// ============================================================================
// ahs_tf_accuracy_pkg.sv : double-precision bounds on fitted tracks
// ============================================================================
/*verilator coverage_off*/
package ahs_tf_accuracy_pkg;

  // Position of a hit word in 1/128 mm, from the raw geometry words

  function automatic real rabs(input real v);
    return (v < 0.0) ? -v : v;
  endfunction

  // Checks one track beat; returns 0 and a reason when a bound is broken.
  // Tracks outside the stated range (short chords, saturated kappa) pass.

  // Kept in a class so that the simulator does not inline them at every call
  class tf_accuracy;
    static function void position(input bit [31:0] geom[16][8], input bit [31:0] word,
                                     output longint x, output longint y, output longint z);
      int     link;
      longint col;
      longint row;
      link = int'(word[31:28]);
      col  = longint'(word[27:20]);
      row  = longint'(word[19:12]);
      x = longint'($signed(16'(longint'($signed(geom[link][1][15:0])) +
                              ((col * longint'($signed(geom[link][4][15:0]))) >>> 8))));
      y = longint'($signed(16'(longint'($signed(geom[link][2][15:0])) +
                              ((col * longint'($signed(geom[link][5][15:0]))) >>> 8))));
      z = longint'($signed(16'(longint'($signed(geom[link][3][15:0])) +
                              ((row * longint'($signed(geom[link][6][15:0]))) >>> 8))));
    endfunction

    static function bit check_track(input bit [31:0] geom[16][8], input bit [255:0] beat,
                                       output string reason, output bit applied);
      longint xa, ya, za, xb, yb, zb, xc, yc, zc;
      real    ux, uy, vx, vy, wx, wy, dzba, dzca, lu, lv, lw;
      real    kd, td, zd, kappa, tanl, dz;
      bit     ok;
      tf_accuracy::position(geom, {beat[31:5], 5'd0}, xa, ya, za);
      tf_accuracy::position(geom, {beat[63:37], 5'd0}, xb, yb, zb);
      tf_accuracy::position(geom, {beat[95:69], 5'd0}, xc, yc, zc);
      ux    = real'(xb - xa);
      uy    = real'(yb - ya);
      vx    = real'(xc - xb);
      vy    = real'(yc - yb);
      wx    = real'(xc - xa);
      wy    = real'(yc - ya);
      dzba  = real'(zb - za);
      dzca  = real'(zc - za);
      lu    = $sqrt(ux * ux + uy * uy);
      lv    = $sqrt(vx * vx + vy * vy);
      lw    = $sqrt(wx * wx + wy * wy);
      kappa = real'($signed(beat[159:128]));
      tanl  = real'($signed(beat[191:160]));
      dz    = real'($signed(beat[223:192]));
      reason  = "";
      applied = 1'b0;
      if (lu < 128.0 || lv < 128.0 || lw < 128.0) return 1'b1;
      if (rabs(kappa) >= 2147483647.0) return 1'b1;
      applied = 1'b1;
      kd = 8589934592.0 * (ux * vy - uy * vx) / (lu * lv * lw);
      td = 65536.0 * dzca / (lu + lv);
      zd = 256.0 * (dzba - dzca * lu / (lu + lv));
      ok = 1'b1;
      if (rabs(kappa - kd) > rabs(kd) / 1024.0 + 2097152.0 / lw + 2.0) begin
        ok = 1'b0;
        reason = {reason, $sformatf(" kappa %0.0f against %0.3f", kappa, kd)};
      end
      if (rabs(tanl - td) > rabs(td) / 512.0 + 4.0) begin
        ok = 1'b0;
        reason = {reason, $sformatf(" tanl %0.0f against %0.3f", tanl, td)};
      end
      if (rabs(dz - zd) > rabs(dzca) / 2.0 + 8.0) begin
        ok = 1'b0;
        reason = {reason, $sformatf(" dz %0.0f against %0.3f", dz, zd)};
      end
      return ok;
    endfunction
  endclass

endpackage
