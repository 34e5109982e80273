"""Instruction-set simulator tests: small hand-scheduled programs for every ALU op, LD/ST
addressing, MAC modes, capture shifts and saturation, pointer control, latencies, loops and
error reports. Expected values come from formulas written here from the specification."""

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
    """Instruction rows by executed-order position; END goes after the last row."""

    def __init__(self):
        self.rows = {}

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
        rows = [self.rows.get(pos, {}) for pos in range(last)] + [{"seq": "END"}]
        columns = sorted({c for r in rows for c in r})
        lines = [" ".join(columns)]
        for row in rows:
            lines.append(" ".join(row.get(c, "-") for c in columns))
        return "\n".join(lines) + "\n"

    def words(self):
        return im.assemble(self.text())


def program_errors(result):
    return [e for e in result.errors if "outputs; locations" not in e]


def run(prog, frame=None, coef0=(), coef1=(), bad=False, clean=True):
    words = prog.words() if isinstance(prog, Prog) else prog
    assert im.validate(words, MASK_ALL) == (0, 0)
    engine = iss.Engine(words, list(coef0), list(coef1))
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
def test_mac_latency_distance_4_old_5_new():
    coef = [1111, -2222]
    p = Prog().load(0, 1, 1)
    p.at(3, ra0="r1", m0a="P0", m0acc="START", m0ptr="SET", m0imm=0, m0cap=1)
    p.at(8, w0src="MAC0", w0dst="r2")  # distance 5: first result
    p.at(9, m0acc="START", m0ptr="SET", m0imm=1, m0cap=1)
    p.at(13, w0src="MAC0", w0dst="r3")  # distance 4: still the first result
    p.at(14, w0src="MAC0", w0dst="r4")  # distance 5: the second result
    for k, reg in enumerate((2, 3, 4)):
        p.store(15 + k, reg, k)
    _, result = run(p, coef0=coef, clean=False)
    assert result.out[:3] == [1111, 1111, -2222]
    errors = program_errors(result)
    assert len(errors) == 1 and "exec 13" in errors[0] and "MAC0" in errors[0]


def test_mac_move_before_first_result_is_reported():
    p = Prog().load(0, 1, 1)
    p.at(3, ra0="r1", m1a="P0", m1acc="START", m1ptr="SET", m1imm=0, m1cap=1)
    p.at(7, w1src="MAC1", w1dst="r2")  # distance 4: nothing of this frame has landed
    p.store(8, 2, 0)
    _, result = run(p, coef1=[5], clean=False)
    errors = program_errors(result)
    assert any("exec 7" in e and "MAC1" in e for e in errors)


def test_alu_latency_distance_1_old_2_new():
    p = Prog().load(0, 1, 4321)
    p.at(3, aluop="LDI", aluimm=-77)
    p.at(4, w2src="ALU", w2dst="r2")  # distance 1: old value
    p.at(5, w2src="ALU", w2dst="r3")  # distance 2: new value
    p.store(6, 1, 0)
    p.store(7, 2, 1)
    p.store(8, 3, 2)
    p.at(9, w2src="ALU", w2dst="r4")  # ST leaves the output register
    p.store(10, 4, 3)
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
