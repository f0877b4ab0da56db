# Greenlet-QDS

Greenlet-QDS is a radiation-tolerant quench predictor for up to eight
superconducting RF cavities, delivered as an IP block for a tunnel ASIC. It
reads the LLRF controller's probe, forward and reflected I/Q, turns every
window of eight samples into eight INT8 features per cavity, runs a dilated
INT8 temporal convolution network on a 256-MAC array, and drives triple-voted
toggling permits. A classical backstop checks every sample, and an arm monitor
decides whether the network may trip at all.

The block is hand-written Verilog-2005 with SystemVerilog checkers and
testbenches. The specification is [doc/interface.rst](doc/interface.rst), the
review of the plan is [doc/design_review.rst](doc/design_review.rst) and the
test plan is [doc/test_plan.rst](doc/test_plan.rst).

```
          64-bit AXI4-Stream                          tm_time, tm_tick
                 |                                           |
           +------------+  samples   +--------------+   +----------+
           | ingest     |----------->| feature      |   | timebase |
           | checks,    |            | CORDIC,      |   +----------+
           | windows,   |            | decimation,  |        |
           | trigger    |            | INT8 mapping |        |
           +------------+            +--------------+        |
                 | trigger             |          |          |
                 |              per sample     features      |
                 |                     v          v          |
                 |            +----------+  +---------------------------+
                 |            | backstop |  | network engine            |
                 +------------------------->|  two SECDED weight banks  |
                              +----------+  |  weight register set      |
                                   |        |  sequencer, history rings |
                                   |        |  256 MACs, requant, head  |
                                   |        +---------------------------+
                                   |                    | scores
                                   v                    v
      +-----------+  armed   +-----------------------------------+
APB ->| registers |--------->| decision x3, vote, permit x3      |--> permit0..2
      | TMR config|<-------->| arm monitor with voted flag       |--> permit_sum
      +-----------+          +-----------------------------------+
            |                               | trip records
            v                               v
           irq                  +------------------------+
                                | post-mortem, 3 SECDED  |--> 64-bit AXI4
                                | memories, DMA drain    |    write master
                                +------------------------+
```

## Features

- One 333 MHz clock and one asynchronous active-low reset with synchronized
  release.
- Builds of 1 to 8 cavities, 16 or 32 channels and 4 to 8 layers, each
  selected by its file list `rtl/build_<name>.f`. Seven builds are tested
  (listed under Running the tests).
- Per-cavity stream checks for gap, order and stale data with per-cavity
  timers, resynchronization on the next window and disabled cavities dropped.
- A pipelined vectoring CORDIC shared by probe and forward signals, per-sample
  powers and an energy-balance dissipated-power residual with u12.20
  calibration gains, decimation by 8, and INT8 mapping with round half to
  even and saturation counts.
- Two SECDED weight banks loaded over APB, a CRC-32 digest walk, a rotating
  double-buffered weight register set, an eight-lane requantizer and a head
  folded onto the last layer.
- History rings of every layer, layer 0 included, in SECDED memory with
  dilated addressing, scrubbing and per-cavity refill counts that count only
  fully received windows.
- A triplicated decision path and arm monitor voted 2-of-3, with each copy in
  its own preserved instance, and toggling permits with an 8-cycle period.
  The disarm causes, the digest result, the swap outcome, the refill counts
  and the clear-key window are voted too.
- One trip record per trip edge, in edge order, in a 16-entry FIFO.
- Post-mortem capture of 512 tick records in three SECDED memories, drained
  by an AXI4 master with up to four bursts outstanding.

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL by unit, include files in `rtl/include`, file lists `gq_top.f` and `build_*.f` |
| `dv/unit/` | unit testbenches, one folder per test with its `unit.mk` |
| `dv/top/` | top-level testbench (`tb_top` and its classes) and `top.mk` |
| `dv/checkers/` | bound SystemVerilog checkers |
| `dv/model/` | C reference model over DPI-C, weight generator, float64 and ONNX checks, cavity envelope model |
| `dv/formal/` | SymbiYosys proofs |
| `dv/mutants/` | mutation table and its scripts |
| `dv/tests/cases/` | weight sets (generated, with their generator in `dv/model`) and stimulus scenarios |
| `doc/` | specification, design review, test plan |
| `syn/` | elaboration checks, synthesis and layout configuration, gate-level reset check |
| `sw/` | C register header `gq_regs.h` |

## Running the tests

The test command, which `.ci/run` calls after installing what it needs, is:

```
make lint test elab formal coverage mutants model-float model-onnx
```

| target | what it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on every build, and the checkers with slang |
| `test` | every unit test and the top-level tests of every build, with assertions on and random initial state; the unit tests and the default build carry coverage counters |
| `elab` | Yosys reads each build and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `formal` | the proofs `arm`, `vote` and `seq` |
| `coverage` | merges the coverage data that the unit tests and the default build's top-level tests left in `make test` (runs any of them without a result first), and checks lines, branches and the test plan's cover points |
| `mutants` | the rows of `dv/mutants/mutants.tsv` whose unit is listed in `dv/mutants/mutants.mk`, each applied to a copy of `rtl/` and run against its unit test |
| `model-float`, `model-onnx` | the scores of every build's weight set on every scenario record against the float64 NumPy model and against onnxruntime |
| `model-selftest` | reference model self-test, outside CI |
| `synth`, `pnr`, `gl-reset` | sign-off flow on ASAP7, outside CI |

The top-level tests run on seven builds. Each build has its own file list,
weight set and Verilator binary, which all of its tests share.

| build | cavities | channels | layers | file list |
|---|---|---|---|---|
| `default` | 8 | 32 | 6 | `rtl/build_default.f` |
| `small` | 1 | 16 | 4 | `rtl/build_small.f` |
| `large` | 8 | 32 | 8 | `rtl/build_large.f` |
| `c3_16_8` | 3 | 16 | 8 | `rtl/build_c3_16_8.f` |
| `c5_32_5` | 5 | 32 | 5 | `rtl/build_c5_32_5.f` |
| `c2_16_7` | 2 | 16 | 7 | `rtl/build_c2_16_7.f` |
| `c8_16_6` | 8 | 16 | 6 | `rtl/build_c8_16_6.f` |

`make test-<name>` runs one test, for example `make test-default.e2e_quench`
or `make test-c3_16_8.smoke`. `make coverage` after `make test` reuses its
runs, so the data of an older RTL is merged until `make clean` or a new `make
test` removes it.

CI time has not been measured since the four new builds, coverage, the
mutants and the model checks joined the test command. The last timed run, of
`make lint test elab formal` with three builds, took about 25 minutes on eight
cores. At most two top-level builds run at once (`TOP_LANES`), each with half
of the cores, because one build needs several GB.

## Measured results

Every figure names the run that measured it. The targets are the
requirements' figures.

| quantity | target | measured | run |
|---|---|---|---|
| network decision to permit drop at the pins, default build | at most 800 cycles after the trigger reference | 581, the worst over the 18 default tests | `make test` (`LATENCY` line of each `build/top/default/*/run.log`) |
| network decision to permit drop at the pins, large build (8, 32, 8) | at most 800 | 773 with all eight cavities tripping in one evaluation | `make test-large.dr_large_latency` |
| network decision latency, small build | at most 800 at the pins | 115 to the decision strobe | `make test-hist_small` |
| backstop trip to permit drop at the pins | at most 48 cycles after the sample's beat | 28 to 31 | `make test` (`default.dr_gap_backstop`, `default.dr_permit_rule`, `default.dma_backpressure`) |
| scores against the C model | bit exact | no mismatch in any passing top-level test | `make test` |
| scores within 2 LSB of the float64 model | 99 % of ticks | default 97.7 %, small 100 %, large 87.2 % | `make model-float` |
| network against onnxruntime | within 1 LSB | default and small pass, large has 3 scores 2 LSB off | `make model-onnx` (needs onnx and onnxruntime from PyPI) |
| post-mortem drain, memory always ready | | 6,164 cycles for 6,160 beats | `make test-pm` |
| proofs | pass | `arm` and `vote` by induction, `seq` bounded to 130 cycles | `make formal` |
| mutants (deliberate test bugs in copies) | every row killed or proved equivalent, at most two waived | 25 killed, 2 proved equivalent with eqy, 3 survived (`m39`, `m42`, `m46`) | `make mutants` |
| line and branch coverage of `rtl/` | 90 % each, every cover point hit | 87.7 % lines, 95.0 % branches, 18 of 40 cover points, from 17 default tests run by hand with `+verilator+rand+reset+0` | not from `make coverage`, see known issues |
| synthesis and layout at 3.0 ns | no negative slack | not measured | `make synth`, `make pnr` have not completed a run |

## Known issues

Each line is a failing check, a missed target, a feature not built yet or a
weakness found by a test, a probe or by reading.

- `make coverage` fails: 87.7 % of lines against 90 %, and 22 of 40 cover
  points are unhit (no top-level test plants an SRAM error, a deadline miss,
  a policy trip, a refused clear, a full trip FIFO, a missed capture, a
  skew-released trigger or a disarm while armed). Coverage is not in CI.
- The scores miss the float64 target for the default (97.7 % of ticks) and
  large (87.2 %) weight sets (`make model-float`). The weight sets are random
  and untrained, and the error grows with the head gain.
- `make model-onnx` finds three scores of the large set 2 LSB from
  onnxruntime. onnx and onnxruntime are not installed by `.ci/run`, so this
  check is outside CI.
- Synthesis, timing, layout and the gate-level reset check have never
  completed a run, so no path is known to meet 3.0 ns and the check that the
  three voted copies survive synthesis as three flops has not run. No netlist
  test injects upsets into the copies.
- `make elab` flattens the design, and Yosys then merges the voted copies.
  Only the synthesis flow, which keeps the hierarchy, preserves them.
- The calibration constants `CAL_KF`, `CAL_KR` and `CAL_KU` are unsigned
  fractions below 1, but the envelope model's energy-balance constant `ku` is
  2,000 to 12,800, so `Pd` on the team's records lacks the stored-energy term.
- The e2e test picks `TRIP_HI` from a dry run of the model, because the weight
  sets do not predict quenches.
- The layer-0 ring, the current-activation buffers and the tap registers are
  flops without ECC or voting, so an upset there can change a score.
- Counters, sticky status bits, the clear-key window, the CRC result and the
  swap outcome bits are single flops. Only the armed flag, the active bank,
  the swap control, the decision state, the permit phase and the configuration
  are triplicated.
- A clear and a re-trip of one cavity within about nine cycles merge into one
  trip record, where the model pushes two.
- The trigger queue of the sequencer holds two waiting triggers, and a third
  would be lost. A checker asserts that it never happens.
- Two scrubber mutants of the history rings survived in the designer's own
  runs (an in-flight scrub read after a correction, and a write-after-read
  check that the schedule cannot reach).
- `make mutants` fails: three of the 30 rows survive (`m39` needs a sample
  whose Pd equals `BS_PD`, `m42` and `m46` are not analysed yet), so the
  mutants are not in CI although every unit's own tests pass. The table has
  rows from two draws, because eleven rows of the first draw left it when
  their lines changed before they were run.
- CI takes about 25 minutes on eight cores, against an aim of ten.
- The large build runs three top-level tests and the small build two. The
  other top-level tests run on the default build only.
