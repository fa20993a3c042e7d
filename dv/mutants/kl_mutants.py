#!/usr/bin/env python3
"""Mutation testing: draw one-line RTL faults into a table, then run each against its test."""

import argparse
import concurrent.futures
import csv
import hashlib
import os
import random
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import time
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
BUILD = ROOT / "build" / "mutants"

SEED = 4099
CONTROL_ROWS = 15
DATA_ROWS = 15
WAIVERS_MAX = 2
COLUMNS = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "test", "waiver"]

UNITS = ["ingest", "hist", "frame", "engine", "weather", "record", "regs", "mem"]

# Lint builds that every drawn fault must pass, so that it reaches the simulator
LINT_BUILDS = ["rtl/kl.f", "rtl/kl_minimal.f"]
LINT_MODELS = "rtl/mem/sim/sim.f"

# Generate blocks that no test elaborates, by file and label
DEAD_BLOCKS = {
    # The tests run the default build only, which has the snapshot port
    ("rtl/record/kl_record.sv", "g_no_snapshot"),
    # The one one-port RAM (the engine buffer, 2,048 x 32) is a single macro tile
    ("rtl/mem/kl_ram_1rw.sv", "g_flop"),
    ("rtl/mem/kl_ram_1rw.sv", "g_rows"),
}

# Unit tests by file, the rest of a unit goes to a top-level test
FILE_TESTS = {
    "rtl/engine/kl_coates.sv": "unit-coates",
    "rtl/engine/kl_echo_filter.sv": "unit-echo",
    "rtl/engine/kl_echo_detect.sv": "unit-echo",
    "rtl/engine/kl_cand_list.sv": "unit-echo",
    "rtl/engine/kl_divider.sv": "unit-echo",
    "rtl/engine/kl_range.sv": "unit-echo",
    "rtl/engine/kl_pass2.sv": "unit-echo",
    "rtl/mem/kl_ram_1rw.sv": "top-frames.1",
}
UNIT_TESTS = {
    "ingest": "unit-ingest",
    "hist": "unit-hist",
    "weather": "unit-weather",
    "frame": "top-frames.1",
    "engine": "top-frames.1",
    "record": "top-frames.1",
    "regs": "unit-regs",
}

# Control covers state, handshakes, pointers, fill levels and progress counters, enables and
# flags. Data covers the values that flow to the outputs: bin counts, sums, levels, ranges, record
# fields and statistics.
CONTROL_WORDS = {
    "accept", "active", "advance", "armed", "busy", "capture", "captured", "capturing", "clear",
    "close", "closing", "compared", "consumed", "count", "disabled", "done", "drain", "empty", "en",
    "enable", "expired", "fetch", "first", "flush", "flushed", "free", "full", "gap", "hazard",
    "head", "idx", "index", "init", "issue", "issued", "last", "launch", "move", "open",
    "occupied", "overrun", "pending", "phase", "pop", "pointer", "proc", "ptr", "push", "read",
    "reached", "reading", "ready", "release", "reads", "retired", "room", "run", "sending", "setup",
    "since", "slot", "span", "start", "started", "state", "stall", "steps", "tail", "take", "taken",
    "timed", "valid", "walk", "write", "near", "far", "alive", "stays", "skip", "beat",
    "pixels", "pixel", "job", "frame", "number", "rank", "access", "mapped", "writable",
    "legal", "ok", "irq", "queue", "entry", "stage", "ram", "req", "rsp", "wr", "rd", "ce", "we",
    "ren", "wen",
}
# Words that make a name control even next to a data word
HANDSHAKE_WORDS = {
    "valid", "ready", "done", "start", "busy", "en", "enable", "take", "push", "pop", "pending",
    "active", "stall", "advance", "ptr", "state", "ren", "wen", "we", "ce",
}
# Words that make a name data even next to a control word
DATA_WORDS = {
    "data", "value", "sum", "level", "bin", "echo", "range", "mean", "floor",
    "product", "partial", "shifted", "ratio", "log", "corr", "norm", "seed", "recip", "diff",
    "numerator", "den", "num", "area", "prom", "width", "intensity", "status", "drops",
    "noise", "threshold", "margin", "root", "rem", "trial", "quotient", "remainder", "divisor",
    "dividend", "tdata", "peak", "base", "ambient", "interp", "unity", "factor", "scaled",
}
# Names whose words mislead the rules above
NAME_KINDS = {
    "modify_count": "data",
    "count1_q": "data",
    "in_count": "data",
    "hit_count": "data",
    "member_count": "data",
    "survive_count": "control",
    "suppress_count": "data",
    "fetch_suppressed": "data",
    "frame_count_q": "data",
    "overrun_count_q": "data",
    "missing_count_q": "data",
    "dup_count_q": "data",
    "id_error_count_q": "data",
    "fog_count_q": "data",
    "rain_count_q": "data",
    "drop_count_q": "data",
    "drop_value": "data",
    "read_value": "data",
    "run_drops_sum": "data",
    "drop_base": "data",
    "fits": "data",
    "irq_status_q": "control",
    "stage_q": "data",
    "context_span_q": "data",
    "beat": "data",
    "echo_beat": "data",
    "issue_beat": "data",
    "bank_status": "data",
    "run_status": "data",
    "header": "data",
    "sum": "data",
    "prdata": "data",
    "read_word": "control",
    "bins_left_q": "control",
    "read_field": "data",
}
# A token count in the queue, the hot count of a lane, a bin count in Coates
FILE_NAME_KINDS = {
    ("rtl/frame/kl_token_queue.sv", "count_q"): "control",
    ("rtl/ingest/kl_ingest_lane.sv", "count_q"): "control",
    ("rtl/engine/kl_coates.sv", "count_q"): "data",
    ("rtl/engine/kl_pass2.sv", "count"): "data",
    ("rtl/hist/kl_hist.sv", "hit"): "control",
}


def fail(message):
    print(f"kl_mutants: {message}", file=sys.stderr)
    sys.exit(2)


# Lexer

TOKEN_RE = re.compile(
    r"""
    (?P<space>[ \t]+)
  | (?P<sized>\d[\d_]*\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+)
  | (?P<unsized>'[01xXzZ](?![\w']))
  | (?P<real>\d[\d_]*\.\d+)
  | (?P<number>\d[\d_]*)
  | (?P<ident>[A-Za-z_$][A-Za-z0-9_$]*)
  | (?P<string>"(?:[^"\\]|\\.)*")
  | (?P<op>'\{|<<<=|>>>=|===|!==|<<<|>>>|<<=|>>=|==|!=|<=|>=|&&|\|\||<<|>>|\+:|-:|\*\*
         |\+=|-=|\*=|/=|&=|\|=|\^=|~&|~\||~\^|\^~|\+\+|--|->|::|\.\*
         |[-+*/%<>=!~&|^?:;,.()\[\]{}#@'`\\])
    """,
    re.VERBOSE,
)


@dataclass
class Token:
    kind: str
    text: str
    line: int  # 1-based
    start: int  # column in the line
    end: int


def strip_comments(lines):
    """The lines with comments blanked out, so that columns stay where they are."""
    code = []
    in_block = False
    for raw in lines:
        out = []
        index = 0
        while index < len(raw):
            if in_block:
                end = raw.find("*/", index)
                if end < 0:
                    out.append(" " * (len(raw) - index))
                    index = len(raw)
                else:
                    out.append(" " * (end + 2 - index))
                    index = end + 2
                    in_block = False
                continue
            char = raw[index]
            if raw.startswith("//", index):
                out.append(" " * (len(raw) - index))
                break
            if raw.startswith("/*", index):
                in_block = True
                out.append("  ")
                index += 2
                continue
            if char == '"':
                end = index + 1
                while end < len(raw) and raw[end] != '"':
                    end += 2 if raw[end] == "\\" else 1
                out.append(raw[index : end + 1])
                index = end + 1
                continue
            out.append(char)
            index += 1
        code.append("".join(out))
    return code


def tokenize(code_lines):
    tokens = []
    for number, text in enumerate(code_lines, start=1):
        position = 0
        while position < len(text):
            match = TOKEN_RE.match(text, position)
            if not match:
                fail(f"cannot read line {number}: {text.strip()}")
            kind = match.lastgroup
            if kind != "space":
                tokens.append(Token(kind, match.group(), number, match.start(), match.end()))
            position = match.end()
    return tokens


# Statement reader

DECL_WORDS = {
    "logic", "bit", "byte", "int", "integer", "shortint", "longint", "wire", "reg", "genvar",
    "input", "output", "inout", "var", "localparam", "parameter", "typedef", "import", "real",
    "string", "signed", "unsigned", "const", "automatic", "static",
}
SKIP_WORDS = {
    "assert", "assume", "cover", "property", "sequence", "restrict", "expect",
    "$error", "$fatal", "$warning", "$info", "$display", "$write", "$finish", "$stop",
}
ASSIGN_OPS = {"=", "<=", "+=", "-=", "*=", "/=", "&=", "|=", "^=", "<<=", ">>=", "<<<=", ">>>="}


@dataclass
class Statement:
    kind: str  # assign, proc, cond, return, port
    tokens: list  # tokens of the mutable region
    all_tokens: list  # the whole statement, for neighbours
    target: str  # name that decides control or data
    reset: bool = False
    blocks: tuple = ()
    lines: set = field(default_factory=set)


class Reader:
    """Splits one module into statements and marks the tokens that a fault may touch."""

    def __init__(self, tokens, ifdef_lines):
        self.tokens = tokens
        self.ifdef_lines = ifdef_lines
        self.position = 0
        self.statements = []
        self.blocks = []  # (label, reset, procedural) of the open begin blocks

    def text(self, offset=0):
        index = self.position + offset
        return self.tokens[index].text if index < len(self.tokens) else ""

    def take(self):
        token = self.tokens[self.position]
        self.position += 1
        return token

    def group(self):
        """The tokens of the group that opens here, the brackets included."""
        out = [self.take()]
        depth = 1
        while depth:
            token = self.take()
            if token.text in OPENERS:
                depth += 1
            elif token.text in CLOSERS:
                depth -= 1
            out.append(token)
        return out

    def until_semicolon(self):
        """Tokens up to the next ';' outside any group, which is consumed."""
        depth = 0
        out = []
        while True:
            token = self.take()
            if token.text in OPENERS:
                depth += 1
            elif token.text in CLOSERS:
                depth -= 1
            elif token.text == ";" and depth == 0:
                return out
            out.append(token)

    def end_label(self):
        if self.text() == ":":
            self.take()
            self.take()

    def labels(self):
        return tuple(label for label, _, _ in self.blocks if label)

    def in_reset(self):
        return any(reset for _, reset, _ in self.blocks)

    def procedural(self):
        return any(procedural for _, _, procedural in self.blocks)

    def read(self):
        while self.position < len(self.tokens):
            self.statement(self.procedural(), self.in_reset())
        return self.statements

    def body(self, procedural, reset):
        """The statement or begin block after if, else, for, always or a case label."""
        if self.text() == "begin":
            self.take()
            label = ""
            if self.text() == ":":
                self.take()
                label = self.take().text
            depth = len(self.blocks)
            self.blocks.append((label, reset, procedural))
            while len(self.blocks) > depth:
                self.statement(procedural, reset)
        else:
            self.statement(procedural, reset)

    def statement(self, procedural, reset):
        word = self.text()
        kind = self.tokens[self.position].kind

        if word == "begin":
            self.body(procedural, reset)
        elif word == "end":
            self.take()
            self.end_label()
            self.blocks.pop()
        elif word in ("endmodule", "endgenerate", "endpackage", "endinterface"):
            self.take()
            self.end_label()
        elif word in ("module", "interface", "package"):
            self.until_semicolon()
        elif word in ("function", "task"):
            self.until_semicolon()
            while self.text() not in ("endfunction", "endtask"):
                self.statement(True, False)
            self.take()
            self.end_label()
        elif word in ("always_ff", "always_comb", "always_latch", "always", "initial", "final"):
            self.take()
            if self.text() == "@":
                self.take()
                if self.text() == "(":
                    self.group()
                else:
                    self.take()
            self.body(True, False)
        elif word == "generate":
            self.take()
        elif word in ("for", "foreach", "while", "repeat"):
            self.take()
            self.group()
            self.body(procedural, reset)
        elif word in ("unique", "priority", "unique0"):
            self.take()
        elif word in ("case", "casez", "casex"):
            self.take()
            self.group()
            while self.text() != "endcase":
                depth = 0
                while True:
                    token = self.take()
                    if token.text in OPENERS:
                        depth += 1
                    elif token.text in CLOSERS:
                        depth -= 1
                    elif token.text == ":" and depth == 0:
                        break
                self.body(procedural, reset)
            self.take()
        elif word == "if":
            self.if_statement(procedural, reset)
        elif word == "else":
            # Stray else: its if has been read with its body already
            self.take()
            self.body(procedural, reset)
        elif word in SKIP_WORDS or (kind == "ident" and word.startswith("$")):
            self.until_semicolon()
        elif word == ";":
            self.take()
        elif word == "assign":
            self.take()
            self.assignment("assign", self.until_semicolon(), reset)
        elif word == "return":
            self.take()
            region = self.until_semicolon()
            self.add(Statement("return", region, region, "", reset, self.labels()))
        elif word in DECL_WORDS:
            self.until_semicolon()
        elif kind == "ident":
            self.identifier_statement(procedural, reset)
        else:
            self.until_semicolon()

    def if_statement(self, procedural, reset):
        self.take()
        region = self.group()
        names = {token.text for token in outside_brackets(region) if token.kind == "ident"}
        if "rst_n" in names:
            # The reset test itself is left alone, and its branch holds reset values
            self.body(procedural, True)
        else:
            if procedural:
                self.add(Statement("cond", region, region, " ".join(sorted(names)), reset,
                                   self.labels()))
            self.body(procedural, reset)
        if self.text() == "else":
            self.take()
            if self.text() == "if":
                self.if_statement(procedural, reset)
            else:
                self.body(procedural, reset)

    def identifier_statement(self, procedural, reset):
        tokens = self.until_semicolon()
        # Instance: type #(...) name (...) or type name (...)
        if len(tokens) > 2 and (tokens[1].text == "#" or (
                tokens[1].kind == "ident" and tokens[2].text == "(")):
            self.instance(tokens)
            return
        # Declaration of a user type: type [packed dimensions] name
        index = 1
        while index < len(tokens) and tokens[index].text == "[":
            depth = 0
            while True:
                if tokens[index].text in OPENERS:
                    depth += 1
                elif tokens[index].text in CLOSERS:
                    depth -= 1
                index += 1
                if depth == 0:
                    break
        if index < len(tokens) and tokens[index].kind == "ident":
            return
        self.assignment("proc" if procedural else "assign", tokens, reset)

    def instance(self, tokens):
        """Port connections that hold an expression are regions, parameters are not."""
        index = 0
        depth = 0
        while index < len(tokens) and not (tokens[index].kind == "ident" and index > 0
                                           and tokens[index + 1].text == "(" and depth == 0):
            if tokens[index].text in OPENERS:
                depth += 1
            elif tokens[index].text in CLOSERS:
                depth -= 1
            index += 1
        # tokens[index] is the instance name, the port list follows
        index += 2
        while index < len(tokens):
            if (tokens[index].text == "." and index + 2 < len(tokens)
                    and tokens[index + 2].text == "("):
                port = tokens[index + 1].text
                start = index + 2
                depth = 0
                end = start
                while True:
                    if tokens[end].text in OPENERS:
                        depth += 1
                    elif tokens[end].text in CLOSERS:
                        depth -= 1
                    if depth == 0:
                        break
                    end += 1
                region = tokens[start + 1 : end]
                if region:
                    names = {t.text for t in outside_brackets(region) if t.kind == "ident"}
                    self.add(Statement("port", region, region,
                                       " ".join(sorted(names | {port})), self.in_reset(),
                                       self.labels()))
                index = end + 1
            else:
                index += 1

    def assignment(self, kind, tokens, reset):
        depth = 0
        for index, token in enumerate(tokens):
            if token.text in OPENERS:
                depth += 1
            elif token.text in CLOSERS:
                depth -= 1
            elif depth == 0 and token.text in ASSIGN_OPS:
                lhs = outside_brackets(tokens[:index])
                target = ".".join(t.text for t in lhs if t.kind == "ident")
                self.add(Statement(kind, tokens[index + 1 :], tokens, target, reset,
                                   self.labels()))
                return

    def add(self, statement):
        statement.lines = {token.line for token in statement.tokens}
        if not statement.tokens or any(line in self.ifdef_lines for line in statement.lines):
            return
        self.statements.append(statement)


OPENERS = ("(", "[", "{", "'{")
CLOSERS = (")", "]", "}")


def outside_brackets(tokens):
    """Tokens that are not inside an index or part-select."""
    out = []
    depth = 0
    for token in tokens:
        if token.text == "[":
            depth += 1
        elif token.text == "]":
            depth -= 1
        elif depth == 0:
            out.append(token)
    return out


def ifdef_regions(code_lines):
    """Lines inside `ifdef, `ifndef and `else regions, which one simulation build never sees."""
    inside = set()
    depth = 0
    for number, text in enumerate(code_lines, start=1):
        word = text.strip().split()[0] if text.strip() else ""
        if word in ("`ifdef", "`ifndef"):
            depth += 1
        if depth:
            inside.add(number)
        if word == "`endif":
            depth -= 1
    return inside


def blank_directives(code_lines):
    out = []
    for text in code_lines:
        if text.strip().startswith("`"):
            out.append(" " * len(text))
        else:
            out.append(text)
    return out


# Fault operators

OPERAND_END = {"ident", "number", "sized", "unsized", "real", "string"}
PRECEDENCE = {
    "||": 1, "&&": 2, "|": 3, "^": 4, "~^": 4, "^~": 4, "&": 5, "==": 6, "!=": 6, "===": 6,
    "!==": 6, "<": 7, "<=": 7, ">": 7, ">=": 7, "<<": 8, ">>": 8, "<<<": 8, ">>>": 8, "+": 9,
    "-": 9, "*": 10, "/": 10, "%": 10, "**": 11,
}


@dataclass
class Context:
    """One candidate line: its statement's tokens with group depth and protection."""

    statement: Statement
    line: int
    text: str  # the source line
    next_first: str  # first token of the statement's next line, or ';' at its end
    depth: dict = field(default_factory=dict)
    protected: set = field(default_factory=set)

    def __post_init__(self):
        tokens = self.statement.tokens
        depth = 0
        stack = []
        match = {}
        for index, token in enumerate(tokens):
            if token.text in OPENERS:
                stack.append(index)
                depth += 1
                self.depth[index] = depth
            elif token.text in CLOSERS:
                self.depth[index] = depth
                depth -= 1
                if stack:
                    match[stack.pop()] = index
            else:
                self.depth[index] = depth

        def text(index):
            return tokens[index].text if 0 <= index < len(tokens) else ""

        for start, stop in match.items():
            # Index and part-select
            if text(start) == "[":
                self.protected.update(range(start, stop + 1))
            # Cast width written as a group: (W + 1)'(x)
            if text(start) == "(" and text(stop + 1) == "'":
                self.protected.update(range(start, stop + 1))
            # Replication count: {N{x}} or {(A - B){x}}
            if text(start) == "{":
                inner = start + 1
                if text(inner) == "(" and inner in match and text(match[inner] + 1) == "{":
                    self.protected.update(range(inner, match[inner] + 1))
                elif text(inner + 1) == "{" and text(inner) not in OPENERS:
                    self.protected.add(inner)
        # Cast width written as a name or number: W'(x)
        for index in range(len(tokens)):
            if text(index + 1) == "'":
                self.protected.add(index)

    def on_line(self):
        return [i for i, token in enumerate(self.statement.tokens) if token.line == self.line]

    def token(self, index):
        tokens = self.statement.tokens
        return tokens[index] if 0 <= index < len(tokens) else None

    def binary(self, index):
        before = self.token(index - 1)
        if before is None:
            # A continuation line may open with the operator, the operand is on the line above
            whole = self.statement.all_tokens
            position = whole.index(self.statement.tokens[index])
            before = whole[position - 1] if position else None
            if before is None or before.text in ASSIGN_OPS:
                return False
        return before.kind in OPERAND_END or before.text in (")", "]", "}")

    def edit(self, start, end, replacement):
        return self.text[:start] + replacement + self.text[end:]


def op_eq_ne(context):
    swap = {"==": "!=", "!=": "==", "===": "!==", "!==": "==="}
    return [context.edit(t.start, t.end, swap[t.text])
            for i in context.on_line() if (t := context.token(i)).text in swap
            and i not in context.protected]


def op_relation(context):
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    return [context.edit(t.start, t.end, swap[t.text])
            for i in context.on_line() if (t := context.token(i)).text in swap
            and i not in context.protected and context.binary(i) and not min_max(context, i)]


def min_max(context, index):
    """A comparison that picks one of its own operands, (a < b) ? a : b, gives the same result
    with or without equality, so that fault would be equivalent."""
    tokens = context.statement.tokens
    depth = context.depth[index]
    opener = index - 1
    while opener >= 0 and not (tokens[opener].text == "(" and context.depth[opener] == depth):
        opener -= 1
    closer = index + 1
    while closer < len(tokens) and not (tokens[closer].text == ")"
                                        and context.depth[closer] == depth):
        closer += 1
    if opener < 0 or closer + 1 >= len(tokens) or tokens[closer + 1].text != "?":
        return False
    arms = ternary_arms(context, closer + 1, same_line=False)
    if arms is None:
        return False

    def bound(position, step):
        while 0 <= position + step < len(tokens):
            token = tokens[position + step]
            if context.depth[position + step] == depth and (
                    token.text in OPENERS + CLOSERS + ("?", ":", ",")
                    or PRECEDENCE.get(token.text, 99) < PRECEDENCE["<"]):
                break
            position += step
        return position

    def plain(start, stop):
        text = "".join(token.text for token in tokens[start:stop])
        while True:
            stripped = re.sub(r"(\b\w+|\([^()]*\))'\(", "(", text)
            if stripped == text:
                break
            text = stripped
        while text.startswith("(") and text.endswith(")"):
            text = text[1:-1]
        return text

    operands = {plain(bound(index, -1), index), plain(index + 1, bound(index, 1) + 1)}
    return operands == {plain(*arms[0]), plain(*arms[1])}


def op_add_sub(context):
    swap = {"+": "-", "-": "+"}
    return [context.edit(t.start, t.end, swap[t.text])
            for i in context.on_line() if (t := context.token(i)).text in swap
            and i not in context.protected and context.binary(i)]


def op_and_or(context):
    swap = {"&&": "||", "||": "&&", "&": "|", "|": "&"}
    return [context.edit(t.start, t.end, swap[t.text])
            for i in context.on_line() if (t := context.token(i)).text in swap
            and i not in context.protected and context.binary(i)]


def op_invert(context):
    statement = context.statement
    if statement.kind != "cond":
        return []
    tokens = statement.tokens
    first, last = tokens[0], tokens[-1]
    if first.line != context.line or last.line != context.line:
        return []
    inner = context.text[first.end : last.start]
    return [context.edit(first.start, last.end, f"(!({inner}))")]


def op_drop_not(context):
    out = []
    for i in context.on_line():
        token = context.token(i)
        if token.text in ("!", "~") and i not in context.protected:
            following = context.token(i + 1)
            if following is None or following.line != context.line:
                continue
            out.append(context.edit(token.start, following.start, ""))
    return out


def literal_plus_one(text):
    """The literal plus one if it fits its width, else zero; None where it has no value."""
    if text in ("'0", "'1"):
        return "'1" if text == "'0" else "'0"
    match = re.fullmatch(r"(\d[\d_]*)\s*'([sS]?)([bBoOdDhH])\s*([0-9a-fA-F_]+)", text)
    if match:
        width = int(match.group(1).replace("_", ""))
        base = {"b": 2, "o": 8, "d": 10, "h": 16}[match.group(3).lower()]
        digits = match.group(4).replace("_", "")
        value = int(digits, base) + 1
        if value >= 1 << width:
            value = 0
        new_digits = format(value, {2: "b", 8: "o", 10: "d", 16: "x"}[base])
        if base != 10:
            new_digits = new_digits.zfill(len(digits))
        if any(c in "ABCDEF" for c in digits):
            new_digits = new_digits.upper()
        return f"{match.group(1)}'{match.group(2)}{match.group(3)}{new_digits}"
    if re.fullmatch(r"\d[\d_]*", text):
        return str(int(text.replace("_", "")) + 1)
    return None


def op_constant(context):
    out = []
    for i in context.on_line():
        token = context.token(i)
        if token.kind in ("sized", "unsized", "number") and i not in context.protected:
            before = context.token(i - 1)
            if before is not None and before.text in ("**", "<<", ">>", "<<<", ">>>"):
                continue
            replacement = literal_plus_one(token.text)
            if replacement is not None and replacement != token.text:
                out.append(context.edit(token.start, token.end, replacement))
    return out


def operand_end(context, index, precedence):
    """Index one past the operand that follows the operator at index, or None."""
    tokens = context.statement.tokens
    depth = context.depth[index]
    position = index + 1
    while position < len(tokens):
        token = tokens[position]
        if token.line != context.line:
            # The operand may end with the line when the next line goes on at a weaker operator
            following = token.text
            if PRECEDENCE.get(following, 99) <= precedence or following in (
                    ")", "}", "]", ",", "?", ":"):
                return position
            return None
        if context.depth[position] < depth or (
                context.depth[position] == depth and token.text in CLOSERS):
            return position
        if context.depth[position] == depth and token.text not in OPENERS:
            if token.text in (",", "?", ":", ";"):
                return position
            if PRECEDENCE.get(token.text, 99) <= precedence and context.binary(position):
                return position
        position += 1
    return position


def op_drop_term(context):
    out = []
    tokens = context.statement.tokens
    for i in context.on_line():
        token = context.token(i)
        if token.text not in ("&&", "||", "&", "|") or i in context.protected:
            continue
        if not context.binary(i):
            continue
        end = operand_end(context, i, PRECEDENCE[token.text])
        if end is None or end == i + 1:
            continue
        before = context.token(i - 1)
        after = context.token(end)
        if before is not None and before.line == context.line:
            # Drop the operator with the space in front of it
            text = context.edit(before.end, tokens[end - 1].end, "")
        elif after is not None and after.line == context.line:
            # The line opens with the operator, so the next token takes its place
            text = context.edit(token.start, after.start, "")
        else:
            text = context.edit(token.start, tokens[end - 1].end, "")
        if re.search(r"[A-Za-z0-9_]", text):
            out.append(text.rstrip())
    return out


def ternary_arms(context, index, same_line=True):
    """Token ranges of the two arms of the '?' at index, or None when they leave the line."""
    tokens = context.statement.tokens
    depth = context.depth[index]
    nesting = 0
    colon = None
    for j in range(index + 1, len(tokens)):
        if same_line and tokens[j].line != context.line:
            return None
        if context.depth[j] != depth:
            continue
        if tokens[j].text in CLOSERS:
            return None
        if tokens[j].text == "?":
            nesting += 1
        elif tokens[j].text == ":":
            if nesting == 0:
                colon = j
                break
            nesting -= 1
    if colon is None or colon == index + 1:
        return None
    end = None
    for j in range(colon + 1, len(tokens)):
        if same_line and tokens[j].line != context.line:
            break
        if context.depth[j] < depth or (context.depth[j] == depth
                                        and tokens[j].text in (")", "]", "}", ",", ";")):
            end = j
            break
    if end is None:
        last_line = max(token.line for token in tokens)
        if not same_line or context.line == last_line or context.next_first in (")", "}", ",", ";"):
            end = max(j for j in range(len(tokens))
                      if not same_line or tokens[j].line == context.line) + 1
        else:
            return None
    if end == colon + 1:
        return None
    return (index + 1, colon), (colon + 1, end)


def op_ternary(context):
    out = []
    tokens = context.statement.tokens
    for i in context.on_line():
        if context.token(i).text != "?" or i in context.protected:
            continue
        arms = ternary_arms(context, i)
        if arms is None:
            continue
        (true_start, true_end), (false_start, false_end) = arms
        true_text = context.text[tokens[true_start].start : tokens[true_end - 1].end]
        false_text = context.text[tokens[false_start].start : tokens[false_end - 1].end]
        if true_text.strip() == false_text.strip():
            continue
        if "?" in false_text:
            false_text = f"({false_text})"
        if "?" in true_text:
            true_text = f"({true_text})"
        text = (context.text[: tokens[true_start].start] + false_text
                + context.text[tokens[true_end - 1].end : tokens[false_start].start] + true_text
                + context.text[tokens[false_end - 1].end :])
        out.append(text)
    return out


OPERATORS = {
    "eq_ne": op_eq_ne,
    "relation": op_relation,
    "add_sub": op_add_sub,
    "and_or": op_and_or,
    "invert": op_invert,
    "drop_not": op_drop_not,
    "constant": op_constant,
    "drop_term": op_drop_term,
    "ternary": op_ternary,
}


# Candidates


@dataclass
class Candidate:
    unit: str
    kind: str
    file: str
    line: int
    text: str
    context: Context
    operators: list


def unit_files():
    files = []
    for unit in UNITS:
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            head = path.read_text().splitlines()[:3]
            if any("Generated" in line or "generated" in line for line in head):
                continue
            files.append((unit, path.relative_to(ROOT).as_posix()))
    return files


def declared_single_bits(tokens):
    """Names declared without a packed range (one bit) in this file."""
    single = set()
    for index, token in enumerate(tokens):
        if token.text in ("logic", "bit", "wire", "reg") and index + 1 < len(tokens):
            following = tokens[index + 1]
            if following.kind == "ident":
                single.add(following.text)
    return single


def words(name):
    parts = re.split(r"[._\[\]]+", name)
    return [p for p in parts if p and p not in ("q", "d", "n", "i", "o")]


def name_kind(file, name, single_bits):
    base = name.split(".")[0]
    last = name.split(".")[-1]
    for key in (name, base, last):
        if (file, key) in FILE_NAME_KINDS:
            return FILE_NAME_KINDS[(file, key)]
        if NAME_KINDS.get(key):
            return NAME_KINDS[key]
    parts = words(name)
    if any(part in HANDSHAKE_WORDS for part in parts):
        return "control"
    if any(part in DATA_WORDS for part in parts):
        return "data"
    if any(part in CONTROL_WORDS for part in parts):
        return "control"
    if base in single_bits and "." not in name:
        return "control"
    return "data"


def classify(file, statement, single_bits):
    if statement.kind in ("cond", "port"):
        names = statement.target.split()
        kinds = [name_kind(file, name, single_bits) for name in names if not name.isupper()]
        # A test of parameters alone is a build option, so control
        return "control" if "control" in kinds or not kinds else "data"
    if statement.kind == "return":
        return "data"
    return name_kind(file, statement.target, single_bits)


def candidates():
    pool = []
    for unit, file in unit_files():
        lines = (ROOT / file).read_text().splitlines()
        code = strip_comments(lines)
        inside = ifdef_regions(code)
        tokens = tokenize(blank_directives(code))
        single_bits = declared_single_bits(tokens)
        statements = Reader(tokens, inside).read()
        for statement in statements:
            if any((file, label) in DEAD_BLOCKS for label in statement.blocks):
                continue
            if statement.target.startswith("unused"):
                continue
            kind = classify(file, statement, single_bits)
            if statement.reset and kind == "data":
                continue
            ordered = sorted(statement.lines)
            for line in ordered:
                following = [t for t in statement.tokens if t.line > line]
                next_first = following[0].text if following else ";"
                context = Context(statement, line, lines[line - 1], next_first)
                applicable = [name for name, operator in OPERATORS.items() if operator(context)]
                if applicable:
                    pool.append(Candidate(unit, kind, file, line, lines[line - 1], context,
                                          applicable))
    # One entry per line, the first statement on it wins
    seen = set()
    unique = []
    for candidate in pool:
        key = (candidate.file, candidate.line)
        if key not in seen:
            seen.add(key)
            unique.append(candidate)
    return unique


def test_for(candidate):
    if candidate.file in FILE_TESTS:
        return FILE_TESTS[candidate.file]
    if candidate.unit == "mem":
        # The weather unit has the two-port RAMs in flops and in one macro row, the histogram banks
        # are several rows deep
        blocks = candidate.context.statement.blocks
        return "unit-weather" if {"g_flop", "g_one_row"} & set(blocks) else "unit-hist"
    return UNIT_TESTS[candidate.unit]


# Table


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open(newline="") as handle:
        return list(csv.DictReader(handle))


def write_table(rows):
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow({column: row.get(column, "") for column in COLUMNS})


def quotas(pool, total, kind):
    """Rows per unit for one kind: one for every unit that has a line, the rest by pool size."""
    counts = {unit: sum(1 for c in pool if c.unit == unit and c.kind == kind) for unit in UNITS}
    present = [unit for unit in UNITS if counts[unit]]
    share = {unit: (1 if unit in present else 0) for unit in UNITS}
    left = total - len(present)
    size = sum(counts.values())
    exact = {unit: left * counts[unit] / size for unit in present}
    for unit in present:
        share[unit] += int(exact[unit])
    rest = total - sum(share.values())
    order = sorted(present, key=lambda unit: (-(exact[unit] - int(exact[unit])), UNITS.index(unit)))
    for unit in order[:rest]:
        share[unit] += 1
    return share


def random_source(seed, path):
    """A fixed byte stream for shuf made from the seed."""
    with open(path, "wb") as handle:
        for block in range(1 << 14):
            handle.write(hashlib.sha256(f"kl-mutants {seed} {block}".encode()).digest())


def shuffled(keys, seed):
    with tempfile.TemporaryDirectory() as scratch:
        source = Path(scratch) / "random"
        random_source(seed, source)
        result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(keys) + "\n",
                                capture_output=True, text=True, check=True)
    return result.stdout.split()


def lint_clean(file, new_line_text, line):
    """The default and minimal builds still compile in slang with the line changed."""
    with tempfile.TemporaryDirectory() as scratch:
        scratch = Path(scratch)
        shutil.copytree(ROOT / "rtl", scratch / "rtl")
        target = scratch / file
        lines = target.read_text().splitlines(keepends=True)
        ending = "\n" if lines[line - 1].endswith("\n") else ""
        lines[line - 1] = new_line_text + ending
        target.write_text("".join(lines))
        for build in LINT_BUILDS:
            result = subprocess.run(
                ["slang", "--quiet", "--top", "kl_top", "-f", LINT_MODELS, "-f", build],
                cwd=scratch, capture_output=True, text=True)
            if result.returncode != 0:
                return False
    return True


def command_candidates(args):
    pool = candidates()
    for candidate in pool:
        print(f"{candidate.unit:8} {candidate.kind:8} {candidate.file}:{candidate.line:<4} "
              f"{','.join(candidate.operators):40} {candidate.text.strip()}")
    for kind in ("control", "data"):
        counts = {unit: sum(1 for c in pool if c.unit == unit and c.kind == kind) for unit in UNITS}
        print(f"{kind}: {counts}", file=sys.stderr)


def command_draw(args):
    if shutil.which("shuf") is None or shutil.which("slang") is None:
        fail("draw needs shuf and slang")
    rows = read_table()
    pool = candidates()
    taken = {(row["file"], int(row["line"])) for row in rows}
    plan = {}
    for kind, total in (("control", CONTROL_ROWS), ("data", DATA_ROWS)):
        share = quotas(pool, total, kind)
        have = {unit: sum(1 for row in rows if row["unit"] == unit and row["kind"] == kind)
                for unit in UNITS}
        room = total - sum(have.values())
        for unit in UNITS:
            need = max(0, share[unit] - have[unit])
            need = min(need, room)
            room -= need
            plan[(unit, kind)] = need
    if not any(plan.values()):
        print("kl_mutants: the table is full, nothing drawn")
        return
    by_key = {f"{c.file}:{c.line}": c for c in pool}
    keys = [f"{c.file}:{c.line}" for c in pool]
    draw_seed = f"{SEED}-{len(rows)}"
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    added = []
    for key in shuffled(keys, draw_seed):
        candidate = by_key[key]
        slot = (candidate.unit, candidate.kind)
        if plan.get(slot, 0) == 0 or (candidate.file, candidate.line) in taken:
            continue
        mutant_id = f"M{next_id:02d}"
        choice = pick_fault(candidate, mutant_id)
        if choice is None:
            continue
        operator, new_text = choice
        row = {
            "id": mutant_id,
            "unit": candidate.unit,
            "kind": candidate.kind,
            "file": candidate.file,
            "line": str(candidate.line),
            "operator": operator,
            "old": candidate.text.strip(),
            "new": new_text.strip(),
            "test": test_for(candidate),
            "waiver": "",
        }
        rows.append(row)
        added.append(row)
        taken.add((candidate.file, candidate.line))
        plan[slot] -= 1
        next_id += 1
        if not any(plan.values()):
            break
    write_table(rows)
    for row in added:
        print(f"{row['id']} {row['unit']:8} {row['kind']:8} {row['file']}:{row['line']} "
              f"[{row['operator']}] {row['test']}")
        print(f"    - {row['old']}")
        print(f"    + {row['new']}")
    short = {slot: need for slot, need in plan.items() if need}
    if short:
        print(f"kl_mutants: too few lines for {short}", file=sys.stderr)
    print(f"kl_mutants: {len(added)} rows added, {len(rows)} in the table")


def pick_fault(candidate, mutant_id):
    """First operator, in an order seeded by the row's id, whose fault differs and compiles."""
    generator = random.Random(f"{SEED}-{mutant_id}")
    order = list(OPERATORS)
    generator.shuffle(order)
    for name in order:
        edits = OPERATORS[name](candidate.context)
        edits = [text for text in edits if text.strip() != candidate.text.strip()]
        generator.shuffle(edits)
        for text in edits:
            if lint_clean(candidate.file, text, candidate.line):
                return name, text
    return None


# Runs


def sim_build_error_pattern():
    """The simulator's compile error pattern, kept with the tool's other settings in tools/."""
    result = subprocess.run(
        ["make", "-s", "--no-print-directory", "-f", "tools/tools.mk", "--eval",
         "kl-mutants-pattern: ; @:$(info $(SIM_BUILD_ERROR))", "kl-mutants-pattern"],
        cwd=ROOT, capture_output=True, text=True)
    pattern = result.stdout.strip()
    return re.compile(pattern, re.MULTILINE) if result.returncode == 0 and pattern else None


def tracked_files(untracked):
    command = ["git", "ls-files", "-z"]
    if untracked:
        command += ["--cached", "--others", "--exclude-standard"]
    result = subprocess.run(command, cwd=ROOT, capture_output=True, check=True)
    return [name for name in result.stdout.decode().split("\0") if name]


def make_copy(destination, files):
    if destination.exists():
        shutil.rmtree(destination)
    for name in files:
        source = ROOT / name
        if not source.is_file():
            continue
        target = destination / name
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(source, target)


def apply_fault(copy, row):
    """Change the row's line in the copy; returns a status when it cannot."""
    target = copy / row["file"]
    if not target.is_file():
        return "no file"
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # Edits above the line move it: follow the text when it is still there exactly once
        matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return "line gone"
        number = matches[0]
    old = lines[number - 1]
    indent = old[: len(old) - len(old.lstrip())]
    ending = "\n" if old.endswith("\n") else ""
    lines[number - 1] = indent + row["new"] + ending
    target.write_text("".join(lines))
    return None


def run_make(copy, test, limit, log):
    start = time.monotonic()
    with open(log, "w") as handle:
        process = subprocess.Popen(["make", "-C", str(copy), test], stdout=handle,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    return code, time.monotonic() - start


def build_failed(copy, log, pattern):
    texts = [Path(log).read_text(errors="replace")]
    for sim_log in (copy / "build").rglob("sim.log"):
        texts.append(sim_log.read_text(errors="replace"))
    return any(pattern.search(text) for text in texts)


def is_proof(row):
    return row.get("waiver", "").strip().startswith("eqy ")


def prove_equivalent(row, copy):
    """Equivalence proof of the survivor: 'eqy TOP FILE...' names the module and its sources."""
    _, top, *sources = row["waiver"].split()
    work = BUILD / f"{row['id']}-eqy"
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    config = work / "proof.eqy"
    gold = " ".join(str(ROOT / name) for name in sources)
    gate = " ".join(str(copy / name) for name in sources)
    config.write_text(f"""[gold]
read_slang {gold} --top {top}
prep -top {top}

[gate]
read_slang {gate} --top {top}
prep -top {top}

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
""")
    with open(work / "eqy.log", "w") as handle:
        try:
            code = subprocess.run(["eqy", "-f", str(config), "-d", str(work / "run")],
                                  stdout=handle, stderr=subprocess.STDOUT, timeout=1800).returncode
        except subprocess.TimeoutExpired:
            return False
    return code == 0


def run_one(row, files, limit, pattern, dry_run):
    copy = BUILD / row["id"]
    make_copy(copy, files)
    status = apply_fault(copy, row)
    if status:
        return status, 0.0
    if dry_run:
        return "applied", 0.0
    log = BUILD / f"{row['id']}.log"
    code, seconds = run_make(copy, row["test"], limit, log)
    if code is None:
        return "time-out", seconds
    if code == 0:
        if is_proof(row):
            return ("equivalent" if prove_equivalent(row, copy) else "survived"), seconds
        return "survived", seconds
    if build_failed(copy, log, pattern):
        return "build error", seconds
    return "killed", seconds


def command_run(args):
    rows = read_table()
    if not rows:
        fail("the table is empty, run draw first")
    waived = [row for row in rows if row.get("waiver", "").strip() and not is_proof(row)]
    if len(waived) > WAIVERS_MAX:
        fail(f"{len(waived)} waivers, at most {WAIVERS_MAX} are allowed")
    if args.ids:
        known = {row["id"] for row in rows}
        unknown = [i for i in args.ids if i not in known]
        if unknown:
            fail(f"unknown ids {' '.join(unknown)}")
        rows = [row for row in rows if row["id"] in args.ids]
    pattern = None
    if not args.dry_run:
        pattern = sim_build_error_pattern()
        if pattern is None:
            fail("tools/tools.mk defines no SIM_BUILD_ERROR, so a build error could pass as a kill")
    BUILD.mkdir(parents=True, exist_ok=True)
    files = tracked_files(args.untracked)
    jobs = args.jobs or max(1, (os.cpu_count() or 2) // 2)

    results = {}
    limits = {}
    baseline_ok = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        # Unchanged copy first: a test that fails without a fault kills nothing
        if not args.dry_run:
            base = BUILD / "base"
            make_copy(base, files)
            tests = sorted({row["test"] for row in rows})
            runs = {test: pool.submit(run_make, base, test, args.timeout or 3600,
                                      BUILD / f"base-{test}.log") for test in tests}
            for test in tests:
                code, seconds = runs[test].result()
                baseline_ok[test] = code == 0
                limits[test] = args.timeout or max(120.0, 5 * seconds)
                print(f"base {test:14} {'passed' if code == 0 else 'FAILED'} in {seconds:.0f} s")

        futures = {}
        for row in rows:
            if not args.dry_run and not baseline_ok[row["test"]]:
                results[row["id"]] = ("base fails", 0.0)
                continue
            futures[pool.submit(run_one, row, files, limits.get(row["test"], 0), pattern,
                                args.dry_run)] = row
        for future in concurrent.futures.as_completed(futures):
            results[futures[future]["id"]] = future.result()

    killed = survived = other = 0
    passed = True
    with (BUILD / "results.csv").open("w", newline="") as handle:
        writer = csv.writer(handle, lineterminator="\n")
        writer.writerow(["id", "unit", "kind", "test", "status", "seconds", "waiver"])
        for row in rows:
            status, seconds = results[row["id"]]
            waiver = row.get("waiver", "").strip()
            writer.writerow([row["id"], row["unit"], row["kind"], row["test"], status,
                             f"{seconds:.0f}", waiver])
            waived_row = bool(waiver) and not is_proof(row)
            note = f" (waived: {waiver})" if waived_row else ""
            print(f"{row['id']} {row['unit']:8} {row['kind']:8} {row['test']:14} {status}{note}")
            if status in ("killed", "equivalent"):
                killed += status == "killed"
                other += status == "equivalent"
            elif status == "survived":
                survived += 1
            else:
                other += 1
            if status not in ("killed", "equivalent") and not waived_row:
                passed = False
    if args.dry_run:
        applied = sum(1 for row in rows if results[row["id"]][0] == "applied")
        print(f"{applied} applied, {len(rows) - applied} other")
        return 0 if applied == len(rows) else 1
    equivalent = sum(1 for row in rows if results[row["id"]][0] == "equivalent")
    print(f"{killed} killed, {equivalent} proved equivalent, {survived} survived, "
          f"{other - equivalent} other")
    return 0 if passed else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    commands.add_parser("candidates", help="list the lines a fault may be drawn from")
    commands.add_parser("draw", help="draw rows until the table holds its share of each unit")
    run = commands.add_parser("run", help="run mutants against their tests")
    run.add_argument("ids", nargs="*", help="mutant ids, all when none are given")
    run.add_argument("--jobs", type=int, default=0,
                     help="mutants at once, half the CPUs by default")
    run.add_argument("--timeout", type=float, default=0,
                     help="wall-clock limit per mutant in seconds, five times the clean run "
                     "by default")
    run.add_argument("--dry-run", action="store_true", help="copy and apply only, run no test")
    run.add_argument("--untracked", action="store_true",
                     help="copy untracked files too, for a tree that is not committed yet")
    args = parser.parse_args()
    if args.command == "candidates":
        command_candidates(args)
    elif args.command == "draw":
        command_draw(args)
    else:
        sys.exit(command_run(args))


if __name__ == "__main__":
    main()
