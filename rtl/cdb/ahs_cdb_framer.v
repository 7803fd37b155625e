// ============================================================================
// ahs_cdb_framer.v : output FIFO and link frame generator
// ============================================================================
module ahs_cdb_framer (
    input wire clk,
    input wire rst_n,

    // matched hits from the buffer
    input  wire        of_valid,
    input  wire [31:0] of_hit,
    output wire        of_room,

    // settings and epoch
    input wire [ 4:0] cfg_frame_max,
    input wire [15:0] cfg_idle_frame,
    input wire        epoch,
    input wire        ts_reset_event,

    // link bytes
    output wire [7:0] link_data,
    output wire       link_k,

    // events and status
    output wire       ev_sent,
    output wire       ev_frame,
    output wire       ev_out_flush,
    output wire [5:0] out_flush_count,
    output wire       empty
);

    `include "ahs_defs.vh"
    `include "ahs_cdb_defs.vh"

    // ------------------------------------------------------------------------
    // Widths and states
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam OUT_DEPTH = AHS_CDB_OUT_DEPTH;
    localparam PTR_W     = $clog2(OUT_DEPTH);
    localparam LEVEL_W   = AHS_CDB_OUT_LEVEL_W;
    localparam HIT_W     = AHS_CDB_HIT_W;
    localparam COUNT_W   = AHS_HIT_COUNT_W;
    localparam IDLE_W    = AHS_CDB_IDLE_FRAME_W;

    localparam [LEVEL_W-1:0] FULL_LEVEL = OUT_DEPTH;
    localparam [IDLE_W-1:0]  IDLE_MAX   = {IDLE_W{1'b1}};

    localparam       STATE_W        = 3;
    localparam [2:0] STATE_IDLE     = 3'd0;
    localparam [2:0] STATE_COUNT    = 3'd1;
    localparam [2:0] STATE_HIT      = 3'd2;
    localparam [2:0] STATE_CRC_HIGH = 3'd3;
    localparam [2:0] STATE_CRC_LOW  = 3'd4;
    localparam [2:0] STATE_TAIL     = 3'd5;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // CRC-16-CCITT, one byte, most significant bit first
    // ------------------------------------------------------------------------
    function [15:0] crc_byte;
        input [15:0] crc_in;
        input [7:0] data;
        integer        bit_index;
        reg     [15:0] crc;
        begin
            crc = crc_in;
            for (bit_index = 7; bit_index >= 0; bit_index = bit_index - 1) begin
                crc = {crc[14:0], 1'b0} ^ ((crc[15] ^ data[bit_index]) ? AHS_CRC_POLY : 16'h0000);
            end
            crc_byte = crc;
        end
    endfunction

    // ------------------------------------------------------------------------
    // Output FIFO
    // ------------------------------------------------------------------------
    reg  [  PTR_W-1:0] wr_ptr_q;
    reg  [  PTR_W-1:0] rd_ptr_q;
    reg  [LEVEL_W-1:0] level_q;
    reg  [COUNT_W-1:0] committed_q;
    wire [  HIT_W-1:0] fifo_head;
    wire               push;
    wire               pop;

    assign of_room = (level_q != FULL_LEVEL);
    assign push    = of_valid && of_room;
    assign empty   = (level_q == {LEVEL_W{1'b0}});

    ahs_dc_ram #(
        .DEPTH(OUT_DEPTH),
        .WIDTH(HIT_W)
    ) u_fifo_ram (
        .wr_clk (clk),
        .wr_en  (push),
        .wr_addr(wr_ptr_q),
        .wr_data(of_hit),
        .rd_addr(rd_ptr_q),
        .rd_data(fifo_head)
    );

    // The hits of the frame on the link stay at TS_RESET. Every other hit
    // is of the old epoch and is flushed.
    wire [LEVEL_W-1:0] kept_level = {1'b0, committed_q};
    wire [LEVEL_W-1:0] flushed = level_q - kept_level;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            wr_ptr_q <= {PTR_W{1'b0}};
            rd_ptr_q <= {PTR_W{1'b0}};
            level_q  <= {LEVEL_W{1'b0}};
        end else begin
            if (pop) begin
                rd_ptr_q <= rd_ptr_q + 1'b1;
            end
            if (ts_reset_event) begin
                wr_ptr_q <= rd_ptr_q + committed_q;
                level_q  <= kept_level - {{(LEVEL_W - 1) {1'b0}}, pop};
            end else begin
                if (push) begin
                    wr_ptr_q <= wr_ptr_q + 1'b1;
                end
                level_q <= level_q + {{(LEVEL_W - 1) {1'b0}}, push} - {{(LEVEL_W - 1) {1'b0}}, pop};
            end
        end
    end

    // ------------------------------------------------------------------------
    // Keepalive timer
    // ------------------------------------------------------------------------
    // Clocks since the last frame start, held at its maximum
    reg  [IDLE_W-1:0] since_start_q;
    wire              frame_start;
    wire              keepalive_due;

    assign keepalive_due = (cfg_idle_frame != {IDLE_W{1'b0}}) && (since_start_q >= cfg_idle_frame);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            since_start_q <= {IDLE_W{1'b0}};
        end else if (frame_start) begin
            since_start_q <= {{(IDLE_W - 1) {1'b0}}, 1'b1};
        end else if (since_start_q != IDLE_MAX) begin
            since_start_q <= since_start_q + 1'b1;
        end
    end

    // ------------------------------------------------------------------------
    // Frame sequencer
    // ------------------------------------------------------------------------
    // The state names the byte chosen in this clock, which the link shows
    // in the next one. In STATE_IDLE the link shows a comma outside any
    // frame, and a frame that starts takes it as its own comma.
    reg  [STATE_W-1:0] state_q;
    reg  [COUNT_W-1:0] count_q;
    reg                epoch_q;
    reg  [        1:0] byte_index_q;
    reg  [        7:0] counter_q;
    reg  [       15:0] crc_q;

    reg  [STATE_W-1:0] state_d;
    reg  [        7:0] byte_d;
    reg                k_d;
    reg                crc_load;

    wire [COUNT_W-1:0] frame_count;
    wire               last_hit;
    wire [        7:0] count_byte;
    reg  [        7:0] hit_byte;

    assign frame_start = (state_q == STATE_IDLE) && !ts_reset_event && (!empty || keepalive_due);
    assign frame_count = (level_q < {1'b0, cfg_frame_max}) ? level_q[COUNT_W-1:0] : cfg_frame_max;
    assign last_hit    = (committed_q == {{(COUNT_W - 1) {1'b0}}, 1'b1});
    assign count_byte  = {epoch_q, 2'b00, count_q};
    assign pop         = (state_q == STATE_HIT) && (byte_index_q == 2'd3);

    // Hit bytes, most significant first
    always @(*) begin
        case (byte_index_q)
            2'd0:    hit_byte = fifo_head[31:24];
            2'd1:    hit_byte = fifo_head[23:16];
            2'd2:    hit_byte = fifo_head[15:8];
            default: hit_byte = fifo_head[7:0];
        endcase
    end

    always @(*) begin
        state_d  = state_q;
        byte_d   = AHS_K28_5;
        k_d      = 1'b1;
        crc_load = 1'b0;
        case (state_q)
            STATE_IDLE: begin
                if (frame_start) begin
                    byte_d   = counter_q;
                    k_d      = 1'b0;
                    crc_load = 1'b1;
                    state_d  = STATE_COUNT;
                end
            end
            STATE_COUNT: begin
                byte_d   = count_byte;
                k_d      = 1'b0;
                crc_load = 1'b1;
                state_d  = (count_q == {COUNT_W{1'b0}}) ? STATE_CRC_HIGH : STATE_HIT;
            end
            STATE_HIT: begin
                byte_d   = hit_byte;
                k_d      = 1'b0;
                crc_load = 1'b1;
                if (pop && last_hit) begin
                    state_d = STATE_CRC_HIGH;
                end
            end
            STATE_CRC_HIGH: begin
                byte_d  = crc_q[15:8];
                k_d     = 1'b0;
                state_d = STATE_CRC_LOW;
            end
            STATE_CRC_LOW: begin
                byte_d  = crc_q[7:0];
                k_d     = 1'b0;
                state_d = STATE_TAIL;
            end
            STATE_TAIL: begin
                state_d = STATE_IDLE;
            end
            default: begin
                state_d = STATE_IDLE;
            end
        endcase
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            state_q      <= STATE_IDLE;
            count_q      <= {COUNT_W{1'b0}};
            committed_q  <= {COUNT_W{1'b0}};
            epoch_q      <= 1'b0;
            byte_index_q <= 2'd0;
            counter_q    <= 8'd0;
            crc_q        <= AHS_CRC_INIT;
        end else begin
            state_q <= state_d;
            if (frame_start) begin
                count_q      <= frame_count;
                committed_q  <= frame_count;
                epoch_q      <= epoch;
                byte_index_q <= 2'd0;
                counter_q    <= counter_q + 1'b1;
            end
            if (state_q == STATE_HIT) begin
                byte_index_q <= byte_index_q + 1'b1;
            end
            if (pop) begin
                committed_q <= committed_q - 1'b1;
            end
            if (crc_load) begin
                crc_q <= crc_byte(frame_start ? AHS_CRC_INIT : crc_q, byte_d);
            end
        end
    end

    // ------------------------------------------------------------------------
    // Link output
    // ------------------------------------------------------------------------
    reg [7:0] link_data_q;
    reg       link_k_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            link_data_q <= AHS_K28_5;
            link_k_q    <= 1'b1;
        end else begin
            link_data_q <= byte_d;
            link_k_q    <= k_d;
        end
    end

    assign link_data = link_data_q;
    assign link_k    = link_k_q;

    // ------------------------------------------------------------------------
    // Events
    // ------------------------------------------------------------------------
    reg               ev_sent_q;
    reg               ev_frame_q;
    reg               ev_out_flush_q;
    reg [LEVEL_W-1:0] out_flush_count_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ev_sent_q         <= 1'b0;
            ev_frame_q        <= 1'b0;
            ev_out_flush_q    <= 1'b0;
            out_flush_count_q <= {LEVEL_W{1'b0}};
        end else begin
            ev_sent_q         <= pop;
            ev_frame_q        <= frame_start;
            ev_out_flush_q    <= ts_reset_event;
            out_flush_count_q <= ts_reset_event ? flushed : {LEVEL_W{1'b0}};
        end
    end

    assign ev_sent         = ev_sent_q;
    assign ev_frame        = ev_frame_q;
    assign ev_out_flush    = ev_out_flush_q;
    assign out_flush_count = out_flush_count_q;

endmodule
