# Register map from the software header

import ast
import operator
import re
from dataclasses import dataclass, field
from pathlib import Path

HEADER = Path(__file__).resolve().parents[2] / "sw" / "odr_regs.h"

DEFINE = re.compile(r"^\s*#\s*define\s+(\w+)(\(\s*\w+\s*\))?\s+(.+?)\s*$")
COMMENT = re.compile(r"/\*(.*?)\*/")
INT_SUFFIX = re.compile(r"\b(0[xX][0-9a-fA-F]+|\d+)[uUlL]+\b")

OPERATORS = {
    ast.Add: operator.add,
    ast.Sub: operator.sub,
    ast.Mult: operator.mul,
    ast.LShift: operator.lshift,
    ast.RShift: operator.rshift,
    ast.BitOr: operator.or_,
    ast.BitAnd: operator.and_,
    ast.BitXor: operator.xor,
}


def evaluate(text, names):
    text = INT_SUFFIX.sub(r"\1", text)

    def walk(node):
        if isinstance(node, ast.Expression):
            return walk(node.body)
        if isinstance(node, ast.Constant) and isinstance(node.value, int):
            return node.value
        if isinstance(node, ast.Name) and node.id in names:
            return names[node.id]
        if isinstance(node, ast.BinOp) and type(node.op) in OPERATORS:
            return OPERATORS[type(node.op)](walk(node.left), walk(node.right))
        if isinstance(node, ast.UnaryOp) and isinstance(node.op, ast.Invert):
            return ~walk(node.operand)
        raise ValueError(f"cannot evaluate {text!r}")

    return walk(ast.parse(text, mode="eval"))


@dataclass
class Register:
    name: str
    offset: int
    port: bool
    reset: int = 0
    fields: dict = field(default_factory=dict)


class RegMap:
    def __init__(self, path=HEADER):
        self.path = Path(path)
        self.constants = {}
        self.registers = {}
        self.port_base_expr = None
        self.port_base_arg = None
        self._parse(self.path.read_text())

    # Parse defines by section
    def _parse(self, text):
        section = ""
        offsets = []
        for line in text.splitlines():
            comment = COMMENT.search(line)
            if comment and not line.lstrip().startswith("#"):
                section = comment.group(1).strip().lower()
                continue
            line = COMMENT.sub("", line)
            match = DEFINE.match(line)
            if not match:
                continue
            name, argument, value = match.groups()
            if argument:
                if name == "ODR_PORT_BASE":
                    self.port_base_arg = argument.strip("() ")
                    self.port_base_expr = value
                continue
            try:
                number = evaluate(value, self.constants)
            except (ValueError, SyntaxError):
                continue
            self.constants[name] = number
            if "offset" in section:
                offsets.append((name, number, "port" in section))

        for name, number, port in offsets:
            short = name.removeprefix("ODR_PORT_" if port else "ODR_")
            self.registers[(short, port)] = Register(name, number, port)

        # Attach fields and reset values to the longest register name
        by_length = sorted(self.registers.values(), key=lambda reg: -len(reg.name))
        for name, number in self.constants.items():
            for suffix in ("_SHIFT", "_MASK", "_RESET"):
                if name.endswith(suffix):
                    break
            else:
                continue
            stem = name[: -len(suffix)]
            for reg in by_length:
                if stem == reg.name and suffix == "_RESET":
                    reg.reset = number
                    break
                if stem.startswith(reg.name + "_") and suffix != "_RESET":
                    field_name = stem[len(reg.name) + 1 :]
                    entry = reg.fields.setdefault(field_name, [0, 0])
                    entry[0 if suffix == "_SHIFT" else 1] = number
                    break

    # Look up registers and fields
    def register(self, name, port=None):
        name = name.upper()
        candidates = [name, name.removeprefix("ODR_")]
        if port is not None:
            candidates += [candidate.removeprefix("PORT_") for candidate in candidates]
        for candidate in candidates:
            reg = self.registers.get((candidate, port is not None))
            if reg is not None:
                return reg
        raise KeyError(f"register {name} {'in port block ' if port is not None else ''}not in {self.path.name}")

    def port_base(self, port):
        if self.port_base_expr is None:
            return self.constants["ODR_PORTS_BASE"] + self.constants["ODR_PORTS_STRIDE"] * port
        return evaluate(self.port_base_expr, {**self.constants, self.port_base_arg: port})

    def address(self, name, port=None):
        reg = self.register(name, port)
        return reg.offset + (self.port_base(port) if port is not None else 0)

    def field(self, name, field_name, port=None):
        reg = self.register(name, port)
        shift, mask = reg.fields[field_name.upper()]
        return shift, mask

    def encode(self, name, port=None, **values):
        reg = self.register(name, port)
        word = 0
        for field_name, value in values.items():
            shift, mask = reg.fields[field_name.upper()]
            if (value << shift) & ~mask:
                raise ValueError(f"{field_name}={value:#x} does not fit {reg.name}")
            word |= value << shift
        return word

    def decode(self, name, word, port=None):
        reg = self.register(name, port)
        return {key: (word & mask) >> shift for key, (shift, mask) in reg.fields.items()}

    def reset(self, name, port=None):
        return self.register(name, port).reset

    def const(self, name):
        name = name.upper()
        return self.constants.get(name, self.constants.get("ODR_" + name))


if __name__ == "__main__":
    regmap = RegMap()
    for (short, port), reg in sorted(regmap.registers.items(), key=lambda item: (item[0][1], item[1].offset)):
        block = "port" if port else "global"
        print(f"{block:6} {reg.offset:#06x} {short:18} reset {reg.reset:#x} fields {sorted(reg.fields)}")
