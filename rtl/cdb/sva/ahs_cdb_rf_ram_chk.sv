// ============================================================================
// ahs_cdb_rf_ram_chk.sv : register-file RAM wrapper assertions
// ============================================================================
module ahs_cdb_rf_ram_chk #(
    parameter DEPTH = 1024,
    parameter WIDTH = 64
) (
    input wire                     clk,
    input wire                     wr_en,
    input wire [$clog2(DEPTH)-1:0] wr_addr,
    input wire                     rd_en_a,
    input wire [$clog2(DEPTH)-1:0] rd_addr_a,
    input wire [        WIDTH-1:0] rd_data_a,
    input wire                     rd_en_b,
    input wire [$clog2(DEPTH)-1:0] rd_addr_b,
    input wire [        WIDTH-1:0] rd_data_b
);

    // ------------------------------------------------------------------------
    // Checker state
    // ------------------------------------------------------------------------
    // The wrapper has no reset, so checks start at the second clock edge
    // and take a port as idle while its enable is unknown.
    reg armed_q;
    reg read_a_q;
    reg read_b_q;

    initial begin
        armed_q  = 1'b0;
        read_a_q = 1'b0;
        read_b_q = 1'b0;
    end

    always @(posedge clk) begin
        armed_q  <= 1'b1;
        read_a_q <= (rd_en_a === 1'b1);
        read_b_q <= (rd_en_b === 1'b1);
    end

    // ------------------------------------------------------------------------
    // Ports
    // ------------------------------------------------------------------------
    // The macro leaves a row undefined when it is read and written at the
    // same edge
    a_no_same_row_a :
    assert property (@(posedge clk) disable iff (!armed_q) rd_en_a && wr_en |-> rd_addr_a != wr_addr)
    else $error("row read on port A and written in the same clock");

    a_no_same_row_b :
    assert property (@(posedge clk) disable iff (!armed_q) rd_en_b && wr_en |-> rd_addr_b != wr_addr)
    else $error("row read on port B and written in the same clock");

    // Rows of one parity share their macros, which have one read port each
    a_opposite_parity :
    assert property (@(posedge clk) disable iff (!armed_q) rd_en_a && rd_en_b |-> rd_addr_a[0] != rd_addr_b[0])
    else $error("both read ports address the same macro");

    a_read_address_known :
    assert property (@(posedge clk) disable iff (!armed_q) (rd_en_a |-> !$isunknown(
        rd_addr_a
    )) and(rd_en_b |-> !$isunknown(
        rd_addr_b
    )))
    else $error("read with an unknown address");

    a_write_address_known :
    assert property (@(posedge clk) disable iff (!armed_q) wr_en |-> !$isunknown(wr_addr))
    else $error("write with an unknown address");

    // Only the four-state simulator can see an unwritten row here
    a_read_data_known :
    assert property (@(posedge clk) disable iff (!armed_q) (read_a_q |-> !$isunknown(
        rd_data_a
    )) and(read_b_q |-> !$isunknown(
        rd_data_b
    )))
    else $error("read returned an unknown row");

endmodule

bind ahs_cdb_rf_ram ahs_cdb_rf_ram_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_chk (
    .clk      (clk),
    .wr_en    (wr_en),
    .wr_addr  (wr_addr),
    .rd_en_a  (rd_en_a),
    .rd_addr_a(rd_addr_a),
    .rd_data_a(rd_data_a),
    .rd_en_b  (rd_en_b),
    .rd_addr_b(rd_addr_b),
    .rd_data_b(rd_data_b)
);
