// ============================================================================
// ahs_tf_slice_src.sv : slice stream source with gaps and schedules
// ============================================================================
/*verilator coverage_off*/
module ahs_tf_slice_src (
    input  logic         clk,
    input  logic         rst_n,
    output logic         tvalid,
    input  logic         tready,
    output logic [255:0] tdata,
    output logic [ 31:0] tkeep,
    output logic         tlast,
    output logic [  1:0] tuser
);
  import ahs_tf_tb_pkg::*;

  bit       taken;
  int       idle;
  tf_beat_t head;

  initial begin
    tvalid = 1'b0;
    tdata  = '0;
    tkeep  = '0;
    tlast  = 1'b0;
    tuser  = '0;
  end

  // Handshake at the rising edge
  always @(posedge clk) taken = tvalid && (tready === 1'b1);

  // Next beat at the falling edge
  always @(negedge clk) begin
    if (taken) begin
      tvalid = 1'b0;
      taken  = 1'b0;
      idle   = 0;
    end
    if (!tvalid && src_q.size() > 0) begin
      head = src_q[0];
      if (idle < head.gap) idle++;
      else if (cycle >= head.not_before) begin
        if (head.not_before > 0 && cycle - head.not_before > src_late_max)
          src_late_max = cycle - head.not_before;
        void'(src_q.pop_front());
        tdata  = head.data;
        tkeep  = head.keep;
        tlast  = head.last;
        tuser  = head.user;
        tvalid = 1'b1;
        idle   = 0;
      end
    end
  end

  // Drops the beat on offer and everything queued; used only while the
  // receiver is in reset
  function automatic void flush();
    src_q.delete();
    tvalid = 1'b0;
    taken  = 1'b0;
    idle   = 0;
  endfunction

endmodule
