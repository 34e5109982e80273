"""ubiety-spectra bit-true, cycle-accurate instruction-set simulator (specification 4.2-4.10).

The exposed pipeline is simulated cycle by cycle: stage D (register reads, write-port moves,
operand capture, pointer updates, coefficient address), MAC E1 (coefficient register), E2
(product), E3 (accumulator), E4 (capture), ALU E1 (result, LD, ST). A move therefore gets
exactly the value the hardware moves, old or new.

Rotating region (4.10): the register file is kept physical. The engine's RSZ comes from the
image header; RRB is cleared at the start of every frame, every register code q < RSZ of an
instruction (read addresses and write destinations alike) names physical (q + RRB) mod RSZ,
and the instruction's rot.step advances RRB after its own reads and moves. An image whose RSZ
is over 32 fails validation (HEADER) and is simulated with a region of 32.

Unknown state (registers, operand, product, accumulator and output registers, bank entries
never written) is None. A use of it is reported in FrameResult.errors; it propagates as None
through arithmetic, and a store of it writes 0.

Program errors reported per frame:
* a read of a physical register not written earlier in the same frame, whatever logical
  name reaches it;
* a move of an FU output that holds no result of this frame, or that is moved again while a
  newer result of that FU is still in flight (issued fewer than 5 (MAC capture) or 2 (ALU
  result) instructions earlier, spec 4.4) -- the move meant the newer result;
* a use of an unknown operand, accumulator or coefficient;
* a coefficient read at an address >= the loaded coefficient count;
* a store of an unknown value; fewer than 32 distinct output locations stored;
* more executed instructions than max_exec, or a PC that leaves the program;
* a program that fails validation (spec 8, all-ones link mask), reported in every frame.

Output banks: the hardware alternates the two output compute banks frame by frame (frame k
writes bank k mod 2). Both are modelled; FrameResult.out is the bank written by this frame as
the hardware would drain it: locations not stored this frame keep the older content of that
bank (None if that bank location was never written). FrameResult.stored marks the locations
stored in this frame.
"""

import os
import sys

if __package__ in (None, ""):
    sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import usp_image  # noqa: E402
import usp_isa as isa  # noqa: E402

_MASK40 = (1 << isa.ACC_W) - 1
_MAX_ERRORS = 200
_EMPTY_PIPE = [None, None, None, None]


def _captures_in_flight(pipe):
    """A capture issued 1..4 instructions ago has not reached the output register yet."""
    for stage in pipe:
        if stage is not None and stage[4]:
            return True
    return False


def sext(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def wrap16(value):
    return sext(value, 16)


def sat16(value):
    """(clamped value, clamped?) for a signed 16-bit result."""
    if value > 0x7FFF:
        return 0x7FFF, True
    if value < -0x8000:
        return -0x8000, True
    return value, False


class FrameResult:
    """Result of one frame: see the module docstring for out/stored/errors."""

    __slots__ = ("out", "sat", "n_exec", "L", "errors", "stored", "bank")

    def __init__(self, out, sat, n_exec, errors, stored, bank):
        self.out = out
        self.sat = sat
        self.n_exec = n_exec
        self.L = n_exec + isa.L_OVERHEAD
        self.errors = errors
        self.stored = stored
        self.bank = bank

    def __repr__(self):
        return "FrameResult(n_exec=%d, L=%d, sat=%s, errors=%d)" % (
            self.n_exec, self.L, self.sat, len(self.errors))


class _Instr:
    """Pre-decoded instruction fields."""

    __slots__ = ("ra", "sel", "wsrc", "wdst", "mac", "aluop", "aluam", "aluimm", "seq", "cnt",
                 "end", "rstep", "word")

    def __init__(self, word):
        f = usp_image.decode(word)
        self.word = word
        self.ra = [f["ra%d" % p] for p in range(isa.NRPORT)]
        self.sel = [f[name] for name in isa.FU_INPUT_NAMES]
        self.wsrc = [f["w%dsrc" % w] for w in range(isa.NWPORT)]
        self.wdst = [f["w%ddst" % w] for w in range(isa.NWPORT)]
        self.mac = [(f["m%dacc" % m], f["m%dsrc" % m], f["m%dptr" % m], f["m%dcap" % m],
                     f["m%dsh" % m], f["m%dimm" % m]) for m in range(2)]
        self.aluop = f["aluop"]
        self.aluam = f["aluam"]
        self.aluimm = f["aluimm"]
        self.seq = f["seq"]
        self.cnt = f["cnt"]
        self.end = f["end"]
        self.rstep = f["rstep"]


class _Mac:
    __slots__ = ("a", "b", "a_e2", "b_e2", "ram_q", "coef", "prod", "acc", "out", "ptr", "pipe")

    def __init__(self):
        self.a = None  # operand register A (a_e1)
        self.b = None
        self.a_e2 = None
        self.b_e2 = None
        self.ram_q = None  # coefficient RAM output, held until the next read
        self.coef = None  # coefficient register
        self.prod = None
        self.acc = None  # signed 40-bit
        self.out = None
        self.ptr = 0  # reset to 0
        # control of the instructions in E1..E4: (pos, pc, acc, src, cap, shift) or None
        self.pipe = [None, None, None, None]


class _Log:
    def __init__(self):
        self.items = []
        self.dropped = 0

    def add(self, pos, pc, text):
        if len(self.items) < _MAX_ERRORS:
            self.items.append("exec %d pc %d: %s" % (pos, pc, text))
        else:
            self.dropped += 1

    def note(self, text):
        self.items.append(text)

    def result(self):
        if self.dropped:
            return self.items + ["... %d more errors" % self.dropped]
        return list(self.items)


class Engine:
    """Architectural state of the engine, persistent across frames. rsz is the RSZ of the
    image header (0: no rotation); rf is indexed by physical register."""

    def __init__(self, instr_words, coef0, coef1, rsz=0, max_exec=1 << 21):
        self.words = list(instr_words)
        self.prog = [_Instr(w) for w in self.words]
        self.coefs = [[wrap16(c) for c in coef0], [wrap16(c) for c in coef1]]
        self.max_exec = max_exec
        if not 0 <= rsz < (1 << isa.HDR_RSZ_W):
            raise ValueError("RSZ %d does not fit the header field" % rsz)
        self.rsz = rsz
        self.region = min(rsz, isa.RSZ_MAX)
        self.rrb = 0
        self.load_error = usp_image.validate(self.words, isa.LINK_MASK_ALL, rsz)
        self.rf = [None] * isa.NREG
        self.macs = [_Mac(), _Mac()]
        self.alu_a = None
        self.alu_b = None
        self.alu_out = None
        self.ld_ptr = 0
        self.st_ptr = 0
        self.obanks = [[None] * isa.FRAME_LEN, [None] * isa.FRAME_LEN]
        self.frame_count = 0
        self.keep_trace = False  # when set, run_frame records the executed PCs in last_trace
        self.last_trace = []  # and the RRB each executed instruction saw in last_rrb
        self.last_rrb = []

    def physical(self, code, rrb):
        """Physical register of register code code under base rrb."""
        if code < self.region:
            return (code + rrb) % self.region
        return code

    # ------------------------------------------------------------ sequencer
    def _sequence(self, log, n_exec_box):
        """Yield the PC of each executed instruction, in order, through END."""
        prog = self.prog
        pc = 0
        stack = []  # [first body address, end, remaining iterations]
        while True:
            if not 0 <= pc < len(prog):
                log.note("PC %d left the program (no END reached)" % pc)
                return
            if n_exec_box[0] >= self.max_exec:
                log.note("executed instruction count exceeds %d" % self.max_exec)
                return
            instr = prog[pc]
            n_exec_box[0] += 1
            yield pc
            if instr.seq == isa.SEQ_END:
                return
            if instr.seq == isa.SEQ_LOOP:
                if len(stack) >= isa.LOOP_DEPTH:
                    log.note("loop nesting deeper than %d at pc %d" % (isa.LOOP_DEPTH, pc))
                stack.append([pc + 1, instr.end, instr.cnt + 1])
            nxt = pc + 1
            if stack and pc == stack[-1][1]:
                top = stack[-1]
                if top[2] > 1:
                    top[2] -= 1
                    nxt = top[0]
                else:
                    stack.pop()
            pc = nxt

    def static_L(self):
        """n_exec + 8 from the loop structure, without running."""
        prog = self.prog

        def span(pc, stop, depth):
            total = 0
            while pc <= stop and pc < len(prog):
                instr = prog[pc]
                if instr.seq == isa.SEQ_END:
                    return total + 1, True
                if instr.seq == isa.SEQ_LOOP and depth < 8:
                    body, ended = span(pc + 1, instr.end, depth + 1)
                    total += 1 + (instr.cnt + 1) * body
                    if ended:
                        return total, True
                    pc = instr.end + 1
                else:
                    total += 1
                    pc += 1
            return total, False

        n_exec, _ = span(0, len(prog) - 1, 0)
        return n_exec + isa.L_OVERHEAD

    # ------------------------------------------------------------ one frame
    def run_frame(self, in_frame, in_bad=False):
        if len(in_frame) != isa.FRAME_LEN:
            raise ValueError("a frame has %d samples" % isa.FRAME_LEN)
        in_bank = [wrap16(v) for v in in_frame]
        log = _Log()
        if self.load_error[0] != isa.ERR_NONE:
            log.note("program fails validation: %s at instruction %d" % (
                isa.ERR_NAMES.get(self.load_error[0], "?"), self.load_error[1]))
        bank_index = self.frame_count % 2
        obank = self.obanks[bank_index]
        self.frame_count += 1
        stored = [False] * isa.FRAME_LEN
        written = [False] * isa.NREG
        rf = self.rf
        macs = self.macs
        coefs = self.coefs
        prog = self.prog
        # per FU output register: frame position of the result it holds (None: not of this
        # frame) and whether it was moved already
        out_pos = [None, None, None]
        out_moved = [False, False, False]
        alu_pipe = None  # (pos, pc, op, addr, imm) of the instruction in ALU E1
        sat = False
        n_exec_box = [0]
        seq = self._sequence(log, n_exec_box)
        pos = -1
        seq_done = False
        trace = self.last_trace = []
        rrb_trace = self.last_rrb = []
        self.rrb = rrb = 0  # cleared at every frame start
        region = self.region
        while True:
            pc = None
            if not seq_done:
                pc = next(seq, None)
                if pc is None:
                    seq_done = True
                else:
                    pos += 1
                    if self.keep_trace:
                        trace.append(pc)
                        rrb_trace.append(rrb)
            if pc is None and alu_pipe is None and macs[0].pipe == _EMPTY_PIPE and \
                    macs[1].pipe == _EMPTY_PIPE:
                break
            instr = prog[pc] if pc is not None else None

            # ---- stage D, read phase: register reads and write-port sources (old values)
            operand = [None] * isa.NFUIN
            moves = []
            if instr is not None:
                port_val = {}
                for fu_input in range(isa.NFUIN):
                    code = instr.sel[fu_input]
                    if code == isa.SEL_NONE:
                        continue
                    if code > isa.SEL_MAX:
                        log.add(pos, pc, "select code %d out of range" % code)
                        continue
                    port = code - 1
                    if port not in port_val:
                        reg = instr.ra[port]
                        if reg >= isa.NREG:
                            log.add(pos, pc, "read port %d names r%d" % (port, reg))
                            port_val[port] = None
                        else:
                            phys = self.physical(reg, rrb)
                            if not written[phys]:
                                where = ""
                                if reg < region:
                                    where = " (logical r%d at RRB %d)" % (reg, rrb)
                                log.add(pos, pc, "read of r%d not written in this frame%s" % (
                                    phys, where))
                            port_val[port] = rf[phys]
                    operand[fu_input] = (port_val[port],)
                fu_outs = (macs[0].out, macs[1].out, self.alu_out)
                moved_now = set()
                for wport in range(isa.NWPORT):
                    src = instr.wsrc[wport]
                    if src == isa.WSRC_NONE:
                        continue
                    in_flight = (
                        _captures_in_flight(macs[0].pipe),
                        _captures_in_flight(macs[1].pipe),
                        alu_pipe is not None and isa.ALU_ADD <= alu_pipe[2] <= isa.ALU_LD,
                    )
                    if src > isa.WSRC_ALU:
                        log.add(pos, pc, "write source code %d out of range" % src)
                        continue
                    fu = src - 1
                    name = ("MAC0", "MAC1", "ALU")[fu]
                    if out_pos[fu] is None:
                        log.add(pos, pc, "move of %s output: no result of this frame has "
                                "landed (latency %d)" % (name, (isa.MAC_LAT, isa.MAC_LAT,
                                                                isa.ALU_LAT)[fu]))
                    elif in_flight[fu] and out_moved[fu]:
                        log.add(pos, pc, "move of %s output while its next result is in "
                                "flight (result of exec %d already moved)" % (name, out_pos[fu]))
                    moved_now.add(fu)
                    dst = instr.wdst[wport]
                    if dst >= isa.NREG:
                        log.add(pos, pc, "write port %d names r%d" % (wport, dst))
                        continue
                    dst = self.physical(dst, rrb)
                    if any(d == dst for d, _ in moves):
                        log.add(pos, pc, "two write ports to r%d" % dst)
                    moves.append((dst, fu_outs[fu]))
                for fu in moved_now:
                    out_moved[fu] = True

            # ---- MAC stages E4, E3, E2, E1 (each reads the value before this cycle's update)
            for m in range(2):
                mac = macs[m]
                st4 = mac.pipe[3]
                if st4 is not None and st4[4]:
                    if mac.acc is None:
                        log.add(st4[0], st4[1], "MAC%d capture of an unknown accumulator" % m)
                        mac.out = None
                    else:
                        value, clamped = sat16(mac.acc >> st4[5])
                        mac.out = value
                        sat = sat or clamped
                    out_pos[m] = st4[0]
                    out_moved[m] = False
                st3 = mac.pipe[2]
                if st3 is not None and st3[2] != isa.ACC_HOLD:
                    mode = st3[2]
                    prod = mac.prod
                    if prod is None:
                        mac.acc = None
                    elif mode == isa.ACC_START:
                        mac.acc = prod
                    elif mac.acc is None:
                        log.add(st3[0], st3[1], "MAC%d accumulates onto an unknown "
                                "accumulator" % m)
                    elif mode == isa.ACC_ADD:
                        mac.acc = sext(mac.acc + prod, isa.ACC_W)
                    else:
                        mac.acc = sext(mac.acc - prod, isa.ACC_W)
                st2 = mac.pipe[1]
                if st2 is not None and st2[2] != isa.ACC_HOLD:
                    other = mac.b_e2 if st2[3] == isa.MSRC_B else mac.coef
                    if mac.a_e2 is None or other is None:
                        if mac.a_e2 is None:
                            log.add(st2[0], st2[1], "MAC%d product of an unknown A operand" % m)
                        if other is None and st2[3] == isa.MSRC_B:
                            log.add(st2[0], st2[1], "MAC%d product of an unknown B operand" % m)
                        mac.prod = None
                    else:
                        mac.prod = mac.a_e2 * other
                # E1
                mac.a_e2 = mac.a
                mac.b_e2 = mac.b
                mac.coef = mac.ram_q

            # ---- ALU E1
            if alu_pipe is not None:
                a_pos, a_pc, op, addr, imm = alu_pipe
                a = self.alu_a
                b = self.alu_b
                uses_b = op in (isa.ALU_ADD, isa.ALU_SUB, isa.ALU_ADDS, isa.ALU_SUBS)
                uses_a = uses_b or op in (isa.ALU_SRA, isa.ALU_SLS, isa.ALU_SATN, isa.ALU_MOV,
                                          isa.ALU_ST)
                unknown = (uses_a and a is None) or (uses_b and b is None)
                if unknown and op != isa.ALU_ST:
                    log.add(a_pos, a_pc, "ALU op %d on an unknown operand" % op)
                shift = imm & 0xF
                result = None
                clamped = False
                if op == isa.ALU_ST:
                    if a is None:
                        log.add(a_pos, a_pc, "store of an unknown value to out[%d]" % addr)
                        obank[addr] = 0
                    else:
                        obank[addr] = a
                    stored[addr] = True
                elif op == isa.ALU_LDI:
                    result = wrap16(imm)
                elif op == isa.ALU_LD:
                    result = 0 if in_bad else in_bank[addr]
                elif unknown or op == isa.ALU_NOP or op > isa.ALU_LAST:
                    result = None
                elif op == isa.ALU_ADD:
                    result = wrap16(a + b)
                elif op == isa.ALU_SUB:
                    result = wrap16(a - b)
                elif op == isa.ALU_ADDS:
                    result, clamped = sat16(a + b)
                elif op == isa.ALU_SUBS:
                    result, clamped = sat16(a - b)
                elif op == isa.ALU_SRA:
                    result = a >> shift
                elif op == isa.ALU_SLS:
                    result, clamped = sat16(a << shift)
                elif op == isa.ALU_SATN:
                    low = -(1 << shift)
                    high = (1 << shift) - 1
                    result = min(max(a, low), high)
                    clamped = result != a
                elif op == isa.ALU_MOV:
                    result = a
                if isa.ALU_ADD <= op <= isa.ALU_LD:
                    self.alu_out = result
                    out_pos[isa.FU_ALU] = a_pos
                    out_moved[isa.FU_ALU] = False
                sat = sat or clamped
                alu_pipe = None

            # ---- stage D, write phase
            for m in range(2):
                mac = macs[m]
                mac.pipe[3] = mac.pipe[2]
                mac.pipe[2] = mac.pipe[1]
                mac.pipe[1] = mac.pipe[0]
                mac.pipe[0] = None
            if instr is None:
                continue
            for dst, value in moves:
                rf[dst] = value
                written[dst] = True
            for m in range(2):
                mac = macs[m]
                if operand[2 * m] is not None:
                    mac.a = operand[2 * m][0]
                if operand[2 * m + 1] is not None:
                    mac.b = operand[2 * m + 1][0]
                acc, src, ptr_mode, cap, shift, imm = instr.mac[m]
                addr = imm if ptr_mode == isa.PTR_SET else mac.ptr
                if ptr_mode == isa.PTR_INC:
                    mac.ptr = (mac.ptr + 1) % isa.COEF_DEPTH
                elif ptr_mode == isa.PTR_SET:
                    mac.ptr = (imm + 1) % isa.COEF_DEPTH
                if acc != isa.ACC_HOLD and src == isa.MSRC_COEF:
                    if addr < len(coefs[m]):
                        mac.ram_q = coefs[m][addr]
                    else:
                        log.add(pos, pc, "MAC%d coefficient read at %d, only %d loaded" % (
                            m, addr, len(coefs[m])))
                        mac.ram_q = None
                if acc != isa.ACC_HOLD or cap:
                    mac.pipe[0] = (pos, pc, acc, src, cap, shift)
            if operand[isa.IN_ALU_A] is not None:
                self.alu_a = operand[isa.IN_ALU_A][0]
            if operand[isa.IN_ALU_B] is not None:
                self.alu_b = operand[isa.IN_ALU_B][0]
            op = instr.aluop
            if op != isa.ALU_NOP:
                imm = instr.aluimm
                addr = imm & 0x1F
                if op in (isa.ALU_LD, isa.ALU_ST):
                    is_ld = op == isa.ALU_LD
                    ptr = self.ld_ptr if is_ld else self.st_ptr
                    if instr.aluam == isa.AM_PINC:
                        addr = ptr
                        ptr = (ptr + 1) % isa.FRAME_LEN
                    elif instr.aluam == isa.AM_PSET:
                        ptr = (addr + 1) % isa.FRAME_LEN
                    if is_ld:
                        self.ld_ptr = ptr
                    else:
                        self.st_ptr = ptr
                alu_pipe = (pos, pc, op, addr, imm)
            # the base step acts after this instruction's reads and moves
            if instr.rstep and region:
                rrb = (rrb + instr.rstep) % region
                self.rrb = rrb

        n_stored = sum(stored)
        if n_stored < isa.FRAME_LEN:
            log.note("program stored %d of %d outputs; locations %s keep older content" % (
                n_stored, isa.FRAME_LEN, [k for k in range(isa.FRAME_LEN) if not stored[k]]))
        return FrameResult(list(obank), sat, n_exec_box[0], log.result(), stored, bank_index)
