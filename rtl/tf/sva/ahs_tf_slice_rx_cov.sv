// ============================================================================
// ahs_tf_slice_rx_cov.sv : format check and adjacency cover points
// ============================================================================
module ahs_tf_slice_rx_cov (
    input wire       clk,
    input wire       rst_n,
    input wire [5:0] fmt_error,
    input wire       skip_ended,
    input wire       start,
    input wire       adjacent,
    input wire       prev_valid,
    input wire       fail_since,
    input wire       disabled,
    input wire       epoch_differs,
    input wire       bucket_differs,
    input wire       skipped
);

    `include "ahs_tf_defs.vh"

    // A reason of non-adjacency counts only at a start that follows a
    // committed slice, because the first slice after reset has none to meet.
    wire after_commit = start && prev_valid;

    // verilog_format: off
    // ------------------------------------------------------------------------
    // Format check kinds
    // ------------------------------------------------------------------------
    c_fmt_order :
    cover property (@(posedge clk) disable iff (!rst_n) fmt_error[AHS_TF_FMT_ORDER]);

    c_fmt_count :
    cover property (@(posedge clk) disable iff (!rst_n) fmt_error[AHS_TF_FMT_COUNT]);

    c_fmt_marker :
    cover property (@(posedge clk) disable iff (!rst_n) fmt_error[AHS_TF_FMT_MARKER]);

    c_fmt_keep :
    cover property (@(posedge clk) disable iff (!rst_n) fmt_error[AHS_TF_FMT_KEEP]);

    c_fmt_last :
    cover property (@(posedge clk) disable iff (!rst_n) fmt_error[AHS_TF_FMT_LAST]);

    c_fmt_match :
    cover property (@(posedge clk) disable iff (!rst_n) fmt_error[AHS_TF_FMT_MATCH]);

    c_skip_header_end :
    cover property (@(posedge clk) disable iff (!rst_n) skip_ended);

    // ------------------------------------------------------------------------
    // Adjacency at each slice start
    // ------------------------------------------------------------------------
    c_adjacent :
    cover property (@(posedge clk) disable iff (!rst_n) start && adjacent);

    c_not_adjacent_first :
    cover property (@(posedge clk) disable iff (!rst_n) start && !prev_valid);

    c_not_adjacent_discard :
    cover property (@(posedge clk) disable iff (!rst_n) after_commit && fail_since);

    c_not_adjacent_disable :
    cover property (@(posedge clk) disable iff (!rst_n) after_commit && disabled);

    c_not_adjacent_epoch :
    cover property (@(posedge clk) disable iff (!rst_n) after_commit && epoch_differs);

    c_not_adjacent_bucket :
    cover property (@(posedge clk) disable iff (!rst_n) after_commit && !epoch_differs && bucket_differs);

    c_not_adjacent_skipped :
    cover property (@(posedge clk) disable iff (!rst_n) after_commit && skipped);
    // verilog_format: on

endmodule

bind ahs_tf_slice_rx ahs_tf_slice_rx_cov u_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .fmt_error     (rx_fmt_error),
    .skip_ended    (head_valid && (rx_state_q == RX_SKIP) && head_is_header),
    .start         (do_start),
    .adjacent      (header_adjacent),
    .prev_valid    (prev_valid_q),
    .fail_since    (fail_since_q),
    .disabled      (head_disabled),
    .epoch_differs (head_epoch != prev_epoch_q),
    .bucket_differs(head_bucket != prev_next_bucket_q),
    .skipped       (head_skipped != {AHS_TF_SKIP_W{1'b0}})
);
