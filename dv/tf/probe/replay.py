#!/usr/bin/env python3
# ============================================================================
# replay.py : slot loop replay of the rate test
# ============================================================================
"""Replays the loop probe's step dump (+LOOP_DUMP=file) of the rate test
through the slot loop, clock by clock, with the enumerator of release 1.0
(one clock per candidate) or with the pair cut."""

import argparse
import collections
import math
import sys

FIFO_DEPTH = 16
SLOTS = 4
START_DELAY = 3
STARTS_IN_FLIGHT = 3
RECORD_FIFO = 16
SCAN_STAGES = 2
MARKER_TO_OUT = 28
TARGET = 128

HEADER, TRACK, TRAILER = 1, 0, 2


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


# ----------------------------------------------------------------------------
# Probe dump
# ----------------------------------------------------------------------------
class Seed:
    def __init__(self, fields, h):
        self.h = h
        self.prev = int(fields[3]) == 1
        self.index = int(fields[4])
        self.inner = numbers(fields[6], 2 * h)
        self.outer = numbers(fields[7], 2 * h)

    def outer_of(self, inner):
        """Outer numbers that pair with an inner number, exactly once."""
        if self.prev and inner < self.h:
            return [o for o in self.outer if o >= self.h]
        return self.outer

    def pairs(self):
        return sum(len(self.outer_of(i)) for i in self.inner)


def numbers(text, width):
    value = int(text.replace("x", "0").replace("X", "0"), 16)
    return [n for n in range(width) if (value >> n) & 1]


class Run:
    def __init__(self, path, h):
        self.h = h
        self.offers, self.hits, self.trailers = [], [], []
        self.takes, self.markers, self.packets = [], [], []
        self.entries, self.steps, self.stalls = [], [], {}
        with open(path) as dump:
            for line in dump:
                self.parse(line.split())

    def parse(self, f):
        kind = f[0]
        if kind == "O":
            self.offers.append(int(f[1]))
        elif kind == "S":
            self.hits.append(int(f[2]))
        elif kind == "T":
            self.trailers.append(int(f[1]))
        elif kind == "C":
            self.entries.append(({}, {}, {}))
        elif kind == "E":
            layer, index, phi, z, tick = map(int, f[1:])
            self.entries[-1][layer][index] = (phi, z, tick)
        elif kind == "K":
            self.takes.append(int(f[1]))
        elif kind == "R":
            if int(f[2]) == HEADER:
                self.steps.append([])
            elif int(f[2]) == TRACK:
                self.steps[-1].append(Seed(f, self.h))
        elif kind == "M":
            self.markers.append(int(f[1]))
        elif kind == "P":
            self.packets.append(int(f[1]))
        elif kind == "X":
            self.stalls = {f[i]: int(f[i + 1]) for i in range(1, len(f) - 1, 2)}

    def beats(self, b):
        return 2 + math.ceil(self.hits[b] / 8)

    def entry(self, step, layer, number):
        """Window fields of hit number 0 to 2H - 1 of a step's two slots."""
        if number < self.h:
            return self.entries[step - 1][layer][number]
        return self.entries[step][layer][number - self.h]

    def measured(self):
        """Latency and hold-off of the run, as the rate test counts them."""
        latency = [p - t for p, t in zip(self.packets, self.trailers)]
        held = sum(t - o + 1 - self.beats(b) for b, (o, t) in enumerate(zip(self.offers, self.trailers)))
        clocks = self.trailers[-1] - self.offers[0] + 6
        return latency, held, clocks


# ----------------------------------------------------------------------------
# Enumerator work of one seed record, as groups of (narrowing clocks, items)
# ----------------------------------------------------------------------------
class Cut:
    def __init__(self, args):
        self.ratio_phi, self.ratio_z = args.ratio_phi, args.ratio_z
        self.wp_pair, self.wz_pair = args.wp_pair, args.wz_pair

    def passes(self, seed, inner, outer):
        phi_m, z_m, _ = seed
        phi_i, z_i, _ = inner
        phi_o, z_o, _ = outer
        a = signed16(phi_m - phi_i)
        pphi = (phi_m + ((a * self.ratio_phi) >> 12)) & 0xFFFF
        pz = z_m + (((z_m - z_i) * self.ratio_z) >> 12)
        phi_ok = self.ratio_phi == 0 or abs(signed16(phi_o - pphi)) <= self.wp_pair
        z_ok = self.ratio_z == 0 or abs(z_o - pz) <= self.wz_pair
        return phi_ok and z_ok


def groups_release(run, step, seed, args, tally):
    """Release 1.0: one clock and one item per candidate."""
    count = min(seed.pairs(), args.cand_max)
    tally["candidates"] += count
    return [1] * count


def groups_cut(run, step, seed, args, tally):
    """Pair cut: LANES inner hits per pick, surviving pairs up to the cap."""
    middle = run.entry(step, 1, seed.index + (0 if seed.prev else run.h))
    issued = 0
    per_inner = []
    for i in seed.inner:
        inner = run.entry(step, 0, i)
        kept = sum(1 for o in seed.outer_of(i) if args.cut.passes(middle, inner, run.entry(step, 2, o)))
        items = min(kept, args.cand_max - issued)
        issued += items
        per_inner.append(items)
        tally["cut"] += len(seed.outer_of(i)) - kept
        tally["cap"] += kept - items
    tally["candidates"] += issued
    tally["narrowing"] += math.ceil(len(per_inner) / args.lanes)
    tally["inner"] += len(per_inner)
    return [sum(per_inner[k:k + args.lanes]) for k in range(0, len(per_inner), args.lanes)]


# ----------------------------------------------------------------------------
# Enumerators, one clock per call
# ----------------------------------------------------------------------------
# A record is (kind, step, picks), where picks lists the items of each pick.
# clock() issues at most one item, reports a trailer marker through
# on_marker, and returns whether it took the record at the head of records.
class ReleaseEnumerator:
    """Release 1.0: the current record's candidates issue one per clock."""

    def __init__(self, args):
        self.cur = None

    def clock(self, t, records, on_marker):
        last = False
        if self.cur is not None:
            kind, left, step = self.cur
            if kind == TRAILER:
                on_marker(step, t)
            last = left == 1
            self.cur = None if last else (kind, left - 1, step)
        load = bool(records) and self.cur is None
        if load:
            kind, step, picks = records.popleft()
            self.cur = (kind, sum(picks) if kind == TRACK else 1, step)
        return load

    @staticmethod
    def work(picks):
        return sum(picks)


class NarrowEnumerator:
    """Pair cut: the record stage picks an inner hit or a marker per clock
    into the narrowing lane, an inner hit left without a candidate is
    dropped at its end, and the others wait in the group FIFO for the issue
    stage. A pick reserves a FIFO entry until it is dropped or issued."""

    def __init__(self, args):
        self.stages = args.depth - 2
        self.fifo_depth = args.group_depth
        self.overlap = args.overlap
        self.record = None
        self.lane = {}
        self.groups = collections.deque()
        self.cur = None
        self.reserved, self.room = 0, True

    def clock(self, t, records, on_marker):
        drop = False
        out = self.lane.pop(t, None)
        if out is not None:
            if out[0] != TRACK or out[1] > 0:
                self.groups.append(out)
            else:
                drop = True

        # issue stage
        if self.cur is not None:
            kind, left, step = self.cur
            if kind == TRAILER:
                on_marker(step, t)
            self.cur = None if left == 1 else (kind, left - 1, step)
        issue_load = bool(self.groups) and self.cur is None
        if issue_load:
            self.cur = self.groups.popleft()

        # record stage
        pick = self.record is not None and self.room
        if pick:
            kind, step, picks = self.record
            self.lane[t + self.stages] = (kind, picks[0], step)
            self.record = (kind, step, picks[1:]) if len(picks) > 1 else None
        busy = self.lane or self.groups or self.cur
        load = bool(records) and self.record is None and (self.overlap or not busy)
        if load:
            kind, step, picks = records.popleft()
            self.record = (kind, step, picks if kind == TRACK else [1])
        self.reserved += pick - drop - issue_load
        self.room = self.reserved != self.fifo_depth
        return load

    @staticmethod
    def work(picks):
        return len(picks) + sum(max(items - 1, 0) for items in picks)


# ----------------------------------------------------------------------------
# Slot loop, one clock per iteration
# ----------------------------------------------------------------------------
class Step:
    def __init__(self):
        self.offer = self.trailer_in = self.commit = self.take = None
        self.scan_end = self.marker = None
        self.scan_work = self.enum_work = 0


def replay(run, args, groups_of):
    enumerator_work = (ReleaseEnumerator if args.model == "release" else NarrowEnumerator).work
    slices = len(run.hits)
    t0 = run.offers[0]
    schedule = [t0 + math.floor(b * args.period + 1e-9) for b in range(slices)]
    tally = collections.Counter()

    # beats of each slice with their clocks at the receiver head
    beats = []
    for b in range(slices):
        n = run.hits[b]
        seq = [("header", 1)]
        seq += [("data", math.ceil(min(8, n - 8 * k) / 2)) for k in range(math.ceil(n / 8))]
        seq.append(("trailer", 1))
        beats.append(seq)

    # scan records of each step: seeds with their enumerator groups
    records = []
    for k in range(slices):
        seeds = [[] if s.pairs() == 0 else groups_of(run, k, s, args, tally) for s in run.steps[k]]
        prev_seeds = len(run.entries[k - 1][1]) if k > 0 else 0
        seeds += [[]] * (prev_seeds + len(run.entries[k][1]) - len(seeds))
        records.append(seeds)
        tally["scan"] += len(seeds) + 2

    steps = [Step() for _ in range(slices)]
    for k, seeds in enumerate(records):
        steps[k].scan_work = len(seeds) + 2
        steps[k].enum_work = 2 + sum(enumerator_work(seed) for seed in seeds)

    held = 0
    source, beat, ready_at = 0, 0, schedule[0]
    fifo = collections.deque()
    level = 0
    head_left = None
    starts_recent = collections.deque()
    commits = collections.deque()
    store_start = []
    release = [None] * slices
    queue = collections.deque()
    next_commit = 0
    scan_step, scan_left, reserved, room = None, None, 0, True
    pipe = {}
    record_fifo = collections.deque()
    enumerator = (ReleaseEnumerator if args.model == "release" else NarrowEnumerator)(args)

    def on_marker(step, t):
        steps[step].marker = t
        if step > 0:
            release[step - 1] = t

    t = t0
    while steps[-1].marker is None:
        # scan stage 2 to the record FIFO, and the enumerator
        issued = pipe.pop(t - SCAN_STAGES, None)
        drop = issued is not None and issued[0] == TRACK and not issued[2]
        if issued is not None and not drop:
            record_fifo.append(issued)
        load = enumerator.clock(t, record_fifo, on_marker)

        # step queue and scan, one record per clock
        while commits and commits[0] == t:
            commits.popleft()
            queue.append(next_commit)
            steps[next_commit].commit = t
            next_commit += 1
        issue = None
        if scan_step is None:
            if room and queue:
                scan_step = queue.popleft()
                steps[scan_step].take = t
                scan_left = [(TRACK, scan_step, g) for g in records[scan_step]] + [(TRAILER, scan_step, None)]
                issue = (HEADER, scan_step, None)
        elif room:
            issue = scan_left.pop(0)
            if issue[0] == TRAILER:
                steps[scan_step].scan_end = t
                scan_step = None
        if issue is not None:
            pipe[t] = issue
        reserved += (issue is not None) - drop - load
        room = reserved != RECORD_FIFO

        # store: free slots, a slot released in this clock counting as free
        busy = sum(1 for b, at in enumerate(store_start) if at <= t - 1 and (release[b] is None or release[b] > t))
        while starts_recent and starts_recent[0] < t - STARTS_IN_FLIGHT:
            starts_recent.popleft()
        free = SLOTS - busy

        # receiver head
        pop = False
        if level > 0:
            b, kind, clocks = fifo[0]
            if head_left is None:
                head_left = clocks
            if kind == "header":
                if free > len(starts_recent):
                    starts_recent.append(t)
                    store_start.append(t + START_DELAY)
                    pop = True
            else:
                head_left -= 1
                if head_left == 0:
                    pop = True
                    if kind == "trailer":
                        commits.append(t + START_DELAY)
            if pop:
                fifo.popleft()
                head_left = None

        # source: beats on consecutive clocks, headers not before schedule
        take = False
        if source < slices and t >= ready_at:
            if beat == 0 and steps[source].offer is None:
                steps[source].offer = t
            if level < FIFO_DEPTH:
                take = True
                kind, clocks = beats[source][beat]
                fifo.append((source, kind, clocks))
                if kind == "trailer":
                    steps[source].trailer_in = t
                beat += 1
                ready_at = t + 1
                if beat == len(beats[source]):
                    source, beat = source + 1, 0
                    if source < slices:
                        ready_at = max(t + 1, schedule[source])
            else:
                held += 1
        level += take - pop
        t += 1

    latency = [s.marker + MARKER_TO_OUT - s.trailer_in for s in steps]
    clocks = steps[-1].trailer_in - t0 + 6
    return latency, held, clocks, steps, tally


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def breakdown(step, latency):
    """Clocks of one step by stage, as the latency budget lists them."""
    return {
        "unpack": step.commit - START_DELAY - step.trailer_in,
        "geometry": START_DELAY,
        "queue wait": step.take - step.commit,
        "scan": step.scan_end - step.take,
        "enumeration": step.marker - step.scan_end,
        "read, fit, output": MARKER_TO_OUT,
        "total": latency,
    }


def worst_run(work, period):
    """Run of steps whose work most exceeds their bucket periods."""
    best, start, excess, first = (0.0, 0, 0), 0, 0.0, 0
    for k, clocks in enumerate(work):
        if excess <= 0:
            excess, first = 0.0, k
        excess += clocks - period
        if excess > best[0]:
            best = (excess, first, k - first + 1)
    excess, first, count = best
    return first, count, sum(work[first:first + count])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dumps", nargs="+", help="probe dumps, one per seed, as SEED=FILE")
    parser.add_argument("--model", choices=("release", "cut"), default="release")
    parser.add_argument("--lanes", type=int, default=1, help="inner hits narrowed per clock")
    parser.add_argument("--depth", type=int, default=None, help="clocks from record load to issue")
    parser.add_argument("--group-depth", type=int, default=16, help="entries of the group FIFO")
    parser.add_argument("--drained", dest="overlap", action="store_false",
                        help="a record enters the narrowing only once every item before it has issued")
    parser.add_argument("--period", type=float, default=14.4, help="clocks between slice starts")
    parser.add_argument("--cand-max", type=int, default=15)
    parser.add_argument("--ratio-phi", type=int, default=27790)
    parser.add_argument("--ratio-z", type=int, default=27790)
    parser.add_argument("--wp-pair", type=int, default=1536)
    parser.add_argument("--wz-pair", type=int, default=768)
    parser.add_argument("--h", type=int, default=32)
    parser.add_argument("--check", nargs=2, type=float, metavar=("CLOCKS", "POINTS"),
                        help="fail when the replay misses a measured worst latency or hold-off by more")
    parser.add_argument("--steps", action="store_true", help="list replayed steps that differ from the dump")
    parser.add_argument("--worst", action="store_true", help="clocks by stage of each seed's worst step")
    args = parser.parse_args()
    args.cut = Cut(args)
    if args.depth is None:
        args.depth = 1 if args.model == "release" else 9
    groups_of = groups_release if args.model == "release" else groups_cut
    failed = False

    print(f"model {args.model}, lanes {args.lanes}, depth {args.depth}, group FIFO {args.group_depth}, "
          f"records {'pipelined' if args.overlap else 'drained'}")
    print(f"{'seed':>4} {'worst':>6} {'worst':>6} {'held':>6} {'held':>6} {'scan':>6} {'marks':>6} {'narrow':>6} "
          f"{'cands':>6} {'steps':>6} {'margin':>6}")
    print(f"{'':>4} {'meas':>6} {'replay':>6} {'meas':>6} {'replay':>6} {'/step':>6} {'/step':>6} {'/step':>6} "
          f"{'/step':>6} {'>128':>6} {'':>6}")
    for item in args.dumps:
        seed, path = item.split("=", 1)
        run = Run(path, args.h)
        m_latency, m_held, m_clocks = run.measured()
        latency, held, clocks, steps, tally = replay(run, args, groups_of)
        n = len(steps)
        print(f"{seed:>4} {max(m_latency):>6} {max(latency):>6} {100 * m_held / m_clocks:>6.2f} "
              f"{100 * held / clocks:>6.2f} {tally['scan'] / n:>6.2f} {2:>6} {tally['narrowing'] / n:>6.2f} "
              f"{tally['candidates'] / n:>6.2f} {sum(x > TARGET for x in latency):>6} {TARGET - max(latency):>6}")
        if args.check:
            latency_error = abs(max(latency) - max(m_latency))
            held_error = abs(100 * held / clocks - 100 * m_held / m_clocks)
            if latency_error > args.check[0] or held_error > args.check[1]:
                print(f"     replay misses seed {seed} by {latency_error} clocks and {held_error:.2f} % points")
                failed = True
        if args.model == "cut":
            print(f"     cut {tally['cut'] / n:.2f} and cap {tally['cap'] / n:.2f} pairs per step, "
                  f"{tally['inner'] / n:.2f} matching inner hits per step")
        if args.worst:
            k = max(range(n), key=lambda x: latency[x])
            parts = ", ".join(f"{name} {value}" for name, value in breakdown(steps[k], latency[k]).items())
            print(f"     worst step {k}: {parts}")
            stages = [breakdown(s, x) for s, x in zip(steps, latency)]
            parts = ", ".join(f"{name} {max(b[name] for b in stages)}" for name in stages[0])
            print(f"     worst of each stage: {parts}")
            for unit in ("scan", "enum"):
                work = [getattr(s, unit + "_work") for s in steps]
                first, count, clocks = worst_run(work, args.period)
                print(f"     worst {unit} run: steps {first} to {first + count - 1}, {clocks} clocks of work in "
                      f"{count * args.period:.1f}, {max(work)} in the longest step")
        if args.steps:
            for k, s in enumerate(steps):
                got = (s.offer, s.trailer_in, s.take, s.marker)
                want = (run.offers[k], run.trailers[k], run.takes[k], run.markers[k])
                if got != want:
                    print(f"     step {k}: replay {got}, dump {want}")
    if args.check:
        print(f"replay {'FAILED' if failed else 'within'} {args.check[0]:g} clocks and {args.check[1]:.2f} % points")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
