#!/usr/bin/env python3
# Mutant draw
import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
RTL = ROOT / "rtl"
DEFAULT_TABLE = Path(__file__).resolve().parent / "mutants.tsv"
REMOVED = Path(__file__).resolve().parent / "removed.tsv"

SEED = "paisley-venc mutants"
PER_CLASS = 15
TITLE = ("# Deliberate test bugs, one line each, applied only to a copy of rtl/ by run.py.\n"
         "# Rows are appended by draw.py. A row leaves only when it does not build or its line is gone.\n")
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]

UNIT_TESTS = {
    "pv_ctl": "test-ctl",
    "pv_slot": "test-slot",
    "pv_mem": "test-mem",
    "pv_win": "test-win",
    "pv_ime": "test-ime",
    "pv_fme": "test-fme",
    "pv_intra": "test-intra",
    "pv_xfm": "test-xfm",
    "pv_syn": "test-syn",
    "pv_cabac": "test-nal",
    "pv_dbf": "test-dbf",
    "pv_fifo": "test-fifo",
}

# Files whose own unit test is not the unit's default
FILE_TESTS = {
    "pv_cabac_arith": "test-cabac",
    "pv_cabac_bin": "test-cabac",
    "pv_cabac_coder": "test-cabac",
    "pv_cabac_ctx": "test-cabac",
    "pv_cabac_fifo": "test-cabac",
    "pv_cabac_put": "test-cabac",
    "pv_intra_bins": "test-bins",
    "pv_intra_i8": "test-intra8",
    "pv_slot_map": "test-slot",
    "pv_slot_rc": "test-slot_rc",
    "pv_xfm_blk8": "test-xfm8",
}

EXCLUDED_FILES = re.compile(r"^pv_(ram_\w+|sync|top)\.sv$|_pkg\.sv$")

DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|byte|int|integer|shortint|longint|input|output|inout|localparam|parameter"
    r"|typedef|genvar|import|module|endmodule|function|endfunction|task|endtask|struct|enum|package"
    r"|automatic|static|const|var|signed|unsigned)\b")
TYPED_DECLARATION = re.compile(r"^(?!assign\b)\w+(::\w+)?\s+(\[[^\]]*\]\s*)*\w+\s*(\[[^\]]*\]\s*)*(;|,|=[^=])")
SKIPPED_STATEMENT = re.compile(r"^(for|foreach|while|repeat|always\w*|initial|final|generate|endgenerate"
                               r"|assert|assume|cover|property|endproperty|sequence|endsequence)\b")
CONTROL_WORDS = {
    "valid", "ready", "state", "st", "fsm", "seq", "cnt", "count", "counter", "busy", "done", "start",
    "full", "empty", "push", "pop", "req", "ack", "ptr", "pend", "pending", "drop", "abort", "err",
    "error", "enable", "en", "first", "last", "phase", "owner", "credit", "go", "sel", "flag", "wait",
    "idle", "active", "stall", "issue", "grant", "hold", "flush", "kick", "tick", "strobe", "bank", "idx",
    "index", "addr", "cycle", "step", "slot", "run", "awake", "lock", "late", "take", "prime", "ctrl",
}

TOKEN = re.compile(r"""
    (?P<space>\s+)
  | (?P<string>"(?:[^"\\]|\\.)*")
  | (?P<based>\d*\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+)
  | (?P<cast>\d+')
  | (?P<fill>'[01xXzZ])
  | (?P<number>\d[\d_]*(\.\d+)?)
  | (?P<ident>[A-Za-z_$][\w$]*)
  | (?P<op><<<|>>>|===|!==|\|->|\|=>|==|!=|<=|>=|&&|\|\||<<|>>|->|\+:|-:|\+\+|--|\+=|-=|::|\S)
""", re.VERBOSE)

OPERATORS = [
    "equality",
    "relational",
    "arithmetic",
    "bitwise",
    "logical",
    "invert_condition",
    "flip_bit",
    "constant_plus_one",
    "swap_operands",
]

OPEN = {"(": ")", "[": "]", "{": "}"}
CLOSE = {")", "]", "}"}
OPERAND_END = ("ident", "number", "based", "fill")


class Token:
    def __init__(self, kind, text, start, paren, bracket):
        self.kind = kind
        self.text = text
        self.start = start
        self.end = start + len(text)
        self.paren = paren
        self.bracket = bracket


def tokenize(code):
    tokens = []
    paren = 0
    bracket = 0
    for match in TOKEN.finditer(code):
        kind = match.lastgroup
        if kind == "space":
            continue
        text = match.group()
        if text in (")", "}"):
            paren -= 1
        elif text == "]":
            bracket -= 1
        tokens.append(Token(kind, text, match.start(), paren, bracket))
        if text in ("(", "{"):
            paren += 1
        elif text == "[":
            bracket += 1
    return tokens


def is_operand_end(token):
    return token.kind in OPERAND_END or token.text in CLOSE


def strip_comment(line, in_block):
    code = ""
    i = 0
    while i < len(line):
        if in_block:
            end = line.find("*/", i)
            if end < 0:
                return code, True
            i = end + 2
            in_block = False
        elif line.startswith("/*", i):
            in_block = True
            i += 2
        elif line.startswith("//", i):
            break
        elif line[i] == '"':
            end = line.find('"', i + 1)
            end = len(line) if end < 0 else end + 1
            code += line[i:end]
            i = end
        else:
            code += line[i]
            i += 1
    return code, in_block


def atom_span(tokens, index, step):
    # Return the token range of a simple operand (name, select, literal) next to an operator
    i = index
    if step > 0:
        if i >= len(tokens) or tokens[i].kind not in ("ident", "number", "based", "fill"):
            return None
        j = i + 1
        while j < len(tokens):
            if tokens[j].text == "[":
                depth = 0
                while j < len(tokens):
                    if tokens[j].text == "[":
                        depth += 1
                    elif tokens[j].text == "]":
                        depth -= 1
                        if depth == 0:
                            break
                    j += 1
                if j >= len(tokens):
                    return None
                j += 1
            elif tokens[j].text in (".", "::") and j + 1 < len(tokens) and tokens[j + 1].kind == "ident":
                j += 2
            else:
                break
        if j < len(tokens) and tokens[j].text == "'":
            return None
        return i, j - 1
    j = i
    while j >= 0 and tokens[j].text == "]":
        depth = 0
        while j >= 0:
            if tokens[j].text == "]":
                depth += 1
            elif tokens[j].text == "[":
                depth -= 1
                if depth == 0:
                    break
            j -= 1
        if j <= 0:
            return None
        j -= 1
    while j >= 2 and tokens[j].kind == "ident" and tokens[j - 1].text in (".", "::") \
            and tokens[j - 2].kind == "ident":
        j -= 2
    if j < 0 or tokens[j].kind not in ("ident", "number", "based", "fill"):
        return None
    if j > 0 and tokens[j - 1].text in (".", "::", "'", "$"):
        return None
    return j, i


def constant_plus_one(text):
    based = re.fullmatch(r"(\d*)\s*'([sS]?)([bBoOdDhH])\s*([0-9a-fA-F_]+)", text)
    if based:
        width, sign, base, digits = based.groups()
        radix = {"b": 2, "o": 8, "d": 10, "h": 16}[base.lower()]
        value = int(digits.replace("_", ""), radix) + 1
        if width and value >= (1 << (int(width) - (1 if sign else 0))):
            return None
        formatted = {2: format(value, "b"), 8: format(value, "o"), 10: str(value), 16: format(value, "x")}[radix]
        return f"{width}'{sign}{base}{formatted}"
    if re.fullmatch(r"\d+", text.replace("_", "")):
        return str(int(text.replace("_", "")) + 1)
    return None


def matching_close(tokens, index):
    depth = 0
    for j in range(index, len(tokens)):
        if tokens[j].text in OPEN:
            depth += 1
        elif tokens[j].text in CLOSE:
            depth -= 1
            if depth == 0:
                return j
    return None


def mutations(code):
    # List every (operator, start, end, replacement) that applies to one line of code
    tokens = tokenize(code)
    found = {name: [] for name in OPERATORS}
    has_question = any(t.text == "?" for t in tokens)
    label_end = -1
    if not has_question:
        for t in tokens:
            if t.text == ":" and t.paren == 0 and t.bracket == 0:
                label_end = t.start
                break

    def add(name, start, end, text):
        found[name].append((start, end, text))

    for i, token in enumerate(tokens):
        text = token.text
        previous = tokens[i - 1] if i > 0 else None
        following = tokens[i + 1] if i + 1 < len(tokens) else None
        binary = previous is not None and is_operand_end(previous)

        # Equality
        if text in ("==", "!="):
            add("equality", token.start, token.end, "!=" if text == "==" else "==")

        # Relational, leaving nonblocking assignments alone
        if text in ("<", ">", ">=") and binary and token.bracket == 0:
            add("relational", token.start, token.end, {"<": "<=", ">": ">=", ">=": ">"}[text])
        if text == "<=" and token.paren > 0 and token.bracket == 0:
            add("relational", token.start, token.end, "<")

        # Arithmetic outside selects
        if text in ("+", "-") and token.bracket == 0 and (following is None or following.text != ":"):
            add("arithmetic", token.start, token.end, "-" if text == "+" else "+")

        # Bitwise, binary forms only
        if text in ("&", "|") and binary and token.bracket == 0:
            add("bitwise", token.start, token.end, "|" if text == "&" else "&")

        # Logical
        if text in ("&&", "||"):
            add("logical", token.start, token.end, "||" if text == "&&" else "&&")

        # Invert an if condition that closes on this line
        if text == "if" and following is not None and following.text == "(":
            close = matching_close(tokens, i + 1)
            if close is not None:
                inner = code[following.end:tokens[close].start]
                add("invert_condition", following.start, tokens[close].end, f"(!({inner}))")

        # Flip a one-bit constant
        if token.kind == "based" and re.fullmatch(r"1'[bB][01]", text):
            add("flip_bit", token.start, token.end, "1'b1" if text.endswith("0") else "1'b0")

        # Add one to a constant that is no width, select, case label or replication count
        if token.kind in ("number", "based") and token.bracket == 0 \
                and not re.fullmatch(r"1'[bB][01]", text) \
                and token.start > label_end \
                and not (following is not None and following.text == "{") \
                and not (previous is not None and previous.text in ("#", "'")):
            replacement = constant_plus_one(text)
            if replacement is not None:
                add("constant_plus_one", token.start, token.end, replacement)

        # Swap the operands of a non-commutative operator
        if text in ("-", "<", ">", "<=", ">=", "<<", ">>") and binary and token.bracket == 0 \
                and not (text == "<=" and token.paren == 0):
            left = atom_span(tokens, i - 1, -1)
            right = atom_span(tokens, i + 1, 1)
            if left and right:
                left_text = code[tokens[left[0]].start:tokens[left[1]].end]
                right_text = code[tokens[right[0]].start:tokens[right[1]].end]
                if left_text != right_text:
                    add("swap_operands", tokens[left[0]].start, tokens[right[1]].end,
                        f"{right_text} {text} {left_text}")

        # Swap the arms of a conditional operator
        if text == "?":
            left = atom_span(tokens, i + 1, 1)
            if left and left[1] + 2 < len(tokens) and tokens[left[1] + 1].text == ":":
                right = atom_span(tokens, left[1] + 2, 1)
                if right and (right[1] + 1 >= len(tokens) or tokens[right[1] + 1].text in (";", ")", ",", "}")):
                    first = code[tokens[left[0]].start:tokens[left[1]].end]
                    second = code[tokens[right[0]].start:tokens[right[1]].end]
                    if first != second:
                        add("swap_operands", tokens[left[0]].start, tokens[right[1]].end,
                            f"{second} : {first}")
    return {name: sites for name, sites in found.items() if sites}


def lvalue_words(tokens):
    # Split the assigned name and its fields into words
    words = set()
    i = 0
    while i < len(tokens):
        if tokens[i].text in ("else", "begin", "assign", "unique", "priority"):
            i += 1
        elif tokens[i].text == "if" and i + 1 < len(tokens) and tokens[i + 1].text == "(":
            close = matching_close(tokens, i + 1)
            if close is None:
                return words
            i = close + 1
        else:
            break
    for j in range(i, len(tokens)):
        if tokens[j].text in ("=", "<=") and tokens[j].paren == 0 and tokens[j].bracket == 0:
            for t in tokens[i:j]:
                if t.kind == "ident" and t.bracket == 0 and t.paren == 0:
                    words.add(t.text)
            break
    return words


def split_words(name):
    parts = name.lower().split("_")
    while parts and parts[-1] in ("r", "nxt", "q", "d"):
        parts.pop()
    if parts and parts[0] in ("i", "o"):
        parts.pop(0)
    return set(parts)


def classify(code, reset_names):
    tokens = tokenize(code)
    texts = [t.text for t in tokens]
    if any(text in ("if", "case") for text in texts):
        return "control"
    for t in tokens:
        if t.text in ("==", "!=", "&&", "||", "!"):
            return "control"
        if t.text in ("<", ">", ">=") and t.bracket == 0:
            return "control"
        if t.text == "<=" and t.paren > 0:
            return "control"
    if len(tokens) >= 3 and texts[-1] == ";" and re.fullmatch(r"1'[bB][01]", texts[-2]) \
            and texts[-3] in ("=", "<="):
        return "control"
    for name in lvalue_words(tokens):
        if name in reset_names or split_words(name) & CONTROL_WORDS:
            return "control"
    return "datapath"


def reset_names(lines):
    # Collect registers that are assigned under reset, which the house style keeps for control state
    names = set()
    depth = 0
    for code in lines:
        tokens = tokenize(code)
        texts = [t.text for t in tokens]
        if depth == 0:
            for i in range(len(texts) - 4):
                if texts[i:i + 5] == ["if", "(", "!", "i_rst_n", ")"]:
                    rest = tokens[i + 5:]
                    if rest and rest[0].text == "begin":
                        depth = 1
                    else:
                        names |= lvalue_words(rest)
                    break
            continue
        depth -= texts.count("end") + texts.count("endcase")
        if depth <= 0:
            depth = 0
            continue
        depth += texts.count("begin") + texts.count("case")
        names |= lvalue_words(tokens)
    return names


def unit_of(path):
    stem = Path(path).stem
    parts = stem.split("_")
    return "_".join(parts[:2])


def test_files(test):
    listing = ROOT / "dv" / "unit" / test.removeprefix("test-") / "files.f"
    if not listing.exists():
        return set()
    return {line.strip() for line in listing.read_text().splitlines() if line.strip()}


def candidates():
    found = []
    for path in sorted(RTL.glob("pv_*.sv")):
        if EXCLUDED_FILES.search(path.name):
            continue
        unit = unit_of(path.name)
        test = FILE_TESTS.get(path.stem, UNIT_TESTS.get(unit))
        relative = f"rtl/{path.name}"
        if test is None:
            print(f"draw: {relative} belongs to no known unit, skipped")
            continue
        if relative not in test_files(test):
            print(f"draw: {relative} is not built by {test}, skipped")
            continue

        raw_lines = path.read_text().splitlines()
        texts = [raw.strip() for raw in raw_lines]
        codes = []
        in_block = False
        for raw in raw_lines:
            code, in_block = strip_comment(raw, in_block)
            codes.append(code)
        resets = reset_names(codes)

        conditional_depth = 0
        in_header = False
        in_function_header = False
        in_instance = False
        in_declaration = False
        for number, (raw, code) in enumerate(zip(raw_lines, codes), start=1):
            stripped = code.strip()

            # Skip checker code under conditional compilation
            if re.match(r"`(ifdef|ifndef)\b", stripped):
                conditional_depth += 1
                continue
            if re.match(r"`endif\b", stripped):
                conditional_depth -= 1
                continue
            if conditional_depth > 0 or stripped.startswith("`") or not stripped:
                continue

            # Skip module headers, function headers and instance connections
            if re.match(r"module\b", stripped):
                in_header = True
            if in_header:
                if re.search(r"\)\s*;\s*$", stripped):
                    in_header = False
                continue
            if re.match(r"function\b", stripped):
                in_function_header = not stripped.endswith(";")
                continue
            if in_function_header:
                in_function_header = not stripped.endswith(";")
                continue
            if re.match(r"pv_\w+\s*(#|\w+\s*\()", stripped):
                in_instance = True
            if in_instance:
                if re.search(r"\)\s*;\s*$", stripped):
                    in_instance = False
                continue

            # Skip declarations with their continuation lines
            if DECLARATION.match(stripped) or TYPED_DECLARATION.match(stripped):
                in_declaration = not stripped.endswith(";")
                continue
            if in_declaration:
                in_declaration = not stripped.endswith(";")
                continue

            # Skip loops, checks, system tasks, reset tests and elaboration-time checks
            if SKIPPED_STATEMENT.match(stripped) or "$" in stripped or "\t" in raw:
                continue
            if re.match(r"(end\s+)?(else\s+)?if\s*\(\s*!\s*i_rst_n\s*\)", stripped):
                continue
            if re.search(r"begin\s*:\s*g_\w+$", stripped):
                condition = stripped.split("(", 1)[-1].rsplit(")", 1)[0]
                if all(name.isupper() for name in re.findall(r"(?<!')\b[A-Za-z_]\w*", condition)):
                    continue

            # Skip a line whose text occurs again in the file, because run.py finds a row by its text
            if texts.count(raw.strip()) > 1:
                continue

            faults = mutations(code)
            if not faults:
                continue
            found.append({
                "unit": unit,
                "file": relative,
                "line": number,
                "class": classify(code, resets),
                "old": raw.strip(),
                "code": code,
                "faults": faults,
                "test": test,
            })
    return found


def random_source(directory):
    # Expand the fixed seed into a byte stream so that shuf gives the same order every time
    path = Path(directory) / "random_source"
    with open(path, "wb") as handle:
        for counter in range(1 << 15):
            handle.write(hashlib.sha256(f"{SEED}:{counter}".encode()).digest())
    return path


def shuffle(keys, source):
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(keys) + "\n",
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def pick_fault(entry):
    # Choose the operator, then the site on the line, from a hash of the line's place
    digest = int(hashlib.sha256(f"{SEED}:{entry['file']}:{entry['line']}".encode()).hexdigest(), 16)
    names = [name for name in OPERATORS if name in entry["faults"]]
    name = names[digest % len(names)]
    sites = entry["faults"][name]
    start, end, replacement = sites[(digest >> 32) % len(sites)]
    code = entry["code"]
    mutated = code[:start] + replacement + code[end:]
    old = entry["old"]
    new = old.replace(code.strip(), mutated.strip(), 1) if code.strip() in old else mutated.strip()
    return name, new


def spread(ordered, wanted, counts, key="unit"):
    # Take lines in shuffled order, at most one more per unit (or file) each pass
    chosen = []
    counts = dict(counts)
    cap = 1
    while len(chosen) < wanted and len(chosen) < len(ordered):
        for entry in ordered:
            if len(chosen) >= wanted:
                break
            if entry in chosen or counts.get(entry[key], 0) >= cap:
                continue
            chosen.append(entry)
            counts[entry[key]] = counts.get(entry[key], 0) + 1
        cap += 1
    return chosen


def draw_per_file(ordered, files, per_file):
    # Take per_file rows from every file, half of them control. A file short of lines in one
    # class gives those rows to its other class, and the short class is then made up from the
    # other files, one more per file each pass, so that the draw stays half control.
    picked = {"control": [], "datapath": []}
    for path in sorted(files):
        wanted = {"control": per_file // 2, "datapath": per_file - per_file // 2}
        own = {line_class: [c for c in ordered[line_class] if c["file"] == path] for line_class in wanted}
        for line_class, other in (("control", "datapath"), ("datapath", "control")):
            short = wanted[line_class] - len(own[line_class])
            if short > 0:
                print(f"draw: {path} has {len(own[line_class])} {line_class} lines, "
                      f"{short} more {other} row(s) taken")
                wanted[line_class] -= short
                wanted[other] += short
        for line_class in wanted:
            taken = own[line_class][:wanted[line_class]]
            if len(taken) < wanted[line_class]:
                print(f"draw: {path} has only {len(taken)} {line_class} lines for {wanted[line_class]} rows")
            picked[line_class].extend(taken)

    # Level the two classes
    low, high = sorted(picked, key=lambda line_class: len(picked[line_class]))
    missing = len(picked[high]) - len(picked[low])
    if missing:
        counts = {}
        for entry in picked[low] + picked[high]:
            counts[entry["file"]] = counts.get(entry["file"], 0) + 1
        rest = [c for c in ordered[low] if c not in picked[low]]
        extra = spread(rest, missing, counts, key="file")
        print(f"draw: {len(extra)} more {low} row(s) to keep the draw half control")
        picked[low].extend(extra)
    return picked["control"] + picked["datapath"]


def changed_lines(revision, files):
    # Lines of the working tree that differ from the revision in more than white space, by file
    changed = {}
    for relative in files:
        diff = subprocess.run(["git", "diff", "-U0", "-w", revision, "--", relative], cwd=ROOT,
                              capture_output=True, text=True, check=True).stdout
        numbers = set()
        for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
            start, count = int(match.group(1)), int(match.group(2) or 1)
            numbers.update(range(start, start + count))
        changed[relative] = numbers
    return changed


def read_rows(path):
    if not path.exists():
        return []
    lines = [line for line in path.read_text().splitlines() if line.strip() and not line.startswith("#")]
    return [dict(zip(COLUMNS, line.split("\t"))) for line in lines[1:]]


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL faults into the mutant table")
    parser.add_argument("--table", type=Path, default=DEFAULT_TABLE)
    parser.add_argument("--add", action="store_true", help="append rows until each class has its share")
    parser.add_argument("--remove", metavar="ID", help="move a row that does not build or whose line is gone")
    parser.add_argument("--reason", choices=["not built", "gone"])
    parser.add_argument("--list", action="store_true", help="print the candidate counts and stop")
    parser.add_argument("--files", nargs="+", metavar="FILE",
                        help="append rows drawn from these RTL files only")
    parser.add_argument("--rows", type=int, default=10, help="rows appended with --files, half control")
    parser.add_argument("--per-file", type=int, metavar="N",
                        help="with --files, draw N rows from every named file instead of --rows in all")
    parser.add_argument("--lines", type=int, nargs="+", metavar="LINE",
                        help="with one file in --files, draw only from these line numbers")
    parser.add_argument("--changed", metavar="REV",
                        help="with --files, draw only from lines that differ from git revision REV")
    args = parser.parse_args()
    removed_path = args.table.with_name(REMOVED.name)

    # Move one row out of the table
    if args.remove:
        if not args.reason:
            sys.exit("draw: --remove needs --reason")
        text = args.table.read_text().splitlines(keepends=True)
        keep = [line for line in text if line.split("\t")[0] != args.remove]
        gone = [line for line in text if line.split("\t")[0] == args.remove]
        if len(gone) != 1:
            sys.exit(f"draw: no row {args.remove} in {args.table}")
        with open(removed_path, "a") as handle:
            if handle.tell() == 0:
                handle.write("\t".join(COLUMNS + ["reason"]) + "\n")
            handle.write(gone[0].rstrip("\n") + "\t" + args.reason + "\n")
        args.table.write_text("".join(keep))
        print(f"draw: row {args.remove} moved to {removed_path.name} ({args.reason})")
        return

    # Gather candidate lines
    found = candidates()
    if args.per_file and not args.files:
        sys.exit("draw: --per-file needs --files")
    wanted_files = set()
    if args.files:
        wanted_files = {f"rtl/{Path(name).name}" for name in args.files}
        unknown = wanted_files - {c["file"] for c in found}
        if unknown:
            sys.exit(f"draw: no candidate lines in {', '.join(sorted(unknown))}")
        found = [c for c in found if c["file"] in wanted_files]
    if args.lines:
        if len(wanted_files) != 1:
            sys.exit("draw: --lines needs exactly one file in --files")
        missing = sorted(set(args.lines) - {c["line"] for c in found})
        if missing:
            sys.exit(f"draw: no candidate on line(s) {', '.join(map(str, missing))}")
        found = [c for c in found if c["line"] in set(args.lines)]
    if args.changed:
        if not args.files:
            sys.exit("draw: --changed needs --files")
        changed = changed_lines(args.changed, sorted(wanted_files))
        found = [c for c in found if c["line"] in changed[c["file"]]]
        print(f"draw: {len(found)} candidate lines changed since {args.changed}")
    for unit in sorted(UNIT_TESTS):
        own = [c for c in found if c["unit"] == unit]
        control = sum(1 for c in own if c["class"] == "control")
        print(f"draw: {unit:9s} {control:4d} control {len(own) - control:4d} datapath lines")
    print(f"draw: {len(found)} candidate lines")
    if args.list:
        return

    # Refuse to redraw an existing table
    rows = read_rows(args.table)
    if rows and not args.add and not args.files:
        sys.exit(f"draw: {args.table} already holds {len(rows)} rows, use --add to append")
    used = {(r["file"], r["old"]) for r in rows + read_rows(removed_path)}
    found = [c for c in found if (c["file"], c["old"]) not in used]

    # Draw each class with shuf from the fixed source
    keyed = {f"{c['file']}:{c['line']}": c for c in found}
    new_rows = []
    with tempfile.TemporaryDirectory() as scratch:
        source = random_source(scratch)

        # Draw a fixed number from each named file
        if args.per_file:
            ordered = {}
            for line_class in ("control", "datapath"):
                keys = [k for k, c in keyed.items() if c["class"] == line_class]
                ordered[line_class] = [keyed[k] for k in shuffle(keys, source)] if keys else []
            new_rows = draw_per_file(ordered, wanted_files, args.per_file)
        for line_class in ("control", "datapath") if not args.per_file else ():
            have = sum(1 for r in rows if r["class"] == line_class)
            wanted = max(0, PER_CLASS - have)
            keys = [k for k, c in keyed.items() if c["class"] == line_class]
            ordered = [keyed[k] for k in shuffle(keys, source)] if keys else []
            counts = {}
            for r in rows:
                if r["class"] == line_class:
                    counts[r["unit"]] = counts.get(r["unit"], 0) + 1

            # Draw a fixed number from the named files alone
            if args.files:
                wanted = args.rows // 2 if line_class == "control" else args.rows - args.rows // 2
                counts = {}
            picked = spread(ordered, wanted, counts)
            if len(picked) < wanted:
                print(f"draw: only {len(picked)} {line_class} lines for {wanted} rows")
            new_rows.extend(picked)

    # Append the new rows
    next_id = max((int(r["id"]) for r in rows + read_rows(removed_path)), default=0) + 1
    new_rows.sort(key=lambda c: (c["unit"], c["file"], c["line"]))
    with open(args.table, "a") as handle:
        if handle.tell() == 0:
            handle.write(TITLE)
            handle.write("\t".join(COLUMNS) + "\n")
        for entry in new_rows:
            operator, new = pick_fault(entry)
            row = [str(next_id), entry["unit"], entry["file"], str(entry["line"]), entry["class"],
                   operator, entry["old"], new, entry["test"]]
            handle.write("\t".join(row) + "\n")
            print(f"draw: {next_id:3d} {entry['file']}:{entry['line']} {entry['class']} {operator}")
            next_id += 1
    print(f"draw: {len(new_rows)} rows written to {args.table}")


if __name__ == "__main__":
    main()
