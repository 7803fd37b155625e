// ============================================================================
// ahs_cdb_framer_chk.sv : output FIFO and link frame assertions
// ============================================================================
// The assertions sample rst_n in disable iff while the unit resets on it
// asynchronously; both uses are intended.
/* verilator lint_off SYNCASYNCNET */
module ahs_cdb_framer_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        of_valid,
    input wire [31:0] of_hit,
    input wire        of_room,
    input wire [ 4:0] cfg_frame_max,
    input wire [15:0] cfg_idle_frame,
    input wire        epoch,
    input wire        ts_reset_event,
    input wire [ 7:0] link_data,
    input wire        link_k,
    input wire        ev_sent,
    input wire        ev_frame,
    input wire        ev_out_flush,
    input wire [ 5:0] out_flush_count,
    input wire        empty,
    input wire        push,
    input wire        pop,
    input wire [ 5:0] level,
    input wire [ 4:0] committed,
    input wire [ 4:0] wr_ptr,
    input wire [ 4:0] rd_ptr,
    input wire [31:0] fifo_head,
    input wire        frame_start,
    input wire [ 4:0] frame_count,
    input wire        keepalive_due,
    input wire        idle
);

    // verilog_format: off
    localparam [7:0]  K28_5      = 8'hBC;
    localparam [15:0] CRC_POLY   = 16'h1021;
    localparam [15:0] CRC_INIT   = 16'hFFFF;
    localparam [5:0]  FULL_LEVEL = 6'd32;
    localparam        MAX_HITS   = 16;

    localparam       WIRE_W        = 3;
    localparam [2:0] WIRE_IDLE     = 3'd0;
    localparam [2:0] WIRE_COUNTER  = 3'd1;
    localparam [2:0] WIRE_COUNT    = 3'd2;
    localparam [2:0] WIRE_HITS     = 3'd3;
    localparam [2:0] WIRE_CRC_HIGH = 3'd4;
    localparam [2:0] WIRE_CRC_LOW  = 3'd5;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Checker state
    // ------------------------------------------------------------------------
    reg  armed_q;
    reg  active_q;
    wire checking;

    initial begin
        armed_q = 1'b0;
    end

    always @(posedge clk) begin
        armed_q <= 1'b1;
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            active_q <= 1'b0;
        end else begin
            active_q <= 1'b1;
        end
    end

    assign checking = armed_q && (active_q === 1'b1);

    // ------------------------------------------------------------------------
    // CRC-16-CCITT, one byte, most significant bit first
    // ------------------------------------------------------------------------
    function automatic [15:0] crc_byte(input [15:0] crc_in, input [7:0] data);
        reg [15:0] crc;
        crc = crc_in;
        for (int bit_index = 7; bit_index >= 0; bit_index--) begin
            crc = {crc[14:0], 1'b0} ^ ((crc[15] ^ data[bit_index]) ? CRC_POLY : 16'h0000);
        end
        return crc;
    endfunction

    // ------------------------------------------------------------------------
    // Link parser
    // ------------------------------------------------------------------------
    // Follows the bytes on the wire and flags a wrong frame in the clock of
    // the offending byte.
    reg  [WIRE_W-1:0] wire_q;
    reg  [       4:0] wire_count_q;
    reg  [       6:0] wire_bytes_q;
    reg  [      15:0] wire_crc_q;
    reg  [       7:0] wire_counter_q;
    reg               wire_counter_known_q;
    reg               wire_error;
    reg  [WIRE_W-1:0] wire_d;
    reg  [       4:0] count_d;
    reg  [       6:0] bytes_d;
    reg  [      15:0] crc_d;
    wire              data_byte = !link_k;
    wire              comma = link_k && (link_data == K28_5);

    always @(*) begin
        wire_d     = wire_q;
        count_d    = wire_count_q;
        bytes_d    = wire_bytes_q;
        crc_d      = wire_crc_q;
        wire_error = 1'b0;
        case (wire_q)
            WIRE_IDLE: begin
                wire_error = !comma;
                wire_d     = WIRE_COUNTER;
            end
            WIRE_COUNTER: begin
                if (!comma) begin
                    wire_error = !data_byte || (wire_counter_known_q && link_data != wire_counter_q);
                    crc_d = crc_byte(CRC_INIT, link_data);
                    wire_d = WIRE_COUNT;
                end
            end
            WIRE_COUNT: begin
                wire_error = !data_byte || link_data[6:5] != 2'b00 || link_data[4:0] > MAX_HITS;
                count_d    = link_data[4:0];
                bytes_d    = 7'd0;
                crc_d      = crc_byte(wire_crc_q, link_data);
                wire_d     = (link_data[4:0] == 5'd0) ? WIRE_CRC_HIGH : WIRE_HITS;
            end
            WIRE_HITS: begin
                wire_error = !data_byte;
                bytes_d    = wire_bytes_q + 7'd1;
                crc_d      = crc_byte(wire_crc_q, link_data);
                if (bytes_d == {wire_count_q, 2'b00}) begin
                    wire_d = WIRE_CRC_HIGH;
                end
            end
            WIRE_CRC_HIGH: begin
                wire_error = !data_byte || link_data != wire_crc_q[15:8];
                wire_d     = WIRE_CRC_LOW;
            end
            WIRE_CRC_LOW: begin
                wire_error = !data_byte || link_data != wire_crc_q[7:0];
                wire_d     = WIRE_IDLE;
            end
            default: begin
                wire_error = 1'b1;
                wire_d     = WIRE_IDLE;
            end
        endcase
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            wire_q               <= WIRE_IDLE;
            wire_count_q         <= 5'd0;
            wire_bytes_q         <= 7'd0;
            wire_crc_q           <= CRC_INIT;
            wire_counter_q       <= 8'd0;
            wire_counter_known_q <= 1'b1;
        end else begin
            wire_q       <= wire_d;
            wire_count_q <= count_d;
            wire_bytes_q <= bytes_d;
            wire_crc_q   <= crc_d;
            if (wire_q == WIRE_COUNTER && data_byte) begin
                wire_counter_q       <= link_data + 8'd1;
                wire_counter_known_q <= 1'b1;
            end
        end
    end

    // Hits taken from the FIFO during the frame against its count byte
    reg [4:0] frame_pops_q;
    reg [4:0] frame_n_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            frame_pops_q <= 5'd0;
            frame_n_q    <= 5'd0;
        end else if (frame_start) begin
            frame_pops_q <= 5'd0;
            frame_n_q    <= frame_count;
        end else if (pop) begin
            frame_pops_q <= frame_pops_q + 5'd1;
        end
    end

    // Hits in the FIFO in entry order, and hits taken and not yet on the
    // link. The queue figures are copied to flops at every edge, so the
    // assertions sample them like any other state.
    reg     [31:0] entries                                                      [$];
    reg     [31:0] taken                                                        [$];
    reg     [23:0] wire_hit_q;
    reg            wire_in_order;
    reg     [31:0] entry_front_q;
    reg            entry_known_q;
    integer        entry_count_q;
    wire           pop_in_order = entry_known_q && (fifo_head == entry_front_q);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            entries.delete();
            taken.delete();
            wire_hit_q    <= 24'd0;
            wire_in_order <= 1'b1;
            entry_front_q <= 32'd0;
            entry_known_q <= 1'b0;
            entry_count_q <= 0;
        end else begin
            if (pop && entries.size() != 0) begin
                taken.push_back(entries.pop_front());
            end
            if (ts_reset_event) begin
                while (entries.size() > committed - {4'd0, pop}) begin
                    void'(entries.pop_back());
                end
            end
            if (push) begin
                entries.push_back(of_hit);
            end
            entry_count_q <= entries.size();
            entry_known_q <= (entries.size() != 0);
            entry_front_q <= (entries.size() != 0) ? entries[0] : 32'd0;
            wire_in_order <= 1'b1;
            if (wire_q == WIRE_HITS) begin
                wire_hit_q <= {wire_hit_q[15:0], link_data};
                if (bytes_d[1:0] == 2'd0) begin
                    wire_in_order <= (taken.size() != 0) && ({wire_hit_q, link_data} == taken[0]);
                    if (taken.size() != 0) begin
                        void'(taken.pop_front());
                    end
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Link stream
    // ------------------------------------------------------------------------
    a_link_frame :
    assert property (@(posedge clk) disable iff (!checking) !wire_error)
    else $error("link byte breaks the frame format, counter or CRC");

    a_frame_start_comma :
    assert property (@(posedge clk) disable iff (!checking)
        frame_start |-> comma && (wire_q == WIRE_IDLE || wire_q == WIRE_COUNTER))
    else $error("frame started on a byte other than an idle comma");

    a_link_hits :
    assert property (@(posedge clk) disable iff (!checking) wire_in_order)
    else $error("hit on the link differs from the next hit taken from the FIFO");

    a_link_known :
    assert property (@(posedge clk) disable iff (!checking) !$isunknown({link_k, link_data}))
    else $error("link byte unknown");

    a_count_byte :
    assert property (@(posedge clk) disable iff (!checking)
        wire_q == WIRE_COUNT |-> link_data[4:0] == frame_n_q)
    else $error("count byte differs from the hits committed at frame start");

    a_frame_hits :
    assert property (@(posedge clk) disable iff (!checking) frame_start |-> frame_pops_q == frame_n_q)
    else $error("frame ended with a hit count other than its count byte");

    a_pops_bound :
    assert property (@(posedge clk) disable iff (!checking) frame_pops_q <= frame_n_q)
    else $error("frame took more hits than its count byte");

    // ------------------------------------------------------------------------
    // Output FIFO
    // ------------------------------------------------------------------------
    a_no_overflow :
    assert property (@(posedge clk) disable iff (!checking) level <= FULL_LEVEL && (!push || level < FULL_LEVEL))
    else $error("output FIFO written while full");

    a_no_underflow :
    assert property (@(posedge clk) disable iff (!checking) pop |-> level != 6'd0 && committed != 5'd0)
    else $error("output FIFO read while empty");

    a_room_flag :
    assert property (@(posedge clk) disable iff (!checking) of_room == (level < FULL_LEVEL))
    else $error("of_room differs from the FIFO level");

    a_pop_in_order :
    assert property (@(posedge clk) disable iff (!checking) pop |-> pop_in_order)
    else $error("hit taken out of entry order");

    a_entries :
    assert property (@(posedge clk) disable iff (!checking) {26'd0, level} == entry_count_q)
    else $error("FIFO level differs from the hits entered and not taken or flushed");

    a_pointers :
    assert property (@(posedge clk) disable iff (!checking) (wr_ptr - rd_ptr) == level[4:0])
    else $error("FIFO pointers differ from the level");

    a_committed_held :
    assert property (@(posedge clk) disable iff (!checking) {1'b0, committed} <= level && committed <= MAX_HITS)
    else $error("more hits committed than held");

    a_no_hit_in_flush :
    assert property (@(posedge clk) disable iff (!checking) ts_reset_event |-> !of_valid)
    else $error("hit offered in the flush clock");

    a_empty_flag :
    assert property (@(posedge clk) disable iff (!checking) empty == (level == 6'd0))
    else $error("empty flag differs from the level");

    a_sent_event :
    assert property (@(posedge clk) disable iff (!checking) ##1 ev_sent == $past(pop))
    else $error("sent event differs from the hits taken");

    a_flush_count :
    assert property (@(posedge clk) disable iff (!checking) ##1 ev_out_flush == $past(
        ts_reset_event
    ) && out_flush_count == ($past(
        ts_reset_event
    ) ? $past(
        level
    ) - {1'b0, $past(
        committed
    )} : 6'd0))
    else $error("output flush count differs from the uncommitted hits");

    a_flush_keeps_frame :
    assert property (@(posedge clk) disable iff (!checking)
        ts_reset_event |=> level == {1'b0, $past(
        committed
    )} - {5'd0, $past(
        pop
    )})
    else $error("flush changed the hits of the frame on the wire");

    // ------------------------------------------------------------------------
    // Frame starts
    // ------------------------------------------------------------------------
    a_frame_size :
    assert property (@(posedge clk) disable iff (!checking)
        frame_start |-> frame_count <= cfg_frame_max && {1'b0, frame_count} <= level
            && (frame_count == cfg_frame_max || {1'b0, frame_count} == level))
    else $error("frame count is not min(level, FRAME_MAX)");

    a_start_when_ready :
    assert property (@(posedge clk) disable iff (!checking)
        idle && !ts_reset_event && (keepalive_due || level != 6'd0) |-> frame_start)
    else $error("frame not started with hits waiting or a keepalive due");

    a_no_start_in_event :
    assert property (@(posedge clk) disable iff (!checking) ts_reset_event |-> !frame_start)
    else $error("frame started in the TS_RESET event clock");

    // A keepalive held back by the event clock stays due, so it starts in
    // the next clock that is not an event clock. Only a new IDLE_FRAME can
    // withdraw it.
    a_keepalive_after_event :
    assert property (@(posedge clk) disable iff (!checking)
        idle && ts_reset_event && keepalive_due |=> idle && (keepalive_due || $changed(
        cfg_idle_frame
    )))
    else $error("keepalive due in the TS_RESET event clock was dropped");

    a_frame_event :
    assert property (@(posedge clk) disable iff (!checking) ##1 ev_frame == $past(frame_start))
    else $error("frame event differs from the frame starts");

    a_frame_epoch :
    assert property (@(posedge clk) disable iff (!checking)
        frame_start |-> ##2 wire_q == WIRE_COUNT && link_data[7] == $past(
        epoch, 2
    ))
    else $error("frame does not carry the epoch of its start");

endmodule

bind ahs_cdb_framer ahs_cdb_framer_chk u_chk (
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
    .empty          (empty),
    .push           (push),
    .pop            (pop),
    .level          (level_q),
    .committed      (committed_q),
    .wr_ptr         (wr_ptr_q),
    .rd_ptr         (rd_ptr_q),
    .fifo_head      (fifo_head),
    .frame_start    (frame_start),
    .frame_count    (frame_count),
    .keepalive_due  (keepalive_due),
    .idle           (state_q == STATE_IDLE)
);
