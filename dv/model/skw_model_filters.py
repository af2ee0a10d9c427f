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

@dataclass
class FilterSet:
    coarse:        np.ndarray
    coarse_frac:   int
    first:         np.ndarray
    first_frac:    int
    second:        np.ndarray
    second_frac:   int

    @property
    def coarse_half(self):
        return (len(self.coarse) - 1) // 2

    @property
    def first_half(self):
        return (len(self.first) - 1) // 2

    @property
    def second_half(self):
        return (len(self.second) - 1) // 2


def load_filters(m, n, path=None):
    path = Path(path) if path else DEFAULT_PACKAGE
    if not path.exists():
        raise FileNotFoundError(f"filter package {path} not found")
    parameters, functions = Parser(path.read_text()).package()

    coarse_taps = parameters["HC_TAPS"]
    if coarse_taps % 2 != 1:
        raise ValueError(f"coarse filter has an even tap count {coarse_taps}")
    coarse = np.array([functions["hc_coef"](k) for k in range(coarse_taps)], dtype=np.int64)

    def derivative(prefix):
        count = functions[f"{prefix}_taps"](m, n)
        if not count:
            raise ValueError(f"no {prefix} filter for M={m} N={n} in {path}")
        if count % 2 != 1:
            raise ValueError(f"{prefix} filter for M={m} N={n} has an even tap count {count}")
        taps = np.array([functions[f"{prefix}_coef"](m, n, k) for k in range(count)], dtype=np.int64)
        return taps, functions[f"{prefix}_frac"](m, n)

    first, first_frac = derivative("h1")
    second, second_frac = derivative("h2")
    return FilterSet(coarse, parameters["HC_FRAC"], first, first_frac, second, second_frac)
