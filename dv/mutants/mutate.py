import re

CONTROL = "control"
DATA = "data"

SKIP_WORDS = {
    "module", "endmodule", "input", "output", "inout", "logic", "wire", "reg", "bit",
    "int", "integer", "parameter", "localparam", "typedef", "import", "genvar",
    "function", "endfunction", "task", "endtask", "begin", "end", "endcase",
    "generate", "endgenerate", "always", "always_ff", "always_comb", "initial", "for",
    "case", "casez", "unique", "unique0", "priority", "package", "endpackage", "assert",
    "assume", "cover", "property", "endproperty", "sequence", "endsequence", "return",
    "automatic", "struct", "enum", "signed", "unsigned", "else",
}
SKIP_STARTS = ("`", ".", ")", "(", "{", "}", "/")

CONTROL_WORDS = re.compile(
    r"valid|ready|freeze|state|count|cnt|_en\b|_en_|enable|last|full|empty|busy|idle|"
    r"stop|start|done|err|req|ack|push|pop|ptr|sel|first|sol|eol|sos|eos|flag|hold|"
    r"stall|pending|phase|wait|grant|drop|keep|rewind|clear|abort|held",
    re.IGNORECASE,
)

TOKEN = re.compile(
    r"\s+"
    r"|\d*'[sS]?[bodhBODH][0-9a-fA-F_xXzZ?]+"  # based literal
    r"|'[01xXzZ]"  # fill literal
    r"|\d[\d_]*"  # decimal
    r"|[A-Za-z_$][\w$]*"  # name
    r"|<<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|~&|~\||~\^|\^~|\+:|-:|->"
    r"|."
)


def tokens(text):
    """Tokens of an expression as (start, end, text, bracket depth)."""
    out = []
    depth = 0
    for match in TOKEN.finditer(text):
        word = match.group(0)
        if word.isspace():
            continue
        if word == "]":
            depth -= 1
        out.append((match.start(), match.end(), word, depth))
        if word == "[":
            depth += 1
    return out


def replace_token(text, token, new):
    return text[: token[0]] + new + text[token[1]:]


def is_binary(toks, index):
    if index == 0:
        return False
    before = toks[index - 1][2]
    return before not in ("(", "{", ",", "?", ":", "=", "!", "~", "&&", "||", "==", "!=",
                          "<", ">", "<=", ">=", "+", "-", "*", "&", "|", "^")


# OPERATORS
# Each takes the region of a line (a condition or a right-hand side) and gives
# the faulty region, or None where it does not apply.

BOOLEAN_NAMES = re.compile(
    r"valid|ready|_en\b|enable|flag|freeze|done|busy|idle|last|first|sol|eol|sos|eos|"
    r"full|empty|pending|req|ack|stop|start|err|hit|match|keep|drop|clear|held",
    re.IGNORECASE,
)


def op_negate(region, toks, condition=False):
    words = [token[2] for token in toks]
    if any(word in ("+", "-", "*", "<<", ">>", "'") for word in words):
        return None
    if not (condition
            or any(word in ("&&", "||", "==", "!=", "<", ">", "<=", ">=", "!") for word in words)
            or BOOLEAN_NAMES.search(region)):
        return None
    return "!(" + region.strip() + ")"


def swap_first(region, toks, table, binary_only=False):
    for index, token in enumerate(toks):
        if token[3] == 0 and token[2] in table:
            if binary_only and not is_binary(toks, index):
                continue
            return replace_token(region, token, table[token[2]])
    return None


def op_eq_ne(region, toks, condition=False):
    return swap_first(region, toks, {"==": "!=", "!=": "=="})


def op_and_or(region, toks, condition=False):
    return swap_first(region, toks, {"&&": "||", "||": "&&"})


def op_relation(region, toks, condition=False):
    return swap_first(region, toks, {"<": "<=", "<=": "<", ">": ">=", ">=": ">"})


def op_constant_flip(region, toks, condition=False):
    return swap_first(region, toks, {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0"})


def op_drop_not(region, toks, condition=False):
    for token in toks:
        if token[3] == 0 and token[2] == "!":
            return replace_token(region, token, "")
    return None


def op_add_sub(region, toks, condition=False):
    return swap_first(region, toks, {"+": "-", "-": "+", "*": "+"}, binary_only=True)


def op_constant_step(region, toks, condition=False):
    for index, token in enumerate(toks):
        if token[3] != 0:
            continue
        if index + 1 < len(toks) and toks[index + 1][2] == "'":
            continue  # width of a cast
        word = token[2]
        if re.fullmatch(r"\d[\d_]*", word):
            return replace_token(region, token, str(int(word.replace("_", "")) + 1))
        based = re.fullmatch(r"(\d+)'([dDhH])([0-9a-fA-F_]+)", word)
        if based:
            width, base, digits = int(based.group(1)), based.group(2).lower(), based.group(3)
            value = int(digits.replace("_", ""), 10 if base == "d" else 16)
            value = value + 1 if value + 1 < (1 << width) else value - 1
            shown = str(value) if base == "d" else format(value, "x")
            return replace_token(region, token, f"{width}'{base}{shown}")
    return None


def op_bitwise(region, toks, condition=False):
    return swap_first(region, toks, {"&": "|", "|": "&", "^": "&"}, binary_only=True)


def op_shift(region, toks, condition=False):
    for index, token in enumerate(toks):
        if token[3] == 0 and token[2] in (">>", "<<", ">>>", "<<<"):
            if index + 1 < len(toks) and re.fullmatch(r"\d+", toks[index + 1][2]):
                amount = toks[index + 1]
                return replace_token(region, amount, str(int(amount[2]) + 1))
            flipped = {">>": "<<", "<<": ">>", ">>>": "<<<", "<<<": ">>>"}[token[2]]
            return replace_token(region, token, flipped)
    return None


def op_drop_invert(region, toks, condition=False):
    for token in toks:
        if token[3] == 0 and token[2] == "~":
            return replace_token(region, token, "")
    return None


def op_invert(region, toks, condition=False):
    if region.strip().startswith("~"):
        return None
    return "~(" + region.strip() + ")"


def op_stuck_zero(region, toks, condition=False):
    if region.strip() in ("'0", "0", "1'b0"):
        return None
    return "'0"


OPERATORS = {
    CONTROL: [
        ("negate", op_negate),
        ("eq_ne", op_eq_ne),
        ("and_or", op_and_or),
        ("relation", op_relation),
        ("constant_flip", op_constant_flip),
        ("drop_not", op_drop_not),
    ],
    DATA: [
        ("add_sub", op_add_sub),
        ("constant_step", op_constant_step),
        ("bitwise", op_bitwise),
        ("shift", op_shift),
        ("drop_invert", op_drop_invert),
        ("invert", op_invert),
        ("stuck_zero", op_stuck_zero),
    ],
}


# LINE ANALYSIS

def split_line(text):
    """(prefix, region, suffix, kind) of a candidate line, or None."""
    stripped = text.strip()
    condition = re.match(r"^((?:end\s+)?(?:else\s+)?if\s*\()(.*)(\)\s*(?:begin)?.*)$", stripped)
    if condition:
        # The condition is the text up to the matching parenthesis.
        body = condition.group(2) + condition.group(3)
        depth = 1
        for index, char in enumerate(body):
            depth += {"(": 1, ")": -1}.get(char, 0)
            if depth == 0:
                return condition.group(1), body[:index], body[index:], "if"
        return None
    first = re.match(r"[\w$]+", stripped)
    if stripped.startswith(SKIP_STARTS) or (first and first.group(0) in SKIP_WORDS):
        return None
    assign = re.match(r"^((?:assign\s+)?(?:[\w$.]+\s*:\s*)?[\w$.\[\]:+\- ]+?\s*(?:<=|=)\s*)(.+?)(;.*)$", stripped)
    if assign and "==" not in assign.group(1):
        return assign.group(1), assign.group(2), assign.group(3), "assign"
    return None


def classify(text, parts):
    prefix, region, _suffix, kind = parts
    if kind == "if":
        return CONTROL
    if CONTROL_WORDS.search(prefix):
        return CONTROL
    if re.search(r"==|!=|&&|\|\||(?<![<>])[<>](?![<>=])|<=|>=|^\s*!|^\s*1'b[01]\s*$", region):
        return CONTROL
    return DATA


def candidates(path):
    """(line number, text, class) of each line of a file that can take a fault."""
    out = []
    skip_depth = 0
    in_comment = False
    in_function = False
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, start=1):
            stripped = text.strip()
            if in_comment:
                in_comment = "*/" not in stripped
                continue
            if stripped.startswith("/*"):
                in_comment = "*/" not in stripped
                continue
            if stripped.startswith(("`ifndef SYNTHESIS", "`ifdef")):
                skip_depth += 1
                continue
            if skip_depth:
                if stripped.startswith("`endif"):
                    skip_depth -= 1
                continue
            code = stripped.split("//", 1)[0].rstrip()
            # Constant functions only size the hardware.
            if re.match(r"function\b", code):
                in_function = True
            if in_function:
                in_function = not re.match(r"endfunction\b", code)
                continue
            if not code or re.search(r"\$(error|display|fatal|warning|info)|assert|cover", code):
                continue
            # Reset values and generate branches are left alone.
            if re.search(r"rst|begin\s*:", code):
                continue
            parts = split_line(code)
            if parts is None or re.fullmatch(r"\s*('[01]|1'b[01]|\d+)\s*", parts[1]):
                continue
            out.append((number, stripped, classify(code, parts)))
    return out


GENERIC = {"invert", "stuck_zero"}


def mutate(text, kind, start):
    """(operator, new text) for one operator that applies, picked by start.

    Operators that read the line come before the generic ones, and a line of
    either class falls back on the other class's operators.
    """
    code = text.partition("//")[0].rstrip()
    parts = split_line(code)
    if parts is None:
        return None
    prefix, region, suffix, form = parts
    other = DATA if kind == CONTROL else CONTROL
    for operators in (OPERATORS[kind], OPERATORS[other]):
        faults = []
        for name, function in operators:
            new_region = function(region, tokens(region), form == "if")
            if new_region is not None and new_region != region:
                faults.append((name, prefix + new_region + suffix))
        specific = [fault for fault in faults if fault[0] not in GENERIC]
        choice = specific or faults
        if choice:
            return choice[start % len(choice)]
    return None
