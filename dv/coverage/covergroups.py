"""Bins of the testbench covergroups, counted from the sample logs that the testbench writes.

The simulator of make test reports no per-bin hits, so the testbench logs the arguments of every
sample() call (dv/tb/jsh_cover_log.svh) and this module bins them as the covergroup declares.
It reads only the part of the language that the covergroups use and refuses anything else."""

import itertools
import re
from pathlib import Path


class CoverError(Exception):
    pass


# Expressions ----------------------------------------------------------------

TOKEN = re.compile(r"\s*(?:(?P<number>\d*'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ?]+|\d[\d_]*)"
                   r"|(?P<name>[A-Za-z_]\w*(?:::\w+)?)"
                   r"|(?P<op>===|!==|==|!=|<=|>=|&&|\|\||<<|>>|[-+*/%<>!~&|^?:()\[\]$]))")


def number(text):
    text = text.replace("_", "")
    if "'" not in text:
        return int(text)
    width, rest = text.split("'", 1)
    rest = rest.lstrip("sS")
    base = {"b": 2, "o": 8, "d": 10, "h": 16}[rest[0].lower()]
    if re.search(r"[xXzZ?]", rest[1:]):
        raise CoverError(f"an unknown digit in {text}")
    value = int(rest[1:], base)
    if width:
        value &= (1 << int(width)) - 1
    return value


def tokens(text):
    position = 0
    found = []
    text = text.strip()
    while position < len(text):
        match = TOKEN.match(text, position)
        if not match or match.end() == position:
            raise CoverError(f"cannot read {text[position:]!r} in {text!r}")
        kind = match.lastgroup
        found.append((kind, match.group(kind)))
        position = match.end()
        while position < len(text) and text[position].isspace():
            position += 1
    return found


class Expression:
    """Precedence climbing over the C-like operators of SystemVerilog, on Python integers."""

    BINARY = [
        ["||"], ["&&"], ["|"], ["^"], ["&"], ["==", "!=", "===", "!=="], ["<", "<=", ">", ">="],
        ["<<", ">>"], ["+", "-"], ["*", "/", "%"],
    ]

    def __init__(self, text):
        self.text = text
        self.items = tokens(text)
        self.position = 0

    def peek(self):
        return self.items[self.position] if self.position < len(self.items) else (None, None)

    def take(self, op=None):
        item = self.peek()
        if op is not None and item[1] != op:
            raise CoverError(f"expected {op!r} in {self.text!r}")
        self.position += 1
        return item

    def parse(self):
        tree = self.conditional()
        if self.position != len(self.items):
            raise CoverError(f"cannot read {self.text!r}")
        return tree

    def conditional(self):
        condition = self.binary(0)
        if self.peek()[1] == "?":
            self.take("?")
            yes = self.conditional()
            self.take(":")
            no = self.conditional()
            return ("?", condition, yes, no)
        return condition

    def binary(self, level):
        if level == len(self.BINARY):
            return self.unary()
        left = self.binary(level + 1)
        while self.peek()[0] == "op" and self.peek()[1] in self.BINARY[level]:
            op = self.take()[1]
            left = (op, left, self.binary(level + 1))
        return left

    def unary(self):
        kind, value = self.peek()
        if kind == "op" and value in ("-", "+", "!", "~"):
            self.take()
            return ("u" + value, self.unary())
        if kind == "op" and value == "(":
            self.take()
            inner = self.conditional()
            self.take(")")
            return inner
        if kind == "number":
            self.take()
            return ("n", number(value))
        if kind == "name":
            self.take()
            return ("v", value.split("::")[-1])
        raise CoverError(f"cannot read {self.text!r}")


def evaluate(tree, names):
    kind = tree[0]
    if kind == "n":
        return tree[1]
    if kind == "v":
        return names(tree[1])
    if kind == "?":
        return evaluate(tree[2] if evaluate(tree[1], names) else tree[3], names)
    if kind.startswith("u"):
        value = evaluate(tree[1], names)
        return {"u-": -value, "u+": value, "u!": int(not value), "u~": ~value}[kind]
    left = evaluate(tree[1], names)
    if kind == "&&":
        return int(bool(left) and bool(evaluate(tree[2], names)))
    if kind == "||":
        return int(bool(left) or bool(evaluate(tree[2], names)))
    right = evaluate(tree[2], names)
    if kind in ("/", "%"):
        if right == 0:
            raise CoverError("division by zero")
        quotient = abs(left) // abs(right) * (1 if (left < 0) == (right < 0) else -1)
        return quotient if kind == "/" else left - quotient * right
    return int({
        "|": lambda: left | right, "^": lambda: left ^ right, "&": lambda: left & right,
        "==": lambda: left == right, "!=": lambda: left != right, "===": lambda: left == right,
        "!==": lambda: left != right, "<": lambda: left < right, "<=": lambda: left <= right,
        ">": lambda: left > right, ">=": lambda: left >= right, "<<": lambda: left << right,
        ">>": lambda: left >> right, "+": lambda: left + right, "-": lambda: left - right,
        "*": lambda: left * right,
    }[kind]())


# Constants of the packages and the testbench ----------------------------------

class Constants:
    """Parameters and enum items by name, evaluated when a bin first needs them."""

    PARAMETER = re.compile(r"\b(?:localparam|parameter)\b([^;]*);", re.S)
    ENUM = re.compile(r"\btypedef\s+enum\b[^{]*\{([^}]*)\}", re.S)

    def __init__(self, paths):
        self.text = {}
        self.values = {}
        for path in paths:
            source = strip_comments(Path(path).read_text(errors="replace"))
            for match in self.PARAMETER.finditer(source):
                for part in split_top(match.group(1), ","):
                    if "=" not in part:
                        continue
                    left, right = part.split("=", 1)
                    name = re.findall(r"\w+", left)
                    if name:
                        self.define(name[-1], right.strip())
            for match in self.ENUM.finditer(source):
                previous = None
                for part in split_top(match.group(1), ","):
                    part = part.strip()
                    if not part:
                        continue
                    if "=" in part:
                        name, value = (piece.strip() for piece in part.split("=", 1))
                    else:
                        name = part
                        value = "0" if previous is None else f"({previous}) + 1"
                    self.define(name, value)
                    previous = name

    def define(self, name, text):
        # A name defined twice is refused only when a bin uses it and the two disagree
        self.text.setdefault(name, set()).add(text)

    def __call__(self, name):
        if name in self.values:
            if self.values[name] is None:
                raise CoverError(f"constant {name} refers to itself")
            return self.values[name]
        if name not in self.text:
            raise CoverError(f"unknown name {name}")
        self.values[name] = None
        results = {evaluate(Expression(text).parse(), self) for text in self.text[name]}
        if len(results) != 1:
            raise CoverError(f"constant {name} has several values: {sorted(results)}")
        self.values[name] = results.pop()
        return self.values[name]


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", lambda match: "\n" * match.group(0).count("\n"), text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def split_top(text, separator):
    """Split at separators outside brackets, braces and parentheses."""
    parts = []
    depth = 0
    current = ""
    for char in text:
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        if char == separator and depth == 0:
            parts.append(current)
            current = ""
        else:
            current += char
    parts.append(current)
    return parts


# Declarations -----------------------------------------------------------------

class Formal:
    TYPES = {"int": (32, True), "integer": (32, True), "longint": (64, True), "shortint": (16, True),
             "byte": (8, True), "bit": (1, False), "logic": (1, False), "reg": (1, False)}

    def __init__(self, text, group):
        match = re.fullmatch(r"\s*(int|integer|longint|shortint|byte|bit|logic|reg)\s*(signed|unsigned)?"
                             r"\s*(?:\[\s*(\d+)\s*:\s*0\s*\])?\s*(\w+)\s*", text)
        if not match:
            raise CoverError(f"covergroup {group}: cannot read the sample argument {text.strip()!r}")
        width, signed = self.TYPES[match.group(1)]
        if match.group(3):
            width = int(match.group(3)) + 1
        if match.group(2):
            signed = match.group(2) == "signed"
        self.width = width
        self.signed = signed
        self.name = match.group(4)

    def cast(self, value):
        value &= (1 << self.width) - 1
        if self.signed and value >> (self.width - 1):
            value -= 1 << self.width
        return value


class Bin:
    def __init__(self, name, values):
        self.name = name
        self.values = values


class Coverpoint:
    def __init__(self, label, expression, condition):
        self.label = label
        self.expression = expression
        self.condition = condition
        self.bins = []
        self.ignored = []


class Cross:
    def __init__(self, label, points, condition):
        self.label = label
        self.points = points
        self.condition = condition


class Covergroup:
    def __init__(self, name, formals, where):
        self.name = name
        self.formals = formals
        self.where = where
        self.points = []
        self.crosses = []
        self.at_least = 1

    def bin_names(self):
        names = []
        for point in self.points:
            names += [f"{self.name}.{point.label}.{item.name}" for item in point.bins]
        for cross in self.crosses:
            names += [f"{self.name}.{cross.label}.{name}" for name in self.cross_bins(cross)]
        return names

    def cross_bins(self, cross):
        lists = [[item.name for item in self.point(label).bins] for label in cross.points]
        return ["_x_".join(combination) for combination in itertools.product(*lists)]

    def point(self, label):
        for point in self.points:
            if point.label == label:
                return point
        raise CoverError(f"covergroup {self.name} crosses {label}, which it does not declare")


COVERGROUP = re.compile(r"\bcovergroup\s+(\w+)\s*(.*?)\bendgroup\b", re.S)


def read_covergroups(paths, root):
    groups = {}
    for path in paths:
        text = strip_comments(Path(path).read_text(errors="replace"))
        for match in COVERGROUP.finditer(text):
            name = match.group(1)
            where = f"{Path(path).resolve().relative_to(root)}:{text[:match.start()].count(chr(10)) + 1}"
            if name in groups:
                raise CoverError(f"covergroup {name} is declared twice ({groups[name].where} and {where})")
            groups[name] = read_group(name, match.group(2), where)
    return groups


def read_group(name, text, where):
    header = re.match(r"with\s+function\s+sample\s*\((.*?)\)\s*;", text, re.S)
    if not header:
        raise CoverError(f"{where}: covergroup {name} must be sampled with arguments "
                         f"(with function sample) for its bins to be counted")
    formals = [Formal(part, name) for part in split_top(header.group(1), ",") if part.strip()]
    group = Covergroup(name, formals, where)
    body = text[header.end():]
    for item in statements(body):
        read_item(group, item, where)
    return group


def statements(text):
    """Items of a covergroup body: each ends at a semicolon or at the brace that closes its bins."""
    items = []
    current = ""
    depth = 0
    for char in text:
        current += char
        if char == "{":
            depth += 1
        elif char == "}":
            depth -= 1
            if depth == 0:
                items.append(current.strip())
                current = ""
        elif char == ";" and depth == 0:
            if current.strip() != ";":
                items.append(current.strip())
            current = ""
    if current.strip():
        items.append(current.strip())
    return items


def read_item(group, item, where):
    option = re.fullmatch(r"(?:type_)?option\.(\w+)\s*=\s*(.+?);", item, re.S)
    if option:
        if option.group(1) == "at_least":
            group.at_least = number(option.group(2).strip())
        elif option.group(1) not in ("per_instance", "comment", "name", "goal", "weight"):
            raise CoverError(f"{where}: covergroup {group.name}: option {option.group(1)} is not counted here")
        return
    match = re.fullmatch(r"(?:(\w+)\s*:\s*)?(coverpoint|cross)\s+(.*?)(?:\{(.*)\}|;)", item, re.S)
    if not match:
        raise CoverError(f"{where}: covergroup {group.name}: cannot read {item[:60]!r}")
    label, kind, head, body = match.groups()
    condition = None
    iff = re.search(r"\biff\s*\((.*)\)\s*$", head, re.S)
    if iff:
        condition = Expression(iff.group(1)).parse()
        head = head[:iff.start()]
    head = head.strip()
    if kind == "cross":
        points = [part.strip() for part in head.split(",")]
        if body and body.strip():
            raise CoverError(f"{where}: covergroup {group.name}: cross bins are not counted here")
        for point in points:
            group.point(point)
        group.crosses.append(Cross(label or "_x_".join(points), points, condition))
        return
    if not label:
        if not re.fullmatch(r"\w+", head):
            raise CoverError(f"{where}: covergroup {group.name}: a coverpoint of an expression needs a label")
        label = head
    point = Coverpoint(label, Expression(head).parse(), condition)
    if body is None:
        raise CoverError(f"{where}: covergroup {group.name}.{label}: automatic bins are not counted here")
    for declaration in split_top(body, ";"):
        declaration = declaration.strip()
        if declaration:
            read_bin(group, point, declaration, where)
    group.points.append(point)


def read_bin(group, point, text, where):
    match = re.fullmatch(r"(bins|ignore_bins|illegal_bins)\s+(\w+)\s*(\[\s*\])?\s*=\s*\{(.*)\}", text, re.S)
    if not match:
        raise CoverError(f"{where}: covergroup {group.name}.{point.label}: cannot read the bins {text!r}")
    kind, name, array, values = match.groups()
    ranges = []
    for part in split_top(values, ","):
        part = part.strip()
        bounds = re.fullmatch(r"\[(.*):(.*)\]", part, re.S)
        if bounds:
            ranges.append((bounds.group(1).strip(), bounds.group(2).strip()))
        else:
            ranges.append((part, part))
    if kind != "bins":
        point.ignored.append(ranges)
        return
    if array:
        point.bins.append(Bin(name, ("array", ranges)))
    else:
        point.bins.append(Bin(name, ("set", ranges)))


# Counting -----------------------------------------------------------------------

class Counter:
    def __init__(self, groups, constants):
        self.groups = groups
        self.constants = constants
        self.resolved = {}
        self.hits = {}
        for group in groups.values():
            self.expand(group)
            for name in group.bin_names():
                self.hits[name] = 0

    def bound(self, text):
        if text == "$":
            return None
        return evaluate(Expression(text).parse(), self.constants)

    def expand(self, group):
        """Array bins become one bin per value, named by index as the simulators name them."""
        for point in group.points:
            expanded = []
            for item in point.bins:
                kind, ranges = item.values
                pairs = [(self.bound(low), self.bound(high)) for low, high in ranges]
                if kind == "array":
                    values = []
                    for low, high in pairs:
                        if low is None or high is None or high - low > 4096:
                            raise CoverError(f"covergroup {group.name}.{point.label}: array bins "
                                             f"{item.name} need a short closed range")
                        values += range(low, high + 1)
                    expanded += [Bin(f"{item.name}[{index}]", [(value, value)])
                                 for index, value in enumerate(values)]
                else:
                    expanded.append(Bin(item.name, pairs))
            point.bins = expanded
            point.ignored = [[(self.bound(low), self.bound(high)) for low, high in ranges]
                             for ranges in point.ignored]

    @staticmethod
    def inside(value, pairs):
        return any((low is None or value >= low) and (high is None or value <= high) for low, high in pairs)

    def sample(self, group_name, values, count):
        group = self.groups.get(group_name)
        if group is None:
            raise CoverError(f"samples of covergroup {group_name}, which no testbench file declares")
        if len(values) > len(group.formals):
            raise CoverError(f"covergroup {group_name} takes {len(group.formals)} arguments, "
                             f"the log gives {len(values)}")
        values = values + [0] * (len(group.formals) - len(values))
        scope = {formal.name: formal.cast(value) for formal, value in zip(group.formals, values)}

        def names(name):
            return scope[name] if name in scope else self.constants(name)

        taken = {}
        for point in group.points:
            if point.condition is not None and not evaluate(point.condition, names):
                continue
            value = evaluate(point.expression, names)
            if any(self.inside(value, pairs) for pairs in point.ignored):
                taken[point.label] = []
                continue
            taken[point.label] = [item.name for item in point.bins if self.inside(value, item.values)]
            for name in taken[point.label]:
                self.hits[f"{group.name}.{point.label}.{name}"] += count
        for cross in group.crosses:
            if cross.condition is not None and not evaluate(cross.condition, names):
                continue
            if not all(label in taken for label in cross.points):
                continue
            for combination in itertools.product(*(taken[label] for label in cross.points)):
                self.hits[f"{group.name}.{cross.label}.{'_x_'.join(combination)}"] += count

    def covered(self, group_name, hits=None):
        """Bins of a group hit at least at_least times, and its bins in all."""
        hits = self.hits if hits is None else hits
        group = self.groups[group_name]
        names = group.bin_names()
        return sum(1 for name in names if hits.get(name, 0) >= group.at_least), len(names)


def read_log(path, counter):
    """Adds a run's samples to the counter. Returns the bins that the simulator counted per group
    ({} from a simulator that counts none) and the samples per group."""
    simulator = {}
    samples = {}
    before = dict(counter.hits)
    with open(path) as log:
        for number, line in enumerate(log, 1):
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            try:
                if words[0] == "sample" and len(words) >= 4:
                    counter.sample(words[1], [int(word) for word in words[3:]], int(words[2]))
                    samples[words[1]] = samples.get(words[1], 0) + int(words[2])
                elif words[0] == "bins" and len(words) == 4:
                    simulator[words[1]] = (int(words[2]), int(words[3]))
                else:
                    raise CoverError(f"cannot read {line.strip()!r}")
            except (CoverError, ValueError) as error:
                raise CoverError(f"{path}:{number}: {error}")
    run = {name: counter.hits[name] - before.get(name, 0) for name in counter.hits}
    return simulator, samples, run
