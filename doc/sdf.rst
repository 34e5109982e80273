===================================================
ubiety-spectra: sigma-delta front end specification
===================================================

:Block: ``sdf_top``, eight-channel sigma-delta front end: sinc decimators, comparator filters,
        modulator supervision, channel-tagged sample stream, APB4 register bank
:Clock: one clock ``clk``, 80 MHz (12.5 ns), IHP SG13G2, slow corner 1.08 V / 125 C
:Language: Verilog-2005 RTL; SystemVerilog testbenches and bound checkers

.. contents::
   :depth: 2

1. Overview
===========

Eight isolated sigma-delta modulators deliver one-bit streams. Each channel has a data filter
(sinc order 1..4, decimation ratio 4..256, offset, shift, saturation to Q15) whose samples leave
through one channel-tagged valid/ready stream, and a fast comparator filter (sinc order 1..3,
ratio 1..32) with high and low thresholds and hysteresis for over-current and over-voltage
trips. Supervision flags a missing modulator clock and stuck data. Per channel the modulator
clock is either the block's own output ``sdf_mclk_out`` (clk divided by an even ratio) or the
modulator's clock on ``sdf_mclk_in[c]``. Everything runs on ``clk``: asynchronous inputs pass a
two-flop synchronizer and are edge-detected; there is no second clock domain. An APB4 slave holds
the settings, sticky status (write one to clear), interrupt enables and one level interrupt.

A rising edge on ``sdf_sync_in`` (the drive's PWM sync) restarts the data filters of the channels
that ask for it, so that their decimation instants line up.

::

   sdf_mdat[7:0] ----+
   sdf_mclk_in[7:0] -+--> sdf_sync (2 flops, 17 bits) --+--> sync_pin_q ----------------+
   sdf_sync_in ------+                                  |                               |
                                                        v  mdat, mclk per channel       |
   sdf_mclk_out <-- sdf_clkgen --strobe[c]--> sdf_capture[c] --bit--+                   |
                                                        |           |                   |
                              +-------------------------+-----------+                   |
                              v                         v           v                   |
                        sdf_integ[c]              sdf_cmp[c]   sdf_supervise[c]         |
                        (sinc 1..4, bit rate)     (sinc 1..3)  (clock loss, stuck)      |
                              | request, 33-bit snapshot  | hi/lo     | loss/stuck      |
                              v                           v           v                 v
                        sdf_comb (8-slot TDM, combs,  +--------------------------------------+
                        offset, shift, sat16)  ------>| sdf_regs: APB4 slave, settings,      |
                              | sample, channel, flags| sticky status, interrupt, sync pulse |
                              v                       +--------------------------------------+
                        sdf_fifo (16 deep) --> sdf_out_* stream     PSEL.. PRDATA   sdf_irq
                          (sdf_fifo_mem)

2. Units
========

====================  ========  ================================================================
unit                  prefix    role
====================  ========  ================================================================
``sdf_top``           top\_     pins, unit wiring, eight instances of each per-channel unit
``sdf_rst_sync``      rsync\_   active-low reset: asynchronous assert, two-flop synchronous release
``sdf_sync``          sync\_    two-flop synchronizer for ``WIDTH`` asynchronous inputs
``sdf_clkgen``        clkgen\_  ``sdf_mclk_out`` divider, per-channel internal sample strobes
``sdf_capture``       cap\_     one channel: bit capture in internal or external clock mode
``sdf_integ``         integ\_   one channel: data-filter integrators, decimation, snapshot
``sdf_comb``          comb\_    combs of all channels on an 8-slot schedule, offset, shift, sat16
``sdf_cmp``           cmp\_     one channel: comparator filter, thresholds with hysteresis
``sdf_supervise``     sup\_     one channel: missing-clock timeout, stuck-data run length
``sdf_fifo``          fifo\_    16-sample output FIFO, drop on full, gap flag, stream pins
``sdf_fifo_mem``      fmem\_    16 x 22 storage wrapper (flops), one write and one read port
``sdf_regs``          regs\_    APB4 slave, register map, sticky status, interrupt, sync edge
====================  ========  ================================================================

Naming follows the engine: a wire is named after the unit that drives it, flop outputs end in
``_q``, except the register bank's setting outputs, which carry their field names
(``regs_df_ord``). At the top, per-channel wires are packed buses with channel *c* at ``c*w +: w``.
Shared definitions are in ``rtl/sdf/include/sdf_defs.vh`` (localparams, included inside each
module body); ``model/sdf/sdf_defs.py`` carries the same numbers. The file list is
``rtl/sdf/sdf.f``.

3. Pins of ``sdf_top``
======================

``sdf_mdat``, ``sdf_mclk_in`` and ``sdf_sync_in`` are asynchronous; the APB pins and
``sdf_out_ready`` are synchronous to ``clk``. Every output is a flop output or a constant; no
input reaches an output combinationally. In reset all outputs are 0 except ``PREADY`` (1).

==================  ===  =====  ==============================================================
pin                 dir  width  meaning
==================  ===  =====  ==============================================================
clk                 in   1      80 MHz clock
rst_n               in   1      asynchronous assert, released through ``sdf_rst_sync``
sdf_mdat            in   8      modulator bitstreams; 1 is +1, 0 is -1
sdf_mclk_in         in   8      modulator clocks of channels in external mode, <= clk/4
sdf_mclk_out        out  1      modulator clock for all channels in internal mode
sdf_sync_in         in   1      sync; a rising edge restarts the channels with SYNC_EN (5.3)
PSEL                in   1      APB4 slave, 12-bit byte address, 32-bit data
PENABLE             in   1
PWRITE              in   1
PADDR               in   12
PWDATA              in   32
PSTRB               in   4      byte strobes, honoured on writes
PPROT               in   3      ignored: no protected registers
PRDATA              out  32     flop; zero outside the access phase
PREADY              out  1      constant 1: every transfer completes without wait states
PSLVERR             out  1      flop; zero outside the access phase
sdf_out_valid       out  1      stream: a sample is presented
sdf_out_ready       in   1      stream: the sink takes it at this edge when valid
sdf_out_data        out  16     Q15 sample
sdf_out_chan        out  3      channel of the sample
sdf_out_flags       out  3      bit 0 SAT, bit 1 GAP, bit 2 FIRST (section 8)
sdf_irq             out  1      level interrupt, high while an enabled status bit is set
==================  ===  =====  ==============================================================

One shared ``sdf_mclk_out`` suits a drive: the phase-current and voltage modulators run from
one clock and sample at the same instants; per-channel rates are what external mode is for
(a channel can also take ``sdf_mclk_out`` back through its isolator on ``sdf_mclk_in[c]``).

4. Clocks and bit capture
=========================

Edge numbers below count rising edges of ``clk``; "at edge *x*" means a flop takes its new value
at *x*. ``sdf_sync`` samples ``sdf_mdat``, ``sdf_mclk_in`` and ``sdf_sync_in`` at every edge in
its first flop; the *sample edge* *s_k* of bit *k* is the edge at which that first flop took the
value that becomes bit *k*. The bit is *captured* at edge **c_k = s_k + 3** (``SDF_CAP_LAT``)
in both modes: ``cap_valid_q`` is high for the one cycle after *c_k*, with ``cap_bit_q``.

4.1 Internal mode (CLK.MODE = 0)
--------------------------------

``sdf_clkgen`` divides clk by ``2H``, ``H = GCTRL.MCLK_DIV + 2`` (ratio 4..130, 20 MHz down to
615 kHz): ``sdf_mclk_out`` rises at edge *e*, falls at *e + H*, rises again at *e + 2H*. *H* is
taken at each rising edge, so a new MCLK_DIV acts from the next period. MCLK_EN 0 -> 1 written
at edge *w* gives the first rising edge at *w + 1*. MCLK_EN 1 -> 0 lets the current period finish
(high and low phase) and the output stays low; set again before that, it runs on seamlessly.

Channel *c* samples at **s_k = e + CLK.SDLY** (0..127 clk cycles after the block's own rising
edge), for every rising edge *e*. SDLY covers the isolator's round trip; with ``SDLY >= 2H`` the
channel never captures (and its missing-clock timeout flags it). ``clkgen_strobe_q[c]`` is high in
the cycle after edge *e + SDLY + 2*, so that the capture takes the twice-synchronized data, one
flop later, at *e + SDLY + 3*.

4.2 External mode (CLK.MODE = 1)
--------------------------------

``sdf_mclk_in[c]`` passes the synchronizer with the data. Let *f* be the first edge at which the
first synchronizer flop sees the active level (high for CLK.CKPOL = 0, low for 1) after seeing the
other level at *f - 1*. The bit is the data sampled one edge earlier: **s_k = f - 1**. Modulators
change their data shortly after their active edge (hold time of a few ns); the sample from
before the edge is the stable one. Requirements on ``sdf_mclk_in``: period at least 4 clk cycles
(50 ns), each level at least 1.5 clk cycles. Detected edges are then at least 3 clk cycles apart.

5. Data filter
==============

5.1 Definition
--------------

Bit *k* of channel *c* is ``b[k] = +1`` for ``sdf_mdat`` 1 and ``-1`` for 0, *k* = 0, 1, .. counted
from the filter's start (5.3). With order *N* (DF.ORD, 1..4) and ratio *R* (DF.RATIO_M1 + 1,
4..256), the kernel is the boxcar of length *R* convolved with itself *N* times:
``h_N = ones(R) * .. * ones(R)``, length ``N(R-1) + 1``, sum ``R^N``. Output *m* (m = 0, 1, ..) is
taken at bit ``k_m = (m + 1) R - 1``::

   raw[m] = sum_{j=0}^{N(R-1)} h_N[j] * b[k_m - j]        (b[i] = 0 for i < 0)
   y[m]   = sat16( floor( (raw[m] - DF_OFS) / 2^DF.SHIFT ) )
   SAT[m] = (y[m] was clamped to 32767 or -32768)

The window of output *m* is bits ``k_m - N(R-1) .. k_m``; the first bit of a window is
``(m + 1) R - N(R-1) - 1``. DF_OFS is signed 32 bits, DF.SHIFT 0..31; the subtraction and the
shift are exact (35 bits), the shift is arithmetic (floor). ``|raw| <= R^N <= 2^32``.

Outputs *m* = 0 .. N-2 have windows that reach before bit 0; they are computed (they fill the
comb history) but not emitted. The first emitted output is **m = N - 1** and carries FIRST. An
emitted output goes to the FIFO (section 8) and to the channel's DATA register.

NumPy: ``raw = np.convolve(b, h)[R-1::R]`` over the bits captured so far. Independent check:
``scipy.signal.lfilter(h, 1, b)[R-1::R]`` with ``h`` built by repeated ``np.convolve``.

5.2 Arithmetic
--------------

``sdf_integ`` holds *N* integrators of 33 bits (``SDF_DF_ACC_W`` = 4 x 8 + 1) at the bit rate,
``I_1 += x``, ``I_s += I_(s-1)`` (the new value: no extra delay), x = +1 or -1, modulo 2^33,
never reset while the filter runs. ``sdf_comb`` applies *N* combs ``d_s = d_(s-1) - z_s`` at the
output rate, modulo 2^33. The comb result equals ``raw mod 2^33`` exactly, for every order (a
lower order uses the same width; modular arithmetic keeps the low bits exact). The single value
that 33 signed bits cannot hold is ``raw = +2^32`` (N = 4, R = 256, all 1,021 bits +1); it reads
as ``-2^32``, which needs all bits -1. The newest bit of the window tells them apart:

   ``raw = +2^32`` if the comb result is ``-2^32`` and ``b[k_m] = +1``, else the comb result
   sign-extended (34 bits).

5.3 Start, sync, stop
---------------------

The filter runs while CTRL.EN and CTRL.DF_EN are 1. Bit 0 is the first bit whose capture
cycle (the cycle after *c_k*) is one in which the filter runs and has started:

* Start: EN and DF_EN become 1 with a CTRL write ending at edge *w*: bit 0 is the first bit with
  ``c_k >= w`` (the capture itself starts at *w + 1* when EN rises in that write). With
  CTRL.SYNC_EN = 1 at the start, the filter waits for the first sync event instead; a CTRL
  write ending at *w* that clears SYNC_EN while it waits starts it as above (``c_k >= w``).
* Sync event: a rising edge on ``sdf_sync_in`` (first synchronizer flop high at edge *g*, low at
  *g - 1*) or a write of SYNC_CMD.SW_SYNC ending at edge *w*. ``regs_sync_pulse`` is high in the
  cycle after edge *g + 2* (pin) or *w* (software). Every channel whose filter runs and has
  CTRL.SYNC_EN = 1 restarts: bit 0 is the first bit with ``c_k >= g + 2`` (``SDF_SYNC_LAT``) or
  ``c_k >= w``; integrators, decimation count and comb history start from zero, and the next
  emitted output is again m = N - 1 with FIRST. Outputs complete before the restart (last bit
  earlier) are still emitted. Internal-mode channels sample on the same rising edges of
  ``sdf_mclk_out``, so they decimate on the same modulator periods unless the restart edge falls
  between two channels' capture edges of one period.
* Stop: EN or DF_EN written 0 at edge *w* drops the partial window and any request not yet taken
  by the comb; samples already in the comb pipeline are delivered. An output whose last bit was
  captured at ``c_k <= w - 12`` is delivered; one at ``c_k >= w - 4`` is not; in between it
  depends on the comb slot.

5.4 Comb schedule and throughput
--------------------------------

Worst case: eight channels at clk/4 bits per second and R = 4 give one output per channel every
16 cycles (at least ``4R - 1`` = 15 cycles apart in external mode), 8/16 = 0.5 outputs per cycle.
``sdf_comb`` serves one channel per cycle from a free-running slot counter (0..7, from reset):
channel *c* is served in a cycle with slot = *c* and its request pending (``comb_ack[c]``). A
request waits at most 7 cycles, so each is served before the channel's next one arrives; the
integrator snapshot is never overwritten unserved (asserted). The comb pipeline, one 33-bit
operation per stage, history written back within 6 cycles of service:

=======  ===============================================================================
edge     stage (service cycle ends at edge a)
=======  ===============================================================================
c+1..4   ``sdf_integ``: integrator *s* updated at *c + s*; bits are pipelined, not blocked
c+5      snapshot of ``I_N`` with newest bit and tags; request pending (``integ_req_q``)
a        service cycle is the one after edge a, a in c+5 .. c+12: slot = channel, ``comb_ack``
a+1      snapshot, ORD, OFS, SHIFT of the channel registered
a+2..5   comb stage *s* at *a + 1 + s* reads and rewrites the channel's ``z_s`` (stages above N
         pass the value)
a+6      33 -> 34-bit fix-up (5.2), ``raw - DF_OFS`` (35 bits)
a+7      arithmetic shift, saturation: ``comb_valid_q`` for one cycle
a+8      FIFO write
=======  ===============================================================================

Latency bound (checked by the tests): the sample is presented on ``sdf_out_*`` no later than
edge ``c_k + SDF_DF_LAT_MAX`` (24) after the capture of its last bit, when the FIFO is empty and
the sink ready. The table gives ``c_k + 13 .. c_k + 20``; the exact value depends on the slot.

6. Comparator filter
====================

6.1 Definition
--------------

Same definition as 5.1 with its own order *Nc* (CMP.ORD, 1..3) and ratio *Rc* (CMP.RATIO_M1 + 1,
1..32), bit 0 the first bit captured at ``c_k >= w`` after EN and CMP_EN are both 1 (CTRL write at
*w*); the sync input does not touch it. ``v[m] = sum h_Nc[j] b[k_m - j]``, ``|v| <= 32,768``;
integrators and combs are 16 bits (3 x 5 + 1) with the fix-up of 5.2 at ``2^15``. Outputs m <
Nc - 1 are not compared. With Rc = 1, v is the bit itself.

6.2 Thresholds and hysteresis
-----------------------------

CMP_THR.THR_HI and THR_LO are signed 16 bits, CMP.HYST unsigned 16 bits; comparisons are exact
(18 bits). Each compared output updates two live flags:

===========  ======================================  ======================================
flag         sets (flag 0) when                      clears (flag 1) when
===========  ======================================  ======================================
HI           ``v >= THR_HI``                         ``v < THR_HI - HYST``
LO           ``v <= THR_LO``                         ``v > THR_LO + HYST``
===========  ======================================  ======================================

Otherwise a flag holds. Both flags are 0 while the comparator does not run. The rise of a live
flag sets its sticky status bit (CMP_HI or CMP_LO); clearing the status while the flag stays 1
does not set it again until the flag has cleared and set anew.

6.3 Trip latency
----------------

Let *k* be the last bit of the compared output that sets the flag (the test finds it with the
model), with sample edge *s_k* and capture edge ``c_k = s_k + 3``:

=============================================  =========================  ==================
event                                          edge                       from the pin
=============================================  =========================  ==================
live flag (LIVE register, ``cmp_hi_q``)        ``c_k + 7`` (SDF_CMP_LAT)  ``s_k + 10``
sticky status                                  ``c_k + 8``                ``s_k + 11``
``sdf_irq`` rises (status enabled, none set)   ``c_k + 9``                ``s_k + 12``
=============================================  =========================  ==================

Stages: integrator *s* at *c + s* (s = 1..3), comb stage *s* at *c + 3 + s* (stages above Nc pass
the value), fix-up and compare at *c + 7*. In bits, a step at bit *j* is fully inside the window
of the first output with ``k_m >= j + Nc(Rc-1)``, at most ``Nc(Rc-1) + Rc - 1`` bits later; the
group delay is ``Nc(Rc-1)/2`` bits.

7. Supervision
==============

Per channel while CTRL.EN = 1; both live flags are 0 while EN = 0. An *edge* is a capture: the
internal strobe in internal mode (so a stopped ``sdf_mclk_out`` or SDLY >= 2H is caught), a
detected active edge of ``sdf_mclk_in[c]`` in external mode.

* Missing clock, SUP.TIMEOUT = T (16 bits, 0 = off): let *c* be the last capture edge, or the edge
  *w* of the CTRL write that set EN. With no capture at edges *c + 1 .. c + T*, live LOSS sets at
  edge *c + T + 1*; the next capture *c'* clears it at *c' + 1*.
* Stuck data, SUP.STUCK_N = N (8 bits, 0 = off): the run length counts equal consecutive captured
  bits since EN (first bit: 1; saturates at 255). Live STUCK is the run of the last bit at least
  N: it sets at ``c_k + 1`` when bit *k* makes the run reach N, and clears at ``c_j + 1`` for the
  next bit *j* that differs (with N = 1 it stays set from the first bit on).

Sticky LOSS and STUCK set one edge after their live flag rises, ``SDF_SUP_LAT`` = 2 edges after
*c + T* (loss) or *c_k* (stuck); ``sdf_irq`` rises one edge later.

8. Output FIFO and stream
=========================

Capacity ``SDF_FIFO_DEPTH`` = 16 samples, counting every sample written and not yet taken by the
sink (an output register, if any, counts). A sample offered at an edge where 16 are held is
dropped, even if the head leaves at that same edge; the drop sets the channel's sticky OVF and
its pending-gap bit (sticky OVF at the edge after the drop). The next sample of that channel written
carries GAP and clears the bit.
Samples leave in the order written. ``sdf_out_valid`` holds with its payload until
``sdf_out_ready``; disabling a channel does not remove its samples.

=====  ======  ==================================================================
bit    flag    meaning
=====  ======  ==================================================================
0      SAT     this sample was clamped by sat16
1      GAP     one or more earlier samples of this channel were dropped (full FIFO)
2      FIRST   first emitted output (m = N - 1) after a start or a sync restart
=====  ======  ==================================================================

Word in ``sdf_fifo_mem``: bits 15:0 data, 18:16 channel, 21:19 flags (``SDF_WORD_W`` = 22).
No sample is lost while the sink keeps the backlog under 16; at the worst case rate (0.5 per
cycle) a sink ready 3 cycles in 4 does.

9. Register map
===============

9.1 Access rules
----------------

``PREADY`` is always 1. ``PRDATA`` and ``PSLVERR`` are flops loaded at the edge that ends the
setup phase and cleared at the edge that ends the access phase (``PRDATA`` is 0 for a write); a write acts at the edge that
ends the access phase. Byte lanes with ``PSTRB`` 0 keep their bits; range checks look at the
merged word. Reserved bits read 0 and ignore writes. ``PSLVERR`` = 1, with no state change, for:

* an address outside the map, or ``PADDR[1:0]`` != 0 (read or write; PRDATA 0);
* a write to a read-only register (ID, FIFO_STAT, IRQ_SUM, LIVE, DATA);
* a write to a channel's CLK, DF, DF_OFS, CMP, CMP_THR or SUP while that channel's CTRL.EN is 1:
  settings change only with the channel stopped;
* a write with DF.ORD outside 1..4, DF.RATIO_M1 < 3 or CMP.ORD = 0.

CTRL, GCTRL, FIFO_CTRL, IRQ_EN, IRQ_EN2, SYNC_CMD and the W1C registers are writable at any time.

9.2 Global registers
--------------------

======  ==========  ======  ===========================================================  ===========
addr    register    access  fields                                                       reset
======  ==========  ======  ===========================================================  ===========
0x000   ID          RO      block 0x5344_46 ("SDF") in 31:8, version 1 in 7:0            0x5344_4601
0x004   GCTRL       RW      0 MCLK_EN; 13:8 MCLK_DIV, ratio 2 x (MCLK_DIV + 2)           0
0x008   SYNC_CMD    W       0 SW_SYNC: writing 1 is a sync event (5.3); reads 0          0
0x00C   FIFO_CTRL   RW      4:0 FIFO_THR: level interrupt at level >= THR; 0 off         0
0x010   FIFO_STAT   RO      4:0 LEVEL, samples held (0..16)                              0
0x014   IRQ_SUM     RO      7:0 channel c has an enabled STATUS or STATUS2 bit set;      0
                            8 FIFO level condition enabled and true
0x020   STATUS      W1C     7:0 CMP_HI, 15:8 CMP_LO, 23:16 LOSS, 31:24 STUCK (bit c)     0
0x024   STATUS2     W1C     7:0 OVF (bit c)                                              0
0x028   IRQ_EN      RW      enables, layout of STATUS                                    0
0x02C   IRQ_EN2     RW      7:0 OVF enables; 8 FIFO level enable                         0
0x030   LIVE        RO      live flags, layout of STATUS                                 0
======  ==========  ======  ===========================================================  ===========

A status bit that sets in the edge of its W1C write stays set. ``sdf_irq`` is a flop:
``OR(STATUS & IRQ_EN) | OR(STATUS2[7:0] & IRQ_EN2[7:0]) | (IRQ_EN2[8] & FIFO_THR != 0 &
LEVEL >= FIFO_THR)``, one edge behind its inputs.

9.3 Channel registers, base 0x100 + 0x20 x c
--------------------------------------------

======  ==========  ======  ==========================================================  ===========
offset  register    access  fields                                                      reset
======  ==========  ======  ==========================================================  ===========
0x00    CTRL        RW      0 EN (capture, supervision); 1 DF_EN; 2 CMP_EN; 3 SYNC_EN   0
0x04    CLK         RW\*    0 MODE (0 internal, 1 external); 1 CKPOL (external:         0
                            0 rising, 1 falling); 14:8 SDLY, sample delay 0..127
0x08    DF          RW\*    2:0 ORD 1..4; 15:8 RATIO_M1 3..255 (R = 4..256);            0x0003_3F03
                            20:16 SHIFT 0..31
0x0C    DF_OFS      RW\*    31:0 offset, signed                                         0
0x10    CMP         RW\*    1:0 ORD 1..3; 12:8 RATIO_M1 0..31 (Rc = 1..32);             0x0000_0F03
                            31:16 HYST, unsigned
0x14    CMP_THR     RW\*    15:0 THR_LO, 31:16 THR_HI, signed                           0x7FFF_8000
0x18    SUP         RW\*    15:0 TIMEOUT clk cycles, 0 off; 23:16 STUCK_N bits, 0 off   0
0x1C    DATA        RO      15:0 last emitted sample; 16 its SAT                        0
======  ==========  ======  ==========================================================  ===========

RW\*: locked while CTRL.EN = 1 (9.1). Reset DF is sinc3, R = 64, shift 3 (full scale ``2^18 >>> 3``
= Q15); reset comparator sinc3, Rc = 16, thresholds that never trip. The data filter runs with
EN = DF_EN = 1, the comparator with EN = CMP_EN = 1; either restarts from zero when its run
condition rises. Addresses 0x018, 0x01C, 0x034 .. 0x0FC and 0x200 .. 0xFFC are outside the map.

10. Unit interfaces
===================

Widths in brackets; per-channel units have single-channel ports, bound at the top to element *c*
of the packed buses (``regs_df_ord[3c +: 3]`` and so on). All units take ``clk`` and ``rst_n``
(the synchronized reset) except ``sdf_fifo_mem`` (``clk`` only, data flops without reset).

10.1 ``sdf_top``, ``sdf_rst_sync``, ``sdf_sync #(WIDTH)``
---------------------------------------------------------

``sdf_top``: the pins of section 3. ``sdf_rst_sync``: ``clk``, ``rst_n`` (pin), ``rsync_rst_n``
(out). ``sdf_sync``:

==============  ===  =======  ===============================================================
port            dir  width    meaning
==============  ===  =======  ===============================================================
sync_async_in   in   WIDTH    asynchronous inputs
sync_q          out  WIDTH    after two flops, reset 0
==============  ===  =======  ===============================================================

One instance, WIDTH 17: bits 7:0 ``sdf_mdat``, 15:8 ``sdf_mclk_in``, 16 ``sdf_sync_in``; the top
names the slices ``sync_mdat_q``, ``sync_mclk_q``, ``sync_pin_q``.

10.2 ``sdf_clkgen``
-------------------

==================  ===  =====  ==============================================================
port                dir  width  meaning
==================  ===  =====  ==============================================================
regs_mclk_en        in   1      GCTRL.MCLK_EN
regs_mclk_div       in   6      GCTRL.MCLK_DIV
regs_sdly           in   56     CLK.SDLY of the eight channels
clkgen_mclk_q       out  1      ``sdf_mclk_out``
clkgen_strobe_q     out  8      channel c: high in the cycle after edge e + SDLY + 2 (4.1)
==================  ===  =====  ==============================================================

10.3 ``sdf_capture``
--------------------

==================  ===  =====  ==============================================================
port                dir  width  meaning
==================  ===  =====  ==============================================================
regs_en             in   1      CTRL.EN
regs_mode           in   1      CLK.MODE
regs_ckpol          in   1      CLK.CKPOL
clkgen_strobe_q     in   1      internal strobe of this channel
sync_mdat_q         in   1      synchronized data
sync_mclk_q         in   1      synchronized modulator clock
cap_valid_q         out  1      high for one cycle after the capture edge c_k
cap_bit_q           out  1      bit k (1 = +1), held until the next capture
==================  ===  =====  ==============================================================

Holds the one-flop data delay and the clock's previous level for edge detection; both run with
EN = 0 so that the first edge after enable is detected.

10.4 ``sdf_integ``
------------------

==================  ===  =====  ==============================================================
port                dir  width  meaning
==================  ===  =====  ==============================================================
regs_run            in   1      CTRL.EN and CTRL.DF_EN
regs_sync_en        in   1      CTRL.SYNC_EN
regs_sync_pulse     in   1      sync event (5.3)
regs_ord            in   3      DF.ORD
regs_ratio_m1       in   8      DF.RATIO_M1
cap_valid_q         in   1
cap_bit_q           in   1
comb_ack            in   1      the comb takes the request in this cycle
integ_req_q         out  1      request pending, from edge c + 5 until the ack
integ_snap_q        out  33     ``I_N`` at the output's last bit
integ_newest_q      out  1      that last bit (fix-up of 5.2)
integ_fresh_q       out  1      first output after a (re)start: the comb uses zero history
integ_emit_q        out  1      output index m >= N - 1
integ_first_q       out  1      m = N - 1
==================  ===  =====  ==============================================================

A restart travels with its first bit through the integrator pipeline (each stage takes zero as
its old value for that bit), so bits of the old phase still in flight complete undisturbed.

10.5 ``sdf_comb``
-----------------

==================  ===  =====  ==============================================================
port                dir  width  meaning
==================  ===  =====  ==============================================================
integ_req_q         in   8      per channel, the ``sdf_integ`` outputs of 10.4
integ_snap_q        in   264
integ_newest_q      in   8
integ_fresh_q       in   8
integ_emit_q        in   8
integ_first_q       in   8
regs_df_ord         in   24     DF.ORD per channel
regs_df_shift       in   40     DF.SHIFT per channel
regs_df_ofs         in   256    DF_OFS per channel
comb_ack            out  8      slot = c and request c pending (combinational)
comb_valid_q        out  1      an emitted sample, one cycle
comb_chan_q         out  3
comb_data_q         out  16
comb_sat_q          out  1
comb_first_q        out  1
==================  ===  =====  ==============================================================

History: 8 x 4 x 33 flops, inside the unit. Outputs with emit = 0 update the history and raise
no ``comb_valid_q``.

10.6 ``sdf_cmp``
----------------

==================  ===  =====  ==============================================================
port                dir  width  meaning
==================  ===  =====  ==============================================================
regs_run            in   1      CTRL.EN and CTRL.CMP_EN
regs_ord            in   2      CMP.ORD
regs_ratio_m1       in   5      CMP.RATIO_M1
regs_thr_hi         in   16
regs_thr_lo         in   16
regs_hyst           in   16
cap_valid_q         in   1
cap_bit_q           in   1
cmp_hi_q            out  1      live HI flag, at edge c_k + 7 (6.3)
cmp_lo_q            out  1      live LO flag
==================  ===  =====  ==============================================================

10.7 ``sdf_supervise``
----------------------

==================  ===  =====  ==============================================================
port                dir  width  meaning
==================  ===  =====  ==============================================================
regs_en             in   1      CTRL.EN
regs_timeout        in   16     SUP.TIMEOUT
regs_stuck_n        in   8      SUP.STUCK_N
cap_valid_q         in   1
cap_bit_q           in   1
sup_loss_q          out  1      live LOSS
sup_stuck_q         out  1      live STUCK
==================  ===  =====  ==============================================================

10.8 ``sdf_fifo`` and ``sdf_fifo_mem``
--------------------------------------

``sdf_fifo``: inputs ``comb_valid_q``, ``comb_chan_q[3]``, ``comb_data_q[16]``, ``comb_sat_q``,
``comb_first_q`` and ``sdf_out_ready``; outputs the ``sdf_out_*`` pins and

==================  ===  =====  ==============================================================
port                dir  width  meaning
==================  ===  =====  ==============================================================
fifo_drop_q         out  8      channel c: one-cycle pulse after a dropped sample
fifo_level_q        out  5      samples held, 0..16
fifo_mem_wr_en      out  1      to ``sdf_fifo_mem``
fifo_mem_wr_addr    out  4
fifo_mem_wr_data    out  22
fifo_mem_rd_addr    out  4
fmem_rd_data        in   22     combinational read of ``fifo_mem_rd_addr``
==================  ===  =====  ==============================================================

``sdf_fifo_mem``: ``clk`` and the five ``fifo_mem_*``/``fmem_*`` ports above; 16 x 22 flops,
write at the edge, combinational read.

10.9 ``sdf_regs``
-----------------

Inputs: the APB pins, ``sync_pin_q``, ``cmp_hi_q[8]``, ``cmp_lo_q[8]``, ``sup_loss_q[8]``,
``sup_stuck_q[8]``, ``fifo_drop_q[8]``, ``fifo_level_q[5]``, ``comb_valid_q``, ``comb_chan_q[3]``,
``comb_data_q[16]``, ``comb_sat_q`` (for DATA). Outputs: PRDATA, PREADY, PSLVERR, ``regs_irq_q``
(pin ``sdf_irq``) and, all flops:

==================  =====  ========================================
port                width  field (per channel: packed, channel c at c*w +: w)
==================  =====  ========================================
regs_mclk_en        1      GCTRL.MCLK_EN
regs_mclk_div       6      GCTRL.MCLK_DIV
regs_ch_en          8      CTRL.EN
regs_df_run         8      CTRL.EN and CTRL.DF_EN
regs_cmp_run        8      CTRL.EN and CTRL.CMP_EN
regs_sync_en        8      CTRL.SYNC_EN
regs_sync_pulse     1      sync event (5.3), one cycle
regs_mode           8      CLK.MODE
regs_ckpol          8      CLK.CKPOL
regs_sdly           56     CLK.SDLY
regs_df_ord         24     DF.ORD
regs_df_ratio_m1    64     DF.RATIO_M1
regs_df_shift       40     DF.SHIFT
regs_df_ofs         256    DF_OFS
regs_cmp_ord        16     CMP.ORD
regs_cmp_ratio_m1   40     CMP.RATIO_M1
regs_cmp_hyst       128    CMP.HYST
regs_thr_hi         128    CMP_THR.THR_HI
regs_thr_lo         128    CMP_THR.THR_LO
regs_timeout        128    SUP.TIMEOUT
regs_stuck_n        64     SUP.STUCK_N
==================  =====  ========================================

Sticky bits set on the rise of a live flag (a flop of the previous value per flag) or on a
``fifo_drop_q`` pulse. The sync pin's edge detect is here: ``regs_sync_pulse`` is high in the
cycle after edge *g + 2*.

11. Verification
================

Testbench models, in plain modules so that the top bench runs in Verilator and Icarus:

* a second-order sigma-delta modulator per channel (``model/sdf/sdf_mod2.py``: two
  integrators, one-bit quantizer, double precision), driven by sine plus uniform noise,
  amplitude up to 0.9 of full scale; its bitstreams are written to files and replayed by the
  bench's per-channel source. Per channel: mode, rate (internal: MCLK_DIV; external: own period
  >= 4 cycles, own phase), output delay after its clock edge, clock loss (clock held) and stuck
  data injected on command. The bench records every bit with its sample edge *s_k*.
* a stream sink with random back-pressure (``+ready_pct``), checking valid/payload hold;
* an APB4 master with random legal and illegal accesses (undefined addresses, misaligned,
  read-only, locked, out-of-range fields, partial strobes), checking PRDATA and PSLVERR against a
  register model;
* reset in operation, random initial state, a cycle watchdog.

Expected values come from ``model/sdf/``: a NumPy model of sections 5 to 8 from the recorded
bits (data outputs and flags, comparator flags with their edges ``s_k + 10 .. 12``, supervision
edges), checked against ``scipy.signal.lfilter`` with ``h_N`` and decimation. Targets measured:
all eight channels at clk/4 with any R 4..256 and N 1..4, every bit captured and every output
delivered bit-exact in order (no GAP when the sink keeps up); every comparator trip at exactly the
edges of 6.3; the latency bound of 5.4.

Bound checkers and proofs (SymbiYosys, each also as concurrent SVA in Verilator):

* FIFO: level <= 16; a sample offered at full is dropped with ``fifo_drop_q`` of its channel
  (never silently); level changes by write minus pop; valid and payload hold until ready.
* APB: PREADY = 1; PRDATA and PSLVERR zero outside the access phase; no register changes on a
  transfer with PSLVERR; a locked register does not change while its channel's EN is 1.
* Comparator: the HI and LO hysteresis state machines change only at a compared output, set only
  when ``v >= THR_HI`` (``v <= THR_LO``), clear only when ``v < THR_HI - HYST``
  (``v > THR_LO + HYST``); a sticky bit rises only with its live flag.
* Comb schedule: a pending request is acked within 8 cycles and never overwritten unserved.

``make formal`` proves the first three groups without a depth bound; the comb schedule is a
bound checker of the top bench only (``sdf_comb_chk``), with no proof. Each proof's concurrent-SVA
twin runs in a Verilator bench with random stimulus (``tb/sdf/unit/formal_sva_<unit>/``):

==========  ===========================================================  ===================
proof       what is proved                                               engine
==========  ===========================================================  ===================
sdf_fifo    ``sdf_fifo`` with ``sdf_fifo_mem``: level = samples written  k-induction with
            and not taken, <= 16; valid whenever one is held; a sample   lemmas (yices)
            offered at 16 gives its channel's drop pulse and GAP on
            that channel's next sample; hold until ready; a freely
            chosen watched sample reaches the head intact after exactly
            the samples written before it (none lost, duplicated,
            passed)
sdf_regs    ``sdf_regs`` against a register model of section 9: PREADY;  k-induction with
            PRDATA, PSLVERR zero outside the access phase, PSLVERR       lemmas (yices)
            exactly by 9.1, read data as in the setup cycle, 0 for a
            write or an error; settings outputs, STATUS and STATUS2
            (write one to clear) follow the model; no change on
            PSLVERR; locks; a sticky bit rises only with its source;
            ``sdf_irq`` and the sync event one edge behind
sdf_cmp     ``sdf_cmp``: flags change only at a compared output (edge    k-induction with
            ``c_k + 7``) or on a stop, 0 after a stop, and there follow  lemmas (yices)
            the table of 6.2; v is cut from the filter and free in
            ``|v| <= 32,768``; settings held while running
==========  ===========================================================  ===================

``make mutants`` also runs the sigma-delta front end's ten one-line faults (``SC01`` .. ``SD05``
in ``tests/mutants/mutants.tsv``, five control and five datapath, drawn from
``tests/mutants/candidates.txt``); ``make coverage`` measures ``rtl/sdf/*.v`` from the unit
and top tests (``tb/sdf/coverage.mk``, exclusions in ``tb/sdf/coverage_exclusions.txt``) against
the same 90 % line and branch goal. The block has no cover points of its own.
