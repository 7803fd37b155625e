// ============================================================================
// tb_tf_reset_x.sv : track finder leaving reset from X
// ============================================================================
`timescale 1ps / 1ps

module tb_tf_reset_x;
  import ahs_tb_pkg::*;

  parameter int LINKS     = 12;
  parameter int H         = 32;
  parameter int OUT_DEPTH = 64;

  localparam longint PERIOD = 2222;

  localparam bit [11:0] REG_ID     = 12'h000;
  localparam bit [11:0] REG_BUILD  = 12'h004;
  localparam bit [11:0] REG_CTRL   = 12'h008;
  localparam bit [11:0] REG_STATUS = 12'h00C;

  localparam bit [31:0] ID_VALUE     = 32'h4148_5446;
  localparam bit [31:0] BUILD_VALUE  = {16'(OUT_DEPTH), 1'b0, 7'(H), 3'b000, 5'(LINKS)};
  localparam bit [31:0] STATUS_RESET = 32'h0000_0003;

  // ==========================================================================
  // Clock and pins
  // ==========================================================================
  // Every input but the APB bus starts unknown. The stream data stays unknown
  // for the whole run, because no beat is offered.
  logic clk = 1'b0;

  always #(PERIOD / 2) clk = ~clk;

  logic         rst_n = 1'bx;
  logic         s_axis_tvalid = 1'bx;
  logic         s_axis_tready;
  logic [255:0] s_axis_tdata = 'x;
  logic [ 31:0] s_axis_tkeep = 'x;
  logic         s_axis_tlast = 1'bx;
  logic [  1:0] s_axis_tuser = 'x;
  logic         m_axis_tvalid;
  logic         m_axis_tready = 1'bx;
  logic [255:0] m_axis_tdata;
  logic [ 31:0] m_axis_tkeep;
  logic         m_axis_tlast;
  logic [  1:0] m_axis_tuser;
  logic         apb_psel;
  logic         apb_penable;
  logic         apb_pwrite;
  logic [ 11:0] apb_paddr;
  logic [ 31:0] apb_pwdata;
  logic [  3:0] apb_pstrb;
  logic [  2:0] apb_pprot;
  logic [ 31:0] apb_prdata;
  logic         apb_pready;
  logic         apb_pslverr;

  ahs_tf_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .apb_psel     (apb_psel),
      .apb_penable  (apb_penable),
      .apb_pwrite   (apb_pwrite),
      .apb_paddr    (apb_paddr),
      .apb_pwdata   (apb_pwdata),
      .apb_pstrb    (apb_pstrb),
      .apb_pprot    (apb_pprot),
      .apb_prdata   (apb_prdata),
      .apb_pready   (apb_pready),
      .apb_pslverr  (apb_pslverr)
  );

  ahs_apb_master u_apb (
      .clk    (clk),
      .psel   (apb_psel),
      .penable(apb_penable),
      .pwrite (apb_pwrite),
      .paddr  (apb_paddr),
      .pwdata (apb_pwdata),
      .pstrb  (apb_pstrb),
      .pprot  (apb_pprot),
      .prdata (apb_prdata),
      .pready (apb_pready),
      .pslverr(apb_pslverr)
  );

  // ==========================================================================
  // Control outputs at every clock
  // ==========================================================================
  int samples;
  int unknown;
  bit watch;

  function automatic logic [3:0] control_outputs();
    return {s_axis_tready, m_axis_tvalid, apb_pready, apb_pslverr};
  endfunction

  always @(posedge clk) begin
    if (watch) begin
      #1;
      samples++;
      if ($isunknown(control_outputs())) begin
        if (unknown < 8)
          $display("[%0t] reset_x: control outputs %b (tready, tvalid, pready, pslverr)", $time,
                   control_outputs());
        unknown++;
      end
    end
  end

  task automatic expect_known(input string when);
    check(!$isunknown(control_outputs()), $sformatf("reset_x: control outputs %b %s", control_outputs(), when));
  endtask

  task automatic expect_read(input bit [11:0] addr, input bit [31:0] value, input string name);
    bit [31:0] data;
    bit        err;
    u_apb.apb_xfer(1'b0, addr, 32'd0, 4'h0, data, err);
    check(!err && !$isunknown(apb_prdata) && data == value,
          $sformatf("reset_x: %s reads 0x%08x (error %0d), expected 0x%08x", name, data, err, value));
  endtask

  task automatic write(input bit [11:0] addr, input bit [31:0] value);
    bit [31:0] data;
    bit        err;
    u_apb.apb_xfer(1'b1, addr, value, 4'hF, data, err);
    check(!err, $sformatf("reset_x: write 0x%03x answered PSLVERR", addr));
  endtask

  // ==========================================================================
  // Reset from power-up, then again with the block enabled
  // ==========================================================================
  initial begin
    // The pin falls at 1 ps, before the first clock edge
    #1;
    rst_n         = 1'b0;
    s_axis_tvalid = 1'b0;
    m_axis_tready = 1'b1;
    watch         = 1'b1;
    repeat (8) @(posedge clk);
    expect_known("with the reset pin asserted");
    check(s_axis_tready === 1'b0 && m_axis_tvalid === 1'b0 && apb_pready === 1'b0,
          "reset_x: no port ready or valid in reset");

    // First access in the clock after the pin rises
    @(negedge clk);
    rst_n = 1'b1;
    expect_read(REG_BUILD, BUILD_VALUE, "BUILD");
    expect_read(REG_ID, ID_VALUE, "ID");
    expect_read(REG_STATUS, STATUS_RESET, "STATUS");
    expect_known("after the reset ends");

    // Enabled, the input is ready for a slice
    write(REG_CTRL, 32'd1);
    repeat (8) @(posedge clk);
    expect_known("with the block enabled");
    check(s_axis_tready === 1'b1, "reset_x: input ready once enabled");

    // Reset again in the enabled state
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    expect_known("during the second reset");
    @(negedge clk);
    rst_n = 1'b1;
    repeat (16) @(posedge clk);
    expect_known("after the second reset");
    check(s_axis_tready === 1'b0, "reset_x: input held after the second reset");
    expect_read(REG_STATUS, STATUS_RESET, "STATUS after the second reset");

    watch = 1'b0;
    check(samples > 40, $sformatf("reset_x: %0d samples taken", samples));
    check(unknown == 0, $sformatf("reset_x: %0d of %0d samples with an unknown control output", unknown, samples));
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed > 0) $fatal(1, "reset_x failed");
    $finish;
  end

endmodule
