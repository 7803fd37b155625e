// ============================================================================
// ahs_slice_packer_chk.sv : slice packer stream and handshake checks
// ============================================================================
// The assertions sample rst_n in disable iff while the unit resets on it
// asynchronously; both uses are intended.
/* verilator lint_off SYNCASYNCNET */
module ahs_slice_packer_chk #(
    parameter BANKS = 4
) (
    input wire                clk,
    input wire                rst_n,
    input wire                desc_valid,
    input wire                desc_ready,
    input wire [        29:0] desc_seq,
    input wire [        29:0] desc_bucket,
    input wire [         7:0] desc_epoch,
    input wire [        31:0] desc_skipped,
    input wire [ BANKS*7-1:0] desc_count,
    input wire                desc_lost,
    input wire [   BANKS-1:0] lane_valid,
    input wire [BANKS*27-1:0] lane_entry,
    input wire [   BANKS-1:0] lane_ready,
    input wire                m_axis_tvalid,
    input wire                m_axis_tready,
    input wire [       255:0] m_axis_tdata,
    input wire [        31:0] m_axis_tkeep,
    input wire                m_axis_tlast,
    input wire [         1:0] m_axis_tuser,
    input wire [         2:0] beat_level,
    input wire [         2:0] beat_reserved,
    input wire [         2:0] desc_level,
    input wire [         2:0] partial_fill,
    input wire                trailer_capture
);

    localparam [1:0] BEAT_DATA = 2'd0;
    localparam [1:0] BEAT_HEADER = 2'd1;
    localparam [1:0] BEAT_TRAILER = 2'd2;

    wire beat_fire = m_axis_tvalid && m_axis_tready;
    wire is_header = (m_axis_tuser == BEAT_HEADER);
    wire is_data = (m_axis_tuser == BEAT_DATA);
    wire is_trail = (m_axis_tuser == BEAT_TRAILER);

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
    else $error("stream beat changed or withdrawn while waiting");

    a_axis_type :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_tvalid |-> (is_header || is_data || is_trail) && (m_axis_tlast == is_trail))
    else $error("illegal beat type or tlast");

    a_axis_keep_full :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_tvalid && !is_data |-> (m_axis_tkeep == 32'hFFFF_FFFF))
    else $error("header or trailer without full tkeep");

    // Data beat keep is whole words from word 0, and unused words are zero.
    logic keep_ok;
    always_comb begin
        keep_ok = (m_axis_tkeep[3:0] == 4'hF);
        for (int w = 0; w < 8; w++) begin
            if (m_axis_tkeep[4*w+:4] != {4{m_axis_tkeep[4*w]}}) keep_ok = 1'b0;
            if (w > 0 && m_axis_tkeep[4*w] && !m_axis_tkeep[4*w-4]) keep_ok = 1'b0;
            if (!m_axis_tkeep[4*w] && m_axis_tdata[32*w+:32] != 32'd0) keep_ok = 1'b0;
            if (m_axis_tkeep[4*w] && m_axis_tdata[32*w+:5] != 5'd0) keep_ok = 1'b0;
        end
    end

    a_axis_keep_data :
    assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && is_data |-> keep_ok)
    else $error("data beat tkeep or unused words wrong");

    // ------------------------------------------------------------------------
    // Slice order: header, data beats that match its count, trailer
    // ------------------------------------------------------------------------
    logic        in_slice;
    logic [15:0] slice_left;
    logic [29:0] slice_bucket;
    logic [ 7:0] slice_epoch;
    logic [ 3:0] beat_words;

    always_comb begin
        beat_words = 4'd0;
        for (int w = 0; w < 8; w++) beat_words = beat_words + {3'd0, m_axis_tkeep[4*w]};
    end

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            in_slice   <= 1'b0;
            slice_left <= 16'd0;
        end else if (beat_fire) begin
            if (is_header) begin
                in_slice     <= 1'b1;
                slice_left   <= m_axis_tdata[15:0];
                slice_bucket <= m_axis_tdata[61:32];
                slice_epoch  <= m_axis_tdata[23:16];
            end else if (is_trail) begin
                in_slice <= 1'b0;
            end else begin
                slice_left <= slice_left - {12'd0, beat_words};
            end
        end
    end

    a_order_header :
    assert property (@(posedge clk) disable iff (!rst_n) beat_fire && !in_slice |-> is_header)
    else $error("slice does not start with a header");

    a_order_inside :
    assert property (@(posedge clk) disable iff (!rst_n) beat_fire && in_slice |-> !is_header)
    else $error("header inside a slice");

    a_data_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        beat_fire && in_slice && is_data |->
            (slice_left != 16'd0) &&
            ((beat_words == 4'd8) ? (slice_left >= 16'd8) : (slice_left == {12'd0, beat_words})))
    else $error("data beats do not match the header count");

    a_trailer_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        beat_fire && in_slice && is_trail |->
            (slice_left == 16'd0) && (m_axis_tdata[253:224] == slice_bucket) &&
            (m_axis_tdata[23:16] == slice_epoch) && (m_axis_tdata[31:24] == 8'h5A))
    else $error("trailer early, or its bucket or epoch differs from the header");

    a_header_magic :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_tvalid && is_header |-> (m_axis_tdata[31:24] == 8'hA5))
    else $error("header magic wrong");

    // ------------------------------------------------------------------------
    // Descriptor and lane handshakes
    // ------------------------------------------------------------------------
    a_desc_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        desc_valid && !desc_ready |=> desc_valid && $stable(
        desc_seq
    ) && $stable(
        desc_bucket
    ) && $stable(
        desc_epoch
    ) && $stable(
        desc_skipped
    ) && $stable(
        desc_count
    ) && $stable(
        desc_lost
    ))
    else $error("descriptor changed or withdrawn while waiting");

    a_desc_ready_kept :
    assert property (@(posedge clk) disable iff (!rst_n) desc_ready && !desc_valid |=> desc_ready)
    else $error("desc_ready fell without a descriptor");

    genvar lane;
    generate
        for (lane = 0; lane < BANKS; lane = lane + 1) begin : g_lane
            a_lane_hold :
            assert property (@(posedge clk) disable iff (!rst_n)
                lane_valid[lane] && !lane_ready[lane] |=>
                    lane_valid[lane] && $stable(
                lane_entry[lane*27+:27]
            ))
            else $error("lane entry changed or withdrawn while waiting");
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Internal bounds
    // ------------------------------------------------------------------------
    a_beat_bounds :
    assert property (@(posedge clk) disable iff (!rst_n)
        (beat_level <= 3'd4) && (beat_reserved <= 3'd4) && (beat_level <= beat_reserved) &&
            (desc_level <= 3'd4))
    else $error("beat FIFO or reservation out of range");

    a_trailer_empty_acc :
    assert property (@(posedge clk) disable iff (!rst_n) trailer_capture |-> (partial_fill == 3'd0))
    else $error("trailer formed with hits still in the accumulator");

endmodule

bind ahs_slice_packer ahs_slice_packer_chk #(
    .BANKS(BANKS)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .desc_valid     (desc_valid),
    .desc_ready     (desc_ready),
    .desc_seq       (desc_seq),
    .desc_bucket    (desc_bucket),
    .desc_epoch     (desc_epoch),
    .desc_skipped   (desc_skipped),
    .desc_count     (desc_count),
    .desc_lost      (desc_lost),
    .lane_valid     (lane_valid),
    .lane_entry     (lane_entry),
    .lane_ready     (lane_ready),
    .m_axis_tvalid  (m_axis_tvalid),
    .m_axis_tready  (m_axis_tready),
    .m_axis_tdata   (m_axis_tdata),
    .m_axis_tkeep   (m_axis_tkeep),
    .m_axis_tlast   (m_axis_tlast),
    .m_axis_tuser   (m_axis_tuser),
    .beat_level     (beat_level),
    .beat_reserved  (beat_reserved),
    .desc_level     (desc_level),
    .partial_fill   (partial_fill),
    .trailer_capture(trailer_capture)
);
