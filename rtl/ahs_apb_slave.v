// ============================================================================
// ahs_apb_slave.v : APB4 slave transfer sequencer
// ============================================================================
module ahs_apb_slave (
    input wire clk,
    input wire rst_n,

    // APB4 port
    input  wire        apb_psel,
    input  wire        apb_penable,
    input  wire        apb_pwrite,
    input  wire [11:2] apb_paddr,
    output wire [31:0] apb_prdata,
    output wire        apb_pready,
    output wire        apb_pslverr,

    // decode of the port address
    input wire decode_ok,
    input wire decode_remote,
    input wire remote_free,

    // registered access
    output wire [11:2] access_addr,
    output wire        access_write,
    output wire        access_ok,
    output wire        reg_write,
    input  wire [31:0] read_value,

    // access served by another unit
    output wire        remote_start,
    input  wire        remote_end,
    input  wire        remote_error,
    input  wire [31:0] remote_rdata,

    output wire [1:0] state
);

    // verilog_format: off
    localparam [1:0] STATE_IDLE    = 2'd0;
    localparam [1:0] STATE_READ    = 2'd1;
    localparam [1:0] STATE_RESPOND = 2'd2;
    localparam [1:0] STATE_REMOTE  = 2'd3;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Transfer sequencing
    // ------------------------------------------------------------------------
    // A local write answers in the first access cycle and a local read in the
    // second. A remote access starts in the setup cycle, and one that cannot
    // start then ends with PSLVERR. An access phase seen without its setup
    // phase can only follow a reset that cut a transfer short, so a remote
    // access there is refused instead of being sent again.
    reg  [ 1:0] state_q;
    reg  [11:2] access_addr_q;
    reg         access_write_q;
    reg         access_ok_q;
    reg         pready_q;
    reg         pslverr_q;
    reg  [31:0] prdata_q;
    wire        start;
    wire        access_phase;

    assign access_phase = apb_psel && apb_penable;
    assign start = (state_q == STATE_IDLE) && apb_psel;
    assign remote_start = start && decode_remote && !apb_penable && remote_free;
    assign reg_write = (state_q == STATE_RESPOND) && access_phase && access_write_q && access_ok_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            state_q        <= STATE_IDLE;
            access_addr_q  <= 10'd0;
            access_write_q <= 1'b0;
            access_ok_q    <= 1'b0;
            pready_q       <= 1'b0;
            pslverr_q      <= 1'b0;
            prdata_q       <= 32'd0;
        end else begin
            case (state_q)
                STATE_IDLE: begin
                    if (start) begin
                        access_addr_q  <= apb_paddr;
                        access_write_q <= apb_pwrite;
                        access_ok_q    <= decode_ok;
                        if (remote_start) begin
                            state_q <= STATE_REMOTE;
                        end else if (decode_remote) begin
                            state_q   <= STATE_RESPOND;
                            pready_q  <= 1'b1;
                            pslverr_q <= 1'b1;
                        end else if (apb_pwrite) begin
                            state_q   <= STATE_RESPOND;
                            pready_q  <= 1'b1;
                            pslverr_q <= !decode_ok;
                        end else begin
                            state_q <= STATE_READ;
                        end
                    end
                end
                STATE_READ: begin
                    state_q   <= STATE_RESPOND;
                    pready_q  <= 1'b1;
                    pslverr_q <= !access_ok_q;
                    prdata_q  <= access_ok_q ? read_value : 32'd0;
                end
                STATE_REMOTE: begin
                    if (remote_end) begin
                        state_q   <= STATE_RESPOND;
                        pready_q  <= 1'b1;
                        pslverr_q <= remote_error;
                        prdata_q  <= (access_write_q || remote_error) ? 32'd0 : remote_rdata;
                    end
                end
                default: begin
                    state_q   <= STATE_IDLE;
                    pready_q  <= 1'b0;
                    pslverr_q <= 1'b0;
                    prdata_q  <= 32'd0;
                end
            endcase
        end
    end

    assign apb_pready   = pready_q;
    assign apb_pslverr  = pslverr_q;
    assign apb_prdata   = prdata_q;
    assign access_addr  = access_addr_q;
    assign access_write = access_write_q;
    assign access_ok    = access_ok_q;
    assign state        = state_q;

endmodule
