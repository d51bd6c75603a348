#!/usr/bin/env python3
"""Try to prove a mutant equivalent to the design with a sequential miter and SymbiYosys.

The row's module and its mutated copy get the same inputs, reset is held in the first cycle,
and every output must match in every later cycle. An output of a register that is not reset
is compared only where the caller's mask says it is meaningful. Reports proved, failed, error, or
undecided when the time limit ends the run.
"""

import argparse
import json
import os
import re
import shutil
import signal
import subprocess
import sys

from draw import ROOT, patch, read_table
from run import locate

WRAPPER = """`include "gcr_defs.vh"
module miter (
    input wire clk,
{inputs}
);
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  // reset in the first cycle, and whatever the row's assumption asks
  always @* begin
    if (!started) assume (rst);
{assumes}
  end
{wires}
  {module} #({params}) gold (
{gold_ports}
  );
  {module}_mutant #({params}) mutant (
{mutant_ports}
  );
  always @* begin
    if (started && !rst) begin
{asserts}
    end
  end
endmodule
"""


def ports_of(work, files, module, params):
    """Port names, directions and widths of the module at the given parameters."""
    script = "read_verilog -sv -I {inc} {files}; chparam {params} {module}; hierarchy -top {module}; " \
             "proc; write_json {out}".format(
                 inc=os.path.join(ROOT, "rtl", "include"), files=" ".join(files), module=module,
                 params=" ".join("-set %s %s" % kv for kv in params.items()),
                 out=os.path.join(work, "ports.json"))
    subprocess.run(["yosys", "-q", "-p", script], check=True, cwd=work)
    with open(os.path.join(work, "ports.json")) as f:
        design = json.load(f)
    for name, body in design["modules"].items():
        if name == module or name.startswith("$paramod") and name.endswith("\\" + module):
            return [(p, d["direction"], len(d["bits"])) for p, d in body["ports"].items()]
    raise SystemExit("module %s not found" % module)


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("id")
    parser.add_argument("--param", action="append", default=[], help="NAME=VALUE")
    parser.add_argument("--assume", action="append", default=[], help="SystemVerilog condition")
    parser.add_argument("--mask", action="append", default=[],
                        help="OUTPUT=expression of gold outputs; a bit is compared where it is 1")
    parser.add_argument("--depth", type=int, default=20)
    parser.add_argument("--engine", default="abc pdr")
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "mutants", "prove"))
    args = parser.parse_args()

    row = next((r for r in read_table(os.path.join(ROOT, "dv", "mutants", "mutants.tsv"))
                if r["id"] == args.id), None)
    if row is None:
        raise SystemExit("no row %s" % args.id)
    params = dict(p.split("=", 1) for p in args.param)
    masks = dict(m.split("=", 1) for m in args.mask)
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    work = os.path.join(os.path.abspath(args.work), args.id)
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)

    # the mutated copy, renamed
    mutant_file = os.path.join(work, module + "_mutant.v")
    shutil.copy(os.path.join(ROOT, row["file"]), mutant_file)
    number, lines = locate(mutant_file, row)
    if number is None:
        raise SystemExit("line of %s is gone" % args.id)
    indent = re.match(r"\s*", lines[number - 1]).group()
    patch(mutant_file, number, indent + row["new"])
    with open(mutant_file) as f:
        text = f.read()
    with open(mutant_file, "w") as f:
        f.write(re.sub(r"\bmodule\s+%s\b" % module, "module %s_mutant" % module, text, count=1))

    # the module and what it instantiates, from the file list
    with open(os.path.join(ROOT, "rtl", "gcr.f")) as f:
        sources = [os.path.join(ROOT, "rtl", e) for e in f.read().split() if e.endswith(".v")]
    ports = ports_of(work, sources, module, params)

    inputs, wires, gold, mutant, asserts = [], [], [], [], []
    for name, direction, width in ports:
        if name == "clk":
            gold.append("      .clk(clk)")
            mutant.append("      .clk(clk)")
            continue
        if direction == "input":
            inputs.append("    input wire [%d:0] %s" % (width - 1, name))
            gold.append("      .%s(%s)" % (name, name))
            mutant.append("      .%s(%s)" % (name, name))
        else:
            wires.append("  wire [%d:0] gold_%s;\n  wire [%d:0] mutant_%s;" % (width - 1, name, width - 1, name))
            gold.append("      .%s(gold_%s)" % (name, name))
            mutant.append("      .%s(mutant_%s)" % (name, name))
            mask = masks.get(name, "{%d{1'b1}}" % width)
            asserts.append("      assert (((gold_%s ^ mutant_%s) & (%s)) == 0);" % (name, name, mask))
    with open(os.path.join(work, "miter.sv"), "w") as f:
        f.write(WRAPPER.format(
            inputs=",\n".join(inputs), module=module,
            params=", ".join(".%s(%s)" % kv for kv in params.items()),
            assumes="\n".join("    assume (%s);" % a for a in args.assume),
            wires="\n".join(wires), gold_ports=",\n".join(gold), mutant_ports=",\n".join(mutant),
            asserts="\n".join(asserts)))

    with open(os.path.join(work, "prove.sby"), "w") as f:
        f.write("[options]\nmode prove\ndepth %d\nmulticlock off\ntimeout %d\n\n"
                % (args.depth, args.timeout))
        f.write("[engines]\n%s\n\n" % args.engine)
        f.write("[script]\nread_verilog -sv %s\nread_verilog -formal miter.sv\nprep -top miter\n\n"
                % " ".join(os.path.basename(s) for s in sources + [mutant_file]))
        f.write("[files]\n%s\n" % "\n".join(
            sources + [mutant_file, os.path.join(work, "miter.sv"),
                       os.path.join(ROOT, "rtl", "include", "gcr_defs.vh")]))
    proc = subprocess.Popen(["sby", "-f", "prove.sby"], cwd=work, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        # sby stops its engines at the time limit and reports TIMEOUT
        output, _ = proc.communicate(timeout=args.timeout + 120)
        result = "proved" if "DONE (PASS" in output else (
            "failed" if "DONE (FAIL" in output else (
                "undecided" if "DONE (TIMEOUT" in output else "error"))
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        output, _ = proc.communicate()
        result = "undecided"
    with open(os.path.join(work, "result.txt"), "w") as f:
        f.write(output)
    print("%s %s (%s, %s, %s)" % (args.id, result, args.engine,
                                  " ".join("%s=%s" % kv for kv in params.items()) or "defaults",
                                  "limit %d s" % args.timeout))
    return 0 if result == "proved" else 1


if __name__ == "__main__":
    sys.exit(main())
