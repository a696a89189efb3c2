"""Packs and unpacks the records of hsd_pkg as Python values.

The record layouts are read from rtl/hsd_pkg.sv itself, so the testbenches
follow the package. A struct is a dict by field name, a packed array a list
with element 0 in the least significant bits, and a signed field a Python int.
"""

import os
import re

_PKG = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "rtl", "hsd_pkg.sv")

_params = {}
_types = {}


def _eval(expr):
    expr = expr.strip()
    for name in sorted(_params, key=len, reverse=True):
        expr = re.sub(rf"\b{name}\b", str(_params[name]), expr)
    expr = expr.replace("'1", "-1").replace("$clog2", "clog2")
    return int(eval(expr, {"__builtins__": {}}, {"clog2": lambda value: (int(value) - 1).bit_length()}))


def _dims(text):
    return [(_eval(hi), _eval(lo)) for hi, lo in re.findall(r"\[([^\]:]+):([^\]]+)\]", text)]


def _build(base, signed, dims):
    if base == "logic":
        if not dims:
            node = ("int", 1, signed)
        else:
            hi, lo = dims[-1]
            node = ("int", hi - lo + 1, signed)
            dims = dims[:-1]
    else:
        node = _types[base]
    for hi, lo in reversed(dims):
        node = ("array", hi - lo + 1, node)
    return node


def _parse_decl(decl):
    match = re.match(r"\s*(logic|\w+)\s*(signed)?\s*((?:\[[^\]]+\]\s*)*)\s*(\w+)\s*$", decl)
    if not match:
        raise ValueError(f"cannot parse declaration: {decl!r}")
    base, signed, dims, name = match.groups()
    return name, _build(base, bool(signed), _dims(dims))


def _load(path=_PKG):
    with open(path) as handle:
        text = handle.read()
    text = re.sub(r"//[^\n]*", "", text)
    for name, expr in re.findall(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*([^;]+);", text):
        _params[name] = _eval(expr)
    for match in re.finditer(r"typedef\s+(struct\s+packed\s*\{(.*?)\}\s*(\w+)|([^;{}]+?))\s*;", text, re.S):
        if match.group(2) is not None:
            fields = []
            for decl in match.group(2).split(";"):
                if decl.strip():
                    fields.append(_parse_decl(decl))
            _types[match.group(3)] = ("struct", fields)
        else:
            name, node = _parse_decl(match.group(4))
            _types[name] = node


def _width(node):
    kind = node[0]
    if kind == "int":
        return node[1]
    if kind == "array":
        return node[1] * _width(node[2])
    return sum(_width(field) for _, field in node[1])


def _pack(node, value):
    kind = node[0]
    if kind == "int":
        width = node[1]
        value = int(value)
        if node[2]:
            if not -(1 << (width - 1)) <= value < (1 << (width - 1)):
                raise ValueError(f"{value} does not fit signed {width} bits")
        elif not 0 <= value < (1 << width):
            raise ValueError(f"{value} does not fit unsigned {width} bits")
        return value & ((1 << width) - 1)
    if kind == "array":
        step = _width(node[2])
        if len(value) != node[1]:
            raise ValueError(f"array needs {node[1]} elements, got {len(value)}")
        bits = 0
        for index, element in enumerate(value):
            bits |= _pack(node[2], element) << (index * step)
        return bits
    bits = 0
    for name, field in node[1]:
        if name not in value:
            raise KeyError(f"missing field {name}")
        bits = (bits << _width(field)) | _pack(field, value[name])
    return bits


def _unpack(node, bits):
    kind = node[0]
    if kind == "int":
        width = node[1]
        bits &= (1 << width) - 1
        if node[2] and bits >> (width - 1):
            bits -= 1 << width
        return bits
    if kind == "array":
        step = _width(node[2])
        return [_unpack(node[2], bits >> (index * step)) for index in range(node[1])]
    value = {}
    shift = _width(node)
    for name, field in node[1]:
        shift -= _width(field)
        value[name] = _unpack(field, bits >> shift)
    return value


def zero(node_or_name):
    """A value of the named type with every field zero."""
    node = _types[node_or_name] if isinstance(node_or_name, str) else node_or_name
    return _unpack(node, 0)


def width(type_name):
    return _width(_types[type_name])


def pack(type_name, value):
    return _pack(_types[type_name], value)


def unpack(type_name, bits):
    return _unpack(_types[type_name], int(bits))


def param(name):
    return _params[name]


def load(package_file):
    """Adds the parameters and records of another package in rtl/, which may use those of hsd_pkg."""
    _load(os.path.join(os.path.dirname(_PKG), package_file))


_load()
