// ============================================================================
// ahs_tf_track_out.v : track packets and output FIFO
// ============================================================================
module ahs_tf_track_out #(
    parameter OUT_DEPTH = 64
) (
    input wire clk,
    input wire rst_n,

    // fitted items
    input wire         fo_valid,
    input wire [  1:0] fo_kind,
    // bits 4:0 of each hit word are not sent
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [ 95:0] fo_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [  2:0] fo_prev,
    input wire [ 31:0] fo_kappa,
    input wire [ 31:0] fo_tanl,
    input wire [ 31:0] fo_dz,
    input wire [181:0] fo_step,

    // one credit per beat sent
    output reg out_credit,

    // track packets
    output reg          m_axis_tvalid,
    input  wire         m_axis_tready,
    output reg  [255:0] m_axis_tdata,
    output wire [ 31:0] m_axis_tkeep,
    output reg          m_axis_tlast,
    output reg  [  1:0] m_axis_tuser
);

    `include "ahs_tf_defs.vh"

    // ------------------------------------------------------------------------
    // Widths and entry fields
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam PTR_W   = $clog2(OUT_DEPTH);
    localparam HIT_W   = AHS_TF_WORD_W - AHS_TF_HIT_KEEP_LSB;
    localparam FIT_W   = AHS_TF_FIT_W;
    localparam CNT_W   = AHS_TF_CNT_W;
    localparam STEP_W  = AHS_TF_STEP_W;
    localparam TRACK_W = 3 * HIT_W + 3 + 3 * FIT_W;
    localparam BODY_W  = STEP_W;
    localparam ENTRY_W = 2 + BODY_W;

    localparam FLOP_BITS = 4096;
    localparam SLICE_W   = (FLOP_BITS / OUT_DEPTH < ENTRY_W) ? FLOP_BITS / OUT_DEPTH : ENTRY_W;
    localparam SLICES    = (ENTRY_W + SLICE_W - 1) / SLICE_W;

    // track entry
    localparam TR_HITS_LSB  = 0;
    localparam TR_PREV_LSB  = 3 * HIT_W;
    localparam TR_KAPPA_LSB = TR_PREV_LSB + 3;
    localparam TR_TANL_LSB  = TR_KAPPA_LSB + FIT_W;
    localparam TR_DZ_LSB    = TR_TANL_LSB + FIT_W;

    localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
    // verilog_format: on

    // ------------------------------------------------------------------------
    // FIFO write
    // ------------------------------------------------------------------------
    // A track keeps bits 31:5 of each hit word, a marker its step record.
    wire [TRACK_W-1:0] track_body;
    wire [ENTRY_W-1:0] entry_in;
    reg  [  PTR_W-1:0] wr_ptr;
    reg  [  PTR_W-1:0] rd_ptr;
    reg  [    PTR_W:0] fifo_level;
    wire [ENTRY_W-1:0] entry_out;
    wire               fifo_push = fo_valid;
    wire               fifo_pop;

    assign track_body = {
        fo_dz,
        fo_tanl,
        fo_kappa,
        fo_prev,
        fo_word[2*AHS_TF_WORD_W+AHS_TF_HIT_KEEP_LSB+:HIT_W],
        fo_word[AHS_TF_WORD_W+AHS_TF_HIT_KEEP_LSB+:HIT_W],
        fo_word[AHS_TF_HIT_KEEP_LSB+:HIT_W]
    };

    assign entry_in = (fo_kind == AHS_TF_KIND_TRACK) ? {fo_kind, {(BODY_W - TRACK_W) {1'b0}}, track_body}
        : {fo_kind, fo_step};

    // The entry is stored in column slices of at most FLOP_BITS bits each,
    // the largest flop array that synthesis takes as one memory.
    genvar slice;

    generate
        for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
            localparam LSB = slice * SLICE_W;
            localparam WIDTH = (ENTRY_W - LSB < SLICE_W) ? ENTRY_W - LSB : SLICE_W;

            ahs_dc_ram #(
                .DEPTH(OUT_DEPTH),
                .WIDTH(WIDTH)
            ) u_fifo_ram (
                .wr_clk (clk),
                .wr_en  (fifo_push),
                .wr_addr(wr_ptr),
                .wr_data(entry_in[LSB+:WIDTH]),
                .rd_addr(rd_ptr),
                .rd_data(entry_out[LSB+:WIDTH])
            );
        end
    endgenerate

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            wr_ptr     <= {PTR_W{1'b0}};
            rd_ptr     <= {PTR_W{1'b0}};
            fifo_level <= {(PTR_W + 1) {1'b0}};
        end else begin
            if (fifo_push) begin
                wr_ptr <= wr_ptr + 1'b1;
            end
            if (fifo_pop) begin
                rd_ptr <= rd_ptr + 1'b1;
            end
            if (fifo_push && !fifo_pop) begin
                fifo_level <= fifo_level + 1'b1;
            end else if (fifo_pop && !fifo_push) begin
                fifo_level <= fifo_level - 1'b1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Packet state from the beats loaded
    // ------------------------------------------------------------------------
    // The header's epoch, bucket and adjacency and the track count are taken
    // as beats enter the output register, so a waiting trailer never changes.
    wire [1:0] head_kind = entry_out[ENTRY_W-1-:2];
    wire [BODY_W-1:0] head_body = entry_out[BODY_W-1:0];
    wire beat_load = (fifo_level != {(PTR_W + 1) {1'b0}}) && (!m_axis_tvalid || m_axis_tready);
    reg [AHS_TF_EPOCH_W-1:0] packet_epoch;
    reg [AHS_TF_BUCKET_W-1:0] packet_bucket;
    reg packet_adjacent;
    reg [CNT_W-1:0] packet_tracks;

    assign fifo_pop = beat_load;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            packet_epoch    <= {AHS_TF_EPOCH_W{1'b0}};
            packet_bucket   <= {AHS_TF_BUCKET_W{1'b0}};
            packet_adjacent <= 1'b0;
            packet_tracks   <= {CNT_W{1'b0}};
        end else if (beat_load) begin
            if (head_kind == AHS_TF_KIND_HEADER) begin
                packet_epoch    <= head_body[AHS_TF_SH_EPOCH_LSB+:AHS_TF_EPOCH_W];
                packet_bucket   <= head_body[AHS_TF_SH_BUCKET_LSB+:AHS_TF_BUCKET_W];
                packet_adjacent <= head_body[AHS_TF_SH_ADJ_BIT];
                packet_tracks   <= {CNT_W{1'b0}};
            end else if (head_kind == AHS_TF_KIND_TRACK && packet_tracks != CNT_MAX) begin
                packet_tracks <= packet_tracks + 1'b1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Beat assembly
    // ------------------------------------------------------------------------
    reg [AHS_TF_DATA_W-1:0] beat_data;
    reg [AHS_TF_USER_W-1:0] beat_user;

    always @(*) begin
        beat_data = {AHS_TF_DATA_W{1'b0}};
        case (head_kind)
            AHS_TF_KIND_HEADER: begin
                beat_user = AHS_TF_BEAT_HEADER;
                beat_data[AHS_TF_MARK_LSB+:8] = AHS_TF_OUT_HDR_MARK;
                beat_data[AHS_TF_EPOCH_LSB+:AHS_TF_EPOCH_W] = head_body[AHS_TF_SH_EPOCH_LSB+:AHS_TF_EPOCH_W];
                beat_data[0] = head_body[AHS_TF_SH_ADJ_BIT];
                beat_data[32+:AHS_TF_BUCKET_W] = head_body[AHS_TF_SH_BUCKET_LSB+:AHS_TF_BUCKET_W];
                beat_data[64+:AHS_TF_SKIP_W] = head_body[AHS_TF_SH_SKIP_LSB+:AHS_TF_SKIP_W];
                beat_data[96+:AHS_TF_SEQ_W] = head_body[AHS_TF_SH_SEQ_LSB+:AHS_TF_SEQ_W];
            end
            AHS_TF_KIND_TRAILER: begin
                beat_user = AHS_TF_BEAT_TRAILER;
                beat_data[AHS_TF_MARK_LSB+:8] = AHS_TF_OUT_TRL_MARK;
                beat_data[AHS_TF_EPOCH_LSB+:AHS_TF_EPOCH_W] = packet_epoch;
                beat_data[0+:CNT_W] = packet_tracks;
                beat_data[32+:AHS_TF_TAKEN_W] = head_body[AHS_TF_ST_TAKEN_IN_LSB+:AHS_TF_TAKEN_W];
                beat_data[40+:AHS_TF_TAKEN_W] = head_body[AHS_TF_ST_TAKEN_MD_LSB+:AHS_TF_TAKEN_W];
                beat_data[48+:AHS_TF_TAKEN_W] = head_body[AHS_TF_ST_TAKEN_OT_LSB+:AHS_TF_TAKEN_W];
                beat_data[56] = head_body[AHS_TF_ST_LOST_BIT];
                beat_data[57] = packet_adjacent;
                beat_data[64+:CNT_W] = head_body[AHS_TF_ST_DROP_IN_LSB+:CNT_W];
                beat_data[80+:CNT_W] = head_body[AHS_TF_ST_DROP_MD_LSB+:CNT_W];
                beat_data[96+:CNT_W] = head_body[AHS_TF_ST_DROP_OT_LSB+:CNT_W];
                beat_data[112+:CNT_W] = head_body[AHS_TF_ST_UNUSED_LSB+:CNT_W];
                beat_data[128+:CNT_W] = head_body[AHS_TF_ST_SEEDS_LSB+:CNT_W];
                beat_data[144+:CNT_W] = head_body[AHS_TF_ST_CANDS_LSB+:CNT_W];
                beat_data[160+:CNT_W] = head_body[AHS_TF_ST_CAP_LSB+:CNT_W];
                beat_data[176+:CNT_W] = head_body[AHS_TF_ST_REJ_K_LSB+:CNT_W];
                beat_data[192+:CNT_W] = head_body[AHS_TF_ST_REJ_DZ_LSB+:CNT_W];
                beat_data[208+:CNT_W] = head_body[AHS_TF_ST_REJ_Q_LSB+:CNT_W];
                beat_data[224+:AHS_TF_BUCKET_W] = packet_bucket;
            end
            default: begin
                beat_user = AHS_TF_BEAT_DATA;
                beat_data[AHS_TF_HIT_KEEP_LSB+:HIT_W] = head_body[TR_HITS_LSB+:HIT_W];
                beat_data[32+AHS_TF_HIT_KEEP_LSB+:HIT_W] = head_body[TR_HITS_LSB+HIT_W+:HIT_W];
                beat_data[64+AHS_TF_HIT_KEEP_LSB+:HIT_W] = head_body[TR_HITS_LSB+2*HIT_W+:HIT_W];
                beat_data[96+:3] = head_body[TR_PREV_LSB+:3];
                beat_data[128+:FIT_W] = head_body[TR_KAPPA_LSB+:FIT_W];
                beat_data[160+:FIT_W] = head_body[TR_TANL_LSB+:FIT_W];
                beat_data[192+:FIT_W] = head_body[TR_DZ_LSB+:FIT_W];
            end
        endcase
    end

    // ------------------------------------------------------------------------
    // Output register
    // ------------------------------------------------------------------------
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            m_axis_tvalid <= 1'b0;
            m_axis_tlast  <= 1'b0;
            m_axis_tuser  <= AHS_TF_BEAT_DATA;
            out_credit    <= 1'b0;
        end else begin
            if (beat_load) begin
                m_axis_tvalid <= 1'b1;
                m_axis_tlast  <= (head_kind == AHS_TF_KIND_TRAILER);
                m_axis_tuser  <= beat_user;
            end else if (m_axis_tready) begin
                m_axis_tvalid <= 1'b0;
            end
            out_credit <= m_axis_tvalid && m_axis_tready;
        end
    end

    always @(posedge clk) begin
        if (beat_load) begin
            m_axis_tdata <= beat_data;
        end
    end

    assign m_axis_tkeep = {AHS_TF_KEEP_W{1'b1}};

endmodule
