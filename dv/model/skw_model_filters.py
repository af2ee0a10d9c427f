# ============================================================================
# skw_model_filters.py : filter taps read from skw_filter_pkg
# ============================================================================

import re
from dataclasses import dataclass
from pathlib import Path

import numpy as np

DEFAULT_PACKAGE = Path(__file__).resolve().parents[2] / "rtl" / "skw_filter_pkg.sv"

TOKEN = re.compile(r"\s*(//[^\n]*|/\*.*?\*/|[A-Za-z_][A-Za-z0-9_$]*|-?\d+|[():;,=\[\]])", re.S)


# ============================================================================
# Package reader
# ============================================================================

def tokens(text):
    position, result = 0, []
    while position < len(text):
        match = TOKEN.match(text, position)
        if not match:
            if text[position:].strip() == "":
                break
            raise ValueError(f"unparsed package text near: {text[position:position + 40]!r}")
        position = match.end()
        token = match.group(1)
        if not token.startswith("//") and not token.startswith("/*"):
            result.append(token)
    return result


class CaseFunction:
    def __init__(self, name, arguments, body):
        self.name, self.arguments, self.body = name, arguments, body

    def __call__(self, *values):
        return self.evaluate(self.body, dict(zip(self.arguments, values)))

    def evaluate(self, node, environment):
        kind = node[0]
        if kind == "return":
            return node[1]
        if kind == "case":
            selector, items, default = node[1], node[2], node[3]
            value = environment[selector]
            for key, child in items:
                if key == value:
                    return self.evaluate(child, environment)
            return self.evaluate(default, environment) if default is not None else None
        raise ValueError(f"bad node {node}")


class Parser:
    def __init__(self, text):
        self.items = tokens(text)
        self.index = 0

    def peek(self):
        return self.items[self.index] if self.index < len(self.items) else None

    def take(self, expected=None):
        token = self.peek()
        if expected is not None and token != expected:
            raise ValueError(f"expected {expected!r}, found {token!r}")
        self.index += 1
        return token

    def statement(self):
        token = self.peek()
        if token == "return":
            self.take()
            value = int(self.take())
            self.take(";")
            return ("return", value)
        if token == "begin":
            self.take()
            node = self.statement()
            self.take("end")
            return node
        if token == "case":
            return self.case()
        raise ValueError(f"unexpected {token!r} in function body")

    def case(self):
        self.take("case")
        self.take("(")
        selector = self.take()
        self.take(")")
        items, default = [], None
        while self.peek() != "endcase":
            label = self.take()
            self.take(":")
            body = self.statement()
            if label == "default":
                default = body
            else:
                items.append((int(label), body))
        self.take("endcase")
        return ("case", selector, items, default)

    def package(self):
        parameters, functions = {}, {}
        while self.peek() is not None:
            token = self.take()
            if token == "localparam":
                if self.peek() == "int":
                    self.take()
                name = self.take()
                self.take("=")
                parameters[name] = int(self.take())
                self.take(";")
            elif token == "function":
                while self.peek() in ("automatic", "int"):
                    self.take()
                name = self.take()
                self.take("(")
                arguments = []
                while self.peek() != ")":
                    word = self.take()
                    if word in ("input", "int", ","):
                        continue
                    arguments.append(word)
                self.take(")")
                self.take(";")
                body = self.statement()
                self.take("endfunction")
                functions[name] = CaseFunction(name, arguments, body)
        return parameters, functions


# ============================================================================
# Filter set of one configuration
# ============================================================================

def third_order_default(n):
    # THIRD_ORDER of skw_top at its default, on for 14-bit parts
    return n == 14


@dataclass
class FilterSet:
    coarse:         np.ndarray
    coarse_frac:    int
    first:          np.ndarray
    first_frac:     int
    second:         np.ndarray
    second_frac:    int
    coarse2:        np.ndarray = None
    coarse2_frac:   int = 0
    cross_in:       np.ndarray = None
    cross_in_frac:  int = 0
    cross_out:      np.ndarray = None
    cross_out_frac: int = 0
    third:          np.ndarray = None
    third_frac:     int = 0

    @property
    def third_order(self):
        return self.third is not None

    @property
    def coarse_half(self):
        return (len(self.coarse) - 1) // 2

    @property
    def coarse2_half(self):
        return (len(self.coarse2) - 1) // 2

    @property
    def cross_in_half(self):
        return (len(self.cross_in) - 1) // 2

    @property
    def cross_out_half(self):
        return (len(self.cross_out) - 1) // 2

    @property
    def coarse_reach(self):
        # samples ahead of n that yc[n] reads, the cross term through p included
        if not self.third_order:
            return self.coarse_half
        return max(self.coarse_half, self.coarse2_half, self.cross_in_half + self.cross_out_half)

    @property
    def first_half(self):
        return (len(self.first) - 1) // 2

    @property
    def second_half(self):
        return (len(self.second) - 1) // 2

    @property
    def third_half(self):
        return (len(self.third) - 1) // 2

    @property
    def fine_reach(self):
        halves = [self.first_half, self.second_half] + ([self.third_half] if self.third_order else [])
        return max(halves)


def odd_taps(name, count, path):
    if count % 2 != 1:
        raise ValueError(f"{name} filter in {path} has an even tap count {count}")


def load_filters(m, n, path=None, third_order=None):
    """Taps of (M, N); with third_order (THIRD_ORDER, by default on at N = 14) the coarse second-order set and h3."""
    path = Path(path) if path else DEFAULT_PACKAGE
    if not path.exists():
        raise FileNotFoundError(f"filter package {path} not found")
    parameters, functions = Parser(path.read_text()).package()

    def coarse_set(prefix):
        count = parameters[f"{prefix.upper()}_TAPS"]
        odd_taps(prefix, count, path)
        taps = np.array([functions[f"{prefix}_coef"](k) for k in range(count)], dtype=np.int64)
        return taps, parameters[f"{prefix.upper()}_FRAC"]

    def derivative(prefix):
        count = functions[f"{prefix}_taps"](m, n)
        if not count:
            raise ValueError(f"no {prefix} filter for M={m} N={n} in {path}")
        odd_taps(f"{prefix} M={m} N={n}", count, path)
        taps = np.array([functions[f"{prefix}_coef"](m, n, k) for k in range(count)], dtype=np.int64)
        return taps, functions[f"{prefix}_frac"](m, n)

    coarse, coarse_frac = coarse_set("hc")
    first, first_frac = derivative("h1")
    second, second_frac = derivative("h2")
    filters = FilterSet(coarse, coarse_frac, first, first_frac, second, second_frac)
    if third_order is None:
        third_order = third_order_default(n)
    if not third_order:
        return filters

    # the build stops at elaboration where the package has no h3 for (M, N)
    if "h3_taps" not in functions or not functions["h3_taps"](m, n):
        raise ValueError(f"THIRD_ORDER = 1 needs h3 for M={m} N={n}, which {path} does not hold")
    filters.coarse2, filters.coarse2_frac = coarse_set("hc2")
    filters.cross_in, filters.cross_in_frac = coarse_set("gin")
    filters.cross_out, filters.cross_out_frac = coarse_set("gout")
    filters.third, filters.third_frac = derivative("h3")
    return filters
