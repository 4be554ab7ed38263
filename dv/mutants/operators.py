import re

# The operators, in the order in which a line's fault is picked. Each takes the
# statement text and returns the faulty text, or None where it does not apply.

COMPARISONS = {"==": "!=", "!=": "==", "<": ">=", ">=": "<", ">": "<=", "<=": ">"}
LITERAL_RE = re.compile(r"(?<![\w'$])(\d+)?'([sS]?)([bdhBDH])([0-9a-fA-F_]+)|(?<![\w'$.])(\d+)(?![\w'.])")


def split_statement(text):
    """Return (head, expression, tail) where the expression is the part a fault may touch."""
    match = re.match(r"^(\s*(?:else\s+)?if\s*\()(.*)(\)\s*(?:begin)?\s*)$", text)
    if match and balanced(match.group(2)):
        return match.group(1), match.group(2), match.group(3)
    match = re.match(r"^(\s*(?:assign\s+|wire\s+(?:\[[^\]]*\]\s*)?)?[\w\[\]:+\-*{}, .']+?\s*(?:<=|=)\s*)(.*?)(;\s*)$",
                     text)
    if match and "==" not in match.group(1)[-3:]:
        return match.group(1), match.group(2), match.group(3)
    return None


def balanced(text):
    depth = 0
    for char in text:
        depth += {"(": 1, ")": -1}.get(char, 0)
        if depth < 0:
            return False
    return depth == 0


def top_level_positions(expression, pattern):
    """Positions of a regex match outside any bracket or brace."""
    positions = []
    depth = 0
    index = 0
    while index < len(expression):
        char = expression[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0:
            match = re.compile(pattern).match(expression, index)
            if match:
                positions.append(match)
                index = match.end()
                continue
        index += 1
    return positions


def invert_condition(head, expression, tail):
    if head.rstrip().endswith("("):
        return f"{head}!({expression}){tail}"
    matches = top_level_positions(expression, r"\?")
    colons = top_level_positions(expression, r":")
    if len(matches) == 1 and len(colons) == 1 and matches[0].start() < colons[0].start():
        condition = expression[:matches[0].start()].rstrip()
        first = expression[matches[0].end():colons[0].start()].strip()
        second = expression[colons[0].end():].strip()
        return f"{head}{condition} ? {second} : {first}{tail}"
    return None


def swap_comparison(head, expression, tail):
    for match in re.finditer(r"(==|!=|<=|>=|(?<![<>])<(?![<=])|(?<![<>-])>(?![>=]))", expression):
        operator = match.group(1)
        if operator in COMPARISONS:
            return f"{head}{expression[:match.start()]}{COMPARISONS[operator]}{expression[match.end():]}{tail}"
    return None


def off_by_one(head, expression, tail):
    for match in LITERAL_RE.finditer(expression):
        if match.group(5) is not None:
            value = int(match.group(5))
            replacement = str(value + 1)
        else:
            width, signed, base, digits = match.group(1), match.group(2), match.group(3).lower(), match.group(4)
            radix = {"b": 2, "d": 10, "h": 16}[base]
            try:
                value = int(digits.replace("_", ""), radix)
            except ValueError:
                continue
            limit = (1 << int(width)) - 1 if width else None
            new_value = value - 1 if limit is not None and value == limit else value + 1
            text = {2: format(new_value, "b"), 10: str(new_value), 16: format(new_value, "x")}[radix]
            replacement = f"{width or ''}'{signed}{base}{text}"
        return f"{head}{expression[:match.start()]}{replacement}{expression[match.end():]}{tail}"
    return None


def drop_term(head, expression, tail):
    terms = top_level_positions(expression, r"\s[+-]\s")
    if not terms:
        return None
    last = terms[-1]
    return f"{head}{expression[:last.start()].rstrip()}{tail}"


def swap_operands(head, expression, tail):
    terms = top_level_positions(expression, r"\s-\s")
    if len(terms) != 1 or top_level_positions(expression, r"\s\+\s"):
        return None
    left = expression[:terms[0].start()].strip()
    right = expression[terms[0].end():].strip()
    if not left or not right or left == right:
        return None
    return f"{head}{right} - {left}{tail}"


def and_or(head, expression, tail):
    for pattern, replacement in (("&&", "||"), ("||", "&&"), (" & ", " | "), (" | ", " & ")):
        index = expression.find(pattern)
        if index >= 0:
            return f"{head}{expression[:index]}{replacement}{expression[index + len(pattern):]}{tail}"
    return None


def stuck_bit(head, expression, tail):
    if head.rstrip().endswith("("):
        return f"{head}1'b1{tail}"
    return f"{head}({expression}) | 1'b1{tail}"


def drop_negation(head, expression, tail):
    match = re.search(r"(?<![=!<>])([!~])(?!=)", expression)
    if not match:
        return None
    return f"{head}{expression[:match.start()]}{expression[match.end():]}{tail}"


def reset_value(head, expression, tail):
    # only for an assignment in a reset branch, see candidate()
    for pattern, replacement in ((r"\{([^{}]+)\{1'b0\}\}", r"{\1{1'b1}}"), (r"\{([^{}]+)\{1'b1\}\}", r"{\1{1'b0}}"),
                                 (r"1'b0", "1'b1"), (r"1'b1", "1'b0"), (r"'0", "'1"), (r"'1", "'0")):
        new, count = re.subn(pattern, replacement, expression, count=1)
        if count:
            return f"{head}{new}{tail}"
    return off_by_one(head, expression, tail)


OPERATORS = (
    ("invert condition", invert_condition),
    ("swap comparison", swap_comparison),
    ("off by one", off_by_one),
    ("drop term", drop_term),
    ("swap operands", swap_operands),
    ("and or", and_or),
    ("stuck bit", stuck_bit),
    ("drop negation", drop_negation),
)

RESET_OPERATOR = ("reset value", reset_value)


def applicable(text, in_reset):
    parts = split_statement(text)
    if parts is None:
        return []
    faults = []
    operators = (RESET_OPERATOR,) if in_reset else OPERATORS
    for name, operator in operators:
        new = operator(*parts)
        if new is not None and new.strip() != text.strip():
            faults.append((name, new))
    return faults
