#!/usr/bin/env python3
# ============================================================================
# draw.py : draws the mutant lines once and writes the table
# ============================================================================
"""Draws 15 control and 15 data lines of a block's RTL with shuf and gives
each the first fault of a fixed operator list that applies. The sorter's rows
were drawn first; `draw.py tf` adds the track finder's rows once and
`draw.py cdb` the hit buffer's. Later draws only add rows. The faults are deliberate test bugs, applied to copies only."""
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"

# fixed operator list, first match wins
OPERATORS = [
    ("==", "!="), ("!=", "=="), ("&&", "||"), ("||", "&&"), (">=", ">"),
    (" < ", " <= "), (" + ", " - "), (" - ", " + "), ("1'b1", "1'b0"),
    ("1'b0", "1'b1"), ("!", ""), ("~", ""),
]

# test that should catch a fault of each file
TESTS = {
    "ahs_link_rx.v": "uc2", "ahs_run_ctrl.v": "run_ctrl", "ahs_link_regs.v": "regs",
    "ahs_link_cdc.v": "unit:cdc", "ahs_xing_ctrl.v": "unit:cdc", "ahs_dc_ram.v": "unit:cdc",
    "ahs_tick_sync.v": "uc1", "ahs_hit_filter.v": "faults", "ahs_ts_ext.v": "corners",
    "ahs_bank_router.v": "unit:store", "ahs_bucket_store.v": "unit:store",
    "ahs_sp_ram.v": "unit:store", "ahs_readout_seq.v": "run_ctrl",
    "ahs_seq_time.v": "run_ctrl", "ahs_seq_read.v": "run_ctrl",
    "ahs_epoch_fifo.v": "run_ctrl", "ahs_slice_packer.v": "uc1",
    "ahs_ctrl_status.v": "regs", "ahs_apb_slave.v": "regs", "ahs_sync_bit.v": "reset_sort",
    "ahs_reset_sync.v": "reset_sort",
}
# the track finder's files and their tests; the generated table is left out
TF_TESTS = {
    "ahs_tf_slice_rx.v": "tf:format", "ahs_tf_geom.v": "tf:smoke",
    "ahs_tf_hit_store.v": "tf:epoch", "ahs_tf_seed_scan.v": "tf:corners",
    "ahs_tf_pair_enum.v": "tf:corners", "ahs_tf_popcount.v": "tf:overload",
    "ahs_tf_fit.v": "tf:smoke", "ahs_tf_rsqrt.v": "tf:smoke", "ahs_tf_recip.v": "tf:smoke",
    "ahs_tf_mul.v": "tf:smoke", "ahs_tf_add.v": "tf:smoke", "ahs_tf_delay.v": "tf:smoke",
    "ahs_tf_track_out.v": "tf:backpressure", "ahs_tf_regs.v": "tf:regs",
}
# the hit buffer's files and their tests
CDB_TESTS = {
    "ahs_cdb_timebase.v": "cdb:ts_reset", "ahs_cdb_eoc_read.v": "cdb:pair_enable",
    "ahs_cdb_trigger.v": "cdb:triggered", "ahs_cdb_buffer.v": "cdb:expiry",
    "ahs_cdb_rf_ram.v": "cdb:triggerless", "ahs_cdb_framer.v": "cdb:keepalive",
    "ahs_cdb_regs.v": "cdb:regs", "ahs_cdb_top.v": "cdb:smoke",
}

SKIP = re.compile(r"^\s*(//|`|input|output|inout|wire|reg|integer|genvar|localparam|"
                  r"parameter|module|endmodule|end|begin|else\s*$|\)|assert|cover)"
                  r"|\bfor\s*\(|begin\s*:")
RESET = re.compile(r"if\s*\(\s*!\s*rst_n\s*\)")
CONTROL = re.compile(r"\bif\b|\bcase\b|state|valid|ready|hold|clear|==|!=")


def first_fault(code):
    for old, new in OPERATORS:
        if old == "!" and not re.search(r"!(?!=)", code):
            continue
        if old in code:
            return old, new
    return None


def shuffled(lines, word):
    text = "\n".join(lines) + "\n"
    seed = subprocess.run(["bash", "-c", f"yes {word} | head -c 65536"],
                          capture_output=True).stdout
    pathlib.Path("/tmp/ahs_shuf_seed").write_bytes(seed)
    out = subprocess.run(["shuf", "--random-source=/tmp/ahs_shuf_seed"],
                         input=text, capture_output=True, text=True, check=True)
    return out.stdout.splitlines()


def main():
    block = sys.argv[1] if len(sys.argv) > 1 else "sorter"
    if block == "sorter":
        folder, tests, word, prefix = ROOT / "rtl", TESTS, "axbridge", ""
        if TABLE.exists():
            sys.exit("mutants.tsv exists; the draw is done once")
    elif block == "tf":
        folder, tests, word, prefix = ROOT / "rtl" / "tf", TF_TESTS, "axbridge-tf", "tf/"
        if not TABLE.exists() or "\ttf/" in TABLE.read_text():
            sys.exit("the track finder rows are drawn once, after the sorter's")
    elif block == "cdb":
        folder, tests, word, prefix = ROOT / "rtl" / "cdb", CDB_TESTS, "axbridge-cdb", "cdb/"
        if not TABLE.exists() or "\tcdb/" in TABLE.read_text():
            sys.exit("the hit buffer rows are drawn once, after the sorter's")
    else:
        sys.exit("usage: draw.py [sorter|tf|cdb]")
    candidates = {"control": [], "data": []}
    for path in sorted(folder.glob("ahs_*.v")):
        if path.name not in tests:
            continue
        depth = 0
        for number, line in enumerate(path.read_text().splitlines(), 1):
            code = line.split("//")[0].rstrip()
            # reset branches hold start values, not behaviour under test
            if depth == 0 and RESET.search(code):
                depth = code.count("begin") - code.count("end") or 1
                continue
            if depth > 0:
                if depth == 1 and re.match(r"\s*end\s+else\b", code):
                    depth = 0
                    continue
                depth += len(re.findall(r"\bbegin\b", code))
                depth -= len(re.findall(r"\bend\b", code))
                continue
            if not code.strip() or SKIP.search(code) or first_fault(code) is None:
                continue
            kind = "control" if CONTROL.search(code) else "data"
            candidates[kind].append(f"{path.name}\t{number}")
    rows = []
    for kind in ("control", "data"):
        for entry in shuffled(candidates[kind], word)[:15]:
            name, number = entry.split("\t")
            code = (folder / name).read_text().splitlines()[int(number) - 1]
            old, new = first_fault(code.split("//")[0])
            rows.append((kind, prefix + name, number, old, new, tests[name], code.strip()))
    if block == "sorter":
        with TABLE.open("w") as table:
            table.write("# Deliberate test bugs: each row is applied to a copy of rtl/ only.\n")
            table.write("# id\tkind\tfile\tline\told\tnew\ttest\ttext\n")
    first = 1 + sum(1 for line in TABLE.read_text().splitlines() if re.match(r"M\d+\t", line))
    with TABLE.open("a") as table:
        for index, row in enumerate(rows, first):
            table.write(f"M{index:02d}\t" + "\t".join(row) + "\n")


if __name__ == "__main__":
    main()
