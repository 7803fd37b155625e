// ============================================================================
// ahs_tf_geom.v : geometry table and hit position lanes
// ============================================================================
module ahs_tf_geom #(
    parameter LINKS = 12
) (
    input  wire        clk,
    input  wire        rst_n,
    // table access
    input  wire        geo_wr_en,
    input  wire [ 3:0] geo_wr_link,
    input  wire [ 2:0] geo_wr_index,
    input  wire [31:0] geo_wr_data,
    input  wire [ 3:0] geo_wr_strb,
    input  wire [ 3:0] geo_rd_link,
    input  wire [ 2:0] geo_rd_index,
    output wire [31:0] geo_rd_data,
    // hits and slice events from the receiver
    input  wire [ 1:0] rx_hit_valid,
    input  wire [63:0] rx_hit_word,
    input  wire        rx_start,
    input  wire [ 7:0] rx_start_epoch,
    input  wire [29:0] rx_start_bucket,
    input  wire [31:0] rx_start_skipped,
    input  wire [29:0] rx_start_seq,
    input  wire        rx_start_adjacent,
    input  wire        rx_commit,
    input  wire        rx_commit_lost,
    input  wire        rx_discard,
    // positioned hits and slice events to the store
    output wire [ 1:0] gh_valid,
    output wire [ 3:0] gh_layer,
    output wire [31:0] gh_x,
    output wire [31:0] gh_y,
    output wire [31:0] gh_z,
    output wire [31:0] gh_phi,
    output wire [63:0] gh_word,
    output wire [ 1:0] gh_unused,
    output wire        gs_start,
    output wire [ 7:0] gs_start_epoch,
    output wire [29:0] gs_start_bucket,
    output wire [31:0] gs_start_skipped,
    output wire [29:0] gs_start_seq,
    output wire        gs_start_adjacent,
    output wire        gs_commit,
    output wire        gs_commit_lost,
    output wire        gs_discard
);

    `include "ahs_tf_defs.vh"

    // ------------------------------------------------------------------------
    // Local sizes
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam LANES     = 2;
    localparam FIELD_W   = 16;
    localparam PIXEL_W   = AHS_TF_PIXEL_W;
    localparam WIDE_W    = FIELD_W + AHS_TF_STEP_FRAC;
    localparam COORDS    = 4;
    localparam COORD_X   = 0;
    localparam COORD_Y   = 1;
    localparam COORD_Z   = 2;
    localparam COORD_PHI = 3;
    localparam EVENT_W   = AHS_TF_EPOCH_W + AHS_TF_BUCKET_W + AHS_TF_SKIP_W + AHS_TF_SEQ_W + 1;
    // verilog_format: on

    // The lanes below are written for two register stages.
    localparam integer STAGES = AHS_TF_GEOM_STAGES;

    // ------------------------------------------------------------------------
    // Geometry table
    // ------------------------------------------------------------------------
    reg  [AHS_TF_LAYER_W*LINKS-1:0] layer_q;
    reg  [       FIELD_W*LINKS-1:0] x0_q;
    reg  [       FIELD_W*LINKS-1:0] y0_q;
    reg  [       FIELD_W*LINKS-1:0] z0_q;
    reg  [       FIELD_W*LINKS-1:0] ux_q;
    reg  [       FIELD_W*LINKS-1:0] uy_q;
    reg  [       FIELD_W*LINKS-1:0] vz_q;
    reg  [       FIELD_W*LINKS-1:0] phi0_q;
    reg  [       FIELD_W*LINKS-1:0] dphi_q;
    wire [             FIELD_W-1:0] wr_low;
    wire [             FIELD_W-1:0] wr_high;
    wire [             FIELD_W-1:0] wr_mask_low;
    wire [             FIELD_W-1:0] wr_mask_high;

    assign wr_mask_low  = {{8{geo_wr_strb[1]}}, {8{geo_wr_strb[0]}}};
    assign wr_mask_high = {{8{geo_wr_strb[3]}}, {8{geo_wr_strb[2]}}};
    assign wr_low       = geo_wr_data[FIELD_W-1:0];
    assign wr_high      = geo_wr_data[2*FIELD_W-1:FIELD_W];

    genvar link;
    generate
        for (link = 0; link < LINKS; link = link + 1) begin : g_entry
            wire sel = geo_wr_en && (geo_wr_link == link);

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    layer_q[link*AHS_TF_LAYER_W+:AHS_TF_LAYER_W] <= AHS_TF_LAYER_UNUSED;
                    x0_q[link*FIELD_W+:FIELD_W]                  <= {FIELD_W{1'b0}};
                    y0_q[link*FIELD_W+:FIELD_W]                  <= {FIELD_W{1'b0}};
                    z0_q[link*FIELD_W+:FIELD_W]                  <= {FIELD_W{1'b0}};
                    ux_q[link*FIELD_W+:FIELD_W]                  <= {FIELD_W{1'b0}};
                    uy_q[link*FIELD_W+:FIELD_W]                  <= {FIELD_W{1'b0}};
                    vz_q[link*FIELD_W+:FIELD_W]                  <= {FIELD_W{1'b0}};
                    phi0_q[link*FIELD_W+:FIELD_W]                <= {FIELD_W{1'b0}};
                    dphi_q[link*FIELD_W+:FIELD_W]                <= {FIELD_W{1'b0}};
                end else if (sel) begin
                    case (geo_wr_index)
                        AHS_TF_GEO_LAYER: begin
                            if (geo_wr_strb[0]) begin
                                layer_q[link*AHS_TF_LAYER_W+:AHS_TF_LAYER_W] <=
                                    geo_wr_data[AHS_TF_LAYER_W-1:0];
                            end
                        end
                        AHS_TF_GEO_X0: begin
                            x0_q[link*FIELD_W+:FIELD_W] <=
                                (x0_q[link*FIELD_W+:FIELD_W] & ~wr_mask_low) | (wr_low & wr_mask_low);
                        end
                        AHS_TF_GEO_Y0: begin
                            y0_q[link*FIELD_W+:FIELD_W] <=
                                (y0_q[link*FIELD_W+:FIELD_W] & ~wr_mask_low) | (wr_low & wr_mask_low);
                        end
                        AHS_TF_GEO_Z0: begin
                            z0_q[link*FIELD_W+:FIELD_W] <=
                                (z0_q[link*FIELD_W+:FIELD_W] & ~wr_mask_low) | (wr_low & wr_mask_low);
                        end
                        AHS_TF_GEO_UX: begin
                            ux_q[link*FIELD_W+:FIELD_W] <=
                                (ux_q[link*FIELD_W+:FIELD_W] & ~wr_mask_low) | (wr_low & wr_mask_low);
                        end
                        AHS_TF_GEO_UY: begin
                            uy_q[link*FIELD_W+:FIELD_W] <=
                                (uy_q[link*FIELD_W+:FIELD_W] & ~wr_mask_low) | (wr_low & wr_mask_low);
                        end
                        AHS_TF_GEO_VZ: begin
                            vz_q[link*FIELD_W+:FIELD_W] <=
                                (vz_q[link*FIELD_W+:FIELD_W] & ~wr_mask_low) | (wr_low & wr_mask_low);
                        end
                        default: begin
                            phi0_q[link*FIELD_W+:FIELD_W] <=
                                (phi0_q[link*FIELD_W+:FIELD_W] & ~wr_mask_low) | (wr_low & wr_mask_low);
                            dphi_q[link*FIELD_W+:FIELD_W] <=
                                (dphi_q[link*FIELD_W+:FIELD_W] & ~wr_mask_high) | (wr_high & wr_mask_high);
                        end
                    endcase
                end
            end
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Table read
    // ------------------------------------------------------------------------
    reg     [AHS_TF_WORD_W-1:0] rd_value;

    integer                     entry;

    always @(*) begin
        rd_value = {AHS_TF_WORD_W{1'b0}};
        for (entry = 0; entry < LINKS; entry = entry + 1) begin
            if (geo_rd_link == entry[AHS_TF_LINK_W-1:0]) begin
                case (geo_rd_index)
                    AHS_TF_GEO_LAYER:
                    rd_value[AHS_TF_LAYER_W-1:0] = layer_q[entry*AHS_TF_LAYER_W+:AHS_TF_LAYER_W];
                    AHS_TF_GEO_X0: rd_value[FIELD_W-1:0] = x0_q[entry*FIELD_W+:FIELD_W];
                    AHS_TF_GEO_Y0: rd_value[FIELD_W-1:0] = y0_q[entry*FIELD_W+:FIELD_W];
                    AHS_TF_GEO_Z0: rd_value[FIELD_W-1:0] = z0_q[entry*FIELD_W+:FIELD_W];
                    AHS_TF_GEO_UX: rd_value[FIELD_W-1:0] = ux_q[entry*FIELD_W+:FIELD_W];
                    AHS_TF_GEO_UY: rd_value[FIELD_W-1:0] = uy_q[entry*FIELD_W+:FIELD_W];
                    AHS_TF_GEO_VZ: rd_value[FIELD_W-1:0] = vz_q[entry*FIELD_W+:FIELD_W];
                    default:
                    rd_value = {dphi_q[entry*FIELD_W+:FIELD_W], phi0_q[entry*FIELD_W+:FIELD_W]};
                endcase
            end
        end
    end

    assign geo_rd_data = rd_value;

    // ------------------------------------------------------------------------
    // Position lanes
    // ------------------------------------------------------------------------
    // Stage 1 looks up the entry, stage 2 multiplies and adds the offset at
    // full width and keeps bits 23:8, so the floor of the position formula
    // is exact. The lookup and the product are kept in separate clocks.
    reg [               LANES-1:0] hit_valid_s1;
    reg [               LANES-1:0] hit_unused_s1;
    reg [ LANES*AHS_TF_WORD_W-1:0] hit_word_s1;
    reg [LANES*AHS_TF_LAYER_W-1:0] hit_layer_s1;
    reg [LANES*COORDS*FIELD_W-1:0] base_s1;
    reg [LANES*COORDS*FIELD_W-1:0] step_s1;
    reg [LANES*COORDS*PIXEL_W-1:0] pixel_s1;

    reg [               LANES-1:0] hit_valid_s2;
    reg [               LANES-1:0] hit_unused_s2;
    reg [ LANES*AHS_TF_WORD_W-1:0] hit_word_s2;
    reg [LANES*AHS_TF_LAYER_W-1:0] hit_layer_s2;
    reg [LANES*COORDS*FIELD_W-1:0] coord_s2;

    genvar lane;
    genvar coord;
    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
            wire    [ AHS_TF_WORD_W-1:0] word = rx_hit_word[lane*AHS_TF_WORD_W+:AHS_TF_WORD_W];
            wire    [ AHS_TF_LINK_W-1:0] hit_link = word[AHS_TF_LINK_LSB+:AHS_TF_LINK_W];
            reg     [AHS_TF_LAYER_W-1:0] layer;
            reg     [COORDS*FIELD_W-1:0] base;
            reg     [COORDS*FIELD_W-1:0] step;
            wire                         used;

            integer                      index;

            // Links at or beyond LINKS read as unused entries.
            always @(*) begin
                layer = AHS_TF_LAYER_UNUSED;
                base  = {(COORDS * FIELD_W) {1'b0}};
                step  = {(COORDS * FIELD_W) {1'b0}};
                for (index = 0; index < LINKS; index = index + 1) begin
                    if (hit_link == index[AHS_TF_LINK_W-1:0]) begin
                        layer = layer_q[index*AHS_TF_LAYER_W+:AHS_TF_LAYER_W];
                        base = {
                            phi0_q[index*FIELD_W+:FIELD_W],
                            z0_q[index*FIELD_W+:FIELD_W],
                            y0_q[index*FIELD_W+:FIELD_W],
                            x0_q[index*FIELD_W+:FIELD_W]
                        };
                        step = {
                            dphi_q[index*FIELD_W+:FIELD_W],
                            vz_q[index*FIELD_W+:FIELD_W],
                            uy_q[index*FIELD_W+:FIELD_W],
                            ux_q[index*FIELD_W+:FIELD_W]
                        };
                    end
                end
            end

            assign used = (layer != AHS_TF_LAYER_UNUSED);

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    hit_valid_s1[lane]  <= 1'b0;
                    hit_unused_s1[lane] <= 1'b0;
                    hit_valid_s2[lane]  <= 1'b0;
                    hit_unused_s2[lane] <= 1'b0;
                end else begin
                    hit_valid_s1[lane]  <= rx_hit_valid[lane] && used;
                    hit_unused_s1[lane] <= rx_hit_valid[lane] && !used;
                    hit_valid_s2[lane]  <= hit_valid_s1[lane];
                    hit_unused_s2[lane] <= hit_unused_s1[lane];
                end
            end

            always @(posedge clk) begin
                if (rx_hit_valid[lane]) begin
                    hit_word_s1[lane*AHS_TF_WORD_W+:AHS_TF_WORD_W]    <= word;
                    hit_layer_s1[lane*AHS_TF_LAYER_W+:AHS_TF_LAYER_W] <= layer;
                end
                if (hit_valid_s1[lane] || hit_unused_s1[lane]) begin
                    hit_word_s2[lane*AHS_TF_WORD_W+:AHS_TF_WORD_W] <=
                        hit_word_s1[lane*AHS_TF_WORD_W+:AHS_TF_WORD_W];
                end
                if (hit_valid_s1[lane]) begin
                    hit_layer_s2[lane*AHS_TF_LAYER_W+:AHS_TF_LAYER_W] <=
                        hit_layer_s1[lane*AHS_TF_LAYER_W+:AHS_TF_LAYER_W];
                end
            end

            for (coord = 0; coord < COORDS; coord = coord + 1) begin : g_coord
                localparam SLOT = lane * COORDS + coord;

                wire [WIDE_W-1:0] step_wide;
                reg [PIXEL_W*WIDE_W-1:0] rows;
                wire [WIDE_W-1:0] sum;

                integer row;

                // Each coordinate keeps its own copy of the pixel index, so
                // that the product rows see a small fanout.
                wire        [  PIXEL_W-1:0] pixel = (coord == COORD_Z) ? word[AHS_TF_ROW_LSB+:PIXEL_W] :
                    word[AHS_TF_COL_LSB+:PIXEL_W];

                always @(posedge clk) begin
                    if (rx_hit_valid[lane]) begin
                        base_s1[SLOT*FIELD_W+:FIELD_W]  <= base[coord*FIELD_W+:FIELD_W];
                        step_s1[SLOT*FIELD_W+:FIELD_W]  <= step[coord*FIELD_W+:FIELD_W];
                        pixel_s1[SLOT*PIXEL_W+:PIXEL_W] <= pixel;
                    end
                end

                // The unsigned pixel index times the signed step is written as
                // one shifted row per pixel bit, so that the rows and the
                // offset share one adder tree with a single carry chain.
                assign step_wide = {
                    {(WIDE_W - FIELD_W) {step_s1[SLOT*FIELD_W+FIELD_W-1]}},
                    step_s1[SLOT*FIELD_W+:FIELD_W]
                };

                always @(*) begin
                    rows = {(PIXEL_W * WIDE_W) {1'b0}};
                    for (row = 0; row < PIXEL_W; row = row + 1) begin
                        if (pixel_s1[SLOT*PIXEL_W+row]) begin
                            rows[row*WIDE_W+:WIDE_W] = step_wide << row;
                        end
                    end
                end

                assign sum = {base_s1[SLOT*FIELD_W+:FIELD_W], {AHS_TF_STEP_FRAC{1'b0}}} +
                    rows[0*WIDE_W+:WIDE_W] + rows[1*WIDE_W+:WIDE_W] + rows[2*WIDE_W+:WIDE_W] +
                    rows[3*WIDE_W+:WIDE_W] + rows[4*WIDE_W+:WIDE_W] + rows[5*WIDE_W+:WIDE_W] +
                    rows[6*WIDE_W+:WIDE_W] + rows[7*WIDE_W+:WIDE_W];

                always @(posedge clk) begin
                    if (hit_valid_s1[lane]) begin
                        coord_s2[SLOT*FIELD_W+:FIELD_W] <= sum[AHS_TF_STEP_FRAC+:FIELD_W];
                    end
                end

                wire unused_bits = ^sum[AHS_TF_STEP_FRAC-1:0];
            end

            assign gh_x[lane*FIELD_W+:FIELD_W] = coord_s2[(lane*COORDS+COORD_X)*FIELD_W+:FIELD_W];
            assign gh_y[lane*FIELD_W+:FIELD_W] = coord_s2[(lane*COORDS+COORD_Y)*FIELD_W+:FIELD_W];
            assign gh_z[lane*FIELD_W+:FIELD_W] = coord_s2[(lane*COORDS+COORD_Z)*FIELD_W+:FIELD_W];
            assign gh_phi[lane*FIELD_W+:FIELD_W] = coord_s2[(lane*COORDS+COORD_PHI)*FIELD_W+:FIELD_W];
        end
    endgenerate

    assign gh_valid  = hit_valid_s2;
    assign gh_unused = hit_unused_s2;
    assign gh_word   = hit_word_s2;
    assign gh_layer  = hit_layer_s2;

    // ------------------------------------------------------------------------
    // Slice events
    // ------------------------------------------------------------------------
    // Events keep their place among the hits, STAGES clocks later.
    reg [STAGES-1:0] start_q;
    reg [STAGES-1:0] commit_q;
    reg [STAGES-1:0] discard_q;
    reg [STAGES-1:0] lost_q;
    reg [EVENT_W-1:0] event_fields_q[0:STAGES-1];

    integer stage;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            start_q   <= {STAGES{1'b0}};
            commit_q  <= {STAGES{1'b0}};
            discard_q <= {STAGES{1'b0}};
            lost_q    <= {STAGES{1'b0}};
        end else begin
            start_q   <= {start_q[STAGES-2:0], rx_start};
            commit_q  <= {commit_q[STAGES-2:0], rx_commit};
            discard_q <= {discard_q[STAGES-2:0], rx_discard};
            lost_q    <= {lost_q[STAGES-2:0], rx_commit && rx_commit_lost};
        end
    end

    always @(posedge clk) begin
        if (rx_start) begin
            event_fields_q[0] <= {
                rx_start_adjacent, rx_start_seq, rx_start_skipped, rx_start_bucket, rx_start_epoch
            };
        end
        for (stage = 1; stage < STAGES; stage = stage + 1) begin
            if (start_q[stage-1]) begin
                event_fields_q[stage] <= event_fields_q[stage-1];
            end
        end
    end

    assign gs_start = start_q[STAGES-1];
    assign gs_commit = commit_q[STAGES-1];
    assign gs_commit_lost = lost_q[STAGES-1];
    assign gs_discard = discard_q[STAGES-1];
    assign {gs_start_adjacent, gs_start_seq, gs_start_skipped, gs_start_bucket, gs_start_epoch} =
        event_fields_q[STAGES-1];

endmodule
