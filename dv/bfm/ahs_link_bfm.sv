// ============================================================================
// ahs_link_bfm.sv : sensor link, hit generator, framer and faults
// ============================================================================
module ahs_link_bfm #(
    parameter int LINK = 0
) (
    input  logic       clk,
    input  logic       rst_n,
    input  longint     seed,
    output logic [7:0] phy_data,
    output logic       phy_k,
    output logic       phy_code_err,
    output logic       phy_disp_err
);
  import ahs_tb_pkg::*;

  localparam bit [7:0] AHS_IDLE_DATA = 8'hBC;
  localparam int       AHS_MAX_HITS  = 16;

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

  // Hits waiting for their lateness, sorted by release edge
  int              pend_hit[$];
  longint          pend_rel[$];

  // Hits ready for a frame
  int              ready_hit[$];
  longint          ready_since[$];

  // Bytes of the frame in progress: {code_err, k, data}
  bit        [9:0] tx_bytes[$];
  byte             counter;

  initial begin
    phy_data     = AHS_IDLE_DATA;
    phy_k        = 1'b1;
    phy_code_err = 1'b0;
    phy_disp_err = 1'b0;
    counter      = 8'h00;
  end

  // ==========================================================================
  // Poisson count per tick
  // ==========================================================================
  function automatic int poisson(input real lambda);
    real u, p, f;
    int  k;
    if (lambda <= 0.0) return 0;
    u = rnd_real();
    p = $exp(-lambda);
    f = p;
    k = 0;
    while (u > f && k < 64) begin
      k++;
      p = p * lambda / k;
      f = f + p;
    end
    return k;
  endfunction

  // ==========================================================================
  // Frame builder
  // ==========================================================================
  function automatic int hits_before(input int pos, input int n);
    int h;
    if (pos <= 2) return 0;
    h = (pos - 3) / 4;
    return (h > n) ? n : h;
  endfunction

  function automatic bit chance(input real rate);
    if (rate <= 0.0) return 1'b0;
    return rnd_real() < rate;
  endfunction

  task automatic build_frame(input longint comma_edge, input int max_hits);
    frame_rec_t fr;
    bit   [7:0] body[$];
    bit  [15:0] crc;
    int         n;
    int         fault;
    int         pos;
    int         len;
    int         ep;
    bit         epbit;
    hit_rec_t   h;

    // Leading hits of one epoch
    n  = 0;
    ep = (ready_hit.size() > 0) ? hit_log[ready_hit[0]].epoch : epoch_at(comma_edge - 1);
    while (n < max_hits && n < ready_hit.size() && hit_log[ready_hit[n]].epoch == ep) n++;
    if (ep < epoch_bit_of.size()) epbit = epoch_bit_of[ep];
    else epbit = 1'b0;

    // Fault of this frame
    fault = bfm_next_fault[LINK];
    bfm_next_fault[LINK] = FAULT_NONE;
    if (fault == FAULT_NONE) begin
      if (chance(bfm_crc_rate[LINK])) fault = FAULT_CRC;
      else if (chance(bfm_jump_rate[LINK])) fault = FAULT_JUMP;
      else if (chance(bfm_sym_rate[LINK])) fault = FAULT_SYM;
      else if (chance(bfm_trunc_rate[LINK])) fault = FAULT_TRUNC;
      else if (chance(bfm_epoch_rate[LINK])) fault = FAULT_EPOCH;
      else if (chance(bfm_lol_rate[LINK])) fault = FAULT_LOL;
    end
    if (fault == FAULT_JUMP) counter = counter + 8'(1 + rnd_upto(40));
    if (fault == FAULT_EPOCH) epbit = ~epbit;

    // Body: counter, count/epoch, hits
    body.push_back(counter);
    body.push_back({epbit, 2'b00, 5'(n)});
    for (int i = 0; i < n; i++) begin
      h = hit_log[ready_hit[i]];
      body.push_back(h.column);
      body.push_back(h.row);
      body.push_back(8'({h.ts, h.tot} >> 8));
      body.push_back(8'({h.ts, h.tot}));
    end
    crc = 16'hFFFF;
    foreach (body[i]) crc = crc_byte(crc, body[i]);
    if (fault == FAULT_CRC) crc = crc ^ (16'h0001 << rnd_upto(15));
    body.push_back(crc[15:8]);
    body.push_back(crc[7:0]);

    // Bytes on the link, frame positions 0 .. 4 + 4n
    tx_bytes.push_back({1'b0, 1'b1, AHS_IDLE_DATA});
    foreach (body[i]) tx_bytes.push_back({1'b0, 1'b0, body[i]});
    len = 5 + 4 * n;

    fr.link       = LINK;
    fr.kind       = FK_GOOD;
    fr.first_hit  = frame_hits.size();
    fr.nhits      = n;
    fr.parsed     = n;
    fr.comma_edge = comma_edge;
    fr.epoch      = ep;
    fr.epoch_bit  = epbit;
    fr.counter    = counter;
    fr.wild       = 1'b0;
    case (fault)
      FAULT_CRC: fr.kind = FK_CRC;
      FAULT_SYM: begin
        pos = 1 + rnd_upto(len - 2);
        tx_bytes[tx_bytes.size() - len + pos][9] = 1'b1;
        fr.kind   = FK_CODE;
        fr.parsed = hits_before(pos, n);
      end
      FAULT_TRUNC: begin
        pos = 2 + rnd_upto(len - 3);
        while (len > pos) begin
          void'(tx_bytes.pop_back());
          len--;
        end
        fr.kind   = FK_CODE;
        fr.parsed = hits_before(pos, n);
      end
      FAULT_SYM_RUN: begin
        for (int i = 1; i <= 16 && i < len; i++) tx_bytes[tx_bytes.size() - len + i][9] = 1'b1;
        fr.kind   = FK_CODE_LOL;
        fr.parsed = 0;
      end
      FAULT_LOL: begin
        pos = 1 + rnd_upto(len - 4);
        for (int i = 0; i < 4; i++) tx_bytes[tx_bytes.size() - (5 + 4 * n) + pos + i][9] = 1'b1;
        fr.kind   = FK_CODE_LOL;
        fr.parsed = hits_before(pos, n);
      end
      default: ;
    endcase
    fr.last_edge = comma_edge + len - 1;

    // Hits leave the ready queue and point at their frame
    for (int i = 0; i < n; i++) begin
      hit_log[ready_hit[0]].frame = frame_log.size();
      frame_hits.push_back(ready_hit[0]);
      void'(ready_hit.pop_front());
      void'(ready_since.pop_front());
    end
    frame_log.push_back(fr);
    counter = counter + 8'd1;
    bfm_hits_sent[LINK] += n;
  endtask

  // ==========================================================================
  // One slot per link clock, driven at the falling edge
  // ==========================================================================
  always @(negedge clk) begin
    longint   edge_next;
    longint   now_edge;
    int       count;
    int       e;
    hit_rec_t h;
    int       at;
    bit [9:0] b;

    if (!seeded) begin
      rng    = seed_mix(seed, LINK + 101);
      seeded = 1'b1;
    end
    edge_next = link_edge_at($time) + 1;
    now_edge  = edge_next - 1;

    // Hit generation
    if (bfm_gen[LINK] && !bfm_babble[LINK]) begin
      count = poisson(bfm_rate[LINK]);
      e     = epoch_at(now_edge);
      for (int i = 0; i < count; i++) begin
        h.link   = LINK;
        h.epoch  = e;
        h.t_true = int'(now_edge - epoch_start[e]);
        h.frame  = -1;
        h.column = 8'(rnd32());
        h.row    = 8'(rnd32());
        h.tot    = 5'(rnd32());
        h.ts     = 11'(h.t_true);
        hit_log.push_back(h);
        at = pend_rel.size();
        pend_rel.push_back(now_edge + rnd_upto(bfm_late_max[LINK]));
        pend_hit.push_back(hit_log.size() - 1);
        // keep sorted by release edge
        while (at > 0 && pend_rel[at-1] > pend_rel[at]) begin
          longint tr;
          int     th;
          tr = pend_rel[at-1];
          pend_rel[at-1] = pend_rel[at];
          pend_rel[at] = tr;
          th = pend_hit[at-1];
          pend_hit[at-1] = pend_hit[at];
          pend_hit[at] = th;
          at--;
        end
      end
    end

    // Injected hits go to the ready queue at once
    for (int i = 0; i < inject_q.size(); i++) begin
      if (hit_log[inject_q[i]].link == LINK) begin
        ready_hit.push_back(inject_q[i]);
        ready_since.push_back(now_edge);
        inject_q.delete(i);
        i--;
      end
    end

    // Released hits
    while (pend_rel.size() > 0 && pend_rel[0] <= now_edge) begin
      ready_hit.push_back(pend_hit[0]);
      ready_since.push_back(now_edge);
      void'(pend_hit.pop_front());
      void'(pend_rel.pop_front());
    end

    // Frame start
    if (tx_bytes.size() == 0 && !bfm_babble[LINK] && !bfm_hold[LINK]) begin
      if (bfm_empty_frames[LINK] > 0) begin
        bfm_empty_frames[LINK]--;
        build_frame(edge_next, 0);
      end else if (ready_hit.size() >= AHS_MAX_HITS ||
          (ready_hit.size() > 0 && (now_edge - ready_since[0] >= bfm_wait[LINK] || bfm_flush[LINK]))) begin
        build_frame(edge_next, AHS_MAX_HITS);
      end
    end
    if (ready_hit.size() == 0) bfm_flush[LINK] = 1'b0;
    bfm_queued[LINK]   = ready_hit.size() + pend_hit.size();
    bfm_busy_now[LINK] = (tx_bytes.size() > 0);

    // Drive
    if (bfm_babble[LINK]) begin
      phy_k        = chance(0.15);
      phy_data     = (phy_k && chance(0.5)) ? AHS_IDLE_DATA : 8'(rnd32());
      phy_code_err = chance(0.04);
      phy_disp_err = chance(0.04);
      if (phy_code_err || phy_disp_err) bfm_symbols[LINK]++;
      if (bfm_util_on) bfm_busy[LINK]++;
    end else if (tx_bytes.size() > 0) begin
      b            = tx_bytes.pop_front();
      phy_data     = b[7:0];
      phy_k        = b[8];
      phy_code_err = b[9];
      phy_disp_err = 1'b0;
      if (b[9]) bfm_symbols[LINK]++;
      if (bfm_util_on) bfm_busy[LINK]++;
    end else begin
      phy_data     = AHS_IDLE_DATA;
      phy_k        = 1'b1;
      phy_code_err = 1'b0;
      phy_disp_err = 1'b0;
    end
    if (bfm_util_on) bfm_slots[LINK]++;
  end

endmodule
