==========================================
ubiety-spectra: engine specification
==========================================

:Block: ``usp_top``, a statically scheduled VLIW datapath with trimmed interconnect
:Clock: one clock ``clk``, 80 MHz (12.5 ns), IHP SG13G2, slow corner 1.08 V / 125 C
:Language: Verilog-2005 RTL; SystemVerilog testbenches and bound checkers

.. contents::
   :depth: 2

1. Overview
===========

Each accepted ``frame_tick`` runs the loaded program once over one frame of 32 signed Q15
samples, taken round-robin from ``cfg_channels`` channels. The programs shipped with the block
are a 32-point DCT-II (1,024 products on two MACs) and a 16-tap FIR low-pass. ``result_valid``
rises exactly *L* cycles after the accepted tick; *L* is a static property of the program. An
AXI4 master loads the program image when ``enable`` rises and moves frames in and spectra out
in the shadow of the computation through double-buffered frame banks, so no bus wait moves
*L*.

The interconnect follows the trimming idea of *Trimmed VLIW: Moving Application Specific
Processors Towards High Level Synthesis* (section IV, Architecture Trimming): start from a fully
connected register-file-to-FU crossbar and remove every link the programs never use. The
fixed-latency, hand-scheduled datapath is in the spirit of *Design of Transport Triggered
Architecture Processor for Discrete Cosine Transform* (section IV, ASIP for 32-point DCT), and
the choice of a small programmable VLIW over a hard-wired datapath follows *Conception de
circuits dédiés à une classe d'applications (ASIP)* (section 2, on ASIPs).

::

            static cfg pins --+        frame_tick   enable
                              v             v          v
   +--------------------------------------------------------------------------+
   | usp_ctrl  (enable/config sampling, arm, tick accept/drop, bank roles,    |
   |            read budget, frame counter/channel, result_valid, status)     |
   +----+-------------+--------------+---------------+------------------------+
        | load        | fetch        | start/end     | bank select, zero
        v             v              v               v
   usp_loader --> usp_axi_rd --> usp_ibank (2 x 32 x 16) --LD--+
   (usp_validate)    ^ AR/R                                     |
        | writes     |                 usp_seq --IR--> fields   |
        v            |                 (PC, loops, END)     |   v
   usp_imem  --------+                                      |  usp_alu --ST--> usp_obank
   usp_coef_mem x2 --> usp_mac x2                            |                   |
                         ^   usp_rf 32x16 4R/3W --> usp_xbar_rd (6 FU inputs)    v
                         |          ^                                       usp_axi_wr
                         +----------+-- usp_xbar_wr <-- MAC0, MAC1, ALU out   AW/W/B

2. Units
========

=================  =======  ===================================================================
unit               prefix   role
=================  =======  ===================================================================
``usp_top``        top\_    pins, unit wiring, IR field slicing, reset synchronizer
``usp_rst_sync``   rsync\_  active-low reset: asynchronous assert, two-flop synchronous release
``usp_ctrl``       ctrl\_   frame-level state machine, tick accept/drop, bank roles, budget,
                            result and status pins
``usp_loader``     ldr\_    image fetch, header check, instruction assembly, IMEM and
                            coefficient writes, first error and its index
``usp_validate``   val\_    combinational check of one instruction word
``usp_axi_rd``     axrd\_   AXI4 read master for loader bursts and frame fetches
``usp_axi_wr``     axwr\_   AXI4 write master, one 16-beat burst per spectrum
``usp_ibank``      ibank\_  two 32 x 16 input banks, flops
``usp_obank``      obank\_  two 32 x 16 output banks, flops
``usp_seq``        seq\_    PC, hardware loops, END, instruction register
``usp_imem``       imem\_   512 x 160 instruction memory wrapper
``usp_coef_mem``   coef\_   1,024 x 16 coefficient memory wrapper (one per MAC)
``usp_sram_sp``    sram\_   single-port RAM: behavioral model, or IHP macros under a define
``usp_rot``        rot\_    rotating register base: logical to physical register indices
``usp_rf``         rf\_     32 x 16 register file, 4 read and 3 write ports, flops
``usp_xbar_rd``    xrd\_    read ports to six FU inputs, trimmed by ``LINK_MASK``
``usp_xbar_wr``    xwr\_    three FU outputs to three write ports, trimmed by ``LINK_MASK``
``usp_mac``        mac\_    16 x 16 multiply, 40-bit accumulator, coefficient pointer, capture
``usp_alu``        alu\_    16-bit arithmetic, saturation, shifts, loads and stores
=================  =======  ===================================================================

Naming. A port or wire is named after the unit that drives it (``axrd_fetch_done`` is driven
by ``usp_axi_rd``); pins keep the names of section 3. A suffix names the pipeline stage in
which the value is valid: ``_f0``, ``_f``, ``_d``, ``_e1`` .. ``_e4``; other flop outputs end
in ``_q``. The second MAC instance's wires at the top are ``mac0_*`` and ``mac1_*``.

Shared definitions are in ``rtl/include/usp_defs.vh`` (localparams, included inside each module
body). A unit's own state encodings go in ``rtl/include/<unit>_states.vh``. The link mask is
``rtl/include/trimmed/usp_link_mask.vh`` or ``rtl/include/full/usp_link_mask.vh``, chosen by
the file list (``rtl/usp_trimmed.f``, ``rtl/usp_full.f``) through the include path. Only
``usp_top`` includes the mask; it passes ``USP_LINK_MASK`` as parameter ``LINK_MASK`` to
``usp_xbar_rd``, ``usp_xbar_wr`` and ``usp_loader`` (which hands it to ``usp_validate``).

3. Pins of ``usp_top``
======================

All inputs are synchronous to ``clk`` except ``rst_n``. Every output is a flop output, a
constant, or (``m_axi_rready`` only) one AND-OR gate of flop outputs (the read master's
out-of-reset enable, burst state and the loader's throttle, 6.8); no input reaches an output
combinationally. All are 0 in reset.

=======================  ===  =====  ===========================================================
pin                      dir  width  meaning
=======================  ===  =====  ===========================================================
clk                      in   1      80 MHz clock
rst_n                    in   1      asynchronous assert, released through ``usp_rst_sync``
enable                   in   1      high: load and run; low: stop gracefully (section 9)
frame_tick               in   1      rising edge starts a frame (section 9)
cfg_prog_base            in   32     image address, multiple of 4
cfg_in_base              in   32     frame slot of channel 0, multiple of 64
cfg_out_base             in   32     spectrum slot of channel 0, multiple of 64
cfg_frame_stride         in   32     bytes between channel slots, multiple of 64 (0 allowed)
cfg_channels             in   4      channels 1..8; 0 and 9..15 are rejected
result_valid             out  1      one-cycle pulse, exactly L cycles after the accepted tick
result_frame_bad         out  1      with result_valid: the frame fetch failed; the program
                                     ran on an all-zero frame
result_channel           out  3      with result_valid: channel of the frame
result_sat               out  1      with result_valid: a saturation occurred in the frame
status_ready             out  1      armed (state ARMED or RUN)
status_busy              out  1      state CONFIG, LOAD, RUN or STOPPING
status_err_code          out  4      error code (section 8), set as the controller enters
                                     ERROR: after the CONFIG cycle for CFG, and for a load
                                     error once the remaining beats of the failing burst have
                                     arrived; held until the next enable rise
status_err_index         out  9      instruction index of the error, 0 for codes 1..3
status_overrun           out  1      sticky: a tick was dropped while a frame ran
status_sat               out  1      sticky: any saturation
status_wr_err            out  1      sticky: spectrum write error or late drain
status_rd_fault          out  1      sticky: an R beat arrived with no read burst outstanding
m_axi_ar*                out         araddr[31:0] arlen[7:0] arsize[2:0] arburst[1:0]
                                     arid[3:0] arlock arcache[3:0] arprot[2:0] arvalid
m_axi_arready            in   1
m_axi_r*                 in          rdata[31:0] rresp[1:0] rid[3:0] rlast rvalid
m_axi_rready             out  1
m_axi_aw*                out         awaddr[31:0] awlen[7:0] awsize[2:0] awburst[1:0]
                                     awid[3:0] awlock awcache[3:0] awprot[2:0] awvalid
m_axi_awready            in   1
m_axi_w*                 out         wdata[31:0] wstrb[3:0] wlast wvalid
m_axi_wready             in   1
m_axi_b*                 in          bresp[1:0] bid[3:0] bvalid
m_axi_bready             out  1
=======================  ===  =====  ===========================================================

Sticky flags, the error code and the error index clear when the controller leaves IDLE for
CONFIG.

4. Datapath and instruction word
================================

One instruction word per cycle controls everything. There are no interlocks, bypasses,
branches or stalls; hazards are the program's to respect, and the reference model reports a
program that breaks a latency rule. The all-zero word is a full no-op.

4.1 Fields
----------

The word has 160 bits; bit *b* is bit *b mod 32* of image word *b div 32*.

==============  ===========  ====  =============================================================
field           bits         w     codes
==============  ===========  ====  =============================================================
ra\ *p*         6p+5 : 6p    6     register read by read port *p* (0..3); 32..63 rejected (REG)
sel\ *i*        24+3i+2 :    3     FU input *i*: 0 NONE (operand register holds), 1..4 read
                24+3i              port 0..3, 5..7 rejected (UNIT). Inputs: 0 MAC0.A, 1 MAC0.B,
                                   2 MAC1.A, 3 MAC1.B, 4 ALU.A, 5 ALU.B
wsrc\ *w*       42+9w+2 :    3     write port *w* (0..2) source: 0 NONE, 1 MAC0, 2 MAC1, 3 ALU,
                42+9w              4..7 rejected (UNIT)
wdst\ *w*       42+9w+8 :    6     destination register; 32..63 rejected (REG), also when
                42+9w+3            the source is NONE
macN.acc        69+21N+1 :   2     0 HOLD, 1 START (acc = p), 2 ADD (acc += p), 3 SUB (acc -= p)
                69+21N
macN.src        69+21N+2     1     0 p = A x coef[addr], 1 p = A x B
macN.ptr        69+21N+4 :   2     0 HOLD (addr = ptr), 1 INC (addr = ptr, ptr += 1),
                69+21N+3           2 SET (addr = imm, ptr = imm + 1), 3 rejected (OP)
macN.cap        69+21N+5     1     capture ``sat16(acc >>> shift)`` into the MAC output register
macN.shift      69+21N+10 :  5     capture shift, 0..31
                69+21N+6
macN.imm        69+21N+20 :  10    pointer value for SET
                69+21N+11
alu.op          114 : 111    4     0 NOP, 1 ADD, 2 SUB, 3 ADDS, 4 SUBS, 5 SRA, 6 SLS, 7 SATN,
                                   8 MOV, 9 LDI, 10 LD, 11 ST; 12..15 rejected (OP)
alu.am          116 : 115    2     0 IMM, 1 PINC, 2 PSET; 3 rejected (OP); non-zero with an op
                                   other than LD or ST rejected (OP)
alu.imm         132 : 117    16    immediate
seq.op          134 : 133    2     0 NOP, 1 LOOP, 2 END, 3 rejected (OP)
seq.cnt         144 : 135    10    LOOP count minus one (count 1..1,024)
seq.end         153 : 145    9     LOOP end: address of the last body instruction
rot.step        158 : 154    5     rotating base step, applied after this instruction's D
                                   (4.10); non-zero and ``>= RSZ`` rejected (ROT), so RSZ = 0
                                   admits step 0 only
reserved        159          1     must be zero (OP)
==============  ===========  ====  =============================================================

MAC N = 0 at bit 69, N = 1 at bit 90. The pointer wraps modulo 1,024; the ALU pointers modulo
32.

4.2 Transport rule
------------------

Reads and write-port moves of one instruction act in the same cycle, stage D. A read port
delivers the register's value before this cycle's writes; the next instruction sees the new
value. A write port moves the *current* contents of an FU output register (its value during
stage D of the moving instruction) into the register file at the end of D. The FU op fields of
an instruction act on the operands that the same instruction reads; an input whose select is
NONE keeps the operand register's old value.

4.3 Pipeline
------------

::

   cycle     c-2        c-1          c            c+1           c+2          c+3          c+4
   stage     F0         F            D            E1            E2           E3           E4
   seq       PC->IMEM   IMEM->IR     decode
   rf/xbar                           read 4 ports, xbar_rd -> operand regs
                                     write ports: FU out regs -> xbar_wr -> RF (end of D)
   MAC                               coef addr    coef RAM ->   A x coef     acc +-= p    sat16(acc>>>sh)
                                     -> RAM       coef reg      -> prod reg  -> acc reg   -> out reg
   ALU                               ld/st addr   op, LD, ST
                                                  -> out reg, obank write

IMEM and coefficient RAM outputs (about 6.5 ns clock-to-output at the slow corner) go straight
into a flop (IR, coefficient register). The 16 x 16 multiply and the 40-bit add are in separate
stages. Stage D carries the 32:1 register read, the 4:1 trimmed select and the operand-register
enable: three mux levels and a decode, well inside 12.5 ns. Loop control works from the
registered PC and loop state, so F0 holds only the increment, one compare and a mux.

4.4 Latency table
-----------------

Distance from the issuing instruction *i* to the first instruction *j* that can move the result
(executed order, so loop wraps count like any other step).

==============================  ========  ======================================================
operation                       j - i     note
==============================  ========  ======================================================
MAC capture (``cap`` = 1)       5         the MAC output register changes at the end of E4
ALU op producing a result       2         ADD .. LD; NOP and ST leave the output register
ST to the output bank           --        written at the end of E1 of the ST
register write by a move        1         the next instruction reads the new value
MAC or ALU pointer update       1         the next instruction sees the new pointer
accumulate to accumulate        1         back-to-back ADD/SUB chain without gaps
rotating base step (rot.step)   1         the next instruction's reads and write-port
                                          destinations use the new base; the stepping
                                          instruction's own use the old one
==============================  ========  ======================================================

A capture sees the accumulator *including* the product of its own instruction.

4.5 MAC
-------

Stage by stage, for the instruction in D:

* D: if sel(A) != NONE, ``a_e1 <= A``; likewise B. Address ``addr = imm`` for SET, else ``ptr``;
  pointer: HOLD keeps, INC ``ptr + 1``, SET ``imm + 1`` (mod 1,024). The RAM is read at
  ``addr`` when acc != HOLD and src = COEF (a HOLD instruction's product is never used).
* E1: coefficient register <= RAM output; ``a_e2 <= a_e1``, ``b_e2 <= b_e1``.
* E2: ``prod <= a_e2 * (src ? b_e2 : coef)``, signed 16 x 16 = 32 bits.
* E3: HOLD keeps ``acc``; START ``acc = sext40(prod)``; ADD ``acc + prod``; SUB
  ``acc - prod``; modulo 2^40.
* E4: with cap, ``out <= sat16(acc >>> shift)`` (arithmetic shift, truncation toward minus
  infinity; saturation to 0x7FFF / 0x8000). A capture that saturates raises ``mac_sat_q`` for
  one cycle (the cycle after E4).

40 bits hold 512 products of full scale (512 x 2^30 = 2^39): a run of 1,024 same-sign
full-scale products wraps, by design, modulo 2^40. The DCT accumulates 32 products per output,
the FIR 16. The DCT capture (shift 20) cannot saturate: ``|X| <= 32 x 2^30 / 2^20 = 2^15``,
reached only at -32768 for all-minus-one inputs against coefficient row 0, which is clipped to
32767, so X[0] = -32767 exactly fits.

4.6 ALU
-------

Operands ``a``, ``b`` are the operand registers (captured in D, held for NONE); ``s = imm[3:0]``.
All results are 16 bits, computed in E1 and written to the output register at the end of E1.

======  ===================================================  ===========
op      result                                               saturation
======  ===================================================  ===========
NOP     output register unchanged                            --
ADD     ``a + b`` modulo 2^16                                --
SUB     ``a - b`` modulo 2^16                                --
ADDS    ``sat16(a + b)`` over the 17-bit sum                 when clamped
SUBS    ``sat16(a - b)``                                     when clamped
SRA     ``a >>> s``                                          --
SLS     ``sat16(a * 2^s)`` at full precision                 when clamped
SATN    clamp ``a`` to [-2^s, 2^s - 1] (N = s + 1 bits)      when clamped
MOV     ``a``                                                --
LDI     ``imm``                                              --
LD      input bank, compute bank, sample ``addr``            --
ST      writes ``a`` to the compute output bank at ``addr``  --
======  ===================================================  ===========

Addressing for LD and ST: two 5-bit pointers, one for LD and one for ST. IMM: ``addr =
imm[4:0]``; PINC: ``addr = ptr``, ``ptr += 1``; PSET: ``addr = imm[4:0]``, ``ptr = imm[4:0] +
1``; all modulo 32, pointer update in D. A clamp raises ``alu_sat_q`` for one cycle (the cycle
after E1). LD of a bank marked bad returns 0.

4.7 Register file and FU state
------------------------------

The register file, operand, product, accumulator and output registers persist between frames
and are not reset. A program writes what it reads within the frame; the reference model
reports a read of a register not yet written in the frame. MAC and ALU pointers, and all
their pipeline control bits, are reset to 0 by ``rst_n`` only; the pointers carry over from
frame to frame and between enable sessions (programs set them with SET or PSET).

4.8 Hardware loops
------------------

``LOOP`` at address *a* with count *n* and end *e* repeats the body *a+1 .. e* *n* times; the
LOOP instruction itself executes once (its other fields act). Rules, each checked at load
(code LOOP):

* ``e >= a + 3`` (``USP_LOOP_MIN_BODY``): the loop state is written when the LOOP is in D,
  while F0 already fetches *a+2*; the end compare must not meet *e* before that.
* ``e <= N - 2``: END is never in a body.
* nesting depth at most 2; a LOOP inside an active loop must end strictly before it.

``END`` executes once, as the last instruction (index N-1) and nowhere else (code END). The two
words fetched behind it are discarded. The executed instruction count *n_exec* counts every
executed instruction, LOOP and END included, so *L* = *n_exec* + 8 is static.

4.9 Trimmed links
-----------------

``LINK_MASK`` has 33 bits: read link ``4*input + port`` (bits 0..23), write link ``24 +
3*write_port + fu`` (bits 24..32), with inputs and FUs numbered as in 4.1 (MAC0 = 0, MAC1 = 1,
ALU = 2). Each FU-input mux and each write-port mux is built by generate from the present
links only: an AND-OR mux of the present inputs, a wire where one link remains, a constant
zero (and a constant-low enable) where none does. The validator rejects a select that names an
absent link (code LINK).

=================  ======================================================  ================
build              mask                                                    file list
=================  ======================================================  ================
trimmed            union of the links of the DCT and FIR programs          usp_trimmed.f
all-ones           33'h1_FFFF_FFFF                                         usp_full.f
=================  ======================================================  ================

Both builds run the same programs bit-identically with the same timing.

4.10 Rotating register region
-----------------------------

A delay line walks through the register file: tap *t* of output *n* needs ``x[n-t]``, so a
loop body with fixed register names cannot address it. As in the software-pipelined loops of
the Cydra 5 and IA-64, the low part of the register file rotates.

* RSZ, the region size, comes from the image header (word 1, bits 21:16, section 7): 0 turns
  rotation off, 1..32 rotate r0..r(RSZ-1); registers at or above RSZ are static.
* RRB, the rotating register base (5 bits), is cleared by ``ctrl_seq_start`` (every frame
  starts at RRB = 0) and advanced by ``rot.step`` of each instruction in D: at the end of that
  cycle ``RRB <= (RRB + step) mod RSZ``. The validator keeps ``step < RSZ``, so one
  conditional subtraction does the modulo.
* Every register code *q* of an instruction, the four read addresses and the three write-port
  destinations alike, names physical register ``(q + RRB) mod RSZ`` when ``q < RSZ``, and *q*
  itself otherwise. One RRB value serves all seven codes of an instruction.

::

   logical q      0   1   2  ...  RSZ-1 | RSZ ... 31
   physical   (q+RRB) mod RSZ           |  q       (static)

Timing. The physical index is formed in D ahead of the 32:1 read muxes and the write decode.
``usp_rot`` keeps, beside RRB, the registered complement ``RSZ - RRB``, both updated at the end
of the previous cycle, so that D needs only ``q + RRB`` and ``q - (RSZ - RRB)`` side by side,
two compares against registered values and a 3:1 select: one 5-bit add deep. The mapping is the
same in both builds and is a permutation of the region, so two distinct codes never meet in one
physical register (write conflicts stay a load-time check on the codes).

The reference model keeps the register file physical: it reports a read of a physical register
not yet written in the frame, whatever logical name reaches it.

5. Memories
===========

=================  ==============  ==========================================================
memory             size            implementation
=================  ==============  ==========================================================
IMEM               512 x 160       ``usp_sram_sp``; 3 x RM_IHPSG13_1P_512x64 under the define
coefficients       1,024 x 16 x 2  ``usp_sram_sp``; one RM_IHPSG13_1P_1024x16 each
input banks        2 x 32 x 16     flops in ``usp_ibank``
output banks       2 x 32 x 16     flops in ``usp_obank``
register file      32 x 16         flops in ``usp_rf``
=================  ==============  ==========================================================

``usp_sram_sp`` is a behavioral single-port RAM with a one-cycle registered read (data in the
cycle after the read, held until the next read) unless ``USP_SRAM_MACRO`` is defined, where it
instantiates the IHP macros with their BIST inputs tied off. The macros are written only at
load and read only while the engine runs, so the single port never conflicts. In a 32-bit beat,
sample 2i is in bits 15:0 and sample 2i+1 in bits 31:16.

6. Unit interfaces
==================

Widths in brackets; ``d`` means the value acts in stage D. Combinational units have no clock.
Packed buses put element *k* at bits ``k*w +: w``.

6.1 ``usp_rf`` (no reset, data only)
------------------------------------

=================  ===  ======  ====================================================
port               dir  width   meaning
=================  ===  ======  ====================================================
clk                in   1
top_ra_d           in   20      four 5-bit read addresses
rf_rd_data_d       out  64      four read values (combinational)
xwr_wp_en_d        in   3       write-port enables
top_wdst_d         in   15      three 5-bit destinations
xwr_wp_data_d      in   48      three write values, written at the end of the cycle
=================  ===  ======  ====================================================

Two enabled ports never name one register (validated; asserted by the checker). The read
addresses and destinations are physical (``rot_ra_d``, ``rot_wdst_d`` from ``usp_rot``).

6.1a ``usp_rot``
----------------

=================  ===  ======  ====================================================
port               dir  width   meaning
=================  ===  ======  ====================================================
clk, rst_n         in   1
ldr_rsz            in   6       region size RSZ, 0..32, static while the engine runs
ctrl_seq_start     in   1       clears RRB (frame start)
seq_valid_d        in   1       an instruction is in D
top_rstep_d        in   5       rot.step of the instruction in D
top_ra_d           in   20      four logical 5-bit read codes
top_wdst_d         in   15      three logical 5-bit destinations
rot_ra_d           out  20      physical read addresses (to ``usp_rf``)
rot_wdst_d         out  15      physical destinations (to ``usp_rf``)
rot_rrb_q          out  5       current base, for the checkers
=================  ===  ======  ====================================================

RRB and ``RSZ - RRB`` are control state with asynchronous reset (RRB = 0). A step is applied
only with ``seq_valid_d``; ``ctrl_seq_start`` wins over a step in the same cycle.

6.2 ``usp_xbar_rd #(LINK_MASK)`` and ``usp_xbar_wr #(LINK_MASK)`` (combinational)
---------------------------------------------------------------------------------

=================  ===  ======  ====================================================
port               dir  width   meaning
=================  ===  ======  ====================================================
rf_rd_data_d       in   64      read ports
top_sel_d          in   18      six 3-bit select codes
xrd_in_data_d      out  96      six FU operands
xrd_in_en_d        out  6       operand-register enables (code 1..4 and link present)
mac0_out_q         in   16      MAC0 output register (xbar_wr)
mac1_out_q         in   16      MAC1 output register (xbar_wr)
alu_out_q          in   16      ALU output register (xbar_wr)
top_wsrc_d         in   9       three 3-bit source codes (xbar_wr)
xwr_wp_data_d      out  48      write-port values (xbar_wr)
xwr_wp_en_d        out  3       write-port enables (code 1..3 and link present)
=================  ===  ======  ====================================================

``LINK_MASK`` is a 33-bit parameter, default all ones.

6.3 ``usp_mac``
---------------

=================  ===  ======  ==========================================================
port               dir  width   meaning
=================  ===  ======  ==========================================================
clk, rst_n         in   1
xrd_a_en_d         in   1       operand A enable
xrd_a_d            in   16
xrd_b_en_d         in   1
xrd_b_d            in   16
top_acc_d          in   2       accumulate mode
top_src_d          in   1       product source
top_ptr_d          in   2       pointer control
top_cap_d          in   1       capture
top_shift_d        in   5
top_imm_d          in   10
mac_coef_rd_en_d   out  1       coefficient RAM read enable
mac_coef_addr_d    out  10      coefficient RAM address
coef_rd_data_e1    in   16      coefficient RAM output (registered in the MAC)
mac_out_q          out  16      output register
mac_sat_q          out  1       one-cycle pulse after a saturating capture
=================  ===  ======  ==========================================================

6.4 ``usp_alu``
---------------

=================  ===  ======  ==========================================================
port               dir  width   meaning
=================  ===  ======  ==========================================================
clk, rst_n         in   1
xrd_a_en_d         in   1
xrd_a_d            in   16
xrd_b_en_d         in   1
xrd_b_d            in   16
top_op_d           in   4
top_am_d           in   2
top_imm_d          in   16
alu_ld_addr_e1     out  5       input-bank read address (flop)
ibank_rd_data_e1   in   16      input-bank data (combinational read)
alu_st_en_e1       out  1       output-bank write, at the end of E1
alu_st_addr_e1     out  5
alu_st_data_e1     out  16
alu_out_q          out  16
alu_sat_q          out  1
=================  ===  ======  ==========================================================

6.5 ``usp_seq``
---------------

=================  ===  ======  ==========================================================
port               dir  width   meaning
=================  ===  ======  ==========================================================
clk, rst_n         in   1
ctrl_seq_start     in   1       one-cycle pulse: fetch address 0 in this cycle (F0)
seq_imem_rd_en     out  1       IMEM read enable
seq_imem_addr_f0   out  9       IMEM address (combinational from registered state)
imem_rd_data_f     in   160     IMEM output
seq_ir_d           out  160     instruction in D; all zero when no valid instruction
seq_pc_d           out  9       address of the instruction in D
seq_valid_d        out  1       seq_ir_d holds a program instruction
seq_end_d          out  1       the END instruction is in D
seq_busy           out  1       from the cycle after the start pulse through END in D
=================  ===  ======  ==========================================================

A start pulse while busy never happens (the controller's checker asserts it).

6.6 ``usp_sram_sp #(DEPTH, WIDTH, AW)``, ``usp_imem``, ``usp_coef_mem``
------------------------------------------------------------------------

``usp_sram_sp``: ``clk``, ``sram_en``, ``sram_we``, ``sram_addr[AW]``, ``sram_wdata[WIDTH]``,
``sram_rdata[WIDTH]``. A read (en, not we) puts ``mem[addr]`` on ``sram_rdata`` in the next
cycle; rdata holds otherwise.

``usp_imem`` (512 x 160) and ``usp_coef_mem`` (1,024 x 16) wrap it with a write port for the
loader and a read port for the engine; a write has priority and the two are never active in
the same cycle (asserted):

``usp_imem``: ``clk``, ``ldr_imem_wr_en``, ``ldr_imem_wr_addr[9]``, ``ldr_imem_wr_data[160]``,
``seq_imem_rd_en``, ``seq_imem_addr_f0[9]``, ``imem_rd_data_f[160]``.

``usp_coef_mem``: ``clk``, ``ldr_coef_wr_en``, ``ldr_coef_wr_addr[10]``,
``ldr_coef_wr_data[16]``, ``mac_coef_rd_en_d``, ``mac_coef_addr_d[10]``,
``coef_rd_data_e1[16]``.

6.7 ``usp_ibank`` and ``usp_obank`` (flops, no reset)
------------------------------------------------------

``usp_ibank``: ``clk``; AXI side ``axrd_ibank_wr_en``, ``axrd_ibank_wr_bank``,
``axrd_ibank_wr_beat[4]``, ``axrd_ibank_wr_data[32]``; ALU side ``ctrl_ibank_sel`` (compute
bank), ``ctrl_ibank_zero`` (compute bank is bad: reads return 0), ``alu_ld_addr_e1[5]``,
``ibank_rd_data_e1[16]`` (combinational).

``usp_obank``: ``clk``; ALU side ``alu_st_en_e1``, ``ctrl_obank_sel`` (compute bank),
``alu_st_addr_e1[5]``, ``alu_st_data_e1[16]``; AXI side ``axwr_obank_rd_bank``,
``axwr_obank_rd_beat[4]``, ``obank_rd_data[32]`` (combinational).

6.8 ``usp_axi_rd``
------------------

AXI AR and R pins of section 3, plus:

==================  ===  ======  ========================================================
port                dir  width   meaning
==================  ===  ======  ========================================================
clk, rst_n          in   1
ldr_ar_req          in   1       loader burst request, held until acknowledged
ldr_ar_addr         in   32
ldr_ar_len          in   4       beats minus one (1..16 beats)
ldr_r_ready         in   1       RREADY during loader bursts (the loader may throttle)
axrd_ldr_ack        out  1       one-cycle pulse: request taken
axrd_ldr_valid      out  1       one-cycle pulse per accepted loader beat
axrd_ldr_data       out  32
axrd_ldr_err        out  1       with valid: RRESP not OKAY, RID not 0, or RLAST wrong
axrd_ldr_last       out  1       with valid: the burst's last beat (its expected count, or
                                 an earlier RLAST)
ctrl_fetch_start    in   1       one-cycle pulse: fetch 16 beats from ctrl_fetch_addr
ctrl_fetch_addr     in   32
ctrl_fetch_bank     in   1       input bank to fill
ctrl_fetch_close    in   1       one-cycle pulse: the fetch is judged; drop its later beats
                                 (with a start in its cycle: that start is cancelled)
axrd_fetch_done     out  1       flop: all 16 beats of the current fetch arrived
axrd_fetch_err      out  1       flop: an error beat in the current fetch
axrd_ibank_wr_en    out  1       see 6.7
axrd_ibank_wr_bank  out  1
axrd_ibank_wr_beat  out  4
axrd_ibank_wr_data  out  32
axrd_idle           out  1       no request pending, no burst outstanding
axrd_stray          out  1       flop: one-cycle pulse in the cycle after an R beat with no
                                 burst outstanding
==================  ===  ======  ========================================================

``axrd_fetch_done`` and ``axrd_fetch_err`` clear at ``ctrl_fetch_start`` and are set at the end
of the cycle of the beat that causes them. RREADY is 0 in reset and 1 afterwards, except during
a loader burst, where it follows ``ldr_r_ready``. A start while no AR is presented and no burst
is outstanding presents its AR (ARVALID) in the next cycle. A fetch start while a burst is still
outstanding issues its AR after that burst's last beat; the old burst's beats are accepted and
dropped. One fetch request waits at most: a newer start replaces one still waiting. A beat in
the cycle of ``ctrl_fetch_close`` counts as late. A fetch closed before its AR was issued
(before ARVALID rose for it) is cancelled (no AR), and so is a start with a close in its own
cycle (the frame-0 fetch judged by a tick in its start cycle).

A burst is outstanding from the cycle after its AR handshake through its last beat. It ends at
its first beat with RLAST or at its expected beat count (16 for a fetch, ``ldr_ar_len + 1`` for
the loader), whichever comes first. An RLAST before the expected count, or none on it, is an
error of that beat: the fetch is bad, or the load fails with LOAD_BUS, and the master is free
for the next burst at once, so it never waits for beats a faulty slave will not send. An R beat
while no burst is outstanding is accepted (RREADY is high while idle), dropped, and raises
``axrd_stray`` for one cycle; the controller makes it the sticky ``status_rd_fault``. A slave
that sends the rest of a cut burst after the next AR is indistinguishable from the next burst's
data under one ID; that fetch is then judged on what arrives.

6.9 ``usp_axi_wr``
------------------

AXI AW, W and B pins of section 3, plus:

==================  ===  ======  ========================================================
port                dir  width   meaning
==================  ===  ======  ========================================================
clk, rst_n          in   1
ctrl_drain_start    in   1       one-cycle pulse: write bank ``ctrl_drain_bank`` to the address
ctrl_drain_bank     in   1
ctrl_drain_addr     in   32
axwr_obank_rd_bank  out  1
axwr_obank_rd_beat  out  4
obank_rd_data       in   32
axwr_bank_busy      out  2       per bank: a drain of it is active or queued
axwr_err            out  1       one-cycle pulse: BRESP not OKAY, BID not 0, or queue full
axwr_idle           out  1       nothing active or queued, no response outstanding
==================  ===  ======  ========================================================

One drain is active and one may be queued; a third request is dropped with ``axwr_err``. A
drain is active from its start until its B response, so its bank stays busy (and a later
store into it counts as a late drain) until the slave has answered. A request in the cycle of
the active drain's B response is not dropped: that B frees its drain, so the queued drain starts
and the request takes its place in the queue, or, with none queued, the request starts at once.
One burst of 16 beats per drain, WSTRB all ones; W never precedes AW (the first W beat follows
AWVALID by at least one cycle).

6.10 ``usp_loader #(LINK_MASK)`` and ``usp_validate #(LINK_MASK)``
--------------------------------------------------------------------

``usp_loader``:

==================  ===  ======  ========================================================
port                dir  width   meaning
==================  ===  ======  ========================================================
clk, rst_n          in   1
ctrl_load_start     in   1       one-cycle pulse: load the image at ctrl_prog_base
ctrl_load_abort     in   1       one-cycle pulse: stop after the outstanding burst
ctrl_prog_base      in   32
ldr_ar_req ..       out          to ``usp_axi_rd`` (6.8)
axrd_ldr_* ..       in           from ``usp_axi_rd`` (6.8)
ldr_imem_wr_en      out  1
ldr_imem_wr_addr    out  9
ldr_imem_wr_data    out  160
ldr_coef0_wr_en     out  1
ldr_coef1_wr_en     out  1
ldr_coef_wr_addr    out  10
ldr_coef_wr_data    out  16
ldr_done            out  1       one-cycle pulse: image loaded and valid
ldr_fail            out  1       one-cycle pulse: first failure, after the burst drained
ldr_err_code        out  4       held from ldr_fail until the next load start
ldr_err_index       out  9
ldr_busy            out  1       from start until done, fail or abort completes
ldr_rsz             out  6       RSZ of the image, from header word 1 once it passed; 0
                                 from a load start until then, held until the next load
                                 start
==================  ===  ======  ========================================================

``usp_validate`` (combinational): ``ldr_val_word[160]``, ``ldr_val_index[9]``,
``ldr_val_count[10]`` (N), ``ldr_val_depth[2]`` (active loops), ``ldr_val_top_end[9]`` (end of
the innermost active loop), ``ldr_val_rsz[6]`` (RSZ of the image), ``val_err_code[4]``. The
loader pops loops whose end is below the current index before it presents a word, and pushes a
LOOP that passed.

6.11 ``usp_ctrl``
-----------------

Pins ``enable``, ``frame_tick``, ``cfg_*``, ``result_*``, ``status_*`` of section 3, and:

==================  ===  ======  ========================================================
port                dir  width   meaning
==================  ===  ======  ========================================================
clk, rst_n          in   1
ctrl_load_start     out  1       to the loader (6.10)
ctrl_load_abort     out  1
ctrl_prog_base      out  32
ldr_done ..         in           ldr_done, ldr_fail, ldr_err_code, ldr_err_index, ldr_busy
ctrl_fetch_start    out  1       to ``usp_axi_rd`` (6.8), with addr, bank, close
axrd_fetch_done     in   1
axrd_fetch_err      in   1
axrd_idle           in   1
axrd_stray          in   1       sets ``status_rd_fault``
ctrl_drain_start    out  1       to ``usp_axi_wr`` (6.9), with bank, addr
axwr_bank_busy      in   2
axwr_err            in   1
axwr_idle           in   1
ctrl_ibank_sel      out  1       input compute bank; the other is the fill bank
ctrl_ibank_zero     out  1
ctrl_obank_sel      out  1       output compute bank
ctrl_seq_start      out  1
seq_end_d           in   1
seq_busy            in   1
mac0_sat_q          in   1
mac1_sat_q          in   1
alu_sat_q           in   1
ctrl_state          out  3       for checkers
==================  ===  ======  ========================================================

7. Program image
================

At ``cfg_prog_base``, little-endian 32-bit words:

===========================  ==========================================================
word                         content
===========================  ==========================================================
0                            magic 0x5553_5043
1                            bits 15:0 version, 1; bits 21:16 RSZ, 0..32 (4.10); bits 31:22 zero
2                            N, instruction count, 1..512
3                            bits 15:0 coefficient count C0 for MAC0, bits 31:16 C1; each <= 1,024
4 + 5j .. 8 + 5j             instruction j, bits 31:0 first
4 + 5N ..                    C0 coefficients of MAC0, two per word, even index in bits 15:0
after those                  C1 coefficients of MAC1 from a fresh word, likewise
===========================  ==========================================================

The loader reads the image in order in INCR bursts of at most 16 beats that never cross a 4 KB
boundary, the header first. Coefficient *k* of MAC *m* goes to coefficient address *k*; the
loader writes one coefficient per cycle and throttles RREADY on coefficient words. A header
that fails any rule stops the load with code HEADER. Every instruction is validated when its
fifth word arrives, the last one included; the first failure stops the load. A bus error on any
load beat stops it with code LOAD_BUS. The engine arms only after the last coefficient.

8. Load-time validation and error codes
=======================================

Checks of instruction *j*, in this priority order (the first that fails gives the code): REG,
UNIT, LINK, OP, ROT, WCONF, LOOP, END.

====  ==========  ==========================================================================
code  name        rule
====  ==========  ==========================================================================
5     REG         any ra\ *p* or wdst\ *w* >= 32
6     UNIT        any sel code 5..7; any wsrc code 4..7
4     LINK        sel code 1..4 with ``LINK_MASK[4*i + code - 1]`` = 0; wsrc code 1..3 with
                  ``LINK_MASK[24 + 3*w + code - 1]`` = 0
7     OP          macN.ptr = 3; alu.op >= 12; alu.am = 3; alu.am != 0 with op not LD/ST;
                  seq.op = 3; reserved bit non-zero
11    ROT         rot.step != 0 and rot.step >= RSZ (with RSZ = 0, any non-zero step)
8     WCONF       two write ports with source != NONE and the same destination
9     LOOP        a LOOP with ``end < j + 3``, ``end > N - 2``, inside an active loop with
                  ``end >=`` that loop's end, or with two loops active
10    END         END at ``j != N - 1``, or instruction N-1 is not END
====  ==========  ==========================================================================

Codes not tied to an instruction, index 0: 1 CFG (``cfg_channels`` outside 1..8,
``cfg_in_base``, ``cfg_out_base`` or ``cfg_frame_stride`` not a multiple of 64,
``cfg_prog_base`` not a multiple of 4), 2 HEADER (magic, version, RSZ over 32 or a non-zero
bit 31:22 of word 1, N outside 1..512, a count over 1,024), 3 LOAD_BUS. On any of them the
engine stays idle (state ERROR) until enable falls and rises again.

9. Frame timeline
=================

Cycle *T* is the cycle in which ``frame_tick`` is 1 having been 0 in the previous cycle, while
the controller is ARMED. That tick is accepted:

* end of T: the input compute bank becomes the bank just prefetched (with its judged bad
  flag), the other becomes the fill bank; the output compute bank toggles; the frame number
  *n* and its channel ``n mod cfg_channels`` are latched; state RUN.
* T+1: ``ctrl_seq_start``; instruction 0 is fetched (F0). ``ctrl_fetch_start`` for frame n+1
  (channel ``(n+1) mod cfg_channels``) into the fill bank, at ``cfg_in_base + c *
  cfg_frame_stride``.
* T+3: instruction 0 in D; executed instruction *i* is in D at T+3+i; END at T+2+n_exec.
* T+L-1: last RUN cycle, L = n_exec + 8 (``USP_L_OVERHEAD``); every store, capture and flag of
  the frame has landed.
* T+L: ``result_valid`` with ``result_frame_bad``, ``result_channel``, ``result_sat``; state
  ARMED, and a tick in this very cycle is accepted. ``ctrl_drain_start`` for the output
  compute bank to ``cfg_out_base + c * cfg_frame_stride``.

::

   clk          _|~|_|~|_|~|_|~|_|~|_ ... _|~|_|~|_|~|_
   frame_tick   ___|~~~~~~~~~|_________________________
   cycle           T   T+1  T+2  T+3     T+L-1 T+L
   state        ARM| RUN ...........................|ARMED
   seq_start        |~~~|
   instr in D                    | i0 | ... END ...
   result_valid                                |~~~~|
   AR (n+1)              |AR ...  R beats ... last<=T+256

Read budget. A fetch started for a tick at T is *good* when its last R beat is handshaken in a
cycle ``<= T + USP_READ_BUDGET`` (256) and before the next accepted tick, with every beat OKAY,
RID 0 and RLAST right; otherwise the bank is bad: it reads as zero (the shipped programs then
give an all-zero result; LDI constants still reach a program's output) and ``result_frame_bad``
is set. The judgment is taken at T+257 or at the next accepted
tick, whichever comes first (``ctrl_fetch_close``); later beats are accepted and dropped.
256 cycles cover 16 cycles before the first beat, 16 beats each with up to 8 wait cycles (160)
and random AR ready with room to spare. Frame 0 is fetched when the controller arms; its start
cycle (the first ARMED cycle) counts as its T, and a tick in that very cycle is accepted with
its frame bad: that tick closes the frame-0 fetch in its start cycle, so its AR is never
issued and the frame-1 fetch goes out at once.

Overrun. A tick edge in T+1 .. T+L-1 is dropped and sets ``status_overrun``; the schedule does
not move. Ticks outside ARMED and RUN are ignored. The frame number and channel advance only on
accepted ticks.

Spectrum write. At T+L the finished bank is queued to ``usp_axi_wr``. When a later tick would
give the ALU an output bank whose drain is still active or queued (a B response in the cycle of
that tick still counts), ``status_wr_err`` is set (the schedule does not move); B errors set it
too.

Enable. IDLE with ``enable`` high samples the pins, clears the sticky flags and the error code
and enters CONFIG. CONFIG checks the pins (one cycle), then LOAD or ERROR. LOAD ends in ARMED
(frame-0 fetch) or ERROR. ``enable`` low: ARMED goes to STOPPING; RUN finishes its frame
(``result_valid`` fires), then STOPPING if enable is still low at T+L-1; LOAD aborts the loader
(a loader AR may still rise up to 2 cycles after enable falls; its beats are received) then
STOPPING; STOPPING waits for the loader and both AXI masters to go idle (the last spectrum is
written), then IDLE. ERROR waits for ``enable`` low, then IDLE. Reset in any state returns to
IDLE with all AXI valids low.

=========  ===================================================================
state      leaves on
=========  ===================================================================
IDLE       enable high -> CONFIG
CONFIG     pins good -> LOAD; bad -> ERROR (CFG)
LOAD       ldr_done -> ARMED; ldr_fail -> ERROR; enable low -> STOPPING
ARMED      enable low -> STOPPING (a tick edge in that cycle is ignored); tick edge
           -> RUN
RUN        T+L-1 -> STOPPING if enable is low in that cycle, else ARMED (a dip
           that ends earlier is ignored)
STOPPING   loader, axi_rd and axi_wr idle -> IDLE
ERROR      enable low -> IDLE
=========  ===================================================================

10. AXI4 master rules
=====================

One ID (0), INCR, 32-bit data, ARSIZE and AWSIZE of 4 bytes, WSTRB all ones, no narrow,
locked or exclusive transfers, AxCACHE 0011, AxPROT 000. Bursts never cross 4 KB. Frame and
spectrum bursts are 16 beats at 64-byte aligned addresses; loader bursts up to 16 beats. At most
one read burst and one write burst are outstanding. VALID never waits on READY, and payloads
hold while VALID is high and READY low. Every R beat of an issued burst is accepted. RLAST on
the wrong beat and a non-zero RID or BID are bus errors; EXOKAY counts as an error.

Addresses: the frame of channel *c* at ``cfg_in_base + c*cfg_frame_stride``, its spectrum at
``cfg_out_base + c*cfg_frame_stride``; the channel of frame *n* is ``n mod cfg_channels``.

11. Numerics
============

DCT: ``X[k] = floor( sum_n x[n] C[k][n] / 2^20 )`` with ``C[k][n] = clip(round(32768
cos(pi k (2n+1) / 64)), -32768, 32767)``. In real terms X = (1/32) sum x cos(..), which is
``scipy.fft.dct(x, type=2) / 64`` (SciPy's unnormalized DCT-II carries a factor 2). Error bound
against that: at most 2 LSB. Coefficient rounding moves each product by at most 0.5/32768 of
full scale; over 32 products and after the 1/32 scaling that is under 0.5 LSB, and clipping of
row 0 (32768 to 32767) adds at most 1 LSB; truncation adds less than 1 LSB.

FIR: ``y[n] = sat16( floor( sum_{t=0}^{15} h[t] x[n-t] / 2^15 ) )``, ``x[m] = 0`` for m < 0,
n = 0..31, h a Q15 low-pass designed with SciPy. Saturation sets the frame bit and the sticky
flag.

12. Programs and files
======================

The shipped programs are ``tests/cases/dct.prog`` (RSZ 0) and ``tests/cases/fir.prog`` (RSZ 20).
Both loop 16 times, iteration *j* producing output 2j on MAC0 and 2j+1 on MAC1, and store
iteration j-1's two outputs while iteration j computes (a capture is movable 5 instructions
later, so iteration 0 stores placeholders that the epilogue overwrites).

DCT. r0..r29 hold x[0]..x[29]; r30 and r31 stream x[30], x[31] and carry the results. The
32-instruction body feeds x[n] from read port 0 to both MACs, coefficient address 32j + n
(MAC0: C[2j][n], MAC1: C[2j+1][n]), capture shift 20; the ALU stores two results and reloads
x[30], x[31]. n_exec = 32 + 16 x 32 + 7 = 551, L = 559.

FIR. r0..r19 rotate and hold the delay line, x[m] in physical register ``(m + 15) mod 20``;
slot 15 steps RRB by 2, so in iteration j (RRB = 2j mod 20) every sample keeps one name:

==========  ================================================================
register    in iteration j
==========  ================================================================
r(15 - s)   x[2j - s], MAC0's operand in slot s (read port 0)
r(16 - s)   x[2j + 1 - s], MAC1's operand in slot s (read port 2)
r17, r18    x[2j + 2], x[2j + 3], loaded in this iteration (their old samples are dead)
r19         unused (x[2j - 16], dead)
r20, r21    static: y[2j - 2], y[2j - 1] on their way to the stores (read port 1)
==========  ================================================================

=======  ===================================================================================
slot     16-instruction body; every slot multiplies both operands by h[s] (address s)
=======  ===================================================================================
0        START, coefficient pointers SET 0
1 .. 15  ADD, pointers INC
4        move both MAC outputs (captured in slot 15 of iteration j-1) to r20, r21
5, 6     ST r20, ST r21 (ST pointer, from 30)
7, 8     LD x[2j + 2], LD x[2j + 3] (LD pointer, from 2)
9, 10    move them to r17, r18
15       capture ``sat16(acc >>> 15)``; ``rot.step`` 2
=======  ===================================================================================

The prologue (12 instructions, RRB 0) loads x[0], x[1] into r15, r16 and clears r0..r14
(x[-15..-1] = 0) with the ALU's LDI 0 and the zero that both MACs capture from r14 x h[0],
three moves per cycle from instruction 8 on; a ST with PSET 29 sets the ST pointer. The epilogue
(7 instructions, END included) moves iteration 15's outputs at distance 5 and stores them to 30
and 31. n_exec = 12 + 16 x 16 + 7 = 275, L = 283.

Links. Both programs use MAC0.A <- port 0, ALU.A <- port 1 and write ports 0/1/2 <- MAC0/MAC1/
ALU; MAC1.A takes port 0 in the DCT and port 2 in the FIR. The trimmed mask is that union,
``33'h1_1102_0501`` (seven links); each program alone uses a strict subset.

Programs are hand-written instruction-field tables in ``tests/cases/*.prog``: ``#`` starts a
comment; the first other line names the columns; each following line is one instruction. An
absent column or ``-`` is 0. Columns: ``ra0..ra3`` (``r5`` or 5), ``m0a m0b m1a m1b alua
alub`` (``NONE``, ``P0``..``P3`` or a number), ``w0src w0dst w1src w1dst w2src w2dst`` (``NONE
MAC0 MAC1 ALU`` or a number), ``m0acc m0src m0ptr m0cap m0sh m0imm`` and the same with ``m1``
(``HOLD START ADD SUB``, ``COEF B``, ``HOLD INC SET``), ``aluop aluam aluimm`` (op names of
4.6, ``IMM PINC PSET``), ``seq cnt end`` (``NOP LOOP END``; ``cnt`` is the count 1..1,024) and
``rstep`` (rot.step, 0..31) and ``rsvd`` (the reserved bit, for bad tables only). A line
``.rsz N`` before the column line sets RSZ in the image header (default 0). Every row has one
cell per column.
Every field also takes a raw number, so that bad tables can be written. Coefficient tables are
one signed decimal per line.

The packer (``model/``) validates a table with the rules of section 8, reports the code and
index, and writes the image as ``$readmemh`` text, one 32-bit word per line, RSZ in header
word 1. Its validator vectors for the unit test of ``usp_validate`` are one vector a line: the
word (40 hex digits), then in decimal the index, N, active loops, innermost loop end, RSZ and
the expected code. Test cases for the top level are written to ``build/cases/<case>/``:
``image.hex``, ``frames.hex`` (for channel c and frame f, 16 beat words at line ``(c*F +
f)*16``), ``expect.hex`` (spectra in the same layout), ``flags.hex`` (one line per (c, f), bit
0 = saturation) and ``case.txt`` (``key value`` lines: ``program``, ``channels``, ``frames``,
``L``).
