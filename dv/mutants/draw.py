#!/usr/bin/env python3
# Mutant line draw

import argparse
import hashlib
import re
import subprocess
import sys
import tempfile

import table

TOKEN = re.compile(r"""
  (?P<space>\s+)
| (?P<string>"(?:[^"\\]|\\.)*")
| (?P<number>(?:\d[\d_]*)?\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ?_]+|'[01xXzZ](?![\w'])|\d[\d_]*)
| (?P<ident>[A-Za-z_$`][\w$]*)
| (?P<op><<<=|>>>=|===|!==|<<<|>>>|\|->|\|=>|<->|->|<<=|>>=|<=|>=|==|!=|&&|\|\||<<|>>|\*\*
       |\+\+|--|\+=|-=|\*=|/=|%=|&=|\|=|\^=|\+:|-:|::|~&|~\||~\^|\^~|'\{|'\(
       |[-+*/%<>=!~&|^?:;,.\#@(){}\[\]'])
""", re.X)

OPEN = {"(", "[", "{", "'{", "'("}
CLOSE = {")", "]", "}"}
ASSIGN_OPS = {"=", "<=", "+=", "-=", "*=", "/=", "%=", "&=", "|=", "^=", "<<=", ">>=", "<<<=",
              ">>>="}
COMPARE = {"<", "<=", ">", ">="}
EQUALITY = {"==", "!=", "===", "!=="}
KEYWORDS = {"if", "else", "begin", "end", "return", "case", "casez", "casex", "unique",
            "unique0", "priority", "endcase", "assign", "for", "while", "default", "posedge",
            "negedge", "or", "and", "not", "inside", "genvar", "int", "automatic"}
DECLARATIONS = {"logic", "wire", "reg", "bit", "int", "integer", "byte", "shortint", "longint",
                "genvar", "input", "output", "inout", "typedef", "localparam", "parameter",
                "enum", "struct", "union", "import", "export", "module", "endmodule",
                "function", "endfunction", "task", "endtask", "package", "endpackage",
                "always_ff", "always_comb", "always_latch", "always", "initial", "final",
                "generate", "endgenerate", "const", "var", "static", "automatic", "signed",
                "unsigned", "interface", "endinterface", "modport"}
SYSTEM_TASKS = {"$error", "$fatal", "$warning", "$info", "$display", "$write", "$finish",
                "$stop"}

# Parts of a register or signal name that mark control state
CONTROL_WORDS = {
    "valid", "ready", "en", "ena", "enable", "state", "mode", "phase", "cnt", "count",
    "countdown", "counter", "idx", "index", "ptr", "first", "last", "start", "done", "busy",
    "flag", "lock", "locked", "rst", "reset", "take", "take7", "load", "clear", "clr", "flush",
    "sel", "stall", "full", "empty", "req", "ack", "go", "stop", "step", "emit", "consume",
    "delete", "insert", "filler", "jump", "iter", "age", "run", "pending", "up", "cut", "drop",
    "fail", "armed", "refused", "switch", "commit", "hold", "active", "restart", "wr", "rd",
    "sym", "sb", "cw", "lane", "stage", "open", "accept", "pend", "shift", "bank",
    "slot", "held", "is", "send", "end", "hit", "seen", "ll", "pipe", "timer", "wait",
}
NAME_SUFFIXES = {"q", "d", "o", "i", "n", "ni", "no"}

OPERATORS = ["invert_condition", "drop_negation", "equality_swap", "relation_boundary",
             "logic_swap", "arith_swap", "bitwise_swap", "xor_to_or", "ternary_swap",
             "drop_term", "constant_step", "index_step", "reset_value"]


class Token:
    def __init__(self, kind, text, start, end):
        self.kind, self.text, self.start, self.end = kind, text, start, end
        self.depth = 0
        self.in_select = False


def tokenize(text):
    tokens, position = [], 0
    while position < len(text):
        match = TOKEN.match(text, position)
        if not match:
            tokens.append(Token("op", text[position], position, position + 1))
            position += 1
            continue
        if match.lastgroup != "space":
            kind = match.lastgroup
            tokens.append(Token(kind, match.group().replace("\n", ""), match.start(), match.end()))
        position = match.end()
    return tokens


def strip_comments(lines):
    """Code text of each line, with comments blanked and strings kept."""
    out, in_block = [], False
    for line in lines:
        code, index = [], 0
        while index < len(line):
            if in_block:
                close = line.find("*/", index)
                if close < 0:
                    index = len(line)
                else:
                    in_block, index = False, close + 2
                continue
            char = line[index]
            if char == '"':
                close = index + 1
                while close < len(line) and line[close] != '"':
                    close += 2 if line[close] == "\\" else 1
                code.append(line[index:close + 1])
                index = close + 1
            elif line.startswith("//", index):
                break
            elif line.startswith("/*", index):
                in_block, index = True, index + 2
            else:
                code.append(char)
                index += 1
        out.append("".join(code).rstrip())
    return out


def operand_end(token):
    if token is None:
        return False
    if token.kind in ("number", "string"):
        return True
    if token.kind == "ident":
        return token.text not in KEYWORDS
    return token.text in CLOSE


def matching(tokens, index):
    """Index of the bracket closing tokens[index], or None if it closes on a later line."""
    depth = 0
    for scan in range(index, len(tokens)):
        if tokens[scan].text in OPEN:
            depth += 1
        elif tokens[scan].text in CLOSE:
            depth -= 1
            if depth == 0:
                return scan
    return None


class Line:
    """One candidate line: its regions of expression tokens and how it reads."""

    def __init__(self, number, text, tokens):
        self.number, self.text, self.tokens = number, text, tokens
        self.regions = []
        self.condition = None
        self.lhs = ""
        self.reset = False
        self.statement_kind = None
        self.complete = True

    def region_tokens(self):
        for first, last in self.regions:
            for index in range(first, last):
                yield index, self.tokens[index]


def statement(line, tokens, start):
    """Fill the regions of the statement that begins at tokens[start]."""
    index = start
    while index < len(tokens):
        token = tokens[index]
        text = token.text
        if text in ("end", "else", "endcase", "endfunction", "endgenerate"):
            index += 1
        elif text == "begin":
            index += 3 if index + 1 < len(tokens) and tokens[index + 1].text == ":" else 1
        elif text == "default" and index + 1 < len(tokens) and tokens[index + 1].text == ":":
            index += 2
        elif text in ("if", "while") and index + 1 < len(tokens) and tokens[index + 1].text == "(":
            close = matching(tokens, index + 1)
            if close is None:
                line.regions.append((index + 2, len(tokens)))
                line.complete = False
                line.statement_kind = "control"
                return
            line.regions.append((index + 2, close))
            line.condition = (index + 2, close)
            line.statement_kind = "control"
            index = close + 1
        elif text == "for" and index + 1 < len(tokens) and tokens[index + 1].text == "(":
            close = matching(tokens, index + 1)
            if close is None:
                return
            line.regions.append((index + 2, close))
            line.statement_kind = line.statement_kind or "data"
            index = close + 1
        elif text in ("case", "casez", "casex", "unique", "unique0", "priority"):
            return
        elif text == "return":
            line.regions.append((index + 1, end_of_statement(tokens, index + 1, line)))
            line.statement_kind = line.statement_kind or "data"
            return
        elif text == "assign":
            index += 1
        elif text.startswith("$") or text in DECLARATIONS:
            return
        else:
            operator = None
            for scan in range(index, len(tokens)):
                probe = tokens[scan]
                if probe.depth == tokens[index].depth and probe.text in ASSIGN_OPS:
                    operator = scan
                    break
                if probe.depth == tokens[index].depth and probe.text in (";", "?"):
                    break
                if probe.depth == tokens[index].depth and probe.text == ":":
                    operator = ("label", scan)
                    break
            if isinstance(operator, tuple):
                index = operator[1] + 1
                continue
            if operator is None:
                return
            names = [token.text for token in tokens[index:operator] if token.kind == "ident"]
            line.lhs = names[0] if names else ""
            line.regions.append((operator + 1, end_of_statement(tokens, operator + 1, line)))
            return


def end_of_statement(tokens, start, line):
    for scan in range(start, len(tokens)):
        if tokens[scan].text == ";" and tokens[scan].depth == tokens[start - 1].depth:
            return scan
    line.complete = False
    return len(tokens)


def name_is_control(name):
    parts = [part for part in name.lower().split("_") if part]
    while parts and parts[-1] in NAME_SUFFIXES:
        parts.pop()
    return any(part in CONTROL_WORDS for part in parts)


def scan_file(path):
    """Candidate lines of one source file, each with its operators and kind."""
    raw = path.read_text().splitlines()
    code = strip_comments(raw)
    candidates = []
    conditional = 0
    stack = []            # open brackets, each marked as expression or not
    blocks = []           # begin/end nesting, each marked as reset branch or not
    reset_next = False
    in_header = False
    carried_kind = None
    continued = False

    for number, text in enumerate(code, start=1):
        stripped = text.strip()
        if not stripped:
            continue
        if stripped.startswith(("`ifdef", "`ifndef")):
            conditional += 1
            continue
        if stripped.startswith("`endif"):
            conditional -= 1
            continue
        if stripped.startswith(("`else", "`elsif", "`define", "`include", "`timescale")):
            continue
        tokens = tokenize(text)
        if not tokens:
            continue

        # Give every token its bracket depth, carried over from earlier lines
        carried = list(stack)
        depth = len(carried)
        for token in tokens:
            if token.text in CLOSE:
                depth -= 1
            token.depth = depth
            if token.text in OPEN:
                depth += 1
        select_depths = []
        for token in tokens:
            if token.text in CLOSE and select_depths and select_depths[-1] == token.depth:
                select_depths.pop()
            token.in_select = bool(select_depths)
            if token.text == "[":
                select_depths.append(token.depth)

        first = tokens[0].text
        skip_line = (conditional > 0 or first.startswith("`") or first.startswith(".")
                     or in_header or first in ("module", "package", "interface")
                     or any(token.text in SYSTEM_TASKS for token in tokens))
        if carried and carried[-1] != "expr":
            skip_line = True
        declaration = (not carried and not continued and
                       (first in DECLARATIONS or is_declaration(tokens)))
        expression_line = not skip_line and not declaration
        if first == "module":
            in_header = True

        # Track the brackets and the begin/end nesting
        reset_branch = any(blocks) or reset_next
        reset_here = reset_test = False
        for index, token in enumerate(tokens):
            if token.text in OPEN:
                stack.append("expr" if expression_line else "skip")
            elif token.text in CLOSE and stack:
                stack.pop()
            elif token.text == "begin":
                blocks.append(reset_here or (bool(blocks) and blocks[-1]))
                reset_here = False
            elif token.text == "end" and blocks:
                blocks.pop()
            elif token.text == "if" and is_reset_test(tokens[index + 1:index + 5]):
                reset_here = reset_test = True
        if in_header and tokens[-1].text == ";" and not stack and first != "import":
            in_header = False
        if reset_here:
            reset_next = True
        if reset_test:
            reset_branch = False
            expression_line = False
        elif reset_next and expression_line and any(t.text in ASSIGN_OPS for t in tokens):
            reset_next = False
        if not expression_line:
            continued = False
            carried_kind = None
            continue

        line = Line(number, raw[number - 1], tokens)
        if carried or continued:
            close = next((i for i, t in enumerate(tokens) if t.depth < len(carried)), len(tokens))
            end = next((i for i, t in enumerate(tokens) if t.text == ";" and t.depth == 0), close)
            line.regions.append((0, min(close, end)))
            line.statement_kind = carried_kind
        else:
            statement(line, tokens, 0)
            line.reset = reset_branch and not line.condition

        last = tokens[-1]
        continued = bool(stack) or (line.regions and not line.complete) or (
            last.text not in (";", "begin", "end", ")", ":") and last.kind == "op"
            and last.text not in CLOSE)
        kind = line_kind(line)
        carried_kind = kind if continued else None
        if not line.regions:
            continue
        if next_line_raises(code, number) or body_only_checks(code, number):
            continue
        mutations = mutate(line)
        if mutations:
            candidates.append((line, kind, mutations))
    return candidates


def is_reset_test(tokens):
    texts = [token.text for token in tokens]
    return (len(texts) == 4 and texts[0] == "(" and texts[1] in ("!", "~")
            and texts[2].startswith("rst") and texts[3] == ")")


def is_declaration(tokens):
    texts = [token.text for token in tokens]
    kinds = [token.kind for token in tokens]
    index = 0
    if len(texts) > 2 and texts[1] == "::":
        index = 2
    if (len(texts) > index + 2 and kinds[index] == "ident" and texts[index] not in KEYWORDS
            and kinds[index + 1] == "ident" and texts[index + 1] not in KEYWORDS
            and texts[index + 2] in (";", "[", "=", ",", "(")):
        return True
    return len(texts) > 1 and kinds[0] == "ident" and texts[1] == "#"


def next_line_raises(code, number):
    for text in code[number:number + 2]:
        if any(task in text for task in ("$error", "$fatal")):
            return True
    return False


def body_only_checks(code, number):
    """True for a generate branch that holds nothing but assertions."""
    if not re.search(r"\bif\b.*\bbegin\b", code[number - 1]):
        return False
    parens = 0
    for text in code[number:]:
        stripped = text.strip()
        if not stripped:
            continue
        if parens == 0 and stripped.split()[0] == "end":
            return True
        if parens == 0 and not stripped.startswith(("`", "$")):
            return False
        parens += stripped.count("(") - stripped.count(")")
    return False


def line_kind(line):
    if line.statement_kind == "control" or line.reset or line.condition:
        return "control"
    if line.lhs and name_is_control(line.lhs):
        return "control"
    if line.statement_kind:
        return line.statement_kind
    for _, token in line.region_tokens():
        if token.text in ("&&", "||") or token.text in EQUALITY:
            return "control"
    return "data"


# Operators, each applied at its first site in the line

def replace(text, start, end, new):
    return text[:start] + new + text[end:]


def binary_at(line, index):
    return operand_end(line.tokens[index - 1] if index > 0 else None) or (
        index == 0 and line.statement_kind is not None)


def first_site(line, test):
    for index, token in line.region_tokens():
        if test(index, token):
            return index, token
    return None, None


def op_invert_condition(line):
    if not line.condition:
        return None
    first, last = line.condition
    if first >= last:
        return None
    start, end = line.tokens[first].start, line.tokens[last - 1].end
    return replace(line.text, start, end, f"!({line.text[start:end]})")


def op_drop_negation(line):
    index, token = first_site(line, lambda i, t: t.text in ("!", "~") and not binary_at(line, i))
    if token is None:
        return None
    return replace(line.text, token.start, token.end, "")


def op_equality_swap(line):
    swap = {"==": "!=", "!=": "==", "===": "!==", "!==": "==="}
    _, token = first_site(line, lambda i, t: t.text in swap)
    if token is None:
        return None
    return replace(line.text, token.start, token.end, swap[token.text])


def op_relation_boundary(line):
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    _, token = first_site(line, lambda i, t: t.text in swap)
    if token is None:
        return None
    return replace(line.text, token.start, token.end, swap[token.text])


def op_logic_swap(line):
    swap = {"&&": "||", "||": "&&"}
    _, token = first_site(line, lambda i, t: t.text in swap)
    if token is None:
        return None
    return replace(line.text, token.start, token.end, swap[token.text])


def op_arith_swap(line):
    swap = {"+": "-", "-": "+"}
    _, token = first_site(line, lambda i, t: t.text in swap and binary_at(line, i)
                          and not t.in_select)
    if token is None:
        return None
    return replace(line.text, token.start, token.end, swap[token.text])


def op_bitwise_swap(line):
    swap = {"&": "|", "|": "&"}
    _, token = first_site(line, lambda i, t: t.text in swap and binary_at(line, i))
    if token is None:
        return None
    return replace(line.text, token.start, token.end, swap[token.text])


def op_xor_to_or(line):
    _, token = first_site(line, lambda i, t: t.text == "^" and binary_at(line, i))
    if token is None:
        return None
    return replace(line.text, token.start, token.end, "|")


def arm_end(tokens, start, depth, last):
    for scan in range(start, last):
        token = tokens[scan]
        if token.depth < depth or (token.depth == depth and token.text in (";", ",")):
            return scan
    return None


def op_ternary_swap(line):
    tokens = line.tokens
    for first, last in line.regions:
        for index in range(first, last):
            if tokens[index].text != "?":
                continue
            depth, nested, colon = tokens[index].depth, 0, None
            for scan in range(index + 1, last):
                token = tokens[scan]
                if token.depth < depth:
                    break
                if token.depth == depth and token.text == "?":
                    nested += 1
                elif token.depth == depth and token.text == ":":
                    if nested == 0:
                        colon = scan
                        break
                    nested -= 1
            if colon is None or colon == index + 1:
                return None
            stop = arm_end(tokens, colon + 1, depth, len(tokens))
            if stop is None and line.complete:
                stop = len(tokens)
            if stop is None or stop == colon + 1:
                return None
            true_text = line.text[tokens[index + 1].start:tokens[colon - 1].end]
            false_start, false_end = tokens[colon + 1].start, tokens[stop - 1].end
            false_text = line.text[false_start:false_end]
            text = replace(line.text, false_start, false_end, true_text)
            return replace(text, tokens[index + 1].start, tokens[colon - 1].end, false_text)
    return None


LOWER_THAN_SUM = {"+", "-", "<<", ">>", "<<<", ">>>", "<", "<=", ">", ">=", "==", "!=", "===",
                  "!==", "&", "|", "^", "~^", "^~", "&&", "||", "?", ":", ";", ",", "|->",
                  "|=>"}


def op_drop_term(line):
    tokens = line.tokens
    for index, token in line.region_tokens():
        if token.text not in ("+", "-") or not binary_at(line, index) or token.in_select:
            continue
        depth, stop = token.depth, None
        for scan in range(index + 1, len(tokens)):
            probe = tokens[scan]
            if probe.depth < depth or (probe.depth == depth and probe.text in LOWER_THAN_SUM
                                       and binary_at(line, scan)):
                stop = scan
                break
            if probe.depth == depth and probe.text in (";", ",", "?", ":"):
                stop = scan
                break
        if stop is None or stop == index + 1:
            continue
        return line.text[:tokens[index - 1].end] + line.text[tokens[stop - 1].end:]
    return None


def literal_step(text):
    """A literal one step away, or None for literals with unknown bits."""
    if text in ("'0", "'1"):
        return "'1" if text == "'0" else "'0"
    match = re.fullmatch(r"(\d*)\s*'([sS]?)([bBoOdDhH])\s*([0-9a-fA-F_]+)", text)
    if match:
        width, signed, base, digits = match.groups()
        radix = {"b": 2, "o": 8, "d": 10, "h": 16}[base.lower()]
        value = int(digits.replace("_", ""), radix)
        limit = (1 << int(width)) if width else None
        step = value + 1 if limit is None or value + 1 < limit else value - 1
        formatted = {2: "b", 8: "o", 10: "d", 16: "x"}[radix]
        digits_new = format(step, formatted)
        if radix != 10:
            digits_new = digits_new.zfill(len(digits.replace("_", "")))
        if base.isupper() or (radix == 16 and digits.isupper()):
            digits_new = digits_new.upper()
        return f"{width}'{signed}{base}{digits_new}"
    if re.fullmatch(r"\d[\d_]*", text):
        return str(int(text.replace("_", "")) + 1)
    return None


def op_constant_step(line):
    tokens = line.tokens
    for index, token in line.region_tokens():
        if token.kind != "number" or token.in_select:
            continue
        following = tokens[index + 1].text if index + 1 < len(tokens) else ""
        if following in ("'(", "{"):
            continue
        new = literal_step(token.text)
        if new is not None:
            return replace(line.text, token.start, token.end, new)
    return None


def op_index_step(line):
    tokens = line.tokens
    for index, token in line.region_tokens():
        if (token.text == "[" and index + 2 < len(tokens) and tokens[index + 1].kind == "number"
                and tokens[index + 2].text == "]"
                and re.fullmatch(r"\d+", tokens[index + 1].text)):
            value = int(tokens[index + 1].text)
            inner = tokens[index + 1]
            return replace(line.text, inner.start, inner.end, str(value + 1 if value == 0
                                                                  else value - 1))
    return None


def op_reset_value(line):
    if not line.reset:
        return None
    numbers = [token for _, token in line.region_tokens() if token.kind == "number"]
    if len(numbers) != 1:
        return None
    token = numbers[0]
    if token.text in ("'0", "'1"):
        new = "'1" if token.text == "'0" else "'0"
    else:
        match = re.fullmatch(r"(\d*)\s*'[sS]?[bBoOdDhH]\s*([0-9a-fA-F_]+)", token.text)
        if match:
            zero = int(match.group(2).replace("_", ""), 16) == 0
            new = (f"{match.group(1)}'b1" if match.group(1) == "1" else "'1") if zero else "'0"
        elif re.fullmatch(r"\d+", token.text):
            new = "1" if int(token.text) == 0 else "0"
        else:
            return None
    return replace(line.text, token.start, token.end, new)


def mutate(line):
    """Every operator that applies to the line, with the line it makes."""
    found = {}
    names = ["reset_value"] if line.reset else OPERATORS[:-1]
    for name in names:
        new = globals()[f"op_{name}"](line)
        if new is not None and new.strip() != line.text.strip():
            found[name] = new
    return found


# Draw

def random_bytes(seed):
    return hashlib.shake_256(seed.encode()).digest(1 << 16)


def shuf(pool, count, seed):
    """Pick count entries of pool with shuf, fed by a byte stream made from seed."""
    with tempfile.NamedTemporaryFile() as source, tempfile.NamedTemporaryFile("w") as entries:
        source.write(random_bytes(seed))
        source.flush()
        entries.write("".join(f"{entry}\n" for entry in pool))
        entries.flush()
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source.name}",
                                 entries.name], check=True, capture_output=True, text=True)
    return result.stdout.split()


def candidates_of(unit):
    found = []
    for name in table.unit_files(unit):
        path = table.ROOT / name
        if not path.exists():
            continue
        for line, kind, mutations in scan_file(path):
            found.append((name, line, kind, mutations))
    return found


def draw_unit(unit, rows, next_id):
    taken = {(row["file"], row["old"]) for row in rows}
    have = {kind: sum(1 for row in rows if row["unit"] == unit.name and row["kind"] == kind)
            for kind in ("control", "data")}
    found = candidates_of(unit.name)
    print(f"draw: {unit.name}: {len(found)} candidate lines in "
          f"{len(table.unit_files(unit.name))} files", flush=True)
    added = []
    for kind, share in (("control", unit.control), ("data", unit.data)):
        want = share - have[kind]
        if want <= 0:
            continue
        pool = {f"{name}:{line.number}": (name, line, mutations)
                for name, line, found_kind, mutations in found
                if found_kind == kind and (name, line.text.strip()) not in taken}
        seed = f"quince-phy mutants {unit.name} {kind} M{next_id:02d}"
        picked = shuf(list(pool), want, seed)
        if len(picked) < want:
            print(f"draw: {unit.name}: only {len(picked)} {kind} lines for a share of {want}")
        for key in sorted(picked, key=lambda k: (k.split(":")[0], int(k.split(":")[1]))):
            name, line, mutations = pool[key]
            operators = sorted(mutations, key=OPERATORS.index)
            digest = hashlib.sha256(f"{seed} {key}".encode()).digest()
            operator = operators[int.from_bytes(digest[:4], "big") % len(operators)]
            resets = line.reset or re.search(r"\brst_\w*", line.text) is not None
            row = {"id": f"M{next_id:02d}", "unit": unit.name, "file": name,
                   "line": str(line.number), "kind": kind, "operator": operator,
                   "old": line.text.strip(), "new": mutations[operator].strip(),
                   "test": unit.test(resets), "status": "drawn"}
            added.append(row)
            print(f"draw: {row['id']} {name}:{line.number} {kind} {operator}", flush=True)
            next_id += 1
    return added, next_id


def remove(rows, ids, reason):
    """Let rows leave the table, each only for a line gone or a failed build."""
    left = table.read_left()
    kept = []
    for row in rows:
        if row["id"] not in ids:
            kept.append(row)
            continue
        number, note = table.locate(row)
        if reason is None and number is not None:
            print(f"draw: {row['id']} keeps its line ({note}); a row leaves only if its line "
                  f"is gone or it does not build")
            return 1
        why = note if reason is None else reason
        left.append(f"# left {row['id']} {row['unit']} {row['file']}:{row['line']} {why}")
        print(f"draw: {row['id']} leaves the table ({why})")
    table.write_table(kept, left=left)
    return 0


def check(rows):
    gone = 0
    for row in rows:
        number, note = table.locate(row)
        if number is None:
            gone += 1
        if note != "ok":
            print(f"check: {row['id']} {row['file']}:{row['line']} {note}")
    print(f"check: {len(rows)} rows, {gone} with their line gone")
    return 1 if gone else 0


def main():
    parser = argparse.ArgumentParser(description="Draw mutant lines into dv/mutants/mutants.csv")
    action = parser.add_mutually_exclusive_group(required=True)
    action.add_argument("--init", action="store_true", help="first draw over every unit")
    action.add_argument("--add", nargs="+", metavar="UNIT", help="fill a unit's share again")
    action.add_argument("--check", action="store_true", help="compare rows with the sources")
    action.add_argument("--list", metavar="UNIT", help="print a unit's candidate lines")
    action.add_argument("--remove", nargs="+", metavar="ID", help="let rows leave the table")
    parser.add_argument("--does-not-build", action="store_true",
                        help="with --remove, for rows whose mutant fails to build")
    opts = parser.parse_args()

    units = table.load_units()
    rows = table.read_table()

    if opts.check:
        return check(rows)

    if opts.remove:
        return remove(rows, set(opts.remove), "does not build" if opts.does_not_build else None)

    if opts.list:
        for name, line, kind, mutations in candidates_of(opts.list):
            print(f"{name}:{line.number} {kind:7} {','.join(mutations)}  {line.text.strip()}")
        return 0

    if opts.init and rows:
        print("draw: the table exists; later draws only add rows (use --add)")
        return 1
    selected = list(units) if opts.init else opts.add
    unknown = [name for name in selected if name not in units]
    if unknown:
        print(f"draw: unknown units {' '.join(unknown)}")
        return 1
    next_id = table.next_id(rows)
    for name in selected:
        added, next_id = draw_unit(units[name], rows, next_id)
        rows += added
    table.write_table(rows)
    print(f"draw: {len(rows)} rows in {table.TABLE.relative_to(table.ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
