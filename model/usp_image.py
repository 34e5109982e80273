"""ubiety-spectra program packer: .prog field tables, instruction encoding, load-time validation
(specification sections 4.1, 4.10, 6.10, 7, 8 and 12), image and validator-vector writers.

A field dict maps the .prog column names (usp_isa.FIELD_NAMES) to the raw field values of the
word: 'cnt' holds the stored value count-1, 'aluimm' the 16-bit pattern, 'rsvd' the reserved
bit. Missing keys are 0. RSZ, the rotating region size, is a property of the image (header
word 1), not of a word: read_program returns it beside the rows, and the validator takes it.
"""

import argparse
import os
import random
import re
import sys

if __package__ in (None, ""):
    sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import usp_isa as isa  # noqa: E402

_INT_RE = re.compile(r"^[+-]?(0[xX][0-9a-fA-F_]+|0[bB][01_]+|[0-9_]+)$")
RSZ_DIRECTIVE = ".rsz"


# ---------------------------------------------------------------- encode / decode
def encode(fields):
    """Pack a field dict into the 160-bit instruction word."""
    word = 0
    for name, value in fields.items():
        if name not in isa.FIELDS:
            raise ValueError("unknown field '%s'" % name)
        lsb, width = isa.FIELDS[name]
        value = int(value)
        if value < 0 or value >= (1 << width):
            raise ValueError("field '%s' value %d does not fit %d bits" % (name, value, width))
        word |= value << lsb
    return word


def decode(word):
    """Split a 160-bit instruction word into a field dict (every field present)."""
    if word < 0 or word >= (1 << isa.INSTR_W):
        raise ValueError("instruction word out of range")
    return {
        name: (word >> lsb) & ((1 << width) - 1) for name, (lsb, width) in isa.FIELDS.items()
    }


def field(word, name):
    lsb, width = isa.FIELDS[name]
    return (word >> lsb) & ((1 << width) - 1)


# ---------------------------------------------------------------- .prog tables
def _parse_int(token):
    if not _INT_RE.match(token):
        return None
    return int(token.replace("_", ""), 0)


def _parse_cell(column, token):
    """Return the raw field value of one table cell, or raise ValueError(reason)."""
    lsb, width = isa.FIELDS[column]
    del lsb
    if token == "-":
        return 0
    kind = isa.COLUMN_SYMBOLS[column]
    value = None
    if kind == "reg":
        if token[0] in "rR" and _parse_int(token[1:]) is not None:
            value = _parse_int(token[1:])
        else:
            value = _parse_int(token)
    elif isinstance(kind, dict):
        value = kind.get(token.upper())
        if value is None:
            value = _parse_int(token)
    else:
        value = _parse_int(token)
    if value is None:
        raise ValueError("unknown symbol '%s' in column '%s'" % (token, column))
    if column == "cnt":
        if not 1 <= value <= isa.LOOP_CNT_MAX:
            raise ValueError("loop count %d outside 1..%d" % (value, isa.LOOP_CNT_MAX))
        return value - 1
    if column == "aluimm" and -(1 << 15) <= value < 0:
        value += 1 << 16
    if value < 0 or value >= (1 << width):
        raise ValueError("value %d does not fit column '%s' (%d bits)" % (value, column, width))
    return value


def read_program_text(text, name="<table>"):
    """Parse .prog text; return (one field dict per instruction, RSZ of the '.rsz' line or 0).

    RSZ is taken as written (0..63, the header field); the header check rejects more than 32."""
    columns = None
    rsz = None
    rows = []
    for line_no, raw_line in enumerate(text.splitlines(), 1):
        line = raw_line.split("#", 1)[0].strip()
        if not line:
            continue
        tokens = line.split()
        where = "%s:%d" % (name, line_no)
        if tokens[0] == RSZ_DIRECTIVE:
            if columns is not None:
                raise ValueError("%s: %s after the column line" % (where, RSZ_DIRECTIVE))
            if rsz is not None:
                raise ValueError("%s: second %s line" % (where, RSZ_DIRECTIVE))
            value = _parse_int(tokens[1]) if len(tokens) == 2 else None
            if value is None or not 0 <= value < (1 << isa.HDR_RSZ_W):
                raise ValueError("%s: %s needs one number 0..%d" % (
                    where, RSZ_DIRECTIVE, (1 << isa.HDR_RSZ_W) - 1))
            rsz = value
            continue
        if columns is None:
            for column in tokens:
                if column not in isa.FIELDS:
                    raise ValueError("%s: unknown column '%s'" % (where, column))
            if len(set(tokens)) != len(tokens):
                raise ValueError("%s: duplicate column" % where)
            columns = tokens
            continue
        if len(tokens) != len(columns):
            raise ValueError(
                "%s: %d cells for %d columns" % (where, len(tokens), len(columns)))
        row = {column: 0 for column in isa.FIELD_NAMES}
        for column, token in zip(columns, tokens):
            try:
                row[column] = _parse_cell(column, token)
            except ValueError as exc:
                raise ValueError("%s: %s" % (where, exc)) from None
        rows.append(row)
    if columns is None:
        raise ValueError("%s: no column line" % name)
    return rows, (0 if rsz is None else rsz)


def read_program(path):
    """Parse a .prog field table file (specification section 12): (rows, RSZ)."""
    with open(path, encoding="utf-8") as handle:
        return read_program_text(handle.read(), str(path))


def parse_table_text(text, name="<table>"):
    """The rows of .prog text (read_program_text without the RSZ)."""
    return read_program_text(text, name)[0]


def parse_table(path):
    """The rows of a .prog file (read_program without the RSZ)."""
    return read_program(path)[0]


def assemble(text, name="<table>"):
    """Parse .prog text and encode it: list of 160-bit words (see assemble_program for RSZ)."""
    return assemble_program(text, name)[0]


def assemble_program(text, name="<table>"):
    """Parse .prog text and encode it: (list of 160-bit words, RSZ)."""
    rows, rsz = read_program_text(text, name)
    return [encode(row) for row in rows], rsz


def read_coef(path):
    """Read a coefficient table: one signed decimal per line, '#' comments."""
    values = []
    with open(path, encoding="utf-8") as handle:
        for line_no, raw_line in enumerate(handle, 1):
            line = raw_line.split("#", 1)[0].strip()
            if not line:
                continue
            try:
                value = int(line, 10)
            except ValueError:
                raise ValueError("%s:%d: not a decimal '%s'" % (path, line_no, line)) from None
            if not -(1 << 15) <= value < (1 << 15):
                raise ValueError("%s:%d: coefficient %d outside 16 bits" % (path, line_no, value))
            values.append(value)
    return values


# ---------------------------------------------------------------- validation (section 8)
def rot_step_legal(step, rsz):
    """Rule ROT: a non-zero step needs a rotating region larger than the step."""
    return step == 0 or (rsz != 0 and step < rsz)


def check_word(word, index, count, depth, top_end, link_mask, rsz=0):
    """Validation code of one instruction word for the loop-stack state the loader presents
    (depth = active loops 0..2, top_end = end of the innermost active loop, 0 when none) and
    the image's RSZ (0..32)."""
    f = decode(word)
    # REG
    for port in range(isa.NRPORT):
        if f["ra%d" % port] >= isa.NREG:
            return isa.ERR_REG
    for wport in range(isa.NWPORT):
        if f["w%ddst" % wport] >= isa.NREG:
            return isa.ERR_REG
    # UNIT
    for name in isa.FU_INPUT_NAMES:
        if f[name] > isa.SEL_MAX:
            return isa.ERR_UNIT
    for wport in range(isa.NWPORT):
        if f["w%dsrc" % wport] > isa.WSRC_ALU:
            return isa.ERR_UNIT
    # LINK
    for fu_input, name in enumerate(isa.FU_INPUT_NAMES):
        code = f[name]
        if code != isa.SEL_NONE and not (link_mask >> isa.read_link_bit(fu_input, code)) & 1:
            return isa.ERR_LINK
    for wport in range(isa.NWPORT):
        code = f["w%dsrc" % wport]
        if code != isa.WSRC_NONE and not (link_mask >> isa.write_link_bit(wport, code)) & 1:
            return isa.ERR_LINK
    # OP
    if f["m0ptr"] == 3 or f["m1ptr"] == 3:
        return isa.ERR_OP
    if f["aluop"] > isa.ALU_LAST or f["aluam"] == 3:
        return isa.ERR_OP
    if f["aluam"] != isa.AM_IMM and f["aluop"] not in (isa.ALU_LD, isa.ALU_ST):
        return isa.ERR_OP
    if f["seq"] == 3 or f["rsvd"] != 0:
        return isa.ERR_OP
    # ROT
    if not rot_step_legal(f["rstep"], rsz):
        return isa.ERR_ROT
    # WCONF
    dests = [f["w%ddst" % w] for w in range(isa.NWPORT) if f["w%dsrc" % w] != isa.WSRC_NONE]
    if len(set(dests)) != len(dests):
        return isa.ERR_WCONF
    # LOOP
    if f["seq"] == isa.SEQ_LOOP:
        end = f["end"]
        if end < index + isa.LOOP_MIN_BODY or end > count - 2:
            return isa.ERR_LOOP
        if depth >= isa.LOOP_DEPTH:
            return isa.ERR_LOOP
        if depth >= 1 and end >= top_end:
            return isa.ERR_LOOP
    # END
    if (f["seq"] == isa.SEQ_END) != (index == count - 1):
        return isa.ERR_END
    return isa.ERR_NONE


def validate(words, link_mask, rsz=0):
    """(error code, instruction index) of the first failing instruction, (0, 0) when good.
    An instruction count outside 1..512 or an RSZ over 32 gives (ERR_HEADER, 0)."""
    count = len(words)
    if not 1 <= count <= isa.IMEM_DEPTH or not 0 <= rsz <= isa.RSZ_MAX:
        return (isa.ERR_HEADER, 0)
    stack = []
    for index, word in enumerate(words):
        while stack and stack[-1] < index:
            stack.pop()
        top_end = stack[-1] if stack else 0
        code = check_word(word, index, count, len(stack), top_end, link_mask, rsz)
        if code != isa.ERR_NONE:
            return (code, index)
        if field(word, "seq") == isa.SEQ_LOOP:
            stack.append(field(word, "end"))
    return (isa.ERR_NONE, 0)


def check_header(n_instr, n_coef0, n_coef1, rsz=0):
    """0 when the header counts and RSZ are legal, else ERR_HEADER."""
    if not 1 <= n_instr <= isa.IMEM_DEPTH:
        return isa.ERR_HEADER
    if not 0 <= rsz <= isa.RSZ_MAX:
        return isa.ERR_HEADER
    if not 0 <= n_coef0 <= isa.COEF_DEPTH or not 0 <= n_coef1 <= isa.COEF_DEPTH:
        return isa.ERR_HEADER
    return isa.ERR_NONE


def header_word1(rsz):
    """Header word 1: version in bits 15:0, RSZ in bits 21:16."""
    return isa.IMAGE_VERSION | (rsz << isa.HDR_RSZ_LSB)


def header_rsz(word1):
    """RSZ field of header word 1."""
    return (word1 >> isa.HDR_RSZ_LSB) & ((1 << isa.HDR_RSZ_W) - 1)


def check_header_words(header_words):
    """Header rule on the four raw header words (magic, version and RSZ, N, counts)."""
    if len(header_words) != isa.HEADER_WORDS:
        return isa.ERR_HEADER
    magic, word1, n_instr, counts = header_words
    if magic != isa.IMAGE_MAGIC:
        return isa.ERR_HEADER
    if word1 & ((1 << isa.HDR_VER_W) - 1) != isa.IMAGE_VERSION:
        return isa.ERR_HEADER
    if word1 >> (isa.HDR_RSZ_LSB + isa.HDR_RSZ_W):
        return isa.ERR_HEADER
    return check_header(n_instr, counts & 0xFFFF, (counts >> 16) & 0xFFFF, header_rsz(word1))


def links_used(words):
    """LINK_MASK bits that the selects and write sources of the program use (section 4.9)."""
    mask = 0
    for word in words:
        f = decode(word)
        for fu_input, name in enumerate(isa.FU_INPUT_NAMES):
            if isa.SEL_PORT0 <= f[name] <= isa.SEL_MAX:
                mask |= 1 << isa.read_link_bit(fu_input, f[name])
        for wport in range(isa.NWPORT):
            code = f["w%dsrc" % wport]
            if isa.WSRC_MAC0 <= code <= isa.WSRC_ALU:
                mask |= 1 << isa.write_link_bit(wport, code)
    return mask


def read_link_mask(path):
    """USP_LINK_MASK value of a link-mask include file."""
    with open(path, encoding="utf-8") as handle:
        text = re.sub(r"//[^\n]*", "", handle.read())
    match = re.search(r"USP_LINK_MASK\s*=\s*([^;]+);", text)
    if not match:
        raise ValueError("%s: no USP_LINK_MASK localparam" % path)
    expr = re.sub(r"\s+", "", match.group(1))
    if re.fullmatch(r"\{33\{1'b1\}\}", expr):
        return isa.LINK_MASK_ALL
    literal = re.fullmatch(r"(\d+)?'([hHdDbBoO])([0-9a-fA-F_]+)", expr)
    if not literal:
        raise ValueError("%s: cannot read USP_LINK_MASK value '%s'" % (path, expr))
    base = {"h": 16, "d": 10, "b": 2, "o": 8}[literal.group(2).lower()]
    value = int(literal.group(3).replace("_", ""), base)
    if value >> isa.LINK_W:
        raise ValueError("%s: USP_LINK_MASK wider than %d bits" % (path, isa.LINK_W))
    return value


# ---------------------------------------------------------------- image (section 7)
def _coef_words(coefs):
    out = []
    for k in range(0, len(coefs), 2):
        low = coefs[k] & 0xFFFF
        high = coefs[k + 1] & 0xFFFF if k + 1 < len(coefs) else 0
        out.append(low | (high << 16))
    return out


def pack_raw(header_words, words, coef0, coef1):
    """Image with the given four header words (for deliberately bad headers)."""
    image = [h & 0xFFFFFFFF for h in header_words]
    for word in words:
        for part in range(isa.INSTR_WORDS):
            image.append((word >> (32 * part)) & 0xFFFFFFFF)
    image += _coef_words(coef0)
    image += _coef_words(coef1)
    return image


def pack(words, coef0, coef1, rsz=0):
    """Image words: header (RSZ in word 1), five words per instruction, MAC0 then MAC1
    coefficients."""
    if not 0 <= rsz < (1 << isa.HDR_RSZ_W):
        raise ValueError("RSZ %d does not fit the header field" % rsz)
    header = [
        isa.IMAGE_MAGIC,
        header_word1(rsz),
        len(words),
        (len(coef0) & 0xFFFF) | ((len(coef1) & 0xFFFF) << 16),
    ]
    return pack_raw(header, words, coef0, coef1)


def write_hex(image_words, path):
    """$readmemh text, one 8-digit hex word per line."""
    with open(path, "w", encoding="utf-8") as handle:
        for word in image_words:
            handle.write("%08x\n" % (word & 0xFFFFFFFF))


def read_hex(path):
    words = []
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.split("//", 1)[0].strip()
            if line:
                words.append(int(line, 16))
    return words


# ---------------------------------------------------------------- validator vectors
def _legal_word(rng, link_mask):
    """Random word that passes every per-word rule except the loop and END ones (seq = NOP)."""
    f = {name: 0 for name in isa.FIELD_NAMES}
    for port in range(isa.NRPORT):
        f["ra%d" % port] = rng.randrange(isa.NREG)
    for fu_input, name in enumerate(isa.FU_INPUT_NAMES):
        codes = [0] + [c for c in range(1, 5) if (link_mask >> isa.read_link_bit(fu_input, c)) & 1]
        f[name] = rng.choice(codes)
    dests = rng.sample(range(isa.NREG), isa.NWPORT)
    for wport in range(isa.NWPORT):
        codes = [0] + [c for c in range(1, 4) if (link_mask >> isa.write_link_bit(wport, c)) & 1]
        f["w%dsrc" % wport] = rng.choice(codes)
        f["w%ddst" % wport] = dests[wport]
    for mac in range(2):
        f["m%dacc" % mac] = rng.randrange(4)
        f["m%dsrc" % mac] = rng.randrange(2)
        f["m%dptr" % mac] = rng.randrange(3)
        f["m%dcap" % mac] = rng.randrange(2)
        f["m%dsh" % mac] = rng.randrange(32)
        f["m%dimm" % mac] = rng.randrange(1024)
    f["aluop"] = rng.randrange(12)
    f["aluam"] = rng.randrange(3) if f["aluop"] in (isa.ALU_LD, isa.ALU_ST) else 0
    f["aluimm"] = rng.randrange(1 << 16)
    f["rstep"] = 0 if rng.random() < 0.5 else rng.randrange(1, 1 << isa.F_ROT_W)
    return f


def _legal_rsz(rng, step):
    """An RSZ for which rot.step = step passes rule ROT (the edges drawn more often)."""
    if step == 0:
        return rng.choice([0, 0, 1, 2, 17, 19, 20, 31, 32, rng.randint(0, isa.RSZ_MAX)])
    return rng.choice([step + 1, isa.RSZ_MAX, rng.randint(step + 1, isa.RSZ_MAX)])


def _states(rng, count):
    """Loop-stack states the loader can present for a word in a program of count words:
    (index, depth, top_end) with index <= top_end <= count - 2 for active loops."""
    index = rng.randrange(count)
    options = [(index, 0, 0)]
    if 1 <= index <= count - 2:
        options.append((index, 1, rng.randint(index, count - 2)))
        if index >= 2:
            options.append((index, 2, rng.randint(index, count - 2)))
    return rng.choice(options)


def make_vectors(link_mask, seed):
    """Validator vectors: (word, index, count, depth, top_end, rsz, expected code). Unless a
    vector names its RSZ, it gets one for which its rot.step is legal."""
    rng = random.Random(seed)
    vectors = []

    def add(fields_or_word, index, count, depth=0, top_end=0, rsz=None):
        word = fields_or_word if isinstance(fields_or_word, int) else encode(fields_or_word)
        if rsz is None:
            rsz = _legal_rsz(rng, field(word, "rstep"))
        code = check_word(word, index, count, depth, top_end, link_mask, rsz)
        vectors.append((word, index, count, depth, top_end, rsz, code))

    def base():
        return _legal_word(rng, link_mask)

    def mid_state():
        count = rng.randint(8, 512)
        index, depth, top_end = _states(rng, count - 1)
        return index, count, depth, top_end

    # every register code on every register field, with and without a write source
    for port in range(isa.NRPORT):
        for code in range(64):
            f = base()
            f["ra%d" % port] = code
            add(f, *mid_state())
    for wport in range(isa.NWPORT):
        for code in range(64):
            for src in (0, rng.randint(1, 3)):
                f = base()
                f["w%dsrc" % wport] = src
                f["w%ddst" % wport] = code
                add(f, *mid_state())
    # every select code on every input, every source code on every port
    for name in isa.FU_INPUT_NAMES:
        for code in range(8):
            for _ in range(2):
                f = base()
                f[name] = code
                add(f, *mid_state())
    for wport in range(isa.NWPORT):
        for code in range(8):
            for _ in range(3):
                f = base()
                f["w%dsrc" % wport] = code
                add(f, *mid_state())
    # every op and mode code
    for mac in range(2):
        for name, width in (("acc", 2), ("src", 1), ("ptr", 2), ("cap", 1), ("sh", 5)):
            for code in range(1 << width):
                f = base()
                f["m%d%s" % (mac, name)] = code
                add(f, *mid_state())
        for code in (0, 1, 511, 512, 1023):
            f = base()
            f["m%dimm" % mac] = code
            add(f, *mid_state())
    for op in range(16):
        for am in range(4):
            for _ in range(2):
                f = base()
                f["aluop"] = op
                f["aluam"] = am
                add(f, *mid_state())
    for seq_op in range(4):
        for _ in range(8):
            f = base()
            f["seq"] = seq_op
            f["end"] = rng.randrange(512)
            f["cnt"] = rng.randrange(1024)
            add(f, *mid_state())
    # reserved bits, one at a time and all
    for pattern in [1 << b for b in range(isa.F_RSVD_W)] + [(1 << isa.F_RSVD_W) - 1]:
        for _ in range(3):
            f = base()
            f["rsvd"] = pattern
            add(f, *mid_state())
    # write conflicts for every port pair and every source combination
    for first in range(isa.NWPORT):
        for second in range(first + 1, isa.NWPORT):
            for src_a in range(4):
                for src_b in range(4):
                    for same in (True, False):
                        f = base()
                        dst = rng.randrange(isa.NREG)
                        others = [d for d in range(isa.NREG) if d != dst]
                        f["w%dsrc" % first] = src_a
                        f["w%dsrc" % second] = src_b
                        f["w%ddst" % first] = dst
                        f["w%ddst" % second] = dst if same else rng.choice(others)
                        third = 3 - first - second
                        f["w%ddst" % third] = rng.choice(
                            [d for d in others if d != f["w%ddst" % second]])
                        add(f, *mid_state())
    # conflicts whose sources are all present links, so that WCONF is the first rule failing
    def legal_sources(wport):
        return [c for c in range(1, 4) if (link_mask >> isa.write_link_bit(wport, c)) & 1]

    for first in range(isa.NWPORT):
        for second in range(first + 1, isa.NWPORT):
            if not legal_sources(first) or not legal_sources(second):
                continue
            for _ in range(8):
                f = base()
                dst = rng.randrange(isa.NREG)
                f["w%dsrc" % first] = rng.choice(legal_sources(first))
                f["w%dsrc" % second] = rng.choice(legal_sources(second))
                f["w%ddst" % first] = dst
                f["w%ddst" % second] = dst
                third = 3 - first - second
                f["w%ddst" % third] = rng.choice([d for d in range(isa.NREG) if d != dst])
                add(f, *mid_state())
    # three ports to one register
    for _ in range(4):
        f = base()
        dst = rng.randrange(isa.NREG)
        for wport in range(isa.NWPORT):
            f["w%dsrc" % wport] = rng.randint(1, 3)
            f["w%ddst" % wport] = dst
        add(f, *mid_state())

    # loop rules at their edges
    def loop_word(end, cnt=None):
        f = base()
        f["seq"] = isa.SEQ_LOOP
        f["end"] = end & 0x1FF
        f["cnt"] = rng.randrange(1024) if cnt is None else cnt
        return f

    for count in (5, 6, 7, 20, 100, 511, 512):
        for index in sorted({0, 1, 2, count - 6, count - 5, count - 4, count - 3, count - 1}):
            if index < 0 or index >= count:
                continue
            for end in (index + 1, index + 2, index + 3, index + 4, count - 3, count - 2,
                        count - 1, count, 511):
                if 0 <= end < 512:
                    add(loop_word(end), index, count)
    for count in (10, 40, 300, 512):
        for _ in range(24):
            index = rng.randint(1, count - 5)
            outer_end = rng.randint(index, count - 2)
            for end in (outer_end - 1, outer_end, outer_end + 1, index + 2, index + 3):
                if 0 <= end < 512:
                    add(loop_word(end), index, count, 1, outer_end)
            if index >= 2:
                for end in (outer_end - 1, index + 3):
                    add(loop_word(end), index, count, 2, outer_end)
    for cnt in (0, 1, 511, 1022, 1023):
        add(loop_word(40, cnt), 10, 100)
    # END at and off N-1
    for count in (1, 2, 3, 17, 511, 512):
        for index in sorted({0, count // 2, count - 2, count - 1}):
            if 0 <= index < count:
                for seq_op in (isa.SEQ_NOP, isa.SEQ_END, isa.SEQ_LOOP):
                    f = base()
                    f["seq"] = seq_op
                    f["end"] = rng.randrange(512)
                    add(f, index, count)
    # rotation: every step at the edge region sizes, both sides of step = RSZ at every size,
    # RSZ 0 with every non-zero step
    for rsz in (0, 1, 17, 20, 32):
        for step in range(1 << isa.F_ROT_W):
            f = base()
            f["rstep"] = step
            add(f, *mid_state(), rsz=rsz)
    for rsz in range(isa.RSZ_MAX + 1):
        for step in sorted({0, max(rsz - 1, 0), min(rsz, 31), min(rsz + 1, 31), 31}):
            f = base()
            f["rstep"] = step
            add(f, *mid_state(), rsz=rsz)
    # ROT against its neighbours in the priority order: REG, UNIT, LINK and OP win over it,
    # it wins over WCONF, LOOP and END
    def bad_step(f):
        rsz = rng.choice([0, 1, 17, 20])
        f["rstep"] = rng.choice([rsz, 31] if rsz else [1, 31])
        return rsz

    for _ in range(6):
        for spoil in ("reg", "unit", "link", "op", "wconf", "loop", "end"):
            f = base()
            rsz = bad_step(f)
            index, count, depth, top_end = mid_state()
            if spoil == "reg":
                f["ra%d" % rng.randrange(isa.NRPORT)] = rng.randint(32, 63)
            elif spoil == "unit":
                f[rng.choice(isa.FU_INPUT_NAMES)] = rng.randint(5, 7)
            elif spoil == "link":
                absent = [(fu_input, code) for fu_input in range(isa.NFUIN)
                          for code in range(1, 5)
                          if not (link_mask >> isa.read_link_bit(fu_input, code)) & 1]
                if not absent:
                    continue
                fu_input, code = rng.choice(absent)
                f[isa.FU_INPUT_NAMES[fu_input]] = code
            elif spoil == "op":
                f["rsvd"] = 1
            elif spoil == "wconf":
                f["w0src"] = isa.WSRC_MAC0
                f["w1src"] = isa.WSRC_MAC1
                f["w1dst"] = f["w0dst"]
            elif spoil == "loop":
                f["seq"] = isa.SEQ_LOOP
                f["end"] = index + 1
            else:
                f["seq"] = isa.SEQ_END
                index = min(index, count - 2)
            add(f, index, count, depth, top_end, rsz=rsz)
    # a step on the END word, the last of the program: illegal except at RSZ 32
    for count in (1, 2, 35, 71, 512):
        for rsz in (0, 1, 20, 32):
            f = base()
            f["seq"] = isa.SEQ_END
            f["rstep"] = rng.choice([rsz, 31] if rsz < 32 else [rng.randrange(32)])
            add(f, count - 1, count, rsz=rsz)
    # random legal words and random words with one field corrupted, a quarter of them with
    # an RSZ drawn regardless of the step
    while len(vectors) < 3100:
        f = base()
        index, count, depth, top_end = mid_state()
        if rng.random() < 0.5:
            name = rng.choice(isa.FIELD_NAMES)
            f[name] = rng.randrange(1 << isa.FIELDS[name][1])
        rsz = rng.randint(0, isa.RSZ_MAX) if rng.random() < 0.25 else None
        add(f, index, count, depth, top_end, rsz=rsz)
    while len(vectors) < 3400:
        count = rng.randint(1, 512)
        index, depth, top_end = _states(rng, count)
        add(rng.getrandbits(isa.INSTR_W), index, count, depth, top_end,
            rsz=rng.randint(0, isa.RSZ_MAX))
    return vectors


def write_vectors(vectors, path):
    """One vector a line: word (40 hex digits), index, count, depth, top_end, RSZ, code."""
    with open(path, "w", encoding="utf-8") as handle:
        for word, index, count, depth, top_end, rsz, code in vectors:
            handle.write("%040x %d %d %d %d %d %d\n" % (
                word, index, count, depth, top_end, rsz, code))


# ---------------------------------------------------------------- command line
def _cmd_pack(args):
    rows, rsz = read_program(args.table)
    words = [encode(row) for row in rows]
    coef0 = read_coef(args.coef0) if args.coef0 else []
    coef1 = read_coef(args.coef1) if args.coef1 else []
    mask = read_link_mask(args.mask_file) if args.mask_file else isa.LINK_MASK_ALL
    code = check_header(len(words), len(coef0), len(coef1), rsz)
    index = 0
    if code == isa.ERR_NONE:
        code, index = validate(words, mask, rsz)
    print("code=%d index=%d" % (code, index))
    if code != isa.ERR_NONE and not args.no_check:
        print("%s: %s at instruction %d; image not written" % (
            args.table, isa.ERR_NAMES.get(code, "?"), index), file=sys.stderr)
        return 1
    write_hex(pack(words, coef0, coef1, rsz), args.output)
    return 0


def _cmd_vectors(args):
    mask = read_link_mask(args.mask_file)
    write_vectors(make_vectors(mask, args.seed), args.output)
    return 0


def main(argv=None):
    parser = argparse.ArgumentParser(description="ubiety-spectra program packer")
    sub = parser.add_subparsers(dest="cmd", required=True)
    p_pack = sub.add_parser("pack", help="validate a .prog table and write the image")
    p_pack.add_argument("table")
    p_pack.add_argument("--coef0")
    p_pack.add_argument("--coef1")
    p_pack.add_argument("--mask-file")
    p_pack.add_argument("-o", "--output", required=True)
    p_pack.add_argument("--no-check", action="store_true",
                        help="write the image even when validation fails")
    p_vec = sub.add_parser("vectors", help="write validator unit-test vectors")
    p_vec.add_argument("--mask-file", required=True)
    p_vec.add_argument("--seed", type=int, default=1)
    p_vec.add_argument("-o", "--output", required=True)
    args = parser.parse_args(argv)
    try:
        if args.cmd == "pack":
            return _cmd_pack(args)
        return _cmd_vectors(args)
    except (OSError, ValueError) as exc:
        print("error: %s" % exc, file=sys.stderr)
        return 2


if __name__ == "__main__":
    sys.exit(main())
