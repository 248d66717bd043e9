==========================
snap-select specification
==========================

A bank of ``N_OUTPUTS`` low-latency PCM source selectors on one clock. Every
output takes one of ``N_INPUTS`` inputs, can be muted or polarity-inverted, and
crossfades on every change of its setting. Settings arrive as *salvos*: one
byte per output, read from memory by an AXI4 read master into a shadow table,
and taken into the active table on one sample tick for all outputs at once.

The integration guide (``snap_select_integration.rst``) repeats what an
integrator needs from this page in the order of bring-up.

.. contents::
   :local:
   :depth: 1

Origin of the features
======================

The behaviour is derived from an 8-to-1 TTL data selector, as described in the
ITD VHDL model of the Texas Instruments SN54S251 (entity description and
functional table):

=========================================  ===================================
SN54S251 feature                           snap-select feature
=========================================  ===================================
3-bit select (A, B, C) of eight data       ``select`` field of each output's
inputs D0..D7                              entry, one of ``N_INPUTS`` inputs
strobe G, which floats both outputs        ``mute``: the output is held at 0
complementary output W                     ``invert``: saturating two's-
                                           complement negation
select-to-output path slower than the      no combinational path from a
data path, glitching while select moves    select to ``out_pcm``; every change
                                           is a crossfade of ``XFADE_LEN``
                                           samples (or a clean cut on a sample
                                           boundary when ``XFADE_LEN`` = 1)
=========================================  ===================================

Block diagram
=============

::

  salvo_addr, fetch                                     take           sample_tick
        |                                                 |                 |
  +-----v------------+  ss_entry_wr_if  +-----------------v-----------------v---+
  | ss_salvo_fetch   |----------------->| ss_salvo_tables                       |
  | AXI4 read master |                  |  shadow[], shadow_valid, active[]     |
  | unpack, validate |  ss_fetch_ctrl_if+------------------+--------------------+
  +--^----------+----+<------+          ss_commit_if (commit, pending, entries)
     | AR       | R          |                             |
   m_axi_ar*  m_axi_r*   +---+------------+        +-------v---------+
                         | ss_take_ctrl   |------->| ss_xfade_ctrl   |
                         | fetch/take     |pending | 3 slots/output  |
                         | ordering       |        +-------+---------+
                         +----------------+                | ss_mix_if
  in_pcm --------------------------------------+   +-------v----------------+
  sample_tick ---------------------------------+-->| ss_mix_bank            |--> out_pcm
                                                   | N x ss_mix_channel     |--> out_tick
                                                   +------------------------+

================  ==========================================================
unit              role
================  ==========================================================
snap_select       top level: flat ports, parameter checks, interface wiring
snap_select_pkg   entry and code types, salvo byte fields, AXI constants,
                  saturating negation
ss_salvo_fetch    AXI4 read master: alignment check, burst plan, R-channel
                  acceptance, byte unpack, validation, fetch result
ss_salvo_tables   shadow table with its valid flag, active table, the
                  atomic shadow-to-active copy
ss_take_ctrl      ordering of fetch and take, held takes, ``take_late``,
                  ``take_done``, ``fetch_busy``
ss_xfade_ctrl     per output: three source slots, their weights and the
                  ramp position; one ramp engine, shared by all outputs,
                  steps them in the clocks after each tick
ss_mix_bank       ``N_OUTPUTS`` mix channels, ``out_tick``
ss_mix_channel    one output: slot values, differences, weighted sum with
                  rounding; two register ranks
ss_*_checker      assertions, bound to each unit but ss_mix_bank (to each
                  of its channels instead) and to the top
================  ==========================================================

Parameters
==========

=============  =======  =========================  ==========================
parameter      default  legal values               effect
=============  =======  =========================  ==========================
N_INPUTS       8        2 .. 8                     inputs per selector
N_OUTPUTS      16       1 .. 32                    outputs, salvo bytes
SAMPLE_W       24       16 .. 32                   sample width, two's
                                                   complement
XFADE_LEN      64       1, 2, 4, .. 256            crossfade length in
                                                   samples; 1 is a hard cut
AXI_DATA_W     32       32, 64                     AXI data bus width
AXI_ADDR_W     32       16 .. 64                   AXI address width
AXI_ID_W       1        1 .. 8                     ARID width; ARID is 0
=============  =======  =========================  ==========================

An illegal value stops elaboration with ``$error`` naming the parameter and
its range (in every tool that reads the top: Verilator, slang, Yosys).

Derived values used below: ``L = XFADE_LEN``, ``S = log2(L)``,
``BPB = AXI_DATA_W/8`` (bytes per beat), ``BEATS = ceil(N_OUTPUTS/BPB)``,
``WEIGHT_W = max(S, 1)``, ``OUT_IDX_W = max(ceil(log2(N_OUTPUTS)), 1)``.

Ports
=====

All ports are synchronous to the rising edge of ``clk``.

================  ===  =====================  ===============================
port              dir  width                  meaning
================  ===  =====================  ===============================
clk               in   1                      the one clock (audio and AXI)
rst_n             in   1                      synchronous reset, active low
in_pcm            in   N_INPUTS*SAMPLE_W      input i at
                                              ``[i*SAMPLE_W +: SAMPLE_W]``,
                                              valid in the tick cycle
sample_tick       in   1                      one-clock pulse per sample
xfade_bypass      in   N_OUTPUTS              bit o: output o switches with
                                              a clean cut instead of a
                                              crossfade (sampled at ticks)
out_pcm           out  N_OUTPUTS*SAMPLE_W     output o at
                                              ``[o*SAMPLE_W +: SAMPLE_W]``,
                                              from a register
out_tick          out  1                      high in the first cycle that
                                              shows a new ``out_pcm``
salvo_addr        in   AXI_ADDR_W             byte address of the salvo,
                                              sampled with ``fetch``
fetch             in   1                      one-clock fetch request
take              in   1                      one-clock take request
fetch_done        out  1                      pulse: a fetch has ended
salvo_err         out  1                      pulse with ``fetch_done``: the
                                              salvo was rejected
salvo_err_cause   out  4                      with ``salvo_err``: why (see
                                              *Rejection causes*); 0
                                              otherwise
salvo_err_output  out  OUT_IDX_W              with ``salvo_err``: the output
                                              where the error was seen; 0
                                              otherwise
take_done         out  1                      pulse: a take changed the
                                              active table
take_late         out  1                      pulse with ``take_done``: that
                                              take had been held for a fetch
fetch_busy        out  1                      level: a fetch is accepted and
                                              has not yet ended
shadow_valid      out  1                      level: the shadow holds an
                                              accepted salvo
xfade_active      out  1                      level: some output is mid-ramp
m_axi_*           i/o  see below              AXI4 master
================  ===  =====================  ===============================

The AXI4 master carries every AXI4 signal except the USER signals, named
``m_axi_`` plus the lower-case AXI name (``m_axi_arvalid``, ``m_axi_rdata``,
...). The write channels are held idle: ``AWVALID`` = ``WVALID`` = 0,
``BREADY`` = 0, all other write outputs 0; ``AWREADY``, ``WREADY``, ``BID``,
``BRESP`` and ``BVALID`` are ignored. ``RID`` is ignored (one burst is
outstanding, always with ARID = 0).

All status outputs come straight from registers.

Pipeline and latency
====================

The edge that samples ``sample_tick`` = 1 is called *edge T*. There are exactly
two register ranks between ``in_pcm`` and ``out_pcm``, and no input register::

   cycle        0 (tick)       1              2              3
                _____          _____          _____          _____
   clk      ___|     |________|     |________|     |________|     |__
                ______________
   sample_tick |              |_____________________________________
   in_pcm     ==< sample n    >=====================================
   stage A     pins -> R1 at edge T (end of cycle 0)
   stage B                     R1 -> out register at edge T+1
   out_pcm    ======= y(n-1) =========== >< y(n) ===================
                                            ______________
   out_tick   _____________________________|              |_________

* **Stage A** (tick cycle): from the ``in_pcm`` pins through each output's
  three slot selections, saturating invert and mute, and the two differences
  against the target slot, into rank R1. R1 loads only at tick edges.
* **Stage B** (the following cycle): from R1 through the two products, their
  sum and the rounding into the ``out_pcm`` register, which loads one clock
  after each tick edge.

``out_pcm`` shows ``y(n)`` from cycle 2 on, two clocks after the tick cycle,
on every output and during crossfades alike. ``out_pcm`` resets to zero.

Slot codes and weights are registers of ``ss_xfade_ctrl``. At edge T R1
captures the sample together with the codes and weights it was mixed with;
stage B uses only what R1 holds. ``ss_xfade_ctrl`` then computes the codes
and weights of sample n+1 in the clocks after edge T, one output per clock
(*Crossfade engine* below), and they are settled long before the next tick.
Each sample therefore sees one consistent set of codes and weights. Nothing
from ``salvo_addr``, ``take``, ``fetch`` or the AXI ports reaches ``out_pcm``
without passing R1, which only a tick loads.

Source codes and saturation
===========================

An *entry* is five bits, bits 4:0 of a salvo byte:

====  ========  ==================================
bit   field     meaning
====  ========  ==================================
2:0   select    input index, below ``N_INPUTS``
3     mute      output value 0
4     invert    saturating negation
====  ========  ==================================

The *source code* of an entry is the entry itself, except that every muted
entry maps to one canonical silence code ``{invert=0, mute=1, select=0}``
(``5'b01000``). Two entries that differ only while muted are the same source
and cause no crossfade.

The value of a code, for the input samples ``x[i]`` of one tick::

   value = 0                      if mute
         = sat_neg(x[select])     if invert
         = x[select]              otherwise

   sat_neg(v) = -v,  except sat_neg(-2^(SAMPLE_W-1)) = 2^(SAMPLE_W-1) - 1

So the most negative sample inverts to positive full scale, and every other
value inverts exactly; the most positive sample inverts to
``-(2^(SAMPLE_W-1) - 1)``.

Crossfade
=========

Slots and weights
-----------------

Each output has three slots, numbered 0 to 2. Slot k holds a source code and a
weight ``c_k`` in ``0 .. L``; the weights of an output always sum to exactly
``L``. One slot is the *target*, the source the output is heading for. The
output sample is::

   y = ( sum over k of value_k * c_k  +  L/2 ) >> S        (arithmetic shift)

with ``L/2`` = 0 when ``L`` = 1. Because the weights are a convex combination
summing to ``L``, ``y`` always lies within the range of ``SAMPLE_W``; there is
no saturation after the mix, and an assertion checks that none is needed.

The datapath computes the same value as
``(value_T * L + (value_a - value_T) * c_a + (value_b - value_T) * c_b + L/2) >> S``,
where ``T`` is the target slot and ``a < b`` the other two: stage A forms the
two differences (``SAMPLE_W + 1`` bits), stage B the two products of
``SAMPLE_W + 1`` by ``WEIGHT_W`` bits and the sum. The non-target weights are
always below ``L`` (see below), so ``WEIGHT_W`` bits hold them.

Ramps
-----

A take applied at tick n changes the active table at edge T of that tick. For
every output whose new code differs from its current target code, a ramp
starts at the same edge:

1. The start weights ``a_k`` are the weights used for sample n (the current
   mix, whatever state it is in).
2. The target slot is chosen (next section); the eviction case adjusts the
   start weights first.
3. Sample n+j uses ramp step j, j = 1 .. L. At step j, every non-target slot
   has::

      c_k(j) = ( a_k * (L - j) + L/2 ) >> S

   and the target gets the remainder ``c_T = L - (sum of the others)``. At
   j = L every non-target weight is 0 and the ramp has ended: the output is
   the target alone, and the output keeps that state until the next change.

An output whose new code equals its current target code keeps its state,
mid-ramp or not: a running ramp simply takes its next step. Each ``c_k(j)``
is non-increasing in j, and it is below ``L`` for every j >= 1 because
``a_k * (L-1) + L/2 < L * L``.

Choice of the target slot
-------------------------

In this order:

1. the lowest-numbered slot that already holds the new code (this makes a
   reversal A to B to A exact: A keeps its slot and its weight);
2. else the lowest-numbered slot whose weight is 0;
3. else (three different sources all carry weight) *eviction*: the lightest
   slot ``l`` (lowest number on a tie) gives its weight to the heaviest of the
   other two ``h`` (lowest number on a tie): ``a_h = a_h + a_l``, ``a_l = 0``,
   slot ``l`` takes the new code and becomes the target.

The chosen slot is loaded with the new code; a slot's code changes only when
it becomes the target.

Eviction is the only case where an output steps instead of ramping. The step
at sample n+1, beyond the ordinary ramp step, is
``a_l * (value_h - value_l) / L``, and ``a_l <= floor(L/3)`` because it is
the smallest of three weights summing to ``L``: the step is at most a third of
the difference between the evicted source and the heaviest one, plus one LSB
of rounding. It needs three takes that each change the output within one
ramp.

A new take halfway through a crossfade restarts from the current mix: both
sources of the interrupted ramp stay live with their current weights, and a
fresh ramp of full length moves their weight to the new source. The first
sample of the new ramp differs from the last of the old one by no more than
one ordinary ramp step.

Hard cut
--------

``XFADE_LEN`` = 1 gives ``S`` = 0: weights are 0 or 1, the target slot alone is
heard, no multiplier is built, and the new source is output from sample n+1.
The choice of the target slot does not apply: slot 0 is the target at all
times and takes the new code at the take, while slots 1 and 2 keep the silence
code with weight 0. No slot weights, ramp position or target register are
built.

Crossfade engine
----------------

The weights of sample n+1 are needed only at the next tick, at least 64
clocks after edge T. So crossfade control keeps, per output, only state (the
three slot codes, the target slot, the ramp step j, the start weights
``a_k`` of the running ramp and the weights of the next sample), and one
engine shared by all outputs computes every output's next state in turn after
each tick edge::

   edge        T      T+1       T+2       T+3       ..   T+N+1     T+N+2
   tick n      |
   read               out 0     out 1     out 2     ..   out N-1
   compute                      out 0     out 1     ..   out N-2   out N-1
   write                                  out 0     ..   out N-3   out N-2 .. out N-1
                                                         (N = N_OUTPUTS)

Output o is read at edge T+1+o (its state, its active entry and its
``xfade_bypass`` bit as sampled at edge T) and its new state is written, all
of it in one clock, at edge T+3+o. At the write the engine does one of:

* the code of the active entry differs from the target code (a take applied
  at edge T changed it): a ramp start, with target choice and eviction as
  above, or a cut (*Crossfade bypass*);
* else, mid-ramp (j < L): one ramp step, the weights of step j+1 computed from
  the start weights ``a_k`` and j+1 by the ramp formula;
* else nothing changes (the output is not written).

A cut records the start weights that a ramp would have had (the current
weights, eviction applied), so the ramp formula at step ``L`` still gives
every non-target weight 0.

The mix bus of every output is therefore *settled* from edge
``T + N_OUTPUTS + 2`` to the next tick edge: 34 clocks after the tick edge at
``N_OUTPUTS`` = 32, which leaves 30 of the 64 clocks of the minimum tick
spacing. The checker asserts that the bus holds still from there to the next
tick edge. With ``L`` = 1 there is no engine: the codes of the next sample are
loaded at edge T itself (*Hard cut*).

A tick that comes before the bus has settled (a violation of the tick
spacing) restarts the engine at output 0 and cancels the outputs in flight,
the write due at that very edge included.
R1 takes what each output holds at that edge; an output that was already
written keeps its new state, one that was not keeps its old state for one more
sample (its ramp lasts a sample longer, and a change it had not yet seen is
taken in the new pass). Because every write replaces one output's whole
state at once, the weights of every output still sum to ``L`` and no
non-target weight reaches ``L``, whatever the spacing of the ticks.

Crossfade bypass
----------------

Routers carry data that a crossfade would corrupt (compressed multichannel
audio, timecode, metadata) on some channels. ``xfade_bypass[o]`` = 1 makes
output o switch with a clean cut: when a take applied at tick n changes its
source, it shows the new source alone from sample n+1, the same sample on
which every ramped output of that take takes its first step. Mute and unmute
cut too. The target slot is chosen as for a ramp (rules 1 to 3 above); it
takes the new code and weight ``L``, the two other slots keep their codes
with weight 0, and the ramp step is ``L``.

The bits are sampled at every tick edge and act only at a change of source:
the bits at the edge that applies a take decide which outputs of that take
cut and which ramp. Setting the bit of an output that is mid-ramp does not
stop its ramp, which completes over its remaining steps; the output's next
change is a cut. Clearing the bit makes the next change a ramp again, from
the output's state at that time. A cut does not raise ``xfade_active``. With
``XFADE_LEN`` = 1 every change is a cut, and ``xfade_bypass`` changes
nothing.

Reset state and ``xfade_active``
--------------------------------

After reset slot 0 holds the silence code with weight ``L`` and is the target;
slots 1 and 2 hold the silence code with weight 0. Every output is therefore
muted until the first take, which fades in from silence like any other change.
Mute and unmute fade too.

``xfade_active`` is a register: high while the weights of the next sample of
some output belong to ramp step ``j < L``; it rises at the edge of a take that
starts a ramp (when ``L`` > 1, on an output not bypassed) and falls at the
tick edge at which the last running ramp reaches ``j = L``. It is formed at
the tick edge from the tables, the bypass bits and each output's ramp step,
not from the engine, so it moves at the tick edge itself (after a tick that
came too early, from each output's state as it stands at that edge). With ``L`` = 1 it
stays low.

Worked examples
---------------

Their weights, targets and the values of example 1 are used as printed here
by the model's and crossfade control's tests
(``tests/cases/xfade_examples.json``, which also chooses source values for
examples 2 to 4).

*Example 1: a plain ramp, L = 4.* The output is steady on source A in slot 0
(weights 4, 0, 0); a take selects B. Slot 1 is the lowest zero-weight slot and
becomes the target. With A = 1000 and B = -1000:

=====  ===========  ============================  =====
step   weights      sum + 2                       y
=====  ===========  ============================  =====
n      4, 0, 0      4000 + 2                      1000
n+1    3, 1, 0      3000 - 1000 + 2 = 2002        500
n+2    2, 2, 0      0 + 2                         0
n+3    1, 3, 0      1000 - 3000 + 2 = -1998       -500
n+4    0, 4, 0      -4000 + 2                     -1000
=====  ===========  ============================  =====

(-1998 >> 2 is -500: the shift floors.)

*Example 2: interrupted ramp, L = 4.* From example 1 at step 2 (weights 2, 2,
0) a take selects C; slot 2 is the only zero-weight slot. Start weights 2, 2,
0; the steps give (2, 2, 0), (1, 1, 2), (1, 1, 2), (0, 0, 4).

*Example 3: eviction, L = 4.* From example 1 at step 1 (3, 1, 0) a take
selects C, which goes to slot 2 (the only zero-weight slot): its step 1 is
(2, 1, 1). At that point a take selects D: no slot holds D and none has
weight 0. The lightest slot is slot 1 (a tie with slot 2; the lower number
wins), the heavier of the other two is slot 0. The start weights become
(3, 0, 1), slot 1 takes D and is the target, and ``c_0 = (3*(4-j)+2) >> 2``,
``c_2 = (1*(4-j)+2) >> 2``:

=====  ================
j      weights (0,1,2)
=====  ================
1      2, 1, 1
2      2, 1, 1
3      1, 3, 0
4      0, 4, 0
=====  ================

At the eviction B's weight (1 of 4) moves to A; the first ramp step then moves
1 from A to D, so sample n+1 differs from sample n by (D - B)/4.

*Example 4: reversal, L = 8.* From steady A (8, 0, 0) a take selects B (slot
1): step 1 is (7, 1, 0), step 2 is (6, 2, 0). A take now selects A again:
slot 0 holds A and becomes the target with start weights (6, 2, 0), and slot
1 follows ``(2*(8-j)+4) >> 3``: 2, 2, 1, 1, 1, 1, 0, 0 for j = 1 .. 8, slot 0
the remainder: 6, 6, 7, 7, 7, 7, 8, 8.

*Example 5: saturation, SAMPLE_W = 16.* ``sat_neg(-32768) = 32767``,
``sat_neg(32767) = -32767``, ``sat_neg(-1) = 1``, ``sat_neg(0) = 0``.

Salvo format and fetch
======================

Layout
------

Byte o of the salvo, at ``salvo_addr + o``, is the entry of output o; bits 7:5
are reserved and must be 0. Byte lanes are little-endian within a beat: byte o
is in beat ``o / BPB``, bits ``8*(o mod BPB) +: 8``. Bytes of the last beat
beyond ``N_OUTPUTS`` are ignored, neither checked nor stored.

::

   beat 0 (32-bit bus):  [31:24] out3  [23:16] out2  [15:8] out1  [7:0] out0
   byte:   7   6   5   4      3     2:0
          [reserved=0] invert  mute  select

Bursts
------

``salvo_addr`` must be a multiple of ``BPB``; otherwise the fetch is rejected
without AXI traffic. The salvo is read with ``BEATS`` beats of full width
(``ARSIZE = log2(BPB)``, ``ARBURST = INCR``) in one burst, or in two INCR
bursts where it would cross a 4 KB boundary (AXI forbids a burst to cross
one): the first up to the boundary, the second from it, its address
wrapping modulo ``2^AXI_ADDR_W`` at the top of the address space. One burst
is outstanding at a time; the second AR is issued after the first burst's
last beat. ``RREADY`` rises in the cycle after the AR handshake (the first
cycle in which AXI allows an R beat).

AR attributes: ``ARID`` = 0, ``ARLOCK`` = 0 (normal), ``ARCACHE`` = ``0011``
(normal non-cacheable bufferable), ``ARPROT`` = ``000``, ``ARQOS`` = 0,
``ARREGION`` = 0.

``ARVALID``, the AR payload and ``RREADY`` come from registers. ``ARVALID``
holds with a stable payload until ``ARREADY``. ``RREADY`` is high from the
AR handshake of a burst until its last beat, so a zero-wait memory streams
with no bubbles; outside a burst ``RREADY`` is low.

Validation and rejection
------------------------

A fetch is rejected (``fetch_done`` with ``salvo_err``, shadow left invalid,
active table untouched) on any of:

=================================  ==========================================
cause                              detection
=================================  ==========================================
unaligned ``salvo_addr``           at the fetch's start; no AXI traffic
``RRESP`` other than OKAY          any beat, the last included. SLVERR and
                                   DECERR are errors; EXOKAY is illegal for a
                                   normal read and treated as one
early ``RLAST``                    ``RLAST`` on a beat before the burst's last
                                   expected beat; the burst ends there
late ``RLAST``                     no ``RLAST`` on the last expected beat: the
                                   beats that follow are accepted and dropped
                                   until ``RLAST``, or until 256 beats of the
                                   burst (the AXI4 maximum) have been taken,
                                   at which point the fetch gives up
reserved bit set                   any checked byte with bit 7, 6 or 5 set,
                                   muted entries included
select out of range                any checked byte with select >=
                                   ``N_INPUTS``, muted entries included
=================================  ==========================================

Every beat of a burst is accepted even after an error, and the beats that
were expected are still written to the (already invalid) shadow. After a burst
with any error (response, ``RLAST`` or a bad byte) the fetch ends; a second
(4 KB split) burst is not issued. After giving up at 256 beats ``RREADY`` is
low; beats the slave still sends are its protocol violation.

Rejection causes
----------------

With ``fetch_done`` and ``salvo_err``, ``salvo_err_cause`` says why the salvo
was rejected and ``salvo_err_output`` where; both are 0 in every other cycle,
and both come from registers. The values are the package's
``salvo_err_cause_e``:

=====  ========================  ===============================  ==========================
value  name                      cause                            ``salvo_err_output``
=====  ========================  ===============================  ==========================
0      ``ERR_NONE``              no rejection                     0
1      ``ERR_UNALIGNED``         unaligned ``salvo_addr``         0
2      ``ERR_SLVERR``            ``RRESP`` = SLVERR               first output of the beat
3      ``ERR_DECERR``            ``RRESP`` = DECERR               first output of the beat
4      ``ERR_EXOKAY``            ``RRESP`` = EXOKAY               first output of the beat
5      ``ERR_EARLY_RLAST``       ``RLAST`` before the burst's     first output of the beat
                                 last expected beat
6      ``ERR_LATE_RLAST``        no ``RLAST`` on the last         first output of the last
                                 expected beat; the dropped       expected beat
                                 beats ended with ``RLAST``
7      ``ERR_LATE_RLAST_LIMIT``  as 6, but no ``RLAST`` within    first output of the last
                                 the burst's 256 beats: given up  expected beat
8      ``ERR_RESERVED_BIT``      a checked byte with bit 7, 6 or  the byte's output
                                 5 set
9      ``ERR_SELECT_RANGE``      a checked byte with select >=    the byte's output
                                 ``N_INPUTS``
=====  ========================  ===============================  ==========================

The first output of a beat is ``beat * BPB``, beat counted from the start of
the salvo across both bursts of a 4 KB split. The first error in time wins: an
error on one beat beats any error on a later beat (so an error in the first
burst of a split, which ends the fetch, always wins). Within one beat the
order is: the response, then ``RLAST`` (early or missing), then the bytes,
lowest lane first, and within one byte a reserved bit before the select.
Beats dropped after a missing ``RLAST`` are later than the beat that found it:
their responses are not reported. ``ERR_LATE_RLAST_LIMIT`` replaces
``ERR_LATE_RLAST`` only when the missing ``RLAST`` was the winning error. An
``RLAST`` on the 256th beat of the burst itself still ends it as
``ERR_LATE_RLAST``. A byte with a reserved bit set counts once, as
``ERR_RESERVED_BIT``, whatever its select.

Shadow validity
---------------

A fetch *starts* on the clock after it is accepted, or, when a take is still
pending for the current shadow, on the clock after that take is applied. At
its start the shadow is invalidated (``invalidate`` is asserted in the
start cycle, so ``shadow_valid`` is low from the next), whatever the
outcome. Entries are written as beats arrive. ``shadow_valid`` rises in the
same cycle as ``fetch_done`` only for an accepted salvo; after a rejected
fetch it stays low until the next accepted one.

Fetch time
----------

With no take pending, ``fetch_done`` follows the clock that samples ``fetch``
by at most 20 clocks for a 16-output salvo on a 32-bit bus (four beats, one
burst) against a zero-wait memory. ``make test`` measures it against
cocotbext-axi's AxiRam.

Take and fetch ordering
=======================

Commands execute in the order they are given. A fetch is *accepted* on a clock
that samples ``fetch`` = 1 while ``fetch_busy`` is low. *In a fetch* means from
the clock that accepts it through the clock of its ``fetch_done``.
``fetch_busy`` is high from the clock after acceptance through the
``fetch_done`` clock.

A take is *pending* when it waits for a tick to apply the current shadow, and
*held* when it waits for a fetch to end. A pending take is applied on the
first tick sampled on a later clock than the one that made it pending.

=====================================  ======================================
case                                   behaviour
=====================================  ======================================
take, not in a fetch, shadow valid     pending
take, not in a fetch, shadow invalid   ignored: no pulse, no flag
take on the same clock as a tick       pending; applied on the next tick, not
                                       this one
take on the clock a pending take is    merged into it (same shadow); one
applied, not in a fetch                ``take_done``
take in a fetch (its accepting clock   held; after an accepted salvo it
and its ``fetch_done`` clock           becomes pending on the ``fetch_done``
included)                              clock and applies on the first tick
                                       after it, with ``take_late``; after a
                                       rejected salvo it is dropped
fetch while a take is pending          accepted (``fetch_busy``); it starts
                                       after the pending take has been
                                       applied, so that take applies the
                                       shadow it was given
fetch while ``fetch_busy`` (its        ignored: no second AR, its
``fetch_done`` clock included)         ``salvo_addr`` never used, no pulse
take while a take for the same         merged into it; a take merged into
shadow is pending or held              a held take keeps ``take_late``
take in a fetch that waits for a       held for the new salvo; the pending
pending take                           take still applies the old shadow
                                       first (two takes outstanding)
=====================================  ======================================

A ``fetch`` on the clock after ``fetch_done`` finds ``fetch_busy`` low and is
accepted.

Applying a take: on the tick edge the whole shadow is copied to the active
table, ``ss_xfade_ctrl`` starts the ramps of the changed outputs at that edge,
and ``take_done`` pulses in the next cycle, with ``take_late`` if the take had
been held. Every changed output starts its ramp on the same sample, n+1, and
shows it on ``out_pcm`` in the same cycle.

Pulses, as seen on the ports (cycle k is the cycle in which the event's
registers are first visible):

============================  ===============================================
event                         outputs
============================  ===============================================
fetch accepted at edge E      ``fetch_busy`` high from the cycle after E
fetch starts                  ``shadow_valid`` low from the cycle after the
                              start clock; AR follows
fetch ends, accepted          ``fetch_done``, ``shadow_valid`` high; cycle
                              k+1 ``fetch_busy`` low
fetch ends, rejected          ``fetch_done`` and ``salvo_err``;
                              ``shadow_valid`` stays low
take applied at tick edge T   ``take_done`` (and ``take_late``) in the cycle
                              after T; sample n of that tick is still mixed
                              with the old weights; the first changed
                              sample, n+1, is on ``out_pcm`` with the next
                              tick's ``out_tick``, two clocks after that
                              tick's cycle
============================  ===============================================

Reset
=====

``rst_n`` is synchronous and active low, and may be asserted at any time,
mid-fetch or with a take held. During and after reset: no fetch in progress,
no take pending or held, the shadow invalid, the active table all muted,
every output's crossfade in its reset state, ``out_pcm`` = 0 and every status
output low. An AXI burst interrupted by reset is abandoned: the memory must be
reset with the block. Datapath registers (R1) are not reset; they are loaded
at the first tick and reach ``out_pcm`` only through the out register, which
is reset and loads only after a tick seen out of reset.

Internal interfaces
===================

Each is a SystemVerilog interface with modports, one per file. Strobes are
one-clock pulses; the receiver acts at the end of the cycle in which it sees
them.

``ss_fetch_ctrl_if`` (take control to fetch):

========  =========  =====================================================
signal    driver     meaning
========  =========  =====================================================
accept    take ctrl  the fetch on this clock is accepted; the fetch unit
                     samples ``salvo_addr`` (combinational strobe)
start     take ctrl  begin the fetch now (registered strobe)
done      fetch      the fetch ended (registered; drives ``fetch_done``)
err       fetch      with ``done``: rejected (registered; ``salvo_err``)
========  =========  =====================================================

``ss_entry_wr_if`` (fetch to tables):

==========  ======================================================
signal      meaning
==========  ======================================================
invalidate  strobe at the fetch's start: clear ``shadow_valid``
wr_en       write the entries of beat ``wr_beat``
wr_beat     beat index within the salvo, 0 .. BEATS-1
wr_entry    BPB entries, lane order; entries beyond ``N_OUTPUTS`` are
            ignored by the tables
validate    strobe: the salvo is accepted; set ``shadow_valid``
            (asserted with the last write, so that ``shadow_valid``
            rises with ``fetch_done``)
==========  ======================================================

``ss_commit_if`` (take control, tables and crossfade control):

============  =========  =================================================
signal        driver     meaning
============  =========  =================================================
commit        take ctrl  this tick edge applies the pending take
                         (``sample_tick`` and a pending take); read by
                         the tables
pending       take ctrl  a take is pending (a register): ``commit`` =
                         ``sample_tick`` and ``pending``; read by
                         crossfade control
shadow_valid  tables     level
shadow_entry  tables     the shadow table, ``N_OUTPUTS`` entries
active_entry  tables     the active table, ``N_OUTPUTS`` entries
============  =========  =================================================

The crossfade engine reads ``active_entry`` after the tick edge, when a take
applied at that edge has already changed it. ``xfade_active`` and, with
``L`` = 1, the codes loaded at the tick edge use the entry in force after the
edge, prepared from registers: ``shadow_entry[o]`` while ``pending``, else
``active_entry[o]``. The active table is what every output follows between
takes; at every tick edge the target codes repeat it, and the checkers assert
that the two agree.

``ss_mix_if`` (crossfade control to mix bank), per output o:

==================  =======================================================
signal              meaning
==================  =======================================================
code_target[o]      code of the target slot
code_other[o][m]    codes of the two other slots, lower slot number first
weight_other[o][m]  their weights, ``WEIGHT_W`` bits (0 when ``L`` = 1)
==================  =======================================================

All of them are registers, or combinations of registers, written by the
crossfade engine after a tick edge and settled from edge
``T + N_OUTPUTS + 2`` to the next tick edge (with ``L`` = 1: written at the
tick edge).

Assertions
==========

Checker modules, bound to the units (never instantiated by the RTL), hold the
concurrent assertions; Verilator runs them in every test (``--assert``).

* ``snap_select_checker``: out_pcm changes only one clock after a tick edge;
  out_tick is the tick delayed by two clocks; status pulses last one clock;
  ``salvo_err`` only with ``fetch_done``, ``take_late`` only with
  ``take_done``; ``salvo_err_cause`` and ``salvo_err_output`` 0 outside
  ``salvo_err`` and the cause legal with it; write channels idle; the
  integrator's protocol (tick spacing of 64 clocks or more, one-clock
  ``fetch`` and ``take`` pulses); a cover of ``fetch`` while ``fetch_busy``,
  which the block ignores; no X on outputs out of reset (AXI
  handshakes and write outputs always, the AR payload while ``ARVALID``);
  the write outputs 0 and the AR attributes of the AXI section.
* ``ss_salvo_fetch_checker``: ARVALID held with a stable payload until
  ARREADY; ARLEN, ARSIZE, ARBURST legal, no 4 KB crossing; one burst
  outstanding; RREADY only inside a burst; ``done`` one clock, ``err`` only
  with ``done``; no AR for an unaligned address; the cause and output index
  0 outside ``err`` and a reference of the first error in time from the
  beats seen.
* ``ss_salvo_tables_checker``: the active table changes only at a commit and
  then equals the shadow in every entry; ``shadow_valid`` rises only on
  ``validate``; shadow entries change only on ``wr_en``.
* ``ss_take_ctrl_checker``: ``commit`` only on a tick and only with a valid
  shadow; ``take_late`` only with ``take_done``; no fetch starts while a
  take is pending; ``start`` only after ``accept``; from ``take``,
  ``fetch``, the ticks and the fetch result, a reference of the ordering
  table: ``commit`` on exactly the ticks that find a take pending,
  ``take_done`` and ``take_late`` one clock later, ``fetch_busy`` rising
  only after an accepted fetch.
* ``ss_xfade_ctrl_checker``: on every clock the weights of every output sum
  to ``L``, no non-target weight reaches ``L`` and the ramp position stays in
  ``1 .. L``; the mix bus holds still from edge ``T + N_OUTPUTS + 2`` to the
  next tick edge; at every tick edge the target code equals the code of the
  active entry; for every output at every tick, the target choice
  (eviction included), a cut for a bypassed change and the weights of every
  ramp step against the ramp formula from the start weights.
* ``ss_mix_channel_checker``: the pre-shift sum lies in the range whose
  shift fits ``SAMPLE_W`` (no saturation is needed); R1 holds the value of
  the target code for the tick's ``in_pcm`` (with the package's ``sat_neg``)
  and both differences; R1 and the out register load only on their strobes.

Verilator simulates two-state values, so the X checks cannot fire in
``make test``; they are there for four-state simulators.

Verification
============

cocotb 2.1 on Verilator 5.052, cocotbext-axi's AxiRam as the memory, and a
fault-injecting AXI read slave of the testbench's own for bad responses and
stalls. A Python model written from this page (``tb/snap_select/ss_model.py``)
predicts the outputs, bit-exact for crossfade, rounding and saturation, and the
ordering of takes and fetches. Every test builds with ``--assert`` and with
random initial state (``--x-initial unique``, a fixed ``+verilator+seed``).

Parameter sets run by ``make test`` at the top level: the defaults;
``XFADE_LEN`` = 1, 2, 4 and 256; ``SAMPLE_W`` = 16 and 32 (also 32 with
``XFADE_LEN`` = 256); ``N_INPUTS`` = 2; ``N_OUTPUTS`` = 1; ``N_OUTPUTS`` = 32
on a 64-bit bus; ``N_OUTPUTS`` = 32 on a 32-bit bus with ``XFADE_LEN`` = 256
and ``AXI_ID_W`` = 8 (the widest selection and fetch); ``AXI_ADDR_W`` = 64
with ``AXI_ID_W`` = 8, ``N_INPUTS`` = 5 and ``N_OUTPUTS`` = 13 on a 64-bit
bus (a salvo at the top of the address space, its second burst wrapping to
address 0); two instances side by side (*More than 32 outputs* of the
integration guide) at the defaults. The unit tests add ``XFADE_LEN`` = 8,
``N_OUTPUTS`` = 3, 4, 5 and 13, ``N_INPUTS`` = 3 and 5, ``SAMPLE_W`` = 20,
``AXI_ADDR_W`` = 16 and ``AXI_ID_W`` = 4. The README lists which tests run at
which set.

Outside ``make test``: ``make formal`` proves take control's ordering
properties, the fetch unit's AXI master rules and crossfade control's
invariants (at ``N_OUTPUTS`` 1 and 2, ``L`` = 1, 4 and 8) with SymbiYosys;
``make gls`` simulates the synthesized netlist at the defaults in Icarus from
unknown values, with the top-level environment against the model, and the
routed netlist of the layout when ``GLS_NETLIST`` names it; ``make coverage``
measures line, branch and toggle coverage and the test plan's cover bins;
``make mutants`` runs the block's deliberate test bugs; ``make synth`` and
``make pnr`` synthesize and lay the block out on ASAP7 at 300 MHz. The README
gives their figures.
