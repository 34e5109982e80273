"""Constrained-random generator of legal ubiety-spectra programs, and of illegal programs that
differ from a legal one in one field of one word (specification sections 4, 7, 8 and 12).

A legal program passes the load-time validation of section 8 under the link mask of its
flavour and runs every frame of a case without a program error of the instruction-set
simulator (latency rules of section 4.4, reads of registers written in the frame, known
operands and accumulators, coefficient reads below the loaded count), stores every output-bank
address in every frame and executes at most a few thousand instructions.

Construction. The loop layout (none, one, two in sequence, nested to depth 2, counts 1 to
1,024) is drawn first. The instruction fields are then drawn in executed order, on the first
execution of each word, against an abstract machine state that follows the simulator's rules:
written registers (physical, through the rotating base), FU output registers with their
results in flight and moved, operand, accumulator and pointer state across all frames of the
case. Every later execution (loop iterations, later frames) replays the word and drops any
field that became illegal; the replay repeats until nothing is dropped. Output addresses that
some frame leaves unstored get immediate-address stores before END. The simulator then runs
the case and must report no error; a seed whose program fails that check is drawn again from
a derived seed (reported in RandProgram.attempts).

Flavours: "full" uses every link of the all-ones build, "trimmed" only the links present in a
given (trimmed) mask, so that it is legal on both builds. Rotation (section 4.10): RSZ 0, or a
region of 1, 2..8, 9..30, 31 or 32 registers with random steps below RSZ.
"""

import os
import random
import sys
from collections import Counter

if __package__ in (None, ""):
    sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import usp_image  # noqa: E402
import usp_isa as isa  # noqa: E402
import usp_iss  # noqa: E402

EXEC_MIN = 262  # L >= 270: a fetch judged good (last beat <= T + 256) ends before the next tick
EXEC_MAX = 4500
N_MAX = isa.IMEM_DEPTH
EPILOGUE_MAX = isa.FRAME_LEN
MAX_ATTEMPTS = 8

USES_B = (isa.ALU_ADD, isa.ALU_SUB, isa.ALU_ADDS, isa.ALU_SUBS)
USES_A = USES_B + (isa.ALU_SRA, isa.ALU_SLS, isa.ALU_SATN, isa.ALU_MOV, isa.ALU_ST)
ALU_OP_NAME = {v: k for k, v in isa.ALU_OP_NAMES.items()}
ERROR_CLASSES = ("LINK", "REG", "UNIT", "OP", "ROT", "WCONF", "LOOP", "END")
ERR_BY_NAME = {name: code for code, name in isa.ERR_NAMES.items()}


# ---------------------------------------------------------------- rotation support probes
def model_has_rotation():
    """True when the simulator and the packer know the rotating register region (4.10)."""
    return hasattr(usp_image, "rot_map") or "rsz" in _engine_params()


def _engine_params():
    code = usp_iss.Engine.__init__.__code__
    return code.co_varnames[:code.co_argcount]


def make_engine(words, coef0, coef1, rsz):
    if rsz:
        return usp_iss.Engine(words, coef0, coef1, rsz=rsz)
    return usp_iss.Engine(words, coef0, coef1)


def validate(words, mask, rsz=0):
    """(code, index) of the packer's validation under mask (and RSZ once the packer knows it)."""
    if "rsz" in usp_image.validate.__code__.co_varnames:
        return tuple(usp_image.validate(words, mask, rsz=rsz))
    if rsz:
        raise ValueError("the packer does not know RSZ yet")
    return tuple(usp_image.validate(words, mask))


# ---------------------------------------------------------------- links of a mask
class Links:
    """Present links of a mask: read ports per FU input, write ports per FU."""

    def __init__(self, mask):
        self.mask = mask
        self.rd_ports = [
            [p for p in range(isa.NRPORT) if (mask >> isa.read_link_bit(i, p + 1)) & 1]
            for i in range(isa.NFUIN)
        ]
        self.wr_ports = [
            [w for w in range(isa.NWPORT) if (mask >> isa.write_link_bit(w, f + 1)) & 1]
            for f in range(isa.NFU)
        ]


# ---------------------------------------------------------------- abstract machine state
class _Fu:
    """FU output register: results in flight (issue positions), the landed one, moved flag."""

    __slots__ = ("lat", "pending", "out_pos", "moved")

    def __init__(self, lat):
        self.lat = lat
        self.pending = []
        self.out_pos = None
        self.moved = False

    def frame(self):
        self.pending = []
        self.out_pos = None
        self.moved = False

    def land(self, pos):
        while self.pending and self.pending[0] + self.lat <= pos:
            self.out_pos = self.pending.pop(0)
            self.moved = False

    def movable(self):
        return self.out_pos is not None and not (self.pending and self.moved)


class _State:
    """What the simulator knows, without values: see the module docstring."""

    def __init__(self, ncoef, rsz):
        self.ncoef = ncoef
        self.rsz = rsz
        self.mac_a = [False, False]
        self.mac_b = [False, False]
        self.acc = [False, False]
        self.ptr = [0, 0]
        self.alu_a = False
        self.alu_b = False
        self.ld_ptr = 0
        self.st_ptr = 0
        self.fus = [_Fu(isa.MAC_LAT), _Fu(isa.MAC_LAT), _Fu(isa.ALU_LAT)]
        self.frame()

    def frame(self):
        self.written = set()
        self.recent = []
        self.stored = set()
        self.rrb = 0
        for fu in self.fus:
            fu.frame()

    def phys(self, code):
        return (code + self.rrb) % self.rsz if code < self.rsz else code

    def logical(self, reg):
        return (reg - self.rrb) % self.rsz if reg < self.rsz else reg


def _sequence(rows):
    """PCs in executed order through END (same loop semantics as the simulator)."""
    pc = 0
    stack = []
    while True:
        row = rows[pc]
        yield pc
        if row["seq"] == isa.SEQ_END:
            return
        if row["seq"] == isa.SEQ_LOOP:
            stack.append([pc + 1, row["end"], row["cnt"] + 1])
        nxt = pc + 1
        if stack and pc == stack[-1][1]:
            top = stack[-1]
            if top[2] > 1:
                top[2] -= 1
                nxt = top[0]
            else:
                stack.pop()
        pc = nxt


def count_exec(rows):
    return sum(1 for _ in _sequence(rows))


# ---------------------------------------------------------------- one instruction, one step
def _step(st, row, pos, stats=None):
    """Executes row at executed position pos on the abstract state; drops (zeroes) every field
    that breaks a rule in this execution. Returns the number of dropped fields."""
    dropped = 0
    for fu in st.fus:
        fu.land(pos)
    # reads (old register contents)
    for i, name in enumerate(isa.FU_INPUT_NAMES):
        code = row[name]
        if code and st.phys(row["ra%d" % (code - 1)]) not in st.written:
            row[name] = 0
            dropped += 1
    # moves of FU output registers
    moved = set()
    dsts = set()
    for w in range(isa.NWPORT):
        src = row["w%dsrc" % w]
        if not src:
            continue
        dst = row["w%ddst" % w]
        if not st.fus[src - 1].movable() or dst in dsts:
            row["w%dsrc" % w] = 0
            dropped += 1
            continue
        moved.add(src - 1)
        dsts.add(dst)
    for f in moved:
        st.fus[f].moved = True
    # operand registers
    fed = [row[name] != 0 for name in isa.FU_INPUT_NAMES]
    for m in range(isa.NMAC):
        st.mac_a[m] = st.mac_a[m] or fed[2 * m]
        st.mac_b[m] = st.mac_b[m] or fed[2 * m + 1]
    st.alu_a = st.alu_a or fed[isa.IN_ALU_A]
    st.alu_b = st.alu_b or fed[isa.IN_ALU_B]
    # MACs
    for m in range(isa.NMAC):
        pre = "m%d" % m
        acc = row[pre + "acc"]
        ptr_mode = row[pre + "ptr"]
        addr = row[pre + "imm"] if ptr_mode == isa.PTR_SET else st.ptr[m]
        if acc != isa.ACC_HOLD:
            if row[pre + "src"] == isa.MSRC_B:
                known = st.mac_a[m] and st.mac_b[m]
            else:
                known = st.mac_a[m] and addr < st.ncoef[m]
            if not known:
                row[pre + "acc"] = acc = isa.ACC_HOLD
                dropped += 1
            elif acc != isa.ACC_START and not st.acc[m]:
                row[pre + "acc"] = acc = isa.ACC_START
                dropped += 1
        if acc == isa.ACC_START:
            st.acc[m] = True
        if row[pre + "cap"] and not st.acc[m]:
            row[pre + "cap"] = 0
            dropped += 1
        if row[pre + "cap"]:
            st.fus[m].pending.append(pos)
        if ptr_mode == isa.PTR_INC:
            st.ptr[m] = (st.ptr[m] + 1) % isa.COEF_DEPTH
        elif ptr_mode == isa.PTR_SET:
            st.ptr[m] = (row[pre + "imm"] + 1) % isa.COEF_DEPTH
        if stats is not None:
            _mac_stats(stats, row, m, addr)
    # ALU
    op = row["aluop"]
    if (op in USES_A and not st.alu_a) or (op in USES_B and not st.alu_b):
        row["aluop"] = op = isa.ALU_NOP
        row["aluam"] = 0
        dropped += 1
    if op in (isa.ALU_LD, isa.ALU_ST):
        addr = row["aluimm"] & 0x1F
        ptr = st.ld_ptr if op == isa.ALU_LD else st.st_ptr
        if row["aluam"] == isa.AM_PINC:
            addr = ptr
            ptr = (ptr + 1) % isa.FRAME_LEN
        elif row["aluam"] == isa.AM_PSET:
            ptr = (addr + 1) % isa.FRAME_LEN
        if op == isa.ALU_LD:
            st.ld_ptr = ptr
        else:
            st.st_ptr = ptr
            st.stored.add(addr)
    if isa.ALU_ADD <= op <= isa.ALU_LD:
        st.fus[isa.FU_ALU].pending.append(pos)
    # write-port moves land at the end of D
    for w in range(isa.NWPORT):
        if row["w%dsrc" % w]:
            reg = st.phys(row["w%ddst" % w])
            st.written.add(reg)
            st.recent.append(reg)
    if len(st.recent) > 16:
        del st.recent[:-16]
    if stats is not None:
        _row_stats(stats, row, st)
    if st.rsz and row["rstep"]:
        st.rrb = (st.rrb + row["rstep"]) % st.rsz
    return dropped


def _mac_stats(stats, row, m, addr):
    pre = "m%d" % m
    acc = row[pre + "acc"]
    if acc != isa.ACC_HOLD:
        stats["mac_acc_%s" % ("", "START", "ADD", "SUB")[acc]] += 1
        if row[pre + "src"] == isa.MSRC_B:
            stats["mac_src_B"] += 1
        else:
            stats["mac_ptr_%s" % ("HOLD", "INC", "SET")[row[pre + "ptr"]]] += 1
            stats["mac_coef_addr_max"] = max(stats["mac_coef_addr_max"], addr)
    if row[pre + "cap"]:
        shift = row[pre + "sh"]
        stats["mac_cap"] += 1
        if shift not in (15, 20):
            stats["mac_cap_shift_other"] += 1
        stats["mac_cap_shift_%d" % shift] += 1


def _row_stats(stats, row, st):
    stats["exec"] += 1
    op = row["aluop"]
    stats["alu_%s" % ALU_OP_NAME[op]] += 1
    if op in (isa.ALU_LD, isa.ALU_ST):
        stats["alu_%s_%s" % (ALU_OP_NAME[op], ("IMM", "PINC", "PSET")[row["aluam"]])] += 1
    for i, name in enumerate(isa.FU_INPUT_NAMES):
        if row[name]:
            stats["rd_link_%s_p%d" % (name, row[name] - 1)] += 1
            stats["rd_port_%d" % (row[name] - 1)] += 1
    for w in range(isa.NWPORT):
        src = row["w%dsrc" % w]
        if src:
            stats["wr_link_w%d_%s" % (w, ("MAC0", "MAC1", "ALU")[src - 1])] += 1
    if row["seq"] == isa.SEQ_LOOP:
        stats["loop_count_%d" % (row["cnt"] + 1)] += 1
    if st.rsz and row["rstep"]:
        stats["rot_step"] += 1
        if st.rrb + row["rstep"] >= st.rsz:
            stats["rot_wrap"] += 1


# ---------------------------------------------------------------- random field proposals
def _empty_row():
    return {name: 0 for name in isa.FIELD_NAMES}


class _Proposer:
    """Draws the fields of a word on its first execution, legal against the current state."""

    def __init__(self, rng, links, style):
        self.rng = rng
        self.links = links
        self.style = style

    def _pick_reg(self, st):
        rng = self.rng
        if st.recent and rng.random() < 0.6:
            return rng.choice(st.recent[-6:])
        return rng.choice(sorted(st.written))

    def _feed(self, st, row, ports, fu_input):
        """Selects a read port for fu_input that reads a written register; True when fed."""
        rng = self.rng
        choices = self.links.rd_ports[fu_input]
        if not choices or not st.written:
            return False
        assigned = [p for p in choices if p in ports]
        free = [p for p in choices if p not in ports]
        if assigned and (not free or rng.random() < 0.35):
            port = rng.choice(assigned)
        elif free:
            port = rng.choice(free)
            ports[port] = st.logical(self._pick_reg(st))
            row["ra%d" % port] = ports[port]
        else:
            return False
        row[isa.FU_INPUT_NAMES[fu_input]] = port + 1
        return True

    def _imm16(self):
        rng = self.rng
        kind = rng.random()
        if kind < 0.15:
            return rng.choice((0x8000, 0x7FFF, 0xFFFF, 0x0000, 0x0001, 0x8001))
        if kind < 0.55:
            return rng.randint(-600, 600) & 0xFFFF
        return rng.randrange(1 << 16)

    def _shift(self):
        rng = self.rng
        if self.style["low_sat"]:
            return rng.randint(18, 31) if rng.random() < 0.9 else rng.randrange(32)
        kind = rng.random()
        if kind < 0.1:
            return rng.choice((0, 31))
        if kind < 0.35:
            return rng.randrange(32)
        return rng.randint(10, 26)

    def propose(self, st, row):
        rng = self.rng
        links = self.links
        ports = {}
        # ---- ALU
        a_feedable = bool(links.rd_ports[isa.IN_ALU_A]) and bool(st.written)
        b_feedable = bool(links.rd_ports[isa.IN_ALU_B]) and bool(st.written)
        a_avail = st.alu_a or a_feedable
        b_avail = st.alu_b or b_feedable
        weights = [(isa.ALU_NOP, 4), (isa.ALU_LD, 16), (isa.ALU_LDI, 8)]
        if a_avail:
            weights += [(isa.ALU_ST, 16), (isa.ALU_MOV, 4), (isa.ALU_SRA, 5), (isa.ALU_SLS, 6),
                        (isa.ALU_SATN, 6)]
            if b_avail:
                weights += [(isa.ALU_ADD, 5), (isa.ALU_SUB, 5), (isa.ALU_ADDS, 6),
                            (isa.ALU_SUBS, 6)]
        op = _weighted(rng, weights)
        row["aluop"] = op
        if op in USES_A and (not st.alu_a or rng.random() < 0.85):
            self._feed(st, row, ports, isa.IN_ALU_A)
        elif rng.random() < 0.15:
            self._feed(st, row, ports, isa.IN_ALU_A)
        if op in USES_B and (not st.alu_b or rng.random() < 0.8):
            self._feed(st, row, ports, isa.IN_ALU_B)
        elif rng.random() < 0.15:
            self._feed(st, row, ports, isa.IN_ALU_B)
        if op in (isa.ALU_LD, isa.ALU_ST):
            row["aluam"] = _weighted(rng, [(isa.AM_IMM, 3), (isa.AM_PINC, 5), (isa.AM_PSET, 2)])
            row["aluimm"] = rng.randrange(1 << 16)
        elif op == isa.ALU_LDI:
            row["aluimm"] = self._imm16()
        else:
            row["aluimm"] = rng.randrange(1 << 16)
            if self.style["low_sat"] and op == isa.ALU_SLS:
                row["aluimm"] = (row["aluimm"] & ~0xF) | rng.randint(0, 2)
            elif self.style["low_sat"] and op == isa.ALU_SATN:
                row["aluimm"] = (row["aluimm"] & ~0xF) | rng.randint(12, 15)
        # ---- MACs
        for m in range(isa.NMAC):
            self._propose_mac(st, row, ports, m)
        # ---- moves
        used = set()
        dsts = set()
        order = list(range(isa.NFU))
        rng.shuffle(order)
        for f in order:
            fu = st.fus[f]
            if not fu.movable():
                continue
            chance = 0.12 if fu.moved else 0.85
            for _ in range(2 if rng.random() < 0.15 else 1):
                if rng.random() >= chance:
                    break
                wports = [w for w in links.wr_ports[f] if w not in used]
                if not wports:
                    break
                w = rng.choice(wports)
                dst = self._pick_dst(st, dsts)
                used.add(w)
                dsts.add(dst)
                row["w%dsrc" % w] = f + 1
                row["w%ddst" % w] = dst
        for w in range(isa.NWPORT):
            if w not in used:
                row["w%ddst" % w] = rng.randrange(isa.NREG)
        for p in range(isa.NRPORT):
            if p not in ports:
                row["ra%d" % p] = rng.randrange(isa.NREG)
        if st.rsz > 1 and rng.random() < self.style["rot_p"]:
            row["rstep"] = rng.randint(1, st.rsz - 1)
        if row["seq"] != isa.SEQ_LOOP:
            # count and end act only in a LOOP word
            row["cnt"] = rng.randrange(isa.LOOP_CNT_MAX)
            row["end"] = rng.randrange(isa.IMEM_DEPTH)
        return row

    def _pick_dst(self, st, taken):
        rng = self.rng
        unwritten = [r for r in range(isa.NREG) if r not in st.written]
        for _ in range(64):
            if unwritten and rng.random() < 0.5:
                reg = rng.choice(unwritten)
            else:
                reg = rng.randrange(isa.NREG)
            code = st.logical(reg)
            if code not in taken:
                return code
        return next(c for c in range(isa.NREG) if c not in taken)

    def _propose_mac(self, st, row, ports, m):
        rng = self.rng
        links = self.links
        pre = "m%d" % m
        in_a = 2 * m
        in_b = 2 * m + 1
        a_avail = st.mac_a[m] or (bool(links.rd_ports[in_a]) and bool(st.written))
        b_avail = st.mac_b[m] or (bool(links.rd_ports[in_b]) and bool(st.written))
        ncoef = st.ncoef[m]
        if st.acc[m]:
            acc = _weighted(rng, [(isa.ACC_HOLD, 30), (isa.ACC_START, 12), (isa.ACC_ADD, 40),
                                  (isa.ACC_SUB, 18)])
        else:
            acc = _weighted(rng, [(isa.ACC_HOLD, 55), (isa.ACC_START, 45)])
        src = isa.MSRC_COEF
        ptr_mode = _weighted(rng, [(isa.PTR_HOLD, 5), (isa.PTR_INC, 3), (isa.PTR_SET, 2)])
        imm = rng.randrange(isa.COEF_DEPTH)
        if acc != isa.ACC_HOLD and not a_avail:
            acc = isa.ACC_HOLD
        if acc != isa.ACC_HOLD:
            use_b = b_avail and (ncoef == 0 or rng.random() < self.style["src_b_p"])
            if use_b:
                src = isa.MSRC_B
            elif ncoef == 0:
                acc = isa.ACC_HOLD
            else:
                options = [isa.PTR_SET]
                if st.ptr[m] < ncoef:
                    options += [isa.PTR_INC, isa.PTR_INC, isa.PTR_HOLD]
                ptr_mode = rng.choice(options)
                if ptr_mode == isa.PTR_SET:
                    imm = rng.randrange(ncoef)
        if acc != isa.ACC_HOLD:
            if not st.mac_a[m] or rng.random() < 0.75:
                self._feed(st, row, ports, in_a)
            if src == isa.MSRC_B and (not st.mac_b[m] or rng.random() < 0.6):
                self._feed(st, row, ports, in_b)
        elif rng.random() < 0.1:
            self._feed(st, row, ports, in_a if rng.random() < 0.5 else in_b)
        acc_after = st.acc[m] or acc == isa.ACC_START
        row[pre + "acc"] = acc
        row[pre + "src"] = src if acc != isa.ACC_HOLD else rng.randrange(2)
        row[pre + "ptr"] = ptr_mode
        row[pre + "imm"] = imm
        row[pre + "cap"] = int(acc_after and rng.random() < self.style["cap_p"])
        row[pre + "sh"] = self._shift()


def _weighted(rng, pairs):
    total = sum(w for _, w in pairs)
    pick = rng.random() * total
    for value, weight in pairs:
        pick -= weight
        if pick < 0:
            return value
    return pairs[-1][0]


# ---------------------------------------------------------------- loop layouts
def _layout(rng, n_max):
    """Draws (n_main, loops): loops as (LOOP index, end, count); END at n_main - 1."""
    for _ in range(1000):
        kind = _weighted(rng, [("flat", 1), ("one", 3), ("two", 2), ("nested", 4),
                               ("nested2", 2), ("count1024", 2)])
        loops = []
        pos = 0

        def seg(low, high):
            return rng.randint(low, high)

        def count(fit):
            return _weighted(rng, [(1, 2), (2, 2), (rng.randint(3, 40), 4),
                                   (rng.randint(41, 300), 1), (fit, 2)])

        if kind == "flat":
            n_main = rng.randint(EXEC_MIN, min(n_max, 420))
        elif kind in ("one", "two", "count1024"):
            nloops = 2 if kind == "two" else 1
            pos = seg(0, 1) if rng.random() < 0.3 else seg(0, 30)
            for _k in range(nloops):
                body = seg(3, 4) if kind == "count1024" or rng.random() < 0.25 else seg(3, 60)
                if kind == "count1024":
                    cnt = 1024
                else:
                    cnt = count(max(1, min(isa.LOOP_CNT_MAX, (EXEC_MAX // 2) // body)))
                    if cnt == 1 and rng.random() < 0.5:
                        body = seg(100, 250)
                loops.append((pos, pos + body, cnt))
                pos += body + 1 + (seg(0, 2) if rng.random() < 0.4 else seg(0, 30))
            n_main = pos + 1 if rng.random() < 0.3 else pos + seg(1, 30)
            if rng.random() < 0.2:
                # last loop ends right before END
                start, _end, cnt = loops[-1]
                n_main = loops[-1][1] + 2
        else:
            pos = seg(0, 1) if rng.random() < 0.3 else seg(0, 20)
            outer = pos
            pos += 1
            inner_n = 2 if kind == "nested2" else 1
            inners = []
            for _k in range(inner_n):
                pos += 0 if rng.random() < 0.3 else seg(0, 12)
                body = seg(3, 4) if rng.random() < 0.3 else seg(3, 30)
                inners.append((pos, pos + body))
                pos += body + 1
            pos += 0 if rng.random() < 0.3 else seg(0, 10)
            outer_end = pos  # at least one word after the last inner end
            inner_cnts = []
            for start, end in inners:
                inner_cnts.append(count(max(1, min(isa.LOOP_CNT_MAX, 300 // (end - start)))))
            per_iter = outer_end - outer
            for (start, end), cnt in zip(inners, inner_cnts):
                per_iter += (cnt - 1) * (end - start)
            fit = max(1, min(isa.LOOP_CNT_MAX, EXEC_MAX // max(1, per_iter) - 1))
            if rng.random() < 0.15 and inner_n == 1:
                inner_cnts = [1024]
                fit = 1
            outer_cnt = count(fit) if fit > 1 else 1
            loops.append((outer, outer_end, outer_cnt))
            for (start, end), cnt in zip(inners, inner_cnts):
                loops.append((start, end, cnt))
            pos = outer_end + 1
            n_main = pos + 1 if rng.random() < 0.3 else pos + seg(1, 30)
        if n_main > n_max:
            continue
        rows = [_empty_row() for _ in range(n_main)]
        for start, end, cnt in loops:
            rows[start]["seq"] = isa.SEQ_LOOP
            rows[start]["end"] = end
            rows[start]["cnt"] = cnt - 1
        rows[-1]["seq"] = isa.SEQ_END
        if any(end > n_main - 2 for _s, end, _c in loops):
            continue
        if validate([usp_image.encode(r) for r in rows], isa.LINK_MASK_ALL) != (0, 0):
            continue
        n_exec = count_exec(rows)
        if EXEC_MIN <= n_exec <= EXEC_MAX:
            return kind, rows
    raise RuntimeError("no loop layout within the executed-count bounds")


# ---------------------------------------------------------------- programs
class RandProgram:
    """A legal random program: words, coefficient tables, RSZ, flavour, figures."""

    def __init__(self, seed, flavour, mask, rows, coef0, coef1, rsz, layout, n_frames):
        self.seed = seed
        self.flavour = flavour
        self.mask = mask
        self.rows = rows
        self.words = [usp_image.encode(r) for r in rows]
        self.coef0 = coef0
        self.coef1 = coef1
        self.rsz = rsz
        self.layout = layout
        self.n_frames = n_frames
        self.n_exec = count_exec(rows)
        self.L = self.n_exec + isa.L_OVERHEAD
        self.stats = Counter()
        self.attempts = 1
        self.epilogue = 0

    def describe(self):
        s = self.stats
        return ("%s N=%d n_exec=%d L=%d layout=%s rsz=%d coefs=%d/%d epilogue=%d attempts=%d"
                % (self.flavour, len(self.words), self.n_exec, self.L, self.layout, self.rsz,
                   len(self.coef0), len(self.coef1), self.epilogue, self.attempts)
                + " alu_ops=%d links=%d" % (
                    sum(1 for k in s if k.startswith("alu_") and "_" not in k[4:]),
                    sum(1 for k in s if k.startswith(("rd_link_", "wr_link_")))))


def _coef_table(rng, count):
    kind = rng.random()
    out = []
    for _ in range(count):
        pick = rng.random()
        if kind < 0.3 and pick < 0.2:
            out.append(rng.choice((-32768, 32767, -1, 0, 1)))
        elif pick < 0.5:
            out.append(rng.randint(-2000, 2000))
        else:
            out.append(rng.randint(-32768, 32767))
    return out


def _coef_count(rng):
    return _weighted(rng, [(isa.COEF_DEPTH, 5), (rng.randint(1, isa.COEF_DEPTH - 1), 3),
                           (rng.randint(1, 40), 1), (0, 1)])


def _rsz_choice(rng):
    """A region class: 1 (no step is legal), small, middle, 31, the whole file."""
    return _weighted(rng, [(1, 1), (rng.randint(2, 8), 3), (rng.randint(9, 30), 3), (31, 1),
                           (isa.RSZ_MAX, 2)])


def _run_all(rows, ncoef, rsz, n_frames, proposer=None, generated=None):
    """One pass over every frame; returns (dropped fields, per-frame stored sets, state,
    written registers and base before END, statistics)."""
    st = _State(ncoef, rsz)
    dropped = 0
    stored = []
    end_written = None
    end_rrb = 0
    stats = Counter()
    for _frame in range(n_frames):
        st.frame()
        for pos, pc in enumerate(_sequence(rows)):
            row = rows[pc]
            if rows[pc]["seq"] == isa.SEQ_END:
                written_now = set(st.written)
                end_written = written_now if end_written is None else end_written & written_now
                end_rrb = st.rrb
            if generated is not None and not generated[pc]:
                for fu in st.fus:
                    fu.land(pos)
                proposer.propose(st, row)
                generated[pc] = True
            dropped += _step(st, row, pos, stats)
        stored.append(set(st.stored))
    return dropped, stored, end_written or set(), end_rrb, stats


def _fixpoint(rows, ncoef, rsz, n_frames):
    for _ in range(50):
        result = _run_all(rows, ncoef, rsz, n_frames)
        if result[0] == 0:
            return result
    raise RuntimeError("field dropping did not settle")


def _epilogue_rows(rng, links, missing, written, rrb, rsz):
    """Immediate-address stores of written registers, one per missing output address."""
    rows = []
    ports = links.rd_ports[isa.IN_ALU_A]
    for addr in missing:
        row = _empty_row()
        port = rng.choice(ports)
        reg = rng.choice(sorted(written))
        code = (reg - rrb) % rsz if rsz and reg < rsz else reg
        for p in range(isa.NRPORT):
            row["ra%d" % p] = code if p == port else rng.randrange(isa.NREG)
        row["alua"] = port + 1
        row["aluop"] = isa.ALU_ST
        row["aluam"] = isa.AM_IMM
        row["aluimm"] = (rng.randrange(1 << 11) << 5) | addr
        row["cnt"] = rng.randrange(isa.LOOP_CNT_MAX)
        row["end"] = rng.randrange(isa.IMEM_DEPTH)
        for w in range(isa.NWPORT):
            row["w%ddst" % w] = rng.randrange(isa.NREG)
        rows.append(row)
    return rows


def _style(rng, flavour):
    return {
        "rot_p": rng.choice((0.05, 0.2, 0.5)),
        "src_b_p": 0.0 if flavour == "trimmed" else rng.choice((0.2, 0.4, 0.7)),
        "cap_p": rng.choice((0.15, 0.3, 0.5)),
        # fewer saturating shifts, so that saturation depends on the frame data
        "low_sat": rng.random() < 0.5,
    }


def _try_generate(seed, flavour, mask, n_frames, frames, rotation):
    rng = random.Random(seed)
    links = Links(mask)
    layout, rows = _layout(rng, N_MAX - EPILOGUE_MAX)
    ncoef = [_coef_count(rng), _coef_count(rng)]
    coef0 = _coef_table(rng, ncoef[0])
    coef1 = _coef_table(rng, ncoef[1])
    if rotation is True:
        rsz = _rsz_choice(rng)
    else:
        rsz = int(rotation or 0)
    proposer = _Proposer(rng, links, _style(rng, flavour))
    generated = [False] * len(rows)
    _run_all(rows, ncoef, rsz, n_frames, proposer, generated)
    _dropped, stored, written, rrb, _stats = _fixpoint(rows, ncoef, rsz, n_frames)
    missing = sorted(set(range(isa.FRAME_LEN)) - set.intersection(*stored))
    rng.shuffle(missing)
    if missing:
        if not written:
            raise RuntimeError("no register written before END")
        rows[-1:-1] = _epilogue_rows(rng, links, missing, written, rrb, rsz)
        _dropped, stored, written, rrb, _stats = _fixpoint(rows, ncoef, rsz, n_frames)
        if any(len(s) != isa.FRAME_LEN for s in stored):
            raise RuntimeError("stores do not cover the output bank")
    prog = RandProgram(seed, flavour, mask, rows, coef0, coef1, rsz, layout, n_frames)
    prog.epilogue = len(missing)
    prog.stats = _run_all(rows, ncoef, rsz, 1)[4]
    check = validate(prog.words, mask, rsz)
    if check != (0, 0):
        raise RuntimeError("generated program fails validation: %s" % (check,))
    if not EXEC_MIN <= prog.n_exec <= EXEC_MAX:
        raise RuntimeError("executed count %d out of bounds" % prog.n_exec)
    confirm(prog, frames)
    return prog


def confirm(prog, frames):
    """Runs the simulator over the frames; raises on any program error. Returns the results."""
    engine = make_engine(prog.words, prog.coef0, prog.coef1, prog.rsz)
    if engine.static_L() != prog.L:
        raise RuntimeError("static L %d, generator %d" % (engine.static_L(), prog.L))
    results = []
    for n, frame in enumerate(frames):
        result = engine.run_frame(list(frame))
        if result.errors:
            raise RuntimeError("frame %d: simulator reports %s" % (n, result.errors[:5]))
        if result.L != prog.L or not all(result.stored):
            raise RuntimeError("frame %d: L %d or stores incomplete" % (n, result.L))
        results.append(result)
    return results


def random_frames(rng, count):
    """Input frames: full-scale noise, small noise, extremes, zeros, impulses."""
    out = []
    for _ in range(count):
        kind = rng.random()
        if kind < 0.4:
            frame = [rng.randint(-32768, 32767) for _ in range(isa.FRAME_LEN)]
        elif kind < 0.7:
            frame = [rng.randint(-300, 300) for _ in range(isa.FRAME_LEN)]
        elif kind < 0.8:
            frame = [rng.choice((-32768, 32767)) for _ in range(isa.FRAME_LEN)]
        elif kind < 0.9:
            frame = [rng.choice((-32768, 32767, 0, -1, 1)) for _ in range(isa.FRAME_LEN)]
        else:
            frame = [0] * isa.FRAME_LEN
            for _k in range(rng.randint(1, 4)):
                frame[rng.randrange(isa.FRAME_LEN)] = rng.choice((-32768, 32767, 12345))
        out.append(frame)
    return out


def generate(seed, flavour, trimmed_mask, n_frames=6, rotation=None, frames=None):
    """A legal program of the flavour ("full": all links, "trimmed": links of trimmed_mask).
    rotation: False (RSZ 0), True (a random region class), an RSZ value, or None (True when
    the model knows rotation). frames (n_frames lists of 32 samples) are the case's input
    frames the simulator checks the program on; random when None."""
    if flavour not in ("full", "trimmed"):
        raise ValueError("flavour is full or trimmed")
    if rotation is None:
        rotation = model_has_rotation()
    if rotation is not False and rotation != 0 and not model_has_rotation():
        raise ValueError("the model does not know the rotating register region")
    mask = isa.LINK_MASK_ALL if flavour == "full" else trimmed_mask
    if frames is None:
        frames = random_frames(random.Random(seed ^ 0x5A5A), n_frames)
    last = None
    for attempt in range(MAX_ATTEMPTS):
        try:
            prog = _try_generate(seed * 1000 + attempt, flavour, mask, n_frames, frames,
                                 rotation)
        except RuntimeError as exc:
            last = exc
            continue
        prog.seed = seed
        prog.attempts = attempt + 1
        return prog
    raise RuntimeError("seed %d: no legal program in %d attempts: %s" % (seed, MAX_ATTEMPTS,
                                                                        last))


# ---------------------------------------------------------------- illegal mutations
def _mutations(rng, prog, err_class, trimmed_mask):
    """Candidate (index, field, value) mutations of the class: the kinds of the class in random
    order, the candidates of each kind in random order."""
    rows = prog.rows
    n = len(rows)
    kinds = {}

    def add(kind, j, name, value):
        kinds.setdefault(kind, []).append((j, name, value))

    for j, row in enumerate(rows):
        if err_class == "REG":
            for p in range(isa.NRPORT):
                add("ra", j, "ra%d" % p, rng.randint(isa.NREG, 63))
            for w in range(isa.NWPORT):
                add("wdst", j, "w%ddst" % w, rng.randint(isa.NREG, 63))
        elif err_class == "UNIT":
            for name in isa.FU_INPUT_NAMES:
                add("sel", j, name, rng.randint(5, 7))
            for w in range(isa.NWPORT):
                add("wsrc", j, "w%dsrc" % w, rng.randint(4, 7))
        elif err_class == "LINK":
            for i, name in enumerate(isa.FU_INPUT_NAMES):
                for code in range(1, isa.SEL_MAX + 1):
                    if not (trimmed_mask >> isa.read_link_bit(i, code)) & 1:
                        add("read", j, name, code)
            for w in range(isa.NWPORT):
                for code in range(1, isa.WSRC_ALU + 1):
                    if not (trimmed_mask >> isa.write_link_bit(w, code)) & 1:
                        add("write", j, "w%dsrc" % w, code)
        elif err_class == "OP":
            add("ptr", j, "m%dptr" % rng.randrange(2), 3)
            add("aluop", j, "aluop", rng.randint(12, 15))
            add("am3", j, "aluam", 3)
            add("seq3", j, "seq", 3)
            add("rsvd", j, "rsvd", 1)
            if row["aluop"] not in (isa.ALU_LD, isa.ALU_ST):
                add("am_op", j, "aluam", rng.randint(1, 2))
        elif err_class == "ROT":
            if prog.rsz == 0:
                add("no_region", j, "rstep", rng.randint(1, 31))
            elif prog.rsz <= 31:
                add("step_ge_rsz", j, "rstep", rng.randint(prog.rsz, 31))
        elif err_class == "WCONF":
            active = [w for w in range(isa.NWPORT) if row["w%dsrc" % w]]
            for w in active:
                for other in active:
                    if other != w:
                        add("dst", j, "w%ddst" % w, row["w%ddst" % other])
            for w in range(isa.NWPORT):
                if not row["w%dsrc" % w] and any(
                        row["w%ddst" % o] == row["w%ddst" % w] for o in active):
                    for code in range(1, isa.WSRC_ALU + 1):
                        add("src", j, "w%dsrc" % w, code)
        elif err_class == "LOOP":
            if row["seq"] == isa.SEQ_LOOP:
                add("short", j, "end", rng.randint(max(0, j - 5), j + 2))
                add("past_end", j, "end", rng.randint(n - 1, min(511, n + 40)))
                add("outer_end", j, "end", row["end"] + rng.randint(1, 40))
            elif row["seq"] == isa.SEQ_NOP and j < n - 1:
                add("nop_to_loop", j, "seq", isa.SEQ_LOOP)
        elif err_class == "END":
            if j < n - 1:
                add("early", j, "seq", isa.SEQ_END)
            else:
                add("missing", j, "seq", isa.SEQ_NOP)
    order = sorted(kinds)
    rng.shuffle(order)
    cands = []
    for kind in order:
        group = kinds[kind]
        rng.shuffle(group)
        cands += group
    return cands


class BadProgram:
    """A legal program with one field of one word changed; expected load result per mask."""

    def __init__(self, base, err_class, index, field, value, words, expect):
        self.base = base
        self.err_class = err_class
        self.index = index
        self.field = field
        self.value = value
        self.words = words
        self.expect = expect  # {"trimmed": (code, index), "full": (code, index)}

    def describe(self):
        return "%s at %d: %s %d -> %d, trimmed %s full %s" % (
            self.err_class, self.index, self.field, self.base.rows[self.index][self.field],
            self.value, self.expect["trimmed"], self.expect["full"])


def mutate(prog, err_class, trimmed_mask, seed, frames=None):
    """One-field illegal variant of a legal trimmed-flavour program. For LINK the field names a
    link absent in trimmed_mask: the image fails with LINK on the trimmed build and must run,
    free of program errors, on the all-ones build (checked on frames)."""
    if err_class not in ERROR_CLASSES:
        raise ValueError("unknown error class %s" % err_class)
    rng = random.Random(seed)
    want = ERR_BY_NAME[err_class]
    for j, name, value in _mutations(rng, prog, err_class, trimmed_mask):
        if value >= (1 << isa.FIELDS[name][1]):
            continue
        row = dict(prog.rows[j])
        row[name] = value
        words = list(prog.words)
        words[j] = usp_image.encode(row)
        expect = {"trimmed": validate(words, trimmed_mask, prog.rsz),
                  "full": validate(words, isa.LINK_MASK_ALL, prog.rsz)}
        if err_class == "LINK":
            if expect["trimmed"] != (want, j) or expect["full"] != (0, 0):
                continue
            if frames is not None:
                variant = RandProgram(prog.seed, "full", isa.LINK_MASK_ALL,
                                      [dict(r) for r in prog.rows], prog.coef0, prog.coef1,
                                      prog.rsz, prog.layout, prog.n_frames)
                variant.rows[j] = row
                variant.words = words
                try:
                    confirm(variant, frames)
                except RuntimeError:
                    continue
        elif expect["trimmed"] != (want, j) or expect["full"] != (want, j):
            continue
        return BadProgram(prog, err_class, j, name, value, words, expect)
    raise RuntimeError("no %s mutation of seed %d" % (err_class, prog.seed))
