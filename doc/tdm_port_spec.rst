==========================
tdm-port specification
==========================

A TDM serial audio port for the consoles and routers that use snap-select: a
receiver, ``tdm_rx``, and a transmitter, ``tdm_tx``, two top modules that are
each usable alone. Both are slaves: the bit clock (BCLK) and the frame sync
(FSYNC) come from the system's audio clock master, and every pin is sampled in
the one 300 MHz system clock ``clk``. The frame format (slots per frame, slot
width, data delay, FSYNC and BCLK polarities) is chosen at run time, so one
port serves I2S, left-justified, DSP mode A and B and TDM of up to 32 slots.

The audio side uses snap-select's stream format: a packed vector, channel c at
``[c*SAMPLE_W +: SAMPLE_W]``, two's complement, with a one-clock strobe that
marks the cycle in which the whole vector is valid. ``tdm_rx``'s ``rx_pcm`` and
``rx_frame`` can drive snap-select's ``in_pcm`` and ``sample_tick``;
snap-select's ``out_pcm`` and ``out_tick`` can drive ``tdm_tx``'s ``tx_pcm``
and ``tx_load``.

.. contents::
   :local:
   :depth: 1

Overview
========

* **One clock.** BCLK, FSYNC and SDIN enter through the two-flop synchronizer
  wrapper (``rtl/common/sync_2ff.sv``), all three through the same instance so
  that they keep their relative timing, and are then handled as sampled data.
  There is no second clock domain, no clock built from logic and no path from
  a pin to a register's clock or reset. The price is a bounded BCLK rate:
  at most ``clk``/12, each phase at least 5 clocks (*Pin timing*).
* **Receiver.** ``tdm_rx`` shifts the slots in, and when a frame is complete
  loads all channels at once into ``rx_pcm`` and pulses ``rx_frame``:
  ``rx_pcm`` is coherent for a whole frame, never a mix of two. It checks the
  frame length at every FSYNC edge (``rx_sync_err``), reports a stable link
  (``rx_valid``), and outputs silence when BCLK stops (``rx_bclk_loss``).
* **Transmitter.** ``tdm_tx`` captures ``tx_pcm`` on ``tx_load`` into a
  holding register, moves it into the frame register at every frame start and
  shifts it out on SDOUT. It drives only the slots of its enable mask and gives
  ``sdout_en`` for the pad's output enable, so several transmitters can share
  one TDM line. A frame without a load is sent as zeros (``tx_underrun``); a
  second load within a frame replaces the first (``tx_overrun``).
* **Run-time format** on ``cfg_*`` ports, captured when the port is enabled.

Block diagram
=============

::

   tdm_rx                 bclk, fsync, sdin
                                |
   +----------------------------v--+
   | tdm_bclk_frontend             |  sync_2ff for BCLK, FSYNC and SDIN;
   | BCLK edge strobes, loss timer |  BCLK rise and fall; BCLK loss timer
   +---+------------------------+--+
       | tdm_bclk_if            | tdm_bclk_if (data: SDIN)
   +---v------------------+     |
   | tdm_framer           |<------- enable, cfg_slots, cfg_slot_width,
   | cfg, state, position |     |   cfg_delay, cfg_fsync_edge, cfg_sample_edge
   | frame end, errors    |-------> rx_sync_err, rx_bclk_loss, rx_cfg_err
   +---+------------------+     |
       | tdm_frame_if           |
   +---v------------------------v--+
   | tdm_rx_deframer               |--> rx_pcm, rx_frame
   | slot shift register, slot     |--> rx_valid
   | buffer, coherent rx_pcm load  |
   +-------------------------------+

   tdm_tx                 bclk, fsync
                                |
   +----------------------------v--+
   | tdm_bclk_frontend             |  sync_2ff for BCLK and FSYNC;
   | BCLK edge strobes, loss timer |  BCLK rise and fall; BCLK loss timer
   +---+---------------------------+
       | tdm_bclk_if
   +---v------------------+
   | tdm_framer           |<------- enable, cfg_slots, cfg_slot_width,
   | cfg, state, position |         cfg_delay, cfg_fsync_edge, cfg_sample_edge
   | launch, errors       |-------> tx_sync_err, tx_bclk_loss, tx_cfg_err
   +---+------------------+
       | tdm_frame_if
   +---v---------------------------+
   | tdm_tx_serializer             |<-- tx_pcm, tx_load, cfg_slot_en
   | holding and frame registers,  |--> sdout, sdout_en
   | slot mask                     |--> tx_active, tx_underrun, tx_overrun
   +-------------------------------+

==================  ==========================================================
unit                role
==================  ==========================================================
tdm_rx              receiver top level: flat ports, parameter checks, wiring
                    of front end, framer and deframer
tdm_tx              transmitter top level: flat ports, parameter checks,
                    wiring of front end, framer and serializer
tdm_port_pkg        cfg encodings, line indices, the BCLK loss timeout,
                    slot-width and cfg-legality functions
tdm_bclk_frontend   the synchronizer (``sync_2ff``) for BCLK and the lines
                    sampled with it (FSYNC, and SDIN in the receiver); BCLK
                    rising and falling edge strobes; the BCLK loss timer
tdm_framer          captures the format at enable and holds it; sampling and
                    launching edges; FSYNC active edge at sampling edges; the
                    bit position in the frame; frame end, sync error, BCLK
                    loss; the framer's status registers
tdm_rx_deframer     slot shift register, slot buffer with truncation and zero
                    fill, the coherent ``rx_pcm`` load, ``rx_frame``,
                    ``rx_valid``
tdm_tx_serializer   holding and frame registers, underrun and overrun, slot
                    mask, ``sdout`` and ``sdout_en``, ``tx_active``
tdm_bclk_if         interface: front end to framer and deframer
tdm_frame_if        interface: framer to deframer or serializer
tdm_*_checker       assertions, bound to each unit and to both tops
==================  ==========================================================

Both tops use the same front end and framer; the deframer belongs to
``tdm_rx`` and the serializer to ``tdm_tx``. Neither top instantiates the
other, and a system that needs both uses one of each, wired to the same BCLK
and FSYNC pins.

Parameters
==========

Both tops have the same two parameters:

=========  =======  ============  ============================================
parameter  default  legal values  effect
=========  =======  ============  ============================================
N_CH       8        1 .. 32       channels of ``rx_pcm`` / ``tx_pcm``; the
                                  most slots a frame may have
SAMPLE_W   24       16 .. 32      sample width, two's complement
=========  =======  ============  ============================================

An illegal value stops elaboration with ``$error`` naming the parameter and
its range (in every tool that reads a top: Verilator, slang, Yosys).

Derived values: ``SLOT_IDX_W = max(ceil(log2(N_CH)), 1)``, the width of a slot
index. Package constants used below: ``MAX_SLOT_W`` = 32 (the widest slot, in
BCLK periods), ``BCLK_LOSS_CLKS`` = 4096 (*BCLK loss*).

Ports
=====

All ports are synchronous to the rising edge of ``clk``, except ``bclk``,
``fsync`` and ``sdin``, which are asynchronous and enter through the
synchronizer. Every output comes straight from a register.

``tdm_rx``:

===============  ===  ===============  ========================================
port             dir  width            meaning
===============  ===  ===============  ========================================
clk              in   1                the one clock, 300 MHz
rst_n            in   1                synchronous reset, active low
bclk             in   1                bit clock from the clock master
                                       (asynchronous)
fsync            in   1                frame sync from the clock master
                                       (asynchronous)
sdin             in   1                serial data (asynchronous)
enable           in   1                level: run the port; the cfg is
                                       captured on the clock that samples it
                                       high while the port is off
cfg_slots        in   6                slots per frame, 1 .. N_CH
cfg_slot_width   in   2                slot width code (*Configuration*)
cfg_delay        in   1                data delay after the FSYNC edge, 0 or
                                       1 BCLK
cfg_fsync_edge   in   1                active FSYNC edge: 1 rising, 0 falling
cfg_sample_edge  in   1                BCLK edge that samples SDIN and FSYNC:
                                       1 rising, 0 falling
rx_pcm           out  N_CH*SAMPLE_W    channel c at ``[c*SAMPLE_W +:
                                       SAMPLE_W]``; loaded for all channels
                                       at once; 0 for channels at or beyond
                                       ``cfg_slots``
rx_frame         out  1                pulse, high in the first cycle that
                                       shows a new ``rx_pcm`` (a complete
                                       frame, or the silence frame of a BCLK
                                       loss)
rx_valid         out  1                level: two or more consecutive
                                       complete frames since enable, the last
                                       sync error or the last BCLK loss
rx_sync_err      out  1                pulse: sync error (*Framing*)
rx_bclk_loss     out  1                pulse: no BCLK edge for
                                       ``BCLK_LOSS_CLKS`` clocks
rx_cfg_err       out  1                level: the format captured at enable is
                                       illegal; the port stays idle
===============  ===  ===============  ========================================

``tdm_tx``:

===============  ===  ===============  ========================================
port             dir  width            meaning
===============  ===  ===============  ========================================
clk              in   1                the one clock, 300 MHz
rst_n            in   1                synchronous reset, active low
bclk             in   1                bit clock from the clock master
                                       (asynchronous)
fsync            in   1                frame sync from the clock master
                                       (asynchronous)
enable           in   1                level: run the port (as for tdm_rx)
cfg_slots        in   6                slots per frame, 1 .. N_CH
cfg_slot_width   in   2                slot width code
cfg_delay        in   1                data delay, 0 or 1 BCLK
cfg_fsync_edge   in   1                active FSYNC edge: 1 rising, 0 falling
cfg_sample_edge  in   1                BCLK edge on which the receivers of
                                       the line sample (1 rising, 0 falling);
                                       the transmitter launches on the other
cfg_slot_en      in   N_CH             bit s: drive slot s; bits at or beyond
                                       ``cfg_slots`` are ignored
tx_pcm           in   N_CH*SAMPLE_W    channel c at ``[c*SAMPLE_W +:
                                       SAMPLE_W]``, sampled with ``tx_load``
tx_load          in   1                one-clock strobe: capture ``tx_pcm``
                                       into the holding register
sdout            out  1                serial data to the pad; 0 whenever
                                       ``sdout_en`` is low
sdout_en         out  1                pad output enable, high in the bits of
                                       enabled slots
tx_active        out  1                level: a frame is being shifted out
tx_underrun      out  1                pulse: a frame started with no load
                                       since the previous frame start; it is
                                       sent as zeros
tx_overrun       out  1                pulse: a second load within one frame;
                                       the later one wins
tx_sync_err      out  1                pulse: sync error (*Framing*)
tx_bclk_loss     out  1                pulse: no BCLK edge for
                                       ``BCLK_LOSS_CLKS`` clocks
tx_cfg_err       out  1                level: the format captured at enable is
                                       illegal; the port stays idle
===============  ===  ===============  ========================================

Configuration
=============

The ``cfg_*`` inputs are captured on the clock edge that samples ``enable``
= 1 while the port is off (the *enable edge*). While the port stays enabled
the captured values hold; a change of a ``cfg_*`` input while enabled takes
effect at the next enable. ``tdm_tx`` captures ``cfg_slot_en`` at the same
edge.

===================  ========  ====================================================
input                value     meaning
===================  ========  ====================================================
``cfg_slots``        1..N_CH   slots per frame ``S``: the number of slots in the
                               clock master's frame (not a selection: a port on a
                               TDM8 line needs ``cfg_slots`` = 8)
``cfg_slot_width``   0         slot width ``W`` = 16 BCLK periods
\                    1         ``W`` = 24
\                    2         ``W`` = 32
\                    3         illegal
``cfg_delay``        0         the first bit of the frame is sampled at the FSYNC
                               edge (left-justified, DSP mode B)
\                    1         the first bit is sampled one BCLK after the FSYNC
                               edge (I2S, DSP mode A)
``cfg_fsync_edge``   1         FSYNC going from 0 to 1 marks the frame
\                    0         FSYNC going from 1 to 0 marks the frame (I2S)
``cfg_sample_edge``  1         SDIN and FSYNC are sampled on BCLK rising edges;
                               a transmitter launches on falling edges
\                    0         sampled on falling edges, launched on rising edges
===================  ========  ====================================================

The package names the codes: ``SLOT_W16`` = 0, ``SLOT_W24`` = 1, ``SLOT_W32``
= 2 (``slot_width_e``) and ``EDGE_FALLING`` = 0, ``EDGE_RISING`` = 1.

**Illegal format.** ``cfg_slots`` = 0, ``cfg_slots`` > ``N_CH`` or
``cfg_slot_width`` = 3 at the enable edge: the port refuses to start. From the
enable edge until the edge that samples ``enable`` = 0, ``rx_cfg_err``
(``tx_cfg_err``) is high and the port is idle: no framing, no pulses, no BCLK
loss timer, ``rx_pcm`` = 0, ``rx_valid`` = 0, ``sdout`` = ``sdout_en`` = 0,
``tx_load`` ignored. Correct the cfg, drop ``enable`` and raise it again.
Every other combination is legal; the frame length ``F = S * W`` is then 16
to 1024 BCLK periods.

Frame format
============

Definitions
-----------

* A **sampling edge** is a BCLK edge of the polarity ``cfg_sample_edge``; the
  receiver samples SDIN and FSYNC there, and every receiver on the line does
  the same. A **launching edge** is a BCLK edge of the other polarity; the
  transmitter changes SDOUT there, half a BCLK period before the receivers
  sample it. FSYNC and SDIN are also expected to change at launching edges.
* An **FSYNC edge** is seen at a sampling edge whose FSYNC sample differs from
  the sample of the previous sampling edge, in the direction
  ``cfg_fsync_edge``. FSYNC is looked at only at sampling edges, so its width
  does not matter: any FSYNC whose two levels each last at least one BCLK
  period works (a one-BCLK pulse, a 50 % word clock, anything between).
* The sampling edges of a frame are counted from its FSYNC edge, which is
  ``n = 0``. The frame has ``F = S * W`` bits; the next FSYNC edge is due at
  ``n = F``.
* Bit ``b`` (0 .. F-1) of the frame is sampled at ``n = b + cfg_delay``. So
  with delay 0 the bits are at ``n = 0 .. F-1``; with delay 1 at ``n = 1 ..
  F``, and the last bit of a frame is sampled at the FSYNC edge that starts the
  next one.
* Bit ``b`` is bit ``i = b mod W`` of slot ``s = b / W``, with ``i`` = 0 the
  most significant (MSB first). The pair ``(s, i)`` is the bit's *position*.
  Slot ``s`` carries channel ``s``.

Sample alignment
----------------

Samples are MSB-aligned in their slots:

* ``W >= SAMPLE_W``: the receiver keeps the slot's first ``SAMPLE_W`` bits
  (``i`` = 0 .. SAMPLE_W-1) and drops the low ``W - SAMPLE_W`` bits
  (truncation, as serial ports usually do); the transmitter sends the sample in
  the first ``SAMPLE_W`` bits and zeros in the rest.
* ``W < SAMPLE_W``: the receiver puts the ``W`` bits in the top of the sample
  and fills the low ``SAMPLE_W - W`` bits with zeros; the transmitter sends the
  sample's top ``W`` bits and drops the rest.

In both directions, bit ``i`` of a slot is sample bit ``SAMPLE_W-1-i`` for
``i < SAMPLE_W``. Examples at ``SAMPLE_W`` = 24: a 32-bit slot
``0x12345678`` is received as ``0x123456``; a 16-bit slot ``0xABCD`` as
``0xABCD00``.

Common formats
--------------

===================  =========  ==============  =========  ==============  ===============
format               cfg_slots  cfg_slot_width  cfg_delay  cfg_fsync_edge  cfg_sample_edge
===================  =========  ==============  =========  ==============  ===============
I2S                  2          any (W)         1          0 (falling)     1 (rising)
left-justified       2          any             0          1 (rising)      1 (rising)
DSP mode A           1 .. N_CH  any             1          1 (rising)      1 (rising)
DSP mode B           1 .. N_CH  any             0          1 (rising)      1 (rising)
TDM8 (8 x 32 bit)    8          2 (32)          1          1 (rising)      1 (rising)
===================  =========  ==============  =========  ==============  ===============

In I2S slot 0 is the left channel (word select low) and slot 1 the right. In
left-justified, slot 0 (left) is the half of the frame with FSYNC high. TDM
devices differ in their FSYNC polarity, delay and BCLK edge; TDM with a delay
of 0 is DSP mode B with more slots. Set each ``cfg_*`` from the device's data
sheet; a port whose BCLK is inverted on the board sets the other
``cfg_sample_edge``.

Timing diagrams
---------------

BCLK level diagrams, one BCLK period per six characters, sampling on rising
edges (``^``), launching on falling edges (``|``). ``s.i`` is the bit at
position ``(s, i)``; ``F`` marks the sampling edge with the FSYNC edge
(``n = 0`` of the new frame, ``n = F`` of the old one), where the old frame is
complete. The SDIN row is also the SDOUT of a transmitter set to the same
format.

I2S, 24-bit slots (``W`` = 24, ``cfg_delay`` = 1, FSYNC = word select,
falling edge active)::

   BCLK    ___~~~___~~~___~~~___~~~___~~~___~~~ .. ___~~~___~~~___~~~___~~~ .. ___~~~___~~~___~~~
   FSYNC   ~~~~~~~~~~~~|_______________________ .. ______|~~~~~~~~~~~~~~~~~ .. ~~~~~~|___________
   SDIN    |1.21 |1.22 |1.23 |0.0  |0.1  |0.2   .. |0.22 |0.23 |1.0  |1.1   .. |1.22 |1.23 |0.0
              ^     ^     F     ^     ^     ^   ..    ^     ^     ^     ^   ..    ^     F     ^

Word select falls one BCLK before the left MSB; the bit sampled at ``F`` is
the right channel's LSB (1.23) of the frame that ends there. The rising edge of
word select in the middle of the frame is not an active edge and is ignored.

Left-justified, 24-bit slots (``cfg_delay`` = 0, rising edge active)::

   BCLK    ___~~~___~~~___~~~___~~~___~~~___~~~ .. ___~~~___~~~___~~~ .. ___~~~___~~~
   FSYNC   __________________|~~~~~~~~~~~~~~~~~ .. ~~~~~~|___________ .. ______|~~~~~
   SDIN    |1.21 |1.22 |1.23 |0.0  |0.1  |0.2   .. |0.23 |1.0  |1.1   .. |1.23 |0.0
              ^     ^     ^     F     ^     ^   ..    ^     ^     ^   ..    ^     F

The left MSB (0.0) is sampled at the FSYNC edge itself; the frame that ended
with 1.23 is complete at the next ``F``, one BCLK after its last bit.

DSP mode A, two 16-bit slots (``cfg_delay`` = 1, a one-BCLK FSYNC pulse)::

   BCLK    ___~~~___~~~___~~~___~~~ .. ___~~~___~~~ .. ___~~~___~~~___~~~
   FSYNC   ______|~~~~~|___________ .. ____________ .. ______|~~~~~|_____
   SDIN    |1.14 |1.15 |0.0  |0.1   .. |0.15 |1.0   .. |1.14 |1.15 |0.0
              ^     F     ^     ^   ..    ^     ^   ..    ^     F     ^

DSP mode B, two 16-bit slots (``cfg_delay`` = 0)::

   BCLK    ___~~~___~~~___~~~___~~~___~~~ .. ___~~~___~~~ .. ___~~~___~~~___~~~
   FSYNC   __________________|~~~~~|_____ .. ____________ .. ______|~~~~~|_____
   SDIN    |1.13 |1.14 |1.15 |0.0  |0.1   .. |0.15 |1.0   .. |1.15 |0.0  |0.1
              ^     ^     ^     F     ^   ..    ^     ^   ..    ^     F     ^

TDM8, eight 32-bit slots (``cfg_delay`` = 1, FSYNC rising, a one-BCLK pulse;
``F`` = 256)::

   BCLK    ___~~~___~~~___~~~___~~~ .. ___~~~___~~~ .. ___~~~___~~~ .. ___~~~___~~~___~~~
   FSYNC   ______|~~~~~|___________ .. ____________ .. ____________ .. ______|~~~~~|_____
   SDIN    |7.30 |7.31 |0.0  |0.1   .. |0.31 |1.0   .. |6.31 |7.0   .. |7.30 |7.31 |0.0
              ^     F     ^     ^   ..    ^     ^   ..    ^     ^   ..    ^     F     ^

With ``cfg_sample_edge`` = 0 the same diagrams hold with BCLK inverted.

Pin timing
==========

The pins are oversampled by ``clk``; what follows is the timing at the pins
that this gives. ``T`` is the clock period (3.333 ns at 300 MHz).

The capture edge
----------------

For a BCLK edge at the pin at time ``t``, the *capture edge* ``C`` is the
``clk`` edge at which the synchronizer's first flip-flop takes the new BCLK
level: the first clock edge after ``t``, or the second one if that flip-flop
went metastable and resolved to the old level. So ``0 < C - t <= 2T`` (``<=
T`` without metastability; in a simulation, always the first clock edge after
the pin change). The same flip-flop rank takes FSYNC and SDIN at every edge,
so the FSYNC and SDIN values that belong to a BCLK edge are the ones at the
pins at ``C``.

From ``C`` on, everything is counted in clocks::

   clock edge     C-1  C    C+1  C+2  C+3  C+4
                  |    |    |    |    |    |
   BCLK pin       __/~~~~~~~~~~~~~~~~~~~~~~~~~~~   a sampling edge at the pin
   SDIN pin       ===========X=====  must hold the bit until C
   first rank     _____/~~~~~~~~~~~~~~~~~~~~~~~~   takes BCLK, FSYNC and SDIN at C
   sync_out       __________/~~~~~~~~~~~~~~~~~~~   shows them from C+1
   previous       _______________/~~~~~~~~~~~~~~   sync_out one clock later
   edge strobe    __________/~~~~\______________   the *edge cycle*, C+1 to C+2
   position, shift register, slot buffer, status pulses: updated at C+2
   rx_pcm, rx_frame (frame complete):               updated at C+3
   sdout, sdout_en (launching edge):                updated at C+2

The *edge cycle* of a BCLK edge is the cycle from ``C+1`` to ``C+2``, in which
the front end's edge strobe is high. Everything that edge causes is registered
at ``C+2`` (shown from the cycle after it), except ``rx_pcm`` and
``rx_frame``, registered at ``C+3``.

SDIN and FSYNC sampling window
------------------------------

The receiver samples SDIN and FSYNC at the capture edge ``C`` of the sampling
BCLK edge: between 0 and 2 clocks after that edge (0 to 1 without
metastability). At the pins, SDIN and FSYNC must therefore be stable from the
sampling BCLK edge to 2 clocks after it (6.7 ns at 300 MHz), widened by the
skew between the BCLK path and the SDIN or FSYNC path to the synchronizer and
by the flip-flop's setup and hold time. No setup before the BCLK edge is
needed beyond that skew. A device that changes SDIN and FSYNC on the launching
edge holds them for a whole phase, at least 5 clocks, after the sampling edge:
3 clocks of margin.

SDOUT launch delay
------------------

The transmitter's ``sdout`` and ``sdout_en`` registers load at ``C+2`` of the
launching BCLK edge: SDOUT changes 2 to 4 clocks after the launching edge at
the pin (2 to 3 without metastability), plus the clock-to-output and pad
delay ``t_out``. A receiver that samples at the next edge, one phase ``P``
later, sees the new bit settled ``P - 4T - t_out`` before its sampling edge
(worst case): ``T - t_out`` at the minimum phase of 5 clocks, ``2T - t_out``
(6.7 ns less ``t_out``) at ``clk``/12 with an even duty cycle. The old bit
holds at least 2 clocks after the launching edge, so the receivers' hold is
met by a whole phase plus 2 clocks.

BCLK and FSYNC limits
---------------------

* BCLK period at least 12 clocks (``clk``/12: 25 MHz at 300 MHz; enough for
  TDM16 x 32 bits at 48 kHz, 24.576 MHz, and TDM8 x 32 at 96 kHz), each phase
  at least 5 clocks. A phase of 5 clocks is what keeps SDOUT, which changes up
  to 4 clocks after the launching edge, settled a clock before the next
  sampling edge; the edge strobes need only 2.
* Each phase at most ``BCLK_LOSS_CLKS`` = 4096 clocks (13.65 us at
  300 MHz), or the port reports a BCLK loss (*BCLK loss*: edge cycles 4096
  clocks apart give none, 4097 apart give one; with the synchronizer's
  one-clock uncertainty, phases up to 4095 clocks are always safe): BCLK at least about 37 kHz at an
  even duty cycle. The slowest common format, one 16-bit slot at 8 kHz
  (128 kHz), has phases of 1172 clocks.
* FSYNC: each level at least one BCLK period; the active edges exactly ``F``
  sampling edges apart.

Framing
=======

The framer works on the sampling edges of the edge cycles, in these states:

==========  ====================================================================
state       meaning
==========  ====================================================================
OFF         ``enable`` low (and in reset)
CFG_ERR     enabled with an illegal format; idle until ``enable`` falls
WAIT        running; the next sampling edge only records the FSYNC level, so
            that an FSYNC edge is always judged from two real samples
HUNT        running; waiting for the first FSYNC edge
RUN         running and framed: the position of every sampled bit is known
==========  ====================================================================

*Running* means WAIT, HUNT or RUN. At the enable edge the framer captures the
cfg and enters WAIT (or CFG_ERR); at an edge that samples ``enable`` = 0 it
enters OFF from any state. While running, at every sampling edge, the framer
records the FSYNC sample and acts:

=======  ==============================  ======================================
state    sampling edge                   action
=======  ==============================  ======================================
WAIT     any                             to HUNT
HUNT     FSYNC edge                      to RUN; this edge is ``n = 0``
HUNT     no FSYNC edge                   none
RUN      FSYNC edge at ``n = F``         **frame complete**; this edge is
                                         ``n = 0`` of the next frame
RUN      FSYNC edge at ``0 < n < F``     **sync error** (early FSYNC): the
                                         partial frame is discarded; counting
                                         restarts, this edge is ``n = 0``
RUN      no FSYNC edge at ``n = F``      **sync error** (missing FSYNC): the
                                         frame is discarded; to HUNT
RUN      no FSYNC edge, ``n < F``        next bit
=======  ==============================  ======================================

So an FSYNC edge at any count other than ``F`` is a sync error, reported once:
an early one at the edge itself, a late one at ``n = F`` where it was due (as
a missing FSYNC); the late edge then starts a new frame from HUNT without a
second error. A sync error pulses ``rx_sync_err`` (``tx_sync_err``) for one
clock, registered at ``C+2`` of the sampling edge. The first frame after
enable, after a missing FSYNC and after a BCLK loss starts at the first FSYNC
edge of HUNT and is a whole frame.

In RUN the framer holds the position of the bit sampled at the last sampling
edge. With delay 1 the position at an FSYNC edge (``n = 0``) is the last one,
``(S-1, W-1)``; with delay 0 it is ``(0, 0)``. At each following sampling edge
the position steps ``i`` from 0 to ``W-1``, then to the next slot, and from
``(S-1, W-1)`` to ``(0, 0)``.

BCLK loss
---------

The front end counts the clocks since the last edge cycle of either BCLK
edge. When ``BCLK_LOSS_CLKS`` = 4096 consecutive clocks pass without an edge
cycle while the port is running (the last edge cycle is clock 0; at the
enable edge the count starts from 0 as well, so the first running cycle is
clock 1), the port declares a BCLK loss at the end of clock 4096:
``rx_bclk_loss`` (``tx_bclk_loss``) pulses in the next cycle, the framer goes
to WAIT, the receiver outputs silence and the transmitter releases the line.
A loss is declared once per absence; the next BCLK edge re-arms the count.

4096 clocks is longer than three phases of the slowest common format (1172
clocks, above) and shorter than a 48 kHz sample period (6250 clocks): a lost
port goes silent 4096 clocks (13.65 us) after its last BCLK edge, up to a
frame period plus 4096 clocks after its last complete frame, so a reader at
the frame rate may read the last complete frame once more before the silence
frame at 48 kHz and below, up to twice more at 88.2 and 96 kHz and three
times more at 176.4 and 192 kHz.

Receiver
========

Shifting in
-----------

At every sampling edge the bit on SDIN enters a slot shift register that
keeps the last 31 bits. At the sampling edge that takes the last bit of a slot
(position ``(s, W-1)`` in RUN), that bit and the ``W-1`` before it are aligned
(*Sample alignment*) and written into entry ``s`` of the slot buffer, at
``C+2``.

Frame completion
----------------

A frame is **complete at the FSYNC edge at n = F** that ends it: the frame
length is then confirmed by both of its FSYNC edges. With delay 1 the frame's
last bit arrives at that same sampling edge; with delay 0 one BCLK earlier.
One clock after the slot buffer's last write, at ``C+3`` of that sampling
edge, ``rx_pcm`` loads all channels at once, ``rx_pcm[c] = buffer[c]`` for
``c < S`` and 0 for ``c >= S``, and ``rx_frame`` is high in the cycle after
``C+3``. So ``rx_frame`` rises 3 clocks after the capture edge, 3 to 5 clocks
(at most 16.7 ns) after the frame's last FSYNC edge at the pin.

``rx_pcm`` holds until the next ``rx_frame`` (or until the port stops or is
reset): every ``sample_tick`` of a downstream block reads one whole frame. A
frame that ends in a sync error is never loaded; ``rx_pcm`` keeps the last
complete frame.

``rx_valid``
------------

``rx_valid`` rises together with the ``rx_frame`` of the second consecutive
complete frame after enable, after a sync error or after a BCLK loss. It falls
at ``C+2`` of a sampling edge with a sync error (the same cycle as
``rx_sync_err``), with a BCLK loss (the same cycle as ``rx_bclk_loss``), and
one clock after the port stops. The first complete frame after any of these
is loaded and pulses ``rx_frame`` while ``rx_valid`` is still low.

Silence at a BCLK loss
----------------------

At a BCLK loss ``rx_pcm`` loads zeros and ``rx_frame`` pulses, in the same
cycle as ``rx_bclk_loss``: a *silence frame*. So a lost port outputs silence,
not a stuck sample, both to a block that reads ``rx_pcm`` on its own ticks and
to a block ticked by ``rx_frame`` (which reads the zeros once and then gets no
more ticks until frames return). ``rx_frame`` pulses at every BCLK loss, also
when ``rx_pcm`` is already 0 (a port enabled without BCLK).

``rx_frame`` therefore marks exactly the cycles in which ``rx_pcm`` may show a
new value, with two exceptions that show 0 without a pulse: reset and the
clock after the port stops.

Transmitter
===========

Holding and frame registers
---------------------------

``tx_load`` captures ``tx_pcm`` into the holding register on every clock that
samples it high while the port is running; the holding register is *full*
from then until the next frame start. At the port's start (the enable edge) it
is empty, and loads while the port is not running are ignored.

The **frame start** is the sampling edge at which the position becomes the
frame's last bit, ``(S-1, W-1)``, in RUN: the receivers take the last bit of
the current frame, and the transmitter's next launching edge sends the first
bit of the next frame. With delay 1 this is the FSYNC edge (the first one of
HUNT included); with delay 0 it is the sampling edge one BCLK before the FSYNC
edge, predicted by the count. At ``C+2`` of the frame start the frame register
takes:

================================================  ======================  ================
loads since the previous frame start              frame register          pulse
================================================  ======================  ================
none                                              all zeros               ``tx_underrun``
one, before the frame start's clock               the holding register    none
one, on the frame start's clock (edge ``C+2``)    that clock's            none
                                                  ``tx_pcm``
one before, and one on the frame start's clock    that clock's            ``tx_overrun``
                                                  ``tx_pcm``
================================================  ======================  ================

and the holding register is empty again. A load while the holding register is
already full replaces its content (the later wins) and pulses
``tx_overrun`` in the next cycle. The first frame start after enable counts
the loads since enable. Sync errors and BCLK losses leave the holding register
as it is: loads go on being taken while the port waits for frames (a second
one pulses ``tx_overrun``), and the next frame start takes the latest.

Launching
---------

At each launching edge the transmitter sends the bit the receivers will sample
at the next sampling edge, position ``(s, i)`` = the step after the framer's
current position, registering ``sdout`` and ``sdout_en`` at ``C+2`` of the
launching edge:

* In RUN, at the position ``(0, 0)``: the frame's first bit; the transmitter
  is now *active* (``tx_active`` rises).
* In RUN while active, at any other position: the next bit.
* Otherwise (not framed, or not yet active after a sync error or at the
  start): ``sdout`` = ``sdout_en`` = 0 and ``tx_active`` low.

For a sent bit, ``sdout_en = cfg_slot_en[s]`` and ``sdout`` = sample bit
``SAMPLE_W-1-i`` of channel ``s`` of the frame register when
``cfg_slot_en[s]`` is set and ``i < SAMPLE_W``, else 0. So the transmitter
drives only the bits of its enabled slots, drives 0 in the bits of an
enabled slot beyond ``SAMPLE_W``, and leaves the line (``sdout_en`` low,
``sdout`` 0) in every other slot. An underrun frame drives zeros in the
enabled slots.

A sync error clears ``tx_active`` at ``C+2`` of its sampling edge; the bit
already on SDOUT stays until the next launching edge. With delay 1 the early
FSYNC edge is also a frame start and the next launching edge begins a new
frame at once; with delay 0 the transmitter stays off the line until the next
frame start, one frame later.

``sdout`` and ``sdout_en`` change only at ``C+2`` of a launching edge, except
that they fall to 0 at a BCLK loss (the cycle of ``tx_bclk_loss``), one clock
after the port stops, and in reset; ``tx_active`` falls with them.

Reset and enable
================

``rst_n`` is synchronous and active low and may come at any time, mid-frame
included. During and after reset the port is OFF, every status output and
``rx_pcm``, ``rx_frame``, ``sdout`` and ``sdout_en`` are 0, the holding
register is empty and the synchronizer holds 0. The frame in progress is lost.
If ``enable`` is high when reset ends, the first clock edge with ``rst_n``
high is the enable edge. The synchronizer's reset level may show one BCLK edge
two clocks after reset; it falls into WAIT and does nothing.

``enable`` is sampled at every clock edge.

* **Enable edge** (``enable`` = 1 while OFF), edge ``x``: the cfg is captured;
  the framer is in WAIT (or CFG_ERR) from ``x``; the BCLK loss count starts.
  The first sampling edge records FSYNC, the next FSYNC edge starts the first
  frame; the receiver's first ``rx_frame`` follows one frame later, the
  transmitter's first frame start at the frame's last bit.
* **Disable**, the edge ``y`` that samples ``enable`` = 0: the framer enters
  OFF at ``y``; the events of the cycle before ``y`` still take effect at
  ``y`` like at any other edge (a status pulse or ``rx_frame`` registered at
  ``y`` is shown; a frame completed in that cycle would reach ``rx_pcm`` only
  at ``y+1`` and is dropped). At ``y+1`` the deframer and serializer clear:
  from ``y+1`` ``rx_pcm`` = 0, ``rx_valid`` = 0, ``sdout`` = ``sdout_en`` =
  0, ``tx_active`` = 0, the holding register empty, and no pulse until the
  next enable. ``rx_cfg_err`` (``tx_cfg_err``) falls at ``y``.
* **Enable toggled mid-frame**: the frame in progress is discarded in both
  directions; after the next enable edge the port starts over from WAIT, with
  the cfg present at that edge. ``enable`` low for one clock is enough.

Internal interfaces
===================

Each is a SystemVerilog interface with modports, one per file. Strobes are
one-clock and combinational from registers (no input pin reaches them); the
receiver acts at the end of the cycle in which it sees them.

``tdm_bclk_if #(LINES)`` (front end to framer and deframer); ``LINES`` is 2 in
``tdm_rx`` (FSYNC, SDIN) and 1 in ``tdm_tx`` (FSYNC):

=========  =========  =========================================================
signal     driver     meaning
=========  =========  =========================================================
bclk_rise  front end  strobe: the edge cycle of a BCLK rising edge (the
                      synchronized BCLK is 1, one clock earlier it was 0)
bclk_fall  front end  strobe: the edge cycle of a BCLK falling edge
lines      front end  ``LINES`` bits: the synchronized FSYNC (bit
                      ``LINE_FSYNC`` = 0) and SDIN (bit ``LINE_SDIN`` = 1),
                      from the same synchronizer stage as BCLK
timeout    front end  strobe: the 4096th clock without an edge cycle while
                      ``monitor`` is high
monitor    framer     level: the port is running; low clears the loss count
=========  =========  =========================================================

Modports: ``frontend`` (drives the first four, reads ``monitor``), ``framer``
(reads edges, lines and ``timeout``, drives ``monitor``), ``data`` (reads
``lines``; the deframer's SDIN).

``tdm_frame_if #(N_CH)`` (framer to deframer or serializer); ``SLOT_IDX_W``
and the 5-bit bit index as in *Parameters*:

=============  ==========  ==================================================
signal         width       meaning
=============  ==========  ==================================================
running        1           level (register): WAIT, HUNT or RUN
slots_m1       SLOT_IDX_W  captured ``cfg_slots`` - 1 (register)
width          2           captured ``cfg_slot_width`` (register)
sample         1           strobe: a sampling edge's edge cycle while running
sample_framed  1           with ``sample``: the framer is in RUN after this
                           edge, and the bit has the position below
sample_slot    SLOT_IDX_W  with ``sample``: slot of the bit sampled now
sample_idx     5           with ``sample``: bit index in the slot (0 = MSB)
frame_good     1           with ``sample``: this edge completes a frame
sync_err       1           with ``sample``: sync error at this edge
bclk_loss      1           strobe: BCLK loss declared in this clock
launch         1           strobe: a launching edge's edge cycle while running
launch_framed  1           with ``launch``: the framer is in RUN
launch_slot    SLOT_IDX_W  with ``launch``: slot of the bit to send
launch_idx     5           with ``launch``: bit index of the bit to send
=============  ==========  ==================================================

Modports: ``framer`` (drives all), ``receiver`` (reads all but the
``launch`` group; ``tdm_rx_deframer``), ``transmitter`` (reads all but
``frame_good``; ``tdm_tx_serializer``). In ``tdm_rx`` nothing reads the
launch group and in ``tdm_tx`` nothing reads ``frame_good``; the lint
waivers say so.

Assertions
==========

Checker modules, bound to the units and tops (never instantiated by the RTL),
hold the concurrent assertions; Verilator runs them in every test
(``--assert``). They assert at least:

* ``tdm_bclk_frontend_checker``: ``bclk_rise`` and ``bclk_fall`` never
  together and each one clock long; each bit of ``bclk_sync`` and
  ``lines_sync`` equals its pin two or three clocks earlier (three where the
  first rank went metastable, see *The capture edge*); ``timeout`` only while ``monitor``, only when
  ``idle_cnt_q`` = 4095 and no edge strobe, at most once between two edge
  strobes; ``idle_cnt_q`` never above 4096, and 0 in every cycle that
  follows one with ``monitor`` low. Integrator's protocol: edge strobes at
  least 4 clocks apart (a 5-clock phase seen through the synchronizer's
  one-clock uncertainty).
* ``tdm_framer_checker``: the captured cfg (``slots_m1_q``, ``width_q``,
  ``delay_q``, ``fsync_rise_q``, ``sample_rise_q``) is stable while the port
  is running or in CFG_ERR, and legal while running; ``sample`` and
  ``launch`` never together and only while running; ``frame_good`` and
  ``sync_err`` only with ``sample`` and never together; in RUN the position
  is within the frame (``pos_slot_q <= slots_m1_q``, ``pos_idx_q <= W-1``);
  from the FSYNC samples at the sampling edges, a reference count ``n``:
  ``frame_good`` exactly at FSYNC edges at ``n = F``, ``sync_err`` exactly
  at the other FSYNC edges of RUN and at missing ones; the status registers
  ``sync_err_q`` and ``bclk_loss_q`` one clock long; ``cfg_err_q`` only in
  CFG_ERR.
* ``tdm_rx_deframer_checker``: ``rx_frame`` one clock long; ``rx_pcm``
  changes only in a cycle in which ``rx_frame`` is high, or to 0 one clock
  after ``running`` falls or in reset; at every ``rx_frame`` the channels at
  or beyond ``slots_m1 + 1`` are 0; ``rx_pcm`` all 0 with a silence frame;
  ``rx_valid`` rises only with ``rx_frame``, and falls only in the cycle
  after ``sync_err``, ``bclk_loss`` or ``running`` low; ``good_cnt_q``
  never above 2; ``rx_frame`` pulses at least 64 clocks apart when the BCLK
  obeys the limits of *Pin timing*.
* ``tdm_tx_serializer_checker``: ``sdout`` and ``sdout_en`` change only in
  the cycle after a ``launch`` strobe, or to 0 in the cycle after
  ``bclk_loss``, after ``running`` low or in reset; ``sdout_en`` low
  outside enabled slots (the checker records each launch's slot and
  ``slot_en_q``); ``sdout`` low while ``sdout_en`` is low; ``sdout_en``
  rises only at a launch in RUN; ``tx_underrun`` only in the cycle after a
  frame start; ``tx_overrun`` only in the cycle after a load; ``slot_en_q``
  stable while running; ``hold_full_q`` 0 in every cycle that follows one
  with ``running`` low.
* ``tdm_rx_checker`` and ``tdm_tx_checker``: status pulses (``rx_frame``,
  ``rx_sync_err``, ``rx_bclk_loss``, ``tx_underrun``, ``tx_overrun``,
  ``tx_sync_err``, ``tx_bclk_loss``) one clock long; every output 0 in reset
  and from one clock after ``enable`` falls; the cfg-error level only while
  enabled; no X on the outputs out of reset; the integrator's protocol:
  ``tx_load`` one clock long.

Internal signals the checkers may probe (besides the ports and the interface
signals above):

========================  ==================  ==================================
unit, signal              width               meaning
========================  ==================  ==================================
frontend bclk_sync        1                   BCLK after the synchronizer
frontend lines_sync       LINES               FSYNC (bit 0), SDIN (bit 1) after
                                              the synchronizer
frontend bclk_prev_q      1                   ``bclk_sync`` one clock earlier
frontend idle_cnt_q       13                  clocks since the last edge cycle,
                                              saturating at 4096; cleared
                                              while ``monitor`` is low
framer state_q            3, framer_state_e   ST_OFF, ST_CFG_ERR, ST_WAIT,
                                              ST_HUNT, ST_RUN
framer slots_m1_q         SLOT_IDX_W          captured ``cfg_slots`` - 1
framer width_q            2, slot_width_e     captured ``cfg_slot_width``
framer delay_q            1                   captured ``cfg_delay``
framer fsync_rise_q       1                   captured ``cfg_fsync_edge``
framer sample_rise_q      1                   captured ``cfg_sample_edge``
framer fsync_prev_q       1                   FSYNC at the last sampling edge
framer fsync_edge         1                   an FSYNC edge at this sampling edge
                                              (HUNT, RUN)
framer pos_slot_q         SLOT_IDX_W          slot of the last sampled bit (RUN)
framer pos_idx_q          5                   its bit index (RUN)
framer sync_err_q         1                   drives ``rx_sync_err`` /
                                              ``tx_sync_err``
framer bclk_loss_q        1                   drives ``rx_bclk_loss`` /
                                              ``tx_bclk_loss``
framer cfg_err_q          1                   drives ``rx_cfg_err`` /
                                              ``tx_cfg_err``
deframer shift_q          31                  slot shift register: the last 31
                                              bits sampled, newest in bit 0
deframer slot_buf         N_CH*SAMPLE_W       aligned slots of the frame in
                                              progress
deframer load_q           1                   ``rx_pcm`` loads at the next edge
deframer good_cnt_q       2                   consecutive complete frames, 0..2
serializer slot_en_q      N_CH                captured ``cfg_slot_en``
serializer hold_q         N_CH*SAMPLE_W       holding register
serializer hold_full_q    1                   a load since the last frame start
serializer frame_q        N_CH*SAMPLE_W       frame register being sent
serializer frame_start    1                   a frame start in this clock
serializer driving_q      1                   active (drives ``tx_active``)
========================  ==================  ==================================

Verilator simulates two-state values, so the X checks cannot fire in
``make test``; they are there for four-state simulators.

Verification
============

cocotb 2.1 on Verilator 5.052, every test with ``--assert``, the bound
checkers and random initial state (``make test``). A Python model written from
this page (``tb/tdm_port/tdm_model.py``) serializes and deserializes every
format and predicts every output clock by clock from the pins; a clock master
of the testbench's own (``tdm_bus.py``) drives BCLK, FSYNC and SDIN at
BCLK-to-``clk`` ratios from 12 to 100, with 5/7 duty cycles, a random phase
against ``clk`` and up to 2.5 ns of edge jitter, and monitors SDOUT and
``sdout_en`` at the times *Pin timing* allows.

* ``test_tdm_model.py``: the five timing diagrams above transcribed bit by
  bit, the alignment examples, hand-worked clock timings.
* ``test_tdm_rx.py`` (``tdm_rx`` alone at the defaults, and the loop wrapper
  at ``N_CH``/``SAMPLE_W`` 32/32, 1/16 and 5/20): the five formats, every slot
  width against every ``SAMPLE_W`` (truncation and zero fill), 1 to 32 slots,
  FSYNC polarity, delay and BCLK edge variants, sync errors (short and long
  frames, a stray FSYNC pulse, a missing FSYNC), BCLK loss and restart,
  enable toggled and reset mid-frame, illegal cfg values, the BCLK ratios,
  random traffic on three seeds.
* ``test_tdm_tx.py`` (``tdm_tx`` alone and the wrapper, the same sets): the
  formats, slot widths, underrun and overrun, random slot masks with
  ``sdout_en``, recovery after a sync error, BCLK loss, enable and reset,
  illegal cfg values, the BCLK ratios, random traffic.
* ``test_tdm_loopback.py``: a transmitter looped into a receiver on every
  format, widths and masks, a pass-through timing (loads a few clocks after
  each ``rx_frame``, as snap-select ticked by the receiver gives them: no
  underrun or overrun, frame j's samples received as frame j+2), random
  traffic.
* ``test_tdm_params.py``: illegal ``N_CH`` (0, 33) and ``SAMPLE_W`` (15, 33)
  stop Verilator, slang and Yosys with an error naming the parameter.
* ``test_tdm_frontend.py`` (``tdm_bclk_frontend`` in a wrapper, two lines):
  strobe latency and the lines shown in the edge cycle at BCLK ratios 12 to
  100 with jitter, minimum phases, the BCLK loss boundary (edge cycles 4096
  and 4097 clocks apart), one timeout per absence, ``monitor``, reset, random
  traffic.
* ``test_tdm_framer.py`` (``tdm_framer`` in a wrapper at ``N_CH`` 32 and 5):
  every slot width with 1, 2 and ``N_CH`` slots, delay 0 and 1, both FSYNC
  and BCLK edges, FSYNC widths, short, long and stray frames, timeouts in
  every running state, enable and reset mid-frame, illegal cfg values, random
  traffic.
* ``test_tdm_sync_window.py`` (the loop wrapper at the defaults, two seeds):
  the capture window of *The capture edge* swept: a testbench model of the
  synchronizer (``tb/tdm_port/models/sync_2ff_window.sv``, in place of the
  RTL one) takes each input change one clock late at random, per bit; every
  common format on both BCLK edges at ``clk``/12 and ``clk``/100, against
  the model fed the same late captures, every checker bound.

Not run: the front end at one line (the transmitter's) alone; it runs only
inside ``tdm_tx``.

``make formal`` proves the receiver's and the transmitter's output and framing
rules at ``N_CH`` 1 to 3 with the pins unconstrained; ``make coverage`` and
``make mutants`` measure the tests; ``make synth`` and ``make pnr`` synthesize
and lay out both tops on ASAP7 at 300 MHz. The README gives their figures.

Integration
===========

Files
-----

``rtl/tdm_port/tdm_port.f`` lists the synthesizable sources in compile order
(the synchronizer wrapper, package, interfaces, units, both tops);
``rtl/tdm_port/tdm_port_checkers.f`` adds the bound checkers for
simulation. Choose the top, ``tdm_rx`` or ``tdm_tx``, and set ``N_CH`` and
``SAMPLE_W`` on it.

Driving snap-select from tdm_rx
-------------------------------

* ``rx_pcm`` to ``in_pcm``, ``rx_frame`` to ``sample_tick``, with the same
  ``SAMPLE_W``. snap-select takes 2 to 8 inputs: a receiver with more
  channels gives ``rx_pcm[0 +: N_INPUTS*SAMPLE_W]`` (or any ``N_INPUTS``
  consecutive channels).
* snap-select needs ticks at least 64 clocks apart. Complete frames are ``F``
  BCLK periods apart, and within the BCLK limits (period at least 12 clocks,
  ``F`` at least 16) that is at least 192 clocks: the fastest legal frame
  rate, 25 MHz / 16 = 1.56 MHz at 300 MHz, is well below the ``clk``/64 =
  4.69 MHz that snap-select allows. At 48 kHz frames are 6250 clocks apart, at
  192 kHz 1562. The silence frame of a BCLK loss comes at least 4095 clocks
  after the last complete frame. An enable edge or a reset restarts framing,
  which takes more than a frame before the next ``rx_frame``. Only a BCLK
  faster than the limits can bring ticks closer.
* While ``rx_valid`` is low, ``rx_pcm`` still shows the last complete frame
  (after a sync error) or silence (after a loss or disable). A router that
  must not pass a damaged link mutes that input while ``rx_valid`` is low.
* If FSYNC stops while BCLK runs, the port reports one sync error and waits;
  ``rx_pcm`` keeps the last complete frame and no ``rx_frame`` follows.

Driving tdm_tx from snap-select
-------------------------------

* ``out_pcm`` to ``tx_pcm``, ``out_tick`` to ``tx_load``, with ``N_CH`` =
  ``N_OUTPUTS`` (1 to 32) and the same ``SAMPLE_W``. Each ``out_tick`` is one
  load; one tick per frame keeps the transmitter free of underruns and
  overruns.
* Pass-through on one TDM line (receiver and transmitter on the same BCLK
  and FSYNC, snap-select ticked by ``rx_frame``): the load of a frame's
  samples comes about 6 clocks after the FSYNC edge that completes it
  (``rx_frame`` at ``C+3``, ``out_tick`` two clocks after the tick). The
  transmitter's frame start is at that same FSYNC edge (delay 1, ``C+2``) or
  one BCLK before it (delay 0), so the load always lands just after a frame
  start and a whole frame before the next one, whatever the two
  synchronizers' one-clock uncertainty. The samples received in one frame
  period go out in the frame period after the next: two frames from the
  end of reception to the start of transmission.
* Loads from another tick source must keep clear of the frame start by a few
  clocks; loads that drift across it give alternating underruns and
  overruns.

Pad wiring
----------

``sdout`` drives the pad's data, ``sdout_en`` its output enable (active
high); there is no tristate in the core. Both come from registers and change
together, 2 to 4 clocks after the launching BCLK edge. When several
transmitters share a line, give each its own slots (``cfg_slot_en`` masks
that do not overlap): at a slot boundary between two transmitters, one
releases and the other drives at the same launching edge, each with its own
2 to 4 clock delay (plus the other devices' own turn-on and turn-off times),
so the line may be driven by both or by none for up to 2 clocks (6.7 ns).
Leave an unused slot between transmitters where that matters, and give the
line a weak pull so that it is defined in undriven slots.

Clocking limits
---------------

* ``clk`` 300 MHz; all limits are in clocks and scale with it.
* BCLK period at least 12 clocks, each phase at least 5 and below 4096
  clocks; SDIN and FSYNC stable from each sampling edge to 2 clocks after it
  (*Pin timing*); SDOUT settled ``P - 4T - t_out`` before the far receiver's
  sampling edge.
* BCLK, FSYNC and SDIN of one receiver go through one synchronizer instance;
  route them with matched delays to it. A chip integration replaces the
  synchronizer wrapper's body with the library's synchronizer cell.
