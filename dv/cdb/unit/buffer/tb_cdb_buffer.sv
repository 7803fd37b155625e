// ============================================================================
// tb_cdb_buffer.sv : hit buffer, RAM wrapper and framer testbench
// ============================================================================
module tb_cdb_buffer #(
    parameter DEPTH = 1024
);

    // verilog_format: off
    localparam RING      = 2048;
    localparam OUT_DEPTH = 32;
    localparam [7:0] K28_5 = 8'hBC;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Clock, reset and time
    // ------------------------------------------------------------------------
    reg clk;
    reg rst_n;

    initial begin
        clk = 1'b0;
        forever #4 clk = !clk;
    end

    reg     [16:0] now;
    reg            epoch;
    reg            ts_reset_event;
    longint        clock_count;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            now         <= 17'd0;
            clock_count <= 0;
        end else begin
            now         <= now + 17'd1;
            clock_count <= clock_count + 1;
        end
    end

    // ------------------------------------------------------------------------
    // Settings
    // ------------------------------------------------------------------------
    reg         cfg_mode;
    reg  [ 9:0] cfg_decide_age;
    reg  [10:0] cfg_age_limit;
    reg  [ 4:0] cfg_frame_max;
    reg  [15:0] cfg_idle_frame;

    // Ring bits are drawn once per phase and held, so every hit's match is
    // known from its timestamp
    reg         ring            [0:RING-1];

    // ------------------------------------------------------------------------
    // Units
    // ------------------------------------------------------------------------
    reg         wr_valid;
    reg  [31:0] wr_hit;
    reg  [16:0] wr_birth;
    wire        buf_full;
    wire [10:0] look_ts;
    wire        look_bit;
    wire        of_valid;
    wire [31:0] of_hit;
    wire        of_room;
    wire [12:0] level;
    wire        buf_empty;
    wire        ev_discard;
    wire [ 1:0] ev_expired;
    wire        ev_flush;
    wire [12:0] flush_count;
    wire [ 7:0] link_data;
    wire        link_k;
    wire        ev_sent;
    wire        ev_frame;
    wire        ev_out_flush;
    wire [ 5:0] out_flush_count;
    wire        out_empty;

    assign look_bit = ring[look_ts];

    ahs_cdb_buffer #(
        .DEPTH(DEPTH)
    ) u_buffer (
        .clk           (clk),
        .rst_n         (rst_n),
        .wr_valid      (wr_valid),
        .wr_hit        (wr_hit),
        .wr_birth      (wr_birth),
        .buf_full      (buf_full),
        .now           (now),
        .cfg_mode      (cfg_mode),
        .cfg_decide_age(cfg_decide_age),
        .cfg_age_limit (cfg_age_limit),
        .ts_reset_event(ts_reset_event),
        .look_ts       (look_ts),
        .look_bit      (look_bit),
        .of_valid      (of_valid),
        .of_hit        (of_hit),
        .of_room       (of_room),
        .level         (level),
        .empty         (buf_empty),
        .ev_discard    (ev_discard),
        .ev_expired    (ev_expired),
        .ev_flush      (ev_flush),
        .flush_count   (flush_count)
    );

    ahs_cdb_framer u_framer (
        .clk            (clk),
        .rst_n          (rst_n),
        .of_valid       (of_valid),
        .of_hit         (of_hit),
        .of_room        (of_room),
        .cfg_frame_max  (cfg_frame_max),
        .cfg_idle_frame (cfg_idle_frame),
        .epoch          (epoch),
        .ts_reset_event (ts_reset_event),
        .link_data      (link_data),
        .link_k         (link_k),
        .ev_sent        (ev_sent),
        .ev_frame       (ev_frame),
        .ev_out_flush   (ev_out_flush),
        .out_flush_count(out_flush_count),
        .empty          (out_empty)
    );

    // ------------------------------------------------------------------------
    // Checks
    // ------------------------------------------------------------------------
    integer checks_passed;
    integer checks_failed;

    task automatic check(input bit ok, input string what);
        if (ok) begin
            checks_passed = checks_passed + 1;
        end else begin
            checks_failed = checks_failed + 1;
            $error("CHECK FAILED: %s", what);
        end
    endtask

    // ------------------------------------------------------------------------
    // Hit source
    // ------------------------------------------------------------------------
    // Like the reader, a hit is classified against buf_full in one clock and
    // written in the next. Its timestamp is the tick of its birth, and its
    // age at read is drawn up to age_spread.
    integer        hit_percent;
    integer        age_spread;
    longint        written;
    longint        refused;
    reg     [31:0] written_hits[$];

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            wr_valid <= 1'b0;
            wr_hit   <= 32'd0;
            wr_birth <= 17'd0;
        end else begin
            wr_valid <= 1'b0;
            if ($urandom_range(99) < hit_percent) begin
                if (buf_full) begin
                    refused = refused + 1;
                end else begin
                    automatic int        age = $urandom_range(age_spread);
                    automatic bit [31:0] hit = $urandom;
                    automatic bit [16:0] birth = now - 17'(age);
                    hit[15:5] = birth[10:0];
                    wr_valid <= 1'b1;
                    wr_hit   <= hit;
                    wr_birth <= birth;
                    written = written + 1;
                    written_hits.push_back(hit);
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Outcome counts
    // ------------------------------------------------------------------------
    longint sent_events;
    longint discarded;
    longint expired;
    longint flushed;
    longint frame_events;
    longint taken_clock  [$];

    always @(posedge clk) begin
        if (rst_n) begin
            sent_events  = sent_events + ev_sent;
            discarded    = discarded + ev_discard;
            expired      = expired + ev_expired;
            frame_events = frame_events + ev_frame;
            if (ev_flush) flushed = flushed + flush_count;
            if (ev_out_flush) begin
                flushed = flushed + out_flush_count;
                repeat (out_flush_count) void'(taken_clock.pop_back());
            end
            if (of_valid && of_room) begin
                taken_clock.push_back(clock_count);
                check(cfg_mode || ring[of_hit[15:5]],
                      "hit without its ring bit taken by the output FIFO");
            end
        end
    end

    // ------------------------------------------------------------------------
    // Link monitor
    // ------------------------------------------------------------------------
    // Parses every frame, checks its counter, count byte, epoch bit and CRC,
    // and measures the clocks from a hit's entry into the output FIFO to the
    // CRC low byte of its frame.
    function automatic [15:0] crc_byte(input [15:0] crc_in, input [7:0] data);
        reg [15:0] crc;
        crc = crc_in;
        for (int bit_index = 7; bit_index >= 0; bit_index--) begin
            crc = {crc[14:0], 1'b0} ^ ((crc[15] ^ data[bit_index]) ? 16'h1021 : 16'h0000);
        end
        return crc;
    endfunction

    typedef enum {
        LINK_IDLE,
        LINK_COUNTER,
        LINK_COUNT,
        LINK_HITS,
        LINK_CRC_HIGH,
        LINK_CRC_LOW
    } link_state_t;

    link_state_t        link_state;
    integer             frame_hits;
    integer             frame_bytes;
    reg          [15:0] frame_crc;
    reg          [ 7:0] next_counter;
    reg          [31:0] hit_bytes;
    reg                 expected_epoch;
    longint             frames_parsed;
    longint             frame_start_clock;
    longint             worst_bound;
    longint             frame_taken       [$];
    reg          [31:0] link_hits         [$];

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            link_state   <= LINK_IDLE;
            next_counter <= 8'd0;
        end else begin
            case (link_state)
                LINK_IDLE: begin
                    check(link_k && link_data == K28_5, "idle byte other than K28.5");
                    link_state <= LINK_COUNTER;
                end
                LINK_COUNTER: begin
                    if (!link_k) begin
                        check(link_data == next_counter, $sformatf(
                              "frame counter 0x%02x, expected 0x%02x", link_data, next_counter));
                        next_counter <= link_data + 8'd1;
                        frame_crc         = crc_byte(16'hFFFF, link_data);
                        frame_start_clock = clock_count;
                        link_state <= LINK_COUNT;
                    end
                end
                LINK_COUNT: begin
                    check(!link_k && link_data[6:5] == 2'b00 && link_data[4:0] <= 5'd16,
                          "count byte format");
                    check(link_data[7] == expected_epoch, "frame epoch bit");
                    frame_hits  = link_data[4:0];
                    frame_bytes = 0;
                    frame_crc   = crc_byte(frame_crc, link_data);
                    link_state <= (link_data[4:0] == 5'd0) ? LINK_CRC_HIGH : LINK_HITS;
                end
                LINK_HITS: begin
                    check(!link_k, "K character inside a frame");
                    frame_crc   = crc_byte(frame_crc, link_data);
                    hit_bytes   = {hit_bytes[23:0], link_data};
                    frame_bytes = frame_bytes + 1;
                    if (frame_bytes % 4 == 0) begin
                        link_hits.push_back(hit_bytes);
                        if (taken_clock.size() != 0) frame_taken.push_back(taken_clock.pop_front());
                    end
                    if (frame_bytes == 4 * frame_hits) link_state <= LINK_CRC_HIGH;
                end
                LINK_CRC_HIGH: begin
                    check(!link_k && link_data == frame_crc[15:8], "CRC high byte");
                    link_state <= LINK_CRC_LOW;
                end
                default: begin
                    check(!link_k && link_data == frame_crc[7:0], "CRC low byte");
                    frames_parsed = frames_parsed + 1;
                    while (frame_taken.size() != 0) begin
                        automatic longint taken = frame_taken.pop_front();
                        if (clock_count - taken > worst_bound) worst_bound = clock_count - taken;
                    end
                    link_state <= LINK_IDLE;
                end
            endcase
        end
    end

    // ------------------------------------------------------------------------
    // Phases
    // ------------------------------------------------------------------------
    task automatic set_ring(input integer percent);
        for (int tick = 0; tick < RING; tick++) ring[tick] = ($urandom_range(99) < percent);
    endtask

    task automatic pulse_ts_reset();
        @(negedge clk);
        ts_reset_event = 1'b1;
        epoch          = !epoch;
        @(negedge clk);
        ts_reset_event = 1'b0;
    endtask

    // Waits until the buffer, the output FIFO and the link are empty
    task automatic drain();
        hit_percent = 0;
        repeat (4) @(negedge clk);
        while (!buf_empty || !out_empty || link_state != LINK_COUNTER) @(negedge clk);
        repeat (8) @(negedge clk);
    endtask

    // Runs one phase and checks the framer bound of its FRAME_MAX
    task automatic run_phase(input string name, input bit mode, input integer percent,
                             input integer spread, input integer frame_max, input integer clocks,
                             input integer resets);
        integer bound;
        cfg_mode      = mode;
        cfg_frame_max = 5'(frame_max);
        hit_percent   = percent;
        age_spread    = spread;
        worst_bound   = 0;
        for (int reset = 0; reset < resets; reset++) begin
            repeat (clocks / (resets + 1)) @(negedge clk);
            pulse_ts_reset();
        end
        repeat (clocks / (resets + 1)) @(negedge clk);
        drain();
        bound = (5 + 4 * frame_max) * (1 + (OUT_DEPTH + frame_max - 1) / frame_max) - 7;
        check(worst_bound <= bound, $sformatf(
              "%s: framer bound %0d above %0d", name, worst_bound, bound));
        $display(
            "%s: written %0d, refused %0d, sent %0d, discarded %0d, expired %0d, flushed %0d, frames %0d, worst bound %0d",
            name, written, refused, sent_events, discarded, expired, flushed, frames_parsed,
            worst_bound);
    endtask

    initial begin
        rst_n          = 1'b0;
        epoch          = 1'b0;
        expected_epoch = 1'b0;
        ts_reset_event = 1'b0;
        cfg_mode       = 1'b1;
        cfg_decide_age = 10'd403;
        cfg_age_limit  = 11'd496;
        cfg_frame_max  = 5'd16;
        cfg_idle_frame = 16'd256;
        hit_percent    = 0;
        age_spread     = 0;
        checks_passed  = 0;
        checks_failed  = 0;
        written        = 0;
        refused        = 0;
        sent_events    = 0;
        discarded      = 0;
        expired        = 0;
        flushed        = 0;
        frame_events   = 0;
        frames_parsed  = 0;
        set_ring(30);
        repeat (3) @(negedge clk);
        rst_n = 1'b1;

        // frames carry the epoch bit of their start clock
        fork
            forever begin
                @(posedge clk);
                if ((link_state == LINK_IDLE || link_state == LINK_COUNTER) && link_k)
                    expected_epoch = epoch;
            end
        join_none

        run_phase("keepalive", 1'b1, 0, 0, 16, 3000, 0);
        check(frames_parsed >= 3000 / 256 - 1, $sformatf(
              "keepalive frames on an idle link (%0d)", frames_parsed));
        run_phase("triggerless", 1'b1, 20, 200, 16, 20000, 0);
        run_phase("triggered", 1'b0, 60, 300, 16, 20000, 0);
        run_phase("overload triggerless", 1'b1, 100, 400, 16, 30000, 0);
        run_phase("overload FRAME_MAX 1", 1'b1, 100, 400, 1, 30000, 0);
        cfg_age_limit = 11'd2047;
        run_phase("full triggered FRAME_MAX 1", 1'b0, 100, 300, 1, 30000, 0);
        cfg_age_limit = 11'd496;
        run_phase("TS_RESET under traffic", 1'b0, 100, 300, 4, 30000, 8);

        // every hit written has exactly one outcome, and the link carries
        // the hits taken, in write order
        check(written == sent_events + discarded + expired + flushed, $sformatf(
              "outcomes: written %0d, sent %0d, discarded %0d, expired %0d, flushed %0d",
              written,
              sent_events,
              discarded,
              expired,
              flushed
              ));
        check(link_hits.size() == sent_events, "hits on the link against SENT events");
        check(frames_parsed == frame_events, "frames on the link against frame events");
        begin
            automatic int position = 0;
            foreach (link_hits[index]) begin
                while (position < written_hits.size() && written_hits[position] != link_hits[index]) begin
                    position++;
                end
                check(position < written_hits.size(), $sformatf(
                      "link hit %0d out of write order", index));
                position++;
            end
        end

        $display("%0d passed, %0d failed", checks_passed, checks_failed);
        if (checks_failed != 0) $fatal(1, "tb_cdb_buffer failed");
        $finish;
    end

endmodule
