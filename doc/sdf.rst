===================================================
ubiety-spectra: sigma-delta front end specification
===================================================

:Block: ``sdf_top``, eight-channel sigma-delta front end: sinc decimators, comparator filters
        with event filters, Manchester decoders, modulator supervision, channel-tagged sample
        stream, APB4 register bank
:Release: 1.1 (ID version 2)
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
trips, each flag behind its own majority-vote event filter. Supervision flags a missing modulator
clock, stuck data and Manchester decode errors. Per channel the bit clock is the block's own
output ``sdf_mclk_out`` (clk divided by an even ratio), the modulator's clock on
``sdf_mclk_in[c]``, or recovered from a Manchester-coded data line. Everything runs on ``clk``:
asynchronous inputs pass a two-flop synchronizer and are edge-detected; there is no second clock
domain. An APB4 slave holds the settings, sticky status (write one to clear), interrupt enables
and one level interrupt.

Release 1.1 adds, against release 1.0:

* a fixed data-filter latency: every sample enters the output FIFO exactly ``SDF_DF_LAT`` = 20
  edges after the capture of its window's last bit, whatever the channel and comb slot (5.4);
* live updates: DF_OFS, DF.SHIFT, CMP_THR and CMP.HYST can be written while the filter runs;
  the write is staged in a shadow register and takes effect at the next output boundary (5.5,
  6.5, 9.4);
* a comparator event filter per flag: majority vote of *T* out of the last *W* decisions (6.3);
* a third clock mode, Manchester-coded input, with a decode-error counter and sticky status (4.3,
  7);
* the behaviour of settings changes and of the live flags at reset release (3.1, 4.5), and a
  simulation-only metastability model of the synchronizer (4.4).

A rising edge on ``sdf_sync_in`` (the drive's PWM sync) restarts the data filters of the channels
that ask for it, so that their decimation instants line up.

::

   sdf_mdat[7:0] ----+
   sdf_mclk_in[7:0] -+--> sdf_sync (2 flops, 17 bits) --+--> sync_pin_q ------------------+
   sdf_sync_in ------+                                  |                                 |
                                                        v  mdat, mclk per channel         |
                                          sdf_mdec[c] (Manchester)                        |
                                                        |                                 |
   sdf_mclk_out <-- sdf_clkgen --strobe[c]--> sdf_capture[c] --bit--+                     |
                                                        |           |                     |
                              +-------------------------+-----------+                     |
                              v                         v           v                     |
                        sdf_integ[c]              sdf_cmp[c]   sdf_supervise[c]           |
                        (sinc 1..4, bit rate)     (sinc 1..3)  (clock loss, stuck,        |
                              | request, snapshot,   |  over/   decode errors)            |
                              | age, boundary        |  under        |                    |
                              |                sdf_evf[c] x 2        |                    |
                              v                (HI, LO vote)         v                    v
                        sdf_comb (8-slot TDM, combs,  +----------------------------------------+
                        offset, shift, sat16, hold    | sdf_regs: APB4 slave, settings and     |
                        to the fixed latency) ------->| shadows, sticky status, interrupt,     |
                              | 8 samples per edge    | decode-error counters, sync pulse      |
                              v                       +----------------------------------------+
                        sdf_fifo (16 deep, up to 8 writes per edge) --> sdf_out_* stream
                          (sdf_fifo_mem)                       PSEL.. PRDATA   sdf_irq

2. Units
========

====================  ========  ================================================================
unit                  prefix    role
====================  ========  ================================================================
``sdf_top``           top\_     pins, unit wiring, eight instances of each per-channel unit
``sdf_rst_sync``      rsync\_   active-low reset: asynchronous assert, two-flop synchronous release
``sdf_sync``          sync\_    two-flop synchronizer for ``WIDTH`` asynchronous inputs, with the
                                simulation-only metastability model (4.4)
``sdf_clkgen``        clkgen\_  ``sdf_mclk_out`` divider, per-channel internal sample strobes
``sdf_mdec``          mdec\_    one channel: Manchester decoder, bit recovery, decode errors
``sdf_capture``       cap\_     one channel: bit capture in internal, external or Manchester mode
``sdf_integ``         integ\_   one channel: data-filter integrators, decimation, snapshot
``sdf_comb``          comb\_    combs of all channels on an 8-slot schedule, offset, shift, sat16,
                                hold of every result to the fixed latency
``sdf_cmp``           cmp\_     one channel: comparator filter, decisions, hysteresis flags
``sdf_evf``           evf\_     one flag of one channel: majority-vote event filter or bypass
``sdf_supervise``     sup\_     one channel: missing-clock timeout, stuck-data run length, decode
                                error events
``sdf_fifo``          fifo\_    16-sample output FIFO, up to eight writes per edge, drop on full,
                                gap flag, stream pins
``sdf_fifo_mem``      fmem\_    16 x 22 storage wrapper (flops), eight write ports, one read port
``sdf_regs``          regs\_    APB4 slave, register map, shadows, sticky status, interrupt, sync
                                edge, decode-error counters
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
sdf_mdat            in   8      modulator bitstreams; 1 is +1, 0 is -1; Manchester-coded in
                                Manchester mode (4.3)
sdf_mclk_in         in   8      modulator clocks of channels in external mode, <= clk/4
sdf_mclk_out        out  1      modulator clock for all channels in internal mode
sdf_sync_in         in   1      sync; a rising edge restarts the channels with SYNC_EN (5.3);
                                high and low each at least 1.5 clk cycles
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

3.1 Reset release
-----------------

``rst_n`` low clears every flop at once (asynchronous assert); ``sdf_rst_sync`` releases the
block two ``clk`` edges after ``rst_n`` rises. At release and until software enables a channel:

* every register holds its reset value (section 9); CTRL.EN = 0 in every channel, so nothing is
  captured, no filter runs, no shadow set is pending;
* LIVE reads 0: the comparator flags (and their event filters) are 0 while the comparator does
  not run, LOSS and STUCK are 0 while EN = 0 (6.2, 7); STATUS, STATUS2 and ``sdf_irq`` are 0,
  and no sticky bit sets at release, since the live flags' previous values also reset to 0;
* the synchronizer flops reset to 0, so a pin that is high at release is seen as a change to 1
  two edges later: ``sdf_sync_in`` high at release gives one sync event (5.3), which restarts
  nothing because no filter runs.

4. Clocks and bit capture
=========================

Edge numbers below count rising edges of ``clk``; "at edge *x*" means a flop takes its new value
at *x*. ``sdf_sync`` samples ``sdf_mdat``, ``sdf_mclk_in`` and ``sdf_sync_in`` at every edge in
its first flop; the *sample edge* *s_k* of bit *k* is the edge at which that first flop took the
value that becomes bit *k*. The bit is *captured* at edge **c_k = s_k + 3** (``SDF_CAP_LAT``)
in all three modes: ``cap_valid_q`` is high for the one cycle after *c_k*, with ``cap_bit_q``.
The clock mode of a channel is CLK.MAN and CLK.MODE together (``SDF_MODE_*``):

=======  ========  ===========  ===================================================
CLK.MAN  CLK.MODE  clock mode   bit clock
=======  ========  ===========  ===================================================
0        0         internal     ``sdf_mclk_out``, sampled SDLY cycles after its edge
0        1         external     ``sdf_mclk_in[c]``, synchronized and edge-detected
1        0         Manchester   recovered from ``sdf_mdat[c]`` (4.3)
1        1         (refused)    a CLK write with both bits set gets PSLVERR (9.1)
=======  ========  ===========  ===================================================

4.1 Internal mode (CLK.MAN = 0, CLK.MODE = 0)
---------------------------------------------

``sdf_clkgen`` divides clk by ``2H``, ``H = GCTRL.MCLK_DIV + 2`` (ratio 4..130, 20 MHz down to
615 kHz): ``sdf_mclk_out`` rises at edge *e*, falls at *e + H*, rises again at *e + 2H*. *H* is
taken at each rising edge, so a new MCLK_DIV acts from the next period. MCLK_EN 0 -> 1 written
at edge *w* gives the first rising edge at *w + 1*. MCLK_EN 1 -> 0 lets the current period finish
(high and low phase) and the output stays low; set again before that, it runs on seamlessly.
A GCTRL write ending at edge *e* acts after it: whether a period starts at *e*, and its *H*,
follow the MCLK_EN and MCLK_DIV in force before the write.

Channel *c* samples at **s_k = e + CLK.SDLY** (0..127 clk cycles after the block's own rising
edge), for every rising edge *e*. SDLY covers the isolator's round trip; with ``SDLY >= 2H`` the
channel never captures (and its missing-clock timeout flags it). ``clkgen_strobe_q[c]`` is high in
the cycle after edge *e + SDLY + 2*, so that the capture takes the twice-synchronized data, one
flop later, at *e + SDLY + 3*.

4.2 External mode (CLK.MAN = 0, CLK.MODE = 1)
---------------------------------------------

``sdf_mclk_in[c]`` passes the synchronizer with the data. Let *f* be the first edge at which the
first synchronizer flop sees the active level (high for CLK.CKPOL = 0, low for 1) after seeing the
other level at *f - 1*. The bit is the data sampled one edge earlier: **s_k = f - 1**. Modulators
change their data shortly after their active edge (hold time of a few ns); the sample from
before the edge is the stable one while the clock pin's path to its first flop is not longer than
the data pin's by more than that hold time. The block's timing constraints bound that difference
to 2 ns (the two flops' setup and hold included), so external mode assumes the data held at least
2 ns after the active edge at the block's pins, the isolator's channel-to-channel skew taken off.
Requirements on ``sdf_mclk_in``: period at least 4 clk cycles (50 ns), each level at least 1.5 clk
cycles. Detected edges are then at least 3 clk cycles apart. A modulator clock outside these limits
can bring bits faster than the data filter takes them: a new integrator snapshot then overwrites
one still waiting for the comb, and the comb's hold register is overwritten while busy, so samples
are lost or wrong and the fixed latency of 5.4 does not hold, with no status bit to show it.

4.3 Manchester mode (CLK.MAN = 1, CLK.MODE = 0)
-----------------------------------------------

Modulators that send clock and data over one isolated channel code each bit as a level pair with
a transition in the middle of the bit period; a transition at the bit boundary appears only
between two equal bits. ``sdf_mdec`` recovers the bit clock from the data line ``sdf_mdat[c]``
alone (``sdf_mclk_in[c]`` and CLK.SDLY are not used; ``sdf_mclk_out`` may clock the modulator,
but the decoder does not rely on it).

* Coding: CLK.CKPOL = 0 is the IEEE 802.3 convention, a 1 (+1) is a rising mid-bit transition and
  a 0 (-1) a falling one; CLK.CKPOL = 1 is the inverse (G. E. Thomas) convention.
* Nominal bit period: CLK.MPER = *P* clk cycles, 8..255 (bit rate clk/8 = 10 Mbit/s down to
  314 kbit/s). A CLK write with MAN = 1 and MPER < 8 gets PSLVERR.

A *transition* is a first-flop edge *t* whose value differs from the one at *t - 1*. Intervals are
counted in first-flop edges. The decoder is *unlocked* or *locked* with a reference *r* (the
edge of the last mid-bit transition); *q* is the edge of the last transition of any kind:

1. Start: while CTRL.EN = 0 or the mode is not Manchester the decoder is unlocked with no
   previous transition. With EN written 1 at edge *w*, it processes the transitions at edges
   *t >= w - 1*; the first one only becomes *q*.
2. Unlocked: a transition at *t* with ``3P <= 4 (t - q) <= 5P`` (one full bit period since the
   previous transition: only a mid-bit transition can follow one) is the mid-bit transition of a
   bit: **s_k = t**, the bit is captured at *c_k = t + 3*, and the decoder locks with *r = t*.
   Every transition sets *q = t*.
3. Locked: a transition at *t* with ``4 (t - r) < 3P`` is a boundary transition (or a glitch) and
   is ignored. The first transition with ``3P <= 4 (t - r) <= 5P`` is the next mid-bit
   transition: **s_k = t**, bit captured, *r = t*.
4. Decode error: locked, with no transition in ``3P <= 4 (t - r) <= 5P``, the decoder takes the
   first-flop edge ``t_e = r + floor(5P/4) + 1`` as a bit period without a mid-bit transition: a
   decode error, ``mdec_err_q`` high for the cycle after edge ``t_e + 2``, and the decoder unlocks
   (a transition at *t_e* itself becomes *q*, with no lock test). No bit is captured for that
   period; bits resume after the next lock (step 2).

The bit value is the first-flop level at *s_k* (after the transition) for CKPOL = 0, its inverse
for CKPOL = 1. ``mdec_take_q`` is high in the cycle after edge *s_k + 2* and ``sdf_capture`` takes
it at *c_k = s_k + 3*, as in the other modes.

Limits, with sampling jitter of one edge on every transition: the modulator's bit period *P'*
(clk cycles) and its duty must give mid-to-mid intervals ``P' +- 1`` inside ``[3P/4, 5P/4]`` and
half-bit intervals ``P'/2 + 1 < 3P/4``; each level at least 1.5 clk cycles. With *P' = P* this
holds for every *P* >= 8; the tolerance on *P'* is 7..9 at *P* = 8 and about +-20 % for *P* >= 32.
Decoded bits are at least ``ceil(3P/4)`` >= 6 edges apart. A constant line gives no bits (missing
clock, 7); a coding or rate fault gives decode errors (7).

4.4 Synchronizer metastability model (simulation only)
------------------------------------------------------

``sdf_sync`` carries a simulation model of the first flop's metastability, compiled only where
the macro ``SYNTHESIS`` is not defined (synthesis, the elaboration checks and the flow define it,
so none of them sees the model). It is off by default; the testbench switches it on:

* ``+sdf_meta``: model on (the random top tests use it; the directed tests leave it off);
* ``+sdf_meta_seed=N``: seed of the model's draws (decimal, 32-bit, default 1).

When on, the model draws at every falling edge of ``clk`` one 32-bit word per 32 input bits
(bit *i* of the draws for input bit *i*) from a 32-bit xorshift generator, ``x ^= x << 13;
x ^= x >> 17; x ^= x << 5``, started at the seed (0 taken as 1), so that Verilator and Icarus
draw the same sequence; at the next rising edge, an
input bit that differs from the first flop, and was not held at the previous rising edge, is
held (the first flop keeps its old value) when its draw bit is 1, probability 1/2. A held bit
takes the input at the next edge (if the input still differs), so an input change is delayed
by at most one edge. The sample edge *s_k*, the sync edge *g* and every latency of this
specification are defined from the first flop's actual value, so they hold unchanged; only the
mapping from the pin's change to *s_k* moves by zero or one edge. In reset
the model's hold state is cleared. The generator is started from the seed once, at time 0, and
is not reset: it steps at every falling edge of ``clk``, in reset too, so a reset in operation
does not restart the draws; a run is repeated exactly by the same seed and the same stimulus
from time 0 (simulation only: the model is not in the design).

4.5 Changing the clock settings
-------------------------------

CLK (MODE, MAN, CKPOL, SDLY, MPER) and GCTRL.MCLK_DIV are the only settings of the bit clock.
CLK is structural: a write while the channel's CTRL.EN = 1 gets PSLVERR and changes nothing
(9.1), so a CLK change happens with the channel stopped and acts as follows:

* SDLY: the strobe of channel *c* follows the new delay from the edge after the write (the
  strobe pipeline holds at most two strobes of the old delay, both before the next CTRL write
  can end). Nothing is captured while EN = 0, so every bit captured after the next enable has
  ``s_k = e + SDLY`` with the new SDLY; no bit is sampled twice or from the old delay.
* CKPOL in external mode: the edge detector compares the synchronized clock level and its
  previous level (both kept running with EN = 0) against the CKPOL in force in the same cycle,
  so the new polarity applies from the edge after the write: after the next enable the first
  bit is taken at the first edge *f* of 4.2 with the new active level whose capture edge *c_k*
  is after the write that sets EN. A polarity change never makes an edge by itself: a level
  already active at the enable is not an edge until the other level has been seen.
* CKPOL in Manchester mode selects the coding convention; MODE, MAN and MPER: the decoder is
  unlocked while EN = 0 and starts from step 1 of 4.3 with the new values at the next enable.
* GCTRL.MCLK_DIV may change at any time (4.1): a new *H* acts from the next rising edge of
  ``sdf_mclk_out``; the sample instants of running internal-mode channels follow it.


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
emitted output goes to the FIFO (section 8) and to the channel's DATA register. DF_OFS and
DF.SHIFT are the values in force for output *m* (5.5).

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
  ``c_k >= w``, or ``c_k >= w + 1`` when that write raises EN. With CTRL.SYNC_EN = 1 at the
  start, the filter waits for the first sync event instead; a CTRL write ending at *w* that
  clears SYNC_EN while it waits starts it as above (``c_k >= w``).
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
  by the comb; samples already in the comb pipeline or its hold stage are delivered, each at its
  fixed edge ``c_k + 20``. An output whose last bit was captured at ``c_k <= w - 12`` is
  delivered; one at ``c_k >= w - 4`` is not; in between it depends on the comb slot (delivered
  when its service edge *a* of 5.4 is at most *w*). A staged offset and shift set becomes in
  force at edge *w + 1* (5.5).

5.4 Comb schedule, fixed latency and throughput
-----------------------------------------------

Worst case: eight channels at clk/4 bits per second and R = 4 give one output per channel every
16 cycles (at least ``4R - 1`` = 15 cycles apart in external mode), 8/16 = 0.5 outputs per cycle.
``sdf_comb`` serves one channel per cycle from a free-running slot counter (0..7, from reset):
channel *c* is served in a cycle with slot = *c* and its request pending (``comb_ack[c]``). A
request waits at most 7 cycles, so each is served before the channel's next one arrives; the
integrator snapshot is never overwritten unserved (asserted). The wait is the request's *age*
(``integ_age_q``, 0 in the first cycle of the request, 7 at most). The comb pipeline, one 33-bit
operation per stage, history written back within 6 cycles of service, then a hold that makes
up the age:

=======  ===============================================================================
edge     stage (*c* = ``c_k`` of the output's last bit; service cycle ends at edge *a*)
=======  ===============================================================================
c+1      ``sdf_integ`` takes the bit; the last bit of a window raises ``integ_bound_q`` (5.5)
c+1..4   ``sdf_integ``: integrator *s* updated at *c + s*; bits are pipelined, not blocked
c+5      snapshot of ``I_N`` with newest bit and tags; request pending (``integ_req_q``), age 0
a        service cycle is the one after edge a, a = c+5+age in c+5 .. c+12: slot = channel,
         ``comb_ack``
a+1      snapshot, age, ORD, OFS, SHIFT of the channel registered
a+2..5   comb stage *s* at *a + 1 + s* reads and rewrites the channel's ``z_s`` (stages above N
         pass the value)
a+6      33 -> 34-bit fix-up (5.2), ``raw - DF_OFS`` (35 bits)
a+7      arithmetic shift, saturation; an emitted result with age 7 (a+7 = c+19) goes straight
         to the channel's output register, one with age < 7 into the channel's hold register
         for ``7 - age`` edges
c+19     the channel's output register: ``comb_valid_q[ch]`` high for one cycle, with
         ``comb_data_q``, ``comb_sat_q``, ``comb_first_q`` of that channel
c+20     the FIFO takes the sample (``SDF_DF_LAT``); the channel's DATA register loads it
=======  ===============================================================================

**Fixed latency** (``SDF_DF_LAT`` = 20): every emitted output of every channel, whatever its comb
slot, enters the FIFO at exactly edge ``c_k + 20`` (``s_k + 23``) after the capture of its
window's last bit *k*, and the channel's DATA register shows it from that edge. It is presented on
``sdf_out_*`` from that edge when nothing is ahead of it in the FIFO (section 8), otherwise from
the edge at which the sink takes the sample ahead of it: the stream latency beyond 20 is FIFO
queueing only. Outputs of different channels whose last bits were captured at the same edge
enter the FIFO at the same edge, lowest channel first (8). The hold register of a channel is free
again before that channel's next result (results of one channel are at least 15 edges apart, a
result waits at most 7). Release 1.0 bound ``SDF_DF_LAT_MAX`` = 24 is kept as a constant and
holds.

5.5 Live offset and shift
-------------------------

DF_OFS and DF.SHIFT form one *offset set* per channel, held twice in ``sdf_regs``: the set
*in force* (``regs_df_ofs``, ``regs_df_shift``, what the comb uses) and the *next* set (the
shadow). Every accepted write of DF_OFS or DF (whose ORD and RATIO_M1 can change only with
EN = 0, 9.1) writes its offset or shift into the next set (strobed lanes merged into the next
set's word):

* filter not running (EN = 0 or DF_EN = 0): the write goes to both sets at the edge *w* that ends
  it; nothing is pending;
* filter running: the write goes to the next set only and sets the channel's DF_PEND (9.4). The
  whole next set becomes in force, both fields together, at the channel's next *output boundary*:
  edge ``b_m = c_{k_m} + 2`` (``SDF_DF_BOUND_LAT``), one edge after ``sdf_integ`` takes the last
  bit ``k_m`` of an output window (every output *m*, emitted or not); DF_PEND clears at that
  edge. Writes before that boundary merge into the same pending set.

Output *m* uses the set in force after its boundary edge *b_m*: a write ending at edge *w*
while the filter runs is used from the first output *m* with ``b_m > w`` on. An output is never
computed with a mix of old and new values, and the set never changes inside an output's
computation: the comb reads it at ``a + 1`` <= ``c_{k_m} + 13``, before the
next boundary (``>= c_{k_m} + 17``). A write that ends at a boundary edge itself belongs to the
next boundary.

Pending set at a stop: when the filter stops (EN or DF_EN written 0 at edge *w*), a pending set
becomes in force at edge *w + 1* and DF_PEND clears there. Samples still in the comb pipeline
then keep the set they read (5.3). A sync restart is no boundary: the pending set waits for the next
output boundary. Reset clears both sets to the reset values.

A staged set commits only at an output boundary or at a stop, never otherwise. A boundary needs
captured bits, so the set stays pending (DF_PEND = 1) for as long as no output window
completes: while the filter waits for its first sync event (5.3), with a lost modulator clock
(``sdf_mclk_out`` stopped in internal mode, no active edge on ``sdf_mclk_in[c]`` in external
mode), with ``SDLY >= 2H`` (4.1), or with a Manchester decoder that never locks (4.3). Software
reads DF_PEND and may stop the filter (EN or DF_EN written 0 at edge *w*), which commits the
set at edge *w + 1*.

6. Comparator filter
====================

6.1 Definition
--------------

Same definition as 5.1 with its own order *Nc* (CMP.ORD, 1..3) and ratio *Rc* (CMP.RATIO_M1 + 1,
1..32), bit 0 the first bit captured at ``c_k >= w`` after EN and CMP_EN are both 1 (CTRL write at
*w*); the sync input does not touch it. ``v[m] = sum h_Nc[j] b[k_m - j]``, ``|v| <= 32,768``;
integrators and combs are 16 bits (3 x 5 + 1) with the fix-up of 5.2 at ``2^15``. Outputs m <
Nc - 1 are not compared. With Rc = 1, v is the bit itself. Every output *m* (compared or not)
reaches the compare stage at its *compare edge* ``x_m = c_{k_m} + 7``.

6.2 Decisions and hysteresis
----------------------------

CMP_THR.THR_HI and THR_LO are signed 16 bits, CMP.HYST unsigned 16 bits, the set in force for
the output (6.5); comparisons are exact (18 bits). Each compared output gives two *decisions*,
one per flag, each *over*, *under* or neither:

===========  ======================================  ======================================
flag         over when                               under when
===========  ======================================  ======================================
HI           ``v >= THR_HI``                         ``v < THR_HI - HYST``
LO           ``v <= THR_LO``                         ``v > THR_LO + HYST``
===========  ======================================  ======================================

The hysteresis flag of release 1.0 (``cmp_hi_q``, ``cmp_lo_q``) sets on an over decision and
clears on an under decision, at the compare edge ``x_m``; otherwise it holds. Both are 0 while
the comparator does not run: a CTRL write ending at edge *w* that stops it (EN or CMP_EN
written 0) clears them at edge *w + 1*, as 5.3 does for the pending offset set, and they stay 0
until it runs again (reset also clears them).

6.3 Event filter
----------------

Each flag has its own event filter (``sdf_evf``), set by the channel's EVF register (9.4): vote
enable HI_EN / LO_EN, window ``W = *_W_M1 + 1`` (1..32) and threshold ``T = *_T_M1 + 1``
(1..W; a write with T > W gets PSLVERR).

* Bypass (EN bit 0, the reset value): the live flag is the hysteresis flag of 6.2, at
  ``x_m = c_k + 7``, as in release 1.0.
* Vote (EN bit 1): the filter keeps the last *W* decisions of its flag (one per compared output;
  decisions from before the comparator's start count as neither). After the decision of output
  *m*, with ``n_over`` and ``n_under`` counted over the last *W* decisions including that one:
  the live flag **sets if n_over >= T**; otherwise it **clears if n_under >= T**; otherwise it
  holds. (With ``2T <= W`` both counts can reach *T*; setting wins, so a trip is never lost.)
  The live flag changes at edge ``x_m + 1 = c_k + 8`` (``SDF_EVF_LAT`` = 1).

With W = T = 1 the vote gives the bypass flag one edge later. The history clears and the live
flag is 0 while the comparator does not run: after a CTRL write ending at edge *w* that stops
it, both clear at edge *w + 1*, the same edge as the hysteresis flags (6.2). LIVE,
the sticky CMP_HI and CMP_LO bits and the interrupt see the live flag: the event filter's output.

6.4 Trip latency
----------------

Let *k* be the last bit of the compared output that sets the live flag (the test finds it with
the model), with sample edge *s_k* and capture edge ``c_k = s_k + 3``, and *V* = 1 with the
flag's vote enabled, 0 in bypass:

=============================================  ==============================  ==================
event                                          edge                            from the pin
=============================================  ==============================  ==================
live flag (LIVE register, ``evf_flag``)        ``c_k + 7 + V`` (SDF_CMP_LAT,   ``s_k + 10 + V``
                                               SDF_EVF_LAT)
sticky status                                  ``c_k + 8 + V``                 ``s_k + 11 + V``
``sdf_irq`` rises (status enabled, none set)   ``c_k + 9 + V``                 ``s_k + 12 + V``
=============================================  ==============================  ==================

Stages: integrator *s* at *c + s* (s = 1..3), comb stage *s* at *c + 3 + s* (stages above Nc pass
the value), fix-up, decisions and hysteresis flags at *c + 7*, vote at *c + 8*. In bits: a step at
bit *j* after which every output whose window holds only bits ``>= j`` is over is fully inside the
window of the first output with ``k_m >= j + Nc(Rc-1)``, at most ``Nc(Rc-1) + Rc - 1`` bits
later. With the vote, the flag sets at the *T*-th over decision; with no over decision among the
last ``W - 1`` before the step, the live flag sets for the output whose last bit is at most

   ``k_trip = j + Nc(Rc - 1) + T Rc - 1``   (bypass: T = 1)

bits after the step (earlier when partly filled windows are over already), and the trip is seen
on LIVE at edge ``c_{k_trip} + 7 + V``. The group delay of the filter is ``Nc(Rc-1)/2`` bits; the
vote adds up to ``(T - 1) Rc`` bits. A noisy run shorter than *T* over decisions in any *W* never
sets the flag.

6.5 Live thresholds and hysteresis
----------------------------------

CMP_THR (THR_HI, THR_LO) and CMP.HYST form one *threshold set* per channel, held as a set in force
(``regs_thr_hi``, ``regs_thr_lo``, ``regs_cmp_hyst``) and a next set, as in 5.5. Every accepted
write of CMP_THR or CMP (whose ORD and RATIO_M1 can change only with EN = 0) writes its
thresholds or hysteresis into the next set:

* comparator not running (EN = 0 or CMP_EN = 0): to both sets at edge *w*;
* comparator running: to the next set only, setting CMP_PEND. The whole next set becomes in
  force at the next *compare boundary*: the first compare edge ``x_m > w`` (of any output,
  compared or not, ``cmp_bound_q`` high in the cycle before it); CMP_PEND clears there.

The decisions of output *m* use the set in force before its compare edge ``x_m`` (the cycle
before). So a staged set is used from the output after the boundary on: by output *m* exactly
when some compare edge ``x_j`` with ``w < x_j < x_m`` exists. An output's decisions never mix old
and new values. A pending set becomes in force at edge *w + 1* when the comparator stops (EN or
CMP_EN written 0 at *w*). Reset clears both sets to the reset values.

A staged set commits only at a compare boundary or at a stop, never otherwise. Compare edges
need captured bits, so the set stays pending (CMP_PEND = 1) for as long as none comes: with a
lost modulator clock, with ``SDLY >= 2H`` or with a Manchester decoder that never locks, as in
5.5 (the comparator does not wait for a sync event, 6.1). Software reads CMP_PEND and may stop
the comparator (EN or CMP_EN written 0 at edge *w*), which commits the set at edge *w + 1*.

7. Supervision
==============

Per channel while CTRL.EN = 1; both live flags are 0 while EN = 0. An *edge* is a capture: the
internal strobe in internal mode (so a stopped ``sdf_mclk_out`` or SDLY >= 2H is caught), a
detected active edge of ``sdf_mclk_in[c]`` in external mode, a decoded bit in Manchester mode.

* Missing clock, SUP.TIMEOUT = T (16 bits, 0 = off): let *c* be the last capture edge, or the edge
  *w* of the CTRL write that set EN. With no capture at edges *c + 1 .. c + T*, live LOSS sets at
  edge *c + T + 1*; the next capture *c'* clears it at *c' + 1*.
* Stuck data, SUP.STUCK_N = N (8 bits, 0 = off): the run length counts equal consecutive captured
  bits since EN (first bit: 1; saturates at 255). Live STUCK is the run of the last bit at least
  N: it sets at ``c_k + 1`` when bit *k* makes the run reach N, and clears at ``c_j + 1`` for the
  next bit *j* that differs (with N = 1 it stays set from the first bit on).
* Manchester decode error (Manchester mode only): each decode error of 4.3 (``mdec_err_q`` high
  in the cycle after edge ``t_e + 2``) gives ``sup_mderr_q`` high for the cycle after edge
  ``t_e + 3`` (while EN = 1). At edge ``t_e + 4`` (``SDF_MDERR_LAT`` = 4 after ``t_e``) the
  register bank sets the channel's sticky STATUS2.MDERR bit and adds one to its decode-error
  count MDEC.COUNT (16 bits, saturating at 65,535); ``sdf_irq`` rises one edge later when
  IRQ_EN2.MDERR of the channel is set. The count is cleared by a write of MDEC (9.4) and by
  reset, not by EN.

Sticky LOSS and STUCK set one edge after their live flag rises, ``SDF_SUP_LAT`` = 2 edges after
*c + T* (loss) or *c_k* (stuck); ``sdf_irq`` rises one edge later.

8. Output FIFO and stream
=========================

Capacity ``SDF_FIFO_DEPTH`` = 16 samples, counting every sample written and not yet taken by the
sink (an output register, if any, counts). The comb offers up to eight samples at one edge, one
per channel (5.4); the FIFO takes them at that edge in channel order, lowest first, as if written
one after another. The *i*-th sample offered at an edge (i = 0, 1, .. among those offered) is
kept if ``level + i < 16``, where *level* is the count held before the edge: a sample that finds
16 held is dropped, even if the head leaves at that same edge. A drop sets the channel's sticky
OVF and its pending-gap bit (sticky OVF at the edge after the drop). The next sample of that
channel written carries GAP and clears the bit.
Samples leave in the order written. ``sdf_out_valid`` holds with its payload until
``sdf_out_ready``; disabling a channel does not remove its samples. A sample written at edge *x*
is presented from *x* when no sample written before it is still held after *x* (then it goes
straight to the output register), otherwise from the edge at which the sink takes the sample
ahead of it.

=====  ======  ==================================================================
bit    flag    meaning
=====  ======  ==================================================================
0      SAT     this sample was clamped by sat16
1      GAP     one or more earlier samples of this channel were dropped (full FIFO)
2      FIRST   first emitted output (m = N - 1) after a start or a sync restart
=====  ======  ==================================================================

Word in ``sdf_fifo_mem``: bits 15:0 data, 18:16 channel, 21:19 flags (``SDF_WORD_W`` = 22).
No sample is lost while the sink keeps the backlog under 16; at the worst case rate (0.5 per
cycle, in bursts of up to eight at one edge when the channels decimate aligned) a sink ready 3
cycles in 4 does.

9. Register map
===============

9.1 Access rules
----------------

``PREADY`` is always 1. ``PRDATA`` and ``PSLVERR`` are flops loaded at the edge that ends the
setup phase and cleared at the edge that ends the access phase (``PRDATA`` is 0 for a write); a
write acts at the edge that ends the access phase. The access checks below are made on the
setup phase (PADDR, PWDATA and PSTRB are stable through both phases): the write acts only in the
access phase that follows its setup phase, through write selects registered at the end of the
setup phase (an access phase without a setup phase writes nothing; with an APB4-compliant
master this is the release 1.0 behaviour). Byte lanes with ``PSTRB`` 0 keep their bits;
range and lock checks look at the merged word (for a staged register, merged into its next-set
word, 5.5). Reserved bits read 0 and ignore writes. ``PSLVERR`` = 1, with no state change, for:

* an address outside the map, or ``PADDR[1:0]`` != 0 (read or write; PRDATA 0);
* a write to a read-only register (ID, FIFO_STAT, IRQ_SUM, LIVE, DATA, PEND, DF_NXT, DF_OFS_NXT,
  CMP_NXT, CMP_THR_NXT);
* while that channel's CTRL.EN = 1 (structural settings change only with the channel stopped):
  a write to CLK, SUP or EVF; a write to DF whose merged ORD or RATIO_M1 differs from the value
  in force; a write to CMP whose merged ORD or RATIO_M1 differs from the value in force;
* a write with DF.ORD outside 1..4, DF.RATIO_M1 < 3, CMP.ORD = 0, CLK.MAN = 1 with CLK.MODE = 1
  or CLK.MPER < 8, or EVF with HI_T_M1 > HI_W_M1 or LO_T_M1 > LO_W_M1.

DF_OFS and CMP_THR, CTRL, GCTRL, FIFO_CTRL, IRQ_EN, IRQ_EN2, SYNC_CMD, MDEC and the W1C registers
are writable at any time; DF and CMP are writable at any time with their structural fields
unchanged. The live fields (DF_OFS, DF.SHIFT, CMP_THR, CMP.HYST) are staged while their filter
runs (5.5, 6.5).

9.2 Global registers
--------------------

======  ==========  ======  ===========================================================  ===========
addr    register    access  fields                                                       reset
======  ==========  ======  ===========================================================  ===========
0x000   ID          RO      block 0x5344_46 ("SDF") in 31:8, version 2 in 7:0            0x5344_4602
0x004   GCTRL       RW      0 MCLK_EN; 13:8 MCLK_DIV, ratio 2 x (MCLK_DIV + 2)           0
0x008   SYNC_CMD    W       0 SW_SYNC: writing 1 is a sync event (5.3); reads 0          0
0x00C   FIFO_CTRL   RW      4:0 FIFO_THR: level interrupt at level >= THR; 0 off         0
0x010   FIFO_STAT   RO      4:0 LEVEL, samples held (0..16)                              0
0x014   IRQ_SUM     RO      7:0 channel c has an enabled STATUS or STATUS2 bit set;      0
                            8 FIFO level condition enabled and true
0x020   STATUS      W1C     7:0 CMP_HI, 15:8 CMP_LO, 23:16 LOSS, 31:24 STUCK (bit c)     0
0x024   STATUS2     W1C     7:0 OVF (bit c); 23:16 MDERR, Manchester decode error (7)    0
0x028   IRQ_EN      RW      enables, layout of STATUS                                    0
0x02C   IRQ_EN2     RW      7:0 OVF enables; 8 FIFO level enable; 23:16 MDERR enables    0
0x030   LIVE        RO      live flags, layout of STATUS (CMP_HI, CMP_LO after the       0
                            event filter, 6.3)
======  ==========  ======  ===========================================================  ===========

A status bit that sets in the edge of its W1C write stays set. ``sdf_irq`` is a flop:
``OR(STATUS & IRQ_EN) | OR(STATUS2[7:0] & IRQ_EN2[7:0]) | OR(STATUS2[23:16] & IRQ_EN2[23:16]) |
(IRQ_EN2[8] & FIFO_THR != 0 & LEVEL >= FIFO_THR)``, one edge behind its inputs.
FIFO_THR accepts every value 0..31 without PSLVERR, but LEVEL is at most 16 (the FIFO's depth):
a FIFO_THR of 17..31 never meets the condition, so the level interrupt and IRQ_SUM bit 8 stay 0
as with FIFO_THR = 0.

9.3 Channel registers, base 0x100 + 0x20 x c
--------------------------------------------

======  ==========  ======  ==========================================================  ===========
offset  register    access  fields                                                      reset
======  ==========  ======  ==========================================================  ===========
0x00    CTRL        RW      0 EN (capture, supervision); 1 DF_EN; 2 CMP_EN; 3 SYNC_EN   0
0x04    CLK         RW\*    0 MODE (0 internal, 1 external); 1 CKPOL (external:         0
                            0 rising, 1 falling; Manchester: 0 IEEE 802.3, 1 inverse);
                            2 MAN (1 Manchester, 4.3); 14:8 SDLY, sample delay
                            0..127; 23:16 MPER, Manchester bit period 8..255
0x08    DF          RWs     2:0 ORD 1..4; 15:8 RATIO_M1 3..255 (R = 4..256);            0x0003_3F03
                            20:16 SHIFT 0..31 (live); reads the values in force
0x0C    DF_OFS      RWs     31:0 offset, signed (live); reads the value in force        0
0x10    CMP         RWs     1:0 ORD 1..3; 12:8 RATIO_M1 0..31 (Rc = 1..32);             0x0000_0F03
                            31:16 HYST, unsigned (live); reads the values in force
0x14    CMP_THR     RWs     15:0 THR_LO, 31:16 THR_HI, signed (live); reads the         0x7FFF_8000
                            values in force
0x18    SUP         RW\*    15:0 TIMEOUT clk cycles, 0 off; 23:16 STUCK_N bits, 0 off   0
0x1C    DATA        RO      15:0 last emitted sample; 16 its SAT                        0
======  ==========  ======  ==========================================================  ===========

RW\*: locked while CTRL.EN = 1 (9.1). RWs: live fields staged while the filter runs (5.5,
6.5), structural fields (ORD, RATIO_M1) locked while CTRL.EN = 1. Reset DF is sinc3, R = 64,
shift 3 (full scale ``2^18 >>> 3`` = Q15); reset comparator sinc3, Rc = 16, thresholds that never
trip, event filters bypassed. The data filter runs with EN = DF_EN = 1, the comparator with
EN = CMP_EN = 1; either restarts from zero when its run condition rises.

9.4 Channel registers, second block, base 0x200 + 0x20 x c
----------------------------------------------------------

======  ===========  ======  ========================================================  ===========
offset  register     access  fields                                                    reset
======  ===========  ======  ========================================================  ===========
0x00    PEND         RO      0 DF_PEND: an offset set is staged (5.5); 1 CMP_PEND:     0
                             a threshold set is staged (6.5)
0x04    EVF          RW\*    4:0 HI_W_M1, 12:8 HI_T_M1, 15 HI_EN; 20:16 LO_W_M1,       0
                             28:24 LO_T_M1, 31 LO_EN (6.3): W = W_M1 + 1,
                             T = T_M1 + 1 <= W, EN 0 bypass, 1 vote
0x08    DF_NXT       RO      layout of DF: ORD, RATIO_M1 in force, SHIFT of the next   0x0003_3F03
                             set
0x0C    DF_OFS_NXT   RO      offset of the next set                                    0
0x10    CMP_NXT      RO      layout of CMP: ORD, RATIO_M1 in force, HYST of the next   0x0000_0F03
                             set
0x14    CMP_THR_NXT  RO      layout of CMP_THR, thresholds of the next set             0x7FFF_8000
0x18    MDEC         RW      15:0 COUNT, Manchester decode errors (7), saturating;     0
                             any accepted write clears it (data and strobes ignored)
======  ===========  ======  ========================================================  ===========

Read-back of the live settings: the register at 0x100 + 0x20 c + o reads what is **in force**;
the register at 0x200 + 0x20 c + o (o = 0x08 .. 0x14, the same offset) reads the **next** set,
which equals the set in force when nothing is pending; PEND tells whether a staged set awaits its
boundary. A write is always made at the first block's address: while the filter runs it changes
only the next set (and sets the PEND bit); at the boundary the next set is copied to the set in
force (PEND clears); with the filter stopped it changes both. A read of DF_OFS_NXT after a write
returns the merged value written; a read of DF_OFS returns it only after the boundary. MDEC's
clearing write and an error counted at the same edge give a count of 1.

Addresses 0x018, 0x01C, 0x034 .. 0x0FC, 0x21C + 0x20 x c and 0x300 .. 0xFFC are outside the map.

10. Unit interfaces
===================

Widths in brackets; per-channel units have single-channel ports, bound at the top to element *c*
of the packed buses (``regs_df_ord[3c +: 3]`` and so on). All units take ``clk`` and ``rst_n``
(the synchronized reset) except ``sdf_fifo_mem`` (``clk`` only, data flops without reset).
Ports ending in ``_q`` are flop outputs; ``comb_ack`` and ``evf_flag`` are combinational.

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
names the slices ``sync_mdat_q``, ``sync_mclk_q``, ``sync_pin_q``. The metastability model of 4.4
(plusargs ``+sdf_meta``, ``+sdf_meta_seed=N``) is inside ```ifndef SYNTHESIS``; with it off the
unit is the plain two-flop synchronizer.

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

10.3 ``sdf_mdec``
-----------------

==================  ===  =====  ==============================================================
port                dir  width  meaning
==================  ===  =====  ==============================================================
regs_en             in   1      CTRL.EN
regs_mode           in   2      clock mode (``SDF_MODE_MAN`` = 2 runs the decoder)
regs_ckpol          in   1      CLK.CKPOL: coding convention
regs_mper           in   8      CLK.MPER, nominal bit period *P*
sync_mdat_q         in   1      synchronized data line
mdec_take_q         out  1      a decoded bit: high in the cycle after edge s_k + 2
mdec_bit_q          out  1      its value (1 = +1), valid with ``mdec_take_q``
mdec_err_q          out  1      decode error: high in the cycle after edge t_e + 2 (4.3)
==================  ===  =====  ==============================================================

Holds its own one-edge copy of the data for transition detection (running with EN = 0), the
lock state, and two 9-bit interval counters (since the last mid-bit transition, since the last
transition; both saturating). The windows compare ``4 x interval`` with ``3P`` and ``5P``
(11 bits), so no rounding enters.

10.4 ``sdf_capture``
--------------------

==================  ===  =====  ==============================================================
port                dir  width  meaning
==================  ===  =====  ==============================================================
regs_en             in   1      CTRL.EN
regs_mode           in   2      clock mode: 0 internal, 1 external, 2 Manchester
regs_ckpol          in   1      CLK.CKPOL
clkgen_strobe_q     in   1      internal strobe of this channel
sync_mdat_q         in   1      synchronized data
sync_mclk_q         in   1      synchronized modulator clock
mdec_take_q         in   1      decoded bit of ``sdf_mdec`` (Manchester mode)
mdec_bit_q          in   1
cap_valid_q         out  1      high for one cycle after the capture edge c_k
cap_bit_q           out  1      bit k (1 = +1), held until the next capture
==================  ===  =====  ==============================================================

Holds the one-flop data delay and the clock's previous level for edge detection; both run with
EN = 0 so that the first edge after enable is detected.

10.5 ``sdf_integ``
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
integ_age_q         out  3      cycles the pending request has waited: 0 in its first cycle
integ_snap_q        out  33     ``I_N`` at the output's last bit
integ_newest_q      out  1      that last bit (fix-up of 5.2)
integ_fresh_q       out  1      first output after a (re)start: the comb uses zero history
integ_emit_q        out  1      output index m >= N - 1
integ_first_q       out  1      m = N - 1
integ_bound_q       out  1      output boundary: high in the cycle after edge c_k + 1 when
                                the filter took the last bit k of an output window (5.5)
==================  ===  =====  ==============================================================

A restart travels with its first bit through the integrator pipeline (each stage takes zero as
its old value for that bit), so bits of the old phase still in flight complete undisturbed.

10.6 ``sdf_comb``
-----------------

==================  ===  =====  ==============================================================
port                dir  width  meaning
==================  ===  =====  ==============================================================
integ_req_q         in   8      per channel, the ``sdf_integ`` outputs of 10.5
integ_age_q         in   24
integ_snap_q        in   264
integ_newest_q      in   8
integ_fresh_q       in   8
integ_emit_q        in   8
integ_first_q       in   8
regs_df_ord         in   24     DF.ORD per channel
regs_df_shift       in   40     DF.SHIFT in force per channel
regs_df_ofs         in   256    DF_OFS in force per channel
comb_ack            out  8      slot = c and request c pending (combinational)
comb_valid_q        out  8      channel c: an emitted sample, one cycle, after edge c_k + 19
comb_data_q         out  128    channel c's sample at ``16c +: 16``, held until its next one
comb_sat_q          out  8
comb_first_q        out  8
==================  ===  =====  ==============================================================

History: 8 x 4 x 33 flops, inside the unit; per channel a hold register (16 + 2 bits) with a
3-bit count of the edges left. Outputs with emit = 0 update the history and raise no
``comb_valid_q``.

10.7 ``sdf_cmp``
----------------

==================  ===  =====  ==============================================================
port                dir  width  meaning
==================  ===  =====  ==============================================================
regs_run            in   1      CTRL.EN and CTRL.CMP_EN
regs_ord            in   2      CMP.ORD
regs_ratio_m1       in   5      CMP.RATIO_M1
regs_thr_hi         in   16     in force
regs_thr_lo         in   16     in force
regs_hyst           in   16     in force
cap_valid_q         in   1
cap_bit_q           in   1
cmp_bound_q         out  1      an output (any m) is at the compare stage: compare edge
                                ``x_m`` ends this cycle (6.5)
cmp_dec_q           out  1      a compared output's decisions: high in the cycle after ``x_m``
cmp_hi_over_q       out  1      HI decision over (6.2), valid with ``cmp_dec_q``
cmp_hi_under_q      out  1      HI decision under
cmp_lo_over_q       out  1      LO decision over
cmp_lo_under_q      out  1      LO decision under
cmp_hi_q            out  1      HI hysteresis flag, at edge c_k + 7 (6.2)
cmp_lo_q            out  1      LO hysteresis flag
==================  ===  =====  ==============================================================

10.8 ``sdf_evf``
----------------

One instance per flag (``u_evf_hi``, ``u_evf_lo`` in each channel of ``sdf_top``):

==================  ===  =====  ==============================================================
port                dir  width  meaning
==================  ===  =====  ==============================================================
regs_run            in   1      CTRL.EN and CTRL.CMP_EN
regs_vote           in   1      EVF.HI_EN or EVF.LO_EN
regs_w_m1           in   5      EVF.*_W_M1
regs_t_m1           in   5      EVF.*_T_M1
cmp_dec_q           in   1      from ``sdf_cmp``
cmp_over_q          in   1      the flag's over decision
cmp_under_q         in   1      the flag's under decision
cmp_flag_q          in   1      the flag's hysteresis flag (bypass)
evf_flag            out  1      live flag: ``cmp_flag_q`` in bypass, the vote flop (set at
                                edge c_k + 8) with the vote enabled (combinational select)
==================  ===  =====  ==============================================================

Holds 32 over and 32 under decisions (shift registers, cleared while not running) and the vote
flop; the counts are taken over the newest *W* positions.

10.9 ``sdf_supervise``
----------------------

==================  ===  =====  ==============================================================
port                dir  width  meaning
==================  ===  =====  ==============================================================
regs_en             in   1      CTRL.EN
regs_timeout        in   16     SUP.TIMEOUT
regs_stuck_n        in   8      SUP.STUCK_N
cap_valid_q         in   1
cap_bit_q           in   1
mdec_err_q          in   1      decode error of ``sdf_mdec``
sup_loss_q          out  1      live LOSS
sup_stuck_q         out  1      live STUCK
sup_mderr_q         out  1      decode error event, one cycle after edge t_e + 3 (7)
==================  ===  =====  ==============================================================

10.10 ``sdf_fifo`` and ``sdf_fifo_mem``
---------------------------------------

``sdf_fifo``: inputs ``comb_valid_q[8]``, ``comb_data_q[128]``, ``comb_sat_q[8]``,
``comb_first_q[8]`` and ``sdf_out_ready``; outputs the ``sdf_out_*`` pins and

==================  ===  =====  ==============================================================
port                dir  width  meaning
==================  ===  =====  ==============================================================
fifo_drop_q         out  8      channel c: one-cycle pulse after a dropped sample
fifo_level_q        out  5      samples held, 0..16
fifo_mem_wr_en      out  8      write port p (= channel p) to ``sdf_fifo_mem``
fifo_mem_wr_addr    out  32     port p's address at ``4p +: 4``; the enabled ports' addresses
                                are distinct
fifo_mem_wr_data    out  176    port p's word at ``22p +: 22``
fifo_mem_rd_addr    out  4
fmem_rd_data        in   22     combinational read of ``fifo_mem_rd_addr``
==================  ===  =====  ==============================================================

``sdf_fifo_mem``: ``clk`` and the five ``fifo_mem_*``/``fmem_*`` ports above; 16 x 22 flops,
eight write ports at the edge (distinct addresses), combinational read.

10.11 ``sdf_regs``
------------------

Inputs: the APB pins, ``sync_pin_q``, ``evf_hi[8]``, ``evf_lo[8]`` (the live comparator flags
from the event filters), ``sup_loss_q[8]``, ``sup_stuck_q[8]``, ``sup_mderr_q[8]``,
``fifo_drop_q[8]``, ``fifo_level_q[5]``, ``comb_valid_q[8]``, ``comb_data_q[128]``,
``comb_sat_q[8]`` (for DATA), ``integ_bound_q[8]`` and ``cmp_bound_q[8]`` (commit of the staged
sets). Outputs: PRDATA, PREADY, PSLVERR, ``regs_irq_q`` (pin ``sdf_irq``) and, all flops:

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
regs_mode           16     clock mode {CLK.MAN, CLK.MODE}
regs_ckpol          8      CLK.CKPOL
regs_sdly           56     CLK.SDLY
regs_mper           64     CLK.MPER
regs_df_ord         24     DF.ORD
regs_df_ratio_m1    64     DF.RATIO_M1
regs_df_shift       40     DF.SHIFT in force
regs_df_ofs         256    DF_OFS in force
regs_cmp_ord        16     CMP.ORD
regs_cmp_ratio_m1   40     CMP.RATIO_M1
regs_cmp_hyst       128    CMP.HYST in force
regs_thr_hi         128    CMP_THR.THR_HI in force
regs_thr_lo         128    CMP_THR.THR_LO in force
regs_evf_hi_en      8      EVF.HI_EN
regs_evf_hi_w_m1    40     EVF.HI_W_M1
regs_evf_hi_t_m1    40     EVF.HI_T_M1
regs_evf_lo_en      8      EVF.LO_EN
regs_evf_lo_w_m1    40     EVF.LO_W_M1
regs_evf_lo_t_m1    40     EVF.LO_T_M1
regs_timeout        128    SUP.TIMEOUT
regs_stuck_n        64     SUP.STUCK_N
==================  =====  ========================================

Sticky bits set on the rise of a live flag (a flop of the previous value per flag) or on a
``fifo_drop_q`` or ``sup_mderr_q`` pulse. The sync pin's edge detect is here: ``regs_sync_pulse``
is high in the cycle after edge *g + 2*. The next sets, PEND bits and decode-error counters are
inside the unit. Commit: the offset set of channel c at an edge where DF_PEND[c] is set and
``integ_bound_q[c]`` is high or ``regs_df_run[c]`` is 0 in the cycle before; the threshold set
likewise with CMP_PEND, ``cmp_bound_q`` and ``regs_cmp_run``.

10.12 Shared definitions (``sdf_defs.vh``)
------------------------------------------

New or changed in release 1.1 (``model/sdf/sdf_defs.py`` carries the same names without the
prefix):

===========================  ============  ====================================================
constant                     value         meaning
===========================  ============  ====================================================
SDF_DF_LAT                   20            c_k of the last bit to the FIFO write (5.4)
SDF_DF_LAT_MAX               24            release 1.0 bound, kept, met
SDF_DF_BOUND_LAT             2             c_k of the last bit to the offset-set commit (5.5)
SDF_AGE_W                    3             request age width
SDF_AGE_MAX                  7             largest wait of a request
SDF_CMP_BOUND_LAT            7             c_k to the compare edge x_m, threshold-set commit
                                           (6.5)
SDF_EVF_LAT                  1             vote stage after the compare edge (6.3)
SDF_EVF_W_MAX                32            event-filter window
SDF_EVF_F_W                  5             W_M1, T_M1 field width
SDF_EVF_CNT_W                6             counts 0..32
SDF_MODE_W                   2             clock mode width
SDF_MODE_INT, _EXT, _MAN     0, 1, 2       clock modes (4), 2 bits (1 bit in release 1.0)
SDF_MPER_W                   8             Manchester bit period field
SDF_MPER_MIN                 8             smallest bit period, clk/8
SDF_MDEC_CNT_W               9             decoder interval counters
SDF_MDERR_W                  16            decode-error count
SDF_MDERR_LAT                4             t_e to sticky MDERR and count (7)
SDF_ID_VALUE                 0x5344_4602   version 2
SDF_A_CH2_BASE, _END         0x200, 0x300  second channel block (9.4)
SDF_O2_PEND                  0x00          offsets in the second block (9.4)
SDF_O2_EVF                   0x04
SDF_O2_DF_NXT                0x08
SDF_O2_DF_OFS_NXT            0x0C
SDF_O2_CMP_NXT               0x10
SDF_O2_CMP_THR_NXT           0x14
SDF_O2_MDEC                  0x18
SDF_F_MAN, SDF_F_MPER_LSB    2, 16         CLK fields
SDF_F_ST2_MDERR_LSB          16            STATUS2 and IRQ_EN2 MDERR bits
SDF_F_EVF_HI_W_LSB           0             EVF fields (9.4)
SDF_F_EVF_HI_T_LSB           8
SDF_F_EVF_HI_EN              15
SDF_F_EVF_LO_W_LSB           16
SDF_F_EVF_LO_T_LSB           24
SDF_F_EVF_LO_EN              31
SDF_F_PEND_DF, _CMP          0, 1          PEND bits
SDF_F_MDEC_CNT_LSB           0             MDEC.COUNT
SDF_R_EVF, SDF_R_MDEC        0             reset values
SDF_M_CLK                    0x00FF_7F07   writable bits
SDF_M_STATUS2                0x00FF_00FF
SDF_M_IRQ_EN2                0x00FF_01FF
SDF_M_EVF                    0x9F1F_9F1F
===========================  ============  ====================================================

11. Verification
================

Testbench models, in plain modules so that the top bench runs in Verilator and Icarus:

* a second-order sigma-delta modulator per channel (``model/sdf/sdf_mod2.py``: two
  integrators, one-bit quantizer, double precision), driven by sine plus uniform noise,
  amplitude up to 0.9 of full scale; its bitstreams are written to files and replayed by the
  bench's per-channel source (in Manchester mode coded by the source, 4.3). Per channel: mode,
  rate (internal: MCLK_DIV; external: own period >= 4 cycles, own phase), output delay after
  its clock edge, clock loss (clock held) and stuck data injected on command. The bench records
  every bit with its sample edge *s_k*.
* a stream sink with random back-pressure (``+ready_pct``), checking valid/payload hold;
* an APB4 master with random legal and illegal accesses (undefined addresses, misaligned,
  read-only, locked, out-of-range fields, partial strobes), checking PRDATA and PSLVERR against a
  register model;
* reset in operation, random initial state, a cycle watchdog.

Expected values come from ``model/sdf/``: a NumPy model of sections 5 to 8 from the recorded
bits (data outputs and flags, comparator flags with their edges of 6.4, supervision
edges), checked against ``scipy.signal.lfilter`` with ``h_N`` and decimation. Targets:
all eight channels at clk/4 with any R 4..256 and N 1..4, every bit captured and every output
delivered bit-exact in order (no GAP when the sink keeps up); every comparator trip at exactly the
edges of 6.4; every sample written to the FIFO at exactly ``c_k + 20`` (5.4) and presented as
FIFO queueing gives (8).

Release 1.1 adds these targets (the test plan says which tests measure them): the fixed latency
on every sample of every channel; staged writes of the offset and threshold sets taking effect
at exactly the boundary of 5.5 and 6.5, the read-back of 9.4, the commit at a stop; the event
filter's vote for W 1..32 and T 1..W, bypass, and the trip latency of 6.4; Manchester decoding at
P = 8 and above, in both conventions, with decode errors counted and flagged at the edges of 7;
the register changes of 4.5 with the channel stopped; the reset-release values of 3.1. The random
top tests run with the metastability model of 4.4 on (``+sdf_meta``), the directed ones without.

Bound checkers and proofs (SymbiYosys, each also as concurrent SVA in Verilator):

* FIFO: level <= 16; a sample offered at full is dropped with ``fifo_drop_q`` of its channel
  (never silently); level changes by write minus pop; valid and payload hold until ready.
* APB: PREADY = 1; PRDATA and PSLVERR zero outside the access phase; no register changes on a
  transfer with PSLVERR; a locked register does not change while its channel's EN is 1.
* Comparator: the HI and LO hysteresis state machines change only at a compared output, set only
  when ``v >= THR_HI`` (``v <= THR_LO``), clear only when ``v < THR_HI - HYST``
  (``v > THR_LO + HYST``); a sticky bit rises only with its live flag.

* Comb schedule: a pending request is served within its slot bound and never overwritten
  unserved; every result leaves 19 edges after its capture edge.
* Staged live sets: the offset set and the threshold set take effect only at their boundary
  (5.5, 6.5), on a stop, or by a write while stopped, and never as a mix of old and new fields.

``make formal`` proves all five groups by k-induction; each proof's concurrent-SVA twin runs in
a Verilator bench with random stimulus (``tb/sdf/unit/formal_sva_<unit>/``). The comb proof
assumes the integrators' contract: a request's age equals its wait for its slot, and one
channel's requests start at least 15 cycles apart.

==========  ===========================================================  ===================
proof       what is proved                                               engine
==========  ===========================================================  ===================
sdf_fifo    ``sdf_fifo`` with ``sdf_fifo_mem``, eight write ports:       k-induction
            level = samples written and not taken, <= 16; the i-th       (yices)
            sample of an edge kept while level + i < 16, else its
            channel's drop pulse and GAP; hold until ready; a freely
            chosen watched sample reaches the head intact after exactly
            the samples written before it (none lost, duplicated,
            passed)
sdf_regs    ``sdf_regs`` against a register model of section 9 (both     k-induction
            channel blocks, staged sets, PEND): PREADY; PRDATA, PSLVERR  (bitwuzla)
            zero outside the access phase, PSLVERR exactly by 9.1; read
            data; settings outputs, STATUS, STATUS2 (write one to
            clear) follow the model; no change on PSLVERR; locks;
            ``sdf_irq``
sdf_cmp     ``sdf_cmp``: flags change only at a compared output or on a  k-induction
            stop, 0 after a stop, and there follow the table of 6.2; v   (yices)
            is cut from the filter and free in ``|v| <= 32,768``
sdf_comb    ``sdf_comb``: every request served in its slot, none lost    k-induction, depth
            or duplicated, every result out at its fixed latency         20 (yices)
sdf_shadow  ``sdf_regs``: a staged set is in force only from a           k-induction
            boundary, a stop or a stopped write, never mixed with the    (bitwuzla)
            old set
==========  ===========================================================  ===================

``make mutants`` also runs the sigma-delta front end's fifteen one-line faults (``SC01`` ..
``SC08``, ``SD01`` .. ``SD07`` in ``tests/mutants/mutants.tsv``, eight control and seven datapath;
the five of release 1.1 drawn from the lines added or changed since release 1.0,
``tests/mutants/candidates_sdf_r11.txt``); ``make coverage`` measures ``rtl/sdf/*.v`` from the
unit and top tests (``tb/sdf/coverage.mk``, exclusions in ``tb/sdf/coverage_exclusions.txt``)
against the same 90 % line and branch goal. The block's cover points and measured figures are
in the sigma-delta front end test plan.
