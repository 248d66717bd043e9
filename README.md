# snap-select

A SystemVerilog IP block: a bank of `N_OUTPUTS` low-latency PCM audio source selectors on one
clock. Each output takes one of `N_INPUTS` inputs, can be muted or polarity-inverted
(saturating), and crossfades linearly over `XFADE_LEN` samples on every change. Settings arrive
as salvos (one byte per output) read over an AXI4 read master into a shadow table, and a take
copies the whole shadow into the active table on one sample tick, so every output switches on
the same sample. Latency from the tick cycle to `out_pcm` is two clocks on every output.

- Specification: [doc/snap_select_spec.rst](doc/snap_select_spec.rst)
- Integration guide: [doc/snap_select_integration.rst](doc/snap_select_integration.rst)

## Layout

| path | contents |
|---|---|
| `rtl/snap_select/` | RTL (`snap_select.f`), bound assertion checkers (`snap_select_checkers.f`), Verilator waivers |
| `tb/snap_select/` | cocotb tests, the Python reference model `ss_model.py`, the AXI fault slave, unit wrappers |
| `tests/cases/` | test inputs written by this project (the specification's worked crossfade examples) |
| `tests/fixtures/` | files taken from elsewhere; there are none, so the folder is absent |
| `flow/snap_select/` | ASAP7 flow settings, timing constraints and the `make synth` scripts |
| `doc/` | specification and integration guide (reStructuredText) |

## Build and test

Tools: Verilator 5.052, slang, Yosys with `read_slang`, Verible, Python 3.11, ccache (optional,
speeds up test builds), and for `synth` the OpenROAD flow scripts at `$FLOW_HOME` with the ASAP7
platform and OpenSTA. Python packages are pinned in `requirements.txt` (`make setup` installs
them): cocotb 2.1.0, cocotbext-axi 0.1.28 (its `AxiRam` is the memory of the top-level tests),
NumPy, pytest and pytest-xdist.

| command | what it does |
|---|---|
| `make setup` | installs the pinned Python packages |
| `make lint` | Verilator `-Wall` and slang (`-Werror`) on the top with its checkers at four parameter sets, both on each test wrapper, Verible's format check on every SystemVerilog file |
| `make test` | **the test command**: every unit and top-level cocotb test on Verilator, with assertions on and random initial state, in parallel (`JOBS=auto`); JUnit results in `build/test-results.xml` |
| `make elab` | Yosys reads the whole design through slang at four parameter sets and fails on any latch, combinational loop, undriven or multiply driven net, or asynchronous reset |
| `make synth` | synthesis for ASAP7 and static timing at the slow corner, at two parameter sets (not part of CI; about 15 minutes) |

CI runs `bash .ci/run`: it installs what it needs (Debian packages `make`, `g++`, `ccache` if
missing; the pinned Python packages), runs `make lint`, `make elab` and `make test`, and ends
with a line `N passed, N failed`. A run of `bash .ci/run` on a clean clone of main with an
empty `HOME` took 6 min 45 s on an 8-core machine (280 passed, 0 failed), most of it in
Verilator builds (37 CPU-minutes in all); on fewer cores it takes longer than the ten minutes
it aims at.

## Status

What works on main today:

- Every unit of the specification's block diagram, wired in `snap_select` with flat ports and
  interfaces between the units; bound checkers on every unit but `ss_mix_bank` (its channels
  and `out_tick` are checked by the channel and top checkers) and on the top.
- Two clocks from the tick cycle to `out_pcm` on every output, mid-crossfade included, and
  every changed output moving on the same sample: compared on every cycle with the model by
  the top-level scoreboard (`make test`).
- `make lint`, `make elab` and `make test` pass (CI).
- Fetch time of a 16-output salvo on a 32-bit bus against cocotbext-axi's AxiRam: four beats in
  one burst; `fetch_done` is raised by the 7th clock edge after the edge that samples `fetch`,
  so it is high in the 8th cycle after the fetch cycle (target: 20 clocks or fewer). Measured
  and asserted by `make test` (`test_ss_salvo_fetch.py`, and at the top level
  `test_snap_select.py`, case `fetch_time_and_burst`).
- Timing at 300 MHz, measured by `make synth` (ORFS synthesis with the slang frontend,
  hierarchical, ASAP7 slow corner WC, 3333 ps clock, 667 ps input and output delays, OpenSTA on
  the synthesized netlist before placement, so without wires):

  | | defaults | SAMPLE_W = 32, XFADE_LEN = 256 |
  |---|---|---|
  | worst setup slack | +1557.6 ps | +1290.5 ps |
  | stage A (`in_pcm` pins to R1) | +1557.6 ps | +1290.5 ps |
  | stage B (R1 to the out register) | +2097.7 ps | +1873.6 ps |
  | out register to `out_pcm` | +2566.1 ps | +2565.7 ps |
  | crossfade control, register to register | +1924.1 ps | +1630.5 ps |
  | cells (registers) | 94,759 (3,652) | 133,499 (4,644) |
  | area (Yosys statistics) | 10,928 um² | 15,252 um² |

  The worst path of both sets runs from an `in_pcm` pin through the slot selection into an R1
  difference register.

### Which tests run at which parameter set

Parameters not named keep their defaults (`N_INPUTS` 8, `N_OUTPUTS` 16, `SAMPLE_W` 24,
`XFADE_LEN` 64, `AXI_DATA_W` 32, `AXI_ADDR_W` 32, `AXI_ID_W` 1).

| test file | unit | parameter sets |
|---|---|---|
| `test_ss_model.py` | reference model | the specification's worked examples and arithmetic rules, salvo parsing, burst plans, fetch rejections and every row of the ordering table |
| `test_ss_salvo_fetch.py` | ss_salvo_fetch | defaults; N_OUTPUTS 1; N_OUTPUTS 1 on 64 bits; N_OUTPUTS 32 on 64 bits; N_INPUTS 2; N_INPUTS 5, N_OUTPUTS 13, 64 bits, AXI_ADDR_W 16, AXI_ID_W 4 |
| `test_ss_salvo_tables.py` | ss_salvo_tables | defaults; N_OUTPUTS 1; N_OUTPUTS 32 on 64 bits; N_OUTPUTS 13 on 64 bits; N_OUTPUTS 5 |
| `test_ss_take_ctrl.py` | ss_take_ctrl | (no parameters); two runs, random initial state seeds 1 and 2 |
| `test_ss_xfade_ctrl.py` | ss_xfade_ctrl | defaults; XFADE_LEN 1, 2, 4 (worked examples 1 to 3), 8 (example 4), 256 at N_OUTPUTS 4, 32, 4, 1, 3 |
| `test_ss_mix_channel.py` | ss_mix_channel | defaults; N_INPUTS 2 SAMPLE_W 16 XFADE_LEN 2; SAMPLE_W 32 XFADE_LEN 256; N_INPUTS 2 XFADE_LEN 1 |
| `test_ss_mix_bank.py` | ss_mix_bank | defaults; N_INPUTS 2 N_OUTPUTS 1 SAMPLE_W 16 XFADE_LEN 4 (worked examples); N_OUTPUTS 32 SAMPLE_W 32 XFADE_LEN 1; N_INPUTS 3 N_OUTPUTS 5 SAMPLE_W 20 XFADE_LEN 256 |
| `test_snap_select.py` | top level, main path and random traffic | full list: defaults; XFADE_LEN 1; N_OUTPUTS 32 on 64 bits. Short list: XFADE_LEN 2, 256; N_OUTPUTS 1; N_INPUTS 2; SAMPLE_W 16, 32. Random traffic: seeds 11 and 12 (400 ticks) and with faults seed 21 (200 ticks) at the full sets, seed 31 (200 ticks) at the short ones. Illegal parameters must stop elaboration |
| `test_snap_select_salvo.py` | top level, salvo path | all cases: defaults; N_OUTPUTS 32 on 64 bits. Bad bytes and unaligned address: N_INPUTS 2. 4 KB splits with stalls and AXI errors: N_OUTPUTS 32 on 32 bits |
| `test_snap_select_xfade.py` | top level, crossfade through the salvo path | defaults (all but the worked examples); XFADE_LEN 4 (worked examples 1 to 3 and all others); XFADE_LEN 1 and XFADE_LEN 2 with SAMPLE_W 16 and N_INPUTS 2 (all but eviction and the worked examples); XFADE_LEN 256 with SAMPLE_W 32 (single crossfade, full scale, eviction) |

## Known issues

One list, a line and a reason each.

- No place and route: the timing figures above are from the synthesized netlist without wires
  or clock tree; `sample_tick` fans out to every R1 and crossfade-control enable (about 3,000
  flip-flops at the defaults: 1,376 R1 and 1,633 in crossfade control, `make synth`) and will
  need buffering that synthesis does not show.
- Only setup at the slow corner is timed; hold and the fast corner are not, and the netlist is
  not simulated at gate level.
- `AXI_ADDR_W` = 64 and `AXI_ID_W` above 4 are linted and elaborated but not simulated.
- The X checks of the checkers (`!$isunknown` on the outputs) cannot fire under Verilator,
  which simulates two-state values; no four-state simulator with concurrent assertions is run.
- The top-level testbench cannot drive the ordering row "fetch while `fetch_busy`": the top
  checker flags it as a protocol violation by the integrator. The row is tested at the unit
  level (`test_ss_take_ctrl.py`).
- The test wrappers are linted at their default parameters only: Verilator refuses a `-G` for
  a parameter a wrapper does not have.
- `make elab` misses a net that is both undriven and unused (Yosys removes it before the check);
  Verilator `-Wall` in `make lint` reports it.
- Coverage, formal proofs and mutation testing are not built.
