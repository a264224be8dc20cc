# Register header reader

import os
import re

HEADER = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "sw", "apl_llc_regs.h")

_NAME = r"[A-Za-z_]\w*"
_DEFINE = re.compile(rf"^#\s*define\s+({_NAME})(\(([^)]*)\))?(?:\s+(.*))?$")
_LITERAL = re.compile(r"\b(0[xX][0-9a-fA-F]+|\d+)([uUlL]*)\b")
_CAST = re.compile(r"\(\s*(?:u?int(?:8|16|32|64)_t|unsigned(?:\s+(?:int|long))*|int|long)\s*\)")
_ALLOWED = re.compile(r"^[\w\s()+\-*/%<>&|^~,]*$")

# Lines that carry no register facts
_SKIP = (
    re.compile(r"^#\s*(ifndef|ifdef)\s+\w+$"),
    re.compile(r"^#\s*endif\b.*$"),
    re.compile(r"^#\s*pragma\s+once$"),
    re.compile(r"^#\s*include\s+[<\"][\w./]+[>\"]$"),
    re.compile(r"^extern\s+\"C\"\s*\{$"),
    re.compile(r"^\}$"),
)


class HeaderError(Exception):
    pass


def _strip_comments(text):
    # Keep the line count, so errors name the right line
    text = re.sub(r"/\*.*?\*/", lambda match: "\n" * match.group(0).count("\n"), text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def _logical_lines(text):
    number = 0
    pending = ""
    start = 1
    for raw in text.split("\n"):
        number += 1
        if not pending:
            start = number
        if raw.rstrip().endswith("\\"):
            pending += raw.rstrip()[:-1] + " "
            continue
        yield start, (pending + raw).strip()
        pending = ""
    if pending:
        yield start, pending.strip()


def _to_python(expr):
    expr = _CAST.sub("", expr)
    expr = _LITERAL.sub(lambda match: str(int(match.group(1), 0)), expr)
    if not _ALLOWED.match(expr):
        raise ValueError(f"unsupported text in {expr!r}")
    return expr.replace("/", "//")


class RegHeader:
    """Object-like macros as integers and function-like macros as callables"""

    def __init__(self, path=HEADER):
        self.path = os.path.normpath(path)
        self.values = {}
        self.macros = {}
        self.guards = set()
        self._scope = {"__builtins__": {}}
        if not os.path.isfile(self.path):
            raise HeaderError(f"register header {self.path} is missing")
        with open(self.path) as handle:
            text = _strip_comments(handle.read())
        for number, line in _logical_lines(text):
            if line:
                self._parse(number, line)
        if not self.values and not self.macros:
            raise HeaderError(f"{self.path}: no register definition found")

    def _fail(self, number, line, why):
        raise HeaderError(f"{self.path}:{number}: cannot parse {line!r}: {why}")

    def _parse(self, number, line):
        match = _DEFINE.match(line)
        if match is None:
            if any(pattern.match(line) for pattern in _SKIP):
                return
            self._fail(number, line, "not a #define, include guard or linkage line")
        name, params, body = match.group(1), match.group(3), match.group(4)
        if name in self.values or name in self.macros:
            self._fail(number, line, f"{name} is defined twice")
        if body is None:
            if params is not None:
                self._fail(number, line, "function-like macro without a body")
            self.guards.add(name)
            return
        try:
            expr = _to_python(body)
        except ValueError as error:
            self._fail(number, line, str(error))
        if params is None:
            try:
                value = eval(expr, self._scope)
            except Exception as error:
                self._fail(number, line, f"cannot evaluate: {error}")
            if not isinstance(value, int) or value < 0:
                self._fail(number, line, f"value {value!r} is not an unsigned integer")
            self.values[name] = value
            self._scope[name] = value
            return
        names = [param.strip() for param in params.split(",") if param.strip()]
        if not all(re.fullmatch(_NAME, param) for param in names):
            self._fail(number, line, "bad parameter list")
        try:
            code = compile(f"lambda {', '.join(names)}: {expr}", self.path, "eval")
            function = eval(code, self._scope)
        except Exception as error:
            self._fail(number, line, f"cannot evaluate: {error}")
        self.macros[name] = function
        self._scope[name] = function

    def __getitem__(self, name):
        if name not in self.values:
            raise KeyError(f"{name} is not defined in {self.path}")
        return self.values[name]

    def get(self, name, default=None):
        return self.values.get(name, default)

    def __contains__(self, name):
        return name in self.values or name in self.macros

    def call(self, name, *args):
        if name not in self.macros:
            raise KeyError(f"macro {name} is not defined in {self.path}")
        value = self.macros[name](*args)
        if not isinstance(value, int) or value < 0:
            raise HeaderError(f"{name}{args} gives {value!r}, not an unsigned integer")
        return value


_loaded = None


def load():
    """The project's header, read once"""
    global _loaded
    if _loaded is None:
        _loaded = RegHeader()
    return _loaded
