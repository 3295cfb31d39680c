#!/usr/bin/env python3
import argparse
import re
import subprocess
import sys
from dataclasses import dataclass
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
TABLE = HERE / "mutants.rst"
RANDOM_SOURCE = HERE / "random_source.bin"

TOTAL = 30
CONTROL_TOTAL = 15

OUTPUT_TEST = "dv/tests/test_output_unit.py::test_output_unit[max]"
LINK_TEST = "dv/tests/test_link_unit.py::test_link_ingress"
SYNC_TEST = "dv/tests/test_link_unit.py::test_trigger_sync"
FILTER_TEST = "dv/tests/test_filter_pipe.py::test_filter_pipe[10-9]"
REGS_TEST = "dv/tests/test_top_registers.py::test_register_map"
TOP_TEST = "dv/tests/test_top_builds.py::test_random_traffic[smallest]"

# unit, its own test
UNITS = {
    "sch_event_builder": "dv/tests/test_builder_unit.py::test_builder_unit[5]",
    "sch_scheduler": "dv/tests/test_scheduler_unit.py::test_scheduler",
    "sch_feeder": "dv/tests/test_scheduler_unit.py::test_feeder",
    "sch_packer": OUTPUT_TEST,
    "sch_out_arbiter": OUTPUT_TEST,
    "sch_out_buffer": OUTPUT_TEST,
    "sch_raw_credit": OUTPUT_TEST,
    "sch_link_ingress": LINK_TEST,
    "sch_trigger_sync": SYNC_TEST,
    "sch_accept_queue": SYNC_TEST,
    "sch_filter_pipe": FILTER_TEST,
    "sch_filter_mac": FILTER_TEST,
    "sch_filter_sum": FILTER_TEST,
    "sch_filter_phase": FILTER_TEST,
    "sch_filter_energy": FILTER_TEST,
    "sch_filter_quality": FILTER_TEST,
    "sch_recip": FILTER_TEST,
    "sch_recip_table": FILTER_TEST,
    "sch_regs": REGS_TEST,
    "sch_coef_store": TOP_TEST,
    "sch_top": TOP_TEST,
}

# the jet trigger processor's units, its own table
JTP_FRONT_TEST = "dv/jtp/tests/test_jtp_front_unit.py::test_jtp_timing[16]"
JTP_PROC_TEST = "dv/jtp/tests/test_jtp_proc_unit.py::test_proc_chain[16-6]"
JTP_UNITS = {
    "sch_jtp_link_ingress": "dv/jtp/tests/test_jtp_front_unit.py::test_jtp_link_ingress[5]",
    "sch_jtp_timing": JTP_FRONT_TEST,
    "sch_jtp_accept_queue": JTP_FRONT_TEST,
    "sch_jtp_tower_prep": JTP_PROC_TEST,
    "sch_jtp_window": JTP_PROC_TEST,
    "sch_jtp_sorter": JTP_PROC_TEST,
    "sch_jtp_merge": JTP_PROC_TEST,
    "sch_jtp_record": JTP_PROC_TEST,
    "sch_jtp_readout": "dv/jtp/tests/test_jtp_readout_unit.py::test_jtp_readout_unit",
    "sch_jtp_regs": "dv/jtp/tests/test_jtp_regs_unit.py::test_jtp_regs_unit",
    "sch_jtp_top": "dv/jtp/tests/test_jtp_top_random.py::test_random[l8_k4]",
}

BLOCKS = {
    "rod": {"rtl": "rtl", "table": TABLE, "units": UNITS, "prefix": "M"},
    "jtp": {"rtl": "rtl/jtp", "table": ROOT / "dv" / "jtp" / "mutants.rst", "units": JTP_UNITS, "prefix": "J"},
}

OPERATORS = ["relational", "arithmetic", "logical", "invert", "constant", "drop"]

COLUMNS = ["Id", "Unit", "File", "Line", "Old text", "New text", "Class", "Test", "Result"]

CONTROL_NAMES = re.compile(
    r"state|valid|ready|ptr|pointer|addr|count|cnt|credit|deficit|occup|level|score|busy|full|empty"
    r"|grant|pick|pop|push|head|tail|slot|live|active|enable|armed|done|last|first|pending|free"
    r"|round|candidate|quarantin|join|stuck|expired|lost|wait|stall|hold|claim|reserve|run|left"
    r"|lock|turn|mask|clean|irregular|missing|mismatch|error|strobe|accept|req|start|copy|load"
    r"|ship|drop|flush|select|sel\b|we\b|en\b|_en|write|read(?!_data)|wr_|rd_|feeder|open|rich"
    r"|onehot|upper|weight|refill|fill|need|room|hit|match|owner|step|bank|swap|events|xings"
)

DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|byte|int|integer|shortint|longint|genvar|typedef|localparam|parameter"
    r"|input|output|inout|import|export|module|endmodule|package|endpackage|function|endfunction"
    r"|task|endtask|interface|endinterface|struct|union|enum|automatic|static|const|var)\b"
)
TYPED_DECLARATION = re.compile(r"^[A-Za-z_]\w*(::\w+)?(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*(\s*\[[^\]]*\])*\s*;$")
SKIPPED_START = re.compile(
    r"^(begin|end\b(?!\s+else\s+if\b)|else\s*begin|else$|endcase|always_ff|always_comb|always_latch|always\b|initial"
    r"|final|for\s*\(|foreach|while|repeat|case\s*\(|unique\s+case|priority\s+case|casez|casex"
    r"|unique0|generate|endgenerate|default\s*:\s*begin|\$|`|/\*|\*)"
)
ASSERTION = re.compile(r"\b(assert|assume|cover|restrict)\s+(property|final|\()|\bproperty\b|\bsequence\b")
GENERATE_IF = re.compile(r"^if\s*\(.*\)\s*begin\s*:\s*\w+$")
RESET_CONDITION = re.compile(r"^if\s*\(\s*!\s*rst_ni\s*\)")
INSTANCE_PORT = re.compile(r"^\.\w+\s*\(")
INSTANCE_HEADER = re.compile(
    r"^(?!(if|else|for|case|assign|return|begin|end|unique|priority|while|always\w*)\b)"
    r"([A-Za-z_]\w*\s*#\s*\(|[A-Za-z_]\w*\s+[A-Za-z_]\w*\s*\(|\)\s*[A-Za-z_]\w*\s*\(|\);?$)"
)

TOKEN = re.compile(
    r"""(?P<ws>\s+)
    |(?P<number>\d+'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_]+|'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_]+|'[01xXzZ]\b|\d[\d_]*)
    |(?P<ident>[A-Za-z_$][\w$]*)
    |(?P<op><<<|>>>|===|!==|==\?|!=\?|\|->|\|=>|<<|>>|<=|>=|==|!=|&&|\|\||->|\+:|-:|::|\+\+|--|\+=|-=|~&|~\||~\^|\^~|[-+*/%<>!~&|^?:;,.=(){}\[\]'#@])
    |(?P<other>.)""",
    re.VERBOSE,
)


@dataclass
class Token:
    kind: str
    text: str
    start: int
    end: int
    bracket: int = 0
    in_cast: bool = False


@dataclass
class Mutant:
    ident: str
    unit: str
    file: str
    line: int
    old: str
    new: str
    kind: str
    test: str
    result: str = "not run"
    operator: str = ""


def tokenize(code):
    tokens = [
        Token(match.lastgroup, match.group(), match.start(), match.end())
        for match in TOKEN.finditer(code)
        if match.lastgroup != "ws"
    ]

    # bracket depth, and the width of a cast such as (W + 1)'(x)
    depth = 0
    stack = []
    for index, token in enumerate(tokens):
        if token.text == "[":
            depth += 1
        token.bracket = depth
        if token.text == "]":
            depth = max(depth - 1, 0)
        if token.text == "(":
            stack.append(index)
        elif token.text == ")" and stack:
            opener = stack.pop()
            if index + 1 < len(tokens) and tokens[index + 1].text == "'":
                for inner in tokens[opener : index + 1]:
                    inner.in_cast = True
    for index, token in enumerate(tokens):
        if token.kind in ("number", "ident") and index + 1 < len(tokens) and tokens[index + 1].text == "'":
            token.in_cast = True
    return tokens


def matching(tokens, index):
    opener = tokens[index].text
    closer = {"(": ")", "[": "]", "{": "}"}[opener]
    depth = 0
    for position in range(index, len(tokens)):
        if tokens[position].text == opener:
            depth += 1
        elif tokens[position].text == closer:
            depth -= 1
            if depth == 0:
                return position
    return None


def matching_back(tokens, index):
    closer = tokens[index].text
    opener = {")": "(", "]": "[", "}": "{"}[closer]
    depth = 0
    for position in range(index, -1, -1):
        if tokens[position].text == closer:
            depth += 1
        elif tokens[position].text == opener:
            depth -= 1
            if depth == 0:
                return position
    return None


def operand_end(token):
    return token.kind in ("ident", "number") or token.text in (")", "]", "}")


def primary_end(tokens, index):
    """Index of the last token of the operand that starts at index, or None."""
    while index < len(tokens) and tokens[index].text in ("!", "~"):
        index += 1
    if index >= len(tokens):
        return None
    token = tokens[index]
    if token.text in ("(", "{"):
        end = matching(tokens, index)
    elif token.kind == "number":
        end = index
    elif token.kind == "ident":
        end = index
        while end + 1 < len(tokens):
            follower = tokens[end + 1]
            if follower.text in (".", "::") and end + 2 < len(tokens) and tokens[end + 2].kind == "ident":
                end += 2
            elif follower.text in ("[", "("):
                end = matching(tokens, end + 1)
                if end is None:
                    return None
            elif follower.text == "'" and end + 2 < len(tokens) and tokens[end + 2].text == "(":
                end = matching(tokens, end + 2)
                if end is None:
                    return None
            else:
                break
    else:
        return None
    return end


def primary_start(tokens, index):
    """Index of the first token of the operand that ends at index, or None."""
    token = tokens[index]
    if token.text in (")", "}", "]"):
        start = matching_back(tokens, index)
        if start is None:
            return None
        if token.text == "}" or token.text == ")":
            if start > 0 and tokens[start - 1].text == "'":
                start -= 1
                if start > 0 and (operand_end(tokens[start - 1])):
                    start = primary_start(tokens, start - 1)
                return start
            if token.text == ")" and start > 0 and tokens[start - 1].kind == "ident":
                return primary_start(tokens, start - 1)
            return start
        return primary_start(tokens, start - 1) if start > 0 else None
    if token.kind == "number":
        return index
    if token.kind == "ident":
        start = index
        while start >= 2 and tokens[start - 1].text in (".", "::"):
            previous = start - 2
            if tokens[previous].kind == "ident":
                start = previous
            elif tokens[previous].text == "]":
                start = primary_start(tokens, previous)
                if start is None:
                    return None
            else:
                break
        return start
    return None


def assignment_split(tokens, continuation):
    """Index of the assignment token of a statement that starts on this line."""
    if continuation or not tokens:
        return None
    start = 1 if tokens[0].text == "assign" else 0
    position = start
    while position < len(tokens):
        token = tokens[position]
        if token.text in ("<=", "="):
            return position if position > start else None
        if token.kind == "ident" or token.text in (".", "::"):
            position += 1
        elif token.text in ("[", "{"):
            end = matching(tokens, position)
            if end is None:
                return None
            position = end + 1
        else:
            return None
    return None


def case_split(tokens):
    """Index of the colon of a case item label, or None."""
    if len(tokens) < 3 or tokens[0].text in ("if", "else", "assign"):
        return None
    for position, token in enumerate(tokens):
        if token.text == ":" and token.bracket == 0:
            before = tokens[:position]
            if all(item.kind in ("ident", "number") or item.text in (",", "::", ".") for item in before):
                return position
            return None
        if token.text in ("?", "(", "=", "<="):
            return None
    return None


def sites(code, tokens, first):
    """Every (operator, start, end, replacement) on the line, from token index first on."""
    found = {name: [] for name in OPERATORS}
    usable = [index for index in range(first, len(tokens)) if tokens[index].bracket == 0 and not tokens[index].in_cast]

    for index in usable:
        token = tokens[index]
        text = token.text
        previous = tokens[index - 1] if index > 0 else None
        binary = previous is not None and operand_end(previous)

        # relational swap
        swap = {"==": "!=", "!=": "==", "<": "<=", "<=": "<", ">": ">=", ">=": ">"}
        if text in swap and binary:
            found["relational"].append((token.start, token.end, swap[text]))

        # arithmetic swap
        if text in ("+", "-") and binary:
            found["arithmetic"].append((token.start, token.end, "-" if text == "+" else "+"))

        # logical and bitwise swap
        swap = {"&&": "||", "||": "&&", "&": "|", "|": "&"}
        if text in swap and binary:
            found["logical"].append((token.start, token.end, swap[text]))

        # condition inversion of a ternary
        if text == "?" and binary:
            start = primary_start(tokens, index - 1)
            if start is not None and start >= first:
                found["invert"].append((tokens[start].start, tokens[start].start, "!"))

        # constant change
        if token.kind == "number":
            replacement = changed_constant(text)
            if replacement is not None:
                found["constant"].append((token.start, token.end, replacement))

        # drop the right-hand term of a binary operator
        if text in ("&&", "||", "&", "|", "+", "-", "^") and binary:
            end = primary_end(tokens, index + 1)
            if end is not None and tokens[end].bracket == 0:
                follower = tokens[end + 1].text if end + 1 < len(tokens) else ";"
                if follower in (")", ";", ",", ":", "?", "&&", "||", "}", text):
                    found["drop"].append((previous.end, tokens[end].end, ""))

    # condition inversion of an if
    for index in range(first, len(tokens) - 1):
        if tokens[index].text == "if" and tokens[index + 1].text == "(":
            end = matching(tokens, index + 1)
            if end is not None:
                inner = code[tokens[index + 2].start : tokens[end].start]
                replacement = f"(!({inner}))"
                found["invert"].append((tokens[index + 1].start, tokens[end].end, replacement))
    return found


def changed_constant(text):
    if text in ("'0", "'1"):
        return "'1" if text == "'0" else "'0"
    sized = re.fullmatch(r"(\d+)'([sS]?)([bBdDhH])([0-9a-fA-F_]+)", text)
    if sized:
        width, signed, base, digits = sized.groups()
        radix = {"b": 2, "d": 10, "h": 16}[base.lower()]
        value = int(digits.replace("_", ""), radix)
        limit = 1 << int(width)
        value = value + 1 if value + 1 < limit else value - 1
        digits = {2: format(value, "b").zfill(len(digits)), 10: str(value), 16: format(value, "x")}[radix]
        return f"{width}'{signed}{base}{digits}"
    if re.fullmatch(r"\d+", text):
        return str(int(text) + 1)
    return None


def apply_site(code, site):
    start, end, replacement = site
    return code[:start] + replacement + code[end:]


def lhs_name(tokens, split):
    names = [token.text for token in tokens[:split] if token.kind == "ident" and token.bracket == 0]
    return names[-1] if names else ""


def one_bit_names(lines):
    names = set()
    for line in lines:
        match = re.match(r"^\s*(logic|bit|wire|reg)\s+([A-Za-z_]\w*(\s*,\s*[A-Za-z_]\w*)*)\s*;", line)
        if match:
            names.update(name.strip() for name in match.group(2).split(","))
    return names


@dataclass
class Candidate:
    unit: str
    file: str
    line: int
    text: str
    code: str
    kind: str
    sites: dict


def scan(unit, rtl="rtl"):
    """Candidate lines of a unit and its lines of logic."""
    path = ROOT / rtl / f"{unit}.sv"
    lines = path.read_text().splitlines()
    one_bit = one_bit_names(lines)
    candidates = []
    logic_lines = 0

    in_block_comment = False
    in_assertion = False
    in_header = False
    in_typedef = False
    excluded = []
    continuation = False
    statement_kind = "data"
    reset_depth = None
    depth = 0

    for number, raw in enumerate(lines, start=1):
        code = raw
        if in_block_comment:
            if "*/" not in code:
                continue
            code = code.split("*/", 1)[1]
            in_block_comment = False
        code = re.sub(r"/\*.*?\*/", "", code)
        if "/*" in code:
            code, _ = code.split("/*", 1)
            in_block_comment = True
        code = code.split("//", 1)[0].strip()
        if not code:
            continue

        # preprocessor regions, with no macro defined in simulation
        directive = re.match(r"^`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", code)
        if directive:
            word = directive.group(1)
            if word in ("ifdef", "ifndef"):
                excluded.append(word == "ifdef")
            elif word in ("else", "elsif") and excluded:
                excluded[-1] = not excluded[-1] if word == "else" else True
            elif word == "endif" and excluded:
                excluded.pop()
            continue
        if any(excluded):
            continue

        # module header, typedef bodies and assertions
        if re.match(r"^module\b", code):
            in_header = True
        if in_header:
            if re.search(r"\)\s*;$", code):
                in_header = False
            continue
        if re.match(r"^typedef\b", code) and not code.endswith(";"):
            in_typedef = True
        if in_typedef:
            if code.startswith("}"):
                in_typedef = False
            continue
        if ASSERTION.search(code):
            in_assertion = not code.endswith(";")
            continue
        if in_assertion:
            in_assertion = not code.endswith(";")
            continue

        if DECLARATION.match(code) or TYPED_DECLARATION.match(code) or code.startswith("$"):
            continuation = False
            continue
        if INSTANCE_PORT.match(code) or INSTANCE_HEADER.match(code):
            continuation = False
            continue
        logic_lines += 1

        # reset branch, up to the end that closes it
        opened = len(re.findall(r"\bbegin\b", code))
        closed = len(re.findall(r"\bend\b", code))
        if reset_depth is not None:
            inside_reset = depth - closed > reset_depth
            depth += opened - closed
            if inside_reset:
                continue
            reset_depth = None
        elif RESET_CONDITION.match(code):
            reset_depth = depth
            depth += opened - closed
            continue
        else:
            depth += opened - closed

        tokens = tokenize(code)
        ends = code.endswith(";") or code.endswith("begin") or code.endswith("end")
        first = 0
        split = assignment_split(tokens, continuation)
        label = None if split is not None else case_split(tokens)

        if not continuation:
            if split is not None:
                name = lhs_name(tokens, split)
                statement_kind = "control" if CONTROL_NAMES.search(name) or name in one_bit else "data"
                first = split + 1
            elif label is not None:
                rest = tokens[label + 1 :]
                inner = assignment_split(rest, False)
                if inner is not None:
                    name = lhs_name(rest, inner)
                    statement_kind = "control" if CONTROL_NAMES.search(name) or name in one_bit else "data"
                    first = label + 1 + inner + 1
                else:
                    statement_kind = "control"
                    first = label + 1
            elif re.match(r"^(end\s+)?(else\s+)?if\s*\(", code):
                statement_kind = "control"
            else:
                statement_kind = "data"
        plain = re.sub(r"^(end\s+)?else\s+", "", code)
        skip = SKIPPED_START.match(code) or GENERATE_IF.match(code) or RESET_CONDITION.match(plain)
        continuation = not ends and not code.endswith(":")
        if skip:
            continue

        found = sites(code, tokens, first)
        if any(found.values()):
            candidates.append(Candidate(unit, f"{rtl}/{unit}.sv", number, raw.strip(), code, statement_kind, found))
    return candidates, logic_lines


def allocate(total, weights):
    """Largest-remainder split of total over the weights, in key order on ties."""
    whole = sum(weights.values())
    if total <= 0 or whole == 0:
        return {key: 0 for key in weights}
    exact = {key: total * weight / whole for key, weight in weights.items()}
    share = {key: int(value) for key, value in exact.items()}
    order = sorted(weights, key=lambda key: (-(exact[key] - share[key]), list(weights).index(key)))
    for key in order[: total - sum(share.values())]:
        share[key] += 1
    return share


def balance(control_total, share, candidates):
    """Control rows of each unit, about half its share, within what its lines offer."""
    control = allocate(control_total, share)
    room = {}
    for unit, items in candidates.items():
        control_lines = sum(item.kind == "control" for item in items)
        data_lines = len(items) - control_lines
        low = max(share[unit] - data_lines, 0)
        high = min(control_lines, share[unit])
        control[unit] = min(max(control[unit], low), high)
        room[unit] = (low, high)
    order = sorted(share, key=lambda unit: -share[unit])
    while sum(control.values()) != control_total:
        step = 1 if sum(control.values()) < control_total else -1
        movable = [unit for unit in order if room[unit][0] <= control[unit] + step <= room[unit][1]]
        if not movable:
            break
        control[movable[0]] += step
    return control


def shuffled(items):
    result = subprocess.run(
        ["shuf", f"--random-source={RANDOM_SOURCE}"],
        input="\n".join(items) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.splitlines()


def literal(text):
    return f"``{text}``"


def unliteral(text):
    text = text.strip()
    if text.startswith("``") and text.endswith("``"):
        return text[2:-2]
    return text


def read_table(path=TABLE):
    """Rows of the mutant table, as Mutant objects."""
    lines = path.read_text().splitlines()
    rows = []
    cells = []
    inside = False
    for line in lines:
        if line.startswith(".. list-table:: Mutants"):
            inside = True
            continue
        if not inside:
            continue
        if line and not line.startswith(" "):
            break
        stripped = line.strip()
        if stripped.startswith("* - "):
            if cells:
                rows.append(cells)
            cells = [stripped[4:]]
        elif stripped.startswith("- ") and cells:
            cells.append(stripped[2:])
    if cells:
        rows.append(cells)
    mutants = []
    for cells in rows[1:]:
        values = [unliteral(cell) for cell in cells]
        mutants.append(
            Mutant(
                ident=values[0],
                unit=values[1],
                file=values[2],
                line=int(values[3]),
                old=values[4],
                new=values[5],
                kind=values[6],
                test=values[7],
                result=values[8],
            )
        )
    return mutants


def row_text(mutant):
    cells = [
        mutant.ident,
        mutant.unit,
        literal(mutant.file),
        str(mutant.line),
        literal(mutant.old),
        literal(mutant.new),
        mutant.kind,
        literal(mutant.test),
        mutant.result,
    ]
    text = [f"   * - {cells[0]}"]
    text += [f"     - {cell}" for cell in cells[1:]]
    return "\n".join(text)


def header_text():
    text = [f"   * - {COLUMNS[0]}"]
    text += [f"     - {cell}" for cell in COLUMNS[1:]]
    return "\n".join(text)


def write_table(mutants, path=TABLE):
    """Replace the body of the mutant table, keeping the text around it."""
    lines = path.read_text().splitlines()
    start = next(index for index, line in enumerate(lines) if line.startswith(".. list-table:: Mutants"))
    body = start + 1
    while body < len(lines) and lines[body].strip().startswith(":"):
        body += 1
    end = body
    while end < len(lines) and (not lines[end].strip() or lines[end].startswith(" ")):
        end += 1
    rows = "\n\n".join([header_text()] + [row_text(mutant) for mutant in mutants])
    tail = [""] + lines[end:] if end < len(lines) else []
    path.write_text("\n".join(lines[:body] + [""] + rows.splitlines() + tail) + "\n")


def main():
    parser = argparse.ArgumentParser(description="Draw mutant lines for the named units and add them to the table.")
    parser.add_argument("units", nargs="*", help="units whose own tests pass")
    parser.add_argument("--dry-run", action="store_true", help="print the rows without writing the table")
    parser.add_argument("--lines", action="store_true", help="print the lines of logic of every unit")
    parser.add_argument("--block", choices=sorted(BLOCKS), default="rod", help="block whose table is drawn")
    args = parser.parse_args()

    block = BLOCKS[args.block]
    units = block["units"]
    table = block["table"]
    scans = {
        unit: scan(unit, block["rtl"]) for unit in units if (ROOT / block["rtl"] / f"{unit}.sv").exists()
    }
    if args.lines:
        share = allocate(TOTAL, {unit: scans[unit][1] for unit in scans})
        for unit, (candidates, logic_lines) in scans.items():
            control = sum(candidate.kind == "control" for candidate in candidates)
            print(f"{unit:18} {logic_lines:4} lines {len(candidates):4} candidates {control:4} control "
                  f"{share[unit]:3} of {TOTAL}")
        return 0

    unknown = [unit for unit in args.units if unit not in scans]
    if unknown or not args.units:
        parser.error(f"units to draw, from: {', '.join(scans)}")

    existing = read_table(table)
    drawn_units = {mutant.unit for mutant in existing}
    taken = {(mutant.file, mutant.line) for mutant in existing}
    pending = [unit for unit in scans if unit not in drawn_units]
    pool = [unit for unit in scans if unit in args.units or unit in pending]

    # shares of what is left of the total, by lines of logic
    share = allocate(TOTAL - len(existing), {unit: scans[unit][1] for unit in pool})
    control_left = CONTROL_TOTAL - sum(mutant.kind == "control" for mutant in existing)
    control = balance(control_left, share, {unit: scans[unit][0] for unit in pool})
    quota = {unit: {"control": control[unit], "data": share[unit] - control[unit]} for unit in args.units}

    # one draw over every candidate line of the units
    candidates = {
        f"{candidate.file}:{candidate.line}": candidate
        for unit in args.units
        for candidate in scans[unit][0]
        if (candidate.file, candidate.line) not in taken
    }
    order = shuffled(sorted(candidates))
    picked = []
    for key in order:
        candidate = candidates[key]
        if quota[candidate.unit][candidate.kind] > 0:
            quota[candidate.unit][candidate.kind] -= 1
            picked.append(candidate)

    # a unit short of one class takes the other
    for key in order:
        candidate = candidates[key]
        short = quota[candidate.unit]
        if candidate in picked:
            continue
        other = "data" if candidate.kind == "control" else "control"
        if short[other] > 0 and short[candidate.kind] == 0:
            short[other] -= 1
            picked.append(candidate)

    # operator by turns, first usable one from there
    new_rows = []
    number = max([int(mutant.ident[1:]) for mutant in existing] + [0])
    for candidate in sorted(picked, key=lambda item: (list(units).index(item.unit), item.line)):
        count = len(existing) + len(new_rows)
        for step in range(len(OPERATORS)):
            operator = OPERATORS[(count + step) % len(OPERATORS)]
            if candidate.sites[operator]:
                break
        choices = candidate.sites[operator]
        site = choices[(count // len(OPERATORS)) % len(choices)]
        new_code = apply_site(candidate.code, site)
        old = candidate.text
        new = old.replace(candidate.code, new_code, 1)
        number += 1
        new_rows.append(
            Mutant(
                ident=f"{block['prefix']}{number:02d}",
                unit=candidate.unit,
                file=candidate.file,
                line=candidate.line,
                old=old,
                new=new,
                kind=candidate.kind,
                test=units[candidate.unit],
                operator=operator,
            )
        )

    for mutant in new_rows:
        print(f"{mutant.ident} {mutant.unit:18} {mutant.line:4} {mutant.kind:7} {mutant.operator:10} "
              f"{mutant.old}  ->  {mutant.new}")
    if not args.dry_run:
        write_table(existing + new_rows, table)
    return 0


if __name__ == "__main__":
    sys.exit(main())
