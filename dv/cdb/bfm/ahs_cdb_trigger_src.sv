// ============================================================================
// ahs_cdb_trigger_src.sv : trigger pulses, Poisson and directed
// ============================================================================
/*verilator coverage_off*/
module ahs_cdb_trigger_src (
    input  logic clk,
    output logic trigger
);
  import ahs_tb_pkg::*;
  import ahs_cdb_tb_pkg::*;

  cdb_rng rng;
  longint pulses = 0;

  initial trigger = 1'b0;

  function automatic void seed(input longint unsigned s);
    rng = new(s, 23);
  endfunction

  // A pulse in the given cycle, which must lie ahead of the present one
  function automatic void at(input longint when);
    trigger_at.push_back(when);
  endfunction

  // Pulse of the next cycle, drawn at the edge that starts it
  always @(posedge clk) begin
    bit fire;
    fire = (trigger_rate > 0.0) && (rng.uniform() < trigger_rate);
    for (int i = trigger_at.size() - 1; i >= 0; i--) begin
      if (trigger_at[i] == cycle + 1) begin
        fire = 1'b1;
        trigger_at.delete(i);
      end else if (trigger_at[i] <= cycle) begin
        trigger_at.delete(i);
      end
    end
    if (fire) pulses++;
    trigger <= fire;
  end

endmodule
