"""Packed-struct layouts read from the shared package, for $readmemh stimulus and results."""

import os
import re
from dataclasses import dataclass

import numpy as np

PKG_PATH = os.path.join(os.path.dirname(__file__), "..", "..", "rtl", "pkg", "rb_pkg.sv")


@dataclass
class Type:
    name: str
    width: int
    fields: list = None
    element: "Type" = None
    count: int = 0
    signed: bool = False


LOGIC = Type("logic", 1)


class Package:
    def __init__(self, path=PKG_PATH):
        with open(path) as handle:
            text = handle.read()
        text = re.sub(r"//[^\n]*", "", text)
        text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
        self.params = {}
        self.types = {"logic": LOGIC}
        for statement in self._statements(text):
            self._parse(statement)

    @staticmethod
    def _statements(text):
        depth = 0
        current = []
        for char in text:
            current.append(char)
            if char == "{":
                depth += 1
            elif char == "}":
                depth -= 1
            elif char == ";" and depth == 0:
                yield " ".join("".join(current).split())
                current = []

    def _eval(self, expr):
        expr = expr.replace("/", "//")
        return int(eval(expr, {"__builtins__": {}}, dict(self.params)))

    def _dims(self, text):
        return [(self._eval(hi), self._eval(lo)) for hi, lo in re.findall(r"\[([^:\]]+):([^\]]+)\]", text)]

    def _wrap(self, base, dims, signed=False):
        kind = base
        for hi, lo in reversed(dims):
            count = abs(hi - lo) + 1
            if kind is LOGIC:
                kind = Type("logic", count, signed=signed)
            else:
                kind = Type(f"{kind.name}[{count}]", kind.width * count, element=kind, count=count)
        return kind

    def _field(self, text):
        match = re.match(r"(\w+)\s*(signed)?\s*((?:\[[^\]]+\]\s*)*)(\w+)$", text.strip())
        base_name, signed, dims, name = match.groups()
        base = self.types[base_name]
        if base is LOGIC:
            dims_list = self._dims(dims)
            if len(dims_list) <= 1:
                width = abs(dims_list[0][0] - dims_list[0][1]) + 1 if dims_list else 1
                return name, Type("logic", width, signed=bool(signed))
            return name, self._wrap(Type("logic", abs(dims_list[-1][0] - dims_list[-1][1]) + 1,
                                         signed=bool(signed)), dims_list[:-1])
        return name, self._wrap(base, self._dims(dims))

    def _parse(self, statement):
        match = re.match(r"localparam int (?:unsigned |signed )?(\w+) = (.+);", statement)
        if match:
            self.params[match.group(1)] = self._eval(match.group(2))
            return
        match = re.match(r"typedef enum (\w+(?: unsigned)?)\s*((?:\[[^\]]+\])?)\s*\{(.*)\}\s*(\w+);",
                         statement)
        if match:
            base, dims, body, name = match.groups()
            width = 32 if base.startswith("int") else self._wrap(LOGIC, self._dims(dims)).width
            self.types[name] = Type(name, width)
            for index, item in enumerate(body.split(",")):
                key, _, value = item.partition("=")
                value = value.strip()
                if "'" in value:
                    radix, digits = value.split("'")[1][0], value.split("'")[1][1:]
                    number = int(digits, {"d": 10, "h": 16, "b": 2}[radix])
                else:
                    number = int(value) if value else index
                self.params[key.strip()] = number
            return
        match = re.match(r"typedef struct packed \{(.*)\}\s*(\w+);", statement)
        if match:
            body, name = match.groups()
            fields = [self._field(item) for item in body.split(";") if item.strip()]
            self.types[name] = Type(name, sum(kind.width for _, kind in fields), fields=fields)
            return
        match = re.match(r"typedef (\w+)\s*((?:\[[^\]]+\]\s*)+)(\w+);", statement)
        if match:
            base, dims, name = match.groups()
            self.types[name] = self._wrap(self.types[base], self._dims(dims))

    def pack(self, type_name, value):
        return pack(self.types[type_name], value)

    def unpack(self, type_name, bits):
        return unpack(self.types[type_name], bits)

    def width(self, type_name):
        return self.types[type_name].width


def pack(kind, value):
    if value is None:
        return 0
    if kind.fields is not None:
        if isinstance(value, (int, np.integer)):
            return int(value) & ((1 << kind.width) - 1)
        result = 0
        for name, field_type in kind.fields:
            part = value.get(name) if isinstance(value, dict) else getattr(value, name, None)
            result = (result << field_type.width) | pack(field_type, part)
        return result
    if kind.element is not None:
        result = 0
        for index in reversed(range(kind.count)):
            result = (result << kind.element.width) | pack(kind.element, value[index])
        return result
    if isinstance(value, (list, tuple)):
        value = sum((int(bit) & 1) << index for index, bit in enumerate(value))
    return int(value) & ((1 << kind.width) - 1)


def unpack(kind, bits):
    if kind.fields is not None:
        out = {}
        position = kind.width
        for name, field_type in kind.fields:
            position -= field_type.width
            out[name] = unpack(field_type, (bits >> position) & ((1 << field_type.width) - 1))
        return out
    if kind.element is not None:
        mask = (1 << kind.element.width) - 1
        return [unpack(kind.element, (bits >> (index * kind.element.width)) & mask)
                for index in range(kind.count)]
    value = bits & ((1 << kind.width) - 1)
    if kind.signed and value >> (kind.width - 1):
        value -= 1 << kind.width
    return value


def hex_line(value, width):
    return format(value, "0{}x".format((width + 3) // 4))
