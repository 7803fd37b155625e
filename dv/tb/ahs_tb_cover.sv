// ============================================================================
// ahs_tb_cover.sv : top-level cover points of the test plan
// ============================================================================
`timescale 1ps / 1ps

module ahs_tb_cover #(
    parameter LINKS = 12
) (
    input wire               link_clk,
    input wire               link_rst_n,
    input wire [LINKS*8-1:0] phy_data,
    input wire [  LINKS-1:0] phy_k,
    input wire               run_cmd_valid,
    input wire               run_cmd_ready,
    input wire [        1:0] run_cmd,
    input wire               run_active,
    input wire               sort_clk,
    input wire               sort_rst_n,
    input wire               apb_psel,
    input wire [       11:0] apb_paddr,
    input wire               m_axis_tvalid,
    input wire               m_axis_tready,
    input wire [  LINKS-1:0] frame_valid,
    input wire [LINKS*3-1:0] frame_outcome,
    input wire [LINKS*5-1:0] frame_hits,
    input wire [  LINKS-1:0] ev_masked,
    input wire [  LINKS-1:0] ev_range,
    input wire [  LINKS-1:0] ev_late_ext,
    input wire [  LINKS-1:0] ev_early,
    input wire [  LINKS-1:0] ev_quota,
    input wire [  LINKS-1:0] ev_overflow
);

    localparam [2:0] FRAME_CODE = 3'd1;
    localparam [2:0] FRAME_CRC = 3'd2;
    localparam [2:0] FRAME_SYNC = 3'd3;
    localparam [2:0] FRAME_FIFO_OVF = 3'd4;
    localparam [1:0] CMD_RUN_START = 2'd1;
    localparam [1:0] CMD_TS_RESET = 2'd2;
    localparam [1:0] CMD_DRAIN = 2'd3;
    localparam int TRAFFIC_WINDOW = 256;
    localparam int LONG_STALL = 1000;

    // ------------------------------------------------------------------------
    // Traffic on every link
    // ------------------------------------------------------------------------
    // A link carries traffic when a frame with hits began on it in the last
    // 256 link clocks. The count byte is the second data byte after a comma.
    int               idle_age      [LINKS];
    logic [LINKS-1:0] after_comma;
    logic [LINKS-1:0] after_counter;
    logic             link_traffic;
    logic             run_active_q;

    initial begin
        for (int l = 0; l < LINKS; l++) idle_age[l] = TRAFFIC_WINDOW;
        after_comma   = '0;
        after_counter = '0;
    end

    always @(posedge link_clk) begin
        for (int l = 0; l < LINKS; l++) begin
            if (after_counter[l] && !phy_k[l] && (phy_data[l*8+:5] != 5'd0)) idle_age[l] <= 0;
            else if (idle_age[l] < TRAFFIC_WINDOW) idle_age[l] <= idle_age[l] + 1;
            after_counter[l] <= after_comma[l] && !phy_k[l];
            after_comma[l]   <= phy_k[l] && (phy_data[l*8+:8] == 8'hBC);
        end
        run_active_q <= run_active;
    end

    always_comb begin
        link_traffic = 1'b1;
        for (int l = 0; l < LINKS; l++) if (idle_age[l] >= TRAFFIC_WINDOW) link_traffic = 1'b0;
    end

    // ------------------------------------------------------------------------
    // Drops by cause
    // ------------------------------------------------------------------------
    logic [4:0] frame_drop;

    always_comb begin
        frame_drop = 5'd0;
        for (int l = 0; l < LINKS; l++) begin
            if (frame_valid[l] && (frame_hits[l*5+:5] != 5'd0))
                frame_drop[frame_outcome[l*3+:3]] = 1'b1;
        end
    end

    // ------------------------------------------------------------------------
    // Reset pins
    // ------------------------------------------------------------------------
    // Pin edges are counted as they happen, because a reset pulse can be
    // shorter than a clock period. A count that moved since the last clock
    // edge marks the first cycle after the edge.
    int unsigned link_alone_falls = 0;
    int unsigned sort_alone_falls = 0;
    int unsigned link_rises = 0;
    int unsigned sort_rises = 0;
    int unsigned link_alone_seen = 0;
    int unsigned sort_alone_seen = 0;
    int unsigned link_rise_seen_link = 0;
    int unsigned link_rise_seen_sort = 0;
    int unsigned sort_rise_seen_sort = 0;

    always @(negedge link_rst_n) if (sort_rst_n && run_active_q && link_traffic) link_alone_falls++;
    always @(negedge sort_rst_n) if (link_rst_n && run_active_q && link_traffic) sort_alone_falls++;
    always @(posedge link_rst_n) link_rises++;
    always @(posedge sort_rst_n) sort_rises++;

    always @(posedge link_clk) begin
        link_alone_seen     <= link_alone_falls;
        link_rise_seen_link <= link_rises;
    end

    always @(posedge sort_clk) begin
        sort_alone_seen     <= sort_alone_falls;
        link_rise_seen_sort <= link_rises;
        sort_rise_seen_sort <= sort_rises;
    end

    wire link_first_link_cycle = (link_rises != link_rise_seen_link);
    wire link_first_sort_cycle = (link_rises != link_rise_seen_sort);
    wire sort_first_sort_cycle = (sort_rises != sort_rise_seen_sort);
    wire link_register = (apb_paddr[11:8] == 4'h1) || (apb_paddr[11] && (apb_paddr[5:2] < 4'd9));

    // ------------------------------------------------------------------------
    // Output stall
    // ------------------------------------------------------------------------
    int unsigned stall_cycles = 0;

    always @(posedge sort_clk) begin
        if (m_axis_tvalid && !m_axis_tready) stall_cycles <= stall_cycles + 1;
        else stall_cycles <= 0;
    end

    wire cmd_take = run_cmd_valid && run_cmd_ready && link_traffic;

    // verilog_format: off
    // ------------------------------------------------------------------------
    // Cover points
    // ------------------------------------------------------------------------
    c_drop_code :          cover property (@(posedge link_clk) frame_drop[FRAME_CODE]);
    c_drop_crc :           cover property (@(posedge link_clk) frame_drop[FRAME_CRC]);
    c_drop_sync :          cover property (@(posedge link_clk) frame_drop[FRAME_SYNC]);
    c_drop_fifo_overflow : cover property (@(posedge link_clk) frame_drop[FRAME_FIFO_OVF]);
    c_drop_masked :        cover property (@(posedge sort_clk) |ev_masked);
    c_drop_range :         cover property (@(posedge sort_clk) |ev_range);
    c_drop_late :          cover property (@(posedge sort_clk) |ev_late_ext);
    c_drop_early :         cover property (@(posedge sort_clk) |ev_early);
    c_drop_quota :         cover property (@(posedge sort_clk) |ev_quota);
    c_drop_overflow :      cover property (@(posedge sort_clk) |ev_overflow);

    c_run_start_traffic :  cover property (@(posedge link_clk)
        cmd_take && (run_cmd == CMD_RUN_START) && !run_active);
    c_ts_reset_traffic :   cover property (@(posedge link_clk)
        cmd_take && (run_cmd == CMD_TS_RESET) && run_active);
    c_drain_traffic :      cover property (@(posedge link_clk)
        cmd_take && (run_cmd == CMD_DRAIN) && run_active);
    c_illegal_traffic :    cover property (@(posedge link_clk)
        cmd_take && (((run_cmd == CMD_RUN_START) && run_active) || ((run_cmd == CMD_DRAIN) && !run_active)));

    c_link_reset_traffic : cover property (@(posedge link_clk) link_alone_falls != link_alone_seen);
    c_sort_reset_traffic : cover property (@(posedge sort_clk) sort_alone_falls != sort_alone_seen);
    c_link_reset_first_command :  cover property (@(posedge link_clk)
        link_first_link_cycle && sort_rst_n && run_cmd_valid);
    c_link_reset_first_register : cover property (@(posedge sort_clk)
        link_first_sort_cycle && sort_rst_n && apb_psel && link_register);
    c_sort_reset_first_access :   cover property (@(posedge sort_clk)
        sort_first_sort_cycle && link_rst_n && apb_psel);

    c_output_stall_1000 :  cover property (@(posedge sort_clk) stall_cycles == LONG_STALL);
    // verilog_format: on

endmodule

// The points watch nets inside the top level, which a netlist does not keep.
`ifndef AHS_GATES
bind ahs_top ahs_tb_cover #(
    .LINKS(LINKS)
) u_cover (
    .link_clk     (link_clk),
    .link_rst_n   (link_rst_n),
    .phy_data     (phy_data),
    .phy_k        (phy_k),
    .run_cmd_valid(run_cmd_valid),
    .run_cmd_ready(run_cmd_ready),
    .run_cmd      (run_cmd),
    .run_active   (run_active),
    .sort_clk     (sort_clk),
    .sort_rst_n   (sort_rst_n),
    .apb_psel     (apb_psel),
    .apb_paddr    (apb_paddr),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .frame_valid  (rx_ev_frame_valid),
    .frame_outcome(rx_ev_frame_outcome),
    .frame_hits   (rx_ev_frame_hits),
    .ev_masked    (ev_masked),
    .ev_range     (ev_range),
    .ev_late_ext  (ev_late_ext),
    .ev_early     (ev_early),
    .ev_quota     (ev_quota),
    .ev_overflow  (ev_overflow)
);
`endif
