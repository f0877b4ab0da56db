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
test plan is [doc/test_plan.rst](doc/test_plan.rst). The sign-off details are
in [doc/signoff.rst](doc/signoff.rst) and the known issues in
[doc/known_issues.rst](doc/known_issues.rst).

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
  selected by its file list `rtl/build_<name>.f` (see Builds).
- A two-entry input slice ahead of the stream checks, so that
  `s_axis_tready` comes from flops with no path from any stream input.
- Per-cavity stream checks for gap, order and stale data with per-cavity
  timers, resynchronization on the next window, and disabled cavities
  dropped. The ingest's control state is voted, and a stall bound of 4,096
  stall cycles faults every enabled cavity stale, recovers the window buffers
  and lets the stream resume, so a buffer that is never released cannot stop
  the stream for good.
- A pipelined vectoring CORDIC shared by probe and forward signals,
  per-sample powers and an energy-balance dissipated-power residual with
  u12.20 calibration gains, decimation by 8, and INT8 mapping with round half
  to even and saturation counts.
- Two SECDED weight banks loaded over APB, a CRC-32 digest walk, a rotating
  double-buffered weight register set, an eight-lane requantizer and a head
  folded onto the last layer.
- History rings of every layer, layer 0 included, in SECDED memory with
  dilated addressing, scrubbing and per-cavity refill counts that count only
  fully received windows.
- A triplicated decision path and arm monitor voted 2-of-3, each copy in its
  own preserved instance, and toggling permits with an 8-cycle period. The
  disarm causes, the digest result, the swap outcome, the refill counts, the
  clear-key window, the sequencer's queue, schedule and deadline timers and
  the history unit's buffer release are voted too.
- The control that could rewrite a SECDED memory or stop an operation is
  voted or guarded. The init flag of every memory, the walk's state, the bank
  port handshake and the post-mortem freeze are voted. Every scrubber keeps
  its write-back as code words, and each group of its single control flops
  carries a parity guard, so one upset can drop a write-back but never write
  a word.
- Decisions and layer-output writes follow the voted schedule. The layer and
  cavity tags that travel with each MAC pass are only checked against it. A
  mismatch is a schedule error, which counts in `SCHED_ERR` and disarms like
  an uncorrectable error.
- A deadline timer for every outstanding evaluation that knows which
  cavities have decided, so a late or lost decision of any cavity raises
  exactly one miss.
- One trip record per trip edge, in edge order, in a 16-entry FIFO.
- Post-mortem capture of 512 tick records in three SECDED memories, drained
  by an AXI4 master with up to four bursts outstanding.

## Repository layout

| folder | contents |
|---|---|
| `rtl/` | RTL by unit, include files in `rtl/include`, file lists `gq_top.f` and `build_*.f` |
| `dv/unit/` | unit testbenches, one folder per test with its `unit.mk` |
| `dv/top/` | top-level testbench (`tb_top` and its classes) and `top.mk` |
| `dv/checkers/` | bound SystemVerilog checkers |
| `dv/model/` | C reference model over DPI-C, weight generator, float64 and ONNX checks, cavity envelope model |
| `dv/formal/` | SymbiYosys proofs |
| `dv/coverage/` | coverage exclusions and report script |
| `dv/mutants/` | mutation table and its scripts |
| `dv/tests/cases/` | weight sets (generated, with their generator in `dv/model`) and stimulus scenarios |
| `doc/` | specification, design review, test plan, sign-off, known issues |
| `syn/` | elaboration checks, synthesis and layout configuration, gate-level checks |
| `sw/` | C register header `gq_regs.h` |
| `.ci/` | the CI script `run` |

## Running the tests

The test command, which `.ci/run` calls after installing what it needs, is:

```
make lint test coverage elab formal mutants model-float model-onnx
```

`.ci/run` first makes the stimulus records and then runs the command as
three groups at once. `make test coverage` runs at normal priority with one
job per core. `make -k formal lint elab model-float model-onnx` and `make
mutants` run niced, with half as many jobs, on the cores that the tests leave
idle. Each group writes `build/ci/<group>.log`. The logs are printed in that
order when the last group ends, with a table of each group's result and
seconds, and the run fails if any group fails.

| target | what it does |
|---|---|
| `all` | `lint`, `test` and `elab` (the default goal) |
| `lint` | Verilator `-Wall` and slang on every build, and the checkers with slang |
| `test` | every unit test and the top-level tests of every build, with assertions on and random initial state. The unit tests and the default build carry coverage counters |
| `test-<name>` | one test, for example `make test-deadline`, `make test-default.e2e_quench` or `make test-c3_16_8.smoke` |
| `coverage` | merges the coverage data that `make test` left (it first runs any test without a result), and checks lines, branches and the test plan's cover points |
| `elab` | Yosys reads each build and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `formal`, `formal-<job>`, `formal-<job>.<task>` | the proofs `arm`, `vote` and `seq`, one of them, or one of its `prove` and `cover` tasks |
| `formal-seq-loss0` | the `seq` proof's `loss0` cover task, which shows a queue entry stranded after a two-copy loss of the entry ahead of it. Outside CI, and it passes when the weakness is reached |
| `mutants` | the rows of `dv/mutants/mutants.tsv` whose unit is listed in `dv/mutants/mutants.mk`, each applied to a copy of `rtl/` and run against its unit test |
| `model-float`, `model-onnx` | the scores of every build's weight set on every scenario record against the float64 NumPy model and against onnxruntime. `model-float-<build>` and `model-onnx-<build>` take one weight set |
| `model-selftest` | builds the reference model's self-test and runs it on `dv/tests/cases`, outside CI |
| `model-dpi` | runs the model's DPI-C bindings in a small Verilator testbench |
| `model-cli`, `model-stats` | builds the model's command-line driver, and prints the statistics of one weight set (`MODEL_BUILD`) on a 400,000-sample quench record |
| `envelope-selftest` | the cavity envelope model's self-test |
| `top-records` | generates the stimulus records of the scenario files into `build/top/records` |
| `format`, `format-check` | reformats every Verilog and SystemVerilog file under `rtl/` and `dv/` with Verible in place, or lists every file that differs from Verible's output or does not parse and fails |
| `synth` | synthesis and static timing at both corners of one build (`SYN_BUILD`) or one module alone (`SYN_UNIT`), outside CI |
| `pnr`, `pnr-all` | layout and timing of one unit (`PNR_UNIT`, `PNR_BUILD`), or of every unit in `PNR_UNITS` in turn, outside CI |
| `gl-reset` | the netlist of `GL_BUILD` (small unless told) from unknown state in Icarus, outside CI |
| `gl-smoke`, `gl-e2e` | the netlist in Verilator running `smoke` (`gl-smoke`, which then runs `gl-e2e`) or `e2e_quench` (`gl-e2e`) against the model, each also with single-copy upsets of voted flops and a two-copy control, outside CI |
| `clean` | removes the simulation, elaboration and ccache folders under `build/` |

## Builds

The top-level tests run on ten builds. Each build has its own file list,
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
| `c4_32_4` | 4 | 32 | 4 | `rtl/build_c4_32_4.f` |
| `c6_16_5` | 6 | 16 | 5 | `rtl/build_c6_16_5.f` |
| `c7_32_7` | 7 | 32 | 7 | `rtl/build_c7_32_7.f` |

Within `make test` the C++ compile of every Verilator build shares make's
job slots with the test runs. The top-level builds are started ahead of the
unit tests, at most `TOP_LANES` (two) at a time in the order of
`TOP_BUILD_ORDER`, and ccache serves the objects that several builds compile
alike. `make coverage` after `make test` reuses its runs, so the data of an
older RTL is merged until `make clean` or a new `make test` removes it.

## Measured results

Every figure names the make target that measured it, and the targets are the
requirements' figures. The figures of the CI targets come from a `.ci/run` of
commit 5e6c98d on eight cores, and the RTL and tests have not changed since.
Every check of that run passed, and `KNOWN_FAIL` is empty.

### Targets

| quantity | target | measured | make target |
|---|---|---|---|
| network decision to permit drop at the pins under APB writes, DMA backpressure, scrubbing and injected single-bit errors | at most 800 cycles after the trigger reference cycle | default 581, large (8, 32, 8) 774 | `make test-default.seu_sram`, `make test-large.seu_sram` (`LATENCY` line) |
| the same, worst over every test of a build | at most 800 | default 583, large 774, small 117, c3_16_8 202, c5_32_5 329, c2_16_7 178, c8_16_6 203, c4_32_4 247, c6_16_5 155, c7_32_7 602 | `make test` (`LATENCY` line of each `build/top/<build>/*/run.log`) |
| network decision latency, small build, unit level | at most 800 at the pins | 115 to the decision strobe | `make test-hist_small` |
| backstop trip to permit drop at the pins | at most 48 cycles after the sample's beat | 27 to 31 from the beat's acceptance at the input slice's output, so 28 to 32 from its transfer at the port. 27 on a quench collapse | `make test` (`default.pd_residual`, `default.dr_gap_backstop`, `default.dr_permit_rule`, `default.trip_retrip`) |
| scores against the C model | bit exact | no mismatch in any passing top-level test | `make test` |
| scores within 2 LSB of the float64 model | 99 % of ticks | worst record per weight set, over all twenty scenario records: default 100 %, small 100 %, large 99.56 %, c3_16_8 99.56 %, c5_32_5 99.11 %, c2_16_7 100 %, c8_16_6 99.17 %, c4_32_4 100 %, c6_16_5 100 %, c7_32_7 100 % | `make model-float` |
| network against onnxruntime | within 1 LSB | every score of the ten weight sets on the twenty scenario records | `make model-onnx` |
| single-bit errors in SRAM | no score or permit changes | default: 240 planted (60 weight bank, 120 history, 60 post-mortem), every score, record and drain bit exact, every error counted by its class counter, counters 67, 120 and 60 (large 68, 120, 60). Passes on the other eight builds too | `make test-default.seu_sram` and the `seu_sram` test of every build but small, which has none |
| double-bit error in the deepest ring | flagged and disarmed within one tick (1,332 cycles) | flag 54 cycles after planting a word read as x[t-2d], 96 for x[t-d], 460 for a word only the scrubber reaches. No network trip afterwards, and the refill restarts and the block re-arms only after the full refill | `make test-default.dbe_deep_history` |
| double-bit error past the image of a weight bank that the host loads under a pending swap to it, one `BANK_CMD` write every 40 to 60 cycles | flagged and disarmed within one tick (1,332 cycles) | `irq` 372 cycles after planting in the default build and 240 in the small, with the load still running. The armed flag equals the model's in every cycle, and the swap takes effect after the load without arming | `make test-default.dbe_bank_loading`, `make test-small.dbe_bank_loading` |
| double-bit error past the image of a weight bank whose walk restarts every 40 to 60 cycles, or which a same-bank swap walks while two or three evaluations load it at any `SKEW_LIMIT` | flagged within one tick (1,332 cycles) | error planted just after the scrubber read its row, on the RTL of commit 6b9ffb5. Restarting walk: 524 cycles on the inactive bank under host writes and 796 on the active bank under loads at the default sizes, 524 and 902 at the large sizes (8, 32, 8). Swap walk with the evaluations of `SKEW_LIMIT` 192 to 1,332, the scrub read of the row placed in the last free cycle before each load: worst 1,008 at the default sizes, 1,026 at the large sizes and 973 at the sizes of `c5_32_5`. Default build at the pins, `SKEW_LIMIT` 400, 600 and 700 with a cavity that stops, 23 plantings: `irq` 798 to 1,010 cycles after planting, and 1,160 to 1,337 with 12 late on a copy with the `gq_wstore_bank.v` of commit b09c55d | `make test-wstore`, `make test-wstore_large`, `make test-wstore_skew`, `make test-wstore_large_skew`, `make test-wstore_c5_32_5_skew`, `make test-default.dbe_skew_walk` |
| one upset copy of any voted register | no score, permit or record changes | default: 948 register upsets drawn from every voted register, the memory init flags, walk state, bank port handshake and capture flags included (88 in the sequencer and history feed, 62 of them on the buffer release, 44 in the ingest, and 36, 39, 39 and 38 on the walk's bank and done, the previous bank and the walk start), 521 decision-copy and 367 permit-copy upsets, none changing a pin, score or record. The two-copy controls restart every refill count, drop the permit, clear the armed state, add one evaluation (the ingest's trigger pulse) and raise one deadline miss. Large: 3,397 register (175 in the ingest), 1,967 decision-copy and 1,409 permit-copy upsets with no change, and the same controls | `make test-default.seu_voted`, `make test-large.seu_voted` |
| one upset of a flop that controls a SECDED memory write, a walk or a bank port command | no score, permit or record changes, no memory word changes but as an error its check bits correct or flag, every walk and command finishes | default, armed under the quench record: 2,503 upsets of one copy of the active weight bank's init flag (1,172 of them within 16 cycles of a layer-0 load start), 656 scores in 82 evaluations equal to the model, model scores -50 to 52. Then a single-bit error in head row 282 of the inactive bank corrected by the scrubber, the word rewritten over the bank port, a swap that arms on it and 4 flips of its write-back flag: 1,632 scores in 204 evaluations equal to the model and the row unchanged. The armed flag equals the model's in 398,064 cycles. A copy of the RTL before the mend, with the hooks aimed at its single flops and assertions off, fails with 2,515 of 4,096 scores different. Bank port and capture flags: 598 single-copy upsets of the handshake flags during `BANK_CMD` commands and 637 of the freeze and count flags, 2,800 scores and 512 drained records equal to the model. Unit level: every guarded group, buffer bit and voted flag of the weight banks, history rings and post-mortem memories upset at the cycle that matters, every word of the memory equal to the test's own shadow | `make test-default.seu_mem_ctl`, `make test-default.seu_port`, the `wstore_seu_*`, `hist_seu_*`, `pm_seu_*`, `regs_seu_*` and `regs_port_seu_*` unit tests |
| a window buffer that is never released (two upset copies of the release) | the stall ends at the stall bound, every enabled cavity faults stale, the block disarms, no evaluation reads a recovered buffer, the stream resumes and the block re-arms after the refill | three stalls, each ended in its 4,096th stall cycle as the model gives: an open window dropped with no trigger, a lone closing beat 0 with `s_axis_tready` 1 throughout, and a skew trigger 20 cycles before the bound whose evaluation used zero features. `FAULT_STALE` rose by 7 in the first two stalls and by 13 in the third, `DISARM_CAUSE.STREAM` was set, scores equal to the model, refused to arm before the refill and armed after it. With the bound in the middle of a read, the cavities read up to the bound cycle kept their features and the others took zeros, as the model gives, in three stalls. Small: the first two stalls, in which the one cavity's own closing sample, numbered two windows ahead, stalls the stream. Each ended in its 4,096th stall cycle with `FAULT_STALE` up by 1 and the same checks | `make test-default.stall_stuck`, `make test-default.stall_partial`, `make test-small.stall_stuck` |
| no path from a stream input to `s_axis_tready` | no combinational path at the block edge | OpenSTA on `gq_ingest` synthesized alone finds no path from the 66 `s_axis_*` inputs to `s_axis_tready`, and the fan-in of the pin is the port copy of the reset synchronizer and the three copies of the input slice's full flag | `make synth SYN_UNIT=gq_ingest` with `report_checks -from` and `-through` on its netlist |
| proofs | pass, every cover point reached | `arm` and `vote` by induction (depth 20), `seq` by induction (depth 24) with single-copy upsets of the deadline timers in any cycle masked by the vote, a free recovery pulse whose flush marks and running mask are proved, a late or lost decision and a trigger that meets the full queue each raising exactly one miss, and an evaluation whose decisions all come in time raising none. 45 of 45 cover points reached (arm 12, vote 9, seq 13 and 11) | `make formal` |
| line and branch coverage of `rtl/` | 90 % each, every cover point hit | lines 99.8 %, branches 99.8 %, 40 of 40 cover points, from 123 runs (the unit tests and the default build) | `make coverage` |
| mutants (deliberate test bugs, each applied to a copy) | every row killed or proved equivalent, at most two waived | the table holds 31 rows, 14 control and 17 data (see `dv/mutants/README.rst`). 30 killed and `m11` proved equivalent with eqy, none waived. `m09` left the table because its line is gone and `m59` was drawn for it | `make mutants` |
| CI command, eight cores | half an hour | 3,644 s, on cores shared with two layouts and a whole-block synthesis, so over the target. `make test coverage` took 2,541 s, the lint, elab, formal and model group 3,644 s (the `seq` proof and its cover tasks are the longest) and `make mutants` 3,223 s. The run of commit 0bd0d2a, with eight idle cores and fewer tests, took 1,119 s | `.ci/run` |

The cases for which the specification fixes an outcome are listed with their
measured figures under Specified cases in
[doc/test_plan.rst](doc/test_plan.rst).

### Synthesis

Sign-off runs on ASAP7 with the stock OpenROAD flow (`FLOW_HOME`), outside
CI, from one configuration and SDC in `syn/`. The SDC gives every data port a
maximum delay of 20 % of the period, and a minimum delay of 5 % on the inputs
and -5 % on the outputs. Every output driven by a flop must therefore hold its
data 150 ps past the clock edge, and an input is taken to change no earlier
than that, so the hold budget closes at the edge between two units.

The default, small and large builds were synthesized whole at 3.0 ns with the
current SDC on the RTL of commit 0e54d8d, which is the current RTL, and `make
synth` timed each netlist at both corners. Each ran with two cores, on eight
cores shared with the other syntheses, up to five layouts and the gate-level
checks, so their times are longer than on a quiet machine. The peak memory is
that of the whole target, whose timing step needs more than synthesis itself
(Yosys peaked at 2.3 GB in the default build, 1.3 GB in the small and 2.3 GB
in the large). The hold figures are taken with an ideal clock. Their worst
paths end at the output ports, where the clock-to-output delay of a flop
cannot meet the hold budget until layout adds hold buffers, so they are no
check.

| build | RTL | cells | area (um2, with macros) | flops | fakeram macros | setup WC / BC (ps) | hold WC / BC (ps) | failing setup endpoints | synthesis time, peak memory | make target |
|---|---|---|---|---|---|---|---|---|---|---|
| default | 0e54d8d | 952,331 | 188,283 | 117,485 | 106 | +1,213 / +1,829 | -70 / -112 | none at WC or BC | 1 h 34 min, 2.8 GB | `make synth` |
| small | 0e54d8d | 551,228 | 121,274 | 53,832 | 70 | +1,360 / +1,937 | -70 / -112 | none | 1 h 12 min, 1.7 GB | `make synth SYN_BUILD=small` |
| large | 0e54d8d | 977,782 | 233,446 | 119,383 | 166 | +1,170 / +1,916 | -70 / -112 | none | 1 h 46 min, 2.8 GB | `make synth SYN_BUILD=large` |

The copy check of `make synth` finds three flops for every voted bit, and the
voted copies of each netlist are counted in [doc/signoff.rst](doc/signoff.rst).

### Layout

Every build is far past 40,000 cells, so `make pnr-all` lays out the units of
the default build one at a time, and a unit past 40,000 cells as its
sub-units. Hold is repaired after clock tree synthesis with a 20 ps margin
(`syn/cts_hold.tcl`). The seven units of `PNR_UNITS` whose RTL the
single-upset mend changed (`gq_hist_ring`, `gq_hist_ring0`, `gq_pm_mem`,
`gq_wstore_bank`, `gq_crc_walk`, `gq_regs_bank` and `gq_dma`) were laid out
again on it with the current SDC by `make pnr`, each with every net routed,
no router DRC violation and no negative setup or hold slack at WC or BC at
3.0 ns. The layout of `gq_hist` at the small build, which contains the rings, was
started on the mended RTL (commit 324e492) and did not finish: detailed
routing reached 0 violations after 2 h 42 min, and the make was terminated
during the router's post-processing, so it wrote no routed layout and no
timing. Its row still holds its layout of the RTL before the mend. The other 22 units are unchanged since their
layouts, which meet the same checks timed with the current SDC by `make
pnr-sta`. The glue outside the laid-out units is in no layout. No ECO
scripts or patches exist in the tree. The figures, commands and RTL of every
unit are in [doc/signoff.rst](doc/signoff.rst).

### Gate-level checks

The netlists of commit 0e54d8d, whose RTL is the current one, pass the
gate-level checks: the small one `make gl-reset` and `make gl-smoke`, whose
last step is the armed end-to-end test of `make gl-e2e`, and the default one
`make gl-reset GL_BUILD=default`. The smoke and armed end-to-end tests run
against the reference model with the ready monitor on (24 of 24 and 105 of
105 scores equal to the model). Single-copy upsets of voted flops in the
netlist leave every output pin as it was, and the two-copy controls change
the pins and fail the test. The figures are in
[doc/signoff.rst](doc/signoff.rst).

### Release state

Release 1.0 is not claimed for this RTL, because single flops of the
post-mortem drain and of the APB request can still cause a hang or a lost or
wrong result, as listed in [doc/known_issues.rst](doc/known_issues.rst). A
flip inside a running drain can leave it busy until reset, with the buffer
frozen and every later trip counted as a missed capture. A flip of the drain's
read queue count between drains makes every later drain read wrong records
until reset. A flip of the APB request's valid flag in a setup cycle repeats
the previous access and drops the host's own. Scores, permits and arming are
not affected by any of them.

One upset of a single flop can no longer rewrite a SECDED memory with valid
check bits or stop a walk or a bank port command. The init flag of every
memory, the walk's state, the bank port handshake and the post-mortem freeze
and count flags are voted. Each scrubber keeps its write-back as code words,
and every group of its control flops that can lead to a write, and the bank
port request copy of each weight bank, carries a parity guard, so that one
upset drops a write at most. The unit tests `wstore_seu_*`, `hist_seu_*`,
`pm_seu_*`, `regs_seu_*` and `regs_port_seu_*` upset each of these flops at
the moment that matters, and the top-level tests `default.seu_mem_ctl` and
`default.seu_port` do it under the stream with the block armed, every score,
permit and record equal to the model. On the RTL before the mend the init,
write-back, walk and port cases fail.

A weight bank flags a double-bit error within the tick at 2 MS/s for every
`SKEW_LIMIT`. A stream faster than that can keep four or more evaluations
back to back, as a controller may when it sends windows held back while
`SKEW_LIMIT` is raised above its pause, and can then put their loads into
one scrub pass of the active bank. A double-bit error past the image can
then be flagged after the tick (1,433 cycles in `c5_32_5` and 1,398 in
`c4_32_4`, by the cycle model and probe runs of design review row 67). In
the large build a trigger in the first 1,100 cycles after reset can decide
more than 800 cycles after its tick while the block cannot yet be armed.

## Known issues

Every failing check, missed target, feature not built yet and weakness found
by a test, a probe or by reading is listed with its reason in
[doc/known_issues.rst](doc/known_issues.rst).
