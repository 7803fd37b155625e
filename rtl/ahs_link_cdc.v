// ============================================================================
// ahs_link_cdc.v : link to sort FIFO with commit and rollback
// ============================================================================
module ahs_link_cdc #(
    parameter DEPTH = 64,
    parameter WIDTH = 35
) (
    // link side
    input  wire             wr_clk,
    input  wire             wr_hold,
    input  wire             wr_clear,
    input  wire             wr_push,
    input  wire [WIDTH-1:0] wr_data,
    input  wire             wr_commit,
    input  wire             wr_rollback,
    output wire             wr_full,

    // sort side
    input  wire             rd_clk,
    input  wire             rd_hold,
    input  wire             rd_clear,
    output wire             rd_valid,
    output wire [WIDTH-1:0] rd_data,
    input  wire             rd_ready
);

    localparam ADDR_W = $clog2(DEPTH);
    localparam PTR_W = ADDR_W + 1;

    // Pointers and their synchronizers are crossing state. They have no
    // asynchronous reset and are cleared only by wr_clear and rd_clear,
    // which the crossing handshake raises while the other half holds.

    // ------------------------------------------------------------------------
    // Gray code
    // ------------------------------------------------------------------------
    function automatic [PTR_W-1:0] bin_to_gray;
        input [PTR_W-1:0] bin;
        begin
            bin_to_gray = bin ^ (bin >> 1);
        end
    endfunction

    function automatic [PTR_W-1:0] gray_to_bin;
        input [PTR_W-1:0] gray;
        integer bit_index;
        begin
            gray_to_bin[PTR_W-1] = gray[PTR_W-1];
            for (bit_index = PTR_W - 2; bit_index >= 0; bit_index = bit_index - 1) begin
                gray_to_bin[bit_index] = gray_to_bin[bit_index+1] ^ gray[bit_index];
            end
        end
    endfunction

    // ------------------------------------------------------------------------
    // Write side
    // ------------------------------------------------------------------------
    reg  [PTR_W-1:0] wr_speculative_ptr;
    reg  [PTR_W-1:0] wr_commit_ptr;
    reg  [PTR_W-1:0] wr_published_ptr;
    reg  [PTR_W-1:0] wr_published_gray;
    wire [PTR_W-1:0] wr_rd_gray_sync;
    wire [PTR_W-1:0] wr_rd_ptr;
    wire             wr_ptr_full;
    wire             wr_accept;
    wire [PTR_W-1:0] wr_speculative_next;
    wire [PTR_W-1:0] wr_published_next;

    reg  [PTR_W-1:0] rd_ptr_gray;

    ahs_sync_bit #(
        .WIDTH(PTR_W)
    ) u_wr_rd_sync (
        .clk  (wr_clk),
        .rst_n(1'b1),
        .clear(wr_clear),
        .d    (rd_ptr_gray),
        .q    (wr_rd_gray_sync)
    );

    // Room counts the uncommitted entries too, because they sit between
    // the read pointer and the speculative write pointer.
    assign wr_rd_ptr = gray_to_bin(wr_rd_gray_sync);
    assign wr_ptr_full = (wr_speculative_ptr[PTR_W-1] != wr_rd_ptr[PTR_W-1])
        && (wr_speculative_ptr[ADDR_W-1:0] == wr_rd_ptr[ADDR_W-1:0]);
    assign wr_full = wr_hold | wr_ptr_full;
    assign wr_accept = wr_push & ~wr_full;
    assign wr_speculative_next = wr_speculative_ptr + {{(PTR_W - 1) {1'b0}}, wr_accept};
    assign wr_published_next = wr_published_ptr + {{(PTR_W - 1) {1'b0}}, 1'b1};

    // A push in the cycle of a commit is committed with it. A push in the
    // cycle of a rollback is discarded with the rest of the frame.
    always @(posedge wr_clk) begin
        if (wr_clear) begin
            wr_speculative_ptr <= {PTR_W{1'b0}};
            wr_commit_ptr      <= {PTR_W{1'b0}};
            wr_published_ptr   <= {PTR_W{1'b0}};
            wr_published_gray  <= {PTR_W{1'b0}};
        end else if (!wr_hold) begin
            if (wr_rollback && !wr_commit) begin
                wr_speculative_ptr <= wr_commit_ptr;
            end else begin
                wr_speculative_ptr <= wr_speculative_next;
            end

            if (wr_commit) begin
                wr_commit_ptr <= wr_speculative_next;
            end

            // The published pointer steps one entry per clock toward the
            // committed pointer, so its gray code changes one bit at a time.
            if (wr_published_ptr != wr_commit_ptr) begin
                wr_published_ptr  <= wr_published_next;
                wr_published_gray <= bin_to_gray(wr_published_next);
            end
        end
    end

    // ------------------------------------------------------------------------
    // Storage
    // ------------------------------------------------------------------------
    wire [WIDTH-1:0] ram_rd_data;
    reg  [PTR_W-1:0] rd_ptr;

    ahs_dc_ram #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .wr_clk (wr_clk),
        .wr_en  (wr_accept),
        .wr_addr(wr_speculative_ptr[ADDR_W-1:0]),
        .wr_data(wr_data),
        .rd_addr(rd_ptr[ADDR_W-1:0]),
        .rd_data(ram_rd_data)
    );

    // ------------------------------------------------------------------------
    // Read side
    // ------------------------------------------------------------------------
    wire [PTR_W-1:0] rd_published_sync;
    reg  [PTR_W-1:0] rd_wr_ptr;
    reg              rd_out_valid;
    reg  [WIDTH-1:0] rd_out_data;
    wire [PTR_W-1:0] rd_ptr_inc;
    wire             rd_avail;
    wire             rd_fetch;
    wire             rd_take;

    ahs_sync_bit #(
        .WIDTH(PTR_W)
    ) u_rd_published_sync (
        .clk  (rd_clk),
        .rst_n(1'b1),
        .clear(rd_clear),
        .d    (wr_published_gray),
        .q    (rd_published_sync)
    );

    assign rd_ptr_inc = rd_ptr + {{(PTR_W - 1) {1'b0}}, 1'b1};
    assign rd_avail   = (rd_ptr != rd_wr_ptr);
    assign rd_take    = rd_out_valid & rd_ready & ~rd_hold;
    assign rd_fetch   = rd_avail & ~rd_hold & (~rd_out_valid | rd_ready);

    // The gray to binary conversion gets its own register to keep the
    // path from the synchronizer short at the sort clock.
    always @(posedge rd_clk) begin
        if (rd_clear) begin
            rd_wr_ptr    <= {PTR_W{1'b0}};
            rd_ptr       <= {PTR_W{1'b0}};
            rd_ptr_gray  <= {PTR_W{1'b0}};
            rd_out_valid <= 1'b0;
        end else begin
            rd_wr_ptr <= gray_to_bin(rd_published_sync);

            if (rd_fetch) begin
                rd_ptr       <= rd_ptr_inc;
                rd_ptr_gray  <= bin_to_gray(rd_ptr_inc);
                rd_out_valid <= 1'b1;
            end else if (rd_take) begin
                rd_out_valid <= 1'b0;
            end
        end
    end

    // Output data
    always @(posedge rd_clk) begin
        if (rd_fetch) begin
            rd_out_data <= ram_rd_data;
        end
    end

    // The FIFO reads as empty while the crossing holds, even with an entry
    // in the output register. That entry is dropped by the clear.
    assign rd_valid = rd_out_valid & ~rd_hold;
    assign rd_data  = rd_out_data;

endmodule
