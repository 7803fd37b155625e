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
    input wire                     rd_en,
    input wire [$clog2(DEPTH)-1:0] rd_addr,
    input wire [        WIDTH-1:0] rd_data
);

    // ------------------------------------------------------------------------
    // Checker state
    // ------------------------------------------------------------------------
    // The wrapper has no reset, so checks start at the second clock edge
    // and take a port as idle while its enable is unknown.
    reg armed_q;
    reg read_q;

    initial begin
        armed_q = 1'b0;
        read_q  = 1'b0;
    end

    always @(posedge clk) begin
        armed_q <= 1'b1;
        read_q  <= (rd_en === 1'b1);
    end

    // ------------------------------------------------------------------------
    // Ports
    // ------------------------------------------------------------------------
    // The macro leaves a row undefined when it is read and written at the
    // same edge
    a_no_same_row :
    assert property (@(posedge clk) disable iff (!armed_q) rd_en && wr_en |-> rd_addr != wr_addr)
    else $error("row read and written in the same clock");

    a_read_address_known :
    assert property (@(posedge clk) disable iff (!armed_q) rd_en |-> !$isunknown(rd_addr))
    else $error("read with an unknown address");

    a_write_address_known :
    assert property (@(posedge clk) disable iff (!armed_q) wr_en |-> !$isunknown(wr_addr))
    else $error("write with an unknown address");

    // Only the four-state simulator can see an unwritten row here
    a_read_data_known :
    assert property (@(posedge clk) disable iff (!armed_q) read_q |-> !$isunknown(rd_data))
    else $error("read returned an unknown row");

endmodule

bind ahs_cdb_rf_ram ahs_cdb_rf_ram_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_chk (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data)
);
