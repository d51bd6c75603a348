#!/usr/bin/env python3
"""Draw lines of logic with shuf and give each a one-line fault from a fixed operator list.

Rows are appended to the mutant table and never rewritten.
"""

import argparse
import os
import random
import re
import shutil
import subprocess

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "waiver"]

TABLE_NOTE = [
    "# Deliberate test bugs. Every row is a one-line fault that is never part of the product.",
    "# It is applied only to a copy of rtl/ and must be caught by the unit testbench in 'test'.",
]

# files that hold wiring only
SKIPPED_FILES = {"gcr_top.v"}

UNIT_OF_MODULE = {
    "gcr_l1tlb": "l1tlb", "gcr_l1cam": "l1tlb", "gcr_l1perm": "l1tlb",
    "gcr_arb": "arb", "gcr_rr": "arb",
    "gcr_idx": "idx", "gcr_idx_fn": "idx",
    "gcr_l2tlb": "l2tlb", "gcr_l2bank": "l2tlb", "gcr_l2mt": "l2tlb", "gcr_l2oq": "l2tlb",
    "gcr_walloc": "l2tlb",
    "gcr_repl": "repl",
    "gcr_l2sp": "l2sp",
    "gcr_ram": "ram", "gcr_ram_macro": "ram",
    "gcr_walkers": "walk", "gcr_pwc": "walk", "gcr_axi": "walk",
    "gcr_ctpace": "l1tlb", "gcr_l1ret": "l1tlb", "gcr_l1rsp": "l1tlb",
    "gcr_sdn": "sdn", "gcr_sdn_ops": "sdn", "gcr_sdn_match": "l2tlb",
    "gcr_csr": "csr", "gcr_csr_cnt": "csr", "gcr_csr_fq": "csr", "gcr_csr_evinc": "csr",
    "gcr_csr_popcount": "csr",
}

# a line is datapath when the signal it drives carries one of these, and control otherwise
DATA_WORDS = {
    "addr", "address", "arburst", "arlen", "arprot", "arsize", "asid", "bad", "bank", "bare",
    "base", "bits", "canonical", "cause", "ctx", "data", "depth", "domain", "entry", "eq",
    "equal", "fault", "fold", "fractured", "global", "gmxr", "gpa", "gpage", "gperm", "id",
    "implicit", "index", "key", "kind", "l2req", "lane", "leaf", "level", "low", "macro", "malformed",
    "mid", "misaligned", "mode", "mxr", "owner", "page", "perm", "permute", "ppn", "prefix",
    "pa", "pte", "range", "rdata", "read", "row", "rsp", "rwx", "s1perm", "s1size", "same", "sbox",
    "set", "size", "status", "top", "user", "vmid", "vpn", "waiters", "wdata", "whitened",
    "va", "wide", "width", "word", "xres",
}

OPERATORS = [
    "invert_condition",
    "swap_and_or",
    "swap_eq_ne",
    "off_by_one",
    "drop_term",
    "stick_reset",
    "swap_operands",
    "hold_state",
]

TOKEN = re.compile(r"""
    (?P<sized>\d*'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ?]+)
  | (?P<num>\d+)
  | (?P<id>[`$]?[A-Za-z_][A-Za-z0-9_$]*)
  | (?P<op>===|!==|==|!=|<=|>=|&&|\|\||<<<|>>>|<<|>>|\+:|-:|~&|~\||~\^|\^~|[-+*/%<>!~&|^?:=@\#.,;(){}\[\]'])
  | (?P<ws>\s+)
""", re.VERBOSE)

DECLARATIONS = {"input", "output", "inout", "reg", "integer", "genvar", "localparam",
                "parameter", "real", "time", "function", "task", "module", "endmodule",
                "generate", "endgenerate", "begin", "end", "endcase", "endfunction",
                "endtask", "always", "initial", "`include", "`define", "`timescale"}

CONDITION_WORDS = {"if", "case", "casez", "for", "while"}

PRECEDENCE = {"||": 1, "&&": 2, "|": 3, "~|": 3, "^": 4, "^~": 4, "~^": 4, "&": 5, "~&": 5,
              "==": 6, "!=": 6, "===": 6, "!==": 6, "<": 7, "<=": 7, ">": 7, ">=": 7,
              "<<": 8, ">>": 8, "<<<": 8, ">>>": 8, "+": 9, "-": 9, "*": 10, "/": 10, "%": 10}

DELIMITERS = {"(", ")", "{", "}", ",", ";", "?", ":", "=", "[", "]"}


class Tok:
    def __init__(self, kind, text, start, end):
        self.kind, self.text, self.start, self.end = kind, text, start, end


def tokenize(code):
    tokens = []
    for m in TOKEN.finditer(code):
        if m.lastgroup != "ws":
            tokens.append(Tok(m.lastgroup, m.group(), m.start(), m.end()))
    return tokens


def split_comment(line, in_block):
    """Return (code, comment text, still in a block comment)."""
    code, comment, i = "", "", 0
    while i < len(line):
        if in_block:
            j = line.find("*/", i)
            if j < 0:
                comment += line[i:]
                return code, comment, True
            comment += line[i:j]
            i, in_block = j + 2, False
        elif line.startswith("//", i):
            comment += line[i + 2:]
            break
        elif line.startswith("/*", i):
            in_block, i = True, i + 2
        else:
            code += line[i]
            i += 1
    return code, comment, in_block


def operand_end(tok):
    return tok.kind in ("id", "num", "sized") or tok.text in (")", "]", "}")


def match_forward(tokens, i):
    """Index after the group opened at tokens[i], or None."""
    pairs = {"(": ")", "[": "]", "{": "}"}
    depth, opener = 0, tokens[i].text
    for k in range(i, len(tokens)):
        if tokens[k].text == opener:
            depth += 1
        elif tokens[k].text == pairs[opener]:
            depth -= 1
            if depth == 0:
                return k + 1
    return None


def match_backward(tokens, i):
    """Index of the opener of the group closed at tokens[i], or None."""
    pairs = {")": "(", "]": "[", "}": "{"}
    depth, closer = 0, tokens[i].text
    for k in range(i, -1, -1):
        if tokens[k].text == closer:
            depth += 1
        elif tokens[k].text == pairs[closer]:
            depth -= 1
            if depth == 0:
                return k
    return None


def primary_forward(tokens, i):
    """End index of a primary starting at i (unary prefixes included), or None."""
    while i < len(tokens) and tokens[i].text in ("!", "~"):
        i += 1
    if i >= len(tokens):
        return None
    t = tokens[i]
    if t.kind in ("num", "sized"):
        return i + 1
    if t.kind == "id":
        k = i + 1
        if k < len(tokens) and tokens[k].text == "(" and t.text.startswith("$"):
            k = match_forward(tokens, k)
    elif t.text in ("(", "{"):
        k = match_forward(tokens, i)
    else:
        return None
    while k is not None and k < len(tokens) and tokens[k].text == "[":
        k = match_forward(tokens, k)
    return k


def primary_backward(tokens, i):
    """Start index of a primary ending at tokens[i], or None."""
    k = i
    while k >= 0 and tokens[k].text == "]":
        k = match_backward(tokens, k)
        if k is None:
            return None
        k -= 1
    if k < 0:
        return None
    t = tokens[k]
    if t.text in (")", "}"):
        k = match_backward(tokens, k)
        if k is None:
            return None
        if t.text == ")" and k > 0 and tokens[k - 1].text.startswith("$"):
            k -= 1
    elif t.kind not in ("id", "num", "sized"):
        return None
    while k > 0 and tokens[k - 1].text in ("!", "~") and (k < 2 or not operand_end(tokens[k - 2])):
        k -= 1
    return k


class Line:
    """One line of logic with the facts the operators need."""

    def __init__(self, text, code, head, lhs, cond, label):
        self.text, self.code, self.head, self.lhs = text, code, head, lhs
        self.cond, self.label = cond, label
        self.tokens = tokenize(code)
        self.assign = None
        depth = 0
        for k, t in enumerate(self.tokens):
            if t.text in ("(", "[", "{"):
                depth += 1
            elif t.text in (")", "]", "}"):
                depth -= 1
            elif t.text == "=" and self.assign is None and not cond:
                self.assign = k
            elif t.text == "<=" and depth == 0 and head and not cond and self.assign is None:
                self.assign = k
        self.first = self.assign + 1 if self.assign is not None else 0
        self.index = []
        square = 0
        for t in self.tokens:
            square += {"[": 1, "]": -1}.get(t.text, 0)
            self.index.append(square > 0 or t.text == "]")
        self.binary = set()
        for k, t in enumerate(self.tokens):
            if t.kind != "op" or t.text not in PRECEDENCE or k < self.first:
                continue
            if (k > 0 and operand_end(self.tokens[k - 1])) or (k == 0 and not head):
                self.binary.add(k)

    def replace(self, start, end, new):
        """Replace tokens start..end-1 with new text, keeping indentation and comment."""
        toks = self.tokens
        a = toks[start].start if start < len(toks) else len(self.code)
        b = toks[end - 1].end if end > start else a
        left, right = self.code[:a], self.code[b:]
        if not new:
            if left.rstrip().endswith(("(", "{")) or not left.strip():
                right = right.lstrip()
            else:
                left = left.rstrip()
        code = left + new + right
        return self.text.replace(self.code.rstrip(), code.rstrip(), 1) if self.code.strip() else code

    def span(self, start, end):
        return self.code[self.tokens[start].start:self.tokens[end - 1].end]


def neighbour_ok(tokens, k, op, binary, after):
    """Whether the token next to a dropped or swapped term keeps the expression's shape."""
    if k < 0 or k >= len(tokens):
        return True
    t = tokens[k]
    if t.text in DELIMITERS or t.text == "<=" and k not in binary:
        return True
    if k in binary:
        return PRECEDENCE[t.text] < PRECEDENCE[op] or (t.text == op and op in ("&&", "||", "&", "|", "^", "+"))
    return False


def sites(line, operator, reg_names):
    """All mutations of one operator on one line, as new line texts."""
    toks, out = line.tokens, []
    n = len(toks)

    if operator == "invert_condition":
        for k, t in enumerate(toks):
            if k < line.first:
                continue
            if t.text == "if" and k + 1 < n and toks[k + 1].text == "(":
                e = match_forward(toks, k + 1)
                if e:
                    out.append(line.replace(k + 1, e, "(!" + line.span(k + 1, e) + ")"))
            elif t.text == "!" and primary_forward(toks, k + 1):
                e = primary_forward(toks, k + 1)
                out.append(line.replace(k, e, line.span(k + 1, e)))
            elif t.text == "?" and k > 0 and operand_end(toks[k - 1]):
                s = primary_backward(toks, k - 1)
                if s is not None and toks[s].text not in ("!", "~"):
                    out.append(line.replace(s, k, "!" + line.span(s, k)))

    elif operator == "swap_and_or":
        swap = {"&&": "||", "||": "&&", "&": "|", "|": "&"}
        for k in sorted(line.binary):
            if toks[k].text in swap:
                out.append(line.replace(k, k + 1, swap[toks[k].text]))

    elif operator == "swap_eq_ne":
        for k, t in enumerate(toks):
            if k >= line.first and t.text in ("==", "!="):
                out.append(line.replace(k, k + 1, "!=" if t.text == "==" else "=="))

    elif operator == "off_by_one":
        for k, t in enumerate(toks):
            if k < line.first:
                continue
            if t.kind == "num":
                out.append(line.replace(k, k + 1, str(int(t.text) + 1)))
            elif t.kind == "sized" and not re.search(r"[xXzZ?]", t.text):
                width, rest = t.text.split("'", 1)
                base = rest.lstrip("sS")[0].lower()
                digits = rest.lstrip("sS")[1:].replace("_", "")
                value = int(digits, {"b": 2, "o": 8, "d": 10, "h": 16}[base])
                bits = int(width) if width else 32
                value = value + 1 if value < (1 << bits) - 1 else value - 1
                text = {"b": format(value, "0%db" % len(digits)), "o": "%o" % value,
                        "d": "%d" % value, "h": "%x" % value}[base]
                out.append(line.replace(k, k + 1, "%s'%s%s" % (width, rest[:len(rest) - len(rest.lstrip("sS")) + 1], text)))
            elif k in line.binary and t.text in ("<", "<=", ">", ">="):
                out.append(line.replace(k, k + 1, {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[t.text]))

    elif operator == "drop_term":
        for k in sorted(line.binary):
            op = toks[k].text
            if op not in ("&&", "||", "&", "|", "^", "+") or line.index[k]:
                continue
            e = primary_forward(toks, k + 1)
            if e and neighbour_ok(toks, e, op, line.binary, True):
                if k > 0 or not line.head:
                    out.append(line.replace(k, e, ""))
            s = primary_backward(toks, k - 1) if k > line.first else None
            if s is not None and s >= line.first and neighbour_ok(toks, s - 1, op, line.binary, False):
                out.append(line.replace(s, k + 1, ""))

    elif operator == "stick_reset":
        a = line.assign
        if a is not None and toks[a].text == "<=" and n > a + 1 and toks[-1].text == ";":
            rhs = toks[a + 1:n - 1]
            constant = all(t.kind in ("num", "sized") or t.text in ("{", "}") or
                           (t.kind == "id" and (t.text.startswith("`") or t.text.isupper()))
                           for t in rhs)
            if rhs and constant:
                old = line.span(a + 1, n - 1)
                if old in ("1'b0", "1'b1"):
                    new = "1'b1" if old == "1'b0" else "1'b0"
                elif re.fullmatch(r"\{(.*)\{1'b0\}\}", old):
                    new = old.replace("1'b0", "1'b1")
                else:
                    new = "~(" + old + ")"
                out.append(line.replace(a + 1, n - 1, new))

    elif operator == "swap_operands":
        for k, t in enumerate(toks):
            if k < line.first or line.index[k]:
                continue
            if t.text == "?":
                e1 = primary_forward(toks, k + 1)
                if e1 and e1 < n and toks[e1].text == ":":
                    e2 = primary_forward(toks, e1 + 1)
                    if e2 and (e2 >= n or toks[e2].text in (";", ")", ",", "}")):
                        a_, b_ = line.span(k + 1, e1), line.span(e1 + 1, e2)
                        if a_ != b_:
                            out.append(line.replace(k + 1, e2, b_ + " : " + a_))
            elif k in line.binary and t.text in ("-", "<", "<=", ">", ">=", "<<", ">>"):
                s = primary_backward(toks, k - 1)
                e = primary_forward(toks, k + 1)
                if s is not None and s >= line.first and e and neighbour_ok(toks, s - 1, t.text, line.binary, False) \
                        and neighbour_ok(toks, e, t.text, line.binary, True):
                    a_, b_ = line.span(s, k), line.span(k + 1, e)
                    if a_ != b_:
                        out.append(line.replace(s, e, b_ + " " + t.text + " " + a_))

    elif operator == "hold_state":
        a = line.assign
        start = a + 1 if a is not None else (0 if not line.head else n)
        for k in range(start, n):
            t = toks[k]
            if t.kind == "id" and t.text.endswith("_next") and t.text[:-5] + "_reg" in reg_names:
                out.append(line.replace(k, k + 1, t.text[:-5] + "_reg"))
        if a is not None and toks[a].text == "=" and toks[0].text.endswith("_next") \
                and toks[0].text[:-5] + "_reg" in reg_names and toks[-1].text == ";":
            target = line.span(0, a).replace(toks[0].text, toks[0].text[:-5] + "_reg", 1)
            if line.span(a + 1, n - 1) != target:
                out.append(line.replace(a + 1, n - 1, target))

    return [s for k, s in enumerate(out) if s != line.text and s not in out[:k]]


def module_of(path):
    return os.path.splitext(os.path.basename(path))[0]


def unit_of(path):
    module = module_of(path)
    if module in UNIT_OF_MODULE:
        return UNIT_OF_MODULE[module]
    if module.startswith("gcr_walk"):
        return "walk"
    raise SystemExit("no unit testbench is mapped for %s" % path)


def lhs_name(tokens):
    for t in tokens:
        if t.kind == "id" and t.text not in ("assign", "wire", "signed", "end", "else"):
            return t.text
    return ""


def closes_statement(stripped, tokens):
    """Whether no statement runs on past this line."""
    if stripped.endswith(";") or stripped.startswith((".", "`")):
        return True
    if re.search(r"(\bbegin(\s*:\s*\w+)?|\bend|\bendcase|\bendgenerate|\bgenerate|\belse|"
                 r"\bendfunction|#\s*\()$", stripped) or re.match(r"^(\)|\w+)\s*\w+\s*\($", stripped):
        return True
    words = [t.text for t in tokens if t.text not in ("end", "else")]
    if words and words[0] in CONDITION_WORDS | {"always"}:
        depth = 0
        for t in tokens:
            depth += {"(": 1, ")": -1}.get(t.text, 0)
        return depth == 0
    return stripped.endswith(":") and "?" not in stripped


def logic_lines(path):
    """Lines of logic of one file: {line number: Line}."""
    result = {}
    in_block = in_header = unused = False
    header_depth = 0
    open_statement = False
    current_lhs, current_cond = "", False
    with open(path) as f:
        lines = f.read().split("\n")
    for number, text in enumerate(lines, 1):
        code, comment, in_block = split_comment(text, in_block)
        if "lint_off UNUSED" in comment:
            unused = True
        if "lint_on UNUSED" in comment:
            unused = False
        stripped = code.strip()
        if not stripped:
            continue
        tokens = tokenize(code)
        if tokens[0].text == "module":
            in_header, header_depth = True, 0
        if in_header:
            for t in tokens:
                header_depth += {"(": 1, ")": -1}.get(t.text, 0)
            if stripped.endswith(");") and header_depth <= 0:
                in_header = open_statement = False
            continue

        continuation = open_statement
        open_statement = not closes_statement(stripped, tokens)
        body = [t for t in tokens if t.text not in ("end", "else")]
        lead = body[0].text if body else ""
        label = False
        if not continuation:
            if not body or lead in DECLARATIONS or (lead == "wire" and "=" not in stripped):
                continue
            if re.match(r"^\w+\s*#\s*\($", stripped) or re.match(r"^(\)|\w+)\s*\w+\s*\($", stripped) \
                    or stripped in (");", ")"):
                continue
            current_cond = lead in CONDITION_WORDS
            if re.match(r"^[\w'`]+(\s*,\s*[\w'`]+)*\s*:(?!:)", stripped) and lead != "default":
                label = True
            if lead == "default":
                rest = body[2:]
            elif label:
                rest = body[[t.text for t in body].index(":") + 1:]
            else:
                rest = body
            current_lhs = "" if current_cond else lhs_name(rest)
            if lead == "wire":
                names = [t.text for t in body]
                current_lhs = names[names.index("=") - 1]
            elif lead == "." and len(body) > 1:
                current_lhs = body[1].text
        if unused:
            continue
        result[number] = Line(text, code, not continuation, current_lhs, current_cond, label)
    return result


def classify(line):
    words = set(line.lhs.lower().split("_"))
    return "data" if line.lhs and not line.cond and words & DATA_WORDS else "control"


def read_table(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path) as f:
        for text in f.read().split("\n"):
            if not text or text.startswith("#"):
                continue
            fields = text.split("\t")
            if fields[0] == "id":
                continue
            fields += [""] * (len(COLUMNS) - len(fields))
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def rtl_files(root):
    files = []
    with open(os.path.join(root, "rtl", "gcr.f")) as f:
        for entry in f.read().split():
            if entry.endswith(".v") and os.path.basename(entry) not in SKIPPED_FILES:
                files.append(os.path.join("rtl", entry))
    return files


def tb_sources(root, unit):
    """Verilog sources and include folders named by a unit's file list."""
    folder = os.path.join(root, "dv", "unit", unit)
    sources, includes = [], []
    with open(os.path.join(folder, "tb.f")) as f:
        for entry in f.read().split():
            if entry.startswith("+incdir+"):
                includes.append(os.path.normpath(os.path.join(folder, entry[8:])))
            elif entry.endswith(".v"):
                sources.append(os.path.normpath(os.path.join(folder, entry)))
    return sources, includes


def builds(root, rel, number, new, scratch, verilator):
    """Whether the mutant still elaborates, checked by the linter on a scratch copy."""
    unit = unit_of(rel)
    shutil.rmtree(scratch, ignore_errors=True)
    shutil.copytree(os.path.join(root, "rtl"), os.path.join(scratch, "rtl"))
    shutil.copytree(os.path.join(root, "dv"), os.path.join(scratch, "dv"))
    patch(os.path.join(scratch, rel), number, new)
    sources, includes = tb_sources(scratch, unit)
    command = [verilator, "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "+1364-2005ext+v", "--top-module", module_of(rel)] + \
        ["-I" + i for i in includes] + sources
    done = subprocess.run(command, cwd=scratch, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    return done.returncode == 0


def patch(path, number, new):
    with open(path) as f:
        lines = f.read().split("\n")
    lines[number - 1] = new
    with open(path, "w") as f:
        f.write("\n".join(lines))


def changed_lines(root, rel, base):
    """Line numbers of a file that were added or changed since the commit base."""
    diff = subprocess.run(["git", "diff", "-U0", base, "--", rel], cwd=root,
                          capture_output=True, text=True, check=True).stdout
    numbers = set()
    for first, count in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        count = 1 if count == "" else int(count)
        numbers.update(range(int(first), int(first) + count))
    return numbers


def draw(args):
    root = args.root
    table = read_table(args.table)
    taken = {(r["file"], " ".join(r["old"].split())) for r in table}
    candidates, lines_of, regs = [], {}, {}
    # a draw may be restricted to groups of files, each given an equal share of the rows
    groups = [g.split(",") for g in args.group]
    group_of = {os.path.join("rtl", f): k for k, g in enumerate(groups) for f in g}
    share = {k: args.count // len(groups) for k in range(len(groups))}
    # line ranges left out of the draw, such as lines about to be rewritten
    skipped = {}
    for item in args.skip:
        match = re.fullmatch(r"(\S+):(\d+)-(\d+)", item)
        if not match:
            raise SystemExit("--skip takes FILE:FIRST-LAST, not %s" % item)
        skipped.setdefault(os.path.join("rtl", os.path.basename(match.group(1))), []).append(
            (int(match.group(2)), int(match.group(3))))
    for rel in rtl_files(root):
        if groups and rel not in group_of:
            continue
        unit_of(rel)
        lines_of[rel] = logic_lines(os.path.join(root, rel))
        if args.changed_since:
            changed = changed_lines(root, rel, args.changed_since)
            lines_of[rel] = {n: l for n, l in lines_of[rel].items() if n in changed}
        for first, last in skipped.get(rel, []):
            lines_of[rel] = {n: l for n, l in lines_of[rel].items() if not first <= n <= last}
        with open(os.path.join(root, rel)) as f:
            regs[rel] = set(re.findall(r"\b\w+_reg\b", f.read()))
        candidates += ["%s:%d" % (rel, n) for n in sorted(lines_of[rel])]

    # one shuffle of every line of logic, its random bytes an aes-ctr stream keyed by the seed
    stream = 'openssl enc -aes-256-ctr -pass pass:"$0" -nosalt </dev/zero 2>/dev/null'
    shuffled = subprocess.run(
        ["bash", "-c", "shuf --random-source=<(%s)" % stream, args.seed],
        input="\n".join(candidates) + "\n", capture_output=True, text=True, check=True).stdout.split()

    want = {"control": args.control, "data": args.count - args.control}
    rows, scratch = [], os.path.join(args.work, "draw")
    next_id = 1 + max([int(r["id"][1:]) for r in table] or [0])
    for item in shuffled:
        if not any(want.values()):
            break
        rel, number = item.rsplit(":", 1)
        number = int(number)
        line = lines_of[rel][number]
        kind = classify(line)
        if want[kind] == 0 or (rel, " ".join(line.text.split())) in taken:
            continue
        if groups and share[group_of[rel]] == 0:
            continue
        rng = random.Random("%s:%s:%d" % (args.seed, rel, number))
        choices = [(op, s) for op in OPERATORS for s in [sites(line, op, regs[rel])] if s]
        if not choices:
            continue
        operator, options = rng.choice(choices)
        new = rng.choice(options)
        if not builds(root, rel, number, new, scratch, args.verilator):
            print("skipped %s: the mutant does not build" % item)
            continue
        unit = unit_of(rel)
        rows.append({"id": "m%02d" % next_id, "unit": unit, "file": rel, "line": str(number),
                     "class": kind, "operator": operator, "old": line.text.strip(),
                     "new": new.strip(), "test": "unit/" + unit, "waiver": ""})
        next_id += 1
        want[kind] -= 1
        if groups:
            share[group_of[rel]] -= 1
        taken.add((rel, " ".join(line.text.split())))
    shutil.rmtree(scratch, ignore_errors=True)
    if any(want.values()):
        raise SystemExit("not enough lines of logic for the draw")

    fresh = not os.path.exists(args.table)
    with open(args.table, "a") as f:
        if fresh:
            f.write("\n".join(TABLE_NOTE) + "\n" + "\t".join(COLUMNS) + "\n")
        f.write("# draw with seed %s, %d control and %d data lines%s%s%s\n"
                % (args.seed, args.control, args.count - args.control,
                   "".join(", %d from %s" % (args.count // len(groups), " ".join(g)) for g in groups),
                   ", from lines added or changed since %s" % args.changed_since
                   if args.changed_since else "",
                   ", lines %s left out" % " ".join(args.skip) if args.skip else ""))
        for r in rows:
            f.write("\t".join(r[c] for c in COLUMNS) + "\n")
    for r in rows:
        print("%s %-5s %-7s %s:%s %s" % (r["id"], r["unit"], r["class"], r["file"], r["line"], r["operator"]))


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("--seed", required=True)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--group", action="append", default=[],
                        help="comma-separated files of rtl/ that share the rows equally with the other groups")
    parser.add_argument("--changed-since", default="",
                        help="draw only from lines added or changed since this commit")
    parser.add_argument("--skip", action="append", default=[],
                        help="FILE:FIRST-LAST, lines of a file of rtl/ left out of the draw")
    parser.add_argument("--table", default=os.path.join(ROOT, "dv", "mutants", "mutants.tsv"))
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--verilator", default=os.environ.get("VERILATOR", "verilator"))
    args = parser.parse_args()
    args.root = ROOT
    args.table, args.work = os.path.abspath(args.table), os.path.abspath(args.work)
    os.makedirs(args.work, exist_ok=True)
    draw(args)


if __name__ == "__main__":
    main()
