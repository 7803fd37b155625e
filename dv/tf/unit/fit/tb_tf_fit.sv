// ============================================================================
// tb_tf_fit.sv : helix fit unit testbench
// ============================================================================
module tb_tf_fit;

    import ahs_tf_model_pkg::*;
    import ahs_tf_tb_pkg::*;

    `include "ahs_tf_defs.vh"

    // ------------------------------------------------------------------------
    // Build
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam longint SORT_HALF_PS  = 1111;
    localparam int     MAX_LATENCY   = 200;
    localparam int     QUEUE_AHEAD   = 8;
    localparam int     REPORT_LIMIT  = 20;
    localparam int     GEN_KINDS     = 10;
    // verilog_format: on

    typedef struct {
        bit [1:0]   kind;
        bit [95:0]  word;
        bit [2:0]   prev;
        bit [47:0]  x;
        bit [47:0]  y;
        bit [47:0]  z;
        bit [181:0] step;
        int         gap;
    } item_t;

    // outcome of one item as the specification predicts it
    typedef struct {
        item_t      item;
        longint     cycle;
        bit         reject;
        int         cause;
        bit [31:0]  kappa;
        bit [31:0]  tanl;
        bit [31:0]  dz;
        bit [181:0] step;
    } expect_t;

    // ------------------------------------------------------------------------
    // DUT
    // ------------------------------------------------------------------------
    logic         clk = 1'b0;
    logic         rst_n = 1'b0;
    logic         fi_valid;
    logic [  1:0] fi_kind;
    logic [ 95:0] fi_word;
    logic [  2:0] fi_prev;
    logic [ 47:0] fi_x;
    logic [ 47:0] fi_y;
    logic [ 47:0] fi_z;
    logic [181:0] fi_step;
    wire          fo_valid;
    wire  [  1:0] fo_kind;
    wire  [ 95:0] fo_word;
    wire  [  2:0] fo_prev;
    wire  [ 31:0] fo_kappa;
    wire  [ 31:0] fo_tanl;
    wire  [ 31:0] fo_dz;
    wire  [181:0] fo_step;
    wire          fit_credit;
    wire  [  2:0] ev_reject;
    wire          ev_track;
    wire          fit_idle;

    ahs_tf_fit u_dut (
        .clk       (clk),
        .rst_n     (rst_n),
        .fi_valid  (fi_valid),
        .fi_kind   (fi_kind),
        .fi_word   (fi_word),
        .fi_prev   (fi_prev),
        .fi_x      (fi_x),
        .fi_y      (fi_y),
        .fi_z      (fi_z),
        .fi_step   (fi_step),
        .fo_valid  (fo_valid),
        .fo_kind   (fo_kind),
        .fo_word   (fo_word),
        .fo_prev   (fo_prev),
        .fo_kappa  (fo_kappa),
        .fo_tanl   (fo_tanl),
        .fo_dz     (fo_dz),
        .fo_step   (fo_step),
        .fit_credit(fit_credit),
        .ev_reject (ev_reject),
        .ev_track  (ev_track),
        .fit_idle  (fit_idle)
    );

    always #(SORT_HALF_PS) clk = ~clk;

    // ------------------------------------------------------------------------
    // Checks and tallies
    // ------------------------------------------------------------------------
    longint  random_cands;     // +CANDS, candidates of the random steps
    longint  sat_per_cause;    // +SAT_REJECTS, rejections per cause in one step
    longint  random_sent;
    longint  checks_passed;
    longint  checks_failed;
    longint  cycle;
    longint  watchdog_cycles;
    longint  last_progress;
    int      latency;          // clocks from fi to fo, measured once
    longint  cands_sent;
    longint  cands_checked;
    longint  tracks_seen;
    longint  rejects_seen[3];
    longint  first_fail_more;  // rejected with a later cut also failing
    longint  credits_seen;
    longint  outputs_seen;
    longint  hist_e[3][17];
    longint  hist_p[24];
    longint  kappa_sat[2];
    longint  tanl_sat[2];
    longint  zero_squares;
    longint  zero_kappa;
    longint  gen_count[GEN_KINDS];
    longint  charge_steps[4];
    longint  gap_cycles;
    longint  idle_checked;
    longint  sat_rejects[3];
    int      reported;

    function automatic void check(input bit ok, input string what);
        if (ok) begin
            checks_passed++;
        end else begin
            checks_failed++;
            if (reported < REPORT_LIMIT) $display("[%0t] CHECK FAILED: %s", $time, what);
            reported++;
        end
    endfunction

    // ------------------------------------------------------------------------
    // Reference: integer fit and cuts
    // ------------------------------------------------------------------------
    bit [31:0] geom[16][8];

    // cuts of the current step, as the fit latched them from the header
    longint    cut_kappa;
    longint    cut_dz;
    int        cut_charge;
    longint    step_rejects[3];

    function automatic tf_hit_t hit_of(input bit [95:0] word, input bit [47:0] x,
                                       input bit [47:0] y, input bit [47:0] z, input int k);
        tf_hit_t h;
        h.word  = word[32*k+:32];
        h.layer = k + 1;
        h.x     = int'($signed(x[16*k+:16]));
        h.y     = int'($signed(y[16*k+:16]));
        h.z     = int'($signed(z[16*k+:16]));
        h.phi   = 0;
        h.tick  = 0;
        h.prev  = 1'b0;
        return h;
    endfunction

    // normalization shifts of one candidate, for the tallies
    function automatic void tally_shifts(input tf_hit_t a, input tf_hit_t b, input tf_hit_t c);
        longint d[3][2];
        longint n;
        longint y;
        longint len[3];
        longint sum;
        int     e;
        d[0][0] = longint'(b.x) - a.x;
        d[0][1] = longint'(b.y) - a.y;
        d[1][0] = longint'(c.x) - b.x;
        d[1][1] = longint'(c.y) - b.y;
        d[2][0] = longint'(c.x) - a.x;
        d[2][1] = longint'(c.y) - a.y;
        for (int k = 0; k < 3; k++) begin
            n = d[k][0] * d[k][0] + d[k][1] * d[k][1];
            if (n == 0) zero_squares++;
            tf_calc::rsqrt(n, y, e, len[k]);
            hist_e[k][e]++;
        end
        sum = len[0] + len[1];
        if (sum == 0) sum = 1;
        hist_p[leading_zeros(sum, 23)]++;
    endfunction

    function automatic bit charge_fails(input longint kappa, input int charge);
        return (charge == 1 && kappa < 0) || (charge == 2 && kappa > 0);
    endfunction

    // Expected outcome of an item, in the order the fit takes the items
    function automatic expect_t predict(input item_t it);
        expect_t ex;
        tf_hit_t a;
        tf_hit_t b;
        tf_hit_t c;
        tf_fit_t f;
        bit      fail_k;
        bit      fail_dz;
        bit      fail_q;
        ex.item   = it;
        ex.reject = 1'b0;
        ex.cause  = -1;
        ex.kappa  = '0;
        ex.tanl   = '0;
        ex.dz     = '0;
        ex.step   = it.step;
        case (it.kind)
            AHS_TF_KIND_HEADER: begin
                cut_kappa  = longint'(it.step[AHS_TF_SH_KAPPA_LSB+:32]);
                cut_dz     = longint'(it.step[AHS_TF_SH_DZ_LSB+:32]);
                cut_charge = int'(it.step[AHS_TF_SH_CHARGE_LSB+:2]);
                step_rejects = '{0, 0, 0};
                charge_steps[cut_charge]++;
            end
            AHS_TF_KIND_TRAILER: begin
                ex.step[AHS_TF_ST_REJ_K_LSB+:16]  = 16'(sat16(step_rejects[0]));
                ex.step[AHS_TF_ST_REJ_DZ_LSB+:16] = 16'(sat16(step_rejects[1]));
                ex.step[AHS_TF_ST_REJ_Q_LSB+:16]  = 16'(sat16(step_rejects[2]));
            end
            default: begin
                a = hit_of(it.word, it.x, it.y, it.z, 0);
                b = hit_of(it.word, it.x, it.y, it.z, 1);
                c = hit_of(it.word, it.x, it.y, it.z, 2);
                f = tf_calc::fit(a, b, c);
                tally_shifts(a, b, c);
                if (f.kappa >= 64'sd2147483647) kappa_sat[0]++;
                if (f.kappa <= -64'sd2147483647) kappa_sat[1]++;
                if (f.tanl >= 64'sd2147483647) tanl_sat[0]++;
                if (f.tanl <= -64'sd2147483648) tanl_sat[1]++;
                if (f.kappa == 0) zero_kappa++;
                ex.kappa = f.kappa[31:0];
                ex.tanl  = f.tanl[31:0];
                ex.dz    = f.dz[31:0];
                fail_k   = abs64(f.kappa) > cut_kappa;
                fail_dz  = abs64(f.dz) > cut_dz;
                fail_q   = charge_fails(f.kappa, cut_charge);
                if (fail_k || fail_dz || fail_q) begin
                    ex.reject = 1'b1;
                    ex.cause  = fail_k ? AHS_TF_REJ_KAPPA : fail_dz ? AHS_TF_REJ_DZ : AHS_TF_REJ_CHARGE;
                    if ((fail_k && (fail_dz || fail_q)) || (!fail_k && fail_dz && fail_q))
                        first_fail_more++;
                    step_rejects[ex.cause]++;
                end
            end
        endcase
        return ex;
    endfunction

    // ------------------------------------------------------------------------
    // Driver and monitor
    // ------------------------------------------------------------------------
    item_t   send_q[$];
    longint  step_cands;
    expect_t expect_q[$];
    int      gap_left;
    bit      driving;

    function automatic bit [181:0] random_step();
        bit [191:0] v;
        for (int k = 0; k < 6; k++) v[32*k+:32] = rnd32();
        return v[181:0];
    endfunction

    function automatic bit [95:0] random_96();
        return {rnd32(), rnd32(), rnd32()};
    endfunction

    // idle inputs carry noise, which the fit must ignore
    task automatic drive_idle();
        fi_valid <= 1'b0;
        fi_kind  <= 2'(rnd32());
        fi_word  <= random_96();
        fi_prev  <= 3'(rnd32());
        fi_x     <= 48'(random_96());
        fi_y     <= 48'(random_96());
        fi_z     <= 48'(random_96());
        fi_step  <= random_step();
    endtask

    task automatic check_output();
        expect_t ex;
        longint  seen_at;
        bit      any;
        string   what;
        any = fo_valid || fit_credit || ev_track || (ev_reject != 3'b000);
        seen_at = cycle;

        // idle flag: low while an item is strictly inside the pipeline, high
        // when none has entered; the clocks of entry and exit are left free
        begin
            bit must_busy;
            bit must_idle;
            must_busy = 1'b0;
            must_idle = 1'b1;
            foreach (expect_q[k]) begin
                if (expect_q[k].cycle <= seen_at) must_idle = 1'b0;
                if (latency > 0 && expect_q[k].cycle < seen_at && expect_q[k].cycle + latency > seen_at)
                    must_busy = 1'b1;
            end
            if (must_busy || must_idle) begin
                check(fit_idle == must_idle, $sformatf("fit_idle %0b at clock %0d, expected %0b", fit_idle,
                                                       seen_at, must_idle));
                idle_checked++;
            end
        end

        if (!any) begin
            if (expect_q.size() > 0 && latency > 0 && expect_q[0].cycle + latency < seen_at) begin
                check(1'b0, $sformatf("item of clock %0d (kind %0d) did not leave after %0d clocks",
                                      expect_q[0].cycle, expect_q[0].item.kind, latency));
                void'(expect_q.pop_front());
            end
            return;
        end

        if (expect_q.size() == 0) begin
            check(1'b0, $sformatf("output at clock %0d with no item in flight (fo_valid %0b credit %0b)", seen_at,
                                  fo_valid, fit_credit));
            return;
        end
        ex = expect_q.pop_front();
        last_progress = cycle;

        // latency, measured on the first item and fixed from then on
        if (latency == 0) begin
            latency = int'(seen_at - ex.cycle);
            $display("fit latency %0d clocks", latency);
        end
        check(seen_at - ex.cycle == latency, $sformatf("item of clock %0d left at clock %0d, latency %0d",
                                                       ex.cycle, seen_at, latency));

        // events against outputs
        check(ev_track == (fo_valid && fo_kind == AHS_TF_KIND_TRACK),
              $sformatf("ev_track %0b with fo_valid %0b kind %0d", ev_track, fo_valid, fo_kind));
        check(fit_credit == (ev_reject != 3'b000), $sformatf("fit_credit %0b with ev_reject %b", fit_credit,
                                                             ev_reject));
        check(!(fo_valid && fit_credit), "fo_valid and fit_credit together");
        if (fit_credit) credits_seen++;
        if (fo_valid) outputs_seen++;

        if (ex.item.kind != AHS_TF_KIND_TRACK) begin
            what = (ex.item.kind == AHS_TF_KIND_HEADER) ? "header" : "trailer";
            check(fo_valid && !fit_credit && fo_kind == ex.item.kind,
                  $sformatf("%s of clock %0d: fo_valid %0b kind %0d credit %0b", what, ex.cycle, fo_valid, fo_kind,
                            fit_credit));
            check(fo_step == ex.step, $sformatf("%s of clock %0d: step record %h, expected %h", what, ex.cycle,
                                                fo_step, ex.step));
            return;
        end

        cands_checked++;
        if (ex.reject) begin
            rejects_seen[ex.cause]++;
            check(!fo_valid && fit_credit && ev_reject == 3'(1 << ex.cause),
                  $sformatf("candidate of clock %0d (%s): rejected by cause %0d expected, fo_valid %0b credit %0b ev_reject %b", ex.cycle,
                            cand_text(ex.item), ex.cause, fo_valid, fit_credit, ev_reject));
            return;
        end
        tracks_seen++;
        check(fo_valid && fo_kind == AHS_TF_KIND_TRACK && !fit_credit,
              $sformatf("candidate of clock %0d (%s): track expected, fo_valid %0b kind %0d credit %0b ev_reject %b",
                        ex.cycle, cand_text(ex.item), fo_valid, fo_kind, fit_credit, ev_reject));
        check(fo_word == ex.item.word && fo_prev == ex.item.prev,
              $sformatf("candidate of clock %0d: hit words or prev flags changed", ex.cycle));
        check({fo_kappa, fo_tanl, fo_dz} == {ex.kappa, ex.tanl, ex.dz},
              $sformatf("candidate of clock %0d (%s): kappa %0d tanl %0d dz %0d, expected %0d %0d %0d", ex.cycle,
                        cand_text(ex.item), $signed(fo_kappa), $signed(fo_tanl), $signed(fo_dz), $signed(ex.kappa),
                        $signed(ex.tanl), $signed(ex.dz)));
    endtask

    function automatic string cand_text(input item_t it);
        int v[3][3];
        for (int k = 0; k < 3; k++) begin
            v[k][0] = int'($signed(it.x[16*k+:16]));
            v[k][1] = int'($signed(it.y[16*k+:16]));
            v[k][2] = int'($signed(it.z[16*k+:16]));
        end
        return $sformatf("a (%0d, %0d, %0d) b (%0d, %0d, %0d) c (%0d, %0d, %0d) cuts %0d %0d %0d", v[0][0], v[0][1],
                         v[0][2], v[1][0], v[1][1], v[1][2], v[2][0], v[2][1], v[2][2], cut_kappa, cut_dz, cut_charge);
    endfunction

    always @(posedge clk) begin
        item_t   it;
        expect_t ex;
        cycle <= cycle + 1;
        if (rst_n) check_output();

        // next item, or an idle clock
        if (!driving || !rst_n) begin
            drive_idle();
        end else if (gap_left > 0) begin
            gap_left--;
            gap_cycles++;
            drive_idle();
        end else if (send_q.size() > 0) begin
            it = send_q.pop_front();
            if (it.gap > 0) begin
                gap_left = it.gap - 1;
                gap_cycles++;
                it.gap   = 0;
                send_q.push_front(it);
                drive_idle();
            end else begin
                fi_valid <= 1'b1;
                fi_kind  <= it.kind;
                fi_word  <= it.word;
                fi_prev  <= it.prev;
                fi_x     <= it.x;
                fi_y     <= it.y;
                fi_z     <= it.z;
                fi_step  <= it.step;
                ex       = predict(it);
                ex.cycle = cycle + 1;
                expect_q.push_back(ex);
                if (it.kind == AHS_TF_KIND_TRACK) cands_sent++;
            end
        end else begin
            drive_idle();
        end

        if (watchdog_cycles > 0 && cycle > watchdog_cycles) begin
            $display("[%0t] watchdog: no finish in %0d clocks", $time, watchdog_cycles);
            $display("%0d passed, %0d failed", checks_passed, checks_failed + 1);
            $fatal(1, "watchdog expired");
        end
        if (cycle - last_progress > 4 * MAX_LATENCY && expect_q.size() > 0) begin
            $display("[%0t] watchdog: no output for %0d clocks with %0d items in flight", $time, 4 * MAX_LATENCY,
                     expect_q.size());
            $display("%0d passed, %0d failed", checks_passed, checks_failed + 1);
            $fatal(1, "watchdog expired");
        end
    end

    // ------------------------------------------------------------------------
    // Stimulus
    // ------------------------------------------------------------------------
    task automatic push(input item_t it);
        if (it.kind == AHS_TF_KIND_TRACK) step_cands++;
        while (send_q.size() >= QUEUE_AHEAD) @(posedge clk);
        if (expect_q.size() == 0 && send_q.size() == 0) last_progress = cycle;
        send_q.push_back(it);
    endtask

    task automatic header(input longint kappa_max, input longint dz_max, input int charge, input int gap = 0);
        item_t it;
        it.kind = AHS_TF_KIND_HEADER;
        it.word = random_96();
        it.prev = 3'(rnd32());
        it.x    = 48'(random_96());
        it.y    = 48'(random_96());
        it.z    = 48'(random_96());
        it.step = random_step();
        it.step[AHS_TF_SH_KAPPA_LSB+:32]  = 32'(kappa_max);
        it.step[AHS_TF_SH_DZ_LSB+:32]     = 32'(dz_max);
        it.step[AHS_TF_SH_CHARGE_LSB+:2]  = 2'(charge);
        it.gap  = gap;
        step_cands = 0;
        push(it);
    endtask

    task automatic trailer(input int gap = 0);
        item_t it;
        it.kind = AHS_TF_KIND_TRAILER;
        it.word = random_96();
        it.prev = 3'(rnd32());
        it.x    = 48'(random_96());
        it.y    = 48'(random_96());
        it.z    = 48'(random_96());
        it.step = random_step();
        it.step[AHS_TF_ST_REJ_K_LSB+:48] = '0;
        it.step[AHS_TF_ST_CANDS_LSB+:16] = 16'(sat16(step_cands));
        it.gap  = gap;
        push(it);
    endtask

    // one candidate from three points {x, y, z} given as inner, middle, outer
    function automatic item_t cand_item(input int p[3][3], input bit [95:0] word);
        item_t it;
        it.kind = AHS_TF_KIND_TRACK;
        it.word = word;
        it.prev = 3'(rnd32());
        for (int k = 0; k < 3; k++) begin
            it.x[16*k+:16] = 16'(p[k][0]);
            it.y[16*k+:16] = 16'(p[k][1]);
            it.z[16*k+:16] = 16'(p[k][2]);
        end
        it.step = random_step();
        it.gap  = 0;
        return it;
    endfunction

    task automatic cand(input int p[3][3], input int gap = 0);
        item_t it;
        it     = cand_item(p, random_96());
        it.gap = gap;
        push(it);
    endtask

    function automatic int rs16();
        return int'($signed(16'(rnd32())));
    endfunction

    function automatic int clip16(input longint v);
        if (v > 32767) return 32767;
        if (v < -32768) return -32768;
        return int'(v);
    endfunction

    // pixel of a random link of each layer in the test geometry
    function automatic tf_hit_t test_pixel(input int layer);
        int link;
        link = 4 * (layer - 1) + rnd_range(0, 3);
        return tf_calc::hit_place(geom, 12, {4'(link), 8'(rnd32()), 8'(rnd32()), 5'(rnd32()), 2'(rnd32()), 5'd0});
    endfunction

    // a vector of random direction with a length in [2^(16-e), 2^(17-e))
    function automatic void vector_of(input int e, output int dx, output int dy);
        real len;
        real angle;
        len   = rnd_uniform(2.0 ** (16 - e), 2.0 ** (17 - e));
        angle = rnd_uniform(0.0, 6.283185307);
        dx    = int'(len * $cos(angle));
        dy    = int'(len * $sin(angle));
        if (dx > 65535) dx = 65535;
        if (dx < -65535) dx = -65535;
        if (dy > 65535) dy = 65535;
        if (dy < -65535) dy = -65535;
    endfunction

    // a start point that keeps p + d inside 16 bits where that is possible
    function automatic int start_for(input int d);
        int lo;
        int hi;
        lo = (d < 0) ? -32768 - d : -32768;
        hi = (d > 0) ? 32767 - d : 32767;
        if (hi < lo) return (d > 0) ? -32768 : 32767;
        return rnd_range(lo, hi);
    endfunction

    // Candidate of a given generator kind
    function automatic void gen_points(input int kind, output int p[3][3], output bit [95:0] word);
        tf_hit_t   h[3];
        tf_track_t t;
        int        dx;
        int        dy;
        int        ex;
        int        ey;
        int        t1;
        int        t2;
        int        ends[6];
        word = random_96();
        gen_count[kind]++;
        ends = '{-32768, -32767, -32766, 32765, 32766, 32767};
        case (kind)
            // whole signed 16-bit range
            0: for (int k = 0; k < 3; k++) for (int d = 0; d < 3; d++) p[k][d] = rs16();

            // random pixels of the test geometry
            1: begin
                for (int k = 0; k < 3; k++) begin
                    h[k]    = test_pixel(k + 1);
                    p[k][0] = h[k].x;
                    p[k][1] = h[k].y;
                    p[k][2] = h[k].z;
                    word[32*k+:32] = h[k].word;
                end
            end

            // generated tracks of the test geometry
            2: begin
                do t = tf_gen::new_track(); while (!t.accepted);
                for (int k = 0; k < 3; k++) begin
                    word[32*k+:32] = hit_word(t.link[k], t.col[k], t.row[k], 1);
                    h[k]    = tf_calc::hit_place(geom, 12, word[32*k+:32]);
                    p[k][0] = h[k].x;
                    p[k][1] = h[k].y;
                    p[k][2] = h[k].z;
                end
            end

            // equal points
            3: begin
                for (int d = 0; d < 3; d++) p[0][d] = rs16();
                for (int k = 1; k < 3; k++) for (int d = 0; d < 3; d++) p[k][d] = rs16();
                case (rnd_range(0, 3))
                    0: for (int d = 0; d < 2; d++) p[1][d] = p[0][d];
                    1: for (int d = 0; d < 2; d++) p[2][d] = p[1][d];
                    2: for (int d = 0; d < 2; d++) p[2][d] = p[0][d];
                    default: for (int d = 0; d < 2; d++) begin
                        p[1][d] = p[0][d];
                        p[2][d] = p[0][d];
                    end
                endcase
                if (rnd_range(0, 1) == 0) begin
                    p[1][2] = p[0][2];
                    p[2][2] = p[0][2];
                end
            end

            // collinear points, in and out of order
            4: begin
                dx = rnd_range(-300, 300);
                dy = rnd_range(-300, 300);
                if (rnd_range(0, 3) == 0) dy = 0;
                if (rnd_range(0, 3) == 0) dx = 0;
                t1 = rnd_range(-40, 40);
                t2 = rnd_range(-40, 40);
                p[0][0] = rnd_range(-16000, 16000);
                p[0][1] = rnd_range(-16000, 16000);
                p[1][0] = clip16(p[0][0] + t1 * dx);
                p[1][1] = clip16(p[0][1] + t1 * dy);
                p[2][0] = clip16(p[0][0] + t2 * dx);
                p[2][1] = clip16(p[0][1] + t2 * dy);
                for (int k = 0; k < 3; k++) p[k][2] = rs16();
            end

            // tiny vectors, with small or large z steps
            5: begin
                p[0][0] = rs16();
                p[0][1] = rs16();
                p[0][2] = rs16();
                for (int k = 1; k < 3; k++) begin
                    p[k][0] = clip16(p[k-1][0] + rnd_range(-3, 3));
                    p[k][1] = clip16(p[k-1][1] + rnd_range(-3, 3));
                    p[k][2] = (rnd_range(0, 1) == 0) ? clip16(p[k-1][2] + rnd_range(-8, 8)) : rs16();
                end
            end

            // huge vectors: coordinates at the ends of the range
            6: begin
                for (int k = 0; k < 3; k++)
                for (int d = 0; d < 3; d++) p[k][d] = (rnd_range(0, 3) == 0) ? rs16() : ends[rnd_range(0, 5)];
            end

            // chosen normalization shifts of u and v
            7: begin
                vector_of(rnd_range(0, 16), dx, dy);
                vector_of(rnd_range(0, 16), ex, ey);
                p[0][0] = start_for(dx);
                p[0][1] = start_for(dy);
                p[1][0] = clip16(p[0][0] + dx);
                p[1][1] = clip16(p[0][1] + dy);
                p[2][0] = clip16(p[1][0] + ex);
                p[2][1] = clip16(p[1][1] + ey);
                for (int k = 0; k < 3; k++) p[k][2] = rs16();
            end

            // chosen shift of w: outer near the inner, middle anywhere
            8: begin
                vector_of(rnd_range(0, 16), dx, dy);
                p[0][0] = start_for(dx);
                p[0][1] = start_for(dy);
                p[2][0] = clip16(p[0][0] + dx);
                p[2][1] = clip16(p[0][1] + dy);
                vector_of(rnd_range(0, 16), ex, ey);
                p[1][0] = clip16(p[0][0] + ex);
                p[1][1] = clip16(p[0][1] + ey);
                for (int k = 0; k < 3; k++) p[k][2] = rs16();
            end

            // small triangles with long z steps: saturated kappa and tanl
            default: begin
                p[0][0] = rnd_range(-32000, 32000);
                p[0][1] = rnd_range(-32000, 32000);
                p[1][0] = p[0][0] + rnd_range(-40, 40);
                p[1][1] = p[0][1] + rnd_range(-40, 40);
                p[2][0] = p[0][0] + rnd_range(-40, 40);
                p[2][1] = p[0][1] + rnd_range(-40, 40);
                p[0][2] = rs16();
                p[1][2] = rs16();
                p[2][2] = ends[rnd_range(0, 5)];
            end
        endcase
    endfunction

    task automatic random_cand(input int kind, input int gap = 0);
        int        p[3][3];
        bit [95:0] word;
        item_t     it;
        gen_points(kind, p, word);
        it     = cand_item(p, word);
        it.gap = gap;
        push(it);
    endtask

    function automatic longint random_cut_kappa();
        case (rnd_range(0, 9))
            0:       return 0;
            1:       return rnd_range(0, 65535);
            2:       return longint'(rnd32()) & 64'hFF_FFFF;
            3:       return 64'h000D_0000;
            4:       return 64'h7FFF_FFFF;
            5:       return 64'h8000_0000;
            6:       return 64'hFFFF_FFFF;
            7:       return 64'h7FFF_FFFE;
            default: return longint'(rnd32());
        endcase
    endfunction

    function automatic longint random_cut_dz();
        case (rnd_range(0, 7))
            0:       return 0;
            1:       return rnd_range(0, 4095);
            2:       return 64'h8000;
            3:       return longint'(rnd32()) & 64'hFF_FFFF;
            4:       return 64'hFFFF_FFFF;
            5:       return 64'h8000_0000;
            default: return longint'(rnd32());
        endcase
    endfunction

    function automatic int random_gap(input int mode);
        case (mode)
            0:       return 0;
            1:       return (rnd_range(0, 9) == 0) ? rnd_range(1, 3) : 0;
            2:       return rnd_range(0, 2);
            default: return (rnd_range(0, 49) == 0) ? rnd_range(1, 60) : 0;
        endcase
    endfunction

    task automatic wait_drained();
        while (send_q.size() > 0 || expect_q.size() > 0) @(posedge clk);
        repeat (4) @(posedge clk);
    endtask

    // ------------------------------------------------------------------------
    // Directed cases
    // ------------------------------------------------------------------------
    // a single candidate under cuts placed at its own values
    task automatic cut_edges(input int p[3][3]);
        tf_hit_t a;
        tf_hit_t b;
        tf_hit_t c;
        tf_fit_t f;
        longint  ak;
        longint  ad;
        int      good;
        int      bad;
        a.x = p[0][0];
        a.y = p[0][1];
        a.z = p[0][2];
        b.x = p[1][0];
        b.y = p[1][1];
        b.z = p[1][2];
        c.x = p[2][0];
        c.y = p[2][1];
        c.z = p[2][2];
        f = tf_calc::fit(a, b, c);
        ak = abs64(f.kappa);
        ad = abs64(f.dz);
        good = (f.kappa >= 0) ? 1 : 2;
        bad  = (f.kappa > 0) ? 2 : (f.kappa < 0) ? 1 : 0;

        // each cut at the value itself, then one below
        header(ak, ad, good);
        cand(p);
        trailer();
        header(ak, ad, 3 - good);
        cand(p);
        trailer();
        if (ak > 0) begin
            header(ak - 1, ad, good);
            cand(p);
            trailer();
        end
        if (ad > 0) begin
            header(ak, ad - 1, good);
            cand(p);
            trailer();
        end
        if (bad != 0) begin
            header(ak, ad, bad);
            cand(p);
            trailer();
        end

        // first failing cut decides
        if (ak > 0 && ad > 0) begin
            header(ak - 1, ad - 1, (bad != 0) ? bad : 0);
            cand(p);
            trailer();
        end
        if (ad > 0 && bad != 0) begin
            header(ak, ad - 1, bad);
            cand(p);
            trailer();
        end
        if (ak > 0 && bad != 0) begin
            header(ak - 1, ad, bad);
            cand(p);
            trailer();
        end
    endtask

    task automatic directed();
        int        p[3][3];
        bit [95:0] word;

        // empty steps, back to back and apart
        header(64'h000D_0000, 64'h8000, 0);
        trailer();
        header(64'h000D_0000, 64'h8000, 0, 3);
        trailer(5);

        // all three points equal, and the origin
        p = '{'{0, 0, 0}, '{0, 0, 0}, '{0, 0, 0}};
        header(64'hFFFF_FFFF, 64'hFFFF_FFFF, 0);
        cand(p);
        p = '{'{100, -200, 5}, '{100, -200, 9}, '{100, -200, -7}};
        cand(p);
        p = '{'{-32768, -32768, -32768}, '{-32768, -32768, 32767}, '{-32768, -32768, 0}};
        cand(p);

        // two points equal, each pair
        p = '{'{1000, 1000, 0}, '{1000, 1000, 40}, '{5000, -3000, 80}};
        cand(p);
        p = '{'{1000, 1000, 0}, '{5000, -3000, 40}, '{5000, -3000, 80}};
        cand(p);
        p = '{'{1000, 1000, 0}, '{5000, -3000, 40}, '{1000, 1000, 80}};
        cand(p);

        // collinear along the axes and a diagonal
        p = '{'{0, 0, 0}, '{1000, 0, 100}, '{3000, 0, 300}};
        cand(p);
        p = '{'{0, -9000, 0}, '{0, 0, 100}, '{0, 9000, 300}};
        cand(p);
        p = '{'{-7000, -7000, 0}, '{0, 0, 0}, '{7000, 7000, 0}};
        cand(p);

        // longest vectors, opposite corners
        p = '{'{-32768, -32768, -32768}, '{32767, 32767, 32767}, '{-32768, -32768, -32768}};
        cand(p);
        p = '{'{-32768, 32767, 0}, '{32767, -32768, 32767}, '{32767, 32767, -32768}};
        cand(p);

        // unit steps: the smallest squares
        p = '{'{0, 0, 0}, '{1, 0, 0}, '{1, 1, 0}};
        cand(p);
        p = '{'{0, 0, 0}, '{1, 1, 0}, '{0, 1, 32767}};
        cand(p);
        p = '{'{0, 0, -32768}, '{1, 0, 0}, '{0, 0, 32767}};
        cand(p);
        p = '{'{0, 0, 32767}, '{0, 1, 0}, '{1, 1, -32768}};
        cand(p);
        trailer();

        // every normalization shift of each square, under open cuts
        header(64'hFFFF_FFFF, 64'hFFFF_FFFF, 0);
        for (int e = 0; e <= 16; e++) begin
            for (int r = 0; r < 3; r++) begin
                random_cand(7);
                random_cand(8);
            end
        end
        trailer();

        // cut edges on tracks, tiny triangles and collinear points
        for (int k = 0; k < 40; k++) begin
            gen_points((k < 16) ? 2 : (k < 24) ? 9 : (k < 32) ? 4 : 0, p, word);
            cut_edges(p);
        end
        p = '{'{0, 0, 0}, '{1000, 0, 100}, '{3000, 0, 300}};
        cut_edges(p);

        // every charge selection with and without each cut open
        for (int q = 0; q < 4; q++) begin
            header(64'h000D_0000, 64'h8000, q);
            for (int k = 0; k < 30; k++) random_cand(k % GEN_KINDS);
            trailer();
        end
        wait_drained();
    endtask

    // ------------------------------------------------------------------------
    // Random steps
    // ------------------------------------------------------------------------
    task automatic random_steps(input longint total);
        longint sent;
        int     count;
        int     mode;
        int     mix;
        sent = 0;
        while (sent < total) begin
            count = (rnd_range(0, 9) == 0) ? rnd_range(0, 3) : rnd_range(1, 400);
            mode  = rnd_range(0, 3);
            mix   = rnd_range(0, 2);
            if (rnd_range(0, 3) == 0)
                header(64'h000D_0000, 64'h8000, rnd_range(0, 3), random_gap(mode));
            else
                header(random_cut_kappa(), random_cut_dz(), rnd_range(0, 3), random_gap(mode));
            for (int k = 0; k < count; k++) begin
                case (mix)
                    0: random_cand(rnd_range(0, GEN_KINDS - 1), random_gap(mode));
                    1: random_cand((rnd_range(0, 1) == 0) ? 2 : rnd_range(0, GEN_KINDS - 1), random_gap(mode));
                    default: random_cand((rnd_range(0, 2) == 0) ? 0 : 1, random_gap(mode));
                endcase
            end
            sent += count;
            random_sent += count;
            trailer(random_gap(mode));
        end
        wait_drained();
    endtask

    // ------------------------------------------------------------------------
    // Rejection counts past 16 bits in one step
    // ------------------------------------------------------------------------
    task automatic saturate();
        int        p[3][3];
        bit [95:0] word;
        longint    at_start[3];
        at_start = rejects_seen;

        // kappa cut 2^16 with charge 1: tiny triangles fail kappa, collinear
        // points with a far middle z fail the residual, and gentle tracks
        // that turn clockwise fail the charge
        header(64'h0001_0000, 64'h0000_1000, 1);
        for (int k = 0; k < sat_per_cause; k++) begin
            p = '{'{0, 0, 0}, '{1, 0, 0}, '{1, 1, 0}};
            p[0][0] = rnd_range(-30000, 30000);
            p[0][1] = rnd_range(-30000, 30000);
            p[1][0] = p[0][0] + 1;
            p[1][1] = p[0][1];
            p[2][0] = p[0][0] + 1;
            p[2][1] = p[0][1] + ((k % 2 == 0) ? 1 : -1);
            cand(p);
        end
        for (int k = 0; k < sat_per_cause; k++) begin
            p[0][0] = rnd_range(-30000, -20000);
            p[0][1] = rnd_range(-100, 100);
            p[1][0] = p[0][0] + 10000;
            p[1][1] = p[0][1];
            p[2][0] = p[0][0] + 20000;
            p[2][1] = p[0][1];
            p[0][2] = rnd_range(-1000, 1000);
            p[1][2] = p[0][2] + ((k % 2 == 0) ? 20000 : -20000);
            p[2][2] = p[0][2];
            cand(p);
        end
        for (int k = 0; k < sat_per_cause; k++) begin
            p[0][0] = rnd_range(-30000, -20000);
            p[0][1] = rnd_range(-100, 100);
            p[1][0] = p[0][0] + 10000;
            p[1][1] = p[0][1] + 10;
            p[2][0] = p[0][0] + 20000;
            p[2][1] = p[0][1];
            p[0][2] = rnd_range(-1000, 1000);
            p[1][2] = p[0][2];
            p[2][2] = p[0][2];
            cand(p);
        end
        trailer();
        wait_drained();
        for (int c = 0; c < 3; c++) sat_rejects[c] = rejects_seen[c] - at_start[c];
        for (int c = 0; c < 3; c++)
            check(sat_rejects[c] == sat_per_cause, $sformatf("saturation step: %0d rejections of cause %0d, %0d wanted",
                                                     sat_rejects[c], c, sat_per_cause));
    endtask

    // ------------------------------------------------------------------------
    // Coverage of the stimulus
    // ------------------------------------------------------------------------
    task automatic report();
        string line;
        $display("random candidates %0d, saturation step %0d per cause", random_sent, sat_per_cause);
        $display("candidates sent %0d, checked %0d: %0d tracks, rejected %0d kappa, %0d dz, %0d charge",
                 cands_sent, cands_checked, tracks_seen, rejects_seen[0], rejects_seen[1], rejects_seen[2]);
        $display("rejections where a later cut also failed %0d", first_fail_more);
        $display("saturation step rejections %0d kappa, %0d dz, %0d charge", sat_rejects[0], sat_rejects[1],
                 sat_rejects[2]);
        $display("fit_credit pulses %0d, outputs %0d, idle clocks checked %0d, gap clocks %0d", credits_seen,
                 outputs_seen, idle_checked, gap_cycles);
        $display("saturated kappa + %0d - %0d, tanl + %0d - %0d, zero squares %0d, zero kappa %0d", kappa_sat[0],
                 kappa_sat[1], tanl_sat[0], tanl_sat[1], zero_squares, zero_kappa);
        for (int k = 0; k < 3; k++) begin
            line = $sformatf("shift e of N%s:", (k == 0) ? "u" : (k == 1) ? "v" : "w");
            for (int e = 0; e <= 16; e++) line = {line, $sformatf(" %0d", hist_e[k][e])};
            $display("%s", line);
        end
        line = "shift p of S:";
        for (int p = 0; p <= 22; p++) line = {line, $sformatf(" %0d", hist_p[p])};
        $display("%s", line);
        line = "steps by charge selection:";
        for (int q = 0; q < 4; q++) line = {line, $sformatf(" %0d", charge_steps[q])};
        $display("%s", line);

        // bins that the stimulus must reach; p stays within 1 to 18 (see the test plan)
        for (int k = 0; k < 3; k++)
        for (int e = 0; e <= 16; e++) check(hist_e[k][e] > 0, $sformatf("no candidate with shift e %0d of square %0d", e, k));
        for (int p = 1; p <= 18; p++) check(hist_p[p] > 0, $sformatf("no candidate with shift p %0d", p));
        for (int c = 0; c < 3; c++) check(rejects_seen[c] > 0, $sformatf("no rejection of cause %0d", c));
        check(kappa_sat[0] > 0 && kappa_sat[1] > 0, "kappa not saturated in both directions");
        check(tanl_sat[0] > 0 && tanl_sat[1] > 0, "tanl not saturated in both directions");
        check(first_fail_more > 0 && zero_squares > 0 && zero_kappa > 0, "degenerate bins empty");
        check(cands_checked == cands_sent, $sformatf("%0d candidates sent, %0d checked", cands_sent, cands_checked));
        check(random_sent >= random_cands, "fewer random candidates than asked for");
    endtask

    // ------------------------------------------------------------------------
    // Main
    // ------------------------------------------------------------------------
    initial begin
        longint unsigned seed;
        if (!$value$plusargs("SEED=%d", seed)) seed = 1;
        if (!$value$plusargs("WATCHDOG=%d", watchdog_cycles)) watchdog_cycles = 2000000;
        if (!$value$plusargs("CANDS=%d", random_cands)) random_cands = 200000;
        if (!$value$plusargs("SAT_REJECTS=%d", sat_per_cause)) sat_per_cause = 66000;
        random_sent = 0;
        rng_seed(seed, 17);
        geo_links = 12;
        for (int l = 0; l < 16; l++) for (int w = 0; w < 8; w++) geom[l][w] = test_geom_word(l, w);
        build_tables();
        checks_passed = 0;
        checks_failed = 0;
        cycle         = 0;
        last_progress = 0;
        latency       = 0;
        reported      = 0;
        driving       = 1'b0;
        gap_left      = 0;
        cut_kappa     = 64'h000D_0000;
        cut_dz        = 64'h8000;
        cut_charge    = 0;
        drive_idle();

        // reset with noise on the inputs
        repeat (5) @(posedge clk);
        check(fit_idle === 1'b1, "fit_idle not high in reset");
        check(fo_valid === 1'b0 && fit_credit === 1'b0 && ev_track === 1'b0 && ev_reject === 3'b000,
              "outputs active in reset");
        @(negedge clk);
        rst_n = 1'b1;
        @(posedge clk);
        driving = 1'b1;

        directed();
        $display("directed cases done at clock %0d", cycle);
        random_steps(random_cands);
        $display("random steps done at clock %0d", cycle);
        saturate();
        $display("saturation step done at clock %0d", cycle);

        check(expect_q.size() == 0 && send_q.size() == 0, "items left in flight");
        check(fit_idle === 1'b1, "fit_idle low at the end");
        report();
        $display("%0d passed, %0d failed", checks_passed, checks_failed);
        if (checks_failed > 0) $fatal(1, "fit unit test failed");
        $finish;
    end

endmodule
