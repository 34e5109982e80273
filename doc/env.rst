==================================================
ubiety-spectra: envelope demodulator specification
==================================================

:Block: ``env_top``, eight-channel envelope demodulator: band-pass biquad cascade, full-wave,
        square-law or analytic-magnitude demodulator (31-tap Hilbert FIR and CORDIC), low-pass
        biquad cascade, decimation, channel-tagged sample stream, APB4 register bank
:Clock: one clock ``clk``, 80 MHz (12.5 ns), IHP SG13G2, slow corner 1.08 V / 125 C
:Language: Verilog-2005 RTL; SystemVerilog testbenches and bound checkers

.. contents::
   :depth: 2

1. Overview
===========

Bearing faults excite a structural resonance with a train of impacts at the defect frequency.
Envelope analysis band-passes the vibration around the resonance, demodulates, low-passes and
decimates; the spectrum of the envelope shows the defect frequency and its harmonics.

The block takes the channel-tagged Q15 stream of the sigma-delta front end (same pins and
flags, so the two chain directly; any source of that format will do), runs each sample through
one time-shared multiply-accumulate (MAC) pipeline under a per-sample microsequence, and emits
the decimated envelope in the same stream format. Each of the eight channels has its own
settings, filter state and Hilbert delay line; four coefficient profiles are shared, each
channel selects one.

::

   env_in_* --> env_in (8-deep FIFO, back-pressure) --> env_seq (one sample at a time,
                 (env_fifo_mem)                           microsequence, channel state counters)
                                                             |  op, addresses, strobes
          +--------------------------------------------------+----------------------------+
          v                          v                         v                          v
   env_coef_mem (4 x 6 x 5 x 24) env_state_mem             env_hilbert               env_demod
   profiles, APB window       state 128 x 20, delay      pair addresses, pre-add,   |u|, sat16 v,
          |                   line 248 x 16              8 tap constants, I latch   I/Q to CORDIC
          | coef                 | word, pair               | diff, tap             |      ^
          v                      v                          v                       v      |
   env_mac: operand select -> 24 x 20 multiply (2 stages) -> 46-bit accumulate -> round, sat20
          |  result (forwarded, written back, demod input)            env_cordic (16 stages)
          v
   env_seq final value --> env_dec (sum of D, round, shift, sat16) --> env_out (8-deep FIFO,
                                                                       drop on full) --> env_out_*
   env_regs: APB4 slave, per-channel settings, coefficient window, STATUS (W1C), env_irq

2. Units
========

====================  ========  ================================================================
unit                  prefix    role
====================  ========  ================================================================
``env_top``           top\_     pins, unit wiring
``env_rst_sync``      rsync\_   active-low reset: asynchronous assert, two-flop synchronous release
``env_in``            in\_      input FIFO, 8 samples with the head register, back-pressure
``env_fifo_mem``      fmem\_    FIFO storage wrapper (flops), one write and one read port; two
                                instances (input 8 x 22, output 8 x 22)
``env_seq``           seq\_     takes samples, per-channel sample counters, microsequence (7),
                                MAC op issue, memory addresses, strobes, final value
``env_mac``           mac\_     operand select, two-stage 24 x 20 multiplier, 46-bit accumulator,
                                round to nearest, saturation to 20 bits
``env_hilbert``       hil\_     delay-line addresses, symmetric-pair pre-add, tap constants,
                                in-phase latch
``env_demod``         dem\_     demodulator per mode: ``|u|``, v = sat16 of u, CORDIC operands
``env_cordic``        cor\_     pipelined CORDIC vectoring, gain compensation, sat to Q19
``env_dec``           dec\_     per-channel sum of D values, rounding shift, sat16, flags
``env_coef_mem``      cmem\_    coefficient store 120 x 24 (flops), sequencer and APB read ports
``env_state_mem``     smem\_    filter state 128 x 20 (two write ports) and Hilbert delay line
                                248 x 16 (two read ports), flops
``env_out``           out\_     output FIFO, 8 samples with the head register, drop on full, gap
``env_regs``          regs\_    APB4 slave, register map, locks, sticky status, interrupt
====================  ========  ================================================================

Naming follows the front end: a wire is named after the unit that drives it, flop outputs end in
``_q``, the register bank's setting outputs carry their field names (``regs_mode``). Per-channel
settings are packed buses with channel *c* at ``c*w +: w``. Shared definitions are in
``rtl/env/include/env_defs.vh`` (localparams, included inside each module body); the file list
is ``rtl/env/env.f``.

3. Pins of ``env_top``
======================

All inputs are synchronous to ``clk`` except ``rst_n``. Every output is a flop output or a
constant; no input reaches an output combinationally. In reset all outputs are 0 except
``PREADY`` (1).

==================  ===  =====  ==============================================================
pin                 dir  width  meaning
==================  ===  =====  ==============================================================
clk                 in   1      80 MHz clock
rst_n               in   1      asynchronous assert, released through ``env_rst_sync``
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
env_in_valid        in   1      input stream: a sample is offered
env_in_ready        out  1      input stream: the block takes it at this edge when valid (flop)
env_in_data         in   16     Q15 sample
env_in_chan         in   3      channel of the sample
env_in_flags        in   3      bit 0 SAT, bit 1 GAP, bit 2 FIRST of the source; only GAP is used
                                (FIRST ignored: no channel restart, 8.2)
env_out_valid       out  1      output stream: an envelope sample is presented
env_out_ready       in   1      output stream: the sink takes it at this edge when valid
env_out_data        out  16     Q15 envelope sample
env_out_chan        out  3      channel of the sample
env_out_flags       out  3      bit 0 SAT, bit 1 GAP, bit 2 FIRST (section 10)
env_irq             out  1      level interrupt, high while an enabled status bit is set
==================  ===  =====  ==============================================================

Chaining: ``sdf_out_valid``, ``sdf_out_data``, ``sdf_out_chan``, ``sdf_out_flags`` drive the
``env_in_*`` inputs of the same names, ``env_in_ready`` drives ``sdf_out_ready``.

4. Number formats
=================

========================  =======  ==========================================================
quantity                  bits     format
========================  =======  ==========================================================
input sample x            16       Q15, [-1, 1)
internal data word        20       Q19 (Q15 with four more fraction bits), [-1, 1):
                                   section inputs and outputs, demodulator output, state
coefficient               24       Q2.22 signed, [-2, 2): b0, b1, b2, a1, a2 of a section
product                   44       24 x 20 signed, exact
accumulator               46       exact: five products ``|p| <= 2^42`` sum below ``2^45``
Hilbert delay line v      16       Q15
Hilbert taps              24       Q2.22 constants (7.3)
CORDIC internal           24       Q21 (Q15 with six guard bits), signed
decimation sum            26       exact sum of up to 64 Q19 words
output                    16       Q15
========================  =======  ==========================================================

Definitions used below, for integers: ``floor`` rounds toward minus infinity;
``rnd(a, s) = floor((a + 2^(s-1)) / 2^s)`` for s >= 1 (round to nearest, ties toward plus
infinity), ``rnd(a, 0) = a``; ``satN(a)`` clamps to ``[-2^(N-1), 2^(N-1) - 1]``. Every
saturation that changes a value is a *saturation event* of the sample being processed (9.3).

5. Signal chain per channel
===========================

Sample *n* of a channel counts the samples processed since the channel's (re)start (8.2),
n = 0, 1, .. . All signals below are integers in the formats of section 4; values of indices
below 0 are 0 (the state starts at zero).

5.1 Input
---------

``s0[n] = 16 * x[n]`` (Q15 to Q19, exact).

5.2 Biquad section (direct form I)
----------------------------------

A section with input signal ``a`` and output ``y`` and coefficients ``b0, b1, b2, a1, a2`` (the
integers stored, value ``c / 2^22``)::

   acc[n] = b0 a[n] + b1 a[n-1] + b2 a[n-2] - a1 y[n-1] - a2 y[n-2]        (exact, 46 bits)
   y[n]   = sat20( rnd(acc[n], 22) )

A clamp is a saturation event. The coefficients are those of a ``scipy.signal`` second-order
section ``[b0, b1, b2, 1, a1, a2]``, each quantized as ``round(c * 2^22)`` and clamped to 24 bits
by the software that writes them; the block uses the integers as written. Scale each section's
numerator so that the section's own gain in its passband is about 1 (band-pass: at the
resonance; low-pass: at DC): ``scipy.signal.butter(.., output='sos')`` puts the whole cascade
gain into the first section, whose b coefficients then fall below the Q2.22 resolution (a
600 Hz fourth-order low-pass at 200 kS/s has a first-section b0 near 1e-8, which quantizes to
0). With per-section scaling the same low-pass has b0 = 366 / 2^22.

Band-pass cascade: NBP sections (CFG.NBP, 0..4); section *j* (j = 0..NBP-1) uses coefficient
section *j* of the channel's profile, input ``s_j``, output ``s_(j+1)``. Its output
``u = s_NBP`` (u = s0 for NBP = 0).

Low-pass cascade: NLP sections (CFG.NLP, 0..2); section *t* uses coefficient section ``4 + t``,
input ``s_(5+t)``, output ``s_(6+t)``; ``s5 = d`` (demodulator output, 5.3). The final value is
``f = s_(5+NLP)`` (``f = d`` for NLP = 0).

Because section *j*'s past inputs are section *j-1*'s past outputs, the state memory holds each
signal once (two past values per signal, 8.1).

5.3 Demodulator (CFG.MODE)
--------------------------

=====  ======  ==================================================================================
MODE   name    d[n]
=====  ======  ==================================================================================
0      ABS     ``min(|u[n]|, 2^19 - 1)``: full-wave rectification (clamp only for u = -2^19)
1      SQR     ``sat20( rnd(8 u[n] * u[n], 22) ) = min(rnd(u[n]^2, 19), 2^19 - 1)``: square law
               with the binary point kept, ``d = u^2`` in Q19 (a full-scale sine of amplitude A
               gives the mean ``A^2 / 2``); computed on the MAC with coefficient ``8u``
2      AMAG    analytic magnitude of ``v[n-16]`` (5.4), in Q19
3      --      reserved, a CFG write with MODE 3 is refused (11.1)
=====  ======  ==================================================================================

5.4 Analytic magnitude (MODE = AMAG)
------------------------------------

``v[n] = sat16( rnd(u[n], 4) )`` (Q19 to Q15) is written into the channel's delay line after
sample *n*'s Hilbert reads. The Hilbert FIR of sample *n* runs over the 31 values
``v[n-1] .. v[n-31]``, centred on ``v[n-16]``; only the taps at odd distance k from the centre
are nonzero, odd-symmetric, so each symmetric pair is pre-added (8 products)::

   q_acc[n] = sum_{k = 1, 3, .., 15}  h_k * ( v[n-16-k] - v[n-16+k] )     (older minus newer)
   Q[n]     = sat16( rnd(q_acc[n], 22) )        (Q15; clamp is a saturation event)
   I[n]     = v[n-16]                           (the centre tap: group delay matched)
   d[n]     = min( cordic(|I[n]|, |Q[n]|), 2^19 - 1 )      (7.4)

The difference ``v[n-16-k] - v[n-16+k]`` is exact (17 bits). ``h_k`` = ``round(2^22 * 2/(pi k)
* w_k)``, ``w_k = 0.54 + 0.46 cos(pi k / 15)`` (Hamming window over the 31 taps), fixed
constants:

====  ==========  ====  ==========  ====  ==========  ====  ==========
k     h_k         k     h_k         k     h_k         k     h_k
====  ==========  ====  ==========  ====  ==========  ====  ==========
1     2,643,336   5     411,207     9     118,037     13    24,600
3     811,865     7     224,327     11    56,365      15    14,241
====  ==========  ====  ==========  ====  ==========  ====  ==========

``Q`` is the Hilbert transform of the band-pass output delayed by 16 samples
(``H{cos} = sin``), so ``d[n]`` is the envelope of ``u[n-16]`` (16-sample delay on top of the
filters). The FIR's gain ``|H(f)| = |2 sum h_k/2^22 sin(2 pi k f / fs)|`` is 0.9781 .. 1.0054
for ``0.05 fs <= f <= 0.45 fs`` (10 kHz .. 90 kHz at 200 kS/s; from the tap table on a grid of
step 10^-6 fs: minimum at 0.05 and 0.45 fs, maximum near 0.0746 and 0.4254 fs, as ``|H|`` is
symmetric about fs/4); below that it falls: 0.59 at
0.02 fs (4 kHz), 0.46 at 0.015 fs, 0.32 at 0.01 fs. A resonance below 0.05 fs gives an analytic
magnitude with a ripple at twice the resonance frequency (the low-pass removes it) and a scale
below 1; ``scipy.signal.hilbert`` (an ideal transformer) differs from it by that gain error
(9.4). ``|Q| <= 1.03 * 2^16`` for any input, so sat16 of Q is reached only by adversarial input.

5.5 Decimation and output
-------------------------

D = DEC.D_M1 + 1 (1..64), S = DEC.SHIFT (0..25). Output *m* (m = 0, 1, ..) sums the final values
of samples ``mD .. mD + D - 1`` of the run and is emitted when sample ``mD + D - 1`` completes::

   sum[m] = sum_{i = 0}^{D-1} f[mD + i]                 (exact, 26 bits)
   y[m]   = sat16( rnd(sum[m], S) )                     (Q15 output)

With D a power of two, ``S = log2(D) + 4`` gives the mean in Q15; smaller S is a gain of
``2^(log2(D) + 4 - S)``. Reset value S = 4 (D = 1: ``y = rnd(f, 4)``). Flags of output *m*:
SAT = a saturation event in any of its D samples or the clamp of y[m]; GAP as section 10
defines it (earlier outputs of the channel dropped, or an input GAP flag in its D samples);
FIRST = m = 0 of the run. A stop (8.2) discards the partial sum; samples of a run are never
mixed with those of the previous run.

6. Cycle budget and schedule
============================

6.1 Channel schedule
--------------------

``env_seq`` processes one sample at a time, in the order the samples entered the input FIFO,
whatever their channel: there are no per-channel time slots. A sample of a channel whose CTRL.EN
is 0 when ``env_seq`` takes it (EN as it stood before that edge: a CTRL write acting at the take
edge counts from the next sample) is dropped (1 cycle, no state change, no flag: the channel is
off). Eight channels at 200 kS/s give one sample per 50 cycles on average; the longest
configuration takes 44 cycles per sample (table 6.3), so the FIFO never fills at that rate
(a burst of eight simultaneous samples is done in 352 cycles, before the next burst at 400).
When the FIFO is full ``env_in_ready`` is 0: the source holds its sample, none is lost.

6.2 Microsequence
-----------------

Cycle numbers *k* count from the sample's cycle 0 (6.4). ``env_seq`` *issues* a MAC op in cycle
*k*: its op fields and memory addresses are flop outputs during cycle *k*; the operands enter the
MAC at the end of *k* and the result of a sum whose last op issued in cycle *k* is
``mac_res_q`` in cycle **k + 5** (forwarded to an op issued in that cycle). One op per cycle; the
ops of one sum are consecutive. ``H = 8`` for AMAG, else 0.

===================  =========================  ============================================
ops                  cycles                     contents
===================  =========================  ============================================
Hilbert (AMAG)       0 .. 7                     op j: tap ``h_(2j+1)``, pair of k = 2j + 1;
                                                one sum; Q in cycle 12; I read in cycle 8
band-pass section j  H + 5j .. H + 5j + 4       slots 0..4: ``b1 a[n-1]``, ``b2 a[n-2]``,
                                                ``-a1 y[n-1]``, ``-a2 y[n-2]``, ``b0 a[n]``
square (SQR)         U                          coefficient ``8u``, data u; one-op sum
low-pass section t   S1 + 5t .. S1 + 5t + 4     slots as for band-pass
===================  =========================  ============================================

The state ops of a section (slots 0..3) read only the channel's state; only slot 4 needs the
new input, the previous section's result, which arrives exactly in that cycle (5 cycles after
the previous slot 4). Sections therefore follow each other without a bubble. With NBP >= 1,
``U = H + 5 NBP + 4`` is the cycle in which u is ``mac_res_q``; with NBP = 0, u = s0 is
available from cycle 0 (U = 0). The demodulator output d is available from cycle:

=====  =========================================================================================
mode   d available in cycle Dd
=====  =========================================================================================
ABS    ``Dd = U + 1`` (``|u|`` registered in ``env_demod``)
SQR    ``Dd = U + 5`` (the square op issued in cycle U)
AMAG   ``Dd = 28``: Q in cycle 12, CORDIC operands registered at the end of 12, 16 stages (7.5)
=====  =========================================================================================

The low-pass cascade starts at ``S1 = max(L + 1, Dd - 4)``, L the last op before it: L = U for
SQR, ``L = H + 5 NBP - 1`` otherwise (-1 when there is none). Its slot 4 (``S1 + 4 >= Dd``)
takes d. In AMAG, v[n] is written into the delay line in cycle ``Wv = max(U, 9)``, after the
sample's delay-line reads (cycles 0..8). The final value f is available in cycle
``Yf = S1 + 5 NLP + 4`` (NLP >= 1) or ``Yf = Dd`` (NLP = 0). The sample's last cycle is

   ``E = max(Yf, U if NBP >= 1, Wv if AMAG)``.

In cycle E the last state write of the sample happens and, if another sample waits, the next
one is taken; its cycle 0 is E + 2 (one set-up cycle, E + 1). **Cycles per sample T = E + 2.**

6.3 Cycles per sample (T) and MAC ops
-------------------------------------

=====  ====  ===============  ===============  ===============  ============
mode   NBP   T, NLP = 0       T, NLP = 1       T, NLP = 2       MAC ops
=====  ====  ===============  ===============  ===============  ============
ABS    0     3                11               16               5 NLP
ABS    1     12               17               22               5 + 5 NLP
ABS    2     17               22               27               10 + 5 NLP
ABS    3     22               27               32               15 + 5 NLP
ABS    4     27               32               37               20 + 5 NLP
SQR    0     7                12               17               1 + 5 NLP
SQR    1     16               21               26               6 + 5 NLP
SQR    2     21               26               31               11 + 5 NLP
SQR    3     26               31               36               16 + 5 NLP
SQR    4     31               36               41               21 + 5 NLP
AMAG   0..3  30               35               40               8 + 5 NBP + 5 NLP
AMAG   4     34               39               **44**           28 + 5 NLP
=====  ====  ===============  ===============  ===============  ============

The worst configuration (four band-pass sections, AMAG, two low-pass sections) issues 38 MAC ops
(20 + 8 + 10) in 44 cycles: 50 >= 44, the target holds with 6 cycles to spare. The Hilbert FIR
is on the shared MAC (8 ops); its sum runs before the band-pass cascade because it reads only
``v[n-1] .. v[n-31]``, and the CORDIC latency (16) overlaps the band-pass cascade. A dropped
sample (channel off) takes 1 cycle.

6.4 Timing of one sample and latency
------------------------------------

Edges count rising edges of ``clk``. Let the input handshake (``env_in_valid`` and
``env_in_ready``) be at edge *e*. With the input FIFO empty and ``env_seq`` idle, the sample is
the FIFO head after *e*, ``env_seq`` takes it at edge *e + 1* (set-up cycle after that), and
cycle *k* of the sample is the cycle after edge **e + 2 + k**. The final value leaves
``env_seq`` (``seq_fin_valid_q``) in cycle E + 1, ``env_dec`` presents the output in cycle
E + 4 (``dec_valid_q``), and the output FIFO's head register loads it at the next edge:

   **latency L = E + 7 edges**: ``env_out_valid`` rises at edge ``e + E + 7`` when the sample
   completes an output, the output FIFO is empty and the block was idle. L = T + 5.

==============================  ======  =======  =======
configuration                   E       T        L
==============================  ======  =======  =======
ABS, NBP 0, NLP 0               1       3        8
ABS, NBP 4, NLP 2               35      37       42
SQR, NBP 4, NLP 2               39      41       46
AMAG, NBP 0..3, NLP 0           28      30       35
AMAG, NBP 4, NLP 2              42      44       49
==============================  ======  =======  =======

Other configurations: L = T + 5 with T from 6.3. Queueing behind other samples (input FIFO)
or a full output FIFO head adds to it; the tests measure L from an idle block. In AMAG the
envelope sample f[n] describes ``u[n-16]``; the group delays of the filters add on top (signal
delay, not latency).

7. Arithmetic units
===================

7.1 MAC pipeline (``env_mac``)
------------------------------

=======  =========  ===================================================================
stage    edge       operation (op issued in cycle k)
=======  =========  ===================================================================
E1       end of k   operands: coefficient (24) and data (20) selected and registered
E2       k + 1      multiplier stage 1: ``pp_hi = c * data[19:10]`` (signed 10 bits),
                    ``pp_lo = c * data[9:0]`` (unsigned 10 bits), 34 bits each
E3       k + 2      multiplier stage 2: ``p = pp_hi * 2^10 + pp_lo`` (44 bits, exact)
E4       k + 3      ``acc = (first ? 0 : acc) + (neg ? -p : p)`` (46 bits, exact)
E5       k + 4      last op of a sum: ``mac_res_q = sat20(rnd(acc, 22))``, saturation flag
=======  =========  ===================================================================

Coefficient sources: coefficient memory, Hilbert tap constant, ``8 x data`` (square). Data
sources: state memory word (zero when the word is older than the run, 8.1), the MAC's own
result (forward), ``s0 = 16 x``, the demodulator's d, the Hilbert pair difference. A sum ends
with a *write tag* when its result is a section output: the result is written into the state
memory in cycle k + 5.

7.2 Hilbert branch (``env_hilbert``)
------------------------------------

On the shared MAC, 8 ops per sample (no multiplier of its own). Per op, two delay-line reads
(ports A and B), the 17-bit pair difference and the tap constant are combinational from the
sequencer's flops; the centre value ``v[n-16]`` is read on port A in cycle 8 and held
(``hil_i_q``). Delay-line addressing per channel: v[n] is stored at index ``n mod 31`` of the
channel's 31 words, ``v[n-L]`` is at ``(n - L) mod 31``, and reads as 0 when ``n < L``.

7.3 Demodulator (``env_demod``)
-------------------------------

Combinational from u (``mac_res_q``, or s0 for NBP = 0): ``|u|`` clamped (loaded at the end of
cycle U in ABS), ``v = sat16(rnd(u, 4))`` (delay-line write data in cycle Wv), and in cycle 12
the CORDIC operands ``I = hil_i_q`` and ``Q = sat16(mac_res_q)``. ``dem_d`` is the CORDIC result
in AMAG and the registered ``|u|`` otherwise (in SQR d is the MAC result itself).

7.4 CORDIC vectoring (``env_cordic``)
-------------------------------------

Inputs ``a = |I|``, ``b = |Q|`` (0..32768, the first quadrant holds the magnitude).
``x_0 = 64 a``, ``y_0 = 64 b`` (Q21, 24-bit signed), then N = 12 iterations, i = 0..11::

   sigma_i = +1 if y_i >= 0 else -1
   x_(i+1) = x_i + sigma_i * floor(y_i / 2^i)
   y_(i+1) = y_i - sigma_i * floor(x_i / 2^i)

(arithmetic shifts). Gain ``K_12 = prod_{i=0}^{11} sqrt(1 + 2^-2i) = 1.6467602``; compensation
constant ``C = round(2^23 / K_12) = 5,094,007``; result in Q19::

   m = rnd(x_12 * C, 25),    cordic(a, b) = m,    d = min(m, 2^19 - 1)  (clamp: saturation event)

``x_i`` never decreases and ``x_12 <= K_12 sqrt(2) 2^21 < 2^23``: no overflow in 24 bits.

Error bound, for ``r = 16 sqrt(a^2 + b^2)`` (the exact magnitude in Q19) and an unclamped d:

* Residual angle: the iterations reach the angle ``|theta_N| <= atan(2^-11)`` (inputs in
  0..90 degrees are inside the 99.9 degree convergence range), so the exact recurrence gives
  ``K r cos(theta_N)``, relative error ``1 - cos(atan(2^-11)) <= 2^-23``: at most
  ``2^19 * 2^-23 = 0.0625`` Q19 units.
* Truncation: iteration 0 is exact; each floor at iterations i = 1..11 adds an error vector of
  norm below ``sqrt(2)`` Q21 units, which the later iterations scale by at most
  ``prod_{j=i+1}^{11} sqrt(1 + 2^-2j)``. Sum over i: 15.64 Q21 units; divided by K: 9.50 Q21 =
  2.37 Q19 units.
* Constant: ``|C / 2^23 - 1/K| <= 2^-24``, times ``x_12 < 1.65 * 2^21``: 0.21 Q21 = 0.05 Q19.
* Final rounding: 0.5 Q19.

   **|m - r| <= 3.0 Q19 units (0.19 LSB of Q15)**, i.e. ``|cordic - 16 sqrt(I^2 + Q^2)| <= 3``.

7.5 CORDIC pipeline
-------------------

Operands in cycle 12 (``dem_cor_valid``). The edge ending cycle 12 registers x_0, y_0; the
edges ending cycles 13 .. 24 do one iteration each (x_12 at the end of 24); the edge ending 25
registers multiplier stage 1 (partial products of ``x_12 * C``), the edge ending 26 stage 2
(sum), and the edge ending 27 the rounding and clamp: ``cor_mag_q`` and ``cor_valid_q`` hold
the result in cycle 28, 16 cycles after the operand cycle (``ENV_COR_LAT``). One operand pair
per cycle could enter (fully pipelined); the schedule uses one per sample.

7.6 Decimator (``env_dec``)
---------------------------

Per channel a 26-bit sum, a 6-bit phase and the group's SAT, GAP and FIRST bits. Stage A (end
of the cycle with ``seq_fin_valid_q``): sum and phase update; when the phase reaches D - 1 the
completed sum is passed on and the phase returns to 0. The test is phase >= D - 1, so a phase
past D - 1 (which the DEC lock never allows) also ends the group and cannot hang the channel.
Stage B: ``sum + 2^(S-1)`` (27 bits). Stage C: arithmetic shift by S, sat16, flags:
``dec_valid_q``. D and S travel with the sample (taken with it), so a DEC write after a stop
never touches a sample in flight.

8. Memories and channel state
=============================

8.1 Sizes and organization
--------------------------

All arrays are flops behind wrappers, each below the flow's 4,096-bit limit for memories
inferred in synthesis; data flops have no reset (a word is read only after it was written, or
masked).

==================  ==============  ======  ==========================================================
array               words x bits    bits    organization
==================  ==============  ======  ==========================================================
coefficients        120 x 24        2,880   index ``30 p + 5 s + k``: profile p 0..3, section s 0..5
                                            (0..3 band-pass, 4..5 low-pass), k 0..4 = b0 b1 b2 a1 a2
filter state        128 x 20        2,560   index ``16 c + 2 g + b``: channel c, signal g 0..7
                                            (s0 .. s4, d = s5, s6, s7), slot b
Hilbert delay line  248 x 16        3,968   index ``31 c + i``, i = n mod 31
input FIFO          8 x 22          176     data 15:0, channel 18:16, flags 21:19
output FIFO         8 x 22          176     same word
==================  ==============  ======  ==========================================================

Filter state per channel: 8 signals x 2 past values (16 words) instead of 6 sections x 4
words: a section's past inputs are the previous section's past outputs. Signal g of sample n is
written into slot ``n mod 2``; so ``g[n-1]`` is in slot ``(n-1) mod 2`` and ``g[n-2]`` in slot
``n mod 2`` (read before the write of sample n). A word of lag L reads as zero when ``n < L``
(the data operand is forced to 0), so no clearing pass is needed at a start.

Writes: the MAC result of each section's sum (write port B, cycle k + 5 of its slot 4); s0 in
the cycle after band-pass slot 4 of section 0, and d in the cycle after low-pass slot 4 of
section 0 (port A, from the MAC's registered data operand ``mac_data_e1``). The two ports never
write the same word. Every signal a configuration reads is written once per sample, after its
reads and no later than cycle E.

8.2 Per-channel counters, start and stop
----------------------------------------

``env_seq`` holds per channel: ``n mod 2`` (slot), ``n mod 31`` (delay-line index),
``min(n, 31)`` (masking), a restart-pending bit. Writing CTRL.EN 0 -> 1 sets restart pending;
the channel's next taken sample has n = 0 and carries the restart to ``env_dec`` (phase 0, new
sum, FIRST). A sample is taken only while its channel's EN = 1; one taken is processed to the
end and its output, if it completes one, is emitted even if EN fell meanwhile. The partial sum of
a stopped channel is discarded at the restart. The settings a sample uses (MODE, PROFILE, NBP,
NLP, D, S) are taken with it. Samples of the old run still in the input FIFO at a restart are
processed as samples of the new run.

The input FIRST flag is ignored: only CTRL.EN starts a run. A restart of the source (FIRST on
one of its samples) does not restart the channel; the filters' state, the delay line, the
sample counters and the decimation phase run on across the break, and the next output carries
no FIRST. Software that wants a clean start after a source restart stops and starts the
channel (CTRL.EN 1 -> 0 -> 1).

9. Saturation, errors and references
====================================

9.1 Bit-exact model
-------------------

Sections 5 and 7.4 define every output bit. The NumPy model runs them on the samples of each
channel in arrival order; the RTL is bit-exact against it.

9.2 Overflow
------------

No intermediate overflows: products and the accumulator are exact (4), the decimation sum is
exact. The values that can clamp: each section output (sat20), ``|u|`` (u = -2^19), the square
(u = -2^19), v (sat16), Q (sat16), the magnitude (above ``2^19 - 1``), the output (sat16).

9.3 Saturation events
---------------------

Each clamp is a saturation event of the sample; it sets the output SAT flag of the output the
sample contributes to and the channel's sticky STATUS.SAT (11.2), also when the output is never
emitted (stop before the group ends; STATUS then still sets).

9.4 Error against float64 references
------------------------------------

Against ``scipy.signal.sosfilt`` with the quantized coefficients (``c / 2^22``) and the same
input: each section adds a rounding error ``|e| <= 2^-20`` (half a Q19 unit) at its output,
which circulates through its own recursion and the later sections. With ``g_j`` the impulse
response from section j's output rounding to the cascade output (``1/A_j(z)`` times the later
sections' transfer functions), the cascade output error is at most
``sum_j 0.5 ||g_j||_1`` Q19 units (no clamp). ABS passes an input error unchanged; SQR turns an
input error e into at most ``2|u| e / 2^19 + e^2 / 2^19 + 0.5`` Q19 units; AMAG: v adds 0.5 Q15,
Q adds 0.5 Q15 plus ``sum |h_k| 2^-22 * 2`` times the error of v (2.05 times), the CORDIC 3 Q19
units (7.4), and the magnitude is 1-Lipschitz in (I, Q). Against ``scipy.signal.hilbert`` add
``|1 - |H(f)|| A`` for a band-pass signal of amplitude A at frequency f (5.4). The decimator adds
0.5 output LSB (rounding). The comparison bound of a test is this sum for its coefficients.

10. Output FIFO and stream
==========================

Capacity 8 samples (``ENV_OUT_DEPTH``), the head register included. An output offered at an edge
where 8 are held is dropped, even if the head leaves at that edge; the drop sets the channel's
sticky STATUS.OVF (next edge) and its pending-gap bit. The next output of that channel written
carries GAP and clears the bit. GAP is also set when one of the output's D input samples
carried the input GAP flag (the source lost samples). Samples leave in the order written;
``env_out_valid`` holds with its payload until ``env_out_ready``; disabling a channel does not
remove its samples.

=====  ======  ==================================================================
bit    flag    meaning
=====  ======  ==================================================================
0      SAT     a saturation event in this output's samples, or its sat16 clamp
1      GAP     earlier outputs of this channel were dropped (full FIFO), or the
               source flagged a gap on one of its input samples
2      FIRST   first output (m = 0) after a start
=====  ======  ==================================================================

The input FIFO (``ENV_IN_DEPTH`` = 8, the head register included) never drops:
``env_in_ready`` is a flop, 1 exactly when fewer than 8 samples are held after the edge, so a
sample offered with ``env_in_ready`` = 1 always fits.

11. Register map
================

11.1 Access rules
-----------------

``PREADY`` is always 1. ``PRDATA`` and ``PSLVERR`` are flops loaded at the edge that ends the
setup phase and cleared at the edge that ends the access phase (``PRDATA`` is 0 for a write).
Byte lanes with ``PSTRB`` 0 keep their bits; range checks look at the merged word. Reserved
bits read 0 and ignore writes.

All access checks (address, read-only, locks, ranges) are decided in the setup cycle
(``PSEL`` = 1, ``PENABLE`` = 0) with the state of that cycle. A write that passes them loads
a write select (one flop per target register) at the edge that ends its setup phase, and acts
at the edge that ends the access phase (``PSEL`` = ``PENABLE`` = 1) that follows it; the
select is cleared at that edge. So a write acts exactly when its ``PSLVERR`` is 0, and:

* an access phase without a setup phase in the cycle before it, or after the setup phase of a
  read, writes nothing;
* a lock that changes between the setup and the access cycle does not change the outcome.

The master keeps ``PADDR``, ``PWRITE``, ``PWDATA`` and ``PSTRB`` stable from the setup to the
access cycle (APB4 rule): the access phase writes the data, strobes and coefficient address it
finds on the pins, which are the ones the setup cycle checked. The bound APB checker of the
test benches asserts this rule at every transfer; a master that breaks it can write a value
that was not checked.
``PSLVERR`` = 1, with no state change, for:

* an address outside the map, or ``PADDR[1:0]`` != 0 (read or write; PRDATA 0);
* a write to a read-only register (ID, FIFO_STAT, IRQ_SUM);
* a write to CFG or DEC of a channel whose CTRL.EN is 1 (settings change only with the channel
  stopped);
* a write to a coefficient of profile p while any channel with CTRL.EN = 1 has CFG.PROFILE = p,
  or while ``env_seq`` holds a sample of profile p (from the edge that takes the sample through
  its last cycle E, 6.2, as seen in the write's setup cycle; at most 44 cycles after a stop);
* a write with CFG.MODE = 3, CFG.NBP > 4, CFG.NLP = 3 or DEC.SHIFT > 25.

CTRL, IRQ_EN and STATUS (W1C) are writable at any time.

11.2 Global registers
---------------------

======  ==========  ======  ===========================================================  ===========
addr    register    access  fields                                                       reset
======  ==========  ======  ===========================================================  ===========
0x000   ID          RO      block 0x454E_56 ("ENV") in 31:8, version 1 in 7:0            0x454E_5601
0x004   FIFO_STAT   RO      3:0 IN_LEVEL (0..8); 11:8 OUT_LEVEL (0..8)                   0
0x008   IRQ_SUM     RO      7:0 channel c has an enabled STATUS bit set                  0
0x010   STATUS      W1C     7:0 SAT (bit c), 15:8 OVF (bit c)                            0
0x014   IRQ_EN      RW      15:0 enables, layout of STATUS                               0
======  ==========  ======  ===========================================================  ===========

A status bit that sets in the edge of its W1C write stays set. SAT[c] sets at the end of cycle
E + 2 of a sample of c with a saturation event in the chain, and at the end of cycle E + 4 of
the sample that completes an output of c clamped by sat16, with the output (cycle numbers of
6.2; ``dec_sat_pulse_q[c]`` is high in those cycles); OVF[c] at the edge after
``out_drop_q[c]``. ``env_irq`` is a flop: ``OR(STATUS & IRQ_EN)``, one edge behind STATUS.

11.3 Channel registers, base 0x100 + 0x20 x c
---------------------------------------------

======  ==========  ======  ==========================================================  ===========
offset  register    access  fields                                                      reset
======  ==========  ======  ==========================================================  ===========
0x00    CTRL        RW      0 EN                                                        0
0x04    CFG         RW\*    1:0 MODE (0 ABS, 1 SQR, 2 AMAG); 5:4 PROFILE;               0
                            10:8 NBP 0..4; 13:12 NLP 0..2
0x08    DEC         RW\*    5:0 D_M1 (D = 1..64); 12:8 SHIFT 0..25                      0x0000_0400
======  ==========  ======  ==========================================================  ===========

RW\*: locked while the channel's CTRL.EN = 1 (11.1). Offsets 0x0C .. 0x1C are outside the map.

11.4 Coefficient window, 0x800 .. 0x9FC
---------------------------------------

Coefficient k (0 b0, 1 b1, 2 b2, 3 a1, 4 a2) of section s (0..5) of profile p (0..3) is at
``0x800 + 0x80 p + 0x14 s + 4 k``, bits 23:0, two's complement Q2.22; bits 31:24 read 0 and
ignore writes. RW, locked per profile (11.1). Offsets 0x78 and 0x7C of each profile are outside
the map. The store is not reset: software writes every coefficient a profile uses before a
channel runs with it (a section beyond NBP or NLP is never read). Addresses 0x00C, 0x018 ..
0x0FC, 0x200 .. 0x7FC and 0xA00 .. 0xFFC are outside the map.

12. Unit interfaces
===================

Widths in brackets. All units take ``clk`` and ``rst_n`` (the synchronized reset) except the
memory wrappers (``clk`` only, data flops without reset). "Cycle k" is that of 6.2: a ``_q``
output "in cycle k" is the flop value during cycle k. Per-channel settings: packed, channel c at
``c*w +: w``.

12.1 ``env_top``, ``env_rst_sync``, ``env_fifo_mem``
----------------------------------------------------

``env_top``: the pins of section 3. ``env_rst_sync``: ``clk``, ``rst_n`` (pin), ``rsync_rst_n``
(out). ``env_fifo_mem #(DEPTH, AW, WIDTH)``: ``mem_wr_en``, ``mem_wr_addr[AW]``,
``mem_wr_data[WIDTH]`` (write at the edge), ``mem_rd_addr[AW]``, ``fmem_rd_data[WIDTH]``
(combinational read). Instances: input (``in_mem_*`` / ``imem_rd_data``) and output
(``out_mem_*`` / ``omem_rd_data``), both DEPTH 8, AW 3, WIDTH 22.

12.2 ``env_in``
---------------

==================  ===  =====  ==============================================================
port                dir  width  meaning
==================  ===  =====  ==============================================================
env_in_valid        in   1      pins
env_in_data         in   16
env_in_chan         in   3
env_in_flags        in   3
env_in_ready        out  1      flop: 1 when fewer than 8 held after this edge
seq_pop             in   1      the sequencer takes the head at this edge (only when valid)
in_valid_q          out  1      head register holds a sample
in_data_q           out  16     head sample
in_chan_q           out  3
in_flags_q          out  3
in_level_q          out  4      samples held, 0..8 (head included)
in_mem_wr_en        out  1      to the input ``env_fifo_mem``
in_mem_wr_addr      out  3
in_mem_wr_data      out  22
in_mem_rd_addr      out  3
imem_rd_data        in   22     combinational read of ``in_mem_rd_addr``
==================  ===  =====  ==============================================================

A sample accepted into an empty FIFO (or one whose head leaves at that edge with nothing
behind it) goes to the head register at that edge.

12.3 ``env_seq``
----------------

==================  ===  =====  ==============================================================
port                dir  width  meaning
==================  ===  =====  ==============================================================
in_valid_q          in   1      input FIFO head (12.2)
in_data_q           in   16
in_chan_q           in   3
in_flags_q          in   3
seq_pop             out  1      combinational: take the head at this edge
regs_en             in   8      CTRL.EN per channel
regs_start          in   8      one-cycle pulse: CTRL.EN written 0 -> 1 (restart pending)
regs_mode           in   16     CFG.MODE, 2 per channel
regs_prof           in   16     CFG.PROFILE
regs_nbp            in   24     CFG.NBP, 3 per channel
regs_nlp            in   16     CFG.NLP
regs_dm1            in   48     DEC.D_M1, 6 per channel
regs_shift          in   40     DEC.SHIFT, 5 per channel
mac_res_q           in   20     MAC result (12.4)
mac_res_valid_q     in   1
mac_sat_q           in   1      that result clamped
dem_d               in   20     demodulator output (12.6)
dem_sat             in   1      combinational: a demodulator clamp in this cycle
cor_sat_q           in   1      with ``cor_valid_q``: magnitude clamped (12.7)
cor_valid_q         in   1
seq_op_valid_q      out  1      a MAC op issues in this cycle
seq_op_first_q      out  1      first op of a sum (accumulator starts from 0)
seq_op_last_q       out  1      last op of a sum (result at k + 5)
seq_op_neg_q        out  1      subtract the product (a1, a2)
seq_op_csel_q       out  2      coefficient: 0 memory, 1 Hilbert tap, 2 square (8 x data)
seq_op_dsel_q       out  3      data: 0 state word, 1 forward ``mac_res_q``, 2 s0 = 16 x,
                                3 ``dem_d``, 4 Hilbert pair difference
seq_op_dzero_q      out  1      data operand forced to 0 (word older than the run)
seq_op_wr_q         out  1      write tag: the sum's result is written to the state memory
seq_op_waddr_q      out  7      its state index (8.1)
seq_cmem_addr_q     out  7      coefficient index of the op
seq_smem_raddr_q    out  7      state index read by the op
seq_smem_wr_en      out  1      port A write (s0 or d), the cycle after the slot 4 op; data
                                ``mac_data_e1``
seq_smem_waddr      out  7
seq_hil_rd_q        out  1      Hilbert pair op in this cycle
seq_hil_idx_q       out  3      its j, 0..7 (k = 2j + 1)
seq_hil_i_rd_q      out  1      cycle 8: read v[n-16] into ``hil_i_q``
seq_chan_q          out  3      channel of the sample in process
seq_wp_q            out  5      n mod 31
seq_cnt_q           out  5      min(n, 31)
seq_dl_wr_q         out  1      cycle Wv: write v[n]
seq_mode_q          out  2      MODE of the sample
seq_u_src_q         out  1      u from ``mac_res_q`` (0) or s0 (1, NBP = 0)
seq_dem_ld_q        out  1      cycle U in ABS: load ``|u|``
seq_cor_go_q        out  1      cycle 12 in AMAG: CORDIC operands valid
seq_x_q             out  16     the sample x
seq_fin_valid_q     out  1      cycle E + 1: final value of a sample
seq_fin_chan_q      out  3
seq_fin_data_q      out  20     f
seq_fin_sat_q       out  1      the sample had a saturation event
seq_fin_gap_q       out  1      the sample carried the input GAP flag
seq_fin_restart_q   out  1      n = 0 of a run
seq_fin_dm1_q       out  6      D_M1 taken with the sample
seq_fin_shift_q     out  5      SHIFT taken with the sample
seq_busy_q          out  1      a taken sample is in process (set-up to cycle E)
seq_prof_q          out  2      its profile (coefficient lock)
==================  ===  =====  ==============================================================

The sequencer never takes a sample before the previous one has written its last state word
(cycle E); the next cycle 0 is E + 2.

12.4 ``env_mac``
----------------

==================  ===  =====  ==============================================================
port                dir  width  meaning
==================  ===  =====  ==============================================================
seq_op_*            in          op fields of 12.3 (valid, first, last, neg, csel, dsel, dzero,
                                wr, waddr)
cmem_rd_data        in   24     coefficient of ``seq_cmem_addr_q`` (combinational)
hil_coef            in   24     Hilbert tap of the op
smem_rd_data        in   20     state word of ``seq_smem_raddr_q``
hil_diff            in   17     Hilbert pair difference
dem_d               in   20
seq_x_q             in   16
mac_data_e1         out  20     the data operand registered at the end of the issue cycle
                                (after select and zero mask): port A write data
mac_res_q           out  20     result, held until the next result
mac_res_valid_q     out  1      one cycle, k + 5 of the sum's last op
mac_sat_q           out  1      with ``mac_res_valid_q``: clamped
mac_wr_q            out  1      with ``mac_res_valid_q``: write tag (port B)
mac_waddr_q         out  7
==================  ===  =====  ==============================================================

12.5 ``env_hilbert``
--------------------

==================  ===  =====  ==============================================================
port                dir  width  meaning
==================  ===  =====  ==============================================================
seq_hil_rd_q        in   1
seq_hil_idx_q       in   3
seq_hil_i_rd_q      in   1
seq_chan_q          in   3
seq_wp_q            in   5
seq_cnt_q           in   5
smem_dl_data_a      in   16     delay-line word at ``hil_rd_addr_a``
smem_dl_data_b      in   16     delay-line word at ``hil_rd_addr_b``
hil_rd_addr_a       out  8      combinational: lag 16 + k (pair op) or 16 (centre read)
hil_rd_addr_b       out  8      combinational: lag 16 - k
hil_dl_waddr        out  8      combinational: ``31 c + n mod 31``
hil_diff            out  17     combinational: older minus newer, each masked to 0 when n < lag
hil_coef            out  24     combinational: ``h_(2j+1)``
hil_i_q             out  16     v[n-16] (0 when n < 16), loaded at the end of cycle 8
==================  ===  =====  ==============================================================

12.6 ``env_demod``
------------------

==================  ===  =====  ==============================================================
port                dir  width  meaning
==================  ===  =====  ==============================================================
seq_mode_q          in   2
seq_u_src_q         in   1
seq_dem_ld_q        in   1
seq_cor_go_q        in   1
seq_dl_wr_q         in   1
mac_res_q           in   20
seq_x_q             in   16
hil_i_q             in   16
cor_mag_q           in   20
dem_d               out  20     combinational: ``cor_mag_q`` in AMAG, registered ``|u|`` else
dem_v               out  16     combinational: sat16(rnd(u, 4)), delay-line write data
dem_cor_valid       out  1      combinational: ``seq_cor_go_q``
dem_cor_i           out  16     ``hil_i_q``
dem_cor_q           out  16     sat16(``mac_res_q``)
dem_sat             out  1      combinational: clamp of ``|u|`` (with ld), v (with dl_wr) or Q
                                (with go)
==================  ===  =====  ==============================================================

12.7 ``env_cordic``
-------------------

==================  ===  =====  ==============================================================
port                dir  width  meaning
==================  ===  =====  ==============================================================
dem_cor_valid       in   1      operands in this cycle
dem_cor_i           in   16     signed Q15
dem_cor_q           in   16     signed Q15
cor_valid_q         out  1      16 cycles after the operand cycle
cor_mag_q           out  20     magnitude, Q19, clamped to 2^19 - 1, held until the next
cor_sat_q           out  1      with ``cor_valid_q``: clamped
==================  ===  =====  ==============================================================

12.8 ``env_dec``
----------------

==================  ===  =====  ==============================================================
port                dir  width  meaning
==================  ===  =====  ==============================================================
seq_fin_*           in          12.3 (valid, chan 3, data 20, sat, gap, restart, dm1 6, shift 5)
dec_valid_q         out  1      an output, 3 cycles after ``seq_fin_valid_q``
dec_chan_q          out  3
dec_data_q          out  16
dec_flags_q         out  3      SAT, GAP (input gap of the group), FIRST
dec_sat_pulse_q     out  8      channel c: a final with sat (stage A) or a clamped output
                                (stage C), one cycle
==================  ===  =====  ==============================================================

12.9 ``env_coef_mem``, ``env_state_mem``
----------------------------------------

``env_coef_mem``: ``regs_cmem_wr_en``, ``regs_cmem_addr[7]``, ``regs_cmem_wr_data[24]``
(write at the edge), ``seq_cmem_addr_q[7]`` -> ``cmem_rd_data[24]`` and ``regs_cmem_addr[7]``
-> ``cmem_apb_data[24]`` (combinational reads). Index >= 120 reads 0 and is never written.

``env_state_mem``: state array: ``seq_smem_raddr_q[7]`` -> ``smem_rd_data[20]``; port A
``seq_smem_wr_en``, ``seq_smem_waddr[7]``, ``mac_data_e1[20]``; port B ``mac_res_valid_q`` and
``mac_wr_q``, ``mac_waddr_q[7]``, ``mac_res_q[20]``. Delay line: ``hil_rd_addr_a[8]`` ->
``smem_dl_data_a[16]``, ``hil_rd_addr_b[8]`` -> ``smem_dl_data_b[16]``, write
``seq_dl_wr_q``, ``hil_dl_waddr[8]``, ``dem_v[16]``. Index >= 248 reads 0.

12.10 ``env_out``
-----------------

Inputs ``dec_valid_q``, ``dec_chan_q[3]``, ``dec_data_q[16]``, ``dec_flags_q[3]``,
``env_out_ready``; outputs the ``env_out_*`` pins and

==================  ===  =====  ==============================================================
port                dir  width  meaning
==================  ===  =====  ==============================================================
out_drop_q          out  8      channel c: one-cycle pulse after a dropped output
out_level_q         out  4      outputs held, 0..8
out_mem_wr_en       out  1      to the output ``env_fifo_mem``
out_mem_wr_addr     out  3
out_mem_wr_data     out  22
out_mem_rd_addr     out  3
omem_rd_data        in   22
==================  ===  =====  ==============================================================

12.11 ``env_regs``
------------------

Inputs: the APB pins, ``in_level_q[4]``, ``out_level_q[4]``, ``dec_sat_pulse_q[8]``,
``out_drop_q[8]``, ``seq_busy_q``, ``seq_prof_q[2]``, ``cmem_apb_data[24]``. Outputs: PRDATA,
PREADY, PSLVERR, ``regs_irq_q`` (pin ``env_irq``), ``regs_cmem_wr_en`` (the coefficient write
select flop of the setup phase, gated by the access phase, 11.1), ``regs_cmem_addr[7]``
(combinational from PADDR: ``30 p + PADDR[6:2]``), ``regs_cmem_wr_data[24]`` and, all flops:

==================  =====  ========================================
port                width  field
==================  =====  ========================================
regs_en             8      CTRL.EN
regs_start          8      pulse: CTRL.EN written 0 -> 1
regs_mode           16     CFG.MODE
regs_prof           16     CFG.PROFILE
regs_nbp            24     CFG.NBP
regs_nlp            16     CFG.NLP
regs_dm1            48     DEC.D_M1
regs_shift          40     DEC.SHIFT
==================  =====  ========================================

13. Verification
================

The block's verification is described in *ubiety-spectra: envelope demodulator test plan*:
``env_top`` end to end (top-level tests with their scoreboard figures, bound checkers), every
unit of section 12 in its own bench, the proofs, the mutants, coverage, and the tests of the
bit-exact NumPy model (model/env) against SciPy; its expected values come from the model, the
float64 references or this specification, never from the RTL. The design side provides
``make lint`` and ``make elab`` (Yosys structural checks and cell count of ``env_top``),
``make env-synth`` (the stock flow's synthesis) and ``make env-sta`` (slow corner, before
placement, data pins).
