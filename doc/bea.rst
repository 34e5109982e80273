=================================================
ubiety-spectra: band-energy alarm specification
=================================================

:Block: ``bea_top``, band-energy alarm for eight channels of 32-bin spectra: bin-stream input or
        passive tap on the engine's AXI4 write channels, eight band energies per channel,
        exponential average, max-hold, warning and alarm levels with hysteresis and debounce,
        APB4 register bank
:Clock: one clock ``clk``, 80 MHz (12.5 ns), IHP SG13G2, slow corner 1.08 V / 125 C
:Language: Verilog-2005 RTL; SystemVerilog testbenches and bound checkers

.. contents::
   :depth: 2

1. Overview
===========

The alarm is the monitor's decision stage. It receives each channel's 32-bin spectrum (the DCT
output of the engine, 16-bit signed bins) either as a bin stream or by watching the engine's
spectrum writes on its AXI4 write channels, sums the squared bins of up to eight bands per
channel, averages each band energy over frames, keeps its maximum, and compares the average
with a warning and an alarm level, each with a set and a lower clear threshold and a debounce
count. Per channel a warning and an alarm pin show the OR over the channel's enabled bands; an
APB4 slave holds the settings, the readable energies, sticky and live status, interrupt enables
and one level interrupt.

Every spectrum is decided a fixed number of cycles after its end (section 7): 9 edges after its
last bin on the bin stream, 10 edges after the B response on the tap. The tap never stalls the
bus and takes two bins per cycle (one W beat) sustained.

::

   bea_in_* (valid/ready, bin, index,       tap_aw* tap_w* tap_b*  (inputs only)
             channel, last, bad)                      |
          |                                           v
          v                                  bea_axitap: slot -> channel, beat -> two bins,
   bea_in: framing rules, bin pairs          burst bad unless B OKAY, one burst tracked
          | pair tokens (2 bins, close)               | pair tokens (2 bins, close at B)
          v                                           v
   bea_energy (u_energy_in)                  bea_energy (u_energy_tap)
   |x|^2 two per cycle, 8 band sums          |x|^2 two per cycle, 8 band sums
          | frame result (8 x 36 bits)                | frame result, one edge later
          +---------------> bea_top: source select <--+
                                  | one frame per cycle at most
                                  v
                       bea_avg: E_avg, max-hold  <------>  bea_mem: BAND settings (flops),
                                  |                        thresholds, ENERGY, AVG, MAX
                                  v                        (bea_ram wrappers, flops)
                       bea_level: thresholds, debounce  <--->        ^
                                  |                                  |
                                  v                                  |
           bea_warn[7:0] bea_alarm[7:0] bea_dec_*      bea_regs: APB4 slave, status, IRQ
                                                         PSEL .. PRDATA PREADY PSLVERR bea_irq

2. Units
========

====================  ========  ================================================================
unit                  prefix    role
====================  ========  ================================================================
``bea_top``           top\_     pins, unit wiring, source select of the two frame results
``bea_rst_sync``      rsync\_   active-low reset: asynchronous assert, two-flop synchronous release
``bea_in``            in\_      bin stream: handshake, framing rules (4), bin pairs
``bea_axitap``        tap\_     passive AXI4 write tap: bursts, slot to channel, beats to pairs
``bea_energy``        en\_      squares and band sums of one source (two instances)
``bea_avg``           avg\_     exponential average, max-hold, PRIMED, max-hold clear flags
``bea_level``         lvl\_     threshold compares, debounce, levels, pins, decision strobe
``bea_mem``           mem\_     BAND settings (flops), thresholds, ENERGY, AVG, MAX (wrappers)
``bea_ram``           ram\_     storage wrapper: rows x columns of flops, no reset, one write
                                port, one row read port, one word read port
``bea_regs``          regs\_    APB4 slave, register map, sticky status, counters, interrupt
====================  ========  ================================================================

Naming follows the sigma-delta front end: a wire is named after the unit that drives it, flop
outputs end in ``_q``; per-channel or per-band wires are packed buses, channel *c* at
``c*w +: w``, band *b* of channel *c* at ``(8c + b)*w +: w``. Shared definitions are in
``rtl/bea/include/bea_defs.vh`` (localparams, included inside each module body); the file list
is ``rtl/bea/bea.f``.

3. Pins of ``bea_top``
======================

All inputs are synchronous to ``clk`` except ``rst_n``. Every output is a flop output or a
constant; no input reaches an output combinationally. In reset every output is 0. The ``tap_*`` inputs are wired to the engine's ``m_axi_*`` pins of the same
name (``tap_awaddr`` to ``m_axi_awaddr`` and so on); the tap drives nothing back.

==================  ===  =====  ==============================================================
pin                 dir  width  meaning
==================  ===  =====  ==============================================================
clk                 in   1      80 MHz clock
rst_n               in   1      asynchronous assert, released through ``bea_rst_sync``
bea_in_valid        in   1      bin stream: a bin is presented
bea_in_ready        out  1      flop: 0 in reset and in the cycle after a tap B handshake (4.3)
bea_in_bin          in   16     bin X[k], signed
bea_in_index        in   5      bin index k
bea_in_chan         in   3      channel
bea_in_last         in   1      last bin of the spectrum
bea_in_bad          in   1      the source marks the spectrum bad
tap_awaddr          in   32     engine AW channel, observed
tap_awlen           in   8
tap_awsize          in   3
tap_awburst         in   2
tap_awid            in   4
tap_awvalid         in   1
tap_awready         in   1
tap_wdata           in   32     engine W channel, observed
tap_wstrb           in   4
tap_wlast           in   1
tap_wvalid          in   1
tap_wready          in   1
tap_bresp           in   2      engine B channel, observed
tap_bid             in   4
tap_bvalid          in   1
tap_bready          in   1
PSEL                in   1      APB4 slave, 12-bit byte address, 32-bit data
PENABLE             in   1
PWRITE              in   1
PADDR               in   12
PWDATA              in   32
PSTRB               in   4      byte strobes, honoured on writes
PPROT               in   3      ignored: no protected registers
PRDATA              out  32     flop; zero outside the access phase
PREADY              out  1      flop: 1 in the second access cycle (one wait state, 9.1)
PSLVERR             out  1      flop; zero outside the access phase
bea_warn            out  8      channel c: a warning level of an enabled band is active
bea_alarm           out  8      channel c: an alarm level of an enabled band is active
bea_dec_valid       out  1      decision strobe: one cycle after the decision edge (7)
bea_dec_chan        out  3      with bea_dec_valid: the channel decided
bea_dec_bad         out  1      with bea_dec_valid: the spectrum was bad (nothing updated)
bea_irq             out  1      level interrupt, high while an enabled status bit is set
==================  ===  =====  ==============================================================

The tap takes the engine's subset of the AW signals; ``m_axi_awlock``, ``awcache`` and
``awprot`` carry nothing the alarm needs and are not tap inputs.

4. Inputs
=========

Edge numbers count rising edges of ``clk``; a handshake "at edge *h*" is one whose VALID and
READY are high in the cycle that ends at *h* (the receiving flops take the data at *h*).

4.1 Spectrum and channel source
-------------------------------

A spectrum is 32 bins X[0..31] of one channel. Per channel, CTRL.SRC[c] selects the source: 0
the bin stream, 1 the tap. A spectrum is *processed* only when, in every cycle of its span,
CTRL.EN[c] = 1 and CTRL.SRC[c] selects its source (and, for the tap, CTRL.TAP_EN = 1);
otherwise it is *dropped* without any effect (no counter, status or strobe). The span is:

* bin stream: from the cycle of its first bin's handshake through the cycle of its last bin's;
* tap: from the cycle in which its burst opens (4.4) through the cycle of its B handshake.

A processed spectrum is *good* or *bad* (4.2, 4.4). A bad spectrum updates nothing but its
channel's CNT.BAD, sticky STATUS.BAD and the decision strobe (with ``bea_dec_bad``): it neither
counts nor breaks a debounce run. Channel settings are locked while EN is 1 (9.1), so a processed
spectrum always sees one set of settings.

4.2 Bin stream framing
----------------------

The stream carries one spectrum after another: bins 0..31 of one channel in order, ``last`` on
bin 31. Spectra are delimited by ``last`` alone. The *position* p of a bin counts the bins of
the spectrum so far (0 for the first bin after reset or after a bin with ``last``). The channel
of the spectrum is the first bin's ``bea_in_chan``. A bin is a *protocol error* when

* its ``bea_in_index`` differs from p (p <= 31), or p >= 32 (no ``last`` at position 31), or
* it has ``last`` at a position other than 31 (early last), or
* its ``bea_in_chan`` differs from the spectrum's channel (p >= 1).

A spectrum is bad if any of its bins has ``bea_in_bad`` = 1 or is a protocol error. A protocol
error also sets the sticky STATUS.SEQ (edge *h* + 1), whether the spectrum is processed or
dropped (4.1). Bins at positions 32 and over are not
summed. Bin positions, not the index field, place a bin into bands.

``bea_in`` forms pairs: the bin at an odd position p is summed together with the one at p - 1,
as pair p >> 1, and a spectrum closes with its ``last`` bin. A spectrum with an early last is
bad, so the pair of its last bin (summed with a stale partner) is never stored.

4.3 Stream flow control
-----------------------

``bea_in_ready`` is a flop: 0 in reset and in the one cycle after each B handshake on the tap
(the cycle that ends at *b* + 1 for a B handshake at *b*), 1 otherwise. That cycle is the one in
which a stream spectrum ending would reach the source select together with a tap spectrum
(section 7); the stream never waits otherwise. The bins have no other back-pressure.

4.4 AXI4 tap
------------

The tap observes AW, W and B and drives nothing. It follows the engine's write pattern (the
engine's specification, AXI4 master rules): one ID (0), 16-beat INCR bursts of 4-byte beats at
64-byte aligned spectrum slots, at most one write burst outstanding, AWVALID at least one cycle
before the burst's first W beat.

Bursts. A burst *opens* in the first cycle of its AWVALID (a flop remembers an AWVALID held
without AWREADY, so a held AW opens once). One flag, ``tap_out_q``, marks a burst opened and
not yet answered. A B handshake while it is set answers that burst; a B with none outstanding
is *stray*: ignored, counted in TAP_CNT.STRAY and STATUS.STRAY. "Outstanding" is taken before
the cycle: a burst that opens in the cycle of a B is not answered by that B, and the flag stays
set for it.

Tracking. A burst that opens is *tracked* (its address is decoded and it takes the next W
beats) unless a B answers an outstanding burst in its opening cycle. A burst that opens while
one is outstanding is an *overlap*, counted in TAP_CNT.OVERLAP and STATUS.OVERLAP. With the
engine's pattern an overlap follows only a burst whose B never comes (a drain cut by a reset
of the engine or of the bus), so an overlap *abandons* the outstanding burst: a tracked one
ends without a spectrum, as a dropped one does (no result, no decision, nothing counted; its
partial sums are cleared), and the overlap is tracked in its place as a bad burst: the tap
cannot tell whether the W beats that follow are the overlap's or, from a master that issues
a second AW before its B, the older burst's (W beats follow their AWs in order), so the
overlap is decided bad at its B and tracking is exact again from the next burst. The
exception is an overlap that opens in the cycle of a B: that B answers the outstanding burst
(which closes as usual), and the overlap is not tracked (its beats feed nothing; the next B
answers it). At most one burst is outstanding and at most one is tracked, and a burst left
without its B costs the tap its own spectrum and the next one's, never a later one. Outside
the engine's pattern (a second AW before B) the older burst is lost, the newer one is bad,
and a B left over is stray.

Slot to channel. With base B (TAP_BASE), stride S (TAP_STRIDE), both multiples of 64, and
channel count N (TAP_CHANS, 1..8), the slot of channel c < N is the 64 bytes at
``B + c*S mod 2^32``, the engine's spectrum layout (spectrum of channel c at
``cfg_out_base + c*cfg_frame_stride``). A tracked burst with address A belongs to the lowest c <
N with ``A[31:6] = (B + c*S)[31:6]``: overlapping slots (S = 0, or a stride that wraps 2^32)
go to the lowest channel, so S = 0 maps every burst at B to channel 0. A burst in no slot is
*outside*: ignored and counted (TAP_CNT.OUTSIDE, STATUS.OUTSIDE). A burst in a slot but not at
its start (``A[5:0]`` != 0) belongs to the slot's channel and is bad.

Beats. Beat n (0..15, counted from the burst's first W handshake) carries bins 2n in bits 15:0
and 2n+1 in bits 31:16 (the engine's beat layout); beats from n = 16 on are not summed. A W
beat is taken by the tracked burst from the cycle it opens until its WLAST or its B, whichever
is first; W beats at other times are ignored.

Bad burst. A tracked burst in a slot is bad if any of: AWLEN != 15, AWSIZE != 2, AWBURST != 1
(INCR), AWID != 0 (each sampled in the opening cycle), address not at the slot start, a beat
with WSTRB != 1111, WLAST on a beat other than 15, no WLAST on beat 15, B before WLAST
(including the B in the cycle of WLAST: beats at that edge count), BRESP != OKAY, BID != 0,
a tracked overlap (above).
The spectrum ends at the B handshake: its energies are committed only then (section 7), so a
burst whose B is not OKAY never reaches ENERGY, AVG, MAX or a level.

TAP_CNT and STATUS count tap events only while CTRL.TAP_EN = 1 (in the event's cycle); the
burst bookkeeping above runs always, so enabling the tap in the middle of a burst is safe.

Throughput. Each W beat becomes one pair token the cycle after it; the tap has no buffer to
fill and no ready to drop, so back-to-back bursts (B, then the next AW) of all channels are
taken at one beat per cycle with none lost.

5. Arithmetic
=============

5.1 Band energy
---------------

Band b (0..7) of channel c covers bins LO..HI inclusive (BAND.LO, BAND.HI, 0..31); LO > HI is
an empty band (E = 0). Bands may overlap. For a good spectrum::

   E[b] = sum_{k = LO}^{HI} X[k]^2        exact, unsigned, 36 bits

``X[k]^2 <= 2^30`` (at -32768); 32 of them make at most ``2^35``, which needs 36 bits
(``BEA_E_W``). ``bea_energy`` squares two bins per cycle with ``|X|`` split into two bytes
(``|X|^2 = h^2 2^16 + 2 h l 2^8 + l^2``, exact), adds the pair's contribution to each band
(32 bits) and accumulates (36 bits).

5.2 Exponential average and max-hold
------------------------------------

Per band, with A = BAND.AVG_A (0..7) and the average's previous value ``E_avg`` (36 bits)::

   first good spectrum since EN rose (PRIMED = 0):   E_avg = E
   otherwise:   E_avg = E_avg + ((E - E_avg) >>> A)

``E - E_avg`` is exact (37 bits signed); ``>>>`` is the arithmetic shift (floor). The result
stays between E and the old ``E_avg``, so 36 bits hold it; A = 0 gives ``E_avg = E`` (averaging
off). Max-hold: ``MAX = E`` for the first good spectrum since EN rose or since a MAXCLR of the
band (5.3), else ``max(MAX, E)``. Max-hold follows E, not the average.

5.3 Levels
----------

Each band has two levels, warning and alarm, with independent settings: a set threshold SET,
a clear threshold CLR (32 bits, unsigned, in units of 16: the comparison is with ``16 * T``,
exact) and debounce counts N_SET, N_CLR (1..15). The compared value is ``V = E_avg`` (5.2).
A level has a state ACT (0 or 1) and a run count RUN (0..14). For each good spectrum of the
channel:

===========  =====================  ===============================================
ACT before   condition              update
===========  =====================  ===============================================
0            ``V >= 16 * SET``      RUN + 1 >= N_SET: ACT = 1, RUN = 0; else RUN + 1
0            ``V < 16 * SET``       RUN = 0
1            ``V < 16 * CLR``       RUN + 1 >= N_CLR: ACT = 0, RUN = 0; else RUN + 1
1            ``V >= 16 * CLR``      RUN = 0
===========  =====================  ===============================================

A bad spectrum changes no level. A band with BAND.BEN = 0 keeps both levels at ACT = 0,
RUN = 0 (its energies are still computed). While CTRL.EN[c] = 0 every level of channel c is
ACT = 0, RUN = 0. A CLR above SET is not an error: the table still applies. Warning and alarm
are independent; an alarm does not need a warning.

``bea_warn[c]`` is the OR of the warning ACT of the channel's eight bands, ``bea_alarm[c]``
of the alarm ACT (disabled bands are 0).

5.4 Start, stop and clear
-------------------------

PRIMED[c] is 1 from the update of the first good spectrum after EN[c] rose; it clears at
every edge that ends a cycle with EN[c] = 0, and so do the channel's levels and pins (this wins
over an update or a decision at the same edge: a spectrum judged processed before EN fell still
gives its counters and its decision strobe; one whose update is cleared so, but whose decision
edge ends a cycle with EN[c] = 1 again, decides its levels from ACT = 0, RUN = 0 on the average
its pipeline computed, although AVG reads 0). While PRIMED[c] = 0, ENERGY, AVG and MAX of
channel c read 0.
A MAXCLR write (bit b of channel c) ending at edge *w* makes MAX of that band read 0 from *w*
until the update of the next good spectrum, which then stores ``MAX = E``: exactly, a spectrum
with update edge U (section 7) takes the clear when ``w <= U - 2``; a clear at ``U - 1`` or
``U`` acts on the following spectrum, also when this one takes an earlier clear of the band.
A clear stays pending while EN = 0 and is taken by the first good spectrum after EN rises
(which stores ``MAX = E`` in any case, PRIMED being 0). Reset (``rst_n``) clears every control flop: settings
to their reset values, PRIMED, levels, pins, counters, status, the stream's position and the
tap's burst bookkeeping; a spectrum cut by reset is lost (the stream's next bins start at
position 0, so the rest of a cut spectrum is a protocol error; a burst cut by reset ends with a
stray B or a short, bad burst). Thresholds, ENERGY, AVG and MAX storage has no reset (6).

6. Storage
==========

=============  =============================  ======  ==========  =========================
storage        organisation                   bits    reset       where
=============  =============================  ======  ==========  =========================
BAND           64 registers x 32              2,048   yes         flops in ``bea_mem``
WARN_SET/CLR   ``bea_ram`` 8 rows x 16 x 32   4,096   none        ``bea_mem`` (u_ram_warn)
ALARM_SET/CLR  ``bea_ram`` 8 rows x 16 x 32   4,096   none        ``bea_mem`` (u_ram_alarm)
ENERGY         ``bea_ram`` 8 rows x 8 x 36    2,304   none        ``bea_mem`` (u_ram_e)
AVG            ``bea_ram`` 8 rows x 8 x 36    2,304   none        ``bea_mem`` (u_ram_avg)
MAX            ``bea_ram`` 8 rows x 8 x 36    2,304   none        ``bea_mem`` (u_ram_max)
levels         64 x 10 (ACT, RUN per level)   640     yes         flops in ``bea_level``
PRIMED, clear  8 + 64                         72      yes         flops in ``bea_avg``
=============  =============================  ======  ==========  =========================

A row is one channel; the decision pipeline reads and writes a whole row at once, the APB one
word. Every port takes decoded selects from flops (10.7), as a register file does. Every array stays at or under 4,096 bits, the flow's limit for memories in flops, so no
SRAM macro is needed: at 17 kbit in total a macro would save area, but the single-port macros
would need a second cycle per access for the APB and the pipeline, and their 6.5 ns
clock-to-output would cost a pipeline stage on every read. The wrapper keeps that choice
open. Storage without reset is never read before it is written: ENERGY, AVG and MAX read as 0
until PRIMED (5.4), and the thresholds must be written before a channel is enabled (they read
as undefined until then; reset does not change them).

7. Timeline and decision latency
================================

Let *X* be the end edge of a processed spectrum: the handshake edge of its last bin (stream) or
the edge of its B handshake (tap).

======  ==================  ====================================================================
edge    stream / tap        event
======  ==================  ====================================================================
X       X                   last bin taken (``bea_in``) / B seen, close registered (``bea_axitap``)
X+1     X+2                 pair token in ``bea_energy`` stage e1: \|X\|, band membership
X+2     X+3                 e2: byte products
X+3     X+4                 e3: squares
X+4     X+5                 e4: band contributions of the pair
R       R = X+5 / X+6       e5: band sums final, frame result registered (the tap's token is one
                            edge later: its W beat is registered before the channel is known)
R+1                         ``bea_avg`` a1: row read, ``E - E_avg``, max compare
U=R+2                       a2: ENERGY, AVG, MAX written, PRIMED set (update edge U)
R+3                         ``bea_level`` l1: threshold compares
D=R+4                       l2: levels, LEVELS, ``bea_warn``, ``bea_alarm``, ``bea_dec_valid``
D+1                         sticky WARN, ALARM, BAD; CNT.FRAMES or CNT.BAD
D+2                         ``bea_irq``
======  ==================  ====================================================================

**Decision latency**: D = X + 9 on the bin stream (``BEA_DEC_LAT_IN``), D = X + 10 on the tap
(``BEA_DEC_LAT_TAP``), for every spectrum, good or bad; ``bea_dec_valid`` is high in the cycle
after D. For the tap, X is the B handshake, not the last W beat: the energies wait for B, and B
comes after the last beat by the slave's latency.

Both sources share the decision pipeline. A stream spectrum with end edge h and a tap
spectrum with end edge b reach it at the same edge only if h = b + 1, the cycle in which
``bea_in_ready`` is 0 (4.3); so the pipeline takes one spectrum per cycle at most and never
waits. Processed spectra of one channel end at least 17 cycles apart (16 beats and B; 32
bins), also across a change of CTRL.SRC, since a spectrum is processed only if SRC selected its
source over its whole span; bad spectra read and write no row. So a row is never read while its
previous update is still in the pipeline (read at R + 1, written at R + 2).

8. Interrupt and status
=======================

Sticky status bits (STATUS, write one to clear; a bit that sets in the edge of its clearing
write stays set):

=======  ========  ==============================================================  ===========
bits     name      sets when                                                       edge
=======  ========  ==============================================================  ===========
7:0      WARN      ``bea_warn[c]`` rose                                            D + 1
15:8     ALARM     ``bea_alarm[c]`` rose                                           D + 1
23:16    BAD       a processed bad spectrum of channel c                           D + 1
24       SEQ       a stream protocol error (4.2)                                   h + 1
25       OUTSIDE   a tracked burst in no slot (TAP_EN = 1)                         open + 1
26       OVERLAP   a burst opened while one was outstanding (TAP_EN = 1)           open + 1
27       STRAY     a B with no burst outstanding (TAP_EN = 1)                      b + 1
=======  ========  ==============================================================  ===========

TAP_CNT (9.2) counts each OUTSIDE, OVERLAP and STRAY event at the edge given above for its bit.

``bea_irq`` is a flop, ``OR(STATUS & IRQ_EN)`` one edge behind STATUS. LIVE shows the pins;
LEVELS[c] the per-band ACT bits.

9. Register map
===============

9.1 Access rules
----------------

Every transfer has one wait state: the access phase is two cycles, ``PREADY`` 0 in the first
and 1 in the second. The edge that ends the setup phase registers PADDR, PWRITE, PWDATA and
PSTRB (APB holds them through the access phase) and the decoded word select of the band
registers, so that no storage decode hangs on the pins. ``PRDATA`` and ``PSLVERR`` are flops
loaded at the edge that ends the first access cycle (a read returns the state of that cycle)
and cleared at the edge that ends the access phase (``PRDATA`` is 0 for a write); a write acts
at the edge that ends the access phase. Byte lanes
with ``PSTRB`` 0 keep their bits; range checks look at the merged word. Reserved bits read 0 and
ignore writes. ``PSLVERR`` = 1, with no state change, for:

* an address outside the map, or ``PADDR[1:0]`` != 0 (read or write; PRDATA 0);
* a write to a read-only register (ID, LIVE, HI, LEVELS, ENERGY, AVG, MAX);
* a write to BAND, WARN_SET, WARN_CLR, ALARM_SET or ALARM_CLR of a channel whose CTRL.EN is 1;
* a write to TAP_BASE, TAP_STRIDE or TAP_CHANS while CTRL.TAP_EN is 1;
* a write with TAP_CHANS outside 1..8, or a BAND with any of its four debounce counts 0.

CTRL, STATUS, IRQ_EN, TAP_CNT, CNT and MAXCLR are writable at any time.

Reading a LO word of a 36-bit value (ENERGY, AVG, MAX) also loads that value's bits 35:32 into
HI, at the same edge as PRDATA; read HI next for the upper bits of a coherent pair.

9.2 Global registers
--------------------

========  ==========  ======  ==========================================================  ===========
addr      register    access  fields                                                      reset
========  ==========  ======  ==========================================================  ===========
0x000     ID          RO      block 0x4245_41 ("BEA") in 31:8, version 1 in 7:0           0x4245_4101
0x004     CTRL        RW      7:0 EN[c]; 15:8 SRC[c] (0 stream, 1 tap); 16 TAP_EN         0
0x008     TAP_BASE    RW\*    31:6 slot of channel 0 (5:0 read 0)                         0
0x00C     TAP_STRIDE  RW\*    31:6 bytes between slots (5:0 read 0; 0 allowed)            0
0x010     TAP_CHANS   RW\*    3:0 channels with a slot, 1..8                              8
0x014     STATUS      W1C     section 8                                                   0
0x018     IRQ_EN      RW      enables, layout of STATUS                                   0
0x01C     LIVE        RO      7:0 ``bea_warn``; 15:8 ``bea_alarm``                        0
0x020     TAP_CNT     RC      15:0 OUTSIDE; 23:16 OVERLAP; 31:24 STRAY (each saturates)   0
0x024     HI          RO      3:0 bits 35:32 of the last LO word read                     0
0x040+4c  CNT[c]      RC      15:0 FRAMES, good spectra (wraps); 31:16 BAD (saturates)    0
0x060+4c  LEVELS[c]   RO      7:0 warning ACT of band b; 15:8 alarm ACT of band b         0
0x080+4c  MAXCLR[c]   W       7:0 writing 1 to bit b clears MAX of band b (5.4); reads 0  0
========  ==========  ======  ==========================================================  ===========

RW\*: locked while TAP_EN = 1. RC: reads the counters; a write (any data, any strobes) clears
the whole register. Counters and sticky bits that count at the edge of the clearing write count
after the clear (the count is 1). STATUS and counters are cleared only by their write and by
reset.

9.3 Band registers, base 0x800 + 0x100 x c + 0x20 x b
-----------------------------------------------------

=======  ===========  ======  =========================================================  ===========
offset   register     access  fields                                                     reset
=======  ===========  ======  =========================================================  ===========
0x00     BAND         RW\*    4:0 LO; 9:5 HI; 10 BEN; 13:11 AVG_A; 19:16 W_NSET;          0x1111_03E0
                              23:20 W_NCLR; 27:24 A_NSET; 31:28 A_NCLR
0x04     WARN_SET     RW\*    31:0 warning set threshold, units of 16                    none
0x08     WARN_CLR     RW\*    31:0 warning clear threshold                               none
0x0C     ALARM_SET    RW\*    31:0 alarm set threshold                                   none
0x10     ALARM_CLR    RW\*    31:0 alarm clear threshold                                 none
0x14     ENERGY       RO      31:0 of E of the last good spectrum (HI: 35:32)            0
0x18     AVG          RO      31:0 of E_avg (HI: 35:32)                                  0
0x1C     MAX          RO      31:0 of the max-hold (HI: 35:32)                           0
=======  ===========  ======  =========================================================  ===========

RW\*: locked while CTRL.EN[c] = 1. Reset BAND: bins 0..31, band disabled, no averaging, all
debounce counts 1. ENERGY, AVG, MAX read 0 while PRIMED[c] = 0 (MAX also while its clear is
pending). Addresses 0x028 .. 0x03C, 0x0A0 .. 0x7FC are outside the map.

10. Unit interfaces
===================

Widths in brackets; all units take ``clk`` and ``rst_n`` (the synchronized reset) except
``bea_ram`` (``clk`` only, data flops without reset). Per-band buses are packed as in section
2 (band b of channel c at ``(8c + b)*w``); a row (one channel's eight bands) has band b at
``b*w``.

10.1 ``bea_top``, ``bea_rst_sync``
----------------------------------

``bea_top``: the pins of section 3. ``bea_rst_sync``: ``clk``, ``rst_n`` (pin), ``rsync_rst_n``
(out). The source select merges the two frame results by OR (``top_frm_valid``,
``top_frm_chan``, ``top_frm_bad``, ``top_frm_energy``, ``top_frm_row``): each is zero unless
valid, and the two are never valid together (section 7; to be asserted by a bound checker).

10.2 ``bea_in``
---------------

==================  ===  =====  ==============================================================
port                dir  width  meaning
==================  ===  =====  ==============================================================
bea_in_*            in          the stream pins of section 3 (valid, bin, index, chan, last,
                                bad)
bea_in_ready        out  1      ``in_ready_q``, pin (4.3)
tap_b_hs            in   1      B handshake on the tap (``tap_bvalid & tap_bready``)
regs_en             in   8      CTRL.EN
regs_src            in   8      CTRL.SRC
in_tok_valid_q      out  1      a pair token, the cycle after the bin's handshake edge h
in_tok_close_q      out  1      the spectrum closes with this token (its last bin)
in_tok_idx_q        out  4      pair index (bins 2i and 2i+1)
in_tok_x0_q         out  16     bin 2i
in_tok_x1_q         out  16     bin 2i+1
in_tok_chan_q       out  3      channel of the spectrum
in_tok_bad_q        out  1      with close: the spectrum is bad
in_tok_ok_q         out  1      with close: EN and SRC held over the span (4.1)
in_seq_err_q        out  1      one cycle after a protocol error (STATUS.SEQ)
==================  ===  =====  ==============================================================

A close without a pair (``last`` at position 32 or over) has ``in_tok_valid_q`` = 0.

10.3 ``bea_axitap``
-------------------

==================  ===  =====  ==============================================================
port                dir  width  meaning
==================  ===  =====  ==============================================================
tap_*               in          the tap pins of section 3
regs_en             in   8      CTRL.EN
regs_src            in   8      CTRL.SRC
regs_tap_en         in   1      CTRL.TAP_EN
regs_tap_base       in   26     TAP_BASE[31:6]
regs_tap_stride     in   26     TAP_STRIDE[31:6]
regs_tap_chans      in   4      TAP_CHANS
tap_b_hs            out  1      ``tap_bvalid & tap_bready`` (combinational, to ``bea_in``)
tap_tok_valid_q     out  1      a pair token, at w + 1 for a beat at w
tap_tok_close_q     out  1      the tracked burst closes (at b + 1 for its B at b; at o + 1,
                                with ok = 0, when an overlap opening at o abandons it)
tap_tok_idx_q       out  4      beat number n
tap_tok_x0_q        out  16     bin 2n (wdata 15:0)
tap_tok_x1_q        out  16     bin 2n+1 (wdata 31:16)
tap_tok_chan_q      out  3      channel of the burst's slot (on a close, the closing burst's)
tap_tok_bad_q       out  1      with close: the burst is bad (4.4; on an abandoned close, from
                                its opening and beats only, and unused)
tap_tok_ok_q        out  1      with close: TAP_EN, EN and SRC held over the span
tap_outside_q       out  1      one cycle after an outside burst opened (TAP_EN = 1)
tap_overlap_q       out  1      one cycle after an overlapping burst opened (TAP_EN = 1)
tap_stray_q         out  1      one cycle after a stray B (TAP_EN = 1)
==================  ===  =====  ==============================================================

Slot starts ``B + c*S`` (26 bits each) are registered from the settings every cycle; the
settings are locked while TAP_EN = 1 and TAP_EN is written at least two edges after them, so
the registered starts are settled when the tap is enabled. Tokens of an outside burst are not
produced; its B, or an overlap, still ends the tracking.

10.4 ``bea_energy``
-------------------

Two instances: ``u_energy_in`` (tokens from ``bea_in``) and ``u_energy_tap`` (from
``bea_axitap``); ports named ``en_*`` inside, bound at the top to ``en_in_*`` and ``en_tap_*``.

==================  ===  =====  ==============================================================
port                dir  width  meaning
==================  ===  =====  ==============================================================
tok_valid           in   1      pair token (``in_tok_*_q`` or ``tap_tok_*_q``)
tok_close           in   1
tok_idx             in   4
tok_x0              in   16
tok_x1              in   16
tok_chan            in   3
tok_bad             in   1
tok_ok              in   1
mem_band_cfg        in   2048   BAND registers of all bands (LO, HI used)
en_res_valid_q      out  1      result of a processed spectrum (closed with ok), the cycle
                                after edge R (token edge + 5)
en_res_chan_q       out  3      the result's fields, all 0 unless en_res_valid_q
en_res_bad_q        out  1
en_res_energy_q     out  288    E of bands 0..7 (36 bits each)
en_res_row_q        out  64     row selects of the decision pipeline's reads: bit 8r + b is 1
                                for r = the channel (a copy per band b)
==================  ===  =====  ==============================================================

Stages e1..e5 of section 7. The eight band sums clear at a close; a close without a pair
delivers the sums as they are. Band membership is taken at e1 from the token's channel. A
dropped spectrum (ok = 0) gives no result. The close and the processed-spectrum flag are
registered at e4 once per band and the row selects once per word, as flops kept apart in
synthesis (10.7): no single flop drives the 576 sum and result flops, and each row select bit
drives only its own word's reads.

10.5 ``bea_avg``
----------------

==================  ===  =====  ==============================================================
port                dir  width  meaning
==================  ===  =====  ==============================================================
top_frm_valid       in   1      merged frame result (10.1), processed spectra only
top_frm_chan        in   3
top_frm_bad         in   1
top_frm_energy      in   288
top_frm_row         in   64     row selects (also to ``bea_mem``'s AVG and MAX row ports)
regs_en             in   8      CTRL.EN (PRIMED clears while 0)
regs_maxclr_wr      in   1      MAXCLR write, one cycle (the edge that ends the access)
regs_maxclr_chan    in   3
regs_maxclr_mask    in   8
mem_band_cfg        in   2048   AVG_A used
mem_avg_row         in   288    AVG row selected by ``top_frm_row`` (combinational)
mem_max_row         in   288    MAX row selected by ``top_frm_row``
avg_wr_sel          out  64     written at U: word (row r, band b) at 8r + b, the spectrum's
                                row if good; the same selects write ENERGY, AVG and MAX
avg_wr_e            out  288    row data at U
avg_wr_avg          out  288
avg_wr_max          out  288
avg_primed_q        out  8      PRIMED
avg_clr_q           out  64     max-hold clear pending per band
avg_out_valid_q     out  1      to ``bea_level``, the cycle after U
avg_out_chan_q      out  3
avg_out_bad_q       out  1
avg_out_avg_q       out  288    E_avg of the eight bands (new value)
avg_out_sel         out  128    threshold row selects of stage l1 (to ``bea_mem``): word
                                (row r, column j) at 16r + j, the row of the channel last in
                                a1, for bands with BEN = 1 (a disabled band reads 0)
==================  ===  =====  ==============================================================

10.6 ``bea_level``
------------------

==================  ===  =====  ==============================================================
port                dir  width  meaning
==================  ===  =====  ==============================================================
avg_out_*           in          from ``bea_avg`` (10.5)
regs_en             in   8      CTRL.EN (levels 0 while 0)
mem_band_cfg        in   2048   BEN and debounce counts used
mem_warn_row        in   512    WARN_SET, WARN_CLR of ``lvl_rd_chan``: band b SET at 64b,
                                CLR at 64b + 32
mem_alarm_row       in   512    ALARM_SET, ALARM_CLR, same layout (rows selected by
                                ``avg_out_sel``)
lvl_warn_q          out  64     warning ACT per band
lvl_alarm_q         out  64     alarm ACT per band
lvl_pin_warn_q      out  8      ``bea_warn``
lvl_pin_alarm_q     out  8      ``bea_alarm``
lvl_dec_valid_q     out  1      ``bea_dec_valid``, the cycle after D
lvl_dec_chan_q      out  3      ``bea_dec_chan``
lvl_dec_bad_q       out  1      ``bea_dec_bad``
==================  ===  =====  ==============================================================

10.7 ``bea_mem`` and ``bea_ram``
--------------------------------

``bea_mem`` holds the BAND flops and five ``bea_ram`` instances (section 6).

==================  ===  =====  ==============================================================
port                dir  width  meaning
==================  ===  =====  ==============================================================
regs_mem_wr_en      in   1      APB write of a band register, at the edge ending the access
regs_mem_word_q     in   64     one-hot band word (8c + b) of the APB address, registered at
                                the end of setup; 0 outside the band registers
regs_mem_reg_q      in   3      register offset >> 2 (0 BAND .. 7 MAX), registered
regs_mem_wr_data    in   32     merged word (strobes applied)
mem_apb_rd_data     out  36     the selected word (combinational; BAND and thresholds in
                                31:0)
mem_band_cfg        out  2048   BAND registers, flops
top_frm_row         in   64     AVG and MAX row selects
mem_avg_row         out  288
mem_max_row         out  288
avg_wr_sel          in   64     ENERGY, AVG, MAX word write selects
avg_wr_e            in   288
avg_wr_avg          in   288
avg_wr_max          in   288
avg_out_sel         in   128    threshold row selects
mem_warn_row        out  512
mem_alarm_row       out  512
==================  ===  =====  ==============================================================

``bea_ram #(ROWS, COLS, WIDTH)`` is a register file of ROWS x COLS words, word (r, c) at
``(r*COLS + c)*WIDTH``, with decoded selects: ``clk``; ``ram_wr_sel`` (ROWS*COLS) and
``ram_wr_data`` (COLS*WIDTH, column c's data at ``c*WIDTH``) write word (r, c) with column
c's data at the edge; ``ram_rd_sel`` (ROWS*COLS) -> ``ram_rd_data`` (COLS*WIDTH): column c is
the OR over r of the selected words; ``ram_rd2_sel`` (ROWS*COLS) -> ``ram_rd2_data`` (WIDTH):
the OR of all selected words. Every select is a flop or a gate of flops, never a decode of an
address that arrives late in the cycle, and each drives the gates of one word or one threshold
column only: ``avg_wr_sel`` is a flop per word (the word's write enables in ENERGY, AVG and
MAX), ``top_frm_row`` the OR of the two sources' row flops of the word (its reads in AVG and
MAX), ``avg_out_sel`` a gate of the band's BEN with the SET or the CLR copy of the row flop (one
threshold column's reads in both arrays), ``regs_mem_word_q`` a flop per word. The flow's
synthesis merges flops and gates with equal inputs, buffers no flop output before placement
and cannot be relied on to buffer or size a gate of large fanout, so merged copies would be one
net per row with the loads of the whole row. The replicated flops (the write selects, the row
flops behind ``top_frm_row`` and ``avg_out_sel``, the per-band PRIMED flag of ``bea_avg``, the
per-band close and processed-spectrum flags of ``bea_energy``) therefore carry the ``keep``
attribute, one bit per always block, since the synthesis also reduces the equal bits of a kept
multi-bit register to one. At most one select is set per column (row port) or in all (word
port).

10.8 ``bea_regs``
-----------------

Inputs: the APB pins, ``mem_apb_rd_data[36]`` (BAND, thresholds and values, and the old word
of a write with partial strobes), ``avg_primed_q[8]``, ``avg_clr_q[64]``, ``lvl_warn_q[64]``, ``lvl_alarm_q[64]``,
``lvl_pin_warn_q[8]``, ``lvl_pin_alarm_q[8]``, ``lvl_dec_valid_q``, ``lvl_dec_chan_q[3]``,
``lvl_dec_bad_q``, ``in_seq_err_q``, ``tap_outside_q``, ``tap_overlap_q``, ``tap_stray_q``.
Outputs: PRDATA, PREADY, PSLVERR, ``regs_irq_q`` (pin ``bea_irq``), the ``regs_mem_*`` ports of
10.7 (``regs_mem_word_q`` and ``regs_mem_reg_q`` flops), ``regs_maxclr_wr``, ``regs_maxclr_chan[3]``, ``regs_maxclr_mask[8]`` and the flops
``regs_en[8]``, ``regs_src[8]``, ``regs_tap_en``, ``regs_tap_base[26]``,
``regs_tap_stride[26]``, ``regs_tap_chans[4]``.

Sticky WARN and ALARM set on the rise of ``lvl_pin_*_q`` (a flop of the previous value);
BAD and the counters on ``lvl_dec_valid_q``. The end of setup registers the address decoded
into flags (``regs_hit_q``, used in the access phase through a gate with the access-phase flag
``regs_busy_q``) and the one-hot band word; the first access cycle registers the old word of a
band register (``regs_old_q``), which the write in the second access cycle merges with the
strobed lanes.

11. Verification and implementation figures
============================================

The model, the unit and top tests and the proofs are written from this specification,
independently of the RTL; see the band-energy alarm test plan. On the RTL itself these were run:

=====================  ========================================================================
make target            result
=====================  ========================================================================
``lint-bea``           Verilator -Wall and slang -Wextra clean (the shared waivers only)
``elab-bea``           hierarchy, proc, check -assert, no latch or SR cell, no combinational
                       loop; 117,302 generic cells, flat
``bea-synth``          stock flow synthesis of ``bea_top``: 244,145 cells (133,176 buffers,
                       22,703 flops), 3,008,026 um2
``bea-sta``            slow corner, data pins, before placement: worst setup slack +2.050 ns at
                       12.5 ns (the token channel of ``bea_in`` to the band membership of
                       ``u_energy_in``); port-path hold at the fast corner, ideal clocks:
                       -0.229 ns from the inputs, -0.470 ns to the outputs (repaired in layout)
=====================  ========================================================================

About 16,000 of the flops are the storage of section 6 and most of the other cells are its read
ports and the buffers the synthesis puts on them; SRAM macros would shrink the area (section 6
gives the reasons for flops). Timing before placement does not rest on the synthesis's
buffering: each select drives one word or one column (10.7), so in the synthesized netlist the
largest select nets are the write selects, minimum-size flops with 123 to 130 loads and no
buffer, and every path from a select keeps at least 4.4 ns of slack. The worst paths start at
the token channel flops of ``bea_in`` and ``bea_axitap``, each with 161 loads in the band
membership's channel select. A smoke bench outside the repository checked one
stream and one tap spectrum per path, the averaging, max-hold, a SLVERR burst, an outside and
an overlapping burst, a stray B, an early last and back-to-back bursts of all channels; it is
not a test of record.
