# Mutant guards for a shared build

import re

SELECTOR = "mcb_mutant_select"
TOKEN = re.compile(r"""
    (?P<space>\s+|//[^\n]*|/\*.*?\*/)
  | (?P<string>"(?:\\.|[^"\\])*")
  | (?P<number>(\d[\d_]*\s*)?'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+|'[01xXzZ]|\d[\d_]*(\.\d+)?)
  | (?P<name>[A-Za-z_$`][\w$]*)
  | (?P<operator>===|!==|<<<|>>>|\+:|-:|<=|>=|==|!=|&&|\|\||<<|>>|~&|~\||~\^|\^~|\*\*|->|[-+*/%<>!~&|^?:=(){}\[\],;.#@'])
""", re.S | re.X)

# Binary operator precedence, loosest first; the conditional operator is 0
BINARY = {}
for level, group in enumerate([["?"], ["||"], ["&&"], ["|"], ["^", "~^", "^~"], ["&"], ["==", "!=", "===", "!=="],
                               ["<", "<=", ">", ">="], ["<<", ">>", "<<<", ">>>"], ["+", "-"], ["*", "/", "%"],
                               ["**"]]):
    for operator in group:
        BINARY[operator] = level
UNARY = {"!", "~", "-", "+", "&", "|", "^", "~&", "~|", "~^", "^~"}
PRIMARY = 99
OPENERS = {"(": ")", "[": "]", "{": "}"}
CLOSERS = {value: key for key, value in OPENERS.items()}
STATEMENT_WORDS = {";", "begin", "end", "else", "if", "case", "casez", "casex", "endcase", "assign", "always",
                   "initial", "module", "endmodule", "generate", "endgenerate", "for", "function", "endfunction",
                   "wire", "reg", "integer", "localparam", "parameter", "input", "output", "inout", "="}


class Unguardable(Exception):
    pass


def tokens(text):
    """Verilog tokens of text as (kind, text, start, end), without spaces and comments."""
    found = []
    position = 0
    while position < len(text):
        match = TOKEN.match(text, position)
        if not match:
            raise Unguardable(f"cannot read {text[position:position + 20]!r}")
        if match.lastgroup != "space":
            found.append((match.lastgroup, match.group(), match.start(), match.end()))
        position = match.end()
    return found


def operand_end(token):
    return token[0] in ("name", "number", "string") or token[1] in (")", "]", "}")


def binary_at(items, index):
    return items[index][1] in BINARY and index > 0 and operand_end(items[index - 1])


def loosest(items):
    """The precedence of the loosest top-level binary operator in items, PRIMARY for none."""
    depth = 0
    result = PRIMARY
    for index, token in enumerate(items):
        if token[1] in OPENERS:
            depth += 1
        elif token[1] in CLOSERS:
            depth -= 1
        elif depth == 0 and (binary_at(items, index) or token[1] == ":"):
            result = min(result, BINARY.get(token[1], 0))
    return result


def whole(items):
    """Whether items can stand as one expression: balanced, and not starting or ending in an operator."""
    stack = []
    for token in items:
        if token[1] in OPENERS:
            stack.append(OPENERS[token[1]])
        elif token[1] in CLOSERS and (not stack or stack.pop() != token[1]):
            return False
    if stack or not items:
        return False
    first, last = items[0][1], items[-1][1]
    if (first in BINARY and first not in UNARY) or first in (":", ",", "+:", "-:", ")", "]", "}"):
        return False
    return not (last in BINARY or last in UNARY or last in (":", ",", "+:", "-:", "(", "[", "{", "."))


def assigns(stream, index):
    """Whether stream[index], an = or <=, assigns rather than compares."""
    if stream[index][1] == "=":
        return True
    position = index - 1
    while position >= 0 and stream[position][1] == "]":
        position = matching(stream, position, -1) - 1
    if position < 0 or stream[position][0] != "name":
        return False
    return position == 0 or stream[position - 1][1] in (";", "begin", "end", "else", ")", ":")


def matching(stream, index, step):
    """The index of the bracket that matches stream[index]."""
    depth = 0
    while 0 <= index < len(stream):
        text = stream[index][1]
        depth += step if text in OPENERS else -step if text in CLOSERS else 0
        if depth == 0:
            return index
        index += step
    raise Unguardable("unbalanced brackets")


def inside_select(stream, start):
    """Whether stream[start] lies inside a [ ] group, where part-select bounds must be constant."""
    depth = 0
    for index in range(start - 1, -1, -1):
        text = stream[index][1]
        if text in STATEMENT_WORDS and text != "=":
            return False
        if text in CLOSERS:
            depth += 1
        elif text in OPENERS:
            if depth == 0:
                return text == "["
            depth -= 1
    return False


def left_ok(stream, start, precedence):
    if start == 0:
        return False
    text = stream[start - 1][1]
    if text == "{":
        return start < 2 or stream[start - 2][1] != "{"
    if text in ("(", ",", "?", ":"):
        return True
    if text in ("=", "<="):
        return assigns(stream, start - 1) or BINARY["<="] < precedence
    if binary_at(stream, start - 1):
        return BINARY[text] < precedence
    return text in UNARY and precedence == PRIMARY


def right_ok(stream, end, precedence):
    text = stream[end][1] if end < len(stream) else ";"
    if text in (")", "}", ",", ";", ":"):
        return not (text == "}" and end + 1 < len(stream) and stream[end + 1][1] == "{")
    if text == "?":
        return precedence > 0
    if text in BINARY and text != "<=" or text == "<=" and not assigns(stream, end):
        return BINARY[text] <= precedence
    return False


def unmatched(items):
    closers, openers = 0, 0
    for token in items:
        if token[1] in OPENERS:
            openers += 1
        elif token[1] in CLOSERS:
            if openers:
                openers -= 1
            else:
                closers += 1
    return closers, openers


def open_left(items):
    if not items:
        return True
    first = items[0][1]
    return (first in BINARY and first not in UNARY) or first in (":", ",", "+:", "-:") or unmatched(items)[0] > 0


def open_right(items):
    last = items[-1][1] if items else ""
    return last in BINARY or last in UNARY or last in (":", ",", "+:", "-:", ".") or unmatched(items)[1] > 0


def widen(stream, start, end, middle):
    """Widen the changed tokens stream[start:end], whose new text is middle, until the old and the new
    text are each one whole expression. Returns the widened start and end."""
    low, high = start, end
    for _ in range(500):
        old = stream[low:high]
        new = stream[low:start] + middle + stream[end:high]
        words = [token[1] for token in old if token[1] in STATEMENT_WORDS]
        words += [token[1] for index, token in enumerate(old) if token[1] == "<=" and assigns(stream, low + index)]
        if words:
            raise Unguardable(f"the change reaches past its expression (at {words[0]})")
        precedence = min(loosest(old), loosest(new))
        shapes = whole(old) and whole(new)
        good_left = shapes and left_ok(stream, low, precedence)
        good_right = shapes and right_ok(stream, high, precedence)
        if good_left and good_right:
            if inside_select(stream, low):
                raise Unguardable("the change is inside a select")
            return low, high

        # Take in the next token or bracket group on the side that fails first
        if open_left(old) or open_left(new) or (shapes and not good_left) or not (open_right(old) or open_right(new)):
            if low == 0:
                raise Unguardable("no expression start")
            low -= 1
            if stream[low][1] in CLOSERS:
                low = matching(stream, low, -1)
            while low and stream[low][1] in ("(", "[") and stream[low - 1][0] == "name":
                low -= 1
        else:
            if high >= len(stream):
                raise Unguardable("no expression end")
            if stream[high][1] in OPENERS:
                high = matching(stream, high, 1)
            high += 1
            while high < len(stream) and stream[high][1] == "[":
                high = matching(stream, high, 1) + 1
    raise Unguardable("no expression found")


def guard(text, line_number, old_line, new_line, ident):
    """One row's guarded replacement in a file: (start, end, guarded text), in characters of text.

    The changed tokens of the line are widened to the smallest whole expression of the file, which the
    selector then picks between: (sel == ident) ? (new) : (old).
    """
    stream = tokens(text)
    line_start = sum(len(line) for line in text.splitlines(keepends=True)[:line_number - 1])
    first = next((index for index, token in enumerate(stream) if token[2] >= line_start), None)
    old_tokens = tokens(old_line)
    new_tokens = tokens(new_line)
    if first is None or [token[1] for token in stream[first:first + len(old_tokens)]] != [t[1] for t in old_tokens]:
        raise Unguardable("the old text is not at its line")

    # Find the changed tokens, keeping at least one old token
    prefix = 0
    while prefix < min(len(old_tokens), len(new_tokens)) and old_tokens[prefix][1] == new_tokens[prefix][1]:
        prefix += 1
    suffix = 0
    while (suffix < min(len(old_tokens), len(new_tokens)) - prefix
           and old_tokens[-1 - suffix][1] == new_tokens[-1 - suffix][1]):
        suffix += 1
    if prefix + suffix == len(old_tokens):
        if prefix + suffix == len(new_tokens):
            raise Unguardable("the old and new text read the same")
        if suffix:
            suffix -= 1
        else:
            prefix -= 1
    start = first + prefix
    end = first + len(old_tokens) - suffix
    new_middle = new_tokens[prefix:len(new_tokens) - suffix]
    middle_text = new_line[new_middle[0][2]:new_middle[-1][3]] if new_middle else ""

    # Widen, then write the new text from the new line's tokens and the file's text around them
    low, high = widen(stream, start, end, new_middle)
    old_text = text[stream[low][2]:stream[high - 1][3]]
    new_text = text[stream[low][2]:stream[start][2]] + middle_text + text[stream[end - 1][3]:stream[high - 1][3]]
    return stream[low][2], stream[high - 1][3], f"(({SELECTOR} == {ident}) ? ({new_text}) : ({old_text}))"


def selector_place(text, position):
    """Where the selector is declared in the module around position: just after its header."""
    stream = tokens(text)
    modules = [index for index, token in enumerate(stream) if token[1] == "module" and token[2] < position]
    if not modules:
        raise Unguardable("no module around the change")
    index = modules[-1] + 2
    if stream[index][1] == "#":
        index = matching(stream, index + 1, 1) + 1
    if stream[index][1] == "(":
        index = matching(stream, index, 1) + 1
    if stream[index][1] != ";":
        raise Unguardable("cannot find the module header's end")
    return stream[index][3]


DECLARATION = (f" integer {SELECTOR};"
               f" initial if (!$value$plusargs(\"mcb_mutant=%d\", {SELECTOR})) {SELECTOR} = 0;")


def guard_file(text, rows):
    """A file's text with every row guarded, rows as (ident, line, old, new). Raises Unguardable naming
    the row that fails. Line numbers are kept where each change fits on its line."""
    edits = []
    for ident, line, old, new in rows:
        try:
            edits.append((*guard(text, line, old, new, ident), ident))
        except Unguardable as problem:
            raise Unguardable(f"{ident}: {problem}") from None
    edits.sort()
    for before, after in zip(edits, edits[1:]):
        if after[0] < before[1]:
            raise Unguardable(f"{after[3]}: changes the same expression as M{before[3]:02d}")
    places = {selector_place(text, start) for start, _, _, _ in edits}
    changes = [(start, end, guarded) for start, end, guarded, _ in edits] + [(place, place, DECLARATION)
                                                                             for place in places]
    for start, end, guarded in sorted(changes, reverse=True):
        text = text[:start] + guarded + text[end:]
    return text
