#!/usr/bin/env python3

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
BUILD = ROOT / "build" / "mutants"
PROOFS = ROOT / "formal" / "mutants"

SEED = "20261220"
PROOF_TIMEOUT = 1800
COPIED = ["rtl", "dv", "formal", "sw", "tools"]
EXCLUDED = ["rtl/pkg/", "rtl/common/", "rtl/top/", "rtl/policy/alb_policy_rom.sv"]
COLUMNS = ["id", "file", "line", "kind", "old", "new", "test", "waiver"]
BANNER = ("# Every row is a deliberate test bug. scripts/mutants.py applies it to a copy of the "
          "RTL under build/mutants/, never to rtl/.")

# Default test per unit, to be narrowed before the first run
UNIT_TESTS = {
    "droop": "droop_rand_s1",
    "dvfs": "dvfs_random_1",
    "est": "est_seed1",
}
TOP_TEST = "e2e"

# OPERATORS
# Fixed order. A line's fault is the applicable operator of its kind at position
# (row number modulo the count of applicable operators).
IDENT = r"[A-Za-z_][\w$]*"
SIZED = r"\d+'[sS]?[dDhHbB][0-9a-fA-F_]+"


def _sub_first(pattern, replace):
    def apply(text):
        match = re.search(pattern, text)
        if not match:
            return None
        return text[:match.start()] + replace(match) + text[match.end():]
    return apply


def _negate_condition(text):
    match = re.match(r"(\s*(?:end\s+)?(?:else\s+)?if\s*)\(", text)
    if not match:
        return None
    start = match.end() - 1
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                inner = text[start + 1:index]
                return f"{text[:start]}(!({inner})){text[index + 1:]}"
    return None


def _swap_ternary(text):
    match = re.search(r"\?\s*([^?:()]+?)\s*:\s*([^?:();]+?)\s*(;|\)|$)", text)
    if not match or text.count("?") != 1:
        return None
    first, second = match.group(1), match.group(2)
    if first == second:
        return None
    return (text[:match.start()] + f"? {second} : {first}" + match.group(3)
            + text[match.end():])


def _constant_step(step):
    def apply(text):
        for match in re.finditer(rf"\b(\d+)'([sS]?[dD])(\d+)\b|(?<![\w'.$])(\d+)(?![\w'.])", text):
            if match.group(1):
                width, base, value = int(match.group(1)), match.group(2), int(match.group(3))
                changed = value + step
                if changed < 0 or changed >= (1 << width):
                    continue
                literal = f"{width}'{base}{changed}"
            else:
                changed = int(match.group(4)) + step
                if changed < 0:
                    continue
                literal = str(changed)
            return text[:match.start()] + literal + text[match.end():]
        return None
    return apply


OPERATORS = [
    ("control", "eq_to_ne", _sub_first(r"==", lambda m: "!=")),
    ("control", "ne_to_eq", _sub_first(r"!=", lambda m: "==")),
    ("control", "lt_to_le", _sub_first(r"(?<![<])<(?![<=])", lambda m: "<=")),
    ("control", "le_to_lt", _sub_first(r"(?<![<])<=", lambda m: "<")),
    ("control", "gt_to_ge", _sub_first(r"(?<![>\-])>(?![>=])", lambda m: ">=")),
    ("control", "ge_to_gt", _sub_first(r"(?<![>])>=", lambda m: ">")),
    ("control", "and_to_or", _sub_first(r"&&", lambda m: "||")),
    ("control", "or_to_and", _sub_first(r"\|\|", lambda m: "&&")),
    ("control", "negate_if", _negate_condition),
    ("control", "one_to_zero", _sub_first(r"1'b1", lambda m: "1'b0")),
    ("control", "zero_to_one", _sub_first(r"1'b0", lambda m: "1'b1")),
    ("control", "swap_ternary", _swap_ternary),
    ("data", "add_to_sub", _sub_first(r"(?<![+])\+(?![+:])", lambda m: "-")),
    ("data", "sub_to_add", _sub_first(r"(?<![-])-(?![-:>])", lambda m: "+")),
    ("data", "const_inc", _constant_step(1)),
    ("data", "const_dec", _constant_step(-1)),
    ("data", "shl_to_shr", _sub_first(r"(?<![<])<<(?![<=])", lambda m: ">>")),
    ("data", "shr_to_shl", _sub_first(r"(?<![>])>>(?![>=])", lambda m: "<<")),
]

# LINE SCAN
SKIP_START = re.compile(
    r"^(module|endmodule|import|input|output|inout|localparam|parameter|typedef|function|"
    r"endfunction|task|endtask|always_ff|always_comb|always_latch|always|begin|end|endcase|"
    r"else$|else begin|end else$|end else begin|for\s*\(|generate|endgenerate|genvar|initial|"
    r"`|\)|\(|\.)")
CONTROL_NAME = re.compile(
    r"(state|phase|valid|_en\b|_en_|enable|req|ack|busy|pend|hit|start|done|_ok\b|flag|sel|"
    r"hold|wait|arm|lock|err|fault|fall|trip|stale|sts|irq|ready|run|gate|retain|kind|"
    r"restart|sync|aligned|step|load|clear|clr|freeze|full|empty|drop|push|pop|wr|rd|_we)")


def statement_start(text):
    """Returns the offset after any if condition, else or case label in a line."""
    position = len(text) - len(text.lstrip())
    while True:
        rest = text[position:]
        match = re.match(r"(end\s+|else\s+|assign\s+|return\s+)", rest)
        if match:
            position += match.end()
            continue
        match = re.match(rf"({SIZED}|\d+|{IDENT})(\s*,\s*({SIZED}|\d+|{IDENT}))*\s*:(?!:)\s*", rest)
        if match and not rest.startswith("default"):
            position += match.end()
            continue
        match = re.match(r"if\s*\(", rest)
        if not match:
            return position
        depth = 0
        for index in range(position + match.end() - 1, len(text)):
            depth += {"(": 1, ")": -1}.get(text[index], 0)
            if depth == 0:
                position = index + 1
                break
        else:
            return len(text)
        position += len(text[position:]) - len(text[position:].lstrip())


def assignment_split(text):
    """Returns (target, operator end offset) of the statement in a line, or None."""
    position = statement_start(text)
    match = re.match(rf"({IDENT}(\s*\[[^\]]*\]|\.{IDENT})*)\s*(<=|=)(?!=)", text[position:])
    if not match:
        return None
    return match.group(1), position + match.end()


def classify(code):
    """Returns control or data for a logic line, or None."""
    stripped = code.strip()
    if not stripped or SKIP_START.match(stripped):
        return None
    if re.match(r"^(end\s+)?(else\s+)?if\s*\(", stripped):
        return "control"
    if re.match(r"^(unique\s+|priority\s+)?case[zx]?\s*\(", stripped):
        return None
    split = assignment_split(stripped)
    if split is None:
        return None
    target, expression = split[0], stripped[split[1]:]
    if re.search(r"(==|!=|&&|\|\||[^<]<[^<=]|[^>-]>[^>=]|<=|>=|\?|^\s*!)", expression):
        return "control"
    if re.search(r"(\+|-|\*|<<|>>)", expression):
        return "data"
    if CONTROL_NAME.search(target.split("[")[0]) or re.fullmatch(r"\s*1'b[01]\s*;?\s*",
                                                                expression):
        return "control"
    if re.search(r"\d", expression):
        return "data"
    return None


def logic_lines(path):
    """Yields (line number, kind) for the mutable lines of one RTL file."""
    in_check = 0
    in_comment = False
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw
        if in_comment:
            if "*/" not in line:
                continue
            line = line.split("*/", 1)[1]
            in_comment = False
        line = re.sub(r"/\*.*?\*/", "", line)
        if "/*" in line:
            line, in_comment = line.split("/*", 1)[0], True
        code = line.split("//", 1)[0]
        directive = code.strip()
        if directive.startswith("`ifndef SYNTHESIS") or (in_check and directive.startswith("`if")):
            in_check += 1
            continue
        if in_check:
            if directive.startswith("`endif"):
                in_check -= 1
            continue
        # System calls are mostly checks and messages, so their lines are left out.
        if re.search(r"\b(assert|assume|cover|property)\b|\$", code):
            continue
        # Reset branches are left out because every test kills them in the first cycles.
        if re.match(r"^\s*(end\s+)?(else\s+)?if\s*\(\s*!\s*i_rst_n\s*\)", code):
            continue
        kind = classify(code)
        if kind is None:
            continue
        if mutations(code, kind):
            yield number, kind


def mutations(code, kind):
    text = code.rstrip()
    split = assignment_split(text)
    # The target and the assignment operator are masked, so every fault lands in the
    # condition or the expression.
    mask = ""
    masked = text
    if split:
        begin = text.index(split[0], statement_start(text))
        mask = "\x00" * (split[1] - begin)
        masked = text[:begin] + mask + text[split[1]:]
    found = []
    for op_kind, name, apply in OPERATORS:
        if op_kind != kind:
            continue
        result = apply(masked)
        if result is None or result == masked:
            continue
        if mask:
            result = result.replace(mask, text[begin:split[1]], 1)
        found.append((name, result))
    return found


def unit_files(unit=None, only_file=None):
    files = []
    for path in sorted((ROOT / "rtl").glob(f"{unit or '*'}/*.sv")):
        if only_file and path.relative_to(ROOT).as_posix() != only_file:
            continue
        relative = path.relative_to(ROOT).as_posix()
        if any(relative.startswith(prefix) for prefix in EXCLUDED):
            continue
        files.append(relative)
    return files


def default_test(relative):
    unit = relative.split("/")[1]
    return UNIT_TESTS.get(unit, TOP_TEST)


# TABLE
def read_table():
    rows = []
    if not TABLE.exists():
        return rows
    for line in TABLE.read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            continue
        fields += [""] * (len(COLUMNS) - len(fields))
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def append_rows(new_rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    if not TABLE.exists():
        TABLE.write_text(BANNER + "\n" + "\t".join(COLUMNS) + "\n")
    with TABLE.open("a") as handle:
        for row in new_rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")


# DRAW
def shuffled(items):
    text = "".join(f"{item}\n" for item in items)
    result = subprocess.run(
        ["bash", "-c", f"shuf --random-source=<(yes {SEED})"], input=text, text=True,
        capture_output=True, check=True)
    return result.stdout.splitlines()


def interleave_units(candidates):
    """Keeps the shuffled order inside each unit and takes one unit at a time."""
    queues = {}
    for candidate in candidates:
        queues.setdefault(candidate.split("/")[1], []).append(candidate)
    order = []
    while any(queues.values()):
        for unit in list(queues):
            if queues[unit]:
                order.append(queues[unit].pop(0))
    return order


def draw(count, only_kind, unit=None, only_file=None):
    if TABLE.exists():
        lines = TABLE.read_text().splitlines()
        if len(lines) < 2 or lines[0] != BANNER or lines[1] != "\t".join(COLUMNS):
            print(f"{TABLE.relative_to(ROOT)} does not start with the expected comment and header")
            return 1
    rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])

    pools = {"control": [], "data": []}
    files = unit_files(unit, only_file)
    if only_file and not files:
        print(f"{only_file} is not a unit file of rtl/")
        return 1
    for relative in files:
        for number, kind in logic_lines(ROOT / relative):
            pools[kind].append(f"{relative}:{number}")

    picked = []
    share = {"control": (count + 1) // 2, "data": count // 2}
    if only_kind:
        share = {kind: count if kind == only_kind else 0 for kind in share}
    for kind in ("control", "data"):
        wanted = share[kind]
        for candidate in interleave_units(shuffled(pools[kind])):
            if wanted == 0:
                break
            relative, number = candidate.rsplit(":", 1)
            text = (ROOT / relative).read_text().splitlines()[int(number) - 1]
            old = text.strip()
            if (relative, old) in taken:
                continue
            code = text.split("//", 1)[0].rstrip()
            options = mutations(code, kind)
            name, result = options[(next_id + len(picked)) % len(options)]
            new = result.strip()
            picked.append({"file": relative, "line": number, "kind": kind, "old": old,
                           "new": new + text.rstrip()[len(code):], "test": default_test(relative),
                           "waiver": "", "operator": name})
            taken.add((relative, old))
            wanted -= 1

    for offset, row in enumerate(picked):
        row["id"] = f"M{next_id + offset:02d}"
        print(f"{row['id']} {row['kind']:7} {row['operator']:12} {row['file']}:{row['line']}")
    append_rows(picked)
    print(f"{len(picked)} rows added to {TABLE.relative_to(ROOT)}")
    return 0


# RUN
def locate(lines, row):
    """Returns the 0-based index of the row's line, following it if it moved."""
    number = int(row["line"]) - 1
    if 0 <= number < len(lines) and lines[number].strip() == row["old"]:
        return number, False
    matches = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
    if len(matches) == 1:
        return matches[0], True
    return None, False


def fresh_copy(folder, source):
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    for name in COPIED:
        shutil.copytree(source / name, folder / name,
                        ignore=shutil.ignore_patterns("build", "obj_dir", "__pycache__"))


# The proof tool runs make of its own, which must not join the make that started this script
# (its job server and command-line variables)
MAKE_VARIABLES = ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES", "MAKE_TERMOUT",
                  "MAKE_TERMERR")


def command(args, folder, log, timeout):
    environment = {key: value for key, value in os.environ.items() if key not in MAKE_VARIABLES}
    environment["PWD"] = str(folder)
    with open(log, "w") as handle:
        handle.write(" ".join(args) + "\n")
        handle.flush()
        process = subprocess.Popen(args, cwd=folder, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True, env=environment)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            handle.write(f"\nwall-clock limit of {timeout} s reached\n")
            return None


def test_command(test, sims):
    args = [sys.executable, "tools/run_tests.py", "--jobs", "1", "--filter", f"^{test}$"]
    if sims:
        args += ["--sims", sims]
    return args


def build_check(folder, log):
    # The whole RTL list is elaborated so that a fault which breaks compilation is told
    # apart from one that the test catches.
    args = ["slang", "--top", "alb_pcu", "-f", "rtl/alb_pcu_sim.f", "-q", "--error-limit=5"]
    return command(args, folder, log, 120) == 0


def baseline(tests, sims, timeout, jobs):
    # Every mutant is copied from this snapshot, never from the work tree, so that
    # edits landing during the run cannot pass for kills.
    folder = BUILD / "base"
    fresh_copy(folder, ROOT)
    built = build_check(folder, folder / "build.log")

    def timed(test):
        start = time.time()
        code = command(test_command(test, sims), folder, folder / f"{test}.log", timeout)
        return test, code == 0, time.time() - start

    times = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for test, passed, seconds in pool.map(timed, sorted(tests)):
            times[test] = (passed, seconds)
            print(f"base     {test:24} {'pass' if passed else 'FAIL'} ({seconds:.0f} s)",
                  flush=True)
    return built, times


def apply_row(row):
    """Makes the row's copy and applies its fault. Returns (folder, problem, note)."""
    folder = BUILD / row["id"]
    fresh_copy(folder, BUILD / "base")
    target = folder / row["file"]
    if not target.exists():
        return folder, "file missing", ""
    lines = target.read_text().splitlines(keepends=True)
    index, moved = locate(lines, row)
    if index is None:
        return folder, f"line {row['line']} no longer holds the old text", ""
    original = lines[index]
    indent = original[:len(original) - len(original.lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return folder, None, f"moved to line {index + 1}" if moved else ""


def proof_config(row):
    return PROOFS / row["id"] / f"{row['id']}.eqy"


def prove(row, timeout):
    """Runs the row's equivalence proof in its copy, with the unchanged RTL as gold. Returns the
    exit code, None on time-out."""
    config = proof_config(row)
    folder = BUILD / row["id"]
    gold = folder / "gold"
    if gold.exists():
        shutil.rmtree(gold)
    shutil.copytree(BUILD / "base" / "rtl", gold / "rtl")
    args = ["eqy", "-f", "-j", "1", "-d", "eqy", str(config)]
    return command(args, folder, folder / "eqy.log", timeout)


def run_row(row, sims, timeout, base_built):
    folder, problem, note = apply_row(row)
    if problem:
        return "line gone", problem

    if base_built and not build_check(folder, folder / "build.log"):
        return "not built", note

    # A row with a proof is expected to survive its test, so the proof runs beside the test
    # instead of after it. Its result counts only if the test passes.
    proof = None
    if proof_config(row).exists() and not row["waiver"].strip():
        proof = concurrent.futures.ThreadPoolExecutor(max_workers=1).submit(
            prove, row, PROOF_TIMEOUT)
    start = time.time()
    code = command(test_command(row["test"], sims), folder, folder / "test.log", timeout)
    seconds = time.time() - start
    proof_code = proof.result() if proof else None
    if code is None:
        return "timeout", note
    log = folder / "test.log"
    if code == 0:
        if row["waiver"].strip() or not proof:
            return "survived", note
        if proof_code == 0:
            return "equivalent", note
        how = "timed out" if proof_code is None else f"exit {proof_code}"
        return "survived", (f"{note} equivalence proof failed ({how}, "
                            f"{(folder / 'eqy.log').relative_to(ROOT)})").strip()
    if "no tests matched" in log.read_text(errors="replace"):
        return "no test", note
    return "killed", f"{note} ({seconds:.0f} s)".strip()


def run(ids, sims, jobs, timeout, keep, proof_rows):
    rows = read_table()
    if ids:
        rows = [row for row in rows if re.fullmatch(ids, row["id"])]
    proved = [row for row in rows if proof_config(row).exists() and not row["waiver"].strip()]
    if proof_rows == "skip":
        rows = [row for row in rows if row not in proved]
        print(f"{len(proved)} rows with an equivalence proof are left to the release run: "
              + " ".join(row["id"] for row in proved))
    elif proof_rows == "only":
        rows = proved
    if not rows:
        print("no rows selected")
        return 1
    BUILD.mkdir(parents=True, exist_ok=True)
    started = time.time()

    base_built, times = baseline({row["test"] for row in rows}, sims, timeout, jobs)
    results = {}
    pending = []
    for row in rows:
        passed, _ = times[row["test"]]
        if not passed:
            results[row["id"]] = ("not run", "test fails without the fault")
        else:
            pending.append(row)

    # Rows with a proof take longest, so they start first
    pending.sort(key=lambda row: not proof_config(row).exists())
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(run_row, row, sims, timeout, base_built): row for row in pending}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            results[row["id"]] = future.result()
            if not keep and results[row["id"]][0] == "killed":
                shutil.rmtree(BUILD / row["id"], ignore_errors=True)

    summary = {}
    lines = []
    for row in rows:
        state, note = results[row["id"]]
        waived = bool(row["waiver"].strip())
        shown = state + (" (waived)" if state == "survived" and waived else "")
        summary[shown] = summary.get(shown, 0) + 1
        print(f"{row['id']} {shown:18} {row['kind']:7} {row['test']:20} "
              f"{row['file']}:{row['line']} {note}".rstrip())
        lines.append("\t".join([row["id"], state, row["test"], note]))
    (BUILD / "results.tsv").write_text("id\tresult\ttest\tnote\n" + "\n".join(lines) + "\n")

    waivers = sum(1 for row in read_table() if row["waiver"].strip())
    open_survivors = [row["id"] for row in rows
                      if results[row["id"]][0] == "survived" and not row["waiver"].strip()]
    not_run = [row["id"] for row in rows if results[row["id"]][0] in ("timeout", "not run",
                                                                       "no test")]
    print(", ".join(f"{count} {state}" for state, count in sorted(summary.items()))
          + f"; {waivers} waivers; {time.time() - started:.0f} s")
    failed = False
    if open_survivors:
        print("survived without a waiver: " + " ".join(open_survivors))
        failed = True
    if waivers > 2:
        print(f"{waivers} waivers, at most 2 are allowed")
        failed = True
    if not_run:
        print("not run: " + " ".join(not_run))
        failed = True
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="append newly drawn rows to the table")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--kind", choices=["control", "data"],
                             help="draw only this kind, to replace rows that left the table")
    draw_parser.add_argument("--unit", help="draw only from rtl/UNIT/, for a unit added later")
    draw_parser.add_argument("--file", help="draw only from this file of rtl/, for a file added "
                             "to a unit later")
    run_parser = commands.add_parser("run", help="apply each row to a copy and run its test")
    run_parser.add_argument("--ids", default="", help="regular expression on row ids")
    run_parser.add_argument("--sims", default=os.environ.get("MUTANT_SIMS", ""),
                            help="passed to the test runner")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    run_parser.add_argument("--timeout", type=int, default=300, help="wall-clock seconds per test")
    run_parser.add_argument("--keep", action="store_true", help="keep the copies of killed rows")
    run_parser.add_argument("--proof-rows", choices=["all", "skip", "only"], default="all",
                            help="rows with an equivalence proof: run them with the rest, leave "
                            "them out, or run only them")
    commands.add_parser("list", help="show the candidate lines without drawing")
    args = parser.parse_args()

    if args.command == "draw":
        return draw(args.count, args.kind, args.unit, args.file)
    if args.command == "list":
        for relative in unit_files():
            for number, kind in logic_lines(ROOT / relative):
                code = (ROOT / relative).read_text().splitlines()[number - 1]
                print(f"{kind:7} {relative}:{number}: {code.strip()}")
        return 0
    return run(args.ids, args.sims, args.jobs, args.timeout, args.keep, args.proof_rows)


if __name__ == "__main__":
    sys.exit(main())
