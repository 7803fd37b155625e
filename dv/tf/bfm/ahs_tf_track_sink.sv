// ============================================================================
// ahs_tf_track_sink.sv : track stream sink with backpressure and checks
// ============================================================================
/*verilator coverage_off*/
module ahs_tf_track_sink (
    input  logic         clk,
    input  logic         rst_n,
    input  longint       seed,
    input  logic         tvalid,
    output logic         tready,
    input  logic [255:0] tdata,
    input  logic [ 31:0] tkeep,
    input  logic         tlast,
    input  logic [  1:0] tuser
);
  import ahs_tb_pkg::*;
  import ahs_tf_model_pkg::*;
  import ahs_tf_tb_pkg::*;

  longint unsigned rng;
  bit              seeded;
  tf_packet        cur;
  bit              in_packet;
  int              errors;

  // beat on hold
  bit              wait_valid;
  logic    [255:0] wait_data;
  logic    [ 31:0] wait_keep;
  logic            wait_last;
  logic    [  1:0] wait_user;

  initial tready = 1'b0;

  function automatic void fmt(input bit ok, input string what);
    if (!ok && errors < 20) $display("[%0t] track stream: %s", $time, what);
    if (!ok) errors++;
    check(ok, {"track stream: ", what});
  endfunction

  // ==========================================================================
  // Ready, driven at the falling edge
  // ==========================================================================
  always @(negedge clk) begin
    if (!seeded) begin
      rng    = seed_mix(seed, 11);
      seeded = 1'b1;
    end
    if (sink_stall) tready = 1'b0;
    else if (sink_ready_prob >= 1.0) tready = 1'b1;
    else begin
      rng    = rng_next(rng);
      tready = (rng_to_real(rng_out(rng)) < sink_ready_prob);
    end
  end

  // ==========================================================================
  // Beats, sampled at the rising edge
  // ==========================================================================
  // The first edge is skipped: a flop that starts at a random value clears
  // only at that edge
  int              edges;

  always @(posedge clk) begin
    edges++;
    if (rst_n !== 1'b1) begin
      if (edges > 1) fmt(tvalid !== 1'b1, "m_axis_tvalid high while the reset pin is low");
      wait_valid = 1'b0;
      in_packet  = 1'b0;
    end else begin
      if (!tready) sink_low_cycles++;

      // stability while a beat waits
      if (wait_valid) begin
        fmt(tvalid === 1'b1, "m_axis_tvalid dropped before the beat was taken");
        if (tvalid === 1'b1)
          fmt(tdata === wait_data && tkeep === wait_keep && tlast === wait_last && tuser === wait_user,
              "beat changed while waiting for m_axis_tready");
      end
      fmt(!$isunknown(tvalid), "m_axis_tvalid unknown");
      wait_valid = (tvalid === 1'b1) && !tready;
      wait_data  = tdata;
      wait_keep  = tkeep;
      wait_last  = tlast;
      wait_user  = tuser;

      if (tvalid === 1'b1 && tready) begin
        sink_beats++;
        fmt(!$isunknown({tdata, tkeep, tlast, tuser}), "beat with unknown bits");
        fmt(tkeep === '1, "tkeep not all ones");
        case (tuser)
          2'd1: begin
            fmt(!in_packet, "header beat inside a packet");
            fmt(tlast === 1'b0, "header beat with tlast");
            cur = new();
            cur.header    = tdata;
            cur.hdr_cycle = cycle;
            in_packet     = 1'b1;
          end
          2'd0: begin
            fmt(in_packet, "track beat outside a packet");
            fmt(tlast === 1'b0, "track beat with tlast");
            if (in_packet) cur.tracks.push_back(tdata);
          end
          2'd2: begin
            fmt(in_packet, "trailer beat outside a packet");
            fmt(tlast === 1'b1, "trailer beat without tlast");
            if (in_packet) begin
              cur.trailer   = tdata;
              cur.trl_cycle = cycle;
              out_packets.push_back(cur);
            end
            in_packet = 1'b0;
          end
          default: fmt(1'b0, "beat type 3");
        endcase
      end
    end
  end

endmodule
