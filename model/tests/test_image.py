"""Packer tests: .prog parsing (with the .rsz line), encode/decode, the validation rules of
specification section 8 with their priority (ROT included), header rules (RSZ included), image
layout (section 7), link masks and the command line."""

import os
import random
import re
import subprocess
import sys

import pytest

import usp_image as im
import usp_isa as isa

REPO = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TRIMMED_FILE = os.path.join(REPO, "rtl", "include", "trimmed", "usp_link_mask.vh")
FULL_FILE = os.path.join(REPO, "rtl", "include", "full", "usp_link_mask.vh")
PACKER = os.path.join(REPO, "model", "usp_image.py")
ALL_ONES = (1 << 33) - 1
# links of the trimmed build, from the bit layout of section 4.9: MAC0.A<-P0, MAC1.A<-P0,
# MAC1.A<-P2, ALU.A<-P1, WP0<-MAC0, WP1<-MAC1, WP2<-ALU
TRIMMED = (1 << 0) | (1 << 8) | (1 << 10) | (1 << 17) | (1 << 24) | (1 << 28) | (1 << 32)
BASE_LINKS = TRIMMED & ~(1 << 10)

# A legal program using only trimmed links: nested loops, loads, products, stores, END.
BASE_ROWS = [
    {"aluop": "LD", "aluam": "PSET", "aluimm": "0"},
    {"seq": "LOOP", "cnt": "4", "end": "7"},
    {"aluop": "LD", "aluam": "PINC"},
    {"seq": "LOOP", "cnt": "2", "end": "6"},
    {"w2src": "ALU", "w2dst": "r1"},
    {"ra0": "r1", "m0a": "P0", "m1a": "P0", "m0acc": "START", "m0ptr": "SET", "m0imm": "0",
     "m1acc": "ADD", "m1ptr": "INC"},
    {"ra1": "r1", "alua": "P1", "aluop": "ST", "aluam": "PINC"},
    {"w0src": "MAC0", "w0dst": "r2", "m0cap": "1", "m0sh": "15"},
    {"w1src": "MAC1", "w1dst": "r3", "w2src": "ALU", "w2dst": "r4"},
    {"seq": "END"},
]


def render(rows):
    columns = []
    for row in rows:
        for column in row:
            if column not in columns:
                columns.append(column)
    lines = ["# generated table", " ".join(columns)]
    for row in rows:
        lines.append(" ".join(str(row.get(column, "-")) for column in columns))
    return "\n".join(lines) + "\n"


def words_of(tmp_path, rows, name="t.prog"):
    path = tmp_path / name
    path.write_text(render(rows))
    return [im.encode(r) for r in im.parse_table(str(path))]


def corrupt(changes):
    """BASE_ROWS with {row: {column: token}} merged in."""
    rows = [dict(r) for r in BASE_ROWS]
    for index, fields in changes.items():
        rows[index].update(fields)
    return rows


def bits(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


# ---------------------------------------------------------------- constants
def test_constants_match_shared_definitions():
    with open(os.path.join(REPO, "rtl", "include", "usp_defs.vh")) as handle:
        text = handle.read()
    pattern = r"localparam\s+(?:\[[^\]]*\]\s*|integer\s+)?USP_(\w+)\s*=\s*([^;]+);"
    found = re.findall(pattern, text)
    assert len(found) > 100
    for name, expr in found:
        expr = expr.replace("_", "").strip()
        match = re.fullmatch(r"(\d+)'([dhb])([0-9a-fA-F]+)", expr)
        if match:
            value = int(match.group(3), {"d": 10, "h": 16, "b": 2}[match.group(2)])
        elif re.fullmatch(r"\d+'b[01]", expr):
            value = int(expr[-1])
        else:
            value = int(expr)
        assert getattr(isa, name) == value, name


def test_field_map_covers_every_bit_once():
    covered = 0
    for lsb, width in isa.FIELDS.values():
        mask = ((1 << width) - 1) << lsb
        assert covered & mask == 0
        covered |= mask
    assert covered == (1 << 160) - 1
    assert isa.FIELDS["m1acc"] == (90, 2)
    assert isa.FIELDS["aluop"] == (111, 4)
    assert isa.FIELDS["end"] == (145, 9)


# ---------------------------------------------------------------- parse / encode / decode
def test_random_round_trip():
    rng = random.Random(7)
    for _ in range(300):
        word = rng.getrandbits(160)
        fields = im.decode(word)
        assert im.encode(fields) == word
        # the same word through a raw-number table line
        row = {k: str(v) for k, v in fields.items()}
        row["cnt"] = str(fields["cnt"] + 1)
        row["ra2"] = "r%d" % fields["ra2"]
        text = render([row])
        assert im.assemble(text) == [word]


def test_encode_matches_spec_bit_positions():
    word = im.encode({"ra3": 31, "alub": 4, "w2dst": 17, "m1imm": 0x3FF, "cnt": 1023,
                      "rstep": 0x15, "rsvd": 1})
    assert bits(word, 18, 6) == 31
    assert bits(word, 24 + 15, 3) == 4
    assert bits(word, 42 + 18 + 3, 6) == 17
    assert bits(word, 90 + 11, 10) == 0x3FF
    assert bits(word, 135, 10) == 1023
    assert bits(word, 154, 5) == 0x15
    assert bits(word, 159, 1) == 1
    assert im.encode({"rstep": 31}) == 31 << 154
    with pytest.raises(ValueError):
        im.encode({"rsvd": 2})
    with pytest.raises(ValueError):
        im.encode({"rstep": 32})
    with pytest.raises(ValueError):
        im.encode({"ra0": 64})
    with pytest.raises(ValueError):
        im.encode({"bogus": 1})


def test_symbols(tmp_path):
    rows = [{"ra0": "r5", "ra1": "7", "m0a": "P3", "m1b": "NONE", "w0src": "MAC1",
             "w0dst": "r9", "m0acc": "SUB", "m0src": "B", "m0ptr": "SET", "m1ptr": "INC",
             "aluop": "SATN", "aluam": "IMM", "aluimm": "-1", "seq": "LOOP", "cnt": "1024",
             "end": "300"}]
    f = im.parse_table_text(render(rows))[0]
    assert (f["ra0"], f["ra1"], f["m0a"], f["m1b"]) == (5, 7, 4, 0)
    assert (f["w0src"], f["w0dst"], f["m0acc"], f["m0src"]) == (2, 9, 3, 1)
    assert (f["m0ptr"], f["m1ptr"], f["aluop"], f["aluimm"]) == (2, 1, 7, 0xFFFF)
    assert (f["seq"], f["cnt"], f["end"]) == (1, 1023, 300)
    assert f["alub"] == 0 and f["m1acc"] == 0  # absent columns are 0


@pytest.mark.parametrize("text,where", [
    ("ra0 bogus\n- -\n", "t.prog:1"),
    ("# c\nra0 aluop\n- ADD\n- FOO\n", "t.prog:4"),
    ("ra0\nx5\n", "t.prog:2"),
    ("seq cnt\nLOOP 0\n", "t.prog:2"),
    ("seq cnt\nLOOP 1025\n", "t.prog:2"),
    ("ra0\n64\n", "t.prog:2"),
    ("ra0 ra1\n1\n", "t.prog:2"),
])
def test_parse_errors_name_file_and_line(tmp_path, text, where):
    path = tmp_path / "t.prog"
    path.write_text(text)
    with pytest.raises(ValueError, match=re.escape(where)):
        im.parse_table(str(path))


def test_rsz_line():
    text = "# c\n.rsz 20\nra0 rstep\nr1 2\n- -\n"
    rows, rsz = im.read_program_text(text)
    assert rsz == 20 and len(rows) == 2 and rows[0]["rstep"] == 2
    assert im.parse_table_text(text) == rows
    assert im.assemble_program(text) == ([im.encode(r) for r in rows], 20)
    assert im.read_program_text("ra0\nr1\n")[1] == 0  # no .rsz line: RSZ 0
    assert im.read_program_text(".rsz 0x3f\nra0\nr1\n")[1] == 63  # written as given


@pytest.mark.parametrize("text,where", [
    ("ra0\n.rsz 20\nr1\n", "t.prog:2"),  # after the column line
    (".rsz 20\n.rsz 8\nra0\nr1\n", "t.prog:2"),  # twice
    (".rsz\nra0\nr1\n", "t.prog:1"),
    (".rsz 64\nra0\nr1\n", "t.prog:1"),
    (".rsz -1\nra0\nr1\n", "t.prog:1"),
    (".rsz 2 3\nra0\nr1\n", "t.prog:1"),
    ("ra0 rstep\nr1 32\n", "t.prog:2"),
])
def test_rsz_line_errors(tmp_path, text, where):
    path = tmp_path / "t.prog"
    path.write_text(text)
    with pytest.raises(ValueError, match=re.escape(where)):
        im.read_program(str(path))


def test_read_coef(tmp_path):
    path = tmp_path / "c.txt"
    path.write_text("# coefficients\n-32768\n 17 # tap\n\n32767\n")
    assert im.read_coef(str(path)) == [-32768, 17, 32767]
    path.write_text("40000\n")
    with pytest.raises(ValueError):
        im.read_coef(str(path))


# ---------------------------------------------------------------- validation, one test per code
def test_base_table_is_legal(tmp_path):
    words = words_of(tmp_path, BASE_ROWS)
    assert im.validate(words, TRIMMED) == (0, 0)
    assert im.validate(words, ALL_ONES) == (0, 0)


@pytest.mark.parametrize("changes,index", [
    ({4: {"w2dst": "40"}}, 4),
    ({2: {"ra3": "63"}}, 2),
    ({0: {"w1dst": "32"}}, 0),  # destination checked even when the source is NONE
])
def test_reg(tmp_path, changes, index):
    assert im.validate(words_of(tmp_path, corrupt(changes)), TRIMMED) == (isa.ERR_REG, index)


@pytest.mark.parametrize("changes,index", [
    ({5: {"m1b": "5"}}, 5),
    ({6: {"alub": "7"}}, 6),
    ({7: {"w0src": "4"}}, 7),
])
def test_unit(tmp_path, changes, index):
    assert im.validate(words_of(tmp_path, corrupt(changes)), TRIMMED) == (isa.ERR_UNIT, index)


@pytest.mark.parametrize("changes,index", [
    ({5: {"m0b": "P0"}}, 5),
    ({6: {"alua": "P0"}}, 6),
    ({7: {"w0src": "ALU"}}, 7),
])
def test_link(tmp_path, changes, index):
    words = words_of(tmp_path, corrupt(changes))
    assert im.validate(words, TRIMMED) == (isa.ERR_LINK, index)
    assert im.validate(words, ALL_ONES) == (0, 0)


def test_link_in_last_word_under_trimmed_mask_file(tmp_path):
    words = words_of(tmp_path, corrupt({9: {"ra2": "r3", "m1b": "P2"}}))
    trimmed = im.read_link_mask(TRIMMED_FILE)
    assert im.validate(words, trimmed) == (isa.ERR_LINK, 9)
    assert im.validate(words, im.read_link_mask(FULL_FILE)) == (0, 0)


@pytest.mark.parametrize("changes,index", [
    ({5: {"m0ptr": "3"}}, 5),
    ({5: {"m1ptr": "3"}}, 5),
    ({2: {"aluop": "12"}}, 2),
    ({2: {"aluop": "15"}}, 2),
    ({2: {"aluam": "3"}}, 2),
    ({4: {"aluop": "ADD", "aluam": "PINC"}}, 4),
    ({4: {"aluop": "LDI", "aluam": "PSET"}}, 4),
    ({4: {"seq": "3"}}, 4),
    ({8: {"rsvd": "1"}}, 8),
])
def test_op(tmp_path, changes, index):
    assert im.validate(words_of(tmp_path, corrupt(changes)), TRIMMED) == (isa.ERR_OP, index)


def test_wconf(tmp_path):
    words = words_of(tmp_path, corrupt({8: {"w1dst": "r4"}}))
    assert im.validate(words, TRIMMED) == (isa.ERR_WCONF, 8)
    # the same destination with one source NONE is no conflict
    words = words_of(tmp_path, corrupt({8: {"w1src": "NONE", "w1dst": "r4"}}))
    assert im.validate(words, TRIMMED) == (0, 0)


@pytest.mark.parametrize("changes,index", [
    ({3: {"end": "5"}}, 3),  # end = j + 2
    ({1: {"end": "9"}}, 1),  # end = N - 1
    ({3: {"end": "7"}}, 3),  # nested end equal to the outer end
    ({3: {"end": "8"}}, 3),  # nested end beyond the outer end
    ({4: {"seq": "LOOP", "cnt": "3", "end": "7"}}, 4),  # third level
])
def test_loop(tmp_path, changes, index):
    assert im.validate(words_of(tmp_path, corrupt(changes)), TRIMMED) == (isa.ERR_LOOP, index)


def test_loop_edges_accepted(tmp_path):
    # end = j + 3 at both levels, nested end one below the outer end, a later loop ending at
    # N - 2 after the first pair was popped
    rows = [{"seq": "LOOP", "cnt": "1024", "end": "5"}, {"seq": "LOOP", "cnt": "1", "end": "4"},
            {}, {}, {}, {}, {"seq": "LOOP", "cnt": "2", "end": "9"}, {}, {}, {},
            {"seq": "END"}]
    assert im.validate(words_of(tmp_path, rows), TRIMMED) == (0, 0)
    rows[6]["end"] = "10"  # end = N - 1
    assert im.validate(words_of(tmp_path, rows), TRIMMED) == (isa.ERR_LOOP, 6)
    rows[6]["end"] = "9"
    rows[1]["end"] = "3"  # end = j + 2
    assert im.validate(words_of(tmp_path, rows), TRIMMED) == (isa.ERR_LOOP, 1)
    # after a popped pair, two new levels are allowed again
    rows = [{"seq": "LOOP", "end": "5"}, {"seq": "LOOP", "end": "4"}, {}, {}, {}, {},
            {"seq": "LOOP", "end": "11"}, {"seq": "LOOP", "end": "10"}, {}, {}, {}, {},
            {"seq": "END"}]
    assert im.validate(words_of(tmp_path, rows), TRIMMED) == (0, 0)
    rows[7]["end"] = "11"  # equal to the outer end
    assert im.validate(words_of(tmp_path, rows), TRIMMED) == (isa.ERR_LOOP, 7)
    rows[7]["end"] = "10"
    rows[8] = {"seq": "LOOP", "end": "9"}  # third level
    assert im.validate(words_of(tmp_path, rows), TRIMMED) == (isa.ERR_LOOP, 8)


def test_end(tmp_path):
    words = words_of(tmp_path, corrupt({5: {"seq": "END"}}))
    assert im.validate(words, TRIMMED) == (isa.ERR_END, 5)
    words = words_of(tmp_path, corrupt({9: {"seq": "NOP"}}))
    assert im.validate(words, TRIMMED) == (isa.ERR_END, 9)
    assert im.validate(words_of(tmp_path, [{"seq": "END"}]), TRIMMED) == (0, 0)
    assert im.validate(words_of(tmp_path, [{"seq": "NOP"}]), TRIMMED) == (isa.ERR_END, 0)


@pytest.mark.parametrize("rsz,step,code", [
    (0, 1, isa.ERR_ROT), (0, 31, isa.ERR_ROT), (0, 0, 0),
    (1, 0, 0), (1, 1, isa.ERR_ROT), (1, 2, isa.ERR_ROT),
    (17, 16, 0), (17, 17, isa.ERR_ROT), (17, 18, isa.ERR_ROT),
    (20, 2, 0), (20, 19, 0), (20, 20, isa.ERR_ROT), (20, 31, isa.ERR_ROT),
    (32, 1, 0), (32, 31, 0),
])
def test_rot(tmp_path, rsz, step, code):
    words = words_of(tmp_path, corrupt({6: {"rstep": str(step)}}))
    assert im.validate(words, TRIMMED, rsz) == ((code, 6) if code else (0, 0))


def test_rot_every_size_and_step():
    """Rule ROT over the whole (RSZ, step) plane, on a no-op word."""
    for rsz in range(isa.RSZ_MAX + 1):
        for step in range(32):
            word = im.encode({"rstep": step})
            legal = step == 0 or step < rsz
            assert im.check_word(word, 1, 4, 0, 0, TRIMMED, rsz) == (0 if legal else isa.ERR_ROT)


def test_rot_on_the_last_word(tmp_path):
    words = words_of(tmp_path, corrupt({9: {"rstep": "20"}}))
    assert im.validate(words, TRIMMED, 20) == (isa.ERR_ROT, 9)
    assert im.validate(words, ALL_ONES, 20) == (isa.ERR_ROT, 9)
    assert im.validate(words, ALL_ONES, 21) == (0, 0)


def test_rsz_outside_the_header_range():
    assert im.validate([im.encode({"seq": isa.SEQ_END})], ALL_ONES, 33) == (isa.ERR_HEADER, 0)
    assert im.validate([im.encode({"seq": isa.SEQ_END})], ALL_ONES, 32) == (0, 0)


@pytest.mark.parametrize("changes,expect", [
    ({5: {"ra0": "40", "m1b": "6"}}, (isa.ERR_REG, 5)),
    ({5: {"m1b": "6", "m0b": "P0"}}, (isa.ERR_UNIT, 5)),
    ({5: {"m0b": "P0", "m0ptr": "3"}}, (isa.ERR_LINK, 5)),
    ({8: {"w1dst": "r4", "rsvd": "1"}}, (isa.ERR_OP, 8)),
    ({3: {"end": "5", "w0src": "MAC0", "w0dst": "r1", "w1src": "MAC1", "w1dst": "r1"}},
     (isa.ERR_WCONF, 3)),
    ({9: {"seq": "LOOP", "end": "12"}}, (isa.ERR_LOOP, 9)),
    ({2: {"seq": "END"}, 4: {"ra0": "33"}}, (isa.ERR_END, 2)),
    ({6: {"seq": "END"}, 4: {"ra0": "33"}}, (isa.ERR_REG, 4)),
    # ROT sits between OP and WCONF
    ({5: {"ra0": "40", "rstep": "31"}}, (isa.ERR_REG, 5)),
    ({5: {"m1b": "6", "rstep": "31"}}, (isa.ERR_UNIT, 5)),
    ({5: {"m0b": "P0", "rstep": "31"}}, (isa.ERR_LINK, 5)),
    ({8: {"rsvd": "1", "rstep": "31"}}, (isa.ERR_OP, 8)),
    ({8: {"m0ptr": "3", "rstep": "20"}}, (isa.ERR_OP, 8)),
    ({8: {"w1dst": "r4", "rstep": "20"}}, (isa.ERR_ROT, 8)),
    ({3: {"end": "5", "rstep": "25"}}, (isa.ERR_ROT, 3)),
    ({2: {"seq": "END", "rstep": "20"}}, (isa.ERR_ROT, 2)),
    ({2: {"rstep": "21"}, 4: {"ra0": "33"}}, (isa.ERR_ROT, 2)),
    ({4: {"rstep": "21"}, 2: {"rsvd": "1"}}, (isa.ERR_OP, 2)),
])
def test_priority(tmp_path, changes, expect):
    assert im.validate(words_of(tmp_path, corrupt(changes)), TRIMMED, 20) == expect


def test_check_word_direct():
    nop = 0
    assert im.check_word(nop, 3, 10, 0, 0, TRIMMED) == 0
    assert im.check_word(nop, 9, 10, 0, 0, TRIMMED) == isa.ERR_END
    loop = im.encode({"seq": isa.SEQ_LOOP, "end": 7})
    assert im.check_word(loop, 4, 10, 0, 0, TRIMMED) == 0
    assert im.check_word(loop, 5, 10, 0, 0, TRIMMED) == isa.ERR_LOOP
    assert im.check_word(loop, 4, 10, 1, 8, TRIMMED) == 0
    assert im.check_word(loop, 4, 10, 1, 7, TRIMMED) == isa.ERR_LOOP
    assert im.check_word(loop, 4, 10, 2, 8, TRIMMED) == isa.ERR_LOOP
    assert im.check_word(loop, 4, 9, 0, 0, TRIMMED) == 0
    assert im.check_word(loop, 4, 8, 0, 0, TRIMMED) == isa.ERR_LOOP


# ---------------------------------------------------------------- header and image
def test_check_header():
    assert im.check_header(1, 0, 0) == 0
    assert im.check_header(512, 1024, 1024) == 0
    assert im.check_header(0, 0, 0) == isa.ERR_HEADER
    assert im.check_header(513, 0, 0) == isa.ERR_HEADER
    assert im.check_header(4, 1025, 0) == isa.ERR_HEADER
    assert im.check_header(4, 0, 1025) == isa.ERR_HEADER
    good = [0x55535043, 1, 3, (7 << 16) | 5]
    assert im.check_header_words(good) == 0
    assert im.check_header_words([0x55535044, 1, 3, 0]) == isa.ERR_HEADER
    assert im.check_header_words([0x55535043, 2, 3, 0]) == isa.ERR_HEADER
    assert im.check_header_words([0x55535043, 1, 3, 1025]) == isa.ERR_HEADER
    assert im.validate([], ALL_ONES) == (isa.ERR_HEADER, 0)


def test_check_header_rsz():
    """Word 1: version in bits 15:0, RSZ 0..32 in bits 21:16, bits 31:22 zero."""
    for rsz in range(33):
        assert im.check_header_words([0x55535043, 1 | (rsz << 16), 3, 0]) == 0
        assert im.check_header(3, 0, 0, rsz) == 0
    for rsz in (33, 34, 48, 63):
        assert im.check_header_words([0x55535043, 1 | (rsz << 16), 3, 0]) == isa.ERR_HEADER
        assert im.check_header(3, 0, 0, rsz) == isa.ERR_HEADER
    for bit in range(22, 32):
        word1 = 1 | (20 << 16) | (1 << bit)
        assert im.check_header_words([0x55535043, word1, 3, 0]) == isa.ERR_HEADER
    # the version is all 16 low bits: an RSZ bit never reads as a version
    assert im.check_header_words([0x55535043, 0 | (1 << 16), 3, 0]) == isa.ERR_HEADER
    assert im.header_word1(20) == 0x00140001 and im.header_rsz(0x00140001) == 20


def test_pack_layout():
    rng = random.Random(3)
    words = [rng.getrandbits(160) for _ in range(3)]
    coef0 = [1, -2, 3]
    coef1 = [-4, 5]
    image = im.pack(words, coef0, coef1)
    assert image[:4] == [0x55535043, 1, 3, 3 | (2 << 16)]
    for j, word in enumerate(words):
        for k in range(5):
            assert image[4 + 5 * j + k] == (word >> (32 * k)) & 0xFFFFFFFF
    base = 4 + 15
    assert image[base] == 0xFFFE0001
    assert image[base + 1] == 0x00000003  # odd count: high half of the last word is 0
    assert image[base + 2] == 0x0005FFFC  # MAC1 starts on a fresh word
    assert len(image) == base + 3
    assert im.pack(words, coef0, coef1, 20)[:4] == [0x55535043, 0x00140001, 3, 3 | (2 << 16)]
    assert im.pack(words, [], [], 32)[1] == 0x00200001
    with pytest.raises(ValueError):
        im.pack(words, [], [], 64)
    raw = im.pack_raw([0xDEADBEEF, 9, 0, 0], words[:1], [], [7])
    assert raw == [0xDEADBEEF, 9, 0, 0] + [(words[0] >> (32 * k)) & 0xFFFFFFFF
                                           for k in range(5)] + [7]


def test_write_hex(tmp_path):
    path = tmp_path / "image.hex"
    im.write_hex([0x55535043, 1, 0xFFFFFFFF], str(path))
    assert path.read_text() == "55535043\n00000001\nffffffff\n"
    assert im.read_hex(str(path)) == [0x55535043, 1, 0xFFFFFFFF]


# ---------------------------------------------------------------- links
def test_links_used(tmp_path):
    assert im.links_used(words_of(tmp_path, BASE_ROWS)) == BASE_LINKS
    # each read link and each write link alone
    for fu_input, name in enumerate(isa.FU_INPUT_NAMES):
        for code in range(1, 5):
            assert im.links_used([im.encode({name: code})]) == 1 << (4 * fu_input + code - 1)
    for wport in range(3):
        for code in range(1, 4):
            word = im.encode({"w%dsrc" % wport: code})
            assert im.links_used([word]) == 1 << (24 + 3 * wport + code - 1)
    # out-of-range codes name no link
    assert im.links_used([im.encode({"m0a": 6, "w1src": 5})]) == 0


def test_read_link_mask(tmp_path):
    assert im.read_link_mask(TRIMMED_FILE) == TRIMMED
    assert im.read_link_mask(FULL_FILE) == ALL_ONES
    path = tmp_path / "m.vh"
    path.write_text("// c\nlocalparam [32:0] USP_LINK_MASK = 33'h0_0000_0011; // x\n")
    assert im.read_link_mask(str(path)) == 0x11
    path.write_text("localparam [32:0] USP_LINK_MASK = {33{1'b1}};\n")
    assert im.read_link_mask(str(path)) == ALL_ONES


# ---------------------------------------------------------------- command line
def run_packer(*args):
    return subprocess.run([sys.executable, PACKER] + list(args), capture_output=True,
                          text=True, cwd=REPO)


def test_cli_pack(tmp_path):
    table = tmp_path / "good.prog"
    table.write_text(render(BASE_ROWS))
    coef0 = tmp_path / "c0.txt"
    coef0.write_text("5\n-6\n7\n")
    out = tmp_path / "image.hex"
    proc = run_packer("pack", str(table), "--coef0", str(coef0), "--mask-file", TRIMMED_FILE,
                      "-o", str(out))
    assert proc.returncode == 0, proc.stderr
    assert proc.stdout.strip() == "code=0 index=0"
    image = im.read_hex(str(out))
    assert image[:4] == [0x55535043, 1, 10, 3]
    assert image[-2:] == [0xFFFA0005, 0x00000007]
    rotating = tmp_path / "rot.prog"
    rotating.write_text(".rsz 20\n" + render(corrupt({6: {"rstep": "19"}})))
    proc = run_packer("pack", str(rotating), "-o", str(out))
    assert proc.returncode == 0, proc.stderr
    assert im.read_hex(str(out))[:4] == [0x55535043, 0x00140001, 10, 0]
    rotating.write_text(".rsz 19\n" + render(corrupt({6: {"rstep": "19"}})))
    proc = run_packer("pack", str(rotating), "-o", str(out))
    assert proc.returncode == 1 and proc.stdout.strip() == "code=11 index=6"
    rotating.write_text(".rsz 33\n" + render(BASE_ROWS))
    proc = run_packer("pack", str(rotating), "-o", str(out))
    assert proc.returncode == 1 and proc.stdout.strip() == "code=2 index=0"
    bad = tmp_path / "bad.prog"
    bad.write_text(render(corrupt({5: {"m0b": "P0"}})))
    out_bad = tmp_path / "bad.hex"
    proc = run_packer("pack", str(bad), "--mask-file", TRIMMED_FILE, "-o", str(out_bad))
    assert proc.returncode == 1
    assert proc.stdout.strip() == "code=4 index=5"
    assert not out_bad.exists()
    proc = run_packer("pack", str(bad), "--mask-file", TRIMMED_FILE, "-o", str(out_bad),
                      "--no-check")
    assert proc.returncode == 0
    assert proc.stdout.strip() == "code=4 index=5"
    assert len(im.read_hex(str(out_bad))) == 4 + 50


def test_cli_vectors(tmp_path):
    out = tmp_path / "vectors.txt"
    proc = run_packer("vectors", "--mask-file", TRIMMED_FILE, "--seed", "5", "-o", str(out))
    assert proc.returncode == 0, proc.stderr
    lines = out.read_text().splitlines()
    assert len(lines) == 3400
    codes = set()
    rot_cases = set()
    for line in lines:
        parts = line.split()
        assert len(parts) == 7 and len(parts[0]) == 40
        word = int(parts[0], 16)
        index, count, depth, top_end, rsz, code = (int(p) for p in parts[1:])
        assert 0 <= index < count <= 512 and 0 <= depth <= 2 and 0 <= rsz <= 32
        assert (depth == 0 and top_end == 0) or index <= top_end <= count - 2
        assert im.check_word(word, index, count, depth, top_end, TRIMMED, rsz) == code
        codes.add(code)
        if depth == 0 and count == 1 and index == 0:
            assert im.validate([word], TRIMMED, rsz)[0] == code
        step = bits(word, 154, 5)
        if code == isa.ERR_ROT:
            rot_cases.add((rsz, "zero" if rsz == 0 else "equal" if step == rsz else "over"))
        elif code == 0 and step:
            rot_cases.add((rsz, "legal"))
    assert codes == {0, 4, 5, 6, 7, 8, 9, 10, 11}
    for rsz in range(1, 32):  # step = RSZ at every size; a step over RSZ up to 30
        assert (rsz, "equal") in rot_cases and (rsz == 31 or (rsz, "over") in rot_cases)
    for rsz in (17, 20, 32):
        assert (rsz, "legal") in rot_cases
    assert (0, "zero") in rot_cases
    # same seed, same vectors
    again = tmp_path / "again.txt"
    run_packer("vectors", "--mask-file", TRIMMED_FILE, "--seed", "5", "-o", str(again))
    assert again.read_text() == out.read_text()
