=============================
snap-select integration guide
=============================

What an integrator needs to bring the block up. The specification
(``snap_select_spec.rst``) is the reference for every rule below.

Files and parameters
====================

``rtl/snap_select/snap_select.f`` lists the synthesizable sources in compile
order (package, interfaces, units, top). ``rtl/snap_select/snap_select_checkers.f``
adds the bound assertion checkers for simulation; synthesis never reads it.

Set the parameters on ``snap_select``; illegal values stop elaboration:

=============  =======  =====================
parameter      default  legal values
=============  =======  =====================
N_INPUTS       8        2 .. 8
N_OUTPUTS      16       1 .. 32
SAMPLE_W       24       16 .. 32
XFADE_LEN      64       1, 2, 4, .. 256
AXI_DATA_W     32       32, 64
AXI_ADDR_W     32       16 .. 64
AXI_ID_W       1        1 .. 8
=============  =======  =====================

Clock, reset and samples
========================

* One clock, ``clk``, for audio and AXI, at 300 MHz on ASAP7. ``make synth``
  synthesizes the block and times its setup paths at the slow corner before
  placement; ``make pnr`` lays it out (setup repaired at the slow corner and
  hold at the fast corner, both timed at both corners, input and output
  delays of 20 % of the period); the README
  gives the figures. ``sample_tick`` enables every R1 register and crossfade
  control (about 2,300 flip-flops at the defaults): the layout buffers it in
  a tree of 7 levels with over 2 ns of slack, so drive it from a register.
* ``rst_n`` is synchronous, active low; see *Reset* below.
* ``sample_tick`` is a one-clock pulse per sample, at least 64 clocks apart.
  ``in_pcm`` must be valid in the tick cycle; it is sampled at that edge and
  may change at any other time.
* ``out_pcm`` changes one clock after the tick edge and holds until the next
  sample: read it in the cycle where ``out_tick`` is high, or any later cycle
  before the next ``out_tick``. The latency from the tick cycle to the output
  is two clocks, on every output and during crossfades.

Reset
=====

``rst_n`` is synchronous and active low. One clock low is enough, and it may
come at any time, in the middle of a fetch or with a take held. It ends any
fetch (reset the AXI slave with the block: a burst cut by reset is abandoned),
drops pending and held takes, invalidates the shadow and mutes the active
table. During and after reset ``out_pcm`` is 0 and every status output is low;
a ``take`` is ignored until a fetch has completed. The first take fades the
outputs in from silence.

Salvo layout
============

A salvo is ``N_OUTPUTS`` bytes at a byte address aligned to the bus width
(4 bytes on a 32-bit bus, 8 on a 64-bit bus). Byte o drives output o:

=====  =====================================================
bits   meaning
=====  =====================================================
2:0    select: input index, must be below ``N_INPUTS``
3      mute: output held at 0
4      invert: saturating polarity invert
7:5    reserved, must be 0
=====  =====================================================

Byte o sits at ``salvo_addr + o`` (little-endian lanes). A byte with a
reserved bit set, or a select at or above ``N_INPUTS``, rejects the whole
salvo, muted or not. Bytes of the last beat beyond ``N_OUTPUTS`` are not read
for anything, so the salvo may be padded with any value.

A salvo that would cross a 4 KB boundary is read in two bursts; everything
else is one INCR burst of ``ceil(N_OUTPUTS / bytes per beat)`` beats.
The block issues ``ARCACHE`` = 0011, ``ARPROT`` = 000, ``ARID`` = 0,
``ARLOCK``, ``ARQOS`` and ``ARREGION`` = 0, and never writes (write channels
idle, ``BREADY`` low).

Fetch and take
==============

1. Pulse ``fetch`` for one clock with ``salvo_addr`` valid on that clock,
   while ``fetch_busy`` is low. A ``fetch`` while ``fetch_busy`` is high
   (the ``fetch_done`` clock included) is ignored: no AXI read, its address
   unused, no pulse.
2. Wait for ``fetch_done``. With ``salvo_err`` low, ``shadow_valid`` is now
   high; with ``salvo_err`` high the salvo was rejected and the active table
   is untouched. In that cycle ``salvo_err_cause`` says why and
   ``salvo_err_output`` where (the specification's *Rejection causes*):

   =====  ==========================  ==================================
   cause  meaning                     firmware's usual response
   =====  ==========================  ==================================
   1      unaligned ``salvo_addr``    fix the address; no AXI read was
                                      made
   2, 3   SLVERR, DECERR              memory or decode fault at the
                                      beat of output ``salvo_err_output``;
                                      retry, then report
   4      EXOKAY                      the slave is not AXI4-compliant
   5..7   early, late RLAST; 7: no    the slave or interconnect broke
          RLAST within 256 beats      the burst; report
   8, 9   reserved bit; select >=     the salvo in memory is bad at byte
          ``N_INPUTS``                ``salvo_err_output``; fix the data
   =====  ==========================  ==================================

   When several errors occur, the first one in time is reported.
3. Pulse ``take`` for one clock. At the next ``sample_tick`` (not one on the
   same clock as ``take``) the whole salvo becomes active and every changed
   output starts its crossfade on the same sample; ``take_done`` pulses one
   clock after that tick. The sample of that tick is still the old mix; the
   first changed sample appears with the next tick's ``out_tick``.

Against a zero-wait memory, a 16-output salvo on a 32-bit bus is read as four
beats in one burst and ``fetch_done`` is raised within 7 clocks of the clock
that samples ``fetch`` (6 when the memory gives the first beat in the cycle
after the AR handshake). The specification's limit is 20; ``make test``
measures it.

::

   clk           _|~|_|~|_|~|_|~|_ .. _|~|_|~|_|~|_ .. _|~|_|~|_|~|_|~|_
   fetch         _|~~~|___________ .. _____________ .. _________________
   fetch_busy    _____|~~~~~~~~~~~ .. ~~~~~|_______ .. _________________
   fetch_done    _________________ .. _|~~~|_______ .. _________________
   take          _________________ .. _|~~~|_______ .. _________________
   sample_tick   _________________ .. _____________ .. _|~~~|___________
   take_done     _________________ .. _____________ .. _____|~~~|_______
   take_late     _________________ .. _____________ .. _____|~~~|_______
   out_tick      _________________ .. _____________ .. _________|~~~|___

   A take on the fetch_done clock is held and applies at the next tick,
   with take_late.

A ``take`` may also be given during a fetch, for example on the clock after
``fetch``: it is held, and applied on the first tick after ``fetch_done`` with
``take_late``; if the salvo is rejected the held take is dropped and no
``take_done`` follows. A ``take`` with no valid shadow and no fetch running
is ignored.

A ``fetch`` given while a take is still pending is accepted, but its AXI read
waits until that take has been applied at the next tick, so the pending take
uses the salvo it was given. Each take is applied once; repeated takes of the
same shadow merge into one ``take_done``.

Crossfade arithmetic
====================

Each output mixes up to three sources with integer weights that sum to
``XFADE_LEN`` (L):

::

   y = (sum of value_k * c_k + L/2) >> log2(L)      arithmetic shift

On a change, every non-target weight falls linearly from its start value
``a`` as ``(a*(L-j) + L/2) >> log2(L)`` for sample j = 1 .. L after the take;
the new source takes the remainder. The mix never overflows, so no
saturation is applied after it. Invert is applied before the mix and
saturates the most negative sample to positive full scale. Mute is source
"silence" and fades like any other change.

A take that arrives mid-crossfade restarts a full-length ramp from the
current mix. Reversing to the previous source is exact. Only three takes
that each change the same output within one crossfade force an *eviction*:
the lightest of three live sources hands its weight to the heaviest, a step
of at most a third of the difference between those two sources, plus one
LSB of rounding. Avoid it by
spacing takes by ``XFADE_LEN`` samples.

``XFADE_LEN`` = 1 is a hard cut on the sample after the take.

Outputs that carry data rather than audio (compressed multichannel audio,
timecode, metadata) must never be crossfaded. Set their bits of
``xfade_bypass``: such an output switches with a clean cut on sample n+1, the
sample on which the other outputs of the same take start their ramps, mute and
unmute included. The bits are sampled at every tick; change them between
takes. An output whose bit is set while it is mid-ramp finishes that ramp,
and cuts from its next change on.

Status outputs
==============

``fetch_done``, ``salvo_err``, ``take_done`` and ``take_late`` are one-clock
pulses; ``fetch_busy``, ``shadow_valid`` and ``xfade_active`` are levels.
All come from registers and are 0 during and after reset.

Protocol obligations
====================

The bound checkers flag a violation of these in simulation; in hardware the
block stays safe (no hang, no corruption of a table by a rejected salvo), but
its behaviour is not specified beyond that.

* ``sample_tick``, ``fetch`` and ``take`` are one-clock pulses; ticks are at
  least 64 clocks apart. Crossfade control settles the weights of the next
  sample ``N_OUTPUTS`` + 2 clocks after a tick; a tick that comes earlier
  mixes some outputs with their old weights for one more sample (each
  output's weights stay consistent).
* The AXI slave obeys AXI4: it ends each burst with ``RLAST`` within 256
  beats and returns no data that was not requested. Beats that arrive while
  no burst is open are not accepted (``RREADY`` is low).

More than 32 outputs
====================

A router with more outputs than one instance carries (``N_OUTPUTS`` is at most
32) uses several instances side by side, and keeps them switching as one:

::

                 sample_tick, take (one of each, to every instance)
                       |                 |
         +-------------v--+      +-------v--------+
   AXI <-| snap_select #0 |      | snap_select #1 |-> AXI   (own master each,
         | salvo at A0    |      | salvo at A1    |          through the
         +----------------+      +----------------+          interconnect)
          shadow_valid #0 --+  +-- shadow_valid #1
                            AND ---> firmware may take

* One ``clk``, one ``rst_n``, one ``sample_tick`` and one ``take`` signal
  drive every instance. Each instance has its own salvo (its own address,
  ``N_OUTPUTS`` bytes of its own outputs) and its own ``fetch`` pulse; the
  fetches may run at the same time or one after another.
* Take only when every instance's ``shadow_valid`` is high and no instance's
  ``fetch_busy`` is. Every instance then finds the take pending and applies
  it on the same tick edge, so every output of every instance starts its ramp
  (or cut) on the same sample, and all ``take_done`` pulses come on the same
  clock.
* If one instance's fetch is rejected (``salvo_err``), do not take. Its
  shadow is invalid, so it would ignore the take while the others applied
  theirs: the router would switch half a salvo. Fetch the rejected salvo
  again (or give up the whole change) and take when every ``shadow_valid``
  is high again; until then every active table is untouched.
* ``take_late`` means that an instance held the take for a fetch of its own.
  Under the rule above it never rises. If it does, the take was given while
  that instance was fetching: the instances that were not fetching applied
  the take on the next tick and the fetching one on a later tick, so the
  salvo did not switch on one sample. Treat ``take_late`` from any instance
  of a cascade as a broken take.
* The bypass bits, the rejection causes and every other output are per
  instance.
