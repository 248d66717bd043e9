========================
wclk-lock specification
========================

A word-clock lock detector that generates ``sample_tick``. It measures the
period of an external word clock (a house word-clock input, or a TDM port's
frame sync) in cycles of the system clock, averages it, locks to it, and
gives one ``sample_tick`` per word-clock period with a fixed latency from the
word-clock edge. Without a usable word clock it runs free at a nominal rate;
when a locked word clock is lost it holds the last averaged period. While the
block is enabled the ticks never stop, so the audio downstream keeps running
on a lost reference.

The tick has the format that snap_select and the other blocks of the family
expect: a one-clock pulse per sample, at least 64 clocks apart.

.. contents::
   :local:
   :depth: 1

Block diagram
=============

::

   wclk (asynchronous)
     |
   +-v------------------+  wl_edge_if   +-----------------------------+
   | wl_input_cond      | rise, fall,   | wl_lock_fsm                 |<-- enable
   | sync_2ff, glitch   |-------------->| OFF, FREERUN, ACQUIRE,      |<-- cfg_falling_edge
   | filter, edges      | glitch        | LOCKED, HOLDOVER; windows,  |--> lock_state, locked,
   +--------------------+               | lock and loss counts        |    holdover, err_*
                                        +---+---------------------+---+
                             wl_meas_if     |                     | wl_tick_if
            restart, seed, update; count,   |                     | start, run, accept,
            average, window bounds          |                     | lock; fire, window_open
                                        +---v--------------+  +---v------------------+
                                        | wl_period_meas   |->| wl_tick_gen          |--> sample_tick
                                        | period counter,  |  | flywheel with        |
                                        | IIR average,     |  | fraction, re-phasing |
                                        | tolerance window |  | at edges             |
                                        +------------------+  +---+------------------+
                                                                  | wl_tick_if: report, period
                                                              +---v------------------+
                                                              | wl_rate_class        |--> period
                                                              | standard-rate windows|--> rate
                                                              +----------------------+

===============  =============================================================
unit             role
===============  =============================================================
wclk_lock        top level: flat ports, parameter checks, interface wiring
wclk_lock_pkg    state and rate enums, fixed-point widths, the averaging
                 shift, the window margin, the minimum period, elaboration
                 functions for the nominal period and the rate windows
wl_input_cond    the two-flop synchronizer (``rtl/common/sync_2ff.sv``), the
                 glitch filter, rising and falling edges of the filtered level
wl_period_meas   clocks since the last reference edge, the averaged period
                 (first-order IIR), the tolerance window and its bounds, the
                 range check
wl_lock_fsm      the lock state machine, the acquisition and loss counters,
                 the accept decision, the error pulses, the state outputs
wl_tick_gen      the flywheel (a period register, a countdown and a fraction
                 accumulator), its re-phasing at accepted edges, the lock-edge
                 rule, ``sample_tick``
wl_rate_class    the ``period`` and ``rate`` status outputs
wl_*_checker     assertions, bound to each unit and to the top
===============  =============================================================

Parameters
==========

===============  ===========  ======================  ========================
parameter        default      legal values            effect
===============  ===========  ======================  ========================
CLK_FREQ_HZ      300_000_000  50_000_000 ..           frequency of ``clk`` in
                              600_000_000             Hz; sets the nominal
                                                      period and the rate
                                                      windows
NOMINAL_RATE_HZ  48_000       8_000 .. 192_000        free-run tick rate in Hz
LOCK_COUNT       8            1 .. 255                in-window periods after
                                                      the first one to lock
LOSS_COUNT       2            1 .. 16                 bad events without an
                                                      undisturbed period in
                                                      between to lose lock
TOLERANCE        8            1 .. 128                window half-width beyond
                                                      the margin, in units of
                                                      1/1024 of the average
                                                      period
GLITCH_LEN       4            1 .. 16                 clocks a level must hold
                                                      to count
PERIOD_W         16           16 .. 24, and at least  width of the measured
                              ``clog2(CLK_FREQ_HZ /   period in clocks
                              8000 + 1)``
===============  ===========  ======================  ========================

An illegal value stops elaboration with ``$error`` naming the parameter and
its range (in every tool that reads the top: Verilator, slang, Yosys).
``PERIOD_W`` must hold the period of an 8 kHz word clock: 16 bits up to
524 MHz, 17 bits at 600 MHz.

Why the defaults:

* ``TOLERANCE`` = 8 (0.78 % of the period, plus the two-clock margin): at
  48 kHz the window is +-50 clocks (+-167 ns), at 192 kHz +-14 clocks
  (+-47 ns). That is far wider than the cycle-to-cycle jitter of a word clock
  on a cable (nanoseconds) and than the lag of the average behind a
  varispeed clock, and far narrower than a spurious edge in mid-period or a
  missing edge (half a period and a whole period off).
* ``GLITCH_LEN`` = 4 (13.3 ns at 300 MHz): rejects ringing and reflections on
  a word-clock line and crosstalk spikes, costs 4 clocks of latency, and is
  far below the shortest legal level (a frame-sync pulse of one bit clock is
  at least 12 clocks, *Integration*).
* ``LOCK_COUNT`` = 8: lock 9 periods after the first edge (188 us at 48 kHz),
  long enough that a clock which is being switched or is settling shows it.
* ``LOSS_COUNT`` = 2: a single missing or spurious edge leaves the block
  locked; a clock that has stopped is given up at its second window close,
  2 periods and ``W`` clocks after its last edge; a clock that changed its
  rate or phase is given up within three periods and 2 ``W`` (two periods
  at twice the rate).

Fixed values of the package (``wclk_lock_pkg``):

====================  =====  ===================================================
constant              value  meaning
====================  =====  ===================================================
FRAC_W                8      fraction bits of the average and of the flywheel
                             period (1/256 clock)
AVG_SHIFT             6      IIR shift: time constant 64 periods
MIN_TICK_SPACING      64     the family's minimum tick spacing, clocks
MIN_PERIOD            128    shortest period in range: twice the tick spacing
WINDOW_MARGIN         2      clocks added to every window half-width
TOL_SHIFT             10     the tolerance unit is 2^-10 of the average period
RATE_TOL_SHIFT        5      the rate windows are +-2^-5 (3.125 %) of a nominal
                             period
MIN_MEASURED_RATE_HZ  8000   the slowest word clock the counter must measure, Hz
====================  =====  ===================================================

Derived values, computed at elaboration from the parameters:

* ``F = FRAC_W``, ``K = AVG_SHIFT``, ``MAX_PERIOD = 2^PERIOD_W - 1``.
* ``NOM_FX = floor((CLK_FREQ_HZ * 2^F + floor(NOMINAL_RATE_HZ / 2)) /
  NOMINAL_RATE_HZ)``: the nominal period in clocks with ``F`` fraction bits,
  rounded to nearest (64-bit arithmetic). ``NOM_INT = NOM_FX >> F``. At the
  defaults ``NOM_FX`` = 1,600,000 (6250.0 clocks); for 44.1 kHz at 300 MHz it
  is 1,741,497 (6802 + 185/256).
* The rate windows (*Rate classifier*).

Ports
=====

All ports but ``wclk`` are synchronous to the rising edge of ``clk``.

================  ===  =====================  ===============================
port              dir  width                  meaning
================  ===  =====================  ===============================
clk               in   1                      the one clock, 300 MHz
rst_n             in   1                      synchronous reset, active low
wclk              in   1                      the word clock, asynchronous
                                              to ``clk``; enters only through
                                              the synchronizer
enable            in   1                      level: 1 runs the detector and
                                              the ticks; 0 stops both
                                              (*Reset and enable*)
cfg_falling_edge  in   1                      0: the rising edge of ``wclk``
                                              is the active edge; 1: the
                                              falling edge. Sampled when
                                              ``enable`` rises
sample_tick       out  1                      one-clock pulse per sample
lock_state        out  3                      ``lock_state_e`` (below)
locked            out  1                      level: ``lock_state`` is LOCKED
holdover          out  1                      level: the ticks run on a held
                                              period (HOLDOVER, or ACQUIRE
                                              entered from HOLDOVER)
period            out  PERIOD_W + FRAC_W      the period the ticks follow,
                                              integer clocks in the upper
                                              ``PERIOD_W`` bits, ``FRAC_W``
                                              fraction bits; 0 unless
                                              ``locked`` or ``holdover``
rate              out  3                      ``rate_e``: the standard rate
                                              of ``period``; RATE_NONE unless
                                              ``locked`` or ``holdover``
err_glitch        out  1                      pulse: a level shorter than
                                              ``GLITCH_LEN`` was filtered out
err_window        out  1                      pulse: an edge outside the
                                              tolerance window (ACQUIRE,
                                              LOCKED)
err_range         out  1                      pulse: a period too short or
                                              too long (out of range)
err_missing       out  1                      pulse: no edge by the end of
                                              the window (LOCKED)
================  ===  =====================  ===============================

Every output comes straight from a register. Error pulses come only while
the block is enabled.

``lock_state_e`` (3 bits): ``WL_OFF`` = 0, ``WL_FREERUN`` = 1,
``WL_ACQUIRE`` = 2, ``WL_LOCKED`` = 3, ``WL_HOLDOVER`` = 4.

``rate_e`` (3 bits): ``RATE_NONE`` = 0, ``RATE_32K`` = 1, ``RATE_44K1`` = 2,
``RATE_48K`` = 3, ``RATE_88K2`` = 4, ``RATE_96K`` = 5, ``RATE_176K4`` = 6,
``RATE_192K`` = 7.

Cycle convention
================

Edge n is a rising edge of ``clk``; cycle n is the clock period that begins at
edge n. A register written at edge n shows its new value in cycle n; a unit
acts at edge n+1 on what it sees in cycle n. Every rule below says in which
cycle a condition is seen; its effect is at the next edge.

Input conditioning
==================

The word clock passes the synchronizer and a glitch filter; the *edges* of
this page are transitions of the filtered level.

* ``sync_2ff`` (reset value 0) delays ``wclk`` by two edges: the value it
  shows in cycle n is the pin as sampled at edge n-1 by its first flop.
* The filter holds ``level`` (reset 0) and ``run_count`` (reset 0; width
  ``max(clog2(GLITCH_LEN), 1)``), and judges the synchronized value ``s`` of
  each cycle:

  - ``s == level``: ``run_count`` := 0; if ``run_count`` was not 0, a
    *glitch*: a run of the other level shorter than ``GLITCH_LEN`` samples has
    ended.
  - ``s != level`` and ``run_count == GLITCH_LEN - 1``: ``level`` := ``s``,
    ``run_count`` := 0, and a *rise* (``s`` = 1) or *fall* (``s`` = 0).
  - otherwise ``run_count`` := ``run_count`` + 1.

  So the level changes on the ``GLITCH_LEN``-th consecutive sample of the new
  value. With ``GLITCH_LEN`` = 1 the filter follows ``s`` one clock late and
  never reports a glitch. ``rise``, ``fall`` and ``glitch`` are registered
  one-clock pulses.
* The *active edge* is a rise when ``cfg_falling_edge`` was 0 at the enabling
  edge, else a fall. Only active edges are *edges* below; the other
  transition is ignored, so any duty cycle is accepted.

At the pin, sampled asynchronously, a level that lasts ``GLITCH_LEN`` + 1
clock periods or more always counts; one shorter than ``GLITCH_LEN`` - 1
periods never does (the sampling is uncertain by one clock at each
transition).

The filter runs whatever the state, so that the level is settled when the
block is enabled; its pulses are used only while enabled. After reset the
level is 0: a word clock that is high at reset gives a rise ``GLITCH_LEN`` + 2
clocks after reset, which, if the block is already enabled, starts an
acquisition one partial period early. That costs at most one extra
acquisition period (the partial period is out of range or out of window).

Period measurement and averaging
================================

Period counter
--------------

``count`` (``PERIOD_W`` + 1 bits, reset 0) counts clocks since the last
*reference*: it is 1 in the cycle after the reference cycle and goes up by
one each clock, stopping at all ones. When ``count`` is seen in the cycle of
an edge, it is that edge's period ``M`` in clocks. The reference is every
edge in FREERUN, ACQUIRE and HOLDOVER, and every accepted edge in LOCKED
(*Lock state machine*).

A period is *in range* when ``MIN_PERIOD <= M <= MAX_PERIOD`` (128 to 65,535
clocks at the defaults: 2.34 MHz down to 4.58 kHz at 300 MHz). Shorter word
clocks would break the 64-clock tick spacing; longer ones do not fit the
counter.

Average
-------

A first-order IIR filter in fixed point. Its state ``S`` has
``PERIOD_W + F + K`` bits (30 at the defaults) and holds the average period
times ``2^K``, in units of ``2^-F`` clocks. The average is ``A = S >> K``
(``PERIOD_W + F`` bits), its integer part ``A_int = A >> F`` and its fraction
``A_frac = A mod 2^F``. All arithmetic is unsigned and every shift floors.

* *Seed*, with the period ``M`` of an edge: ``S := M << (F + K)``, so
  ``A = M`` exactly.
* *Update*, with the period ``M`` of an edge: ``S := S - (S >> K) + (M << F)``.

The seed and the update act at the edge after the edge's cycle; nothing else
changes ``S``. The time constant is ``2^K`` = 64 periods (1.33 ms at
48 kHz). Keeping the ``K`` extra bits in ``S`` makes the steady state exact to
one unit of ``A``: for a constant ``M`` the average settles to
``A = M << F``. ``S`` never overflows: if every ``M`` is at most
``MAX_PERIOD``, ``S <= 2^K * MAX_PERIOD * 2^F + 2^K - 1``; and if every ``M``
is at least ``MIN_PERIOD``, ``A_int >= MIN_PERIOD``.

The integer measurements of a word clock whose period is not a whole number
of clocks alternate between the two neighbours; the average follows their
mean to within ``2^-K`` clock (2.5 ppm at 48 kHz, 10 ppm at 192 kHz) once
several time constants have passed, which is then the accuracy of the period
held in HOLDOVER. The error of the seed (the difference of one measured
period from the mean, below one clock plus the jitter) decays by ``1 - 2^-K``
per update: at the lock edge, after ``LOCK_COUNT`` updates, about 88 % of it
is left at the default, and a word clock lost soon after lock is held with
that error.

When the average is seeded and updated: *Lock state machine*. It is not
changed in FREERUN, HOLDOVER and OFF, nor by rejected edges and disturbed
periods in LOCKED.

Tolerance window
----------------

The window half-width in clocks is::

   W = WINDOW_MARGIN + ((A_int * TOLERANCE) >> TOL_SHIFT)
     = 2 + floor(A_int * TOLERANCE / 1024)

and the window of an edge in ACQUIRE and in an undisturbed period of LOCKED is
``A_int - W <= M <= A_int + W``. The two-clock margin covers the sampling of
the two edges that bound a period (each uncertain by one clock). ``W`` is
below ``A_int / 8 + 3``, so ``A_int - W`` is always positive.

``A`` and ``W`` are the values in the cycle of the edge judged, so they
include the updates of every earlier edge but not that of the edge itself.
The unit registers ``W`` and ``A_int >> 1`` one clock after ``A`` changes
and the bounds ``A_int - W``, ``A_int + W`` and ``2 W`` one clock after
that; ``A`` changes only at an edge, and no edge is judged by the window
within ``MIN_PERIOD`` clocks of the edge before it, so every judgement sees
settled values.

At 300 MHz with the defaults, for a word clock exactly at a standard rate:

==========  ============  ========  =====  =============
rate        clocks        A_int     W      window
==========  ============  ========  =====  =============
32 kHz      9375          9375      75     9300 .. 9450
44.1 kHz    6802.72       6802      55     6747 .. 6857
48 kHz      6250          6250      50     6200 .. 6300
88.2 kHz    3401.36       3401      28     3373 .. 3429
96 kHz      3125          3125      26     3099 .. 3151
176.4 kHz   1700.68       1700      15     1685 .. 1715
192 kHz     1562.5        1562      14     1548 .. 1576
==========  ============  ========  =====  =============

Lock state machine
==================

States
------

=========  ==================================================================
state      meaning, and where the ticks come from
=========  ==================================================================
OFF        ``enable`` low or reset: no ticks, status cleared
FREERUN    enabled, no word clock being qualified: flywheel at ``NOM_FX``
ACQUIRE    qualifying a word clock; the flywheel keeps the period it had
           (``NOM_FX`` from FREERUN, the held period from HOLDOVER)
LOCKED     one tick per word-clock period, following each accepted edge
HOLDOVER   a locked word clock was lost: flywheel at the last average
=========  ==================================================================

State diagram
-------------

::

               rst_n low (every state), enable low (every state but OFF)
                                     |
                                     v
                                +---------+
                                |   OFF   |
                                +----+----+
                                     | enable high
                                     v
                                +---------+
                   +----------->| FREERUN |
                   |            +----+----+
   timeout, came   |                 | edge
   from FREERUN    |                 v
                   |            +---------+ ---+  edge: out of range, the first
                   +------------| ACQUIRE |    |  period, out of window, or an
                   +------------|         | <--+  in-window period below
                   |            +----+----+       LOCK_COUNT
   timeout, came   |              ^  | LOCK_COUNT-th in-window period
   from HOLDOVER   |              |  v (the lock edge)
                   |              | +---------+ ---+  accepted edge, or a bad
                   |              | | LOCKED  |    |  event below LOSS_COUNT
                   |              | +----+----+ <--+
                   |         edge |      | LOSS_COUNT-th bad event
                   |              |      v
                   |            +-+----------+
                   +----------->|  HOLDOVER  |
                                +------------+

Transitions
-----------

Each row is judged in one cycle, top to bottom, with the first match taken;
*edge* means an active edge seen in that cycle.

=========  ========================================  ==========  =======================================
state      condition                                 next        actions
=========  ========================================  ==========  =======================================
any        ``rst_n`` low                             OFF         reset values
any        ``enable`` low                            OFF         no tick at this edge
OFF        ``enable`` high                           FREERUN     sample ``cfg_falling_edge``; flywheel
                                                                 starts (*Tick generation*)
FREERUN    edge                                      ACQUIRE     reference; origin := FREERUN; unseeded
HOLDOVER   edge                                      ACQUIRE     reference; origin := HOLDOVER; unseeded
ACQUIRE    edge, period out of range                 ACQUIRE     ``err_range``; reference; unseeded
ACQUIRE    edge, unseeded                            ACQUIRE     reference; seed; seeded
ACQUIRE    edge, out of window                       ACQUIRE     ``err_window``; reference; seed (again)
ACQUIRE    edge, in window, ``good < LOCK_COUNT-1``  ACQUIRE     reference; update; ``good`` + 1
ACQUIRE    edge, in window, ``good = LOCK_COUNT-1``  LOCKED      reference; update; the *lock edge*;
                                                                 ``bad`` := 0; undisturbed
ACQUIRE    no edge, ``count = MAX_PERIOD + 1``       origin      ``err_range`` (too slow, or stopped)
LOCKED     accepted edge                             LOCKED      tick; reference; if undisturbed:
                                                                 update and ``bad`` := 0; undisturbed
LOCKED     bad event, ``bad < LOSS_COUNT - 1``       LOCKED      ``bad`` + 1; disturbed
LOCKED     bad event, ``bad = LOSS_COUNT - 1``       HOLDOVER    ``bad`` := 0
=========  ========================================  ==========  =======================================

``good`` (0 .. ``LOCK_COUNT`` - 1) counts in-window periods since the seed and
is 0 after every reference that is not an in-window period. *Unseeded* means
the next in-range period seeds the average. A period out of range in ACQUIRE
is judged before the window; an edge in the cycle where ``count`` is
``MAX_PERIOD + 1`` is out of range. The lock edge happens ``LOCK_COUNT`` + 1
periods after the edge that entered ACQUIRE.

HOLDOVER lasts until an edge arrives or the block is disabled; it does not
time out into FREERUN.

LOCKED: acceptance, bad events, loss
------------------------------------

A period of LOCKED starts at a reference (the lock edge, an accepted edge) or
at a *window close* with no accepted edge. It is *undisturbed* when it
started at a reference and no bad event has happened in it; the first period
after the lock edge is undisturbed.

* In an undisturbed period the window closes in the cycle where
  ``count = A_int + W``, and an edge is in the window when
  ``A_int - W <= count <= A_int + W``.
* After a bad event the window closes where the flywheel fires (*Tick
  generation*); an edge is in the window when it comes in the cycle of the
  close or in one of the ``2 W`` cycles before it. Without a bad event this is
  the same window as above.

An edge is *accepted* when it is in the window and, in an undisturbed
period, its period is in range. Otherwise it is *rejected*: ``err_window``
when it is out of the window, ``err_range`` when it is in the window but its
period is out of range. A window close without an accepted edge in its cycle
is a *missing edge*: ``err_missing``, and the missing-edge tick (*Tick
generation*). A cycle with a rejected edge or a missing edge (or both) is one
*bad event*.

Loss rule: LOCKED is lost at the ``LOSS_COUNT``-th bad event since the last
undisturbed period ended. ``bad`` counts them; only the accepted edge that
ends an undisturbed period clears it. Only undisturbed periods update the
average.

What follows from the rule at ``LOSS_COUNT`` = 2: one spurious edge in a
period, or one missing edge, costs one bad event and the lock stays; a
second one before the next undisturbed period loses it; a stopped clock is
lost at its second window close; a word clock switched to twice its rate
(every second edge out of window) is lost within two periods, one switched
to half its rate (every second window empty) within three periods and
``W``. A new period just over twice the old one, up to 2 ``A_int`` + ``W``,
is lost later: its first edge falls in the second window and is accepted,
but its period was disturbed, so ``bad`` stays at one and the next window
close, 3 ``A_int`` + 2 ``W`` after the last edge at the old rate, loses the
lock.

Tick generation
===============

One flywheel in ``wl_tick_gen`` makes every tick that does not follow an
accepted edge. It holds a period ``P`` (``PERIOD_W + F`` bits, ``P_int`` and
``P_frac`` as for ``A``), a countdown ``fw_count`` (``PERIOD_W`` + 1 bits) and
a fraction ``fw_frac`` (``F`` bits). It *fires* in a cycle where
``fw_count`` = 0. A tick decided in cycle n is the ``sample_tick`` pulse of
cycle n + 1.

* *Start* (the enabling edge, OFF to FREERUN): ``P := NOM_FX``,
  ``fw_count := NOM_INT - 1``, ``fw_frac := 0``. The flywheel first fires in
  cycle ``e + NOM_INT - 1``, where ``e`` is the enabling edge, so the first
  tick is in cycle ``e + NOM_INT``.
* *Step*, in a cycle where it fires (outside the cases below): with
  ``sum = fw_frac + P_frac`` (``F`` + 1 bits) and ``carry = sum >> F``:
  ``fw_frac := sum mod 2^F``, ``fw_count := P_int + carry - 1``; the next
  fire is ``P_int + carry`` cycles later. Over many steps the intervals
  average ``P`` to ``2^-F`` clock, so the long-run tick rate is the rate of
  ``P``.
* Otherwise, outside the tracking after a re-phase below, ``fw_count`` counts
  down by one each clock.

Per state (while enabled):

=========  ===================================================================
state      ticks
=========  ===================================================================
FREERUN    a tick at every fire, ``P`` = ``NOM_FX``
ACQUIRE    a tick at every fire; ``P`` unchanged; edges make no ticks
LOCKED     a tick at every accepted edge and at every missing edge (an edge
           accepted in the cycle of the close makes one tick and is not
           missing); ``P := A`` every clock, and at the lock edge
HOLDOVER   a tick at every fire; ``P`` holds its value from the last cycle of
           LOCKED, which is the last average
=========  ===================================================================

In LOCKED:

* At an accepted edge (and at the lock edge) the flywheel is *re-phased* so
  that it fires at the window close of the next period: ``fw_frac := 0`` and,
  in each cycle of an undisturbed period, ``fw_count`` is ``A_int + W - count``
  (from the fourth cycle after the reference cycle on, when the bounds have
  followed that edge's update; before that it comes from the bounds of the
  previous period, and neither an acceptance nor a close can happen there:
  ``fw_count`` is then above ``2 W``, so an edge there is out of the window).
  Through the third cycle after the reference cycle the countdown follows the
  bounds (``fw_count := win_hi - count - 1``) whatever happens in those
  cycles: a bad event that disturbs the period, or one that loses the lock
  (at ``LOSS_COUNT`` 1 an edge rejected two or three clocks after the
  reference, which ``GLITCH_LEN`` 1 allows). From the fourth cycle on
  ``fw_count`` is ``A_int + W - count`` with the settled bounds until the
  flywheel fires: the close of a disturbed period, and the first fire of a
  HOLDOVER entered in those three cycles, is ``A_int + W`` after the
  reference too. The tracking is tied to the re-phase, not to the state,
  because the state changes at the edge after the bad event, before the
  bounds have settled. The flywheel's fire is therefore the window close.
* A missing edge is a fire: the tick is made and the flywheel steps. The
  missing-edge tick comes exactly where the tick of an edge accepted at the
  very end of the window would come: ``A_int + W`` clocks after the previous
  tick (a late tick by at most ``W`` clocks). The following closes are
  ``P_int`` or ``P_int + 1`` cycles apart with the fraction accumulated from
  0 at the last accepted edge.

Lock edge: when ACQUIRE turns LOCKED in cycle y, the tick for that edge is
made when the flywheel fires in cycle y or when ``since_tick >= A_int >> 1``
in cycle y; otherwise it is skipped. ``since_tick`` (``PERIOD_W`` bits, reset
all ones) is 0 in a cycle where ``sample_tick`` is high and counts up by one
each clock otherwise, stopping at all ones; it keeps counting through OFF.
The flywheel's schedule is then replaced by the re-phasing above.

Latency in LOCKED
-----------------

Let edge p be the first clock edge at which the synchronizer's first flop
samples the word clock's new (active) level. Then:

=======  ===================================================================
edge     what happens
=======  ===================================================================
p        first flop of ``sync_2ff`` takes the new level
p+1      second flop; the filter sees the new level from cycle p+1
p+2 ..   the filter's ``GLITCH_LEN`` samples (edges p+2 to p+GLITCH_LEN+1)
p+G+1    ``level``, ``rise`` / ``fall``: the edge is seen in cycle p+G+1
p+G+2    ``sample_tick`` high in cycle p+G+2 (G = ``GLITCH_LEN``)
=======  ===================================================================

``LOCK_LATENCY = GLITCH_LEN + 2`` edges from edge p to the edge that raises
``sample_tick``: 6 at the default (20 ns at 300 MHz). From the pin transition
it is between ``GLITCH_LEN`` + 2 and ``GLITCH_LEN`` + 3 clock periods, and one
more when the first flop goes metastable and resolves to the old level. The
period measurement sees the same delay at both ends of a period, so it
cancels there.

::

   cycle       p-1   p     p+1   p+2   p+3   p+4   p+5   p+6   p+7
   wclk        __/~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~
   first flop  ______/~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~
   wclk_sync   ____________/~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~
   run_count   0     0     0     1     2     3     0     0     0
   level       ____________________________________/~~~~~~~~~~~~~~~~~
   rise        ____________________________________/~~~~~\___________
   sample_tick __________________________________________/~~~~~\_____

   GLITCH_LEN = 4: the edge's cycle is p+5, the tick's cycle p+6.

Change of reference
-------------------

* **FREERUN or HOLDOVER to LOCKED** (at the lock edge, cycle y): the one
  interval that spans the change, from the last flywheel tick to the first
  tick that follows the word clock, is either *shortened*: the lock edge's
  tick is made, and the interval is ``since_tick + 1``, at least
  ``(A_int >> 1) + 1`` and at most the flywheel's own interval (a lock edge
  that falls on a flywheel fire makes that fire's tick, one flywheel interval
  after the last: with a word clock below half the free-run rate that is less
  than ``(A_int >> 1) + 1``, but still a whole period of the reference the
  ticks followed until then); or
  *stretched*: the lock edge's tick is skipped (the flywheel ticked less than
  half a period before), the next tick is that of the next accepted or
  missing edge, and the interval is at most
  ``(A_int >> 1) + A_int + W``, with ``A_int >> 1`` as it was before the lock
  edge's update of the average: stretched by less than half a period plus
  ``W``. Every interval before follows the flywheel, every one after the word
  clock.
* **LOCKED to HOLDOVER**: the interval that ends at the first missing-edge
  tick is stretched to ``A_int + W`` clocks, ``W`` more than the integer
  period; every later interval is a flywheel interval of the held period
  (``P_int`` or ``P_int + 1``). If that missing edge came before the loss,
  nothing changes at the loss itself. A loss by a rejected edge before the
  close (no missing edge) gives the same first interval: the first HOLDOVER
  fire is at the close, ``A_int + W`` after the reference, with the settled
  bounds of that reference even when the loss came within three clocks of
  it. No tick is skipped.

::

   loss at LOSS_COUNT = 2: the word clock stops after the accepted edge k

   edges         ^           ^           ^ (k)
   closes                                          |           |           |
   sample_tick   |           |           |         |           |           |
   err_missing                                     |           |
   lock_state    LOCKED ...................................... HOLDOVER ......
   intervals     <--- A --->             <- A_int + W -><- P_int -><- P_int ->

Guarantees
----------

* Exactly one tick per period in LOCKED (one per accepted edge or window
  close) and in HOLDOVER (one per fire).
* No two ticks closer than half the current period (the smaller of the
  ``P_int`` of the cycle of the later tick and of the cycle before it, since
  ``P`` follows ``A`` in LOCKED and changes at the lock edge) and never
  closer than ``MIN_TICK_SPACING`` = 64 clocks: with ``TOLERANCE <= 128`` the
  window half-width is below ``A_int / 8 + 3``, so a tick after an accepted
  edge is at least ``A_int - W``, after a missing edge at least
  ``P_int - 2 W``, and at a lock edge at least ``(A_int >> 1) + 1`` clocks
  after the previous one, and every period is at least ``MIN_PERIOD`` = 128.
* Ticks only while enabled and out of reset. While enabled, the gap between
  ticks is at most ``P_int + 1`` in FREERUN, ACQUIRE and HOLDOVER (``P``
  of the earlier tick), ``A_int + W`` after a tick in LOCKED (also when the
  lock is lost before the next tick), and
  ``(A_int >> 1) + A_int + W`` across a skipped lock-edge tick (``A`` and
  ``W`` after the lock edge).
* A word clock out of range never locks: every period is range-checked
  before it seeds or updates the average.

Reset and enable
================

``rst_n`` is synchronous and active low, and may come at any time. During and
after reset: OFF, ``sample_tick`` low, every status output 0 (``lock_state``
``WL_OFF``, ``rate`` ``RATE_NONE``, ``period`` 0), every error pulse low, the
filter's level 0, ``since_tick`` all ones. The average, the flywheel period
and fraction and the window registers are not reset; they are loaded before
use.

``enable`` is a level. An edge that samples ``enable`` low, in any state but
OFF, moves to OFF: the tick that this edge would have made is not made, the
flywheel stops, ``locked``, ``holdover``, ``period`` and ``rate`` clear (the
last two one clock later, *Status*), the acquisition and loss counts and the
average are dropped. In OFF nothing runs but the input filter, the period
counter and ``since_tick``. The edge that samples ``enable`` high in OFF samples
``cfg_falling_edge`` and starts FREERUN and the flywheel; the first tick is
the flywheel's, ``NOM_INT`` clocks later, unless a lock edge comes first
(its tick obeys the lock-edge rule, and ``since_tick`` has counted through
OFF). So disabling and enabling again never puts two ticks closer than the
guarantees allow. An edge in the enabling cycle is ignored.

Status
======

* ``lock_state``, ``locked``, ``holdover`` are registers written with the next
  state: they change at the edge that changes the state.
  ``holdover`` is 1 in HOLDOVER and in an ACQUIRE entered from HOLDOVER.
* ``period`` and ``rate`` are registered from the cycle before: in cycle
  n + 1, if ``locked`` or ``holdover`` was 1 in cycle n, ``period`` is ``P``
  of cycle n and ``rate`` its class; else 0 and ``RATE_NONE``. In LOCKED
  ``P`` is ``A`` one clock late, so ``period`` is the average two clocks
  late.
* ``err_glitch`` is the filter's glitch pulse one clock later, while
  enabled (a glitch of cycle n shows in cycle n + 1 when, in cycle n,
  ``enable`` is high and the state is not OFF). ``err_window``, ``err_range``
  and ``err_missing`` are high in the cycle after the cycle of their cause.
  None of them is ever high in two consecutive cycles.

Rate classifier
===============

``rate`` is the standard rate r whose window holds ``P_int``:
``LO_r <= P_int <= HI_r`` with, for each r in 32, 44.1, 48, 88.2, 96, 176.4
and 192 kHz::

   LO_r = ceil (CLK_FREQ_HZ * (2^5 - 1) / (2^5 * r))
   HI_r = floor(CLK_FREQ_HZ * (2^5 + 1) / (2^5 * r))

computed at elaboration in 64-bit integers. The windows are +-3.125 % of the
nominal period: wide enough for the 0.1 % video pull-up and pull-down and a
few percent of varispeed, and leaving a gap between the closest pair, 44.1
and 48 kHz (8.8 % apart; between their windows 2.1 %). No two windows
overlap at any legal ``CLK_FREQ_HZ``. A ``P_int`` in no window is
``RATE_NONE``. At 300 MHz:

==========  =============  ======  ======
rate        ``rate``       LO      HI
==========  =============  ======  ======
32 kHz      RATE_32K       9083    9667
44.1 kHz    RATE_44K1      6591    7015
48 kHz      RATE_48K       6055    6445
88.2 kHz    RATE_88K2      3296    3507
96 kHz      RATE_96K       3028    3222
176.4 kHz   RATE_176K4     1648    1753
192 kHz     RATE_192K      1514    1611
==========  =============  ======  ======

Internal interfaces
===================

Each is a SystemVerilog interface with modports, one per file. Strobes are
combinational, from registers and the current cycle's edge pulses; the
receiver acts at the end of the cycle.

``wl_edge_if`` (input conditioning to the state machine):

========  =======  ======================================================
signal    driver   meaning
========  =======  ======================================================
rise      cond     pulse: the filtered level rose (a register)
fall      cond     pulse: the filtered level fell (a register)
glitch    cond     pulse: a run shorter than ``GLITCH_LEN`` ended
level     cond     the filtered level (read by the checkers)
========  =======  ======================================================

``wl_meas_if`` (state machine and period measurement; the tick generator
reads the results):

===========  ======  ==============  =========================================
signal       driver  width           meaning
===========  ======  ==============  =========================================
restart      fsm     1               this cycle is a reference: ``count``
                                     := 1 at the edge
seed         fsm     1               seed the average with ``count``
update       fsm     1               update the average with ``count``
count        meas    PERIOD_W + 1    clocks since the reference
avg          meas    PERIOD_W + F    ``A``
in_range     meas    1               ``MIN_PERIOD <= count <= MAX_PERIOD``
in_window    meas    1               ``win_lo <= count <= win_hi``
timeout      meas    1               ``count = MAX_PERIOD + 1``
win_hi       meas    PERIOD_W + 1    ``A_int + W`` (a register)
two_w        meas    PERIOD_W + 1    ``2 W`` (a register)
half_period  meas    PERIOD_W        ``A_int >> 1`` (a register)
===========  ======  ==============  =========================================

``wl_tick_if`` (state machine and tick generator; the rate classifier reads
``report`` and ``period``):

=============  ======  ============  ========================================
signal         driver  width         meaning
=============  ======  ============  ========================================
start          fsm     1             the enabling cycle: start the flywheel
run            fsm     1             enabled and not OFF: ticks may be made
in_locked      fsm     1             the state is LOCKED (a register)
undisturbed    fsm     1             LOCKED and the period undisturbed (a
                                     register)
accept         fsm     1             an accepted edge in LOCKED
lock           fsm     1             the lock edge
report         fsm     1             ``locked`` or ``holdover`` (registers)
fire           tick    1             ``fw_count`` = 0
window_open    tick    1             ``fw_count <= two_w``
period         tick    PERIOD_W + F  ``P`` (a register)
=============  ======  ============  ========================================

Assertions
==========

Checker modules, bound to the units (never instantiated by the RTL), hold the
concurrent assertions; Verilator runs them in every test (``--assert``). They
assert:

* ``wclk_lock_checker`` (top): ``sample_tick`` never high in two consecutive
  cycles, never while OFF or in the cycle after reset or after an edge that
  samples ``enable`` low; consecutive ticks at least 64 clocks apart and at
  least half of ``P_int`` (the smaller of the tick generator's period in the
  later tick's cycle and in the cycle before it); the first tick after enabling ``NOM_INT`` clocks after the enabling
  edge unless a lock edge comes earlier; no gap longer than the bound of
  *Guarantees* while enabled; a lock edge's tick that shortens an interval at
  most the flywheel's own interval (``A_int + W`` of the reference when the
  earlier tick followed an accepted edge or the lock edge, ``P_int + 1`` when
  it was a fire); in every state the first fire after an accepted edge or
  the lock edge ``A_int + W`` (the settled bound, from the average) cycles
  after that edge's cycle, and no fire before it;
  ``locked`` and ``holdover`` agree with ``lock_state`` (``holdover`` in
  ACQUIRE only when it came from HOLDOVER); ``period`` 0 and ``rate``
  ``RATE_NONE`` when neither was set in the cycle before; ``rate`` legal;
  error pulses one clock, only while enabled, ``err_missing`` only from
  LOCKED; no X on outputs out of reset.
* ``wl_input_cond_checker``: ``level`` changes only after ``GLITCH_LEN``
  consecutive samples of the new value and always on the ``GLITCH_LEN``-th;
  ``rise`` and ``fall`` exactly at the level's transitions, never both;
  ``glitch`` exactly at the end of a shorter run; ``run_count`` below
  ``GLITCH_LEN``.
* ``wl_period_meas_checker``: ``count`` restarts to 1 after ``restart`` and
  otherwise counts up and saturates; ``seed`` and ``update`` only with
  ``in_range`` and never together; ``S`` changes only at a seed or an update
  and then by the formulas above; ``W`` and the bounds follow ``A`` by the
  formulas within two clocks (the lower bound ``A_int - W`` wherever it is not
  negative, so always once the average has been seeded: an average not yet
  loaded since reset may hold any value); ``A_int`` within
  ``MIN_PERIOD .. MAX_PERIOD`` after a seed.
* ``wl_lock_fsm_checker``: only the transitions of the table; ``good`` below
  ``LOCK_COUNT`` and ``bad`` below ``LOSS_COUNT``; ``accept`` only in LOCKED
  with an edge and ``window_open``; ``lock`` only in ACQUIRE with an
  in-window edge; ``undisturbed`` only in LOCKED; ``restart`` at every
  reference and no other time; a reference of the transitions from the
  edges, the window and range results and the fires (the state, ``good`` and
  ``bad`` of each cycle).
* ``wl_tick_gen_checker``: ticks exactly in the cycle after an accepted edge,
  a fire (outside the lock edge) or a lock edge that passes the rule, and no
  other time; through the third cycle after a re-phase, whatever the state,
  ``fw_count`` follows ``win_hi - count - 1``, and from the fourth cycle until
  the flywheel fires ``fw_count = win_hi - count`` in LOCKED; ``fw_frac`` 0
  after a re-phase; a step by
  the formula; ``P`` = ``NOM_FX`` after start, following ``avg`` in LOCKED and
  constant otherwise; ``since_tick`` consistent with ``sample_tick``; exactly
  one tick between two closes in HOLDOVER.
* ``wl_rate_class_checker``: ``rate`` and ``period`` equal the classification
  of the previous cycle's ``P`` and ``report``, against windows recomputed
  from the formulas.

Internal signals the checkers may probe (besides the interface signals and
the ports of each unit):

==============  =============  ==================  ===========================
unit            signal         width               meaning
==============  =============  ==================  ===========================
wl_input_cond   wclk_sync      1                   the synchronizer's output
wl_input_cond   run_count      RUN_W               samples of the other value
                                                   so far
wl_period_meas  avg_acc        PERIOD_W + F + K    ``S``
wl_period_meas  half_width     PERIOD_W            ``W`` (a register)
wl_period_meas  win_lo         PERIOD_W            ``A_int - W`` (a register)
wl_lock_fsm     state_q        3                   the state (``lock_state_e``)
wl_lock_fsm     good_count     GOOD_W              ``good``
wl_lock_fsm     bad_count      BAD_W               ``bad``
wl_lock_fsm     seeded         1                   the average is seeded
                                                   (ACQUIRE)
wl_lock_fsm     from_holdover  1                   ACQUIRE was entered from
                                                   HOLDOVER
wl_lock_fsm     falling_q      1                   the sampled
                                                   ``cfg_falling_edge``
wl_tick_gen     fw_count       PERIOD_W + 1        the flywheel countdown
wl_tick_gen     fw_frac        F                   the fraction accumulator
wl_tick_gen     since_tick     PERIOD_W            clocks since the last tick
==============  =============  ==================  ===========================

``RUN_W = max(clog2(GLITCH_LEN), 1)``, ``GOOD_W = max(clog2(LOCK_COUNT), 1)``,
``BAD_W = max(clog2(LOSS_COUNT), 1)``.

Verilator simulates two-state values, so the X checks cannot fire in
``make test``; they are there for four-state simulators.

Verification
============

cocotb 2.1 on Verilator 5.052. A Python model written from this page predicts,
cycle by cycle, ``sample_tick``, the state outputs, the error pulses,
``period`` and ``rate`` from the ``wclk`` samples, bit-exact for the filter,
the average, the window, the flywheel and the lock-edge rule. The word clock
is driven as a waveform in clk periods (a real-valued period with jitter,
phase steps, rate changes, missing and extra edges and glitches); the model
takes the same waveform as sampled by the synchronizer, so metastability is
not modelled (the simulator samples cleanly). Every test builds with
``--assert`` and with random initial state.

Test plan (at the defaults unless stated):

* Free run: tick spacing ``NOM_INT`` / ``NOM_INT + 1`` and the long-run rate
  for 48 kHz, 44.1 kHz (fraction 185/256) and 8 kHz and 192 kHz nominal;
  the first tick ``NOM_INT`` after enable.
* Acquisition and lock at every standard rate, and at off-standard rates
  (``rate`` = ``RATE_NONE``), at 2.34 MHz (``MIN_PERIOD``) and at the
  slowest in-range rate; lock time ``LOCK_COUNT`` + 1 periods; both branches
  of the lock-edge rule (phases of the word clock against the flywheel),
  the interval bounds at the change; the latency ``GLITCH_LEN`` + 2 at every
  accepted edge.
* Averaging: the model's ``A`` after each period, fractional periods (the
  alternating measurements), jitter of several clocks, a slow varispeed
  ramp that stays locked.
* Window and loss: a spurious edge, a missing edge, both in a row, in
  several orders; a phase step; a switch to twice and half the rate; a
  stopped clock; ``LOSS_COUNT`` 1 and 4; the error pulses of each.
* Holdover: the missing-edge tick at ``A_int + W``, the held period, the
  long-run tick rate equal to ``A`` within ``2^-F`` clock per period;
  re-acquisition when the clock returns at the same and at another rate;
  ``holdover`` through ACQUIRE; a failed re-acquisition back to HOLDOVER.
* Out of range: too fast (periods below 128, and a clock filtered out
  entirely as glitches), too slow (ACQUIRE timeout), never locked, the
  pulses.
* Glitch filter: runs of 1 .. ``GLITCH_LEN`` samples at ``GLITCH_LEN`` = 1,
  4 and 16; ``cfg_falling_edge`` with an asymmetric duty cycle.
* Enable and reset in every state, mid-period, with the tick spacing across
  the change; ``cfg_falling_edge`` changed while enabled (no effect until
  the next enable).
* Parameter sets: the defaults; ``CLK_FREQ_HZ`` 50 MHz with
  ``NOMINAL_RATE_HZ`` 8000 and ``GLITCH_LEN`` 1; ``CLK_FREQ_HZ`` 600 MHz with
  ``PERIOD_W`` 17 and ``NOMINAL_RATE_HZ`` 192000; ``LOCK_COUNT`` 1 and 255;
  ``LOSS_COUNT`` 1 and 16; ``TOLERANCE`` 1 and 128; ``GLITCH_LEN`` 16;
  ``PERIOD_W`` 24. Illegal parameters must stop elaboration.

``make test`` runs this plan (``tb/wclk_lock/``) at four sets: the defaults;
50 MHz with 8 kHz nominal, ``GLITCH_LEN`` 1, ``LOCK_COUNT`` 255 and
``LOSS_COUNT`` 4 (with a run of more than 1,000 periods); 600 MHz with
``PERIOD_W`` 17, 192 kHz nominal, ``TOLERANCE`` 128 and ``LOSS_COUNT`` 16;
44.1 kHz nominal with ``LOCK_COUNT`` 1, ``LOSS_COUNT`` 1, ``TOLERANCE`` 1 and
``GLITCH_LEN`` 16; and the illegal parameters in Verilator, slang and Yosys.
The 600 MHz set also runs a lock edge that falls on a flywheel fire with an
8 kHz word clock (below half the free-run rate). Directed tests add an
acquisition from HOLDOVER that times out and silences longer than the period
counter's range, bursts of glitches one or two samples apart, and a spurious
edge 2 to 9 clocks after an accepted edge or the lock edge in LOCKED whose
update lowers W (period steps), keeps it, or raises it (a climb of the
average across a whole clock where W steps up): the close of the disturbed
period at the settled ``A_int + W``, also at ``GLITCH_LEN`` 1 with
``LOSS_COUNT`` 1, where that edge loses the lock two or three clocks after
the reference (the first HOLDOVER fire at the settled close); a
loss, a re-acquisition and a lock edge within one flywheel interval (the
tick before the lock edge made in LOCKED), and a start from the average,
flywheel and window registers that reset leaves alone, deposited before
reset at 0, 1, an average below 2 clocks or all ones.
Not simulated: ``PERIOD_W`` 24 (``make lint`` and ``make elab`` only).
``make formal`` proves the state, status and error rules with any word clock
and the free-run tick timing with none; ``make coverage`` and ``make mutants``
measure the tests. The README gives their figures.

Integration
===========

Files
-----

``rtl/wclk_lock/wclk_lock.f`` lists the synthesizable sources in compile
order (the synchronizer wrapper, package, interfaces, units, top).
``rtl/wclk_lock/wclk_lock_checkers.f`` adds the bound checkers for
simulation; synthesis never reads it. ``rtl/common/sync_2ff.sv`` is a
behavioral model of the synchronizer; a chip integration replaces its body
with the library's synchronizer cell and gives the ``wclk`` pin a false path
to its first flop.

Driving snap_select
-------------------

Connect ``sample_tick`` to snap_select's ``sample_tick`` (and to every other
block that runs on the same samples: one tick for all). The tick meets
snap_select's contract: one clock wide, at least 64 clocks apart, and in
LOCKED exactly one per word-clock period. The source of snap_select's
``in_pcm`` must hold a whole sample valid in the tick cycle; a TDM receiver,
whose ``rx_pcm`` register is coherent for a whole frame, does so at any tick
time.

* Run ``clk`` and ``rst_n`` of both blocks together; raise ``enable`` after
  reset. snap_select sees ticks ``NOM_INT`` clocks after that, at the nominal
  rate, before any word clock is present.
* Firmware reads ``locked`` and ``holdover`` (levels) and ``rate``; a
  console typically mutes or warns on ``holdover`` and shows ``rate``. The
  error pulses can be counted for a diagnostic page.
* snap_select's takes and crossfades are counted in ticks, so they keep their
  length in samples through FREERUN, HOLDOVER and the changes of reference;
  one sample around a change of reference is shortened (to at least half a
  period) or stretched (by less than half a period plus ``W``).

Word clock from a TDM port's frame sync
---------------------------------------

When the system's audio clock master sends only bit clock and frame sync, the
frame sync is the word clock:

* Wire the FSYNC pin itself to ``wclk`` (not a synchronized copy from the TDM
  port): each block has its own synchronizer. Set ``cfg_falling_edge`` to the
  TDM port's FSYNC active edge: 0 for DSP modes and most TDM formats, 1 for
  I2S, whose frame (left channel) starts when the frame clock falls.
* Only the active edge is used, so any FSYNC width is accepted, down to one
  bit clock, as long as it lasts ``GLITCH_LEN`` + 1 clock periods: the TDM
  port's fastest bit clock (clk/12) gives 12 clocks, so ``GLITCH_LEN`` up to
  11 is safe.
* In LOCKED the tick follows the frame-sync edge by ``GLITCH_LEN`` + 2 clocks
  after the edge is sampled. The TDM receiver loads its frame register at a
  fixed offset from the same edge (the TDM port's specification gives it);
  keep the two at least two clocks apart, changing ``GLITCH_LEN`` if needed,
  so that every tick reads the frame on the same side of the load.
* The TDM transmitter loads one sample per frame. In LOCKED there is exactly
  one tick per frame; in FREERUN and HOLDOVER the ticks do not follow the
  frame, and the transmitter reports an occasional underrun or overrun.

Word clock from a house word-clock input
----------------------------------------

A 75-ohm word-clock input with a comparator gives a square wave at the sample
rate; the rising edge is the sample instant (``cfg_falling_edge`` = 0). The
pin is asynchronous; nothing but the synchronizer may sample it.
