#!/usr/bin/env python3
"""Mutant draw"""

import argparse
import csv
import hashlib
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parents[2]
TABLE = REPO_ROOT / "dv" / "mutants" / "mutants.csv"
SEED = "bideford-lbist mutants"
PER_CLASS = 15
FIELDS = ["id", "file", "line", "occurrence", "unit", "class", "old", "new", "test", "status"]
TABLE_HEADER = [
    "# Deliberate test bugs. Each row is a one-line fault that dv/mutants/run.py applies to a",
    "# copy of rtl/ in the build folder. No row is ever applied to the working tree.",
    "# Rows are written by dv/mutants/draw.py. A row is removed only if it no longer builds",
    "# or its line is gone. Later draws append rows. Occurrence k/n marks the line as the",
    "# k-th of n lines with the old text in the drawn file.",
    "# Status ci is killed by its test in CI, equivalent is proved equal to the original by",
    "# dv/mutants/proofs/prove.py in CI, waived survives with its reason in waivers.csv,",
    "# survived names a row that no test kills yet, and pending waits for its first run.",
]

# Tests that catch each unit
UNIT_TESTS = [
    (r"bdf_seq.*", "dv/units/seq"),
    (r"bdf_shift_ctrl|bdf_occ", "dv/units/occ"),
    (r"bdf_mbist_collar|bdf_mbist_bira|bdf_mbist_bit_count|bdf_mbist_bit_index",
     "dv/units/mbist_collar"),
    (r"bdf_mbist_ctrl", "dv/units/mbist_ctrl"),
    (r"bdf_throttle", "dv/units/throttle/test_bdf_throttle.py"),
    (r"bdf_regfile_mem", "dv/top/test_mbist.py dv/top/test_mbist_resets.py"),
    (r".*", "dv/top"),
]

LINT_COMMAND = [
    "verilator", "--lint-only", "-Wall", "+1364-2005ext+v", "--top-module", "bdf_lbist_top",
    "rtl/lint/bdf_lint.vlt", "-f", "rtl/bdf_lbist_small.f",
]

# The collar is not part of the block, so its files get the collar lint of the Makefile
COLLAR_LIST = "rtl/bdf_mbist_collar.f"
COLLAR_LINT_COMMAND = ["make", "--no-print-directory", "-s", "lint-collar"]

KEYWORDS = {
    "always", "assign", "begin", "case", "casez", "default", "else", "end", "endcase",
    "endfunction", "endgenerate", "endmodule", "for", "function", "generate", "genvar", "if",
    "initial", "inout", "input", "integer", "localparam", "module", "output", "parameter",
    "reg", "wire",
}
DECLARATIONS = {"reg", "integer", "genvar", "input", "output", "inout", "localparam",
                "parameter", "function", "real", "time"}
CONTROL_WORDS = {"state", "step", "valid", "en", "enable", "strobe", "start", "stop", "done",
                 "busy", "req", "ack", "count", "left", "first", "last", "load", "clear", "phase",
                 "gap", "index", "sel", "abort", "error", "lock", "evt", "armed", "pending",
                 "expired", "hit", "take", "open", "on", "ready", "respond", "se", "mode", "key"}
DATA_WORDS = {"misr", "ring", "toggle", "data", "parity", "seed", "mask", "bits", "rdata", "wdata",
              "inject", "column", "masked", "so", "si", "signature", "rows", "channels", "taps",
              "golden", "entry", "placed", "record"}
LOGICAL = re.compile(r"==|!=|&&|\|\||<=|>=|(?<![<>])[<>](?![<>=])|!(?!=)")
ARITHMETIC = re.compile(r"[\w)}\]]\s*[+-]\s*[\w({]")
DECLARED = re.compile(r"\b(?:reg|wire|function)\s+(integer\s+|\[[^\]]*\]\s*)?(\w+)")


# Operators

def spans(code, pattern, skip=None):
    """Positions of pattern in code, less those that skip rejects."""
    found = []
    for match in re.finditer(pattern, code):
        if skip is None or not skip(code, match.start(), match.end()):
            found.append((match.start(), match.end(), match.group(0)))
    return found


def bracket_depth(code, position):
    return code[:position].count("[") - code[:position].count("]")


def before(code, start, chars):
    return start > 0 and code[start - 1] in chars


def after(code, end, chars):
    return end < len(code) and code[end] in chars


def bump_literal(text):
    """Raise the literal 1 that closes '+ 1' or '- 1' to 2."""
    match = re.fullmatch(r"([+-]\s*)(?:(\d+)'([bBdDhH]))?0*1", text)
    width, base = match.group(2), match.group(3)
    if width is None:
        return match.group(1) + "2"
    if int(width) == 1:
        return match.group(1) + "2'd2"
    return match.group(1) + f"{width}'{base}" + ("10" if base in "bB" else "2")


def ternary_arms(code):
    """Spans of the two arms of every one-line '? :' in code."""
    arms = []
    for question in [index for index, char in enumerate(code) if char == "?"]:
        depth = 0
        colon = None
        end = None
        for index in range(question + 1, len(code)):
            char = code[index]
            if char in "([{":
                depth += 1
            elif char in ")]}":
                if depth == 0:
                    end = index
                    break
                depth -= 1
            elif char == "?" and depth == 0:
                break
            elif char == ":" and depth == 0 and colon is None:
                colon = index
            elif char in ",;" and depth == 0:
                end = index
                break
        if colon is None or end is None:
            continue
        arms.append((question + 1, colon, colon + 1, end))
    return arms


def swap_arms(code, arms):
    true_start, true_end, false_start, false_end = arms
    true_arm = code[true_start:true_end].strip()
    false_arm = code[false_start:false_end].strip()
    return f"{code[:true_start]} {false_arm} :{' ' if false_arm else ''}{true_arm}" \
        f"{' ' if code[false_end:false_end + 1] not in ',;)]}' else ''}{code[false_end:]}"


def occurrences(code, nba):
    """Every operator of the list that applies, in list order, each with its matches."""
    def nonblocking(_code, start, _end):
        return nba is not None and start == nba

    def shift_or_nba(text, start, end):
        return before(text, start, "<>") or after(text, end, "<>=") or nonblocking(text, start, end)

    operators = [
        ("==", spans(code, r"==", lambda c, s, e: before(c, s, "=!<>")), "!="),
        ("!=", spans(code, r"!=", lambda c, s, e: after(c, e, "=")), "=="),
        ("<", spans(code, r"<", shift_or_nba), "<="),
        ("<=", spans(code, r"<=", lambda c, s, e: before(c, s, "<") or nonblocking(c, s, e)), "<"),
        (">", spans(code, r">", lambda c, s, e: before(c, s, "<>-=") or after(c, e, ">=")), ">="),
        (">=", spans(code, r">=", lambda c, s, e: before(c, s, ">")), ">"),
        ("&&", spans(code, r"&&"), "||"),
        ("||", spans(code, r"\|\|"), "&&"),
        ("&", spans(code, r"&", lambda c, s, e: before(c, s, "&~") or after(c, e, "&")), "|"),
        ("|", spans(code, r"\|", lambda c, s, e: before(c, s, "|~") or after(c, e, "|")), "&"),
        ("^", spans(code, r"\^", lambda c, s, e: before(c, s, "~") or after(c, e, "~")), "~^"),
        ("!", spans(code, r"!", lambda c, s, e: after(c, e, "=")), ""),
        ("~", spans(code, r"~", lambda c, s, e: after(c, e, "^&|") or before(c, s, "^")), ""),
        ("1'b", spans(code, r"\b1'b[01]\b"), None),
        ("+ 1", spans(code, r"\+\s*(?:\d+'[bBdDhH])?0*1\b(?!')",
                      lambda c, s, e: bracket_depth(c, s) > 0), None),
        ("- 1", spans(code, r"-\s*(?:\d+'[bBdDhH])?0*1\b(?!')",
                      lambda c, s, e: bracket_depth(c, s) > 0), None),
    ]
    found = []
    for name, matches, replacement in operators:
        if matches:
            found.append((name, matches, replacement))
    arms = ternary_arms(code)
    if arms:
        found.append(("?:", arms, None))
    return found


def apply(code, operator, match):
    """Code with one match of operator changed."""
    name, _, replacement = operator
    if name == "?:":
        return swap_arms(code, match)
    start, end, text = match
    if name == "1'b":
        new = "1'b1" if text.endswith("0") else "1'b0"
    elif name in ("+ 1", "- 1"):
        new = bump_literal(text)
    else:
        new = replacement
    return code[:start] + new + code[end:]


# Source scan

def strip_comment(line):
    return line.split("//", 1)[0].rstrip()


def depth_change(code):
    return sum(code.count(char) for char in "([{") - sum(code.count(char) for char in ")]}")


def statements(lines):
    """Group the code lines of a file into statements, each a list of line indices."""
    groups = []
    current = []
    depth = 0
    for index, line in enumerate(lines):
        code = strip_comment(line).strip()
        if not code:
            continue
        current.append(index)
        depth += depth_change(code)
        first = strip_comment(lines[current[0]]).strip()
        first_word = re.match(r"[\w`$]*", first).group(0)
        block_word = first_word in {"always", "if", "else", "end", "for", "case", "casez",
                                    "begin", "generate", "endgenerate", "endmodule", "endcase",
                                    "endfunction", "initial"}
        ends = code.endswith(";") or re.search(r"\b(begin|end|endcase)$", code) or \
            re.fullmatch(r"`\w+.*", first)
        if depth <= 0 and (block_word or ends):
            groups.append(current)
            current = []
            depth = 0
    if current:
        groups.append(current)
    return groups


def statement_kind(first):
    """Kind of a statement from its first line, with its target and the NBA position."""
    label = re.match(r"default\s*:\s*", first)
    offset = label.end() if label and not first.endswith("begin") else 0
    kind, target, nba = plain_kind(first[offset:])
    return kind, target, (nba + offset if nba is not None else None)


def plain_kind(first):
    word = re.match(r"[\w`$]*", first).group(0)
    if word == "module" or word.startswith("`"):
        return "skip", "", None
    if word in DECLARATIONS:
        return "skip", "", None
    if word == "wire":
        match = re.match(r"wire\s*(?:\[[^\]]*\]\s*)?(\w+)\s*=", first)
        return ("logic", match.group(1), None) if match else ("skip", "", None)
    if word == "assign":
        # A concatenated target may go on over the next line
        match = re.match(r"assign\s+(\{[^}]*\}?|[\w.]+)", first)
        return "logic", match.group(1), None
    if word in ("if", "else"):
        if re.search(r"if\s*\(\s*!\s*rst_n\s*\)", first) or re.search(r"begin\s*:", first):
            return "skip", "", None
        return "condition", "", None
    if word in ("case", "casez"):
        return "condition", "", None
    if word in KEYWORDS or first.startswith(("(", ")", ".")):
        return "skip", "", None

    # Instances start with a module name and an instance name or parameters
    if re.match(r"\w+\s*(#|\w+\s*\()", first):
        return "skip", "", None

    # Procedural assignments, possibly behind a case label
    match = re.match(r"(?:[\w, ]+:\s*)?(\{[^}]*\}|[\w.]+(?:\[[^\]]*\])*)\s*(<=|=)", first)
    if match:
        nba = match.start(2) if match.group(2) == "<=" else None
        return "logic", match.group(1), nba
    if re.match(r"[\w, ]+:", first):
        return "condition", "", None
    return "skip", "", None


def one_bit_names(lines):
    """Names declared one bit wide in a file."""
    names = set()
    for line in lines:
        for match in DECLARED.finditer(strip_comment(line)):
            if match.group(1) is None or re.fullmatch(r"\[\s*0\s*:\s*0\s*\]\s*", match.group(1)):
                names.add(match.group(2))
    return names


def classify(kind, target, code, operator, one_bit):
    """Control or data, by the rule in doc/mutants.rst."""
    if kind == "condition" or LOGICAL.search(code):
        return "control"
    if ARITHMETIC.search(re.sub(r"\[[^\]]*\]", "", code)):
        return "control"
    name = re.match(r"\{?\s*(\w*)", target).group(1)
    if name in one_bit:
        return "control"
    words = set(name.lower().split("_"))
    if words & DATA_WORDS:
        return "data"
    if words & CONTROL_WORDS:
        return "control"
    return "data" if operator in ("&", "|", "^", "~") else "control"


def candidates(path):
    """Mutable logic lines of one unit, each with its class and operators."""
    lines = path.read_text().splitlines()
    one_bit = one_bit_names(lines)
    found = []
    for group in statements(lines):
        first = strip_comment(lines[group[0]]).strip()
        kind, target, nba = statement_kind(first)
        if kind == "skip" or target.startswith("unused"):
            continue
        for index in group:
            raw = lines[index]
            code = strip_comment(raw)
            indent = len(code) - len(code.lstrip())
            line_nba = nba + indent if (index == group[0] and nba is not None) else None
            operators = occurrences(code, line_nba)
            if not operators:
                continue
            masked = code if line_nba is None else code[:line_nba] + "  " + code[line_nba + 2:]
            found.append({
                "index": index,
                "code": code,
                "comment": raw[len(code):],
                "class": classify(kind, target, masked, operators[0][0], one_bit),
                "operator": operators[0],
            })
    return found


def unit_files(names=None):
    """Every unit but the top, or only the files named."""
    files = sorted(path for path in (REPO_ROOT / "rtl").glob("bdf_*.v")
                   if path.name != "bdf_lbist_top.v")
    if not names:
        return files
    wanted = {Path(name).stem for name in names}
    unknown = wanted - {path.stem for path in files}
    if unknown:
        sys.exit(f"draw: no unit file for {', '.join(sorted(unknown))}")
    return [path for path in files if path.stem in wanted]


def collar_files():
    path = REPO_ROOT / COLLAR_LIST
    lines = path.read_text().splitlines() if path.exists() else []
    return {line.strip() for line in lines if line.strip().startswith("rtl/")}


def test_of(unit):
    for pattern, test in UNIT_TESTS:
        if re.fullmatch(pattern, unit):
            return test
    raise ValueError(unit)


# Seeded draw

def random_source(folder):
    """A fixed byte stream for shuf, made from the seed string."""
    path = folder / "random_source.bin"
    path.write_bytes(hashlib.shake_256(SEED.encode()).digest(1 << 20))
    return path


def shuffle(items, source):
    if not items:
        return []
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def builds(copy_root, relative, lines, index, new_line):
    """Lint the small build, or the collar for its files, with one line of one file replaced."""
    target = copy_root / relative
    original = target.read_text()
    changed = list(lines)
    changed[index] = new_line
    target.write_text("\n".join(changed) + "\n")
    command = COLLAR_LINT_COMMAND if relative in collar_files() else LINT_COMMAND
    try:
        result = subprocess.run(command, cwd=copy_root, capture_output=True, text=True)
    finally:
        target.write_text(original)
    return result.returncode == 0, result.stderr.strip().splitlines()[:1]


# Table

def read_table(path):
    if not path.exists():
        return []
    rows = [line for line in path.read_text().splitlines() if line and not line.startswith("#")]
    return list(csv.DictReader(rows))


def write_table(path, rows):
    with path.open("w", newline="") as handle:
        handle.write("\n".join(TABLE_HEADER) + "\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--add", type=int, default=0, help="append this many rows")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--files", nargs="+", metavar="FILE",
                        help="draw only from these unit files, every unit by default")
    parser.add_argument("--lines", metavar="REGEX",
                        help="draw only lines whose code matches this expression, for the part "
                             "of a unit that a feature added")
    args = parser.parse_args()

    rows = read_table(args.table)
    if rows and not args.add:
        sys.exit(f"{args.table} already holds {len(rows)} rows, use --add to append")
    if not rows and args.add:
        sys.exit(f"{args.table} holds no rows yet, draw it first")

    # Copy the RTL for the build checks
    build = Path(os.environ.get("BDF_BUILD_DIR", REPO_ROOT / "build")) / "mutants" / "draw"
    shutil.rmtree(build, ignore_errors=True)
    build.mkdir(parents=True)
    shutil.copytree(REPO_ROOT / "rtl", build / "rtl")
    shutil.copy2(REPO_ROOT / "Makefile", build / "Makefile")
    source = random_source(build)

    # Collect the candidate lines of every unit
    pool = {}
    texts = {}
    for path in unit_files(args.files):
        relative = str(path.relative_to(REPO_ROOT))
        texts[relative] = path.read_text().splitlines()
        for item in candidates(path):
            if args.lines and not re.search(args.lines, item["code"]):
                continue
            pool[f"{relative}:{item['index'] + 1}"] = item
    print(f"draw: {len(pool)} candidate lines in {len(texts)} units")

    # Draw the lines of each class and the match used on each line
    order = {name: shuffle(sorted(key for key, item in pool.items() if item["class"] == name),
                           source) for name in ("control", "data")}
    match_items = [f"{key}:{number}" for key, item in sorted(pool.items())
                   for number in range(len(item["operator"][1]))]
    match_order = shuffle(match_items, source)
    for name in order:
        print(f"draw: {len(order[name])} {name} lines")

    def first_match(key):
        for item in match_order:
            line_key, number = item.rsplit(":", 1)
            if line_key == key:
                return int(number)
        raise KeyError(key)

    # Work out how many rows of each class to add
    used = {(row["file"], int(row["line"])) for row in rows}
    used_text = {(row["file"], row["old"]) for row in rows}
    counts = {name: sum(row["class"] == name for row in rows) for name in order}
    if args.add:
        wanted = []
        for _ in range(args.add):
            name = min(counts, key=lambda key: (counts[key], key))
            counts[name] += 1
            wanted.append(name)
        wanted = {name: wanted.count(name) for name in order}

        # Give the rows of a class that has too few candidate lines to the other class
        for name, other in (("control", "data"), ("data", "control")):
            short = wanted[name] - len(order[name])
            if short > 0:
                print(f"draw: {len(order[name])} {name} lines for {wanted[name]} rows, "
                      f"{short} rows go to {other}")
                wanted[name] -= short
                wanted[other] += short
    else:
        wanted = {name: PER_CLASS for name in order}

    next_id = 1 + max([int(row["id"].lstrip("M")) for row in rows] or [0])
    added = []
    for name in order:
        taken = 0
        for key in order[name]:
            if taken == wanted[name]:
                break
            relative, number = key.rsplit(":", 1)
            number = int(number)
            item = pool[key]
            old = item["code"].strip()
            if (relative, number) in used or (relative, old) in used_text:
                continue

            # Apply the first operator at the drawn match
            operator = item["operator"]
            changed = apply(item["code"], operator, operator[1][first_match(key)])
            new = changed.strip()
            ok, message = builds(build, relative, texts[relative], item["index"],
                                 changed + item["comment"])
            if not ok:
                print(f"draw: {key} dropped, the mutant does not build ({' '.join(message)})")
                continue

            unit = Path(relative).stem
            test = test_of(unit)
            same_text = [index for index, line in enumerate(texts[relative])
                         if strip_comment(line).strip() == old]
            row = {
                "id": f"M{next_id:02d}",
                "file": relative,
                "line": number,
                "occurrence": f"{same_text.index(item['index']) + 1}/{len(same_text)}",
                "unit": unit,
                "class": name,
                "old": old,
                "new": new,
                "test": test,
                "status": "pending",
            }
            print(f"draw: {row['id']} {name:7} {key}  {old}  ->  {new}")
            added.append(row)
            next_id += 1
            taken += 1
        if taken < wanted[name]:
            sys.exit(f"draw: only {taken} of {wanted[name]} {name} lines build")

    added.sort(key=lambda row: row["id"])
    write_table(args.table, rows + added)
    print(f"draw: {len(added)} rows added, {len(rows) + len(added)} in {args.table}")


if __name__ == "__main__":
    main()
