// ============================================================================
// ahs_top.v : Axbridge-HTS hit time sorter top level
// ============================================================================
module ahs_top #(
    parameter LINKS   = 12,
    parameter BANKS   = 4,
    parameter BUCKETS = 256,
    parameter SLOTS   = 32
) (
    // link domain
    input  wire               link_clk,
    input  wire               link_rst_n,
    input  wire [LINKS*8-1:0] phy_data,
    input  wire [  LINKS-1:0] phy_k,
    input  wire [  LINKS-1:0] phy_code_err,
    input  wire [  LINKS-1:0] phy_disp_err,
    input  wire               run_cmd_valid,
    output wire               run_cmd_ready,
    input  wire [        1:0] run_cmd,
    output wire               run_active,

    // sort domain
    input  wire         sort_clk,
    input  wire         sort_rst_n,
    input  wire         apb_psel,
    input  wire         apb_penable,
    input  wire         apb_pwrite,
    input  wire [ 11:0] apb_paddr,
    input  wire [ 31:0] apb_pwdata,
    input  wire [  3:0] apb_pstrb,
    input  wire [  2:0] apb_pprot,
    output wire [ 31:0] apb_prdata,
    output wire         apb_pready,
    output wire         apb_pslverr,
    output wire         m_axis_tvalid,
    input  wire         m_axis_tready,
    output wire [255:0] m_axis_tdata,
    output wire [ 31:0] m_axis_tkeep,
    output wire         m_axis_tlast,
    output wire [  1:0] m_axis_tuser
);

    `include "ahs_defs.vh"

    localparam LANES = (LINKS + BANKS - 1) / BANKS;

    // ------------------------------------------------------------------------
    // Resets and crossing control
    // ------------------------------------------------------------------------
    wire link_rst_sync_n;
    wire sort_rst_sync_n;
    wire link_xing_hold;
    wire link_xing_clear;
    wire sort_xing_hold;
    wire sort_xing_clear;
    wire sort_sees_link_reset;

    ahs_reset_sync u_link_rst (
        .clk      (link_clk),
        .rst_raw_n(link_rst_n),
        .rst_n    (link_rst_sync_n)
    );

    ahs_reset_sync u_sort_rst (
        .clk      (sort_clk),
        .rst_raw_n(sort_rst_n),
        .rst_n    (sort_rst_sync_n)
    );

    ahs_xing_ctrl u_xing (
        .link_clk            (link_clk),
        .link_rst_raw_n      (link_rst_n),
        .sort_clk            (sort_clk),
        .sort_rst_raw_n      (sort_rst_n),
        .link_hold           (link_xing_hold),
        .link_clear          (link_xing_clear),
        .sort_hold           (sort_xing_hold),
        .sort_clear          (sort_xing_clear),
        .link_sees_sort_reset(),
        .sort_sees_link_reset(sort_sees_link_reset)
    );

    // ------------------------------------------------------------------------
    // Link domain: run control and register block
    // ------------------------------------------------------------------------
    wire [31:0] link_tick;
    wire [31:0] link_tick_gray;
    wire [31:0] link_offset;
    wire        rx_run_active;
    wire        rx_cmd_req;
    wire [ 1:0] rx_cmd;
    wire [31:0] rx_offset;
    wire        barrier_toggle;
    wire        run_cmd_pending;
    wire        run_illegal_cmd;

    ahs_run_ctrl u_run_ctrl (
        .clk           (link_clk),
        .rst_n         (link_rst_sync_n),
        .xing_hold     (link_xing_hold),
        .xing_clear    (link_xing_clear),
        .cmd_valid     (run_cmd_valid),
        .cmd_ready     (run_cmd_ready),
        .cmd           (run_cmd),
        .run_active    (run_active),
        .tick          (link_tick),
        .tick_gray     (link_tick_gray),
        .offset        (link_offset),
        .rx_run_active (rx_run_active),
        .rx_cmd_req    (rx_cmd_req),
        .rx_cmd        (rx_cmd),
        .rx_offset     (rx_offset),
        .barrier_toggle(barrier_toggle),
        .cmd_pending   (run_cmd_pending),
        .illegal_cmd   (run_illegal_cmd)
    );

    wire               br_req_toggle;
    wire               br_write;
    wire [       11:0] br_addr;
    wire [       31:0] br_wdata;
    wire [        3:0] br_strb;
    wire               br_ack_toggle;
    wire [       31:0] br_rdata;
    wire               br_err;

    wire [  LINKS-1:0] cfg_enable;
    wire [        2:0] cfg_lock_frames;
    wire [        2:0] cfg_unlock_frames;
    wire [        3:0] cfg_sym_run;
    wire [  LINKS-1:0] cfg_epoch_load;
    wire [  LINKS-1:0] cfg_epoch_value;

    wire [LINKS*2-1:0] rx_lock_state;
    wire [  LINKS-1:0] rx_epoch_expect;
    wire [  LINKS-1:0] rx_epoch_seen;
    wire [  LINKS-1:0] rx_ev_frame_valid;
    wire [LINKS*3-1:0] rx_ev_frame_outcome;
    wire [LINKS*5-1:0] rx_ev_frame_hits;
    wire [  LINKS-1:0] rx_ev_symbol_err;
    wire [  LINKS-1:0] rx_ev_crc_frame;
    wire [  LINKS-1:0] rx_ev_jump;
    wire [  LINKS-1:0] rx_ev_lock_loss;

    ahs_link_regs #(
        .LINKS(LINKS)
    ) u_link_regs (
        .clk              (link_clk),
        .rst_n            (link_rst_sync_n),
        .xing_hold        (link_xing_hold),
        .xing_clear       (link_xing_clear),
        .br_req_toggle    (br_req_toggle),
        .br_write         (br_write),
        .br_addr          (br_addr),
        .br_wdata         (br_wdata),
        .br_strb          (br_strb),
        .br_ack_toggle    (br_ack_toggle),
        .br_rdata         (br_rdata),
        .br_err           (br_err),
        .cfg_enable       (cfg_enable),
        .cfg_lock_frames  (cfg_lock_frames),
        .cfg_unlock_frames(cfg_unlock_frames),
        .cfg_sym_run      (cfg_sym_run),
        .cfg_epoch_load   (cfg_epoch_load),
        .cfg_epoch_value  (cfg_epoch_value),
        .lock_state       (rx_lock_state),
        .epoch_expect     (rx_epoch_expect),
        .epoch_seen       (rx_epoch_seen),
        .run_active       (run_active),
        .rx_run_active    (rx_run_active),
        .cmd_pending      (run_cmd_pending),
        .illegal_cmd      (run_illegal_cmd),
        .tick             (link_tick),
        .offset           (link_offset),
        .ev_frame_valid   (rx_ev_frame_valid),
        .ev_frame_outcome (rx_ev_frame_outcome),
        .ev_frame_hits    (rx_ev_frame_hits),
        .ev_symbol_err    (rx_ev_symbol_err),
        .ev_crc_frame     (rx_ev_crc_frame),
        .ev_jump          (rx_ev_jump),
        .ev_lock_loss     (rx_ev_lock_loss)
    );

    // ------------------------------------------------------------------------
    // Sort domain: time base, sequencer and register block
    // ------------------------------------------------------------------------
    wire [31:0] sort_tick;
    wire        sort_tick_valid;
    wire        sort_tick_jump;

    ahs_tick_sync u_tick_sync (
        .clk       (sort_clk),
        .rst_n     (sort_rst_sync_n),
        .hold      (sort_xing_hold),
        .clear     (sort_xing_clear),
        .tick_gray (link_tick_gray),
        .tick      (sort_tick),
        .tick_valid(sort_tick_valid),
        .tick_jump (sort_tick_jump)
    );

    wire [          9:0] cfg_lateness;
    wire [          6:0] cfg_quota;
    wire [LINKS*272-1:0] cfg_mask;
    wire [ LINKS*16-1:0] cfg_col_range;
    wire [ LINKS*16-1:0] cfg_row_range;

    wire [         31:0] ref_time;
    wire                 time_valid;
    wire [         29:0] seq_base;
    wire [         29:0] close_seq;
    wire [         29:0] read_seq;
    wire [         29:0] window_end;

    wire [    LINKS-1:0] mk_valid;
    wire [  LINKS*2-1:0] mk_cmd;
    wire [ LINKS*32-1:0] mk_offset;
    wire                 mk_release;

    wire                 tok_valid;
    wire [          1:0] tok_kind;
    wire [         29:0] tok_seq;
    wire [    BANKS-1:0] tok_ready;

    wire [    BANKS-1:0] st_close_valid;
    wire [ BANKS*30-1:0] st_close_seq;
    wire [    BANKS-1:0] st_probe_valid;
    wire [    BANKS-1:0] st_newest_valid;
    wire [ BANKS*30-1:0] st_newest_seq;
    wire [    BANKS-1:0] st_occupied;

    wire                 rd_cmd_valid;
    wire [         29:0] rd_cmd_seq;
    wire [    BANKS-1:0] rd_cmd_ready;
    wire [    BANKS-1:0] rd_count_valid;
    wire [  BANKS*7-1:0] rd_count;
    wire [    BANKS-1:0] rd_lost;
    wire [    BANKS-1:0] rd_done;

    wire [    BANKS-1:0] lane_valid;
    wire [ BANKS*27-1:0] lane_entry;
    wire [    BANKS-1:0] lane_ready;

    wire                 desc_valid;
    wire [         29:0] desc_seq;
    wire [         29:0] desc_bucket;
    wire [          7:0] desc_epoch;
    wire [         31:0] desc_skipped;
    wire [  BANKS*7-1:0] desc_count;
    wire                 desc_lost;
    wire                 desc_ready;

    wire                 seq_running;
    wire                 seq_flushing;
    wire                 seq_barrier_busy;
    wire [          7:0] seq_epoch;

    wire [    LINKS-1:0] ev_masked;
    wire [    LINKS-1:0] ev_range;
    wire [    LINKS-1:0] ev_late_ext;
    wire [    LINKS-1:0] ev_early;
    wire [    LINKS-1:0] ev_late_rtr;
    wire [    LINKS-1:0] ev_quota;
    wire [    LINKS-1:0] ev_overflow;
    wire [    LINKS-1:0] ev_stored;

    ahs_readout_seq #(
        .LINKS  (LINKS),
        .BANKS  (BANKS),
        .BUCKETS(BUCKETS),
        .SLOTS  (SLOTS)
    ) u_readout_seq (
        .clk           (sort_clk),
        .rst_n         (sort_rst_sync_n),
        .xing_clear    (sort_xing_clear),
        .tick          (sort_tick),
        .tick_valid    (sort_tick_valid),
        .tick_jump     (sort_tick_jump),
        .link_in_reset (sort_sees_link_reset),
        .cfg_lateness  (cfg_lateness),
        .ref_time      (ref_time),
        .time_valid    (time_valid),
        .seq_base      (seq_base),
        .close_seq     (close_seq),
        .read_seq      (read_seq),
        .window_end    (window_end),
        .mk_valid      (mk_valid),
        .mk_cmd        (mk_cmd),
        .mk_offset     (mk_offset),
        .mk_release    (mk_release),
        .barrier_toggle(barrier_toggle),
        .tok_valid     (tok_valid),
        .tok_kind      (tok_kind),
        .tok_seq       (tok_seq),
        .tok_ready     (tok_ready),
        .close_valid   (st_close_valid),
        .close_seq_in  (st_close_seq),
        .probe_valid   (st_probe_valid),
        .newest_valid  (st_newest_valid),
        .newest_seq    (st_newest_seq),
        .occupied      (st_occupied),
        .rd_cmd_valid  (rd_cmd_valid),
        .rd_cmd_seq    (rd_cmd_seq),
        .rd_cmd_ready  (rd_cmd_ready),
        .rd_count_valid(rd_count_valid),
        .rd_count      (rd_count),
        .rd_lost       (rd_lost),
        .rd_done       (rd_done),
        .desc_valid    (desc_valid),
        .desc_seq      (desc_seq),
        .desc_bucket   (desc_bucket),
        .desc_epoch    (desc_epoch),
        .desc_skipped  (desc_skipped),
        .desc_count    (desc_count),
        .desc_lost     (desc_lost),
        .desc_ready    (desc_ready),
        .running       (seq_running),
        .flushing      (seq_flushing),
        .barrier_busy  (seq_barrier_busy),
        .epoch         (seq_epoch)
    );

    ahs_slice_packer #(
        .LINKS(LINKS),
        .BANKS(BANKS)
    ) u_slice_packer (
        .clk          (sort_clk),
        .rst_n        (sort_rst_sync_n),
        .desc_valid   (desc_valid),
        .desc_seq     (desc_seq),
        .desc_bucket  (desc_bucket),
        .desc_epoch   (desc_epoch),
        .desc_skipped (desc_skipped),
        .desc_count   (desc_count),
        .desc_lost    (desc_lost),
        .desc_ready   (desc_ready),
        .lane_valid   (lane_valid),
        .lane_entry   (lane_entry),
        .lane_ready   (lane_ready),
        .ev_masked    (ev_masked),
        .ev_range     (ev_range),
        .ev_late_ext  (ev_late_ext),
        .ev_late_rtr  (ev_late_rtr),
        .ev_early     (ev_early),
        .ev_quota     (ev_quota),
        .ev_overflow  (ev_overflow),
        .m_axis_tvalid(m_axis_tvalid),
        .m_axis_tready(m_axis_tready),
        .m_axis_tdata (m_axis_tdata),
        .m_axis_tkeep (m_axis_tkeep),
        .m_axis_tlast (m_axis_tlast),
        .m_axis_tuser (m_axis_tuser)
    );

    ahs_ctrl_status #(
        .LINKS  (LINKS),
        .BANKS  (BANKS),
        .BUCKETS(BUCKETS),
        .SLOTS  (SLOTS)
    ) u_ctrl_status (
        .clk          (sort_clk),
        .rst_n        (sort_rst_sync_n),
        .xing_hold    (sort_xing_hold),
        .xing_clear   (sort_xing_clear),
        .link_in_reset(sort_sees_link_reset),
        .apb_psel     (apb_psel),
        .apb_penable  (apb_penable),
        .apb_pwrite   (apb_pwrite),
        .apb_paddr    (apb_paddr),
        .apb_pwdata   (apb_pwdata),
        .apb_pstrb    (apb_pstrb),
        .apb_pprot    (apb_pprot),
        .apb_prdata   (apb_prdata),
        .apb_pready   (apb_pready),
        .apb_pslverr  (apb_pslverr),
        .cfg_lateness (cfg_lateness),
        .cfg_quota    (cfg_quota),
        .cfg_mask     (cfg_mask),
        .cfg_col_range(cfg_col_range),
        .cfg_row_range(cfg_row_range),
        .running      (seq_running),
        .time_valid   (time_valid),
        .barrier_busy (seq_barrier_busy),
        .flushing     (seq_flushing),
        .close_seq    (close_seq),
        .read_seq     (read_seq),
        .epoch        (seq_epoch),
        .ev_masked    (ev_masked),
        .ev_range     (ev_range),
        .ev_late_ext  (ev_late_ext),
        .ev_late_rtr  (ev_late_rtr),
        .ev_early     (ev_early),
        .ev_quota     (ev_quota),
        .ev_overflow  (ev_overflow),
        .ev_stored    (ev_stored),
        .br_req_toggle(br_req_toggle),
        .br_write     (br_write),
        .br_addr      (br_addr),
        .br_wdata     (br_wdata),
        .br_strb      (br_strb),
        .br_ack_toggle(br_ack_toggle),
        .br_rdata     (br_rdata),
        .br_err       (br_err)
    );

    // ------------------------------------------------------------------------
    // Per-link chain: receiver, crossing FIFO, filter, extender
    // ------------------------------------------------------------------------
    wire [   LINKS-1:0] ext_valid;
    wire [LINKS*30-1:0] ext_seq;
    wire [LINKS*27-1:0] ext_entry;
    wire [   LINKS-1:0] ext_ready;

    genvar link;
    generate
        for (link = 0; link < LINKS; link = link + 1) begin : g_link
            wire        fifo_push;
            wire [34:0] fifo_wr_data;
            wire        fifo_commit;
            wire        fifo_rollback;
            wire        fifo_full;
            wire        fifo_rd_valid;
            wire [34:0] fifo_rd_data;
            wire        fifo_rd_ready;
            wire        flt_valid;
            wire [34:0] flt_data;
            wire        flt_ready;

            ahs_link_rx #(
                .LINK_ID(link)
            ) u_rx (
                .clk              (link_clk),
                .rst_n            (link_rst_sync_n),
                .phy_data         (phy_data[link*8+:8]),
                .phy_k            (phy_k[link]),
                .phy_code_err     (phy_code_err[link]),
                .phy_disp_err     (phy_disp_err[link]),
                .cfg_enable       (cfg_enable[link]),
                .cfg_lock_frames  (cfg_lock_frames),
                .cfg_unlock_frames(cfg_unlock_frames),
                .cfg_sym_run      (cfg_sym_run),
                .cfg_epoch_load   (cfg_epoch_load[link]),
                .cfg_epoch_value  (cfg_epoch_value[link]),
                .run_active       (rx_run_active),
                .run_cmd_req      (rx_cmd_req),
                .run_cmd          (rx_cmd),
                .run_offset       (rx_offset),
                .fifo_push        (fifo_push),
                .fifo_data        (fifo_wr_data),
                .fifo_commit      (fifo_commit),
                .fifo_rollback    (fifo_rollback),
                .fifo_full        (fifo_full),
                .fifo_hold        (link_xing_hold),
                .lock_state       (rx_lock_state[link*2+:2]),
                .epoch_expect     (rx_epoch_expect[link]),
                .epoch_seen       (rx_epoch_seen[link]),
                .ev_frame_valid   (rx_ev_frame_valid[link]),
                .ev_frame_outcome (rx_ev_frame_outcome[link*3+:3]),
                .ev_frame_hits    (rx_ev_frame_hits[link*5+:5]),
                .ev_symbol_err    (rx_ev_symbol_err[link]),
                .ev_crc_frame     (rx_ev_crc_frame[link]),
                .ev_jump          (rx_ev_jump[link]),
                .ev_lock_loss     (rx_ev_lock_loss[link])
            );

            ahs_link_cdc #(
                .DEPTH(AHS_FIFO_DEPTH),
                .WIDTH(AHS_FIFO_W)
            ) u_cdc (
                .wr_clk     (link_clk),
                .wr_hold    (link_xing_hold),
                .wr_clear   (link_xing_clear),
                .wr_push    (fifo_push),
                .wr_data    (fifo_wr_data),
                .wr_commit  (fifo_commit),
                .wr_rollback(fifo_rollback),
                .wr_full    (fifo_full),
                .rd_clk     (sort_clk),
                .rd_hold    (sort_xing_hold),
                .rd_clear   (sort_xing_clear),
                .rd_valid   (fifo_rd_valid),
                .rd_data    (fifo_rd_data),
                .rd_ready   (fifo_rd_ready)
            );

            ahs_hit_filter u_filter (
                .clk          (sort_clk),
                .rst_n        (sort_rst_sync_n),
                .in_valid     (fifo_rd_valid),
                .in_data      (fifo_rd_data),
                .in_ready     (fifo_rd_ready),
                .out_valid    (flt_valid),
                .out_data     (flt_data),
                .out_ready    (flt_ready),
                .cfg_mask     (cfg_mask[link*272+:272]),
                .cfg_col_range(cfg_col_range[link*16+:16]),
                .cfg_row_range(cfg_row_range[link*16+:16]),
                .link_reset   (sort_sees_link_reset),
                .ev_masked    (ev_masked[link]),
                .ev_range     (ev_range[link])
            );

            ahs_ts_ext #(
                .LINK_ID(link),
                .BUCKETS(BUCKETS)
            ) u_ts_ext (
                .clk       (sort_clk),
                .rst_n     (sort_rst_sync_n),
                .in_valid  (flt_valid),
                .in_data   (flt_data),
                .in_ready  (flt_ready),
                .ref_time  (ref_time),
                .time_valid(time_valid),
                .seq_base  (seq_base),
                .close_seq (close_seq),
                .window_end(window_end),
                .out_valid (ext_valid[link]),
                .out_seq   (ext_seq[link*30+:30]),
                .out_entry (ext_entry[link*27+:27]),
                .out_ready (ext_ready[link]),
                .mk_valid  (mk_valid[link]),
                .mk_cmd    (mk_cmd[link*2+:2]),
                .mk_offset (mk_offset[link*32+:32]),
                .mk_release(mk_release),
                .link_reset(sort_sees_link_reset),
                .ev_late   (ev_late_ext[link]),
                .ev_early  (ev_early[link])
            );
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Per-bank router and store, lane i of bank b is link i*BANKS+b
    // ------------------------------------------------------------------------
    genvar bank;
    genvar lane;
    generate
        for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
            wire [   LANES-1:0] rtr_in_valid;
            wire [LANES*30-1:0] rtr_in_seq;
            wire [LANES*27-1:0] rtr_in_entry;
            wire [   LANES-1:0] rtr_in_ready;
            wire [   LANES-1:0] rtr_ev_late;
            wire [   LANES-1:0] rtr_ev_quota;
            wire [   LANES-1:0] st_ev_overflow;
            wire [   LANES-1:0] st_ev_stored;
            wire                st_valid;
            wire [         1:0] st_op;
            wire [        29:0] st_seq;
            wire [        26:0] st_entry;
            wire                st_ready;

            for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
                if (lane * BANKS + bank < LINKS) begin : g_used
                    assign rtr_in_valid[lane]           = ext_valid[lane*BANKS+bank];
                    assign rtr_in_seq[lane*30+:30]      = ext_seq[(lane*BANKS+bank)*30+:30];
                    assign rtr_in_entry[lane*27+:27]    = ext_entry[(lane*BANKS+bank)*27+:27];
                    assign ext_ready[lane*BANKS+bank]   = rtr_in_ready[lane];
                    assign ev_late_rtr[lane*BANKS+bank] = rtr_ev_late[lane];
                    assign ev_quota[lane*BANKS+bank]    = rtr_ev_quota[lane];
                    assign ev_overflow[lane*BANKS+bank] = st_ev_overflow[lane];
                    assign ev_stored[lane*BANKS+bank]   = st_ev_stored[lane];
                end else begin : g_unused
                    assign rtr_in_valid[lane]        = 1'b0;
                    assign rtr_in_seq[lane*30+:30]   = 30'd0;
                    assign rtr_in_entry[lane*27+:27] = 27'd0;
                end
            end

            ahs_bank_router #(
                .BANK_ID(bank),
                .LANES  (LANES),
                .BUCKETS(BUCKETS),
                .SLOTS  (SLOTS)
            ) u_router (
                .clk      (sort_clk),
                .rst_n    (sort_rst_sync_n),
                .in_valid (rtr_in_valid),
                .in_seq   (rtr_in_seq),
                .in_entry (rtr_in_entry),
                .in_ready (rtr_in_ready),
                .tok_valid(tok_valid),
                .tok_kind (tok_kind),
                .tok_seq  (tok_seq),
                .tok_ready(tok_ready[bank]),
                .cfg_quota(cfg_quota),
                .st_valid (st_valid),
                .st_op    (st_op),
                .st_seq   (st_seq),
                .st_entry (st_entry),
                .st_ready (st_ready),
                .ev_late  (rtr_ev_late),
                .ev_quota (rtr_ev_quota)
            );

            ahs_bucket_store #(
                .BANK_ID(bank),
                .BANKS  (BANKS),
                .LANES  (LANES),
                .BUCKETS(BUCKETS),
                .SLOTS  (SLOTS)
            ) u_store (
                .clk           (sort_clk),
                .rst_n         (sort_rst_sync_n),
                .st_valid      (st_valid),
                .st_op         (st_op),
                .st_seq        (st_seq),
                .st_entry      (st_entry),
                .st_ready      (st_ready),
                .close_valid   (st_close_valid[bank]),
                .close_seq     (st_close_seq[bank*30+:30]),
                .probe_valid   (st_probe_valid[bank]),
                .newest_valid  (st_newest_valid[bank]),
                .newest_seq    (st_newest_seq[bank*30+:30]),
                .occupied      (st_occupied[bank]),
                .rd_cmd_valid  (rd_cmd_valid),
                .rd_cmd_seq    (rd_cmd_seq),
                .rd_cmd_ready  (rd_cmd_ready[bank]),
                .rd_count_valid(rd_count_valid[bank]),
                .rd_count      (rd_count[bank*7+:7]),
                .rd_lost       (rd_lost[bank]),
                .rd_done       (rd_done[bank]),
                .lane_valid    (lane_valid[bank]),
                .lane_entry    (lane_entry[bank*27+:27]),
                .lane_ready    (lane_ready[bank]),
                .ev_overflow   (st_ev_overflow),
                .ev_stored     (st_ev_stored)
            );
        end
    endgenerate

endmodule
