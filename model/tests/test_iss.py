"""Instruction-set simulator tests: small hand-scheduled programs for every ALU op, LD/ST
addressing, MAC modes, capture shifts and saturation, pointer control, latencies, loops, the
rotating register region and error reports. Expected values come from formulas written here
from the specification."""

import random

import pytest

import usp_image as im
import usp_iss as iss

MASK_ALL = (1 << 33) - 1
MAX16 = 32767
MIN16 = -32768
EDGES = [MIN16, MIN16 + 1, -1, 0, 1, MAX16 - 1, MAX16]


def wrap16(value):
    return ((value + 32768) % 65536) - 32768


def wrap40(value):
    return ((value + (1 << 39)) % (1 << 40)) - (1 << 39)


def clamp(value, low=MIN16, high=MAX16):
    return min(max(value, low), high)


class Prog:
    """Instruction rows by executed-order position; END goes after the last row. rsz is the
    image's RSZ; step_all, when set, is the rot.step of every row."""

    def __init__(self, rsz=0, step_all=0):
        self.rows = {}
        self.rsz = rsz
        self.step_all = step_all

    def at(self, pos, **fields):
        row = self.rows.setdefault(pos, {})
        for column, value in fields.items():
            assert column not in row, "column %s set twice at %d" % (column, pos)
            row[column] = str(value)
        return self

    def load(self, pos, reg, value):
        """LDI at pos, moved into reg at pos + 2 (the ALU latency) through write port 2."""
        self.at(pos, aluop="LDI", aluimm=value)
        self.at(pos + 2, w2src="ALU", w2dst="r%d" % reg)
        return self

    def store(self, pos, reg, addr):
        return self.at(pos, ra3="r%d" % reg, alua="P3", aluop="ST", aluimm=addr)

    def text(self):
        last = max(self.rows) + 1
        rows = [dict(self.rows.get(pos, {})) for pos in range(last)] + [{"seq": "END"}]
        if self.step_all:
            for row in rows:
                row.setdefault("rstep", str(self.step_all))
        columns = sorted({c for r in rows for c in r})
        lines = [".rsz %d" % self.rsz] if self.rsz else []
        lines.append(" ".join(columns))
        for row in rows:
            lines.append(" ".join(row.get(c, "-") for c in columns))
        return "\n".join(lines) + "\n"

    def words(self):
        return im.assemble(self.text())


def program_errors(result):
    return [e for e in result.errors if "outputs; locations" not in e]


def run(prog, frame=None, coef0=(), coef1=(), bad=False, clean=True, rsz=0):
    if isinstance(prog, Prog):
        words, rsz = im.assemble_program(prog.text())
    else:
        words = prog
    assert im.validate(words, MASK_ALL, rsz) == (0, 0)
    engine = iss.Engine(words, list(coef0), list(coef1), rsz)
    result = engine.run_frame(frame if frame is not None else [0] * 32, bad)
    assert engine.static_L() == result.L
    if clean:
        assert program_errors(result) == []
    return engine, result


# ---------------------------------------------------------------- ALU
def alu_binary(op, a, b, imm=0):
    p = Prog().load(0, 1, a).load(1, 2, b)
    p.at(4, ra0="r1", ra1="r2", alua="P0", alub="P1", aluop=op, aluimm=imm)
    p.at(6, w2src="ALU", w2dst="r3")
    p.store(7, 3, 0)
    return p


def alu_expect(op, a, b, s):
    if op == "ADD":
        return wrap16(a + b), False
    if op == "SUB":
        return wrap16(a - b), False
    if op in ("ADDS", "SUBS"):
        exact = a + b if op == "ADDS" else a - b
        return clamp(exact), clamp(exact) != exact
    if op == "SRA":
        return a // (2 ** s), False
    if op == "SLS":
        return clamp(a * 2 ** s), clamp(a * 2 ** s) != a * 2 ** s
    if op == "SATN":
        value = clamp(a, -(2 ** s), 2 ** s - 1)
        return value, value != a
    if op == "MOV":
        return a, False
    raise AssertionError(op)


@pytest.mark.parametrize("op", ["ADD", "SUB", "ADDS", "SUBS"])
def test_alu_two_operand_ops(op):
    rng = random.Random(op)
    pairs = [(a, b) for a in EDGES for b in EDGES]
    pairs += [(rng.randint(MIN16, MAX16), rng.randint(MIN16, MAX16)) for _ in range(20)]
    for a, b in pairs:
        engine, result = run(alu_binary(op, a, b))
        value, sat = alu_expect(op, a, b, 0)
        assert result.out[0] == value, (op, a, b)
        assert engine.rf[3] == value
        assert result.sat == sat, (op, a, b)


@pytest.mark.parametrize("op", ["SRA", "SLS", "SATN", "MOV"])
def test_alu_one_operand_ops(op):
    rng = random.Random(op)
    values = EDGES + [rng.randint(MIN16, MAX16) for _ in range(3)] + [3, -3, 255, -256]
    for a in values:
        for s in range(16):
            # imm bits above 3:0 must not matter for the shift amount
            imm = s | (rng.randrange(4096) << 4)
            _, result = run(alu_binary(op, a, rng.randint(MIN16, MAX16), imm))
            value, sat = alu_expect(op, a, 0, s)
            assert result.out[0] == value, (op, a, s)
            assert result.sat == sat, (op, a, s)


def test_alu_ldi_nop_and_st_leave_output():
    for imm in (MIN16, -1, 0, 1, MAX16, 0x8001):
        p = Prog().load(0, 1, imm)
        p.store(3, 1, 4)  # ST does not change the ALU output register
        p.at(4, aluop="NOP")
        p.at(6, w2src="ALU", w2dst="r2")
        p.store(7, 2, 5)
        _, result = run(p)
        assert result.out[4] == wrap16(imm) and result.out[5] == wrap16(imm)
        assert not result.sat


# ---------------------------------------------------------------- LD / ST
def test_ld_st_addressing_and_pointer_wrap():
    frame = [1000 + 37 * k for k in range(32)]
    p = Prog()
    p.at(0, aluop="LD", aluam="PSET", aluimm=30)  # in[30], LD ptr 31
    p.at(1, aluop="LD", aluam="PINC")  # in[31], ptr wraps to 0
    p.at(2, aluop="LD", aluam="PINC", w2src="ALU", w2dst="r1")  # in[0]
    p.at(3, aluop="LD", aluam="IMM", aluimm=7 + 64, w2src="ALU", w2dst="r2")  # in[7]
    p.at(4, aluop="LD", aluam="PINC", w2src="ALU", w2dst="r3")  # in[1]
    p.at(5, w2src="ALU", w2dst="r4")
    p.at(6, w2src="ALU", w2dst="r5")
    p.at(7, ra0="r1", alua="P0", aluop="ST", aluam="PSET", aluimm=29)  # out[29], ST ptr 30
    p.at(8, ra0="r2", alua="P0", aluop="ST", aluam="PINC")  # out[30]
    p.at(9, ra0="r3", alua="P0", aluop="ST", aluam="PINC")  # out[31], ptr wraps
    p.at(10, ra0="r4", alua="P0", aluop="ST", aluam="IMM", aluimm=5)  # out[5]
    p.at(11, ra0="r5", alua="P0", aluop="ST", aluam="PINC")  # out[0]
    engine, result = run(p, frame)
    expect = {29: frame[30], 30: frame[31], 31: frame[0], 5: frame[7], 0: frame[1]}
    assert result.out == [expect.get(k) for k in range(32)]
    assert result.stored == [k in expect for k in range(32)]
    assert (engine.ld_ptr, engine.st_ptr) == (2, 1)


def copy_program():
    p = Prog()
    p.at(0, seq="LOOP", cnt=32, end=4)
    p.at(1, aluop="LD", aluam="PINC")
    p.at(3, w2src="ALU", w2dst="r1")
    p.at(4, ra0="r1", alua="P0", aluop="ST", aluam="PINC")
    return p


def test_copy_loop_banks_and_bad_frame():
    rng = random.Random(11)
    words = copy_program().words()
    engine = iss.Engine(words, [], [])
    assert engine.static_L() == 1 + 32 * 4 + 1 + 8
    for frame_no in range(4):
        frame = [rng.randint(MIN16, MAX16) for _ in range(32)]
        bad = frame_no == 2
        result = engine.run_frame(frame, bad)
        assert result.errors == []
        assert result.n_exec == 130 and result.L == 138
        assert result.bank == frame_no % 2
        assert result.out == ([0] * 32 if bad else frame)
        assert result.stored == [True] * 32
        assert not result.sat


def test_output_banks_alternate():
    p = Prog()
    p.at(0, aluop="LD", aluam="IMM", aluimm=0)
    p.at(2, w2src="ALU", w2dst="r1")
    p.at(3, ra0="r1", alua="P0", aluop="ST", aluam="PINC")
    engine = iss.Engine(p.words(), [], [])
    results = [engine.run_frame([100 + k] + [0] * 31) for k in range(3)]
    # frame k stores 100 + k at location k (the ST pointer persists) in bank k mod 2
    assert results[0].out == [100] + [None] * 31
    assert results[1].out == [None, 101] + [None] * 30
    assert results[2].out == [100, None, 102] + [None] * 29
    assert results[2].stored == [k == 2 for k in range(32)]
    assert any("stored 1 of 32" in e for e in results[2].errors)


# ---------------------------------------------------------------- MAC
def mac_cols(mac, **fields):
    return {"m%d%s" % (mac, k): v for k, v in fields.items()}


@pytest.mark.parametrize("mac", [0, 1])
def test_mac_accumulate_modes(mac):
    rng = random.Random(mac)
    sel_a, sel_b = ("m0a", "m0b") if mac == 0 else ("m1a", "m1b")
    wsrc = "MAC%d" % mac
    for trial in range(30):
        a, b = rng.randint(MIN16, MAX16), rng.randint(MIN16, MAX16)
        if trial == 0:
            a = b = MIN16
        coef = [rng.randint(MIN16, MAX16) for _ in range(4)]
        shift = rng.randrange(32)
        p = Prog().load(0, 1, a).load(1, 2, b)
        p.at(4, ra0="r1", **{sel_a: "P0"}, **mac_cols(mac, acc="START", ptr="SET", imm=0))
        p.at(5, **mac_cols(mac, acc="ADD", ptr="INC"))  # addr 1
        p.at(6, **mac_cols(mac, acc="SUB", ptr="INC"))  # addr 2
        p.at(7, ra1="r2", **{sel_b: "P1"}, **mac_cols(mac, acc="ADD", src="B"))
        p.at(8, **mac_cols(mac, acc="HOLD", cap=1, sh=shift))
        p.at(13, w0src=wsrc, w0dst="r3")
        p.store(14, 3, 0)
        coef0, coef1 = (coef, []) if mac == 0 else ([], coef)
        _, result = run(p, coef0=coef0, coef1=coef1)
        acc = a * coef[0] + a * coef[1] - a * coef[2] + a * b
        exact = acc >> shift
        assert result.out[0] == clamp(exact), (a, b, coef, shift)
        assert result.sat == (clamp(exact) != exact)


@pytest.mark.parametrize("src", ["COEF", "B"])
def test_mac_extreme_products_and_saturation(src):
    pairs = [(MIN16, MIN16), (MIN16, MAX16), (MAX16, MAX16), (MAX16, MIN16), (MIN16, 0), (-1, -1)]
    for a, c in pairs:
        for shift in (0, 1, 14, 15, 16, 20, 30, 31):
            p = Prog().load(0, 1, a).load(1, 2, c)
            p.at(4, ra0="r1", ra1="r2", m0a="P0", m0b="P1", m0acc="START", m0src=src,
                 m0ptr="SET", m0imm=5, m0cap=1, m0sh=shift)
            p.at(9, w0src="MAC0", w0dst="r3")
            p.store(10, 3, 1)
            _, result = run(p, coef0=[0] * 5 + [c])
            exact = (a * c) >> shift
            assert result.out[1] == clamp(exact), (a, c, shift)
            assert result.sat == (clamp(exact) != exact), (a, c, shift)


def long_accumulate(a, b, count, mode, shift):
    """acc = a*b, then 3*count more products added or subtracted, then one capture."""
    p = Prog().load(0, 1, a).load(1, 2, b)
    p.at(4, ra0="r1", ra1="r2", m1a="P0", m1b="P1", m1acc="START", m1src="B")
    p.at(5, seq="LOOP", cnt=count, end=8)
    for pos in (6, 7, 8):
        p.at(pos, m1acc=mode, m1src="B")
    p.at(9, m1cap=1, m1sh=shift)
    p.at(14, w1src="MAC1", w1dst="r3")
    p.store(15, 3, 2)
    return p


@pytest.mark.parametrize("a,b,count,mode", [
    (MIN16, MIN16, 171, "ADD"),  # 514 * 2^30 wraps past 2^39
    (MIN16, MIN16, 170, "ADD"),  # 511 * 2^30 just below the wrap
    (12345, -321, 40, "ADD"),
    (MIN16, MAX16, 200, "SUB"),  # 599 * (2^30 - 2^15) wraps past 2^39
    (MAX16, MAX16, 171, "SUB"),  # wraps below -2^39
])
def test_capture_every_shift_and_accumulator_wrap(a, b, count, mode):
    sign = 1 if mode == "ADD" else -1
    acc = wrap40(a * b + sign * 3 * count * a * b)
    for shift in range(32):
        _, result = run(long_accumulate(a, b, count, mode, shift))
        exact = acc >> shift
        assert result.out[2] == clamp(exact), shift
        assert result.sat == (clamp(exact) != exact), shift
        assert result.n_exec == 5 + 1 + 3 * count + 7 + 1


def test_coefficient_pointer_hold_inc_set():
    coef = [((977 * k + 11) % 65536) - 32768 for k in range(1024)]
    p = Prog().load(0, 1, 1)
    a_in = dict(ra0="r1", m0a="P0")
    p.at(3, **a_in, m0acc="START", m0ptr="SET", m0imm=5, m0cap=1)  # coef[5], ptr 6
    p.at(4, m0acc="START", m0ptr="INC", m0cap=1)  # coef[6], ptr 7
    p.at(5, m0acc="START", m0ptr="HOLD", m0cap=1)  # coef[7], ptr 7
    p.at(6, m0acc="HOLD", m0ptr="INC")  # no product, ptr 8
    p.at(7, m0acc="START", m0ptr="HOLD", m0cap=1)  # coef[8]
    p.at(8, m0acc="START", m0ptr="SET", m0imm=1023, m0cap=1)  # coef[1023], ptr wraps to 0
    p.at(9, m0acc="START", m0ptr="INC", m0cap=1)  # coef[0], ptr 1
    p.at(10, m0acc="START", m0ptr="INC", m0cap=1)  # coef[1], ptr 2
    captures = [3, 4, 5, 7, 8, 9, 10]
    for k, pos in enumerate(captures):
        p.at(pos + 5, w0src="MAC0", w0dst="r%d" % (10 + k))
        p.store(16 + k, 10 + k, k)
    engine, result = run(p, coef0=coef)
    expect = [coef[5], coef[6], coef[7], coef[8], coef[1023], coef[0], coef[1]]
    assert result.out[:7] == expect
    assert engine.macs[0].ptr == 2 and engine.macs[1].ptr == 0


def test_coefficient_read_beyond_loaded_count_is_reported():
    p = Prog().load(0, 1, 1)
    p.at(3, ra0="r1", m0a="P0", m0acc="START", m0ptr="SET", m0imm=3, m0cap=1)
    p.at(8, w0src="MAC0", w0dst="r2")
    p.store(9, 2, 0)
    _, result = run(p, coef0=[1, 2, 3], clean=False)
    assert any("coefficient read at 3" in e for e in result.errors)
    assert any("store of an unknown value" in e for e in result.errors)


def test_accumulator_persists_across_frames():
    p = Prog().load(0, 1, 3)
    p.at(3, ra0="r1", m0a="P0", m0b="P0", m0acc="ADD", m0src="B", m0cap=1)
    p.at(8, w0src="MAC0", w0dst="r2")
    p.store(9, 2, 0)
    engine = iss.Engine(p.words(), [], [])
    first = engine.run_frame([0] * 32)
    assert any("unknown accumulator" in e for e in first.errors)
    engine.macs[0].acc = 0  # a known accumulator from an earlier program
    for frame_no in range(1, 4):
        result = engine.run_frame([0] * 32)
        assert program_errors(result) == []
        assert result.out[0] == 9 * frame_no


# ---------------------------------------------------------------- latencies
# The latency checks do not depend on rotation: the same programs on static registers above a
# region of 20 that steps by 3 in every instruction give the same values and reports.
ROTATION_VARIANTS = [(0, 0, 0), (20, 3, 20)]


@pytest.mark.parametrize("rsz,step,base", ROTATION_VARIANTS)
def test_mac_latency_distance_4_old_5_new(rsz, step, base):
    coef = [1111, -2222]
    p = Prog(rsz, step).load(0, base + 1, 1)
    p.at(3, ra0="r%d" % (base + 1), m0a="P0", m0acc="START", m0ptr="SET", m0imm=0, m0cap=1)
    p.at(8, w0src="MAC0", w0dst="r%d" % (base + 2))  # distance 5: first result
    p.at(9, m0acc="START", m0ptr="SET", m0imm=1, m0cap=1)
    p.at(13, w0src="MAC0", w0dst="r%d" % (base + 3))  # distance 4: still the first result
    p.at(14, w0src="MAC0", w0dst="r%d" % (base + 4))  # distance 5: the second result
    for k, reg in enumerate((2, 3, 4)):
        p.store(15 + k, base + reg, k)
    _, result = run(p, coef0=coef, clean=False)
    assert result.out[:3] == [1111, 1111, -2222]
    errors = program_errors(result)
    assert len(errors) == 1 and "exec 13" in errors[0] and "MAC0" in errors[0]


@pytest.mark.parametrize("rsz,step,base", ROTATION_VARIANTS)
def test_mac_move_before_first_result_is_reported(rsz, step, base):
    p = Prog(rsz, step).load(0, base + 1, 1)
    p.at(3, ra0="r%d" % (base + 1), m1a="P0", m1acc="START", m1ptr="SET", m1imm=0, m1cap=1)
    p.at(7, w1src="MAC1", w1dst="r%d" % (base + 2))  # distance 4: nothing has landed
    p.store(8, base + 2, 0)
    _, result = run(p, coef1=[5], clean=False)
    errors = program_errors(result)
    assert any("exec 7" in e and "MAC1" in e for e in errors)


@pytest.mark.parametrize("rsz,step,base", ROTATION_VARIANTS)
def test_alu_latency_distance_1_old_2_new(rsz, step, base):
    p = Prog(rsz, step).load(0, base + 1, 4321)
    p.at(3, aluop="LDI", aluimm=-77)
    p.at(4, w2src="ALU", w2dst="r%d" % (base + 2))  # distance 1: old value
    p.at(5, w2src="ALU", w2dst="r%d" % (base + 3))  # distance 2: new value
    p.store(6, base + 1, 0)
    p.store(7, base + 2, 1)
    p.store(8, base + 3, 2)
    p.at(9, w2src="ALU", w2dst="r%d" % (base + 4))  # ST leaves the output register
    p.store(10, base + 4, 3)
    _, result = run(p, clean=False)
    assert result.out[:4] == [4321, 4321, -77, -77]
    errors = program_errors(result)
    assert len(errors) == 1 and "exec 4" in errors[0] and "ALU" in errors[0]


def test_pipelined_loads_are_not_hazards():
    # LD every cycle, each moved exactly two instructions later
    p = Prog()
    for k in range(6):
        p.at(k, aluop="LD", aluam="PINC")
        p.at(k + 2, w2src="ALU", w2dst="r%d" % k)
    for k in range(6):
        p.store(8 + k, k, k)
    frame = list(range(-16, 16))
    _, result = run(p, frame)
    assert result.out[:6] == frame[:6]


# ---------------------------------------------------------------- loops
def nested(c_out, c_in):
    p = Prog()
    p.at(0, seq="LOOP", cnt=c_out, end=5)
    p.at(1, seq="LOOP", cnt=c_in, end=4)
    p.at(5, aluop="NOP")
    return p


@pytest.mark.parametrize("c_out,c_in", [(1, 1), (1024, 1), (2, 1024), (3, 2), (1, 1024)])
def test_nested_loops(c_out, c_in):
    words = nested(c_out, c_in).words()
    engine = iss.Engine(words, [], [])
    engine.keep_trace = True
    result = engine.run_frame([0] * 32)
    expect = [0] + ([1] + [2, 3, 4] * c_in + [5]) * c_out + [6]
    assert engine.last_trace == expect
    assert result.n_exec == len(expect) and result.L == len(expect) + 8
    assert engine.static_L() == len(expect) + 8


def test_static_l_of_largest_nest():
    engine = iss.Engine(nested(1024, 1024).words(), [], [])
    assert engine.static_L() == 1 + 1024 * (1 + 3 * 1024 + 1) + 1 + 8


@pytest.mark.parametrize("count", [1, 2, 1024])
def test_loop_counter_in_data(count):
    # the LOOP instruction's own fields act once; the body adds 1 to r1 per iteration
    p = Prog().load(0, 1, 0).load(1, 2, 1)
    p.at(3, seq="LOOP", cnt=count, end=6, aluop="LDI", aluimm=500)
    p.at(4, ra0="r1", ra1="r2", alua="P0", alub="P1", aluop="ADD")
    p.at(5, w2src="ALU", w2dst="r3")  # the LDI of the LOOP instruction, first pass
    p.at(6, w2src="ALU", w2dst="r1")
    p.store(7, 1, 0)
    p.store(8, 3, 1)
    _, result = run(p, clean=False)
    assert result.out[0] == wrap16(count)
    # r3 holds the LDI value after the first iteration, the running count after later ones
    assert result.out[1] == (500 if count == 1 else count - 1)
    assert result.n_exec == 3 + 1 + 3 * count + 2 + 1


def test_execution_limit_and_missing_end():
    engine = iss.Engine(nested(1024, 2).words(), [], [], max_exec=100)
    result = engine.run_frame([0] * 32)
    assert result.n_exec == 100
    assert any("exceeds 100" in e for e in result.errors)
    no_end = im.assemble("aluop\nNOP\nNOP\n")
    result = iss.Engine(no_end, [], []).run_frame([0] * 32)
    assert result.n_exec == 2
    assert any("left the program" in e for e in result.errors)
    assert any("fails validation" in e for e in result.errors)


# ---------------------------------------------------------------- unknown state
def test_read_of_unwritten_register_is_reported():
    p = Prog()
    p.at(0, ra2="r7", alua="P2", aluop="ST", aluimm=3)
    _, result = run(p, clean=False)
    assert any("read of r7 not written" in e for e in result.errors)
    assert any("store of an unknown value" in e for e in result.errors)
    assert result.out[3] == 0


def test_register_written_in_earlier_frame_is_reported_again():
    p = Prog()
    p.at(0, ra0="r1", alua="P0", aluop="ST", aluimm=0)  # reads r1 before this frame writes it
    p.load(1, 1, 99)
    engine = iss.Engine(p.words(), [], [])
    engine.run_frame([0] * 32)
    result = engine.run_frame([0] * 32)
    assert result.out[0] == 99  # the hardware reads the value the register still holds
    assert any("read of r1 not written in this frame" in e for e in result.errors)
    assert engine.rf[1] == 99


def test_unknown_operand_is_reported():
    p = Prog()
    p.at(0, aluop="ADD")  # operand registers never loaded
    p.at(2, w2src="ALU", w2dst="r1")
    p.store(3, 1, 0)
    _, result = run(p, clean=False)
    assert any("unknown operand" in e for e in result.errors)


# ---------------------------------------------------------------- rotating register region
def physical(code, rrb, rsz):
    """Section 4.10: code q < RSZ names (q + RRB) mod RSZ, the others themselves."""
    return (code + rrb) % rsz if code < rsz else code


def legal_steps(rsz):
    return [0] if rsz <= 1 else list(range(rsz))


def engine_of(prog):
    words, rsz = im.assemble_program(prog.text())
    return iss.Engine(words, [], [], rsz)


@pytest.mark.parametrize("rsz", [0, 1, 17, 20, 32])
@pytest.mark.parametrize("seed", [1, 2, 3])
def test_rotation_moves_and_reads(rsz, seed):
    """Random register names and steps: 24 values moved in, 32 read back and stored, against
    a physical register file and base kept here by the rule of section 4.10."""
    rng = random.Random(1000 * rsz + seed)
    p = Prog(rsz)
    n_loads, first_store = 24, 26
    steps = {}
    for pos in range(first_store + 32):
        step = rng.choice(legal_steps(rsz)) if rng.random() < 0.6 else 0
        if step:
            p.at(pos, rstep=step)
        steps[pos] = step
    rrb_at = [0]
    for pos in range(first_store + 32):
        rrb_at.append(physical(0, rrb_at[-1] + steps[pos], rsz) if rsz else 0)
    rf = {}
    values = [wrap16(977 * k - 12000) for k in range(n_loads)]
    for k in range(n_loads):
        p.at(k, aluop="LDI", aluimm=values[k])
        dst = rng.randrange(32)
        p.at(k + 2, w2src="ALU", w2dst="r%d" % dst)
        rf[physical(dst, rrb_at[k + 2], rsz)] = values[k]
    expect = []
    for addr in range(32):
        pos = first_store + addr
        readable = [q for q in range(32) if physical(q, rrb_at[pos], rsz) in rf]
        code = rng.choice(readable)
        p.at(pos, ra1="r%d" % code, alua="P1", aluop="ST", aluimm=addr)
        expect.append(rf[physical(code, rrb_at[pos], rsz)])
    engine = engine_of(p)
    engine.keep_trace = True
    result = engine.run_frame([0] * 32)
    assert result.errors == []
    assert result.out == expect
    assert {reg: engine.rf[reg] for reg in rf} == rf
    assert engine.last_rrb == rrb_at  # every instruction, END included (its step is 0)
    assert engine.rrb == rrb_at[-1]


def test_rrb_wraps_modulo_rsz():
    """A loop stepping by 2 over RSZ 20 wraps the base (0, 2, .. 18, 0, ..); RSZ 17 stepping
    by 16 walks it backwards (0, 16, 15, ..)."""
    for rsz, step, count in ((20, 2, 16), (17, 16, 40), (32, 31, 40)):
        p = Prog(rsz)
        p.at(0, seq="LOOP", cnt=count, end=3)
        p.at(3, rstep=step)
        engine = engine_of(p)
        engine.keep_trace = True
        engine.run_frame([0] * 32)
        # executed order: LOOP, then count x (1, 2, 3), then END
        body_rrb = [engine.last_rrb[1 + 3 * k] for k in range(count)]
        assert body_rrb == [(k * step) % rsz for k in range(count)]
        assert engine.rrb == (count * step) % rsz
        assert engine.last_rrb[-1] == engine.rrb  # END sees the final base


def test_step_acts_after_its_own_instruction():
    """The stepping instruction reads and writes with the old base, the next one with the new."""
    p = Prog(20)
    p.at(0, aluop="LDI", aluimm=111)
    p.at(1, aluop="LDI", aluimm=222)
    p.at(2, w2src="ALU", w2dst="r0", rstep=3)  # old base 0: physical r0
    p.at(3, w2src="ALU", w2dst="r0")  # new base 3: physical r3
    p.at(4, ra1="r17", alua="P1", aluop="ST", aluimm=0, rstep=17)  # base 3: r17 -> r0
    p.at(5, ra1="r0", alua="P1", aluop="ST", aluimm=1)  # base 0 again: r0 -> r0
    p.at(6, ra1="r3", alua="P1", aluop="ST", aluimm=2)  # r3 -> r3
    p.at(7, ra1="r25", ra2="r0", alua="P1", aluop="ST", aluimm=3, rstep=19)
    p.at(8, ra1="r1", alua="P1", aluop="ST", aluimm=4)  # base 19: r1 -> r0
    p.load(9, 25, 555)  # static register, any base
    p.at(9, rstep=5)
    p.store(12, 25, 5)
    p.store(13, 25, 6)
    p.at(13, ra2="r5", alub="P2", rstep=0)  # base 4: r5 -> r9, read nothing from B
    engine, result = run(p, clean=False)
    assert engine.rf[0] == 111 and engine.rf[3] == 222
    assert result.out[:3] == [111, 111, 222]
    assert result.out[4] == 111 and result.out[5] == 555
    errors = program_errors(result)
    # r25 is read at 7 before 11 writes it; r9 (logical r5 at base 4) is never written
    assert len(errors) == 3
    assert "exec 7" in errors[0] and "read of r25 not written in this frame" in errors[0]
    assert errors[0].endswith("frame")  # a static register has no logical name to report
    assert "exec 7" in errors[1] and "store of an unknown value" in errors[1]
    assert "exec 13" in errors[2] and "read of r9 not written" in errors[2]
    assert "logical r5 at RRB 4" in errors[2]


def test_frame_start_clears_rrb():
    """Every frame starts at RRB 0: the same names reach the same physical registers."""
    p = Prog(20)
    p.load(0, 0, 0)  # LDI at 0, move to logical r0 at 2 (base 0: physical r0)
    p.at(1, aluop="LD", aluam="IMM", aluimm=0)
    p.at(2, rstep=7)
    p.at(3, w2src="ALU", w2dst="r0")  # base 7: physical r7
    p.store(4, 13, 0)  # logical r13 at base 7: physical r0
    p.store(5, 0, 1)  # physical r7
    engine = engine_of(p)
    engine.keep_trace = True
    for frame_no in range(3):
        sample = 100 * frame_no + 1
        result = engine.run_frame([sample] + [0] * 31)
        assert program_errors(result) == []
        assert engine.last_rrb == [0, 0, 0, 7, 7, 7, 7]
        assert engine.rrb == 7
        assert result.out[:2] == [0, sample]
        assert engine.rf[0] == 0 and engine.rf[7] == sample


def test_unwritten_physical_register_through_rotated_name():
    """A write through one name and a read through another that reaches the same physical
    register is no error; a name that reaches a physical register not written is reported,
    in every frame, even when an earlier frame wrote it."""
    p = Prog(20)
    p.load(0, 4, 321)  # logical r4 at base 0: physical r4
    p.at(3, rstep=6)
    p.store(4, 18, 0)  # logical r18 at base 6: physical r4, written
    p.store(5, 4, 1)  # logical r4 at base 6: physical r10, never written
    p.load(6, 15, 7)  # logical r15 at base 6: physical r1
    p.store(9, 15, 2)
    engine = engine_of(p)
    for _ in range(2):
        result = engine.run_frame([0] * 32)
        errors = program_errors(result)
        assert result.out[:3] == [321, 0, 7]
        assert len(errors) == 2
        assert "exec 5" in errors[0]
        assert "read of r10 not written in this frame (logical r4 at RRB 6)" in errors[0]
        assert "store of an unknown value" in errors[1]
    engine.rf[10] = 99  # written by an earlier program: the hardware reads it, still reported
    result = engine.run_frame([0] * 32)
    assert result.out[1] == 99
    assert any("read of r10 not written" in e for e in program_errors(result))


def test_rsz_one_and_static_registers():
    """RSZ 1 rotates r0 onto itself; registers at or above RSZ never move."""
    p = Prog(1)
    p.load(0, 0, 5)
    p.load(1, 1, 6)
    p.store(4, 0, 0)
    p.store(5, 1, 1)
    engine, result = run(p)
    assert result.out[:2] == [5, 6] and engine.rf[0] == 5 and engine.rf[1] == 6


@pytest.mark.parametrize("rsz,step", [(0, 1), (1, 1), (20, 20), (20, 31)])
def test_illegal_step_is_reported(rsz, step):
    p = Prog(rsz)
    p.at(0, aluop="NOP")
    p.at(1, rstep=step)
    words, _ = im.assemble_program(p.text())
    assert im.validate(words, MASK_ALL, rsz) == (11, 1)
    result = iss.Engine(words, [], [], rsz).run_frame([0] * 32)
    assert any("fails validation: ROT at instruction 1" in e for e in result.errors)


def test_rsz_over_32_is_a_header_error():
    words = im.assemble("seq\nEND\n")
    engine = iss.Engine(words, [], [], 33)
    assert engine.load_error == (2, 0)
    with pytest.raises(ValueError):
        iss.Engine(words, [], [], 64)
