#!/usr/bin/env python3
# Mutant table draw

import argparse
import os
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
FILE_LIST = os.path.join(ROOT, "rtl", "sag.f")
FRER_FILE_LIST = os.path.join(ROOT, "rtl", "sag_frer.f")
PTP_FILE_LIST = os.path.join(ROOT, "rtl", "sag_ptp.f")
SEED = "saguenay-mutants-1"
FIRST_DRAW = 30
COLUMNS = ["id", "unit", "class", "file", "line", "operator", "old", "new", "test", "waiver"]

SKIP_FILES = {"sag_pkg.sv", "sag_flt_pkg.sv", "sag_exec_pkg.sv", "sag_ram_sp.sv", "sag_ram_1r1w.sv", "sag_top.sv",
              "sag_frer_pkg.sv", "sag_frer_top.sv", "sag_ptp_pkg.sv", "sag_ptp_top.sv", "sag_sync.sv"}

# Unit of each file, in table order
UNITS = [
    ("regs", r"sag_regs.*|sag_commit_seq"),
    ("validator", r"sag_validator.*"),
    ("sorter", r"sag_sorter"),
    ("alloc", r"sag_alloc.*"),
    ("gcl", r"sag_gcl.*"),
    ("banks", r"sag_banks"),
    ("gate", r"sag_cycle_timer|sag_switchover|sag_port_exec.*|sag_gate_unit"),
    ("tx_sel", r"sag_tx_sel"),
    ("filter", r"sag_flt_.*|sag_ingress_filter"),
]

# Testbench of each unit (the banks are tested beside the compiler)
BENCH = {
    "regs": ("regs", "tb_regs"),
    "validator": ("validator", "tb_validator"),
    "sorter": ("sorter", "tb_sorter"),
    "alloc": ("alloc", "tb_alloc"),
    "gcl": ("gcl", "tb_gcl"),
    "banks": ("gcl", "tb_gcl"),
    "gate": ("gate", "tb_gate_unit"),
    "tx_sel": ("tx_sel", "tb_tx_sel"),
    "filter": ("filter", "tb_filter"),
}


# Test chosen for a line: first rule whose pattern matches "file:text", else the default
TEST_RULES = {
    "regs": [
        (r"sag_regs_desc", "desc"),
        (r"irq", "irq"),
        (r"cnt|count", "counters"),
        (r"cancel", "cancel"),
        (r"reject|fault|code", "commit_reject"),
        (r"incr|MODE_ADD|MODE_REMOVE", "commit_incr"),
        (r"sag_commit_seq", "commit_full"),
        (r"refus|err|slverr", "refusals"),
        (r"rdata|rb_|read", "readback"),
        (r"", "random"),
    ],
    "validator": [
        (r"code|fault|F_", "val_codes"),
        (r"incr|MODE_ADD|MODE_REMOVE", "val_incremental"),
        (r"load", "val_load"),
        (r"", "val_random"),
    ],
    "sorter": [
        (r"dup", "sort_dup"),
        (r"equal|==", "sort_equal"),
        (r"count|size|len", "sort_sizes"),
        (r"", "sort_random"),
    ],
    "alloc": [
        (r"clear|CLEAR", "clear"),
        (r"wrap", "wrap"),
        (r"mcast|multicast|port", "multicast"),
        (r"MODE_ADD|ADD|fail|roll|ROLL", "add_fail"),
        (r"MODE_REMOVE|incr|WALK|META", "incremental"),
        (r"len|size|bytes", "sizes"),
        (r"", "random"),
    ],
    "gcl": [
        (r"wrap", "gcl_wrap"),
        (r"gap|idle", "gcl_gaps"),
        (r"limit|full|over", "gcl_limits"),
        (r"end|last", "gcl_end"),
        (r"slot|== '0", "gcl_slot0"),
        (r"", "gcl_random"),
    ],
    "banks": [
        (r"swap|switch|active|sel|bank_r", "banks_swap"),
        (r"prio|arb|grant", "banks_priority"),
        (r"rb_|rdata|read", "banks_readback"),
        (r"", "compile_banks"),
    ],
    "gate": [
        (r"sag_switchover", "step_switch"),
        (r"holdover|hold", "holdover"),
        (r"cancel", "cancel"),
        (r"late", "ready_late"),
        (r"ready|ontime", "ready_ontime"),
        (r"base|wr_|write", "base_write"),
        (r"step", "steps"),
        (r"sag_cycle_timer", "edges"),
        (r"", "steps"),
    ],
    "tx_sel": [
        (r"overrun|flagged|track", "overrun"),
        (r"hold|pre_", "hold"),
        (r"express|exp_", "express_vs_pre"),
        (r"fits|wire_ns|close|bytes", "length_limit"),
        (r"pop|class", "priority"),
        (r"", "random"),
    ],
    "filter": [
        (r"sag_flt_arb", "burst"),
        (r"dup", "duplicate"),
        (r"block|threshold", "block_unblock"),
        (r"wrong_port|port", "wrong_port"),
        (r"rb_|readback", "readback"),
        (r"sweep", "reset_mid"),
        (r"inst", "early_instance"),
        (r"closed|gate", "gate_edges"),
        (r"reason", "reasons"),
        (r"", "random"),
    ],
}

# Units, testbenches and test rules of the FRER unit, used with --block frer
FRER_UNITS = [
    ("frer_regs", r"sag_frer_regs"),
    ("frer_sweep", r"sag_frer_sweep"),
    ("frer_arb", r"sag_frer_arb|sag_frer_pipe"),
    ("frer_recover", r"sag_frer_recover|sag_frer_rcv_.*"),
]
FRER_BENCH = {
    "frer_regs": ("frer_regs", "tb_frer_regs"),
    "frer_sweep": ("frer_regs", "tb_frer_regs"),
    "frer_arb": ("frer", "tb_frer_top"),
    "frer_recover": ("frer_recover", "tb_frer_recover"),
}
FRER_TEST_RULES = {
    "frer_regs": [
        (r"irq", "irq"),
        (r"cmd|busy|done", "commands"),
        (r"", "random"),
    ],
    "frer_sweep": [
        (r"overrun", "overrun"),
        (r"tick|count", "tick_period"),
        (r"", "sweep_order"),
    ],
    "frer_arb": [
        (r"init|walk|rst", "frer_reset_midtraffic"),
        (r"ready|grant|flight|phase", "frer_same_cycle"),
        (r"", "frer_random"),
    ],
    "frer_recover": [(r"", "@first")],
}

# Units, testbenches and test rules of the gPTP core, used with --block ptp
PTP_UNITS = [
    ("ptp_regs", r"sag_ptp_regs"),
    ("ptp_clock", r"sag_ptp_clock"),
    ("ptp_event_sync", r"sag_ptp_event_sync|sag_sync"),
    ("ptp_tsu", r"sag_ptp_tsu"),
    ("ptp_records", r"sag_ptp_records"),
    ("ptp_servo", r"sag_ptp_servo|sag_ptp_sync_table|sag_ptp_gain_mult"),
]
PTP_BENCH = {
    "ptp_regs": ("ptp", "tb_ptp_top"),
    "ptp_clock": ("ptp", "tb_ptp_top"),
    "ptp_event_sync": ("ptp", "tb_ptp_top"),
    "ptp_tsu": ("ptp", "tb_ptp_top"),
    "ptp_records": ("ptp", "tb_ptp_top"),
    "ptp_servo": ("ptp_servo", "tb_ptp_servo"),
}
PTP_TEST_RULES = {
    "ptp_regs": [
        (r"rec|pop|REC", "ptp_fifo_full"),
        (r"clock_cmd|CLOCK_CMD|set|step|SET|STEP|adj|ADJ", "ptp_set_step"),
        (r"servo|SERVO|gain|(?<!c)lock|hold", "ptp_servo_mode"),
        (r"", "ptp_register_ranges"),
    ],
    "ptp_clock": [
        (r"pps|pulse|width", "ptp_clock_exact"),
        (r"servo|adj|limit|nominal|nom_", "ptp_servo_open_loop"),
        (r"set|step|load|event|sec|busy", "ptp_set_step"),
        (r"", "ptp_clock_exact"),
    ],
    "ptp_event_sync": [
        (r"rst|reset|flag|window|quiet|reload", "ptp_mac_reset_alone"),
        (r"", "ptp_timestamps_all_ports"),
    ],
    "ptp_tsu": [
        (r"miss|drop", "ptp_report_timing"),
        (r"comp|neg|wrap|borrow|sec", "ptp_timestamps_all_ports"),
        (r"wait|report|rpt|match", "ptp_report_timing"),
        (r"", "ptp_random"),
    ],
    "ptp_records": [
        (r"full|drop|count|ptr|room", "ptp_fifo_full"),
        (r"", "ptp_random"),
    ],
    "ptp_servo": [
        (r"sag_ptp_sync_table", "servo_table"),
        (r"sat|clamp|limit|max", "servo_saturation"),
        (r"(?<!c)lock|hold|timer", "servo_lock_holdover"),
        (r"enable|mode|open", "servo_enable"),
        (r"offset|diff|step", "servo_offsets"),
        (r"", "servo_random"),
    ],
}

# Tests of a testbench whose list is not yet in the tree, checked in its place
BENCH_TESTS = {
    "ptp": ["ptp_clock_exact", "ptp_set_step", "ptp_timestamps_all_ports", "ptp_report_timing", "ptp_fifo_full",
            "ptp_mac_reset_alone", "ptp_servo_open_loop", "ptp_servo_lock", "ptp_servo_jump", "ptp_holdover",
            "ptp_servo_mode", "ptp_register_ranges", "ptp_reset_midtraffic", "ptp_random"],
    "ptp_servo": ["servo_offsets", "servo_saturation", "servo_table", "servo_lock_holdover", "servo_enable",
                  "servo_random"],
}


# Name parts of control signals and of data values
CONTROL_WORDS = {
    "state", "valid", "vld", "ready", "start", "done", "busy", "en", "we", "re", "req", "ack", "pop",
    "push", "go", "pending", "active", "sweeping", "stall", "hold", "fire", "last", "full", "empty",
    "cnt", "count", "irq", "idle", "seen", "accept", "revert", "cancel", "grant", "wait", "track",
    "overrun", "flagged", "found", "ok", "running", "sel", "swap", "switch", "armed", "synced", "live",
    "check", "dup", "early", "late", "wr", "rd", "write", "read", "load", "clear", "step", "fault",
    "error", "err", "block", "blocked", "fits", "match", "hit", "pick",
}
DATA_WORDS = {
    "addr", "data", "wdata", "rdata", "len", "bytes", "time", "ns", "word", "index", "idx", "code",
    "key", "field", "sum", "diff", "offset", "base", "value", "mask", "hyper", "inst", "pos",
    "rise", "fall", "close", "open", "ptr", "slot", "span", "runs", "shift", "class", "classes",
}
BOOLEAN = re.compile(r"&&|\|\||==|!=|(?<![<=])[<>](?![<>])|>=|^\s*!|^\s*(1'b[01]|'[01])\s*$")


def log(msg):
    print("draw: " + msg, file=sys.stderr)


def unit_of(path):
    stem = os.path.splitext(os.path.basename(path))[0]
    for unit, pattern in UNITS:
        if re.fullmatch(pattern, stem):
            return unit
    return None


def rtl_files():
    files = []
    with open(FILE_LIST) as handle:
        for raw in handle:
            name = raw.strip()
            if not name or name.startswith("#") or name.startswith("+") or name.startswith("-"):
                continue
            if os.path.basename(name) in SKIP_FILES:
                continue
            if unit_of(name) is None:
                log("no unit for " + name + ", skipped")
                continue
            if not os.path.exists(os.path.join(ROOT, name)):
                name = os.path.join("rtl", name)
            files.append(name)
    return files


def balanced(text):
    depth = 0
    for char in text:
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
            if depth < 0:
                return False
    return depth == 0


def split_top(expr, tokens):
    # Split at top-level occurrences of any token; returns (pieces, separators)
    pieces, seps = [], []
    depth, start, pos = 0, 0, 0
    while pos < len(expr):
        char = expr[pos]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0:
            for token in tokens:
                if expr.startswith(token, pos):
                    before = expr[pos - 1] if pos > 0 else " "
                    after = expr[pos + len(token)] if pos + len(token) < len(expr) else " "
                    if len(token) == 1 and (after == token or before == token or after == "="):
                        continue
                    pieces.append(expr[start:pos])
                    seps.append(token)
                    pos += len(token)
                    start = pos
                    break
            else:
                pos += 1
                continue
            continue
        pos += 1
    pieces.append(expr[start:])
    return pieces, seps


# Line parsing
ASSIGN = re.compile(r"^(?P<lead>\s*(?:assign\s+)?)(?P<lhs>[A-Za-z_][\w.]*(?:\s*\[[^\]]*\])*(?:\.\w+)*)"
                    r"(?P<op>\s*<?=\s*)(?P<rhs>.*);\s*$")
COND = re.compile(r"^(?P<lead>\s*(?:end\s+)?(?:else\s+)?if\s*\()(?P<expr>.*)(?P<tail>\)\s*(?:begin)?\s*)$")
CASE_ITEM = re.compile(r"^(?P<label>\s*[A-Z][\w]*(?:\s*,\s*[A-Z][\w]*)*\s*:\s*)(?P<stmt>\S.*;)\s*$")
DECL = re.compile(r"^\s*(logic|wire|reg|bit|int|integer|localparam|parameter|typedef|genvar|input|output|inout"
                  r"|import|function|task|module|endmodule|for|while|return|automatic|static|const|enum|struct)\b")


def parse(text):
    # Returns (kind, prefix, expr, suffix, lhs) or None
    code = text.split("//", 1)[0].rstrip()
    if not code.strip() or DECL.match(code) or code.strip().startswith("."):
        return None
    case = CASE_ITEM.match(code)
    label = ""
    if case and not code.strip().startswith("default"):
        label = case.group("label")
        code = case.group("stmt")
    cond = COND.match(code) if not label else None
    if cond and balanced(cond.group("expr")):
        return ("cond", cond.group("lead"), cond.group("expr"), cond.group("tail"), "")
    assign = ASSIGN.match(code)
    if assign and balanced(assign.group("rhs")) and balanced(assign.group("lhs")):
        lhs = assign.group("lhs")
        if lhs in ("assert", "assume", "cover"):
            return None
        prefix = label + assign.group("lead") + lhs + assign.group("op")
        return ("assign", prefix, assign.group("rhs"), ";", lhs)
    return None


def base_name(lhs):
    name = re.sub(r"\[[^\]]*\]", "", lhs).strip()
    return name.split(".")[0]


def name_parts(lhs):
    parts = base_name(lhs).lower().split("_")
    return [part for part in parts if part not in ("r", "nxt", "o", "i", "q", "d")]


def classify(kind, lhs, expr):
    if kind == "cond":
        return "control"
    for part in reversed(name_parts(lhs)):
        if part in DATA_WORDS:
            return "data"
        if part in CONTROL_WORDS:
            return "control"
    if "?" not in expr and BOOLEAN.search(expr) or re.fullmatch(r"\s*[A-Z][A-Z0-9_]*\s*", expr):
        return "control"
    return "data"


# Fault operators, in their fixed order
def sub_first(pattern, repl, expr):
    match = re.search(pattern, expr)
    if not match:
        return None
    return expr[:match.start()] + match.expand(repl) + expr[match.end():]


def op_eq_ne(expr, ctx):
    match = re.search(r"(?<![<>=!])(==|!=)(?!=)", expr)
    if not match:
        return None
    swap = "!=" if match.group(1) == "==" else "=="
    return expr[:match.start()] + swap + expr[match.end():]


def op_lt_le(expr, ctx):
    match = re.search(r"(?<![<>=!])(<=|<)(?![<=])", expr)
    if not match or expr[match.end():match.end() + 1] == "<":
        return None
    swap = "<" if match.group(1) == "<=" else "<="
    return expr[:match.start()] + swap + expr[match.end():]


def op_gt_ge(expr, ctx):
    match = re.search(r"(?<![<>=!\-|])(>=|>)(?![>=])", expr)
    if not match:
        return None
    swap = ">" if match.group(1) == ">=" else ">="
    return expr[:match.start()] + swap + expr[match.end():]


def op_and_or(expr, ctx):
    match = re.search(r"&&|\|\|", expr)
    if not match:
        return None
    swap = "||" if match.group(0) == "&&" else "&&"
    return expr[:match.start()] + swap + expr[match.end():]


def op_add_sub(expr, ctx):
    # Binary plus or minus outside selects and casts
    depth = 0
    for pos, char in enumerate(expr):
        if char == "[":
            depth += 1
        elif char == "]":
            depth -= 1
        elif depth == 0 and char in "+-" and pos > 0:
            before = expr[:pos].rstrip()
            after = expr[pos + 1:pos + 2]
            if not before or before[-1] in "([{,?:=<>!&|^~+-*" or after in "+-:=":
                continue
            return expr[:pos] + ("-" if char == "+" else "+") + expr[pos + 1:]
    return None


def op_invert(expr, ctx):
    if ctx["class"] != "control":
        return None
    text = expr.strip()
    if text.startswith("!") and balanced(text[1:]) and re.fullmatch(r"!\s*[\w.]+(\[[^\]]*\])?", text):
        return text[1:].lstrip()
    if ctx["kind"] == "assign" and (re.search(r"[+\-*]|\{|\?", text) or not BOOLEAN.search(text)):
        return None
    if ctx["kind"] == "assign" and re.fullmatch(r"(1'b[01]|'[01])", text):
        return None
    return "!(" + text + ")"


def op_const(expr, ctx):
    match = re.search(r"(?<!\d)1'b([01])|(?<![\w'])'([01])(?!\w)", expr)
    if not match:
        return None
    if match.group(1) is not None:
        new = "1'b" + ("1" if match.group(1) == "0" else "0")
    else:
        new = "'" + ("1" if match.group(2) == "0" else "0")
    return expr[:match.start()] + new + expr[match.end():]


def op_drop_term(expr, ctx):
    for tokens in (["||"], ["&&"], ["|"], ["&"]):
        pieces, seps = split_top(expr, tokens)
        # A reduction operator has no left operand to keep
        if not pieces[0].strip():
            continue
        if len(pieces) > 2 or (len(pieces) == 2 and "?" not in expr):
            return seps[0].join(pieces[:-1]).rstrip()
    return None


def op_off_by_one(expr, ctx):
    # Decimal constant outside selects, not a width or a based literal
    depth = 0
    for match in re.finditer(r"(?<![\w'])(\d+)(?![\w'])", expr):
        depth = expr[:match.start()].count("[") - expr[:match.start()].count("]")
        if depth or re.match(r"\s*\{", expr[match.end():]):
            continue
        value = int(match.group(1))
        return expr[:match.start()] + str(value + 1) + expr[match.end():]
    return None


def op_swap_ternary(expr, ctx):
    pieces, seps = split_top(expr, ["?"])
    if len(pieces) != 2:
        return None
    arms, arm_seps = split_top(pieces[1], [":"])
    if len(arms) != 2:
        return None
    first, second = arms[0].strip(), arms[1].strip()
    if first == second:
        return None
    return pieces[0].rstrip() + " ? " + second + " : " + first


def op_swap_state(expr, ctx):
    text = expr.strip()
    if not re.fullmatch(r"[A-Z][A-Z0-9_]*", text):
        return None
    others = [name for name in ctx["targets"] if name != text]
    if not others:
        return None
    return others[0]


OPERATORS = [
    ("swap_state", op_swap_state),
    ("eq_ne", op_eq_ne),
    ("lt_le", op_lt_le),
    ("gt_ge", op_gt_ge),
    ("and_or", op_and_or),
    ("add_sub", op_add_sub),
    ("invert", op_invert),
    ("const_01", op_const),
    ("drop_term", op_drop_term),
    ("off_by_one", op_off_by_one),
    ("swap_ternary", op_swap_ternary),
]


def state_targets(lines):
    # Constants assigned to each state register within one file
    targets = {}
    for text in lines:
        parsed = parse(text)
        if parsed and parsed[0] == "assign":
            name = base_name(parsed[4])
            value = parsed[2].strip()
            if "state" in name and re.fullmatch(r"[A-Z][A-Z0-9_]*", value):
                targets.setdefault(name, [])
                if value not in targets[name]:
                    targets[name].append(value)
    return targets


def candidates():
    found = []
    for path in rtl_files():
        with open(os.path.join(ROOT, path)) as handle:
            lines = handle.read().split("\n")
        targets = state_targets(lines)
        skip_depth = 0
        depth = 0
        in_block_comment = False
        in_header = False
        blocks = 0
        reset_depth = None
        for number, text in enumerate(lines, 1):
            stripped = text.strip()
            if in_block_comment:
                if "*/" in stripped:
                    in_block_comment = False
                continue
            if stripped.startswith("/*"):
                in_block_comment = "*/" not in stripped
                continue

            # Conditional compilation, with everything under ifndef SYNTHESIS left out
            if stripped.startswith("`ifdef") or stripped.startswith("`ifndef"):
                depth += 1
                if skip_depth == 0 and re.match(r"`ifndef\s+SYNTHESIS\b", stripped):
                    skip_depth = depth
                continue
            if stripped.startswith("`endif"):
                if skip_depth == depth:
                    skip_depth = 0
                depth -= 1
                continue
            if skip_depth or stripped.startswith("`"):
                continue

            # Module header and port list
            if re.match(r"module\b", stripped):
                in_header = True
            if in_header:
                if re.match(r"\)\s*;", stripped):
                    in_header = False
                continue
            if re.search(r"\b(assert|assume|cover)\b|\$(error|fatal|display|info|warning)", stripped):
                continue

            # Reset branches hold no logic worth a fault
            code = stripped.split("//", 1)[0]
            opened = len(re.findall(r"\bbegin\b", code))
            closed = len(re.findall(r"\bend\b", code))
            if reset_depth is not None:
                blocks -= closed
                if blocks > reset_depth:
                    blocks += opened
                    continue
                reset_depth = None
                blocks += opened
            else:
                blocks += opened - closed
            if re.match(r"if\s*\(\s*!\s*i_rst_n\s*\)", code):
                reset_depth = blocks - opened + closed
                if not opened:
                    reset_depth = None
                continue

            parsed = parse(text)
            if not parsed:
                continue
            kind, prefix, expr, suffix, lhs = parsed
            cls = classify(kind, lhs, expr)
            ctx = {
                "kind": kind,
                "class": cls,
                "targets": targets.get(base_name(lhs), []) if kind == "assign" else [],
            }
            ops = []
            for name, func in OPERATORS:
                new_expr = func(expr, ctx)
                if new_expr is None:
                    continue
                new_text = text.replace(prefix + expr + suffix, prefix + new_expr + suffix, 1)
                if new_text != text and "\n" not in new_text:
                    ops.append((name, new_text))
            if ops:
                found.append({
                    "unit": unit_of(path),
                    "class": cls,
                    "file": path,
                    "line": number,
                    "old": text,
                    "ops": ops,
                })
    return found


def shuffled(keys, seed):
    # One draw by shuf from a fixed random source, so it repeats exactly
    result = subprocess.run(
        ["bash", "-c", 'shuf --random-source=<(yes "$0")', seed],
        input="\n".join(keys) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.split("\n")[:-1]


def quotas(pool, total, minimum):
    sizes = {unit: sum(1 for c in pool if c["unit"] == unit) for unit, _ in UNITS}
    units = [unit for unit, _ in UNITS if sizes[unit]]
    share = {unit: min(minimum, sizes[unit]) for unit in units}
    left = total - sum(share.values())
    weight = sum(sizes[unit] for unit in units)
    exact = {unit: left * sizes[unit] / weight for unit in units}
    for unit in units:
        share[unit] += int(exact[unit])
    order = sorted(units, key=lambda unit: (-(exact[unit] - int(exact[unit])), unit))
    for unit in order[: total - sum(share.values())]:
        share[unit] += 1

    # Halve each unit's share, odd shares alternating which class gets the extra row
    split = {}
    extra_control = True
    for unit in units:
        control = share[unit] // 2
        if share[unit] % 2:
            control += 1 if extra_control else 0
            extra_control = not extra_control
        split[(unit, "control")] = control
        split[(unit, "data")] = share[unit] - control
    return split


def pick_test(cand):
    subject = cand["file"] + ":" + cand["old"]
    for pattern, test in TEST_RULES[cand["unit"]]:
        if re.search(pattern, subject):
            break
    else:
        test = TEST_RULES[cand["unit"]][-1][1]
    # A unit testbench with one general test names it first in its list
    if test == "@first":
        with open(tests_file(cand["unit"])) as handle:
            test = [line.split()[0] for line in handle if line.strip() and not line.startswith("#")][0]
    return test


def tests_file(unit):
    directory = BENCH[unit][0]
    if directory in ("frer", "ptp"):
        return os.path.join(ROOT, "dv", directory, "tests.txt")
    return os.path.join(ROOT, "dv", "unit", directory, "tests.txt")


def known_tests(unit):
    if not os.path.exists(tests_file(unit)) and BENCH[unit][0] in BENCH_TESTS:
        log("no test list for %s yet, checked against its named tests" % BENCH[unit][1])
        return set(BENCH_TESTS[BENCH[unit][0]])
    with open(tests_file(unit)) as handle:
        return {line.split()[0] for line in handle if line.strip() and not line.startswith("#")}


def draw(count, seed, taken, first_id, unit=None):
    pool = [c for c in candidates() if (c["file"], c["old"].strip()) not in taken]
    if unit:
        pool = [c for c in pool if c["unit"] == unit]
    log("%d candidate lines in %d files" % (len(pool), len({c["file"] for c in pool})))
    by_key = {"%s:%d" % (c["file"], c["line"]): c for c in pool}
    split = quotas(pool, count, 2 if count >= 2 * len(UNITS) else 0)
    rows = []
    for key in shuffled(sorted(by_key), seed):
        cand = by_key[key]
        slot = (cand["unit"], cand["class"])
        if split.get(slot, 0) == 0:
            continue
        split[slot] -= 1
        rows.append(cand)

    # A unit short of one class takes the other
    if len(rows) < count:
        for key in shuffled(sorted(by_key), seed + "-fill"):
            cand = by_key[key]
            if len(rows) == count:
                break
            if cand not in rows and split.get((cand["unit"], "control"), 0) + split.get((cand["unit"], "data"), 0):
                rows.append(cand)
    if len(rows) < count:
        sys.exit("draw: only %d lines could be drawn" % len(rows))

    # Table order and one operator per row, rotating through those that apply
    order = {unit: index for index, (unit, _) in enumerate(UNITS)}
    rows.sort(key=lambda c: (order[c["unit"]], c["class"], c["file"], c["line"]))
    table = []
    for offset, cand in enumerate(rows):
        ident = first_id + offset
        name, new = cand["ops"][ident % len(cand["ops"])]
        test = pick_test(cand)
        if test not in known_tests(cand["unit"]):
            sys.exit("draw: test %s is not listed for %s" % (test, cand["unit"]))
        table.append([
            "M%02d" % ident, cand["unit"], cand["class"], cand["file"], str(cand["line"]), name,
            cand["old"].strip(), new.strip(), "%s.%s" % (BENCH[cand["unit"]][1], test), "",
        ])
    return table


def read_table():
    with open(TABLE) as handle:
        lines = handle.read().split("\n")
    return [line.split("\t") for line in lines[1:] if line]


def main():
    parser = argparse.ArgumentParser(description="Draw the one-line RTL faults of the mutant table")
    parser.add_argument("--add", type=int, metavar="N", help="append N new rows to the table")
    parser.add_argument("--print", action="store_true", help="print the draw, write nothing")
    parser.add_argument("--unit", help="with --add, draw only from this unit's lines, to refill its share")
    parser.add_argument("--block", choices=["tas", "frer", "ptp"], default="tas",
                        help="draw from the lines of sag_top (tas), sag_frer_top (frer) or sag_ptp_top (ptp)")
    args = parser.parse_args()

    # Point the draw at the FRER unit's files, units and testbenches
    global FILE_LIST, UNITS, BENCH, TEST_RULES
    if args.block == "frer":
        FILE_LIST = FRER_FILE_LIST
        UNITS = FRER_UNITS
        BENCH = FRER_BENCH
        TEST_RULES = FRER_TEST_RULES

    # Point the draw at the gPTP core's files, units and testbenches
    if args.block == "ptp":
        FILE_LIST = PTP_FILE_LIST
        UNITS = PTP_UNITS
        BENCH = PTP_BENCH
        TEST_RULES = PTP_TEST_RULES

    # Later draws append, with a seed of their own and no line drawn twice
    if args.add:
        rows = read_table()
        taken = {(row[3], row[6]) for row in rows}
        first_id = max(int(row[0][1:]) for row in rows) + 1
        seed = "%s-add-%d" % (SEED, first_id) if args.block == "tas" else "%s-%s-%d" % (SEED, args.block, first_id)
        log("seed %s" % seed)
        new_rows = draw(args.add, seed, taken, first_id, args.unit)
        if args.print:
            for row in new_rows:
                print("\t".join(row))
            return 0
        with open(TABLE, "a") as handle:
            for row in new_rows:
                handle.write("\t".join(row) + "\n")
        log("appended %d rows from M%02d" % (len(new_rows), first_id))
        return 0

    table = draw(FIRST_DRAW, SEED, set(), 1)
    if args.print:
        for row in table:
            print("\t".join(row))
        return 0

    # The committed table is never rewritten, only compared with a fresh draw
    if os.path.exists(TABLE):
        # Compare up to the new text, since a row's test can be changed to one that catches it
        old = [row[:8] for row in read_table()[:FIRST_DRAW]]
        new = [row[:8] for row in table]
        if old == new:
            log("table matches a fresh draw")
            return 0
        log("table differs from a fresh draw (the RTL changed since); left as it is")
        return 1
    with open(TABLE, "w") as handle:
        handle.write("\t".join(COLUMNS) + "\n")
        for row in table:
            handle.write("\t".join(row) + "\n")
    log("wrote %d rows to %s" % (len(table), os.path.relpath(TABLE, ROOT)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
