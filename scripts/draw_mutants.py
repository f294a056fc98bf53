#!/usr/bin/env python3
"""Draw RTL lines for the mutation run and append them to the mutant table.

Eligible lines are statements in always blocks, functions and assigns, and the
conditions of if and case, that hold at least one operator of OPERATORS.
Declarations, port lists, instance connections, loop headers and generate-level
conditions are never drawn.

A line is control logic when it is an if or case condition, or when the left
side of its statement names one of CONTROL_WORDS as a part of an identifier
(head_en, credit_q, flit_valid_s5). Every other eligible line is datapath.

Each unit gets a share of every class in proportion to its lines of logic, and
shuf picks that many lines from the unit's eligible lines of the class, with a
random source made from a fixed seed. The operator on a line is chosen by a
generator seeded with the same seed and the line's place, so a draw repeats
exactly. Rows already in the table are never rewritten, and a later draw only
adds rows on lines not drawn before.
"""

import argparse
import glob
import hashlib
import os
import random
import re
import subprocess
import sys
import tempfile

UNITS = {
    "ingress": ["rtl/ro_ingress*.sv"],
    "fbuf": ["rtl/ro_fbuf*.sv", "rtl/common/ro_secded_enc.sv", "rtl/common/ro_secded_dec.sv"],
    "flowtab": ["rtl/ro_flowtab.sv"],
    "alist": ["rtl/ro_alist.sv"],
    "ebrr": ["rtl/ro_ebrr.sv"],
    "egress": ["rtl/ro_egress.sv", "rtl/common/ro_crc*.sv"],
    "guard": ["rtl/ro_guard.sv"],
    "csr": ["rtl/ro_csr.sv"],
}

CONTROL_WORDS = {"valid", "ready", "state", "need", "pop", "push", "en", "enable", "sel", "select",
                 "empty", "full", "count", "credit"}

# operator, pattern on the masked line, replacement
OPERATORS = [
    ("==", r"(?<![=!<>])==(?!=)", "!="),
    ("!=", r"!=(?!=)", "=="),
    ("&&", r"&&", "||"),
    ("||", r"\|\|", "&&"),
    ("<", r"(?<![<\-])<(?![<=\-])", "<="),
    ("<=", r"(?<![<])<=", "<"),
    (">=", r"(?<![>])>=", ">"),
    (">", r"(?<![>\-=])>(?![>=])", ">="),
    ("+", r"(?<!\+)\+(?![+:])", "-"),
    ("-", r"(?<![\-])-(?![\->:])", "+"),
    ("~", r"~(?![\^&|])", ""),
    ("!", r"!(?!=)", ""),
    ("1'b1", r"1'b1", "1'b0"),
    ("1'b0", r"1'b0", "1'b1"),
    ("|", r"(?<![|~])\|(?![|\-=])", "&"),
    ("&", r"(?<![&~])&(?!&)", "|"),
    ("^", r"(?<!~)\^(?!~)", "~^"),
]

HEADER = ["id", "unit", "file", "line", "class", "old", "new", "test", "retest", "status"]

DECLARATION = re.compile(r"^(logic|wire|reg|bit|int|integer|localparam|parameter|typedef|genvar|"
                         r"input|output|inout|import|function|endfunction|automatic)\b")
TYPED_DECLARATION = re.compile(r"^\w+(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*\s*[;,]")
STATEMENT = re.compile(r"^(assign\s+)?([A-Za-z_][\w.]*)(\s*\[[^\]]*\])*\s*(<=|=)(?!=)")
CASE_ITEM = re.compile(r"^([A-Z_][\w]*|'\w+|\d+'[bdh]\w+|default)(\s*,\s*[A-Z_]\w*)*\s*:\s*(?!:)")


def mask(code):
    """Blank out comments, strings, ranges and constants that no operator may touch."""
    code = code.split("//", 1)[0]
    code = re.sub(r'"[^"]*"', lambda m: " " * len(m.group()), code)
    code = re.sub(r"\d+'[sS]?[bodhBODH][0-9a-fA-FxXzZ_]+",
                  lambda m: m.group() if m.group() in ("1'b0", "1'b1") else "#" * len(m.group()), code)
    code = re.sub(r"'[01xz]\b", lambda m: "#" * len(m.group()), code)
    # part selects [a:b] and [a+:b] are sizes, not logic
    code = re.sub(r"\[[^\[\]]*:[^\[\]]*\]", lambda m: "#" * len(m.group()), code)
    # so are constant indices such as [SumW-1]
    code = re.sub(r"\[[^\[\]]*\]",
                  lambda m: m.group() if re.search(r"\b[a-z][a-z0-9_]*\b", m.group()) else "#" * len(m.group()),
                  code)
    return re.sub(r"[+\-]:", "##", code)


def nonblocking(words, rest, lead):
    """Column of the <= that follows a one-line if condition, if any."""
    level = 0
    for index, char in enumerate(rest):
        level += (char == "(") - (char == ")")
        if level == 0:
            tail = rest[index + 1:]
            statement = STATEMENT.match(tail.lstrip())
            if statement and statement.group(4) == "<=":
                skipped = len(tail) - len(tail.lstrip())
                return lead + len(words) - len(rest) + index + 1 + skipped + statement.end() - 2
            return None
    return None


def is_control_name(name):
    return any(part in CONTROL_WORDS for part in re.split(r"[_.]", name.lower()))


def scan_file(path):
    """Yield (line number, text, class, masked code) for every eligible line."""
    with open(path) as handle:
        lines = handle.read().split("\n")
    in_header = False
    in_comment = False
    procedure = None
    depth = 0
    statement_lhs = None
    condition_open = 0
    for number, raw in enumerate(lines, 1):
        text = raw.strip()
        if in_comment:
            in_comment = "*/" not in text
            continue
        if text.startswith("/*"):
            in_comment = "*/" not in text
            continue
        if not text or text.startswith("//"):
            continue
        if re.match(r"^module\b", text):
            in_header = True
            continue
        if in_header:
            in_header = not re.match(r"^\);", text)
            continue

        code = mask(raw)
        words = code.strip()
        lead = len(code) - len(code.lstrip())
        if re.match(r"^always(_ff|_comb|_latch)?\b", words):
            procedure, depth = "always", 0
        elif re.match(r"^function\b", words):
            procedure, depth = "function", 0
            continue
        elif words.startswith("endfunction"):
            procedure = None
            continue

        kind = None
        nonblocking_at = None
        if condition_open > 0:
            kind = "control"
            condition_open += words.count("(") - words.count(")")
        elif statement_lhs is not None:
            kind = "control" if is_control_name(statement_lhs) else "data"
        elif DECLARATION.match(words) or (TYPED_DECLARATION.match(words) and "=" not in words):
            pass
        elif re.match(r"^(for|while|repeat)\b", words) or words.startswith("."):
            pass
        elif re.match(r"^(end\s+else\s+if|else\s+if|if)\s*\(", words) or \
                re.match(r"^(unique\s+|priority\s+)?case[zx]?\s*\(", words):
            if procedure and not re.search(r"\(\s*!\s*rst_n\s*\)", words):
                kind = "control"
                rest = words[words.index("("):]
                condition_open = rest.count("(") - rest.count(")")
                if condition_open == 0:
                    nonblocking_at = nonblocking(words, rest, lead)
        else:
            body = CASE_ITEM.sub("", words, count=1) if procedure else words
            statement = STATEMENT.match(body)
            if statement and (procedure or statement.group(1)):
                statement_lhs = statement.group(2)
                kind = "control" if is_control_name(statement_lhs) else "data"
                if statement.group(4) == "<=":
                    nonblocking_at = lead + len(words) - len(body) + statement.end() - 2
            elif procedure and body.startswith("return"):
                statement_lhs = "return"
                kind = "data"

        if statement_lhs is not None and ";" in words:
            statement_lhs = None
        condition_open = max(condition_open, 0)
        if procedure == "always":
            depth += len(re.findall(r"\bbegin\b", words)) - len(re.findall(r"\bend\b", words))
            if depth <= 0 and not words.startswith("always"):
                procedure = None

        if kind and "$" not in words:
            if nonblocking_at is not None:
                code = code[:nonblocking_at] + "##" + code[nonblocking_at + 2:]
            if any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                yield number, raw, kind, code


def unit_files(root):
    files = {}
    for unit, patterns in UNITS.items():
        found = []
        for pattern in patterns:
            found += sorted(os.path.relpath(path, root) for path in glob.glob(os.path.join(root, pattern)))
        files[unit] = found
    return files


def logic_lines(root, paths):
    count = 0
    for path in paths:
        with open(os.path.join(root, path)) as handle:
            count += sum(1 for line in handle if line.strip() and not line.strip().startswith("//"))
    return count


def unit_test(root, path):
    """The first unit test whose file list holds the file."""
    with open(os.path.join(root, "dv/tests/cases/unit.txt")) as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if len(words) != 5:
                continue
            with open(os.path.join(root, words[0])) as filelist:
                if path in (entry.strip() for entry in filelist):
                    return " ".join(words)
    return None


def random_source(path, seed):
    with open(path, "wb") as handle:
        block = seed.encode()
        for _ in range(4096):
            block = hashlib.sha256(block).digest()
            handle.write(block)


def shares(total, weights):
    """Largest-remainder split of total in proportion to weights."""
    whole = sum(weights.values())
    exact = {key: total * weight / whole for key, weight in weights.items()}
    result = {key: int(value) for key, value in exact.items()}
    left = total - sum(result.values())
    for key in sorted(exact, key=lambda key: (result[key] - exact[key], key))[:left]:
        result[key] += 1
    return result


def read_table(path):
    rows = []
    if os.path.exists(path):
        with open(path) as handle:
            lines = [line for line in handle.read().split("\n") if line.strip() and not line.startswith("#")]
            for line in lines[1:]:
                rows.append(dict(zip(HEADER, line.split("\t"))))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--seed", default="runoff-tm mutants")
    parser.add_argument("--control", type=int, default=15, help="control rows to add")
    parser.add_argument("--data", type=int, default=15, help="datapath rows to add")
    parser.add_argument("--add", action="store_true", help="draw again into a table that has rows")
    args = parser.parse_args()

    table = os.path.join(args.root, args.table)
    rows = read_table(table)
    if rows and not args.add:
        sys.exit(f"{args.table} already holds {len(rows)} rows; a later draw needs --add")
    drawn = {(row["file"], row["old"]) for row in rows}

    files = unit_files(args.root)
    sizes = {unit: logic_lines(args.root, paths) for unit, paths in files.items()}
    pools = {}
    for unit, paths in files.items():
        for path in paths:
            for number, raw, kind, code in scan_file(os.path.join(args.root, path)):
                if (path, raw.strip()) not in drawn:
                    pools.setdefault((unit, kind), []).append((path, number, raw, code))

    picks = []
    with tempfile.TemporaryDirectory() as work:
        for kind, total in (("control", args.control), ("data", args.data)):
            weights = {unit: sizes[unit] for unit in files if pools.get((unit, kind))}
            if total == 0:
                continue
            quota = shares(total, weights)
            spill = 0
            for unit in sorted(quota, key=lambda unit: -sizes[unit]):
                pool = pools[(unit, kind)]
                want = quota[unit] + spill
                take = min(want, len(pool))
                spill = want - take
                if take == 0:
                    continue
                source = os.path.join(work, f"{unit}.{kind}")
                random_source(source, f"{args.seed}/{len(rows)}/{unit}/{kind}")
                keys = "".join(f"{index}\n" for index in range(len(pool)))
                chosen = subprocess.run(["shuf", "-n", str(take), f"--random-source={source}"],
                                        input=keys, capture_output=True, text=True, check=True).stdout.split()
                for index in chosen:
                    picks.append((unit, kind) + pool[int(index)])

    new_rows = []
    for unit, kind, path, number, raw, code in sorted(picks, key=lambda pick: (pick[2], pick[3])):
        chooser = random.Random(f"{args.seed}/{path}/{number}")
        sites = [(match.start(), match.end(), new)
                 for _, pattern, new in OPERATORS for match in re.finditer(pattern, code)]
        start, end, new = chooser.choice(sites)
        old_text = raw.strip()
        indent = len(raw) - len(raw.lstrip())
        mutated = (raw[:start] + new + raw[end:])[indent:].strip()
        test = unit_test(args.root, path)
        if test is None:
            sys.exit(f"{path}: no unit test holds this file")
        new_rows.append(dict(id="", unit=unit, file=path, line=str(number), **{"class": kind},
                             old=old_text, new=mutated, test=test, retest="-", status="drawn"))

    last = max((int(row["id"][1:]) for row in rows), default=0)
    for index, row in enumerate(new_rows, last + 1):
        row["id"] = f"m{index:02d}"

    os.makedirs(os.path.dirname(table), exist_ok=True)
    fresh = not os.path.exists(table)
    with open(table, "a") as handle:
        if fresh:
            handle.write("# deliberate test bugs: each row is applied to a copy of the RTL, never to the product\n")
            handle.write("\t".join(HEADER) + "\n")
        for row in new_rows:
            handle.write("\t".join(row[column] for column in HEADER) + "\n")
    for row in new_rows:
        print(f"{row['id']:6} {row['unit']:8} {row['class']:7} {row['file']}:{row['line']}  "
              f"{row['old']}  ->  {row['new']}")
    print(f"{len(new_rows)} rows added to {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
