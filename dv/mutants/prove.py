#!/usr/bin/env python3
"""Try to prove a mutant equivalent to the design with a sequential miter and SymbiYosys.

The row's module and its mutated copy get the same inputs, reset is held in the first cycle,
and every output must match in every later cycle. An output of a register that is not reset
is compared only where the caller's mask says it is meaningful. Both copies are made in the work
folder, and a probe brings internal state out of both as an extra port, so that the state can be
compared and an invariant asserted, which closes a k-induction. Reports proved, failed, error, or
undecided when the time limit ends the run or the induction does not close.

A stored job (JOBS) holds the options of a proof that the table cites, and --table runs every
such job and fails unless each is proved.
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
from run import locate, proof_job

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
  {module}_gold #({params}) gold (
{gold_ports}
  );
  {module}_mutant #({params}) mutant (
{mutant_ports}
  );
  always @* begin
    if (started && !rst) begin
{asserts}
{invariants}
    end
  end
endmodule
"""


def each(entries, form, join=","):
    """Concatenation of form over entries, highest first."""
    return "{" + join.join(form.format(e=e) for e in reversed(range(entries))) + "}"


def l2sp_overlap(i, j):
    """Entries i and j both valid and matching one key, as the write's duplicate check has it."""
    a, b = "g_entry[%d]." % i, "g_entry[%d]." % j
    larger = "((%ssize > %ssize) ? %ssize : %ssize)" % (a, b, a, b)
    return ("(valid_reg[{i}] && valid_reg[{j}] && {a}kind == {b}kind && {a}domain == {b}domain && "
            "({a}kind == `GCR_KIND_S || {a}vmid == {b}vmid) && "
            "({a}kind == `GCR_KIND_G || {a}is_global || {b}is_global || {a}asid == {b}asid) && "
            "{a}vpn[`GCR_VPN_W-1:27] == {b}vpn[`GCR_VPN_W-1:27] && "
            "({l} == `GCR_SIZE_512G || {a}vpn[26:18] == {b}vpn[26:18]) && "
            "({l} >= `GCR_SIZE_1G || {a}vpn[17:9] == {b}vpn[17:9]) && "
            "({l} != `GCR_SIZE_4K || {a}vpn[8:0] == {b}vpn[8:0]))").format(i=i, j=j, a=a, b=b, l=larger)


def l2sp_job(entries):
    """m27: the two copies hold the same entries, and no valid entry has a domain tag at or above
    NDOMAINS, which is what makes the extra flush bits unobservable. Stored tags keep only the
    bits that NDOMAINS needs, so three domains (two-bit tags, one tag value left over) is the
    smallest count with a flush bit beyond the domains."""
    domains, tag_width = 3, 2
    job = ["--param", "SP_ENTRIES=%d" % entries, "--param", "L2_WAYS=4", "--param", "NDOMAINS=%d" % domains,
           "--engine", "smtbmc yices", "--depth", "3", "--timeout", "600",
           # the banks write only 2 MiB and larger pages to the array (architecture, L2 banks)
           "--assume", "!wr_valid || (wr_size >= `GCR_SIZE_2M && wr_size <= `GCR_SIZE_512G)",
           "--mask", "cmp_entry=" + each(4, "{{`GCR_L2E_W{{gold_cmp_hit[{e}]}}}}"),
           "--mask", "cmp_size=" + each(4, "{{`GCR_SIZE_W{{gold_cmp_hit[{e}]}}}}"),
           "--probe", "probe_valid:SP_ENTRIES=valid_reg",
           "--probe", "probe_pointer:NDOMAINS*INDEX_W=pointer_reg",
           "--probe", "probe_unique:1=!(%s)" % " || ".join(
               l2sp_overlap(i, j) for i in range(entries) for j in range(i + 1, entries)),
           "--invariant", "gold_probe_unique"]
    for field, width in (("domain", str(tag_width)), ("entry", "`GCR_L2E_W"), ("kind", "`GCR_KIND_W"),
                         ("size", "`GCR_SIZE_W")):
        job += ["--probe", "probe_%s:SP_ENTRIES*%s=%s" % (field, width, each(entries, field + "_reg[{e}]")),
                "--mask", "probe_%s=%s" % (field, each(entries, "{{%s{{gold_probe_valid[{e}]}}}}" % width))]
    job += ["--invariant", each(entries, "(!gold_probe_valid[{e}] || gold_probe_domain[{e}*%d+:%d] < %d)"
                                % (tag_width, tag_width, domains), " && ")[1:-1]]
    job += ["--invariant", each(entries, "(!gold_probe_valid[{e}] || (gold_probe_size[{e}*`GCR_SIZE_W+:`GCR_SIZE_W] "
                                ">= `GCR_SIZE_2M && gold_probe_size[{e}*`GCR_SIZE_W+:`GCR_SIZE_W] <= `GCR_SIZE_512G))",
                                " && ")[1:-1]]
    return job


def l2mt_job():
    """m03: the two copies agree on every register, and on a holder wherever the entry is reserved."""
    entries, set_width = 8, 2
    busy = "{{%s{{gold_entry_queued[{e}] || gold_entry_walking[{e}]}}}}"
    job = ["--param", "NCORES=2", "--param", "NDOMAINS=2", "--param", "SET_W=%d" % set_width,
           "--engine", "smtbmc yices", "--depth", "3", "--timeout", "600",
           "--mask", "entry_ctx=" + each(entries, busy % "`GCR_CTX_W"),
           "--mask", "entry_keygen=" + each(entries, busy % "`GCR_KEYGEN_W"),
           "--mask", "entry_set=" + each(entries, busy % set_width),
           "--mask", "entry_pacc=" + each(entries, busy % "`GCR_PACC_W"),
           "--probe", "probe_state:ENTRIES*STATE_W=state_reg",
           "--probe", "probe_owner:ENTRIES*DOM_W=owner_reg",
           "--probe", "probe_pass:ENTRIES=pass_reg",
           "--probe", "probe_waiting:WAITERS=waiting_reg",
           "--probe", "probe_waiting_domain:WAITERS*DOM_W=waiting_domain_reg",
           "--probe", "probe_last:NDOMAINS*SRC_W=last_src_reg",
           "--probe", "probe_turn:NDOMAINS=turn_reg",
           "--probe", "probe_answered:1=answered_reg",
           "--probe", "probe_answered_src:SRC_W=answered_src_reg",
           "--probe", "probe_holder:ENTRIES*SRC_W=holder_reg",
           "--mask", "probe_holder=" + each(entries, "{{`GCR_SRC_W{{gold_probe_state[{e}*2+:2] == 2'd3}}}}")]
    return job


def sdn_job():
    """m103: no slot of core 0 is ever queued, because a request is taken only when nothing waits
    for its broadcast and the lowest core taking one goes out at once, so the scan of the queued
    slots never needs slot 0. The two copies agree on every register of the shootdown unit and
    of its ops unit, where the register holds a value that is used."""
    cores, domains, set_width, banks, slots = 2, 2, 2, 4, 4
    slot_width, depth = 2, 4
    fence = "`GCR_FENCE_W"
    # a mask that compares a field only while a gold flag says it is used
    live = "{%s{gold_%s}}"
    live_each = "{{%s{{gold_%s}}}}"
    job = ["--param", "NCORES=%d" % cores, "--param", "NDOMAINS=%d" % domains,
           "--param", "SET_W=%d" % set_width,
           "--engine", "smtbmc yices", "--depth", "4", "--timeout", "600",
           "--mask", "flush_fence=" + live % (fence, "flush_fence_valid"),
           "--mask", "flush_slot=" + live % (slots, "flush_fence_valid"),
           "--mask", "flush_domains=" + live % (domains, "flush_domain_valid"),
           "--mask", "mop_set=" + each(banks, live_each % (set_width, "mop_valid[{e}]")),
           "--mask", "mop_slots=" + each(banks, live_each % (slots, "mop_valid[{e}]")),
           "--mask", "fence_filters=" + each(slots, live_each % (fence, "fence_active[{e}]")),
           # the index lane is read only while a slot generates probes
           "--mask", "lane_vpn=" + live % ("`GCR_VPN_W", "probe_gen_flags[2]"),
           "--mask", "lane_virt=" + live % (1, "probe_gen_flags[2]"),
           "--mask", "lane_vmid=" + live % ("`GCR_VMID_W", "probe_gen_flags[2]"),
           "--mask", "lane_domain=" + live % ("`GCR_DOM_W", "probe_gen_flags[2]"),
           "--probe", "probe_state:%d=state_reg" % (slots * 2),
           "--probe", "probe_age:%d=age_reg" % (slots * 2),
           "--probe", "probe_drained:%d=drained_reg" % slots,
           "--probe", "probe_fence:%d=fence_reg" % slots,
           "--probe", "probe_order:%d=order_reg" % cores,
           "--probe", "probe_queue:5={bc_fence_valid_reg, bc_domain_valid_reg, bc_switch_reg, "
           "dq_valid_reg, dq_switch_reg}",
           "--probe", "probe_filter:%d*%s=filter_reg" % (slots, fence),
           "--mask", "probe_filter=" + each(slots, "{{%s{{gold_probe_state[{e}*2+:2] != 2'd0}}}}" % fence),
           "--probe", "probe_dq_domains:%d=dq_domains_reg" % domains,
           "--mask", "probe_dq_domains=" + live % (domains, "probe_queue[1]"),
           "--sub-probe", "u_ops.probe_gen_pending:%d=gen_pending_reg" % slots,
           "--sub-probe", "u_ops.probe_gen_flags:3={gen_active_reg, stage_valid_reg, new_valid_reg}",
           "--sub-probe", "u_ops.probe_order_pointers:%d={order_head_reg, order_tail_reg}" % (2 * slot_width + 2),
           "--sub-probe", "u_ops.probe_gen_slot:%d={gen_slot_reg, gen_left_reg}" % (slot_width + domains),
           "--mask", "probe_gen_slot=" + live % (slot_width + domains, "probe_gen_flags[2]"),
           "--sub-probe", "u_ops.probe_stage:%d={stage_bank_reg, stage_set_reg, stage_slot_reg}"
           % (2 + set_width + slot_width),
           "--mask", "probe_stage=" + live % (2 + set_width + slot_width, "probe_gen_flags[1]"),
           "--sub-probe", "u_ops.probe_new_slot:%d=new_slot_reg" % slot_width,
           "--mask", "probe_new_slot=" + live % (slot_width, "probe_gen_flags[0]"),
           "--sub-probe", "u_ops.probe_new_filter:%s=new_filter_reg" % fence,
           "--mask", "probe_new_filter=" + live % (fence, "probe_gen_flags[0]"),
           "--sub-probe", "u_ops.probe_order_slots:%d=%s" % (depth * slot_width, each(depth, "order_reg[{e}]")),
           "--sub-probe", "u_ops.probe_left:%d=left_reg" % (slots * banks * (set_width + 1))]
    # an order entry is used from its push to its pop
    head = "gold_probe_order_pointers[%d:%d]" % (2 * slot_width + 1, slot_width + 1)
    tail = "gold_probe_order_pointers[%d:0]" % slot_width
    order_live = "(((3'd{e} - gold_probe_order_pointers[%d:%d]) & 3'd%d) < (%s - %s))" % (
        2 * slot_width, slot_width + 1, depth - 1, tail, head)
    job += ["--mask", "probe_order_slots=" + each(depth, "{{%d{{%s}}}}" % (slot_width, order_live))]
    bank_state = "valid_reg, head_reg, tail_reg, count_reg, scan_set_reg, scan_wait_reg, probe_wait_reg, turn_reg"
    for b in range(banks):
        job += ["--sub-probe", "u_ops.probe_bank%d:%d={%s}" % (
                    b, 4 + 2 + 2 + 3 + set_width + 3,
                    ", ".join("g_bank[%d].%s" % (b, r) for r in bank_state.split(", "))),
                "--sub-probe", "u_ops.probe_bank%d_entries:%d=%s" % (
                    b, 4 * (set_width + slot_width),
                    each(4, "{{g_bank[%d].set_reg[{e}], g_bank[%d].slot_reg[{e}]}}" % (b, b))),
                "--mask", "probe_bank%d_entries=%s" % (
                    b, each(4, "{{%d{{gold_probe_bank%d[%d+{e}]}}}}" % (set_width + slot_width, b,
                                                                       2 + 2 + 3 + set_width + 3)))]
    # each probe queue holds exactly the entries from its head to its count
    for b in range(banks):
        bank = "gold_probe_bank%d" % b
        first, last, count = bank + "[11:10]", bank + "[9:8]", bank + "[7:5]"
        job += ["--invariant", "%s <= 3'd4 && %s == %s + %s && %s == %s" % (
            count, last, first, bank + "[6:5]", bank + "[15:12]",
            each(4, "((({{1'b0, 2'd{e}}} - {{1'b0, %s}}) & 3'd3) < %s)" % (first, count)))]
    # every slot that the ops unit holds work for runs, so its filter is the one compared
    running = "gold_probe_state[(%s)*2+:2] == 2'd2"
    flags = "gold_probe_gen_flags"
    job += ["--invariant", each(slots, "(!gold_probe_gen_pending[{e}] || gold_probe_state[{e}*2+:2] == 2'd2)",
                                " && ")[1:-1],
            "--invariant", "!%s[2] || %s" % (flags, running % "gold_probe_gen_slot[%d:%d]"
                                             % (slot_width + domains - 1, domains)),
            "--invariant", "!%s[1] || %s" % (flags, running % "gold_probe_stage[%d:0]" % (slot_width - 1)),
            "--invariant", "!%s[0] || %s" % (flags, running % "gold_probe_new_slot"),
            "--invariant", "((%s - %s) & 3'd7) <= 3'd%d" % (tail, head, depth),
            # a slot waits for the generator from its broadcast until it is loaded, first as the
            # newest slot and then in the order queue, once
            "--invariant", " && ".join(
                "(gold_probe_gen_pending[%d] == (%s || (%s[0] && gold_probe_new_slot == %d'd%d)))"
                % (x, " || ".join("(%s && gold_probe_order_slots[%d*%d+:%d] == %d'd%d)"
                                  % (order_live.format(e=e), e, slot_width, slot_width, slot_width, x)
                                  for e in range(depth)), flags, slot_width, x)
                for x in range(slots)),
            "--invariant", " && ".join(
                "!(%s && %s && gold_probe_order_slots[%d*%d+:%d] == gold_probe_order_slots[%d*%d+:%d])"
                % (order_live.format(e=e), order_live.format(e=f), e, slot_width, slot_width, f, slot_width,
                   slot_width) for e in range(depth) for f in range(e + 1, depth)),
            "--invariant", "!%s[2] || !gold_probe_gen_pending[gold_probe_gen_slot[%d:%d]]"
            % (flags, slot_width + domains - 1, domains)]
    for b in range(banks):
        job += ["--invariant", each(4, "(!gold_probe_bank%d[12+{e}] || %s)" % (
            b, running % ("gold_probe_bank%d_entries[{e}*%d+:%d]" % (b, set_width + slot_width, slot_width))),
            " && ")[1:-1]]
    job += ["--invariant", each(slots * banks, "(gold_probe_left[{e}*3+:3] == 3'd0 || "
                                "gold_probe_state[({e}/%d)*2+:2] == 2'd2)" % banks, " && ")[1:-1]]
    # no slot of core 0 is ever queued
    job += ["--invariant", "gold_probe_state[1:0] != 2'd1 && gold_probe_state[3:2] != 2'd1"]
    return job


def sdn_ops_job():
    """m113: a bank's probe wait is read only while its probe queue holds an entry, and no probe
    is queued in the cycle after reset, when the faulted reset value would be seen. The two copies
    agree on every register of the ops unit where the register holds a value that is used, and on
    the probe wait of every bank with a queued probe."""
    domains, set_width, banks, slot_width, depth = 2, 2, 4, 2, 4
    live = "{%s{gold_%s}}"
    live_each = "{{%s{{gold_%s}}}}"
    job = ["--param", "NCORES=2", "--param", "NDOMAINS=%d" % domains, "--param", "SET_W=%d" % set_width,
           "--engine", "smtbmc yices", "--depth", "4", "--timeout", "600",
           "--mask", "mop_set=" + each(banks, live_each % (set_width, "mop_valid[{e}]")),
           "--mask", "mop_slots=" + each(banks, live_each % (4, "mop_valid[{e}]")),
           # the index lane is read only while a slot generates probes
           "--mask", "lane_vpn=" + live % ("`GCR_VPN_W", "probe_gen_flags[2]"),
           "--mask", "lane_virt=" + live % (1, "probe_gen_flags[2]"),
           "--mask", "lane_vmid=" + live % ("`GCR_VMID_W", "probe_gen_flags[2]"),
           "--mask", "lane_domain=" + live % ("`GCR_DOM_W", "probe_gen_flags[2]"),
           "--probe", "probe_gen_pending:4=gen_pending_reg",
           "--probe", "probe_gen_flags:3={gen_active_reg, stage_valid_reg, new_valid_reg}",
           "--probe", "probe_order_pointers:%d={order_head_reg, order_tail_reg}" % (2 * slot_width + 2),
           "--probe", "probe_gen_slot:%d={gen_slot_reg, gen_left_reg}" % (slot_width + domains),
           "--mask", "probe_gen_slot=" + live % (slot_width + domains, "probe_gen_flags[2]"),
           "--probe", "probe_stage:%d={stage_bank_reg, stage_set_reg, stage_slot_reg}"
           % (2 + set_width + slot_width),
           "--mask", "probe_stage=" + live % (2 + set_width + slot_width, "probe_gen_flags[1]"),
           "--probe", "probe_new:%d={new_slot_reg, new_filter_reg}" % (slot_width + 87),
           "--mask", "probe_new=" + live % (slot_width + 87, "probe_gen_flags[0]"),
           "--probe", "probe_order_slots:%d=%s" % (depth * slot_width, each(depth, "order_reg[{e}]")),
           "--probe", "probe_left:%d=left_reg" % (4 * banks * (set_width + 1))]
    head = "gold_probe_order_pointers[%d:%d]" % (2 * slot_width + 1, slot_width + 1)
    tail = "gold_probe_order_pointers[%d:0]" % slot_width
    order_live = "(((3'd{e} - gold_probe_order_pointers[%d:%d]) & 3'd%d) < (%s - %s))" % (
        2 * slot_width, slot_width + 1, depth - 1, tail, head)
    job += ["--mask", "probe_order_slots=" + each(depth, "{{%d{{%s}}}}" % (slot_width, order_live))]
    bank_state = "valid_reg, head_reg, tail_reg, count_reg, scan_set_reg, scan_wait_reg, turn_reg"
    for b in range(banks):
        bank = "gold_probe_bank%d" % b
        job += ["--probe", "probe_bank%d:%d={%s}" % (
                    b, 4 + 2 + 2 + 3 + set_width + 2,
                    ", ".join("g_bank[%d].%s" % (b, r) for r in bank_state.split(", "))),
                "--probe", "probe_bank%d_wait:1=g_bank[%d].probe_wait_reg" % (b, b),
                "--mask", "probe_bank%d_wait=(%s[6:4] != 3'd0)" % (b, bank),
                "--probe", "probe_bank%d_entries:%d=%s" % (
                    b, 4 * (set_width + slot_width),
                    each(4, "{{g_bank[%d].set_reg[{e}], g_bank[%d].slot_reg[{e}]}}" % (b, b))),
                "--mask", "probe_bank%d_entries=%s" % (
                    b, each(4, "{{%d{{%s[11+{e}]}}}}" % (set_width + slot_width, bank)))]
        # each probe queue holds exactly the entries from its head to its count
        first, last, count = bank + "[10:9]", bank + "[8:7]", bank + "[6:4]"
        job += ["--invariant", "%s <= 3'd4 && %s == %s + %s && %s == %s" % (
            count, last, first, bank + "[5:4]", bank + "[14:11]",
            each(4, "((({{1'b0, 2'd{e}}} - {{1'b0, %s}}) & 3'd3) < %s)" % (first, count)))]
    return job


# Stored proofs, run by name from the table's waiver column. The interface specification
# (Request decoding) answers a request whose domain tag is at or above NDOMAINS without any
# lookup, so no such fill reaches the superpage array. m27 is proved without assuming that,
# because gcr_l2sp drops such a write itself.
JOBS = {
    "m27-l2sp-4": l2sp_job(4),
    "m03-l2mt": l2mt_job(),
    "m103-sdn": sdn_job(),
    "m113-sdn-ops": sdn_ops_job(),
}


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


def add_probe(text, name, width, expression):
    """A module's text with one more output port, driven by an expression of its own signals."""
    text = re.sub(r"(input\s+wire\s+clk\s*,)", r"output wire [%s-1:0] %s,\n    \1" % (width, name),
                  text, count=1)
    head, tail = text.rsplit("endmodule", 1)
    return head + "  assign %s = %s;\nendmodule" % (name, expression) + tail


def instance_module(text, instance):
    """Start and end of the module name of an instance in a module's text."""
    match = re.search(r"\b%s\s*\(" % re.escape(instance), text)
    if match is None:
        raise SystemExit("no instance %s" % instance)
    k = match.start() - 1
    while text[k].isspace():
        k -= 1
    if text[k] == ")":
        # skip the parameter list back to its '#'
        depth = 0
        while True:
            depth += {")": 1, "(": -1}.get(text[k], 0)
            if depth == 0:
                break
            k -= 1
        k -= 1
        while text[k].isspace():
            k -= 1
        if text[k] != "#":
            raise SystemExit("cannot read the module of instance %s" % instance)
        k -= 1
        while text[k].isspace():
            k -= 1
    end = k + 1
    while text[k - 1].isalnum() or text[k - 1] == "_":
        k -= 1
    return k, end


def add_sub_probes(text, sub_probes, suffix, work):
    """Bring signals of submodule instances out through renamed copies of their modules.

    Each copy gets its own output port, and the parent a wire of the same name prefixed by the
    instance, which its own probe then brings out. Returns the parent's text and the copies."""
    copies = []
    for instance in sorted({p.split(".", 1)[0] for p in sub_probes}):
        start, end = instance_module(text, instance)
        sub = text[start:end]
        with open(os.path.join(ROOT, "rtl", sub + ".v")) as f:
            sub_text = f.read()
        sub_text = re.sub(r"\bmodule\s+%s\b" % sub, "module %s%s" % (sub, suffix), sub_text, count=1)
        declarations, connections = "", ""
        for probe in sub_probes:
            where, rest = probe.split(":", 1)
            if where.split(".", 1)[0] != instance:
                continue
            name = where.split(".", 1)[1]
            width, expression = rest.split("=", 1)
            sub_text = add_probe(sub_text, name, width, expression)
            declarations += "wire [%s-1:0] %s_%s;\n  " % (width, instance, name)
            connections += "\n      .%s(%s_%s)," % (name, instance, name)
        opening = re.search(r"\b%s\s*\(" % re.escape(instance), text[end:])
        after = end + opening.end()
        text = text[:start] + declarations + sub + suffix + text[end:after] + connections + text[after:]
        copy = os.path.join(work, sub + suffix + ".v")
        with open(copy, "w") as f:
            f.write(sub_text)
        copies.append(copy)
    return text, copies


def prove_table(work):
    """Run the proof job of every row whose waiver says it is proved equivalent."""
    failed = 0
    for row in read_table(os.path.join(ROOT, "dv", "mutants", "mutants.tsv")):
        if not row["waiver"].startswith("proved equivalent"):
            continue
        job = proof_job(row)
        if job is None:
            print("%s names no proof job" % row["id"])
            failed += 1
            continue
        proc = subprocess.run([sys.executable, os.path.abspath(__file__), row["id"], "--job", job,
                               "--work", work], stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        print(proc.stdout.strip().split("\n")[-1] if proc.stdout.strip() else "%s: no output" % row["id"])
        failed += proc.returncode != 0
    return 1 if failed else 0


def main():
    if sys.argv[1:2] == ["--table"]:
        return prove_table(os.path.abspath(sys.argv[2]) if len(sys.argv) > 2 else
                           os.path.join(ROOT, "build", "mutants", "prove"))
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("id")
    parser.add_argument("--param", action="append", default=[], help="NAME=VALUE")
    parser.add_argument("--assume", action="append", default=[], help="SystemVerilog condition")
    parser.add_argument("--mask", action="append", default=[],
                        help="OUTPUT=expression of gold outputs; a bit is compared where it is 1")
    parser.add_argument("--probe", action="append", default=[],
                        help="NAME:WIDTH=expression of the module's own signals, brought out of both "
                        "copies as an output port, compared like the others")
    parser.add_argument("--sub-probe", action="append", default=[],
                        help="INSTANCE.NAME:WIDTH=expression of a submodule instance's own signals, "
                        "brought out of both copies as the probe NAME")
    parser.add_argument("--invariant", action="append", default=[],
                        help="condition on gold_ and mutant_ outputs, asserted with them")
    parser.add_argument("--job", help="run the stored proof job of this name, see JOBS")
    parser.add_argument("--depth", type=int, default=20)
    parser.add_argument("--engine", default="abc pdr")
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "mutants", "prove"))
    args = parser.parse_args()
    if args.job:
        if args.job not in JOBS:
            raise SystemExit("no proof job %s" % args.job)
        args = parser.parse_args(JOBS[args.job] + sys.argv[1:])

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

    # a renamed copy of the module and a renamed, mutated copy, each with the probe ports
    gold_file = os.path.join(work, module + "_gold.v")
    mutant_file = os.path.join(work, module + "_mutant.v")
    shutil.copy(os.path.join(ROOT, row["file"]), mutant_file)
    number, lines = locate(mutant_file, row)
    if number is None:
        raise SystemExit("line of %s is gone" % args.id)
    indent = re.match(r"\s*", lines[number - 1]).group()
    patch(mutant_file, number, indent + row["new"])
    sub_copies = {}
    probes = args.probe + ["%s:%s=%s_%s" % (p.split(":", 1)[0].split(".", 1)[1],
                                            p.split(":", 1)[1].split("=", 1)[0],
                                            p.split(".", 1)[0], p.split(":", 1)[0].split(".", 1)[1])
                           for p in args.sub_probe]
    for source, copy, suffix in ((os.path.join(ROOT, row["file"]), gold_file, "_gold"),
                                 (mutant_file, mutant_file, "_mutant")):
        with open(source) as f:
            text = f.read()
        text = re.sub(r"\bmodule\s+%s\b" % module, "module %s%s" % (module, suffix), text, count=1)
        text, sub_copies[suffix] = add_sub_probes(text, args.sub_probe, suffix, work)
        for probe in probes:
            name, rest = probe.split(":", 1)
            width, expression = rest.split("=", 1)
            text = add_probe(text, name, width, expression)
        with open(copy, "w") as f:
            f.write(text)

    # the module and what it instantiates, from the file list
    with open(os.path.join(ROOT, "rtl", "gcr.f")) as f:
        sources = [os.path.join(ROOT, "rtl", e) for e in f.read().split() if e.endswith(".v")]
    ports = ports_of(work, sources + sub_copies["_gold"] + [gold_file], module + "_gold", params)
    sources += sub_copies["_gold"] + sub_copies["_mutant"] + [gold_file]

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
            asserts="\n".join(asserts),
            invariants="\n".join("      assert (%s);" % i for i in args.invariant)))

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
                "undecided" if "DONE (TIMEOUT" in output or "DONE (UNKNOWN" in output else "error"))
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
