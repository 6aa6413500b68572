#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run one-line RTL faults
# =============================================================================
"""Draw one-line faults into dv/mutants/mutants.tsv, or run the table.

draw: lines are drawn with shuf from the RTL, or from the units that --units
names and the files whose names begin with a prefix in --files, half from
control logic and half from datapath logic, and each gets the first operator
of a fixed list that applies to it. Rows are only ever appended.

run: every row is applied to a copy of the repository's rtl/ folder, with a
build folder of its own, and its test is run against that copy. Rows run side
by side. A row is killed when its test fails, the testbench's cycle watchdog
included. A row that does not build, whose line is gone or whose test runs
past the wall-clock limit is not killed, and fails the run.
"""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import threading
import time
from concurrent.futures import ThreadPoolExecutor

TABLE = "dv/mutants/mutants.tsv"
HEADER = ["id", "unit", "file", "line", "class", "old", "new", "test", "waiver"]

# fixed operator list, tried in this order
OPERATORS = [
    ("eq-ne", r" == ", " != "),
    ("ne-eq", r" != ", " == "),
    ("and-or", r" && ", " || "),
    ("or-and", r" \|\| ", " && "),
    ("ge-gt", r" >= ", " > "),
    ("gt-ge", r" > ", " >= "),
    ("lt-le", r" < ", " <= "),
    ("add-sub", r" \+ ", " - "),
    ("sub-add", r" - ", " + "),
    ("one-zero", r"1'b1", "1'b0"),
    ("zero-one", r"1'b0", "1'b1"),
    ("not-drop", r"!(?!=)", ""),
    ("inv-drop", r"~", ""),
    ("bit-and-or", r" & ", " | "),
    ("bit-or-and", r" \| ", " & "),
]

CONTROL_HINTS = re.compile(
    r"\bif\b|\bcase\b|state|valid|ready|take|release|first|last|busy|"
    r"pending|full|empty|enable|phase|start|done|_use|tag|hold|kill|own|"
    r"discard|short|long|trig|hdr|smp|_rd\b|_rd\[|_wr\b|ptr|copy|keep|pick|"
    r"empty|found|open|idle|unmapped|commit")

# declarations, structure, reset branches and constant (reset) loads
SKIP = re.compile(r"^\s*(//|module|endmodule|input|output|wire|reg|"
                  r"localparam|parameter|`|\)|\(|end|begin|else\s*$|for\s*\(|\.)"
                  r"|if\s*\(!?rst_n\)"
                  r"|<=\s*(\{[^;]*\{1'b[01]\}\}|\d*'[bdh][0-9a-fA-F_]+|'0)\s*;")

# macro glue and the simulation model of the RAM are not taped-out logic
SKIP_FILES = ("rtl/common/pk_ram_sp.v", "rtl/common/pk_ram_sp_model.v")

TOP_TEST = "test-top TB_SIMS=sim"
FILE_TESTS = {
    "rtl/win/pk_log2.v": "test-log2",
    "rtl/rank/": "test-rank",
    "rtl/cen/": "test-cen",
    "rtl/plx/pk_plx_in": "test-plx-in",
    "rtl/plx/pk_plx_run": "test-plx-run",
    "rtl/plx/pk_plx_asc": "test-plx-asc",
    "rtl/plx/pk_plx_fin": "test-plx-fin",
    "rtl/plx/pk_plx_div": "test-plx-fin",
    "rtl/plx/pk_plx_csr": "test-plx-csr",
    "rtl/plx/": "test-plx PLX_SIMS=verilator",
    "rtl/cmap/pk_cmap_axi": "test-cmap-axi",
    "rtl/cmap/pk_cmap_upd": "test-cmap-upd",
    "rtl/cmap/pk_cmap_div": "test-cmap-upd",
    "rtl/cmap/pk_cmap_csr": "test-cmap-csr",
    "rtl/cmap/": "test-cmap CMAP_SIMS=verilator",
}


def test_for(path):
    for prefix, test in FILE_TESTS.items():
        if path.startswith(prefix):
            return test
    return TOP_TEST


def rtl_files(units=None, prefixes=None):
    files = []
    for unit in sorted(os.listdir("rtl")):
        path = os.path.join("rtl", unit)
        if not os.path.isdir(path) or unit == "include":
            continue
        if units and unit not in units:
            continue
        for name in sorted(os.listdir(path)):
            full = os.path.join(path, name)
            if prefixes and not name.startswith(tuple(prefixes)):
                continue
            if (name.endswith(".v") and full not in SKIP_FILES
                    and "generated" not in open(full).read(400)):
                files.append((unit, full))
    return files


def operator_for(text, start):
    for step in range(len(OPERATORS)):
        name, pattern, repl = OPERATORS[(start + step) % len(OPERATORS)]
        if name in ("gt-ge", "lt-le") and "<=" in text and "if" not in text:
            continue
        if re.search(pattern, text):
            return name, re.sub(pattern, repl, text, count=1)
    return None, None


def candidates(units=None, prefixes=None):
    pools = {"control": [], "data": []}
    for unit, path in rtl_files(units, prefixes):
        for number, text in enumerate(open(path), start=1):
            body = text.split("//")[0].rstrip()
            if not body.strip() or SKIP.search(body):
                continue
            name, _ = operator_for(body, 0)
            if name is None:
                continue
            kind = "control" if CONTROL_HINTS.search(body) else "data"
            pools[kind].append(f"{unit}\t{path}\t{number}")
    return pools


def locate(lines, row):
    """Index of the row's line: the line with its old text nearest its number."""
    want = int(row["line"]) - 1
    hits = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    return min(hits, key=lambda i: abs(i - want)) if hits else None


def mutate(lines, row):
    index = locate(lines, row)
    if index is None:
        return None
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines = list(lines)
    lines[index] = indent + row["new"]
    return lines


def retired_ids():
    if not os.path.exists(TABLE):
        return []
    ids = []
    for line in open(TABLE):
        if line.startswith("# Retired"):
            ids += [int(word[1:].rstrip(".")) for word in line.split() if re.match(r"M\d+", word)]
    return ids


def read_table():
    if not os.path.exists(TABLE):
        return []
    rows = []
    for line in open(TABLE):
        if line.startswith("#") or line.startswith("id\t") or not line.strip():
            continue
        rows.append(dict(zip(HEADER, line.rstrip("\n").split("\t"))))
    return rows


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    units = [unit for unit in args.units.split(",") if unit]
    known = {unit for unit, _ in rtl_files()}
    unknown = [unit for unit in units if unit not in known]
    if unknown:
        sys.exit(f"draw: no RTL folder for unit {', '.join(unknown)}")
    prefixes = [prefix for prefix in args.files.split(",") if prefix]
    if prefixes and not rtl_files(units, prefixes):
        sys.exit(f"draw: no RTL file starts with {', '.join(prefixes)}")
    pools = candidates(units, prefixes)
    new_rows = []
    for kind in args.kinds.split(","):
        pool = [c for c in pools[kind]
                if tuple(c.split("\t")[1:3]) not in taken]
        seed_file = os.path.join(args.build, f"shuf_seed_{kind}")
        os.makedirs(args.build, exist_ok=True)
        with open(seed_file, "w") as handle:
            handle.write(f"papakura-{kind}-{args.seed}\n" * 4096)
        picked = subprocess.run(
            ["shuf", "-n", str(args.count // len(args.kinds.split(","))),
             f"--random-source={seed_file}"],
            input="\n".join(pool) + "\n", capture_output=True, text=True,
            check=True).stdout.split("\n")
        for entry in filter(None, picked):
            unit, path, number = entry.split("\t")
            old = open(path).read().split("\n")[int(number) - 1]
            index = max([int(r["id"][1:]) for r in rows] + retired_ids() + [0]) + len(new_rows)
            _, new = operator_for(old.split("//")[0].rstrip(), index)
            new_rows.append({
                "id": f"M{index + 1:02d}", "unit": unit, "file": path,
                "line": number, "class": kind, "old": old.strip(),
                "new": new.strip(), "test": test_for(path), "waiver": "-"})
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    exists = os.path.exists(TABLE)
    with open(TABLE, "a") as handle:
        if not exists:
            handle.write("# Deliberate test bugs: each row is a one-line fault applied to\n")
            handle.write("# a copy of rtl/ only, never to the shipped design.\n")
            handle.write("\t".join(HEADER) + "\n")
        for row in new_rows:
            handle.write("\t".join(row[key] for key in HEADER) + "\n")
    print(f"drew {len(new_rows)} rows into {TABLE}")


class JobServer:
    """Job slots shared with make, so that rows and the make runs inside them
    never hold more slots than the calling make was given with -j. Without a
    calling make, a job server of its own is made with `jobs` slots.

    A new row polls for a free slot instead of waiting in read(), because the
    kernel hands a freed slot to a waiting reader first, and rows that wait
    there would keep make from starting the tests beside them."""

    def __init__(self, jobs, build):
        found = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        if found:
            path = found.group(1)
        else:
            path = os.path.join(tempfile.mkdtemp(dir=os.path.abspath(build)), "slots")
            os.mkfifo(path)
            os.environ["MAKEFLAGS"] = f"-j{jobs} --jobserver-auth=fifo:{path}"
        self.fd = os.open(path, os.O_RDWR | os.O_NONBLOCK)
        if not found:
            os.write(self.fd, b"+" * (jobs - 1))
        # the slot that this process already runs in
        self.own = threading.Lock()

    def take(self):
        if self.own.acquire(blocking=False):
            return None
        while True:
            try:
                return os.read(self.fd, 1)
            except BlockingIOError:
                time.sleep(1)

    def give(self, slot):
        if slot is None:
            self.own.release()
        else:
            os.write(self.fd, slot)


def make_step(make, targets, out, timeout):
    """Exit status of one make call, or None past the timeout. The call runs
    in a process group of its own, so that a timeout ends its simulations."""
    out.write(f"$ make {' '.join(targets)}\n")
    out.flush()
    step = subprocess.Popen(make + targets, stdout=out, stderr=subprocess.STDOUT,
                            start_new_session=True)
    try:
        return step.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(step.pid, signal.SIGKILL)
        step.wait()
        return None


def run_one(row, root, build, timeout):
    work = os.path.abspath(os.path.join(build, row["id"]))
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    shutil.copytree("rtl", os.path.join(work, "rtl"))
    for name in os.listdir(root):
        if name not in ("rtl", "build", ".git"):
            os.symlink(os.path.join(root, name), os.path.join(work, name))
    target = os.path.join(work, row["file"])
    lines = mutate(open(target).read().split("\n"), row)
    if lines is None:
        return "line gone"
    open(target, "w").write("\n".join(lines))

    # build first, so that a build error is never taken for a kill
    test, *settings = row["test"].split()
    make = ["make", "-C", work, "--no-print-directory", f"BUILD_DIR={work}/build"] + settings
    with open(os.path.join(work, "run.log"), "w") as out:
        built = make_step(make, ["lint-verilator", f"{test}-build"], out, timeout)
        if built is None:
            return "timed out"
        if built != 0:
            return "does not build"
        status = make_step(make, [test], out, timeout)
    if status is None:
        return "timed out"
    shutil.rmtree(os.path.join(work, "build"), ignore_errors=True)
    if status != 0:
        return "killed"
    if row["waiver"].startswith("equivalent"):
        return "equivalent"
    return "waived" if row["waiver"] != "-" else "survived"


def run(args):
    rows = read_table()
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids.split(",")]
    if args.units:
        rows = [row for row in rows if row["unit"] in args.units.split(",")]
    root = os.getcwd()
    os.makedirs(args.build, exist_ok=True)
    slots = JobServer(args.jobs, args.build)

    def one(row):
        slot = slots.take()
        try:
            status = run_one(row, root, args.build, args.timeout)
        except Exception as error:
            status = f"error: {error}"
        finally:
            slots.give(slot)
        print(f"{row['id']} {row['unit']:6s} {status:15s} {row['test']}", flush=True)
        return status

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        statuses = list(pool.map(one, rows))
    results = list(zip(rows, statuses))
    with open(os.path.join(args.build, "report.txt"), "w") as handle:
        for row, status in results:
            handle.write(f"{row['id']}\t{row['unit']}\t{status}\t{row['test']}\n")
    killed = sum(1 for _, s in results if s == "killed")
    survivors = sum(1 for _, s in results if s == "survived")
    waived = sum(1 for _, s in results if s == "waived")
    proved = sum(1 for _, s in results if s == "equivalent")
    unbuilt = sum(1 for _, s in results if s == "does not build")
    gone = sum(1 for _, s in results if s == "line gone")
    late = sum(1 for _, s in results if s == "timed out")
    broken = len(results) - killed - survivors - waived - proved - unbuilt - gone - late
    print(f"mutants: {killed} killed, {survivors} survived, {proved} equivalent, "
          f"{waived} waived, {unbuilt} do not build, {gone} with the line gone, "
          f"{late} timed out, {broken} could not run, {len(results)} rows")
    if survivors or waived > 2 or unbuilt or gone or late or broken or not results:
        sys.exit(1)


def equiv(args):
    """Prove surviving rows equivalent with the miter harness of their module.

    A module is equal to its mutant only under the stream it is given, so the
    harness holds that stream's assumptions, as a mutation-coverage miter does.
    """
    rows = [row for row in read_table() if row["id"] in args.ids.split(",")]
    root = os.getcwd()
    failed = 0
    for row in rows:
        work = os.path.abspath(os.path.join(args.build, "equiv", row["id"]))
        shutil.rmtree(work, ignore_errors=True)
        os.makedirs(work)
        top = os.path.splitext(os.path.basename(row["file"]))[0]
        miter = os.path.join(root, "dv", "mutants", "equiv",
                             top.replace("pk_", "", 1) + "_miter.sby")
        lines = mutate(open(row["file"]).read().split("\n"), row)
        if lines is None or not os.path.exists(miter):
            print(f"{row['id']} {top} not proved: line gone or no miter harness", flush=True)
            failed += 1
            continue
        text = "\n".join(lines).replace(f"module {top} ", f"module {top}_gate ", 1)
        open(os.path.join(work, f"{top}_gate.v"), "w").write(text)
        job = os.path.join(work, "job.sby")
        open(job, "w").write(open(miter).read().replace(
            f"\n{top}_gate.v", f"\n{work}/{top}_gate.v"))
        result = subprocess.run(["sby", "-f", "-d", os.path.join(work, "run"), job],
                                cwd=root, stdout=open(os.path.join(work, "sby.log"), "w"),
                                stderr=subprocess.STDOUT)
        status = "equivalent" if result.returncode == 0 else "not proved"
        failed += result.returncode != 0
        print(f"{row['id']} {top} {status}", flush=True)
    if failed or not rows:
        sys.exit(1)

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=["draw", "run", "equiv"])
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="first-draw")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--ids", default="")
    parser.add_argument("--units", default="")
    parser.add_argument("--files", default="",
                        help="file name prefixes that draw takes lines from")
    parser.add_argument("--kinds", default="control,data")
    parser.add_argument("-j", "--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=int, default=900,
                        help="wall-clock seconds for a row's build and for its test")
    args = parser.parse_args()
    {"draw": draw, "run": run, "equiv": equiv}[args.action](args)


if __name__ == "__main__":
    main()
