// ============================================================================
// ahs_axis_sink.sv : output stream sink, slice parser and format checks
// ============================================================================
module ahs_axis_sink #(
    parameter int LINKS = 12
) (
    input  logic         clk,
    input  logic         rst_pin_n,
    input  longint       seed,
    input  logic         tvalid,
    output logic         tready,
    input  logic [255:0] tdata,
    input  logic [ 31:0] tkeep,
    input  logic         tlast,
    input  logic [  1:0] tuser
);
  import ahs_tb_pkg::*;

  localparam int ST_HEADER  = 0;
  localparam int ST_DATA    = 1;
  localparam int ST_TRAILER = 2;

  longint unsigned rng;
  bit              seeded;

  // Random numbers from this module's own state
  function automatic longint unsigned rnd64();
    rng = rng_next(rng);
    return rng_out(rng);
  endfunction

  function automatic int unsigned rnd32();
    longint unsigned v;
    v = rnd64();
    return v[63:32];
  endfunction

  function automatic real rnd_real();
    return rng_to_real(rnd64());
  endfunction

  function automatic int rnd_upto(input int n);
    if (n <= 0) return 0;
    return int'(rnd32() % (n + 1));
  endfunction

  int              state;
  slice_rec_t      cur;
  int              words_left;
  bit              have_prev;
  slice_rec_t      prev;
  int              format_errors;
  bit              rst_seen_low;

  // Beat held while waiting
  bit              wait_valid;
  logic    [255:0] wait_data;
  logic    [ 31:0] wait_keep;
  logic            wait_last;
  logic    [  1:0] wait_user;

  initial begin
    tready = 1'b0;
    state  = ST_HEADER;
  end

  function automatic bit [31:0] word(input logic [255:0] d, input int i);
    return d[32*i+:32];
  endfunction

  function automatic void fmt(input bit ok, input string what);
    if (!ok && format_errors < 20) $display("[%0t] stream: %s", $time, what);
    if (!ok) format_errors++;
    check(ok, {"stream format: ", what});
  endfunction

  // ==========================================================================
  // Ready, driven at the falling edge
  // ==========================================================================
  always @(negedge clk) begin
    if (!seeded) begin
      rng    = seed_mix(seed, 7);
      seeded = 1'b1;
    end
    if (axis_stall) tready = 1'b0;
    else if (axis_ready_prob >= 1.0) tready = 1'b1;
    else tready = (rnd_real() < axis_ready_prob);
    if (!tready) axis_low_at.push_back($time);
  end

  // ==========================================================================
  // Beats, sampled at the rising edge
  // ==========================================================================
  always @(posedge clk) begin
    bit [31:0] w0;
    int        valid_words;
    bit [31:0] keep_exp;

    // Nothing leaves while the sort domain is in reset; the check starts at
    // the second edge, because a flop that starts at a random value without
    // a reset edge clears only at its first clock edge
    if (!rst_pin_n || $time < 2) begin
      if (tvalid === 1'b1 && rst_seen_low) fmt(1'b0, "m_axis_tvalid high during sort-domain reset");
      rst_seen_low = 1'b1;
      wait_valid = 1'b0;
    end else begin
      rst_seen_low = 1'b0;

      // Held beat must stay stable
      if (wait_valid) begin
        fmt(tvalid === 1'b1, "m_axis_tvalid dropped before the beat was accepted");
        if (tvalid === 1'b1) begin
          fmt(tdata === wait_data && tkeep === wait_keep && tlast === wait_last && tuser === wait_user,
              "beat changed while waiting for m_axis_tready");
        end
      end
      wait_valid = (tvalid === 1'b1) && (tready !== 1'b1);
      wait_data  = tdata;
      wait_keep  = tkeep;
      wait_last  = tlast;
      wait_user  = tuser;

      if (tvalid === 1'b1 && tready === 1'b1) begin
        axis_beats++;
        axis_last_beat_t = $time;
        w0 = word(tdata, 0);
        case (state)

          // Header
          ST_HEADER: begin
            fmt(tuser === 2'd1, $sformatf("expected a header beat, tuser %0d", tuser));
            fmt(tkeep === '1, "header tkeep not all ones");
            fmt(tlast === 1'b0, "header with tlast");
            fmt(w0[31:24] == 8'hA5, $sformatf("header magic 0x%02x", w0[31:24]));
            fmt(word(tdata, 1)[31:30] == 2'b00 && word(tdata, 3)[31:30] == 2'b00,
                "header unused bits of words 1 and 3 not zero");
            fmt(tdata[255:128] == '0, "header words 4 to 7 not zero");
            cur            = '0;
            cur.count      = int'(w0[15:0]);
            cur.epoch_hdr  = int'(w0[23:16]);
            cur.b          = int'(word(tdata, 1)[29:0]);
            cur.skipped    = int'(word(tdata, 2));
            cur.q          = int'(word(tdata, 3)[29:0]);
            cur.first_word = out_words.size();
            cur.t_header   = $time;
            if (cur.epoch_hdr < hdr_epochs.size()) cur.epoch_true = hdr_epochs[cur.epoch_hdr];
            else cur.epoch_true = -1;

            // Sequence order
            if (have_prev && !seq_relax) begin
              fmt(30'(cur.q - prev.q) == 30'(1 + cur.skipped),
                  $sformatf("slice Q %0d after Q %0d with %0d skipped", cur.q, prev.q, cur.skipped));
            end else if (have_prev) begin
              fmt(30'(cur.q - prev.q) != 0 && !(30'(cur.q - prev.q) >= 30'h2000_0000),
                  $sformatf("slice Q %0d not above Q %0d", cur.q, prev.q));
            end
            seq_relax   = 1'b0;
            words_left  = cur.count;
            state       = (cur.count > 0) ? ST_DATA : ST_TRAILER;
          end

          // Data
          ST_DATA: begin
            valid_words = (words_left > 8) ? 8 : words_left;
            keep_exp    = '0;
            for (int i = 0; i < valid_words; i++) keep_exp[4*i+:4] = 4'hF;
            fmt(tuser === 2'd0, $sformatf("expected a data beat, tuser %0d", tuser));
            fmt(tkeep === keep_exp, $sformatf("data tkeep 0x%08x, expected 0x%08x", tkeep, keep_exp));
            fmt(tlast === 1'b0, "data beat with tlast");
            for (int i = 0; i < 8; i++) begin
              if (i < valid_words) begin
                fmt(word(tdata, i)[4:0] == 5'd0, "hit word bits 4:0 not zero");
                fmt(int'(word(tdata, i)[31:28]) < LINKS, "hit word link number out of range");
                out_words.push_back(int'(word(tdata, i)));
                axis_hits++;
              end else begin
                fmt(word(tdata, i) == 32'd0, "unused data word not zero");
              end
            end
            words_left -= valid_words;
            cur.t_last_data = $time;
            if (words_left == 0) state = ST_TRAILER;
          end

          // Trailer
          default: begin
            fmt(tuser === 2'd2, $sformatf("expected a trailer beat, tuser %0d", tuser));
            fmt(tkeep === '1, "trailer tkeep not all ones");
            fmt(tlast === 1'b1, "trailer without tlast");
            fmt(w0[31:24] == 8'h5A, $sformatf("trailer magic 0x%02x", w0[31:24]));
            fmt(int'(w0[23:16]) == cur.epoch_hdr, "trailer epoch differs from header");
            fmt(w0[15:1] == '0, "trailer word 0 unused bits not zero");
            fmt(word(tdata, 7)[31:30] == 2'b00 && int'(word(tdata, 7)[29:0]) == cur.b,
                "trailer bucket number differs from header");
            for (int c = 0; c < CAUSE_N; c++) trailer_sum[c] += longint'(word(tdata, c + 1));
            cur.lost      = w0[0];
            cur.words     = out_words.size() - cur.first_word;
            cur.t_trailer = $time;
            slice_log.push_back(cur);
            prev      = cur;
            have_prev = 1'b1;
            state     = ST_HEADER;
          end
        endcase
      end
    end
  end

  // A reset of the sort domain drops the slice in progress
  always @(negedge rst_pin_n) begin
    state     = ST_HEADER;
    have_prev = 1'b0;
  end

endmodule
