// ============================================================================
// ahs_cdb_matrix.sv : pixel matrix with column drain and EoC buffers
// ============================================================================
/*verilator coverage_off*/
module ahs_cdb_matrix #(
    parameter int PAIRS  = 128,
    parameter int PAIR_W = 7
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [      11:0] ts_gray,
    output logic [PAIRS-1:0]  eoc_pending,
    input  logic              eoc_read,
    input  logic [PAIR_W-1:0] eoc_addr,
    output logic              eoc_rvalid,
    output logic [      31:0] eoc_rhit,
    output logic              eoc_repoch
);
  import ahs_tb_pkg::*;
  import ahs_cdb_tb_pkg::*;

  localparam int WHEEL = 8192;

  cdb_rng rng;

  // Epoch bit changes seen on the bus since time 0
  int     epoch_count = 0;
  bit     epoch_last  = 1'b0;
  bit     bus_seen    = 1'b0;

  // Hits on their way down the column, by arrival cycle modulo WHEEL
  int     wheel[WHEEL][$];

  // EoC buffers and pending flags with no hit behind them
  int     eoc[PAIRS][$];
  bit     ghost[PAIRS];

  // Read of the last cycle, answered in the next
  bit     read_valid;
  int     read_pair;
  longint read_at;
  longint last_read[PAIRS];
  bit     pending_before[PAIRS];

  // Words sent recently, so that every live hit has its own word
  longint word_used[bit [32:0]];

  initial begin
    eoc_pending = '0;
    eoc_rvalid  = 1'b0;
    eoc_rhit    = '0;
    eoc_repoch  = 1'b0;
    for (int p = 0; p < PAIRS; p++) begin
      ghost[p]     = 1'b0;
      last_read[p] = -100;
    end
    read_valid = 1'b0;
    read_pair  = 0;
    read_at    = 0;
  end

  function automatic void seed(input longint unsigned s);
    rng = new(s, 11);
  endfunction

  // Every hit and ghost is lost, as at a reset of the matrix; a read in
  // flight is answered empty
  function automatic void clear();
    for (int p = 0; p < PAIRS; p++) begin
      eoc[p].delete();
      ghost[p] = 1'b0;
    end
    for (int i = 0; i < WHEEL; i++) wheel[i].delete();
  endfunction

  // ==========================================================================
  // New hits
  // ==========================================================================
  function automatic int place(input int pair, input int side, input int row, input bit [10:0] ts,
                               input bit epoch_bit, input int epoch, input longint at, input int delay);
    cdb_hit_t  h;
    bit [32:0] key;
    int        id;
    h.pair       = pair;
    h.epoch_bit  = epoch_bit;
    h.epoch      = epoch;
    h.hit_cycle  = at;
    h.eoc_cycle  = at + delay;
    h.read_cycle = -1;
    h.return_cycle = -1;
    h.sent_cycle = -1;
    h.sent_count = 0;
    for (int tries = 0; tries < 64; tries++) begin
      h.word = {8'(2 * pair + side), 8'(row), ts, 5'(rng.next32())};
      key    = {epoch_bit, h.word};
      if (!word_used.exists(key) || at - word_used[key] > 200000) break;
    end
    word_used[{epoch_bit, h.word}] = at;
    id = hits.size();
    hits.push_back(h);
    wheel[int'((at + delay) % WHEEL)].push_back(id);
    return id;
  endfunction

  // A directed hit of pair 'pair' latched in this cycle, in its EoC after
  // 'delay' clocks
  function automatic int inject(input int pair, input int delay, input int row = -1);
    bit [10:0] ts;
    ts = gray_decode(ts_gray[10:0]);
    if (row < 0) row = rng.range(0, 255);
    return place(pair, rng.range(0, 1), row, ts, ts_gray[11], epoch_count + int'(ts_gray[11] != epoch_last),
                 cycle, (delay < 1) ? 1 : delay);
  endfunction

  function automatic int occupancy(input int pair);
    return eoc[pair].size();
  endfunction

  function automatic int total_waiting();
    int n;
    n = 0;
    for (int p = 0; p < PAIRS; p++) n += eoc[p].size();
    for (int i = 0; i < WHEEL; i++) n += wheel[i].size();
    return n;
  endfunction

  function automatic void make_ghost(input int pair);
    ghost[pair] = 1'b1;
    ghosts_made++;
  endfunction

  // ==========================================================================
  // Cycle
  // ==========================================================================
  always @(posedge clk) begin
    bit        bus_known;
    bit [10:0] ts;
    bit        ts_epoch;
    int        n;
    int        lo;
    int        hi;
    longint    next;
    int        slot;

    bus_known = !$isunknown(ts_gray) && rst_n === 1'b1;
    ts        = gray_decode(ts_gray[10:0]);
    ts_epoch  = ts_gray[11];
    if (!$isunknown(ts_gray)) begin
      if (bus_seen && ts_epoch != epoch_last) epoch_count++;
      epoch_last = ts_epoch;
      bus_seen   = 1'b1;
    end
    lo        = gen_pair_lo;
    hi        = (gen_pair_hi < 0 || gen_pair_hi >= PAIRS) ? PAIRS - 1 : gen_pair_hi;

    // hits of this cycle
    if (bus_known && !matrix_hold && hit_rate > 0.0) begin
      n = rng.poisson(hit_rate);
      for (int i = 0; i < n; i++) begin
        int unused;
        unused = place(rng.range(lo, hi), rng.range(0, 1), rng.range(0, 255), ts, ts_epoch, epoch_count, cycle,
                       rng.range(drain_min, drain_max));
      end
    end
    if (bus_known && ghost_rate > 0.0 && rng.uniform() < ghost_rate) begin
      int p;
      p = rng.range(lo, hi);
      if (!ghost[p]) make_ghost(p);
    end

    // the state of the next cycle
    next = cycle + 1;
    slot = int'(next % WHEEL);
    for (int i = 0; i < wheel[slot].size(); i++) begin
      int id;
      id = wheel[slot][i];
      if (eoc[hits[id].pair].size() < eoc_depth) begin
        eoc[hits[id].pair].push_back(id);
      end else begin
        hits[id].eoc_cycle = -1;
        matrix_lost++;
      end
    end
    wheel[slot].delete();

    // answer of the read in the last cycle, on the pins in the next
    if (read_valid) begin
      tb_return_t r;
      r.cycle      = next;
      r.read_cycle = read_at;
      r.pair       = read_pair;
      r.valid      = 1'b0;
      r.word       = '0;
      r.epoch_bit  = 1'b0;
      r.id         = -1;
      if (read_pair < PAIRS && eoc[read_pair].size() > 0) begin
        r.id                     = eoc[read_pair].pop_front();
        r.valid                  = 1'b1;
        r.word                   = hits[r.id].word;
        r.epoch_bit              = hits[r.id].epoch_bit;
        hits[r.id].read_cycle    = read_at;
        hits[r.id].return_cycle  = next;
      end else begin
        reads_empty++;
      end
      if (read_pair < PAIRS) ghost[read_pair] = 1'b0;
      returns_q.push_back(r);
      eoc_rvalid <= r.valid;
      eoc_rhit   <= r.valid ? r.word : 32'(rng.next32());
      eoc_repoch <= r.valid ? r.epoch_bit : 1'(rng.next32());
    end else begin
      eoc_rvalid <= 1'b0;
      eoc_rhit   <= 32'(rng.next32());
      eoc_repoch <= 1'(rng.next32());
    end

    // read strobe of this cycle
    read_valid = (eoc_read === 1'b1);
    read_pair  = int'(eoc_addr);
    read_at    = cycle;
    if (eoc_read === 1'b1) begin
      reads_total++;
      if ($isunknown(eoc_addr) || int'(eoc_addr) >= PAIRS) begin
        check(1'b0, $sformatf("read of pair %0d, outside the matrix", eoc_addr));
        read_pair = PAIRS;
      end else begin
        if (cycle - last_read[eoc_addr] <= READ_LATENCY) begin
          check(1'b0, $sformatf("pair %0d read at %0d, %0d clocks after its last read", eoc_addr, cycle,
                                cycle - last_read[eoc_addr]));
        end
        if (eoc_pending[eoc_addr] !== 1'b1 && !pending_before[eoc_addr]) reads_unpending++;
        last_read[eoc_addr] = cycle;
      end
    end

    begin
      int waiting;
      waiting = 0;
      for (int p = 0; p < PAIRS; p++) begin
        eoc_pending[p] <= (eoc[p].size() > 0) || ghost[p];
        pending_before[p] = (eoc_pending[p] === 1'b1);
        waiting += eoc[p].size();
      end
      if (waiting > eoc_peak) eoc_peak = waiting;
    end
  end

endmodule
