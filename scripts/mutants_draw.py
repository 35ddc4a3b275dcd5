#!/usr/bin/env python3
"""Draw one-line RTL faults (deliberate test bugs) into the mutant table."""

import argparse
import csv
import glob
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]
TABLE_NOTE = [
    "# Deliberate faults, one RTL line each, for measuring how well the tests catch bugs.",
    "# They are never part of the design. scripts/mutants_run.py applies each one to a copy.",
]
DEFAULT_SEED = "ladoga-mutants"
DEFAULT_TOTAL = 30

TOKEN = re.compile(
    r"""
    (?P<space>\s+)
  | (?P<string>"(?:\\.|[^"\\])*")
  | (?P<number>\d[\d_]*\s*'[sS]?
        (?:[bB][01xXzZ?_]+|[oO][0-7xXzZ?_]+|[dD][\d_]+|[hH][\da-fA-FxXzZ?_]+)
      | '[01xXzZ](?![\w'])
      | \d[\d_]*(?:\.\d+)?(?![\d_.]|\s*')
      | \d[\d_]*)
  | (?P<name>[A-Za-z_$][\w$]*(?:::[A-Za-z_][\w$]*)*|`\w+|\$\w+)
  | (?P<op><<<=|>>>=|<<=|>>=|===|!==|==\?|!=\?|<->|\|->|\|=>|<<<|>>>|->|::|\+:|-:|<<|>>|<=|>=
      |==|!=|&&|\|\||~&|~\||~\^|\^~|\+\+|--|\+=|-=|\*=|\*\*|.)
    """,
    re.X,
)

DECL_KEYWORDS = {
    "logic", "bit", "byte", "shortint", "int", "longint", "integer", "reg", "wire", "var",
    "genvar", "localparam", "parameter", "typedef", "input", "output", "inout", "import",
    "export", "struct", "enum", "union", "automatic", "static", "const", "real", "string",
    "module", "endmodule", "package", "endpackage", "function", "endfunction", "task",
    "endtask", "interface", "endinterface", "modport", "always", "always_ff", "always_comb",
    "always_latch", "initial", "final", "generate", "endgenerate", "assert", "assume", "cover",
    "property", "endproperty", "sequence", "endsequence",
}
STATEMENT_KEYWORDS = {
    "assign", "if", "else", "for", "foreach", "while", "do", "repeat", "return", "case", "casez",
    "casex", "unique", "unique0", "priority", "begin", "end", "force", "release", "wait",
}
PAREN_KEYWORDS = {"if", "for", "while", "foreach", "case", "casez", "casex", "@", "repeat"}
CONTROL_WORDS = {
    "valid", "vld", "ready", "rdy", "state", "fsm", "count", "counter", "cnt", "credit",
    "credits", "ptr", "pointer", "head", "tail", "full", "empty", "busy", "idle", "done", "last",
    "first", "start", "stop", "stall", "enable", "en", "req", "request", "ack", "grant", "gnt",
    "fire", "push", "pop", "flush", "abort", "irq", "pending", "free", "level", "occupancy",
    "beat", "ctx", "context", "iter", "iteration", "seq", "slot", "owner", "lock", "release",
    "accept", "issue", "kill", "hold", "err", "error", "phase", "drain", "sof", "eof", "end",
    "commit", "close", "closed", "open", "admit", "admitted", "alloc", "rr", "fill", "go", "wrap",
    "active", "sent", "retire", "arb", "started", "wait",
}
BOOLEAN_TOKENS = {"!", "~", "&&", "||", "(", ")", "[", "]", ".", ";"}
RESET_IF = re.compile(r"\bif\s*\(\s*[!~]\s*rst_\w*\s*\)")
SKIP_MACROS = re.compile(r"`(ifn?def)\s+(SYNTHESIS|\w*ASSERT\w*)\b")
SYSTEM_TASKS = re.compile(r"\$(error|fatal|warning|info|display|write|finish|stop)\b")


class DrawError(Exception):
    pass


def tokenize(code):
    tokens = []
    for match in TOKEN.finditer(code):
        kind = match.lastgroup
        if kind != "space":
            tokens.append((kind, match.group(), match.start(), match.end()))
    return tokens


def strip_comment(line):
    # Cut a trailing line comment that is not inside a string
    in_string = False
    index = 0
    while index < len(line):
        char = line[index]
        if char == '"' and (index == 0 or line[index - 1] != "\\"):
            in_string = not in_string
        elif not in_string and line.startswith("//", index):
            return line[:index]
        index += 1
    return line


def is_control_name(name):
    words = name.split("::")[-1].lower().split("_")
    while len(words) > 1 and words[-1] in {"q", "d", "i", "o", "n", "ni", "no"}:
        words.pop()
    return any(word in CONTROL_WORDS for word in words)


def is_declaration(tokens):
    if not tokens:
        return True
    kind, text = tokens[0][0], tokens[0][1]
    if text in DECL_KEYWORDS:
        return True
    if kind != "name" or text in STATEMENT_KEYWORDS:
        return False

    # type [packed dims] name ...
    index = 1
    while index < len(tokens) and tokens[index][1] == "[":
        depth = 0
        while index < len(tokens):
            if tokens[index][1] == "[":
                depth += 1
            elif tokens[index][1] == "]":
                depth -= 1
                if depth == 0:
                    break
            index += 1
        index += 1
    if index < len(tokens) and tokens[index][0] == "name" and index > 0:
        follow = tokens[index + 1][1] if index + 1 < len(tokens) else ";"
        return follow in {";", "=", ",", "[", "("}
    return False


def scan_line(tokens):
    """Mark assignment '<=' tokens, find the assigned name and bracket context per token."""
    assigns = set()
    lvalue = None
    first_name = None
    at_lhs = True
    depth = 0
    keyword_paren = []
    bracket_stack = []
    in_range = [False] * len(tokens)
    previous = None
    for index, (kind, text, _, _) in enumerate(tokens):
        in_range[index] = any(bracket_stack)
        if text in ("(", "[", "{"):
            keyword_paren.append(text == "(" and previous in PAREN_KEYWORDS)
            if text == "[":
                bracket_stack.append(range_bracket(tokens, index))
            depth += 1
        elif text in (")", "]", "}"):
            depth -= 1
            opened_by_keyword = keyword_paren.pop() if keyword_paren else False
            if text == "]" and bracket_stack:
                bracket_stack.pop()
            if depth == 0 and opened_by_keyword:
                at_lhs = True
                first_name = None
                previous = text
                continue
        elif depth == 0:
            if text in (";", "begin", "else", ":", "assign"):
                at_lhs = True
                first_name = None
            elif text in ("<=", "=") and at_lhs:
                if text == "<=":
                    assigns.add(index)
                if lvalue is None and first_name is not None:
                    lvalue = first_name
                at_lhs = False
            elif kind == "name" and at_lhs:
                if first_name is None:
                    first_name = text
            elif text not in (".",):
                at_lhs = False
        previous = text

    # A parenthesized cast width, as in (W + 1)'(x), counts as a range too
    opened = []
    for index, token in enumerate(tokens):
        if token[1] == "(":
            opened.append(index)
        elif token[1] == ")" and opened:
            start = opened.pop()
            if index + 1 < len(tokens) and tokens[index + 1][1] == "'":
                for inner in range(start + 1, index):
                    in_range[inner] = True
    return assigns, lvalue, in_range


def range_bracket(tokens, start):
    # True when the bracket group at start holds a part-select range
    depth = 0
    for index in range(start, len(tokens)):
        text = tokens[index][1]
        if text in ("[", "(", "{"):
            depth += 1
        elif text in ("]", ")", "}"):
            depth -= 1
            if depth == 0:
                return False
        elif depth == 1 and text in (":", "+:", "-:"):
            return True
    return False


def bump_literal(text):
    literal = text.replace(" ", "")
    match = re.fullmatch(r"(\d+)'([sS]?)([bBoOdDhH])([\w?]+)", literal)
    if match:
        width, signed, base, digits = match.groups()
        digits_clean = digits.replace("_", "")
        if re.search(r"[xXzZ?]", digits_clean):
            return None
        radix = {"b": 2, "o": 8, "d": 10, "h": 16}[base.lower()]
        value = (int(digits_clean, radix) + 1) % (1 << int(width))
        if radix == 2:
            body = format(value, "b").zfill(len(digits_clean))
        elif radix == 8:
            body = format(value, "o")
        elif radix == 16:
            body = format(value, "x" if digits_clean.lower() == digits_clean else "X")
        else:
            body = str(value)
        return f"{width}'{signed}{base}{body}"
    if re.fullmatch(r"\d[\d_]*", literal):
        return str(int(literal.replace("_", "")) + 1)
    return None


def condition_span(tokens, start):
    # Token range inside the parentheses that follow an 'if'
    if start + 1 >= len(tokens) or tokens[start + 1][1] != "(":
        return None
    depth = 0
    for index in range(start + 1, len(tokens)):
        if tokens[index][1] == "(":
            depth += 1
        elif tokens[index][1] == ")":
            depth -= 1
            if depth == 0:
                return start + 2, index - 1
    return None


def mutations(code, in_reset):
    """Every (operator, new code) that one operator gives for a statement line."""
    tokens = tokenize(code)
    assigns, lvalue, in_range = scan_line(tokens)
    found = []

    def replace(token, new_text):
        return code[: token[2]] + new_text + code[token[3]:]

    if in_reset:
        # Reset value flip, only where the register is control state
        if lvalue is None or not is_control_name(lvalue):
            return [], lvalue, tokens
        flips = {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0"}
        for token in tokens:
            if token[1] in flips:
                found.append(("reset-value", replace(token, flips[token[1]])))
        return found, lvalue, tokens

    relational = {"<": "<=", "<=": "<", ">": ">=", ">=": ">", "==": "!=", "!=": "=="}
    for index, token in enumerate(tokens):
        kind, text = token[0], token[1]
        following = tokens[index + 1][1] if index + 1 < len(tokens) else ""
        if kind == "op" and text in relational and index not in assigns:
            found.append(("relational", replace(token, relational[text])))
        elif kind == "op" and text in ("+", "-") and not in_range[index]:
            found.append(("arithmetic", replace(token, "-" if text == "+" else "+")))
        elif kind == "op" and text in ("&&", "||"):
            found.append(("logical", replace(token, "||" if text == "&&" else "&&")))
        elif kind == "op" and text in ("&", "|"):
            found.append(("bitwise", replace(token, "|" if text == "&" else "&")))
        elif kind == "op" and text in ("!", "~"):
            found.append(("negation", replace(token, "")))
        elif kind == "number" and not in_range[index] and following not in ("{", "'"):
            bumped = bump_literal(text)
            if bumped is not None:
                found.append(("constant", replace(token, bumped)))
        elif kind == "name" and text == "if":
            span = condition_span(tokens, index)
            if span is not None and span[0] <= span[1]:
                first, last = tokens[span[0]], tokens[span[1]]
                condition = code[first[2]:last[3]]
                for stuck in ("1'b1", "1'b0"):
                    if condition != stuck:
                        new_code = code[: first[2]] + stuck + code[last[3]:]
                        found.append(("stuck-condition", new_code))
    return found, lvalue, tokens


def classify(tokens, lvalue):
    """Control for FSM, counter, handshake and pointer names or pure flag logic."""
    if lvalue is not None:
        if is_control_name(lvalue):
            return "control"
        texts = [token[1] for token in tokens]
        start = max(i for i, text in enumerate(texts) if text in ("=", "<=")) + 1
        expression = tokens[start:]
    else:
        expression = tokens
    names = []
    inside = 0
    flag_logic = True
    for kind, text, _, _ in expression:
        if text == "[":
            inside += 1
        elif text == "]":
            inside -= 1
        elif inside:
            continue
        elif kind == "name" and text not in ("if", "else"):
            names.append(text)
        elif text not in BOOLEAN_TOKENS and text != "else":
            flag_logic = False
    if any(is_control_name(name) for name in names):
        return "control"
    return "control" if flag_logic and names else "datapath"


def candidates(path, file_class):
    """Statement lines of one RTL file where an operator applies."""
    lines = Path(path).read_text().splitlines()
    result = []
    in_block_comment = False
    skip_depth = 0
    macro_depth = 0
    header = None
    brace_block = 0
    begin_depth = 0
    reset_level = None
    for number, raw in enumerate(lines, start=1):
        line = raw
        if in_block_comment:
            if "*/" not in line:
                continue
            line = line.split("*/", 1)[1]
            in_block_comment = False
        while "/*" in line:
            head, tail = line.split("/*", 1)
            if "*/" in tail:
                line = head + " " + tail.split("*/", 1)[1]
            else:
                line = head
                in_block_comment = True
        code = strip_comment(line).rstrip()
        stripped = code.strip()

        # Preprocessor blocks that simulation or synthesis alone sees
        if stripped.startswith("`"):
            if re.match(r"`(ifdef|ifndef)\b", stripped):
                macro_depth += 1
                if skip_depth == 0 and SKIP_MACROS.match(stripped):
                    skip_depth = macro_depth
            elif stripped.startswith("`endif"):
                if skip_depth == macro_depth:
                    skip_depth = 0
                macro_depth -= 1
            continue
        if skip_depth or not stripped:
            continue

        tokens = tokenize(code)
        words = [token[1] for token in tokens]

        # Module and function headers, parameter overrides and typedef bodies
        if header == "statement":
            if stripped.endswith(";"):
                header = None
            continue
        if header == "parameters":
            if stripped.startswith(")"):
                header = None
            continue
        if brace_block:
            brace_block += words.count("{") - words.count("}")
            continue
        if words and words[0] in ("module", "function", "task", "interface", "package"):
            header = None if stripped.endswith(";") else "statement"
            continue
        if "#" in words and words.index("#") <= 2 and words[-1] == "(":
            header = "parameters"
            continue
        if words and words[0] == "typedef" and "{" in words and "}" not in words:
            brace_block = words.count("{") - words.count("}")
            continue

        # Reset branch tracking
        begin_before = begin_depth
        in_reset = reset_level is not None
        for word in words:
            if word == "begin":
                begin_depth += 1
            elif word == "end":
                begin_depth -= 1
                if reset_level is not None and begin_depth <= reset_level:
                    reset_level = None
                    in_reset = False
        if RESET_IF.search(code):
            if "begin" in words:
                reset_level = begin_before
            continue

        if is_declaration(tokens) or SYSTEM_TASKS.search(code):
            continue
        if re.search(r"\bbegin\s*:\s*gen_", code) or "genvar" in words:
            continue

        found, lvalue, _ = mutations(code, in_reset)
        if not found:
            continue
        if file_class != "auto":
            line_class = file_class
        elif in_reset:
            line_class = "control"
        else:
            line_class = classify(tokens, lvalue)

        unique = []
        for operator, new_code in found:
            if all(new_code != seen for _, seen in unique) and new_code != code:
                unique.append((operator, new_code))
        if not raw.startswith(code):
            continue
        old_text = raw.strip()
        options = [(op, (new + raw[len(code):]).strip()) for op, new in unique]
        result.append((number, line_class, old_text, options))
    return result


def random_stream(directory, seed, size):
    # Fixed byte stream for shuf, SHA-256 of the seed and a counter
    digest_path = Path(directory) / hashlib.sha256(seed.encode()).hexdigest()[:16]
    blocks = []
    for counter in range((size + 31) // 32):
        blocks.append(hashlib.sha256(f"{seed}:{counter}".encode()).digest())
    digest_path.write_bytes(b"".join(blocks))
    return digest_path


def shuf(arguments, text, directory, seed, size):
    stream = random_stream(directory, seed, size)
    completed = subprocess.run(
        ["shuf", f"--random-source={stream}", *arguments],
        input=text,
        capture_output=True,
        text=True,
        check=False,
    )
    if completed.returncode != 0:
        raise DrawError(f"shuf failed: {completed.stderr.strip()}")
    return completed.stdout.splitlines()


def read_units(path, selected):
    units = []
    for number, line in enumerate(Path(path).read_text().splitlines(), start=1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 5:
            raise DrawError(f"{path}:{number}: expected 5 tab-separated fields")
        unit, pattern, test, file_class, ci = fields
        if file_class not in ("auto", "control", "datapath") or ci not in ("yes", "no"):
            raise DrawError(f"{path}:{number}: class must be auto/control/datapath, ci yes/no")
        if selected and unit not in selected:
            continue
        files = sorted(glob.glob(pattern))
        if not files:
            raise DrawError(f"{path}:{number}: no file matches {pattern}")
        for file in files:
            units.append((unit, file, test, file_class))
    if not units:
        raise DrawError(f"{path}: no unit selected")
    return units


def read_table(path):
    rows = []
    if not Path(path).exists():
        return rows
    for number, line in enumerate(Path(path).read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields == COLUMNS:
            continue
        if len(fields) != len(COLUMNS):
            raise DrawError(f"{path}:{number}: expected {len(COLUMNS)} tab-separated fields")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def prune(table_path, results_path):
    gone = {}
    with open(results_path, newline="") as results:
        for row in csv.DictReader(results, delimiter="\t"):
            if row["status"] in ("no-build", "line-gone"):
                gone[row["id"]] = row["status"]
    text = Path(table_path).read_text().splitlines(keepends=True)
    kept = [line for line in text if line.split("\t", 1)[0] not in gone]
    Path(table_path).write_text("".join(kept))
    for mutant, status in sorted(gone.items()):
        print(f"removed {mutant} ({status})")
    print(f"{len(gone)} rows removed")


def draw(args):
    units = read_units(args.config, set(args.units))
    table = read_table(args.table)
    taken = {(row["file"], row["old"]) for row in table}

    pools = {"control": [], "datapath": []}
    for unit, file, test, file_class in units:
        for number, line_class, old_text, options in candidates(file, file_class):
            if (file, old_text) not in taken:
                pools[line_class].append((unit, file, test, number, line_class, old_text, options))

    if args.list:
        for line_class, pool in pools.items():
            for unit, file, _, number, _, old_text, options in pool:
                print(f"{line_class}\t{file}:{number}\t{old_text}\t{len(options)} faults")
        print(f"{len(pools['control'])} control, {len(pools['datapath'])} datapath lines")
        return

    count = args.count if args.count is not None else max(DEFAULT_TOTAL - len(table), 0)
    total = len(table) + count
    have_control = sum(1 for row in table if row["class"] == "control")
    want = {"control": min(max((total + 1) // 2 - have_control, 0), count)}
    want["datapath"] = count - want["control"]
    for line_class, needed in want.items():
        if len(pools[line_class]) < needed:
            raise DrawError(
                f"only {len(pools[line_class])} {line_class} lines left, {needed} needed"
            )

    next_number = 1 + max((int(row["id"].lstrip("m")) for row in table), default=0)
    new_rows = []
    with tempfile.TemporaryDirectory() as directory:
        for line_class in ("control", "datapath"):
            pool = pools[line_class]
            keys = [f"{entry[1]}:{entry[3]}" for entry in pool]
            size = 65536 + 64 * len(keys)
            order = shuf([], "\n".join(keys) + "\n", directory, f"{args.seed}:{line_class}", size)
            by_key = dict(zip(keys, pool))
            for key in order[: want[line_class]]:
                unit, file, test, number, _, old_text, options = by_key[key]
                pick_seed = f"{args.seed}:{file}:{old_text}"
                pick_range = ["-i", f"0-{len(options) - 1}", "-n", "1"]
                pick = shuf(pick_range, "", directory, pick_seed, 4096)
                operator, new_text = options[int(pick[0])]
                if "\t" in old_text or "\t" in new_text:
                    raise DrawError(f"{file}:{number}: tab in the source line")
                new_rows.append(
                    [unit, file, str(number), line_class, operator, old_text, new_text, test]
                )

    new_rows.sort(key=lambda row: (row[0], row[1], int(row[2])))
    table_path = Path(args.table)
    table_path.parent.mkdir(parents=True, exist_ok=True)
    fresh = not table_path.exists() or not table_path.read_text().strip()
    with open(table_path, "a") as out:
        if fresh:
            out.write("\n".join(TABLE_NOTE) + "\n")
            out.write("\t".join(COLUMNS) + "\n")
        for row in new_rows:
            mutant = f"m{next_number:03d}"
            next_number += 1
            out.write("\t".join([mutant, *row]) + "\n")
            print(f"{mutant}\t{row[3]}\t{row[4]}\t{row[1]}:{row[2]}")
    print(f"{len(new_rows)} rows added to {args.table}, {len(table) + len(new_rows)} in all")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--config", default="dv/mutants/units.tsv")
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--seed", default=DEFAULT_SEED, help="name of the shuf random stream")
    parser.add_argument("--count", type=int, help="rows to add (default: up to 30 in all)")
    parser.add_argument("--units", nargs="*", default=[], help="draw from these units only")
    parser.add_argument("--list", action="store_true", help="print the candidate lines only")
    parser.add_argument("--prune", metavar="RESULTS", help="drop no-build and line-gone rows")
    args = parser.parse_args()
    try:
        if args.prune:
            prune(args.table, args.prune)
        else:
            draw(args)
    except (DrawError, OSError) as error:
        print(f"mutants_draw: {error}", file=sys.stderr)
        sys.exit(1)


if __name__ == "__main__":
    main()
