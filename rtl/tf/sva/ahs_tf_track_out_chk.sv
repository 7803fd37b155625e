// ============================================================================
// ahs_tf_track_out_chk.sv : track stream, FIFO and packet checks
// ============================================================================
// The assertions sample rst_n in disable iff while the unit resets on it
// asynchronously; both uses are intended.
/* verilator lint_off SYNCASYNCNET */
module ahs_tf_track_out_chk #(
    parameter OUT_DEPTH = 64
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       out_credit,
    input wire                       m_axis_tvalid,
    input wire                       m_axis_tready,
    input wire [              255:0] m_axis_tdata,
    input wire [               31:0] m_axis_tkeep,
    input wire                       m_axis_tlast,
    input wire [                1:0] m_axis_tuser,
    input wire                       fifo_push,
    input wire                       fifo_pop,
    input wire [$clog2(OUT_DEPTH):0] fifo_level
);

    localparam PTR_W = $clog2(OUT_DEPTH);
    localparam [1:0] BEAT_DATA = 2'd0;
    localparam [1:0] BEAT_HEADER = 2'd1;
    localparam [1:0] BEAT_TRAILER = 2'd2;
    localparam [PTR_W:0] LEVEL_FULL = OUT_DEPTH;
    localparam [15:0] CNT_MAX = 16'hFFFF;

    wire beat_fire = m_axis_tvalid && m_axis_tready;
    wire is_header = (m_axis_tuser == BEAT_HEADER);
    wire is_track = (m_axis_tuser == BEAT_DATA);
    wire is_trailer = (m_axis_tuser == BEAT_TRAILER);

    // ------------------------------------------------------------------------
    // Stream handshake
    // ------------------------------------------------------------------------
    a_axis_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
        m_axis_tdata
    ) && $stable(
        m_axis_tkeep
    ) && $stable(
        m_axis_tlast
    ) && $stable(
        m_axis_tuser
    ))
    else $error("track beat changed or withdrawn while waiting");

    a_axis_type :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_tvalid |-> (is_header || is_track || is_trailer) && (m_axis_tlast == is_trailer)
            && (m_axis_tkeep == 32'hFFFF_FFFF))
    else $error("illegal beat type, tlast or tkeep");

    a_credit :
    assert property (@(posedge clk) disable iff (!rst_n) ##1 out_credit == $past(beat_fire))
    else $error("output credit does not match a beat sent");

    // ------------------------------------------------------------------------
    // FIFO
    // ------------------------------------------------------------------------
    a_fifo_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> fifo_level != LEVEL_FULL)
    else $error("output FIFO overflow");

    a_fifo_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> fifo_level != {(PTR_W + 1) {1'b0}})
    else $error("output FIFO underflow");

    a_fifo_occupancy :
    assert property (@(posedge clk) disable iff (!rst_n)
        {1'b0, fifo_level} + {{(PTR_W + 1) {1'b0}}, m_axis_tvalid} <= {1'b0, LEVEL_FULL})
    else $error("more beats held than OUT_DEPTH");

    // ------------------------------------------------------------------------
    // Packets: header, tracks, trailer with matching fields
    // ------------------------------------------------------------------------
    logic        in_packet;
    logic [ 7:0] packet_epoch;
    logic [29:0] packet_bucket;
    logic        packet_adjacent;
    logic [15:0] packet_tracks;
    logic [17:0] outcome_sum;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            in_packet     <= 1'b0;
            packet_tracks <= 16'd0;
        end else if (beat_fire) begin
            if (is_header) begin
                in_packet       <= 1'b1;
                packet_epoch    <= m_axis_tdata[23:16];
                packet_bucket   <= m_axis_tdata[61:32];
                packet_adjacent <= m_axis_tdata[0];
                packet_tracks   <= 16'd0;
            end else if (is_trailer) begin
                in_packet <= 1'b0;
            end else if (packet_tracks != CNT_MAX) begin
                packet_tracks <= packet_tracks + 16'd1;
            end
        end
    end

    assign outcome_sum = {2'b00, m_axis_tdata[15:0]} + {2'b00, m_axis_tdata[191:176]}
        + {2'b00, m_axis_tdata[207:192]} + {2'b00, m_axis_tdata[223:208]};

    a_packet_order :
    assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> (in_packet != is_header))
    else $error("header inside a packet, or track or trailer outside one");

    a_markers :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_tvalid && !is_track |-> m_axis_tdata[31:24] == (is_header ? 8'hB4 : 8'h4B))
    else $error("packet marker wrong");

    a_trailer_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_tvalid && is_trailer |-> (m_axis_tdata[23:16] == packet_epoch)
            && (m_axis_tdata[253:224] == packet_bucket) && (m_axis_tdata[57] == packet_adjacent))
    else $error("trailer epoch, bucket or adjacency differ from the header");

    a_trailer_tracks :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_tvalid && is_trailer |-> m_axis_tdata[15:0] == packet_tracks)
    else $error("trailer track count differs from the track beats sent");

    a_trailer_candidates :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_tvalid && is_trailer && (m_axis_tdata[159:144] != CNT_MAX) && (outcome_sum < 18'hFFFF)
            |-> outcome_sum == {2'b00, m_axis_tdata[159:144]})
    else $error("trailer candidates differ from tracks plus rejections");

endmodule

bind ahs_tf_track_out ahs_tf_track_out_chk #(
    .OUT_DEPTH(OUT_DEPTH)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .out_credit   (out_credit),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tkeep (m_axis_tkeep),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tuser (m_axis_tuser),
    .fifo_push    (fifo_push),
    .fifo_pop     (fifo_pop),
    .fifo_level   (fifo_level)
);
