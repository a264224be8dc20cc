# Localparams from the RTL include files

import os
import re

INCLUDE_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "rtl", "include")
INCLUDE_FILES = ("apl_cfg.vh", "apl_state.vh", "apl_msg.vh")

_DECL = re.compile(r"^\s*localparam\s+(?:integer\s+)?(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
_SIZED = re.compile(r"(\d+)'([bdh])([0-9a-fA-F_]+)")
_CHOICE = re.compile(r"^\s*\(([^?]*)\)\s*\?([^:?]*):([^:?]*)$")


def _to_python(expr):
    # Rewrite sized literals and integer division so eval follows Verilog
    def literal(match):
        base = {"b": 2, "d": 10, "h": 16}[match.group(2)]
        return str(int(match.group(3).replace("_", ""), base))

    expr = _SIZED.sub(literal, expr)
    expr = expr.replace("/", "//")
    # One conditional, as in (A != 0) ? B : C
    match = _CHOICE.match(expr)
    if match:
        expr = f"({match.group(2)}) if ({match.group(1)}) else ({match.group(3)})"
    return expr


def load(include_dir=INCLUDE_DIR, files=INCLUDE_FILES, known=None):
    # Known values stand in for the parameters that a file needs from its module
    values = dict(known or {})
    for name in files:
        path = os.path.join(include_dir, name)
        with open(path) as handle:
            for line in handle:
                match = _DECL.match(line)
                if not match:
                    continue
                key, expr = match.groups()
                try:
                    values[key] = eval(_to_python(expr), {"__builtins__": {}}, dict(values))
                except Exception as error:
                    raise ValueError(f"{path}: cannot evaluate {key} = {expr}") from error
    return values


class Params:
    """Attribute view of the localparams, for example P.REQ_FLIT_W"""

    def __init__(self, values):
        self.__dict__.update(values)

    def get(self, key, default=None):
        return self.__dict__.get(key, default)


P = Params(load())
