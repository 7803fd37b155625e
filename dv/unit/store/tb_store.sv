// ============================================================================
// tb_store.sv : bank router and bucket store unit testbench
// ============================================================================
`ifndef TB_BUCKETS
`define TB_BUCKETS 256
`endif
`ifndef TB_SLOTS
`define TB_SLOTS 32
`endif
`ifndef TB_RANDOM_CYCLES
`define TB_RANDOM_CYCLES 20000
`endif

module tb_store;

    `include "ahs_defs.vh"

    // ------------------------------------------------------------------------
    // Build
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam BANKS      = 4;
    localparam BANK_ID    = 1;
    localparam LANES      = 3;
    localparam BUCKETS    = `TB_BUCKETS;
    localparam SLOTS      = `TB_SLOTS;
    localparam INDEX_W    = $clog2(BUCKETS);
    localparam WATCHDOG   = 400000;
    localparam READ_SLACK = 3;
    localparam BURST_SPAN = (BUCKETS > 64) ? 40 : BUCKETS / 2;
    // verilog_format: on

    typedef struct packed {
        logic [1:0]  op;
        logic [29:0] seq;
        logic [26:0] entry;
    } st_op_t;

    typedef struct packed {
        logic [31:0] due;
        logic [29:0] seq;
        logic [7:0]  count;
        logic        lost;
        logic        nvalid;
        logic [29:0] nseq;
        logic [31:0] held;
    } due_t;

    // ------------------------------------------------------------------------
    // DUT
    // ------------------------------------------------------------------------
    logic                clk = 1'b0;
    logic                rst_n = 1'b1;
    logic [   LANES-1:0] in_valid;
    logic [LANES*30-1:0] in_seq;
    logic [LANES*27-1:0] in_entry;
    wire  [   LANES-1:0] in_ready;
    logic                tok_valid;
    logic [         1:0] tok_kind;
    logic [        29:0] tok_seq;
    wire                 tok_ready;
    logic [         6:0] cfg_quota;
    wire                 st_valid;
    wire  [         1:0] st_op;
    wire  [        29:0] st_seq;
    wire  [        26:0] st_entry;
    wire                 st_ready;
    wire  [   LANES-1:0] ev_late;
    wire  [   LANES-1:0] ev_quota;
    wire                 close_valid;
    wire  [        29:0] close_seq;
    wire                 probe_valid;
    wire                 newest_valid;
    wire  [        29:0] newest_seq;
    wire                 occupied;
    logic                rd_cmd_valid;
    logic [        29:0] rd_cmd_seq;
    wire                 rd_cmd_ready;
    wire                 rd_count_valid;
    wire  [         6:0] rd_count;
    wire                 rd_lost;
    wire                 rd_done;
    wire                 lane_valid;
    wire  [        26:0] lane_entry;
    logic                lane_ready;
    wire  [   LANES-1:0] ev_overflow;
    wire  [   LANES-1:0] ev_stored;

    // The reset falls before the first clock edge, so every asynchronously
    // reset flop sees a falling edge even from a random start state.
    initial begin
        #2;
        forever #1 clk = ~clk;
    end

    ahs_bank_router #(
        .BANK_ID(BANK_ID),
        .LANES  (LANES),
        .BUCKETS(BUCKETS),
        .SLOTS  (SLOTS)
    ) u_router (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_seq   (in_seq),
        .in_entry (in_entry),
        .in_ready (in_ready),
        .tok_valid(tok_valid),
        .tok_kind (tok_kind),
        .tok_seq  (tok_seq),
        .tok_ready(tok_ready),
        .cfg_quota(cfg_quota),
        .st_valid (st_valid),
        .st_op    (st_op),
        .st_seq   (st_seq),
        .st_entry (st_entry),
        .st_ready (st_ready),
        .ev_late  (ev_late),
        .ev_quota (ev_quota)
    );

    ahs_bucket_store #(
        .BANK_ID(BANK_ID),
        .BANKS  (BANKS),
        .LANES  (LANES),
        .BUCKETS(BUCKETS),
        .SLOTS  (SLOTS)
    ) u_store (
        .clk           (clk),
        .rst_n         (rst_n),
        .st_valid      (st_valid),
        .st_op         (st_op),
        .st_seq        (st_seq),
        .st_entry      (st_entry),
        .st_ready      (st_ready),
        .close_valid   (close_valid),
        .close_seq     (close_seq),
        .probe_valid   (probe_valid),
        .newest_valid  (newest_valid),
        .newest_seq    (newest_seq),
        .occupied      (occupied),
        .rd_cmd_valid  (rd_cmd_valid),
        .rd_cmd_seq    (rd_cmd_seq),
        .rd_cmd_ready  (rd_cmd_ready),
        .rd_count_valid(rd_count_valid),
        .rd_count      (rd_count),
        .rd_lost       (rd_lost),
        .rd_done       (rd_done),
        .lane_valid    (lane_valid),
        .lane_entry    (lane_entry),
        .lane_ready    (lane_ready),
        .ev_overflow   (ev_overflow),
        .ev_stored     (ev_stored)
    );

    // ------------------------------------------------------------------------
    // Bookkeeping
    // ------------------------------------------------------------------------
    int unsigned cyc = 0;
    int          errors = 0;
    int          passed = 0;
    int          failed = 0;

    task automatic fail(input string msg);
        errors = errors + 1;
        if (errors <= 20) begin
            $display("ERROR cycle %0d: %s", cyc, msg);
        end
    endtask

    function automatic bit seq_lt(input logic [29:0] a, input logic [29:0] b);
        logic [29:0] diff;
        diff = a - b;
        return diff[29];
    endfunction

    function automatic int lane_of(input logic [26:0] entry);
        return int'(entry[26:23]) / BANKS;
    endfunction

    function automatic int idx_of(input logic [29:0] seq);
        return int'(seq[INDEX_W-1:0]);
    endfunction

    // ------------------------------------------------------------------------
    // Stimulus queues
    // ------------------------------------------------------------------------
    logic        [56:0] lane_q             [  LANES] [    $];
    bit                 lane_hold          [  LANES];
    logic        [31:0] tok_q              [      $];
    logic        [29:0] rd_q               [      $];
    int                 lane_go_pct = 100;
    int                 lane_rdy_pct = 100;

    // same-cycle write and read command
    bit                 sc_armed = 0;
    logic        [29:0] sc_seq;
    int                 sc_target;
    int                 sc_seen;
    bit                 sc_fired;

    // ------------------------------------------------------------------------
    // Reference model
    // ------------------------------------------------------------------------
    logic        [29:0] m_copy;
    int                 m_quota            [BUCKETS] [LANES];
    int                 m_fill             [BUCKETS];
    bit                 m_lost             [BUCKETS];
    logic        [26:0] m_bucket           [BUCKETS] [    $];
    bit                 m_nvalid;
    logic        [29:0] m_nseq;
    int                 m_held;
    st_op_t             exp_st             [      $];
    logic        [26:0] exp_lane           [      $];
    due_t               due_close          [      $];
    due_t               due_probe          [      $];
    due_t               due_count          [      $];
    int                 m_late             [  LANES];
    int                 m_quo              [  LANES];
    int                 m_ovf              [  LANES];
    int                 m_sto              [  LANES];
    int                 s_late             [  LANES];
    int                 s_quo              [  LANES];
    int                 s_ovf              [  LANES];
    int                 s_sto              [  LANES];
    bit                 rd_busy_m;
    int                 rd_cnt_m;
    int unsigned        rd_cmd_cyc;
    int                 rd_time;
    int                 reads_done;
    int                 closes_seen;
    logic        [29:0] closed_q           [      $];
    int                 st_accepts;
    int unsigned        tok_push_cyc;
    int unsigned        tok_take_cyc;

    task automatic model_reset();
        m_copy = '0;
        for (int b = 0; b < BUCKETS; b++) begin
            for (int l = 0; l < LANES; l++) m_quota[b][l] = 0;
            m_fill[b] = 0;
            m_lost[b] = 0;
            m_bucket[b].delete();
        end
        m_nvalid = 0;
        m_nseq   = '0;
        m_held   = 0;
        exp_st.delete();
        exp_lane.delete();
        due_close.delete();
        due_probe.delete();
        due_count.delete();
        closed_q.delete();
        rd_busy_m = 0;
        for (int l = 0; l < LANES; l++) begin
            m_late[l] = s_late[l];
            m_quo[l]  = s_quo[l];
            m_ovf[l]  = s_ovf[l];
            m_sto[l]  = s_sto[l];
        end
    endtask

    // Router order: late recheck, then quota
    task automatic model_hit(input int lane, input logic [29:0] seq, input logic [26:0] entry);
        int idx;
        idx = idx_of(seq);
        if (seq_lt(seq, m_copy)) begin
            m_late[lane]++;
        end else if (m_quota[idx][lane] >= int'(cfg_quota)) begin
            m_quo[lane]++;
            exp_st.push_back({AHS_OP_LOST, seq, entry});
        end else begin
            m_quota[idx][lane]++;
            exp_st.push_back({AHS_OP_HIT, seq, entry});
        end
    endtask

    task automatic model_token(input logic [1:0] kind, input logic [29:0] seq);
        if (kind == AHS_TOK_CLOSE) begin
            m_copy = seq + 1'b1;
            for (int l = 0; l < LANES; l++) m_quota[idx_of(seq)][l] = 0;
            exp_st.push_back({AHS_OP_CLOSE, seq, 27'd0});
        end else if (kind == AHS_TOK_LOAD) begin
            m_copy = seq;
        end else begin
            exp_st.push_back({AHS_OP_PROBE, seq, 27'd0});
        end
    endtask

    // Store order: fill, overflow, lost flag
    task automatic model_store(input logic [1:0] op, input logic [29:0] seq,
                               input logic [26:0] entry);
        int   idx;
        due_t d;
        idx = idx_of(seq);
        d   = '0;
        case (op)
            AHS_OP_HIT: begin
                if (m_fill[idx] == SLOTS) begin
                    m_ovf[lane_of(entry)]++;
                    m_lost[idx] = 1;
                end else begin
                    m_bucket[idx].push_back(entry);
                    m_fill[idx]++;
                    m_sto[lane_of(entry)]++;
                    m_held++;
                    if (!m_nvalid || !seq_lt(seq, m_nseq)) begin
                        m_nvalid = 1;
                        m_nseq   = seq;
                    end
                end
            end
            AHS_OP_LOST: m_lost[idx] = 1;
            AHS_OP_CLOSE: begin
                if (m_nvalid && !seq_lt(seq, m_nseq)) m_nvalid = 0;
                d.due = cyc + 2;
                d.seq = seq;
                due_close.push_back(d);
            end
            default: begin
                d.due    = cyc + 2;
                d.nvalid = m_nvalid;
                d.nseq   = m_nseq;
                d.held   = m_held;
                due_probe.push_back(d);
            end
        endcase
    endtask

    task automatic model_read(input logic [29:0] seq);
        int   idx;
        due_t d;
        idx     = idx_of(seq);
        d       = '0;
        d.due   = cyc + 2;
        d.seq   = seq;
        d.count = 8'(m_fill[idx]);
        d.lost  = m_lost[idx];
        due_count.push_back(d);
        while (m_bucket[idx].size() > 0) exp_lane.push_back(m_bucket[idx].pop_front());
        rd_cnt_m    = m_fill[idx];
        rd_busy_m   = 1;
        rd_cmd_cyc  = cyc;
        m_fill[idx] = 0;
        m_lost[idx] = 0;
    endtask

    // ------------------------------------------------------------------------
    // Monitor and model update, once per edge
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        logic   [56:0] hit;
        st_op_t        expect_op;
        due_t          d;
        int            accepted;

        if (rst_n) begin
            // read completion first, so a probe in this cycle sees it
            if (rd_done) begin
                if (!rd_busy_m) fail("rd_done without a read");
                m_held = m_held - rd_cnt_m;
                for (int k = 0; k < due_probe.size(); k++) begin
                    if (due_probe[k].due > cyc) due_probe[k].held = due_probe[k].held - rd_cnt_m;
                end
                rd_busy_m = 0;
                rd_time   = int'(cyc - rd_cmd_cyc);
                reads_done++;
            end

            // router inputs
            accepted = 0;
            if (tok_valid) begin
                if (!tok_ready) fail("token offered while tok_ready low");
                model_token(tok_kind, tok_seq);
                tok_take_cyc = cyc;
                void'(tok_q.pop_front());
                accepted++;
            end
            for (int l = 0; l < LANES; l++) begin
                if (in_valid[l] && in_ready[l]) begin
                    hit = lane_q[l].pop_front();
                    if (hit[56:27] != in_seq[l*30+:30] || hit[26:0] != in_entry[l*27+:27])
                        fail("lane driver out of step");
                    model_hit(l, in_seq[l*30+:30], in_entry[l*27+:27]);
                    lane_hold[l] = 0;
                    accepted++;
                end
            end
            if (accepted > 1) fail("more than one router input taken in a cycle");

            // router to store stream
            if (st_valid && st_ready) begin
                st_accepts++;
                if (exp_st.size() == 0) begin
                    fail($sformatf("unexpected stream op %0d seq %0d", st_op, st_seq));
                end else begin
                    expect_op = exp_st.pop_front();
                    if (expect_op.op !== st_op || expect_op.seq !== st_seq
                        || ((st_op == AHS_OP_HIT || st_op == AHS_OP_LOST) && expect_op.entry !== st_entry))
                        fail($sformatf(
                             "stream op %0d seq %0d entry %h, expected op %0d seq %0d entry %h",
                             st_op,
                             st_seq,
                             st_entry,
                             expect_op.op,
                             expect_op.seq,
                             expect_op.entry
                             ));
                end
                model_store(st_op, st_seq, st_entry);
                if (sc_armed && st_op == AHS_OP_HIT && st_seq == sc_seq) sc_seen++;
            end

            // read command, ordered after the write of the same cycle
            if (rd_cmd_valid) begin
                if (!rd_cmd_ready) fail("read command while rd_cmd_ready low");
                model_read(rd_cmd_seq);
                if (sc_armed) begin
                    sc_fired = 1;
                    sc_armed = 0;
                end else begin
                    void'(rd_q.pop_front());
                end
            end

            // results with fixed latency
            if (rd_count_valid) begin
                if (due_count.size() == 0 || due_count[0].due != cyc) begin
                    fail("rd_count_valid out of turn");
                end else begin
                    d = due_count.pop_front();
                    if (d.count !== {1'b0, rd_count} || d.lost !== rd_lost)
                        fail($sformatf(
                             "read of %0d: count %0d lost %0d, expected %0d %0d",
                             d.seq,
                             rd_count,
                             rd_lost,
                             d.count,
                             d.lost
                             ));
                end
            end else if (due_count.size() > 0 && due_count[0].due == cyc) begin
                fail("rd_count_valid missing two cycles after the command");
                void'(due_count.pop_front());
            end

            if (close_valid) begin
                if (due_close.size() == 0 || due_close[0].due != cyc) begin
                    fail("close_valid out of turn");
                end else begin
                    d = due_close.pop_front();
                    if (d.seq !== close_seq) fail("close_seq differs");
                    closed_q.push_back(close_seq);
                    closes_seen++;
                end
            end else if (due_close.size() > 0 && due_close[0].due == cyc) begin
                fail("close_valid missing");
                void'(due_close.pop_front());
            end

            if (probe_valid) begin
                if (due_probe.size() == 0 || due_probe[0].due != cyc) begin
                    fail("probe_valid out of turn");
                end else begin
                    d = due_probe.pop_front();
                    if (d.nvalid !== newest_valid || (d.nvalid && d.nseq !== newest_seq))
                        fail($sformatf(
                             "probe newest %0d/%0d, expected %0d/%0d",
                             newest_valid,
                             newest_seq,
                             d.nvalid,
                             d.nseq
                             ));
                    if ((d.held != 0) !== occupied)
                        fail($sformatf(
                             "probe occupied %0d, expected %0d hits held", occupied, d.held));
                end
            end else if (due_probe.size() > 0 && due_probe[0].due == cyc) begin
                fail("probe_valid missing");
                void'(due_probe.pop_front());
            end

            // lane FIFO output
            if (lane_valid && lane_ready) begin
                if (exp_lane.size() == 0) begin
                    fail("unexpected lane entry");
                end else if (exp_lane.pop_front() !== lane_entry) begin
                    fail($sformatf("lane entry %h out of order or wrong", lane_entry));
                end
            end

            // drop and store events
            for (int l = 0; l < LANES; l++) begin
                s_late[l] += ev_late[l];
                s_quo[l] += ev_quota[l];
                s_ovf[l] += ev_overflow[l];
                s_sto[l] += ev_stored[l];
            end

            if (cyc > WATCHDOG) begin
                fail("watchdog expired");
                finish_run();
            end
        end
        cyc++;
    end

    // ------------------------------------------------------------------------
    // Drivers, half a cycle ahead of the edge
    // ------------------------------------------------------------------------
    always @(negedge clk) begin
        for (int l = 0; l < LANES; l++) begin
            if (!rst_n) begin
                in_valid[l] = 1'b0;
            end else if (lane_hold[l]) begin
                in_valid[l] = 1'b1;
            end else if (lane_q[l].size() > 0 && $urandom_range(99) < lane_go_pct) begin
                in_valid[l]        = 1'b1;
                in_seq[l*30+:30]   = lane_q[l][0][56:27];
                in_entry[l*27+:27] = lane_q[l][0][26:0];
                lane_hold[l]       = 1;
            end else begin
                in_valid[l] = 1'b0;
            end
        end

        if (rst_n && tok_q.size() > 0 && tok_ready) begin
            tok_valid = 1'b1;
            tok_kind  = tok_q[0][31:30];
            tok_seq   = tok_q[0][29:0];
        end else begin
            tok_valid = 1'b0;
        end

        rd_cmd_valid = 1'b0;
        if (rst_n && sc_armed) begin
            if (st_valid && st_ready && st_op == AHS_OP_HIT && st_seq == sc_seq
                && sc_seen == sc_target - 1 && rd_cmd_ready) begin
                rd_cmd_valid = 1'b1;
                rd_cmd_seq   = sc_seq;
            end
        end else if (rst_n && rd_q.size() > 0 && rd_cmd_ready) begin
            rd_cmd_valid = 1'b1;
            rd_cmd_seq   = rd_q[0];
        end

        lane_ready = ($urandom_range(99) < lane_rdy_pct);
    end

    // ------------------------------------------------------------------------
    // Stimulus tasks
    // ------------------------------------------------------------------------
    task automatic send_hit(input int lane, input logic [29:0] seq);
        logic [26:0] entry;
        logic [ 3:0] link;
        link  = 4'(lane * BANKS + BANK_ID);
        entry = {link, 23'($urandom)};
        lane_q[lane].push_back({seq, entry});
    endtask

    task automatic send_tok(input logic [1:0] kind, input logic [29:0] seq);
        tok_q.push_back({kind, seq});
    endtask

    function automatic bit lanes_empty();
        bit q;
        q = 1;
        for (int l = 0; l < LANES; l++) q = q && (lane_q[l].size() == 0) && !lane_hold[l];
        return q;
    endfunction

    function automatic bit quiet();
        bit q;
        q = (tok_q.size() == 0) && (rd_q.size() == 0) && (exp_st.size() == 0) && (exp_lane.size() == 0)
            && !rd_busy_m && (due_close.size() == 0) && (due_probe.size() == 0)
            && (due_count.size() == 0) && !sc_armed;
        for (int l = 0; l < LANES; l++) q = q && (lane_q[l].size() == 0) && !lane_hold[l];
        return q;
    endfunction

    task automatic wait_quiet();
        int n;
        n = 0;
        while (!quiet()) begin
            @(negedge clk);
            n++;
            if (n > 20000) begin
                fail("testbench queues did not drain");
                return;
            end
        end
        repeat (4) @(negedge clk);
    endtask

    task automatic wait_cycles(input int n);
        repeat (n) @(negedge clk);
    endtask

    // Close one bucket and read it once the store reports the close
    task automatic close_and_read(input logic [29:0] seq);
        int reads_before;
        reads_before = reads_done;
        send_tok(AHS_TOK_CLOSE, seq);
        while (closed_q.size() == 0) @(negedge clk);
        if (closed_q.pop_front() != seq) fail("close reported for another bucket");
        rd_q.push_back(seq);
        while (reads_done == reads_before) @(negedge clk);
    endtask

    task automatic check_counts(input string name);
        for (int l = 0; l < LANES; l++) begin
            if (m_late[l] != s_late[l] || m_quo[l] != s_quo[l] || m_ovf[l] != s_ovf[l] || m_sto[l] != s_sto[l])
                fail($sformatf(
                     "%s lane %0d events late/quota/overflow/stored %0d/%0d/%0d/%0d, expected %0d/%0d/%0d/%0d",
                     name,
                     l,
                     s_late[l],
                     s_quo[l],
                     s_ovf[l],
                     s_sto[l],
                     m_late[l],
                     m_quo[l],
                     m_ovf[l],
                     m_sto[l]
                     ));
        end
    endtask

    task automatic start_test(input string name, output int base_errors);
        base_errors = errors;
        $display("test %s", name);
    endtask

    task automatic end_test(input string name, input int base_errors);
        wait_quiet();
        check_counts(name);
        if (m_held != 0) fail($sformatf("%s: %0d hits left in the model", name, m_held));
        if (errors == base_errors) begin
            passed++;
            $display("test %s passed", name);
        end else begin
            failed++;
            $display("test %s FAILED", name);
        end
    endtask

    task automatic load(input logic [29:0] seq);
        send_tok(AHS_TOK_LOAD, seq);
        wait_quiet();
    endtask

    // ------------------------------------------------------------------------
    // Tests
    // ------------------------------------------------------------------------
    // A write and the read command of its index in the same cycle
    task automatic test_same_cycle();
        int          base;
        logic [29:0] seq;
        start_test("same_cycle", base);
        cfg_quota = 7'(SLOTS);
        for (int round = 0; round < 6; round++) begin
            load(30'(1000 + round * 40));
            seq       = 30'(1000 + round * 40 + 5);
            sc_seq    = seq;
            sc_target = (round % 3 == 0) ? 1 : 1 + $urandom_range(SLOTS / 2);
            sc_seen   = 0;
            sc_fired  = 0;
            sc_armed  = 1;
            for (int n = 0; n < sc_target; n++) send_hit(n % LANES, seq);
            // neighbours keep the stream busy
            for (int n = 0; n < 12; n++) send_hit(n % LANES, seq + 30'(1 + n % 3));
            while (!sc_fired) @(negedge clk);
            wait_quiet();
            close_and_read(seq);
            for (int k = 1; k <= 3; k++) close_and_read(seq + 30'(k));
        end
        end_test("same_cycle", base);
    endtask

    // A hit offered one cycle before, in the same cycle as, and one cycle
    // after the close token of its bucket. Either outcome of the race is
    // allowed, and the model follows the order in which the router takes
    // them.
    task automatic test_close_meets_hit();
        int          base;
        int          offset;
        int          lane;
        int          reads_before;
        logic [29:0] seq;
        start_test("close_meets_hit", base);
        cfg_quota   = 7'(SLOTS);
        lane_go_pct = 100;
        for (int round = 0; round < 3 * LANES; round++) begin
            offset = round % 3 - 1;
            lane   = (round / 3) % LANES;
            seq    = 30'(2000 + round * 8);
            load(seq);
            send_hit((lane + 1) % LANES, seq);
            wait_quiet();

            // queues are filled between falling edges, so both drivers see them
            @(posedge clk);
            if (offset <= 0) send_tok(AHS_TOK_CLOSE, seq);
            if (offset >= 0) send_hit(lane, seq);
            @(posedge clk);
            if (offset < 0) send_hit(lane, seq);
            if (offset > 0) send_tok(AHS_TOK_CLOSE, seq);

            reads_before = reads_done;
            while (closed_q.size() == 0) @(negedge clk);
            if (closed_q.pop_front() != seq) fail("close reported for another bucket");
            rd_q.push_back(seq);
            while (reads_done == reads_before) @(negedge clk);
            wait_quiet();
        end
        end_test("close_meets_hit", base);
    endtask

    // Back-to-back hits on one index from every lane
    task automatic test_back_to_back();
        int          base;
        logic [29:0] seq;
        start_test("back_to_back", base);
        for (int round = 0; round < 4; round++) begin
            cfg_quota = (round < 2) ? 7'(SLOTS) : 7'(4);
            load(30'(3000 + round * 20));
            seq = 30'(3000 + round * 20 + 2);
            for (int n = 0; n < 10; n++) begin
                for (int l = 0; l < LANES; l++) send_hit(l, seq);
            end
            for (int n = 0; n < 8; n++) send_hit(0, seq + 1);
            wait_quiet();
            close_and_read(seq);
            close_and_read(seq + 1);
        end
        end_test("back_to_back", base);
    endtask

    // A read under a write burst takes at most twice its count
    int seq_counts_burst[4] = '{SLOTS, 7, 1, 0};

    task automatic test_read_burst();
        int          base;
        logic [29:0] seq;
        int          n;
        int          reads_before;
        int          accepts;
        start_test("read_burst", base);
        cfg_quota = 7'(SLOTS);
        foreach (seq_counts_burst[r]) begin
            n   = seq_counts_burst[r];
            seq = 30'(5000 + r * 64);
            load(seq);
            for (int k = 0; k < n; k++) send_hit(k % LANES, seq);
            wait_quiet();
            send_tok(AHS_TOK_CLOSE, seq);
            while (closed_q.size() == 0) @(negedge clk);
            void'(closed_q.pop_front());
            // burst over many other buckets, every lane always valid
            for (int k = 0; k < 600; k++) send_hit(k % LANES, seq + 30'(1 + (k / 3) % BURST_SPAN));
            wait_cycles(40);
            reads_before = reads_done;
            accepts      = st_accepts;
            rd_q.push_back(seq);
            // a token offered under the read must not wait for it
            wait_cycles(6);
            tok_push_cyc = cyc;
            send_tok(AHS_TOK_PROBE, 30'd0);
            while (tok_q.size() > 0) @(negedge clk);
            if (tok_take_cyc - tok_push_cyc > 3)
                fail($sformatf("token waited %0d cycles under a read", tok_take_cyc - tok_push_cyc
                     ));
            while (reads_done == reads_before) @(negedge clk);
            if (rd_time > 2 * rd_cnt_m + READ_SLACK)
                fail($sformatf("read of %0d hits took %0d cycles under a burst", rd_cnt_m, rd_time
                     ));
            if (rd_cnt_m > 2 && st_accepts - accepts < rd_cnt_m / 2)
                fail("stream did not keep writing while the read went on");
            $display("  read of %0d hits under burst: %0d cycles", rd_cnt_m, rd_time);
            wait_quiet();
            for (int k = 1; k <= BURST_SPAN; k++) close_and_read(seq + 30'(k));
        end
        end_test("read_burst", base);
    endtask

    // Fill reaching SLOTS
    task automatic test_overflow();
        int          base;
        logic [29:0] seq;
        start_test("overflow", base);
        cfg_quota = 7'(SLOTS);
        load(30'(8000));
        seq = 30'(8003);
        for (int k = 0; k < SLOTS / 2; k++) send_hit(0, seq);
        for (int k = 0; k < SLOTS / 2; k++) send_hit(1, seq);
        for (int k = 0; k < 5; k++) send_hit(2, seq);
        wait_quiet();
        close_and_read(seq);
        // late hits after the close
        for (int k = 0; k < 3; k++) send_hit(k, seq);
        wait_quiet();
        end_test("overflow", base);
    endtask

    // Quota and full bank reached together
    task automatic test_quota_full();
        int          base;
        logic [29:0] seq;
        start_test("quota_and_full", base);
        cfg_quota = 7'(SLOTS / 2);
        load(30'(9000));
        seq = 30'(9001);
        for (int k = 0; k < SLOTS / 2; k++) send_hit(0, seq);
        for (int k = 0; k < SLOTS / 2; k++) send_hit(1, seq);
        wait_quiet();
        send_hit(0, seq);
        send_hit(1, seq);
        send_hit(2, seq);
        send_hit(2, seq);
        wait_quiet();
        close_and_read(seq);
        // quota alone
        for (int k = 0; k < SLOTS / 2 + 3; k++) send_hit(2, seq + 1);
        wait_quiet();
        close_and_read(seq + 1);
        end_test("quota_and_full", base);
    endtask

    // Random traffic with a small sequencer of its own
    logic [29:0] tb_close;
    logic [29:0] tb_read;
    logic [29:0] tb_top;
    bit          tb_reading;
    int          tb_reads_seen;

    task automatic random_step(input bit make_hits);
        logic [29:0] seq;
        logic [29:0] limit;
        int          span;
        limit = tb_read + 30'(BUCKETS);
        if (make_hits) begin
            for (int l = 0; l < LANES; l++) begin
                if (lane_q[l].size() < 4 && $urandom_range(99) < 45) begin
                    if ($urandom_range(99) < 5) begin
                        seq = tb_close - 30'(1 + $urandom_range(2));
                    end else begin
                        span = $urandom_range(10);
                        seq  = tb_close + 30'(span);
                        if (!seq_lt(seq, limit)) seq = limit - 1'b1;
                        if (seq_lt(seq, tb_close)) seq = tb_close;
                    end
                    if (seq_lt(seq, limit)) begin
                        send_hit(l, seq);
                        if (seq_lt(tb_top, seq)) tb_top = seq;
                    end
                end
            end
            if ($urandom_range(99) < 9 && seq_lt(tb_close, limit) && tok_q.size() < 2) begin
                send_tok(AHS_TOK_CLOSE, tb_close);
                tb_close = tb_close + 1'b1;
            end
            if ($urandom_range(999) < 5) send_tok(AHS_TOK_PROBE, 30'd0);
        end
        if (tb_reading && reads_done != tb_reads_seen) begin
            tb_reading = 0;
            tb_read    = tb_read + 1'b1;
        end
        if (!tb_reading && closed_q.size() > 0) begin
            if (closed_q[0] != tb_read) fail("closes reported out of order");
            void'(closed_q.pop_front());
            tb_reads_seen = reads_done;
            tb_reading    = 1;
            rd_q.push_back(tb_read);
        end
    endtask

    task automatic random_start(input logic [29:0] start);
        load(start);
        tb_close   = start;
        tb_read    = start;
        tb_top     = start;
        tb_reading = 0;
    endtask

    task automatic random_run(input int cycles);
        for (int n = 0; n < cycles; n++) begin
            @(negedge clk);
            if (n % 2000 == 0) begin
                // QUOTA changes only between hits, because the cycle in
                // which a new value meets a hit in flight is not specified
                while (!lanes_empty()) begin
                    @(negedge clk);
                    random_step(0);
                end
                repeat (12) begin
                    @(negedge clk);
                    random_step(0);
                end
                lane_go_pct  = 30 + $urandom_range(70);
                lane_rdy_pct = 20 + $urandom_range(80);
                cfg_quota    = 7'(1 + $urandom_range(SLOTS - 1));
            end
            random_step(1);
        end
    endtask

    // Close up to the newest bucket and read everything
    task automatic random_drain();
        for (int l = 0; l < LANES; l++) begin
            while (lane_q[l].size() > 0) @(negedge clk);
        end
        while (exp_st.size() > 0) @(negedge clk);
        while (seq_lt(
            tb_close, tb_top + 1'b1
        )) begin
            @(negedge clk);
            if (tok_q.size() == 0) begin
                send_tok(AHS_TOK_CLOSE, tb_close);
                tb_close = tb_close + 1'b1;
            end
            random_step(0);
        end
        while (tb_read != tb_close) begin
            @(negedge clk);
            random_step(0);
        end
        lane_go_pct  = 100;
        lane_rdy_pct = 100;
    endtask

    task automatic test_random();
        int base;
        start_test("random", base);
        random_start(30'(20000));
        random_run(`TB_RANDOM_CYCLES);
        random_drain();
        end_test("random", base);
    endtask

    // Reset in mid-traffic, then traffic from the first cycle after it
    task automatic test_reset();
        int base;
        start_test("reset", base);
        random_start(30'(40000));
        random_run(1500);
        rst_n = 1'b0;
        for (int l = 0; l < LANES; l++) begin
            lane_q[l].delete();
            lane_hold[l] = 0;
        end
        tok_q.delete();
        rd_q.delete();
        wait_cycles(3);
        if (in_ready != 0 || tok_ready || st_ready || rd_cmd_ready || st_valid || lane_valid)
            fail("a port is ready or valid in reset");
        rst_n = 1'b1;
        model_reset();
        lane_go_pct  = 100;
        lane_rdy_pct = 100;
        // offered in the first cycle after reset
        send_tok(AHS_TOK_LOAD, 30'(50000));
        send_hit(0, 30'(50001));
        send_hit(1, 30'(50001));
        wait_quiet();
        close_and_read(30'(50001));
        random_start(30'(50010));
        random_run(3000);
        random_drain();
        end_test("reset", base);
    endtask

    // ------------------------------------------------------------------------
    // Run
    // ------------------------------------------------------------------------
    task automatic finish_run();
        $display("%0d cycles", cyc);
        $display("%0d passed, %0d failed", passed, failed + ((errors > 0 && failed == 0) ? 1 : 0));
        if (errors > 0) begin
            $error("tb_store: %0d errors", errors);
        end
        $finish;
    endtask

    initial begin
        int seed;
        #1 rst_n = 1'b0;
        if ($value$plusargs("SEED=%d", seed) || $value$plusargs("seed=%d", seed)) begin
            void'($urandom(seed));
        end
        in_valid     = '0;
        in_seq       = '0;
        in_entry     = '0;
        tok_valid    = 1'b0;
        tok_kind     = '0;
        tok_seq      = '0;
        rd_cmd_valid = 1'b0;
        rd_cmd_seq   = '0;
        lane_ready   = 1'b1;
        cfg_quota    = 7'(SLOTS / 2);
        for (int l = 0; l < LANES; l++) begin
            lane_hold[l] = 0;
            s_late[l]    = 0;
            s_quo[l]     = 0;
            s_ovf[l]     = 0;
            s_sto[l]     = 0;
        end
        reads_done  = 0;
        closes_seen = 0;
        st_accepts  = 0;
        model_reset();
        wait_cycles(5);
        rst_n = 1'b1;
        wait_cycles(3);

        test_same_cycle();
        test_close_meets_hit();
        test_back_to_back();
        test_read_burst();
        test_overflow();
        test_quota_full();
        test_random();
        test_reset();

        finish_run();
    end

endmodule
