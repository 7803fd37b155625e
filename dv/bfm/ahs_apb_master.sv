// ============================================================================
// ahs_apb_master.sv : APB4 master with read and write tasks
// ============================================================================
module ahs_apb_master (
    input  logic        clk,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);
  import ahs_tb_pkg::*;

  localparam int TIMEOUT = 20000;

  int  last_cycles;      // access cycles of the last transfer
  bit  last_timeout;
  bit  busy;

  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  end

  // ==========================================================================
  // One transfer; setup is driven at a falling edge
  // ==========================================================================
  task automatic apb_xfer(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                          input bit [3:0] strb, output bit [31:0] rdata, output bit err);
    int cycles;
    while (busy) @(negedge clk);
    busy = 1'b1;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = write ? strb : 4'h0;
    pprot   = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    cycles  = 0;
    last_timeout = 1'b0;
    forever begin
      @(posedge clk);
      cycles++;
      if (pready === 1'b1) begin
        rdata = prdata;
        err   = (pslverr === 1'b1);
        break;
      end
      if (cycles >= TIMEOUT) begin
        rdata = 32'hDEAD_BEEF;
        err   = 1'b1;
        last_timeout = 1'b1;
        check(1'b0, $sformatf("APB access to 0x%03x got no PREADY in %0d cycles", addr, TIMEOUT));
        break;
      end
    end
    last_cycles = cycles;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    busy    = 1'b0;
  endtask

  task automatic apb_write(input bit [11:0] addr, input bit [31:0] data, output bit err,
                           input bit [3:0] strb = 4'hF);
    bit [31:0] unused;
    apb_xfer(1'b1, addr, data, strb, unused, err);
  endtask

  task automatic apb_read(input bit [11:0] addr, output bit [31:0] data, output bit err);
    apb_xfer(1'b0, addr, 32'h0, 4'h0, data, err);
  endtask

endmodule
