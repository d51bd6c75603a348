#!/usr/bin/env python3
"""Apply each row of the mutant table to a copy of rtl/ and run its unit testbench on the copy.

A row is killed when a run fails (a check, an assertion or the cycle watchdog). A run that
does not build, or stops at the time or log limit, kills nothing.
"""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time

from draw import ROOT, patch, read_table


def locate(path, row):
    """Line number of the row's old text now, nearest the recorded line, or None."""
    with open(path) as f:
        lines = f.read().split("\n")
    # spacing may change when the file is formatted again
    old = " ".join(row["old"].split())
    hits = [n for n, text in enumerate(lines, 1) if " ".join(text.split()) == old]
    if not hits:
        return None, lines
    return min(hits, key=lambda n: abs(n - int(row["line"]))), lines


LOG_LIMIT = 64 << 20
RUNNING = set()


def stop_running(signum, frame):
    for pid in list(RUNNING):
        try:
            os.killpg(pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    os._exit(128 + signum)


# bound into the testbench top, so a run that printed this line got past the build
PROBE = """module mutant_probe;
  initial $display("mutant probe: simulation started");
endmodule
bind %s mutant_probe u_mutant_probe ();
"""


def simulate(args, folder, unit, row, seeds, limit):
    """Copy the design, apply the row if any, and run the unit testbench on each seed."""
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree(os.path.join(args.root, "rtl"), os.path.join(folder, "rtl"))
    shutil.copytree(os.path.join(args.root, "dv"), os.path.join(folder, "dv"),
                    ignore=shutil.ignore_patterns("*.pid"))
    if row:
        number, lines = locate(os.path.join(folder, row["file"]), row)
        if number is None:
            return "gone", "", 0.0
        indent = re.match(r"\s*", lines[number - 1]).group()
        patch(os.path.join(folder, row["file"]), number, indent + row["new"])
    tb = os.path.join(folder, "dv", "unit", unit)
    with open(os.path.join(tb, "mutant_probe.sv"), "w") as f:
        f.write(PROBE % ("tb_" + unit))
    with open(os.path.join(tb, "tb.f"), "a") as f:
        f.write("\nmutant_probe.sv\n")

    status, detail, elapsed = "survived", "", 0.0
    for seed in seeds:
        run = os.path.join(folder, "seed%s" % seed)
        os.makedirs(run)
        command = args.sim.replace("{filelist}", os.path.join(tb, "tb.f")) \
            .replace("{top}", "tb_" + unit).replace("{seed}", str(seed))
        begin, code = time.time(), None
        log_path = os.path.join(run, "log")
        with open(log_path, "w") as log:
            proc = subprocess.Popen(command, shell=True, cwd=run, stdout=log, stderr=subprocess.STDOUT,
                                    start_new_session=True)
            RUNNING.add(proc.pid)
            # a run past the time limit or the log limit is stopped and kills nothing
            while code is None and time.time() - begin < limit and os.path.getsize(log_path) < LOG_LIMIT:
                try:
                    code = proc.wait(timeout=2)
                except subprocess.TimeoutExpired:
                    pass
            if code is None:
                os.killpg(proc.pid, signal.SIGKILL)
                proc.wait()
            RUNNING.discard(proc.pid)
        elapsed += time.time() - begin
        with open(log_path, "rb") as log:
            head = log.read(65536).decode(errors="replace")
            log.seek(max(0, os.path.getsize(log_path) - 65536))
            tail = log.read().decode(errors="replace")
        text = head + tail
        if "mutant probe: simulation started" not in text:
            return "build-error", "seed %s" % seed, elapsed
        if code is None:
            status, detail = "timeout", "seed %s" % seed
        elif code != 0 or "TEST PASSED" not in text:
            return "killed", "seed %s" % seed, elapsed
    return status, detail, elapsed


def proof_job(row):
    """Name of the stored proof that a row's waiver cites, or None."""
    match = re.match(r"proved equivalent by the proof job (\S+?)[,;.]?(\s|$)", row["waiver"])
    return match.group(1) if match else None


def prove(args, row):
    """Run the row's stored equivalence proof, which passes only when it is proved."""
    job = proof_job(row)
    if job is None:
        return "unproved", "waiver names no proof job"
    command = [sys.executable, os.path.join(ROOT, "dv", "mutants", "prove.py"), row["id"], "--job", job,
               "--work", os.path.join(args.work, "prove")]
    proc = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    line = proc.stdout.strip().split("\n")[-1] if proc.stdout.strip() else "no output"
    return ("equivalent" if proc.returncode == 0 else "unproved"), line


def run(args):
    rows = read_table(args.table)
    if args.ids:
        rows = [r for r in rows if r["id"] in args.ids.split(",")]
    units = sorted({r["unit"] for r in rows})
    seeds = args.seeds.split()
    folder = os.path.join(args.work, "run")
    os.makedirs(folder, exist_ok=True)
    signal.signal(signal.SIGINT, stop_running)
    signal.signal(signal.SIGTERM, stop_running)

    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        base = {u: pool.submit(simulate, args, os.path.join(folder, "base-" + u), u, None, seeds,
                               args.limit) for u in units}
        baseline, jobs, proofs = {}, {}, {}
        # a unit's rows start as soon as its own testbench has passed unchanged
        for done in concurrent.futures.as_completed(base.values()):
            u = next(unit for unit, f in base.items() if f is done)
            baseline[u] = done.result()
            if baseline[u][0] != "survived":
                continue
            limit = max(args.limit_floor, args.limit_factor * baseline[u][2] / len(seeds))
            for r in rows:
                if r["unit"] == u:
                    jobs[r["id"]] = pool.submit(simulate, args, os.path.join(folder, r["id"]), u, r,
                                                seeds, limit)
            for r in rows:
                if r["unit"] == u and r["waiver"].startswith("proved equivalent"):
                    proofs[r["id"]] = pool.submit(prove, args, r)
        passing = {u for u, b in baseline.items() if b[0] == "survived"}
        results = {i: f.result() for i, f in jobs.items()}
        proved = {i: f.result() for i, f in proofs.items()}

    failed = 0
    lines = ["\t".join(["id", "unit", "class", "operator", "result", "detail", "seconds"])]
    for u in units:
        if u not in passing:
            print("unit/%s does not pass unchanged (%s): its rows are not run" % (u, baseline[u][0]))
    for r in rows:
        if r["id"] not in results:
            result, detail, seconds = "not-run", "unit test fails", 0.0
        else:
            result, detail, seconds = results[r["id"]]
            if result in ("survived", "timeout") and r["id"] in proved:
                # a row proved equivalent passes only when its proof runs and passes again
                result, detail = proved[r["id"]]
                if result != "equivalent":
                    failed += 1
            elif result in ("survived", "timeout") and r["waiver"]:
                result, detail = "waived", r["waiver"]
            elif result != "killed":
                failed += 1
        lines.append("\t".join([r["id"], r["unit"], r["class"], r["operator"], result, detail,
                                "%.0f" % seconds]))
        print("%-4s %-6s %-8s %-17s %-12s %s" % (r["id"], r["unit"], r["class"], r["operator"], result, detail))
    with open(os.path.join(args.work, "results.tsv"), "w") as f:
        f.write("\n".join(lines) + "\n")
    killed = sum(1 for line in lines[1:] if line.split("\t")[4] == "killed")
    waived = sum(1 for r in rows if r["waiver"] and not r["waiver"].startswith("proved equivalent"))
    if waived > 2:
        print("%d rows are waived, and at most two may be" % waived)
        failed += 1
    if args.results:
        # one line a row in the form of the test results: name, pass or fail, seconds, detail
        with open(args.results, "w") as f:
            for line in lines[1:]:
                row_id, _, _, _, result, detail, seconds = line.split("\t")
                status = "pass" if result in ("killed", "equivalent", "waived") else "fail"
                f.write("mutants/%s %s %s %s %s\n" % (row_id, status, seconds, result, detail))
            f.write("mutants/waivers %s 0 %d rows waived, at most two allowed\n"
                    % ("pass" if waived <= 2 else "fail", waived))
    print("%d killed, %d not killed and not waived, of %d run" % (killed, failed, len(results)))
    if any(line.split("\t")[4] in ("gone", "build-error") for line in lines[1:]):
        print("a row whose line is gone or that does not build leaves the table, and a new draw adds one")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("--sim", required=True, help="simulator command with {filelist}, {top} and {seed}")
    parser.add_argument("--seeds", default="1")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--ids", default="", help="rows to run, comma separated")
    parser.add_argument("--table", default=os.path.join(ROOT, "dv", "mutants", "mutants.tsv"))
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--results", default="", help="file for one result line a row")
    parser.add_argument("--limit", type=float, default=1800, help="seconds for an unchanged run")
    parser.add_argument("--limit-factor", type=float, default=4)
    parser.add_argument("--limit-floor", type=float, default=300)
    args = parser.parse_args()
    args.root = ROOT
    args.table, args.work = os.path.abspath(args.table), os.path.abspath(args.work)
    if args.results:
        args.results = os.path.abspath(args.results)
    os.makedirs(args.work, exist_ok=True)
    sys.exit(run(args))


if __name__ == "__main__":
    main()
