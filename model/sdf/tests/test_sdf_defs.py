"""model/sdf/sdf_defs.py carries the numbers of rtl/sdf/include/sdf_defs.vh: every localparam
of the include file is parsed and compared, and every constant of the module has one."""

import os
import re

import sdf_defs

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
VH_PATH = os.path.join(ROOT, "rtl", "sdf", "include", "sdf_defs.vh")
LOCALPARAM = re.compile(r"^\s*localparam\s+(?:integer\s+|\[\s*\d+\s*:\s*0\s*\]\s+)?(SDF_\w+)\s*=\s*([^;]+);")


def verilog_number(text):
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(\d+)?'([bhd])([0-9a-fA-F]+)", text)
    if match:
        width, base, digits = match.groups()
        value = int(digits, {"b": 2, "h": 16, "d": 10}[base])
        assert width is None or value < (1 << int(width)), text
        return value
    assert re.fullmatch(r"-?\d+", text), "unparsed value %r" % text
    return int(text)


def parse_vh():
    params = {}
    with open(VH_PATH) as handle:
        for line in handle:
            code = line.split("//")[0]
            if "localparam" not in code:
                continue
            match = LOCALPARAM.match(code)
            assert match, "unparsed localparam line: %r" % line
            params[match.group(1)[4:]] = verilog_number(match.group(2))
    return params


def python_constants():
    return {
        name: value
        for name, value in vars(sdf_defs).items()
        if re.fullmatch(r"[A-Z][A-Z0-9_]*", name) and isinstance(value, int)
    }


def test_every_localparam_in_python():
    params = parse_vh()
    assert len(params) > 100
    consts = python_constants()
    missing = sorted(set(params) - set(consts))
    assert not missing, "in sdf_defs.vh only: %s" % missing
    wrong = {name: (params[name], consts[name]) for name in params if params[name] != consts[name]}
    assert not wrong, "different numbers (vh, py): %s" % wrong


def test_every_python_constant_in_vh():
    extra = sorted(set(python_constants()) - set(parse_vh()))
    assert not extra, "in sdf_defs.py only: %s" % extra


def test_register_table_consistent():
    for name, (addr, _access, reset, _mask) in sdf_defs.GLOBAL_REGS.items():
        assert getattr(sdf_defs, "A_" + name) == addr
        if hasattr(sdf_defs, "R_" + name):
            assert getattr(sdf_defs, "R_" + name) == reset
    for name, (offset, _access, reset, mask) in sdf_defs.CHANNEL_REGS.items():
        assert getattr(sdf_defs, "O_" + name) == offset
        if hasattr(sdf_defs, "R_" + name):
            assert getattr(sdf_defs, "R_" + name) == reset
        if hasattr(sdf_defs, "M_" + name):
            assert getattr(sdf_defs, "M_" + name) == mask
            assert reset & ~mask == 0
    print("sdf_defs: %d localparams match" % len(parse_vh()))
