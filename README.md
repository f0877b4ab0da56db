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
  selected by its file list `rtl/build_<name>.f`. Ten builds are tested
  (see Builds).
- Per-cavity stream checks for gap, order and stale data with per-cavity
  timers, resynchronization on the next window, and disabled cavities
  dropped.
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
  clear-key window and the sequencer's queue, schedule and deadline timers
  are voted too.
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
| `doc/` | specification, design review, test plan |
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

`.ci/run` of commit 251543a passed in 1,268 s on this eight-core machine
with nothing else running: `make test coverage` 922 s, the checks 1,264 s
(the `seq` proof and its cover tasks are the longest) and `make mutants`
1,031 s.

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
requirements' figures. Every test named here passed in the `.ci/run` of
commit 271fa47, the landed RTL, and the figures of the latency, SRAM upset,
proof, coverage and mutant rows were read from that run. The other figures
were read from earlier runs of the same tests, before commit 2081727, and
were not read again.

### Targets

| quantity | target | measured | make target |
|---|---|---|---|
| network decision to permit drop at the pins under APB writes, DMA backpressure, scrubbing and injected single-bit errors | at most 800 cycles after the trigger reference cycle | default 582 (over 24 network drops in the run), large (8, 32, 8) 775 | `make test-default.seu_sram`, `make test-large.seu_sram` (`LATENCY` line) |
| the same, worst over every test of a build | at most 800 | default 582, large 775, small 117, c3_16_8 203, c5_32_5 326, c2_16_7 177, c8_16_6 204, c4_32_4 245, c6_16_5 155, c7_32_7 603 | `make test` (`LATENCY` line of each `build/top/<build>/*/run.log`) |
| network decision latency, small build, unit level | at most 800 at the pins | 115 to the decision strobe | `make test-hist_small` |
| backstop trip to permit drop at the pins | at most 48 cycles after the sample's beat | 27 to 31, 27 on a quench collapse | `make test` (`default.pd_residual`, `default.dr_gap_backstop`, `default.dr_permit_rule`, `default.policy_trip`) |
| scores against the C model | bit exact | no mismatch in any passing top-level test | `make test` |
| scores within 2 LSB of the float64 model | 99 % of ticks | worst record per weight set, over all twenty scenario records: default 100 %, small 100 %, large 99.56 %, c3_16_8 99.56 %, c5_32_5 99.11 %, c2_16_7 100 %, c8_16_6 99.17 %, c4_32_4 100 %, c6_16_5 100 %, c7_32_7 100 % | `make model-float` |
| network against onnxruntime | within 1 LSB | every score of the ten weight sets on the twenty scenario records | `make model-onnx` |
| single-bit errors in SRAM | no score or permit changes | default: 240 planted (60 weight bank, 120 history, 60 post-mortem), every score, record and drain bit exact, every error counted by its class counter, counters 63, 120 and 60 (large 66, 120, 60). Passes on the other eight builds too | `make test-default.seu_sram` and the `seu_sram` test of each build |
| double-bit error in the deepest ring | flagged and disarmed within one tick (1,332 cycles) | flag 55 cycles after planting a word read as x[t-2d], 97 for x[t-d], 461 for a word only the scrubber reaches. No network trip afterwards, and the refill restarts and the block re-arms only after the full refill | `make test-default.dbe_deep_history` |
| one upset copy of any voted register | no score, permit or record changes | default: 922 register upsets drawn from every voted register (among them the sequencer's six groups, and 38, 38, 36 and 38 on the walk's bank and done, the previous bank and the walk start), 544 decision-copy and 360 permit-copy upsets, none changing a pin, score or record. The two-copy controls restart every refill count, drop the permit, clear the armed state and raise one deadline miss. Large: 3,429 register, 2,022 decision-copy and 1,352 permit-copy upsets with no change, and the same controls | `make test-default.seu_voted`, `make test-large.seu_voted` |
| proofs | pass, every cover point reached | `arm` and `vote` by induction (depth 20), `seq` by induction (depth 24) with single-copy upsets of the deadline timers in any cycle masked by the vote, a late or lost decision and a trigger that meets the full queue each raising exactly one miss, and an evaluation whose decisions all come in time raising none. 42 of 42 cover points reached (arm 11, vote 9, seq 11 and 11), `seq` through a second evaluation at step 245 | `make formal` |
| line and branch coverage of `rtl/` | 90 % each, every cover point hit | lines 99.5 %, branches 99.5 %, 40 of 40 cover points, from 79 runs (the unit tests and the default build) | `make coverage` |
| mutants (deliberate test bugs, each applied to a copy) | every row killed or proved equivalent, at most two waived | the table holds 32 rows, 15 control and 17 data (see `dv/mutants/README.rst`). 31 killed and `m11` proved equivalent with eqy, none waived | `make mutants` |
| CI command, eight cores | half an hour | 1,268 s | `.ci/run` |

### Specified cases

| case | expected | measured | make target |
|---|---|---|---|
| energy balance on steady cavities | every 128-sample mean of Pd within 1/8 of the forward term | largest 0.071 over 100 blocks, and the collapse lifts it to 19.8 times the forward term | `make test-default.pd_residual` |
| trip records on clear and re-trip | one record per trip edge, in order | 208 cases in the unit test (8 cavities, offsets 0 to 12, two orders). At the top level 8 cavities with policy, burst and backstop re-trips | `make test-ctrl`, `make test-default.trip_retrip` |
| windows back to back at the full AXI rate | no trigger lost, one deadline miss at latency `DEADLINE` + 1 for every evaluation whose decisions are late | unit test: 150 windows, 150 evaluations, 1,200 late decisions, 150 misses, and a trigger dropped from the queue raises its miss in the next cycle. Top level: a burst of 12 windows, no window lost, 14 evaluations, 13 of them late and 13 misses | `make test-overrun`, `make test-default.stream_overrun` |
| three windows at the full AXI rate after a pause of two windows, every cavity enabled (`SKEW_LIMIT` 2,000 for the pause) | no fault, no lost trigger, scores equal to the model, the specified deadline misses | no fault, one evaluation per window, no score mismatch, 3 late evaluations (latencies 1,075 and 1,571, and 995 for the first window after the burst) and 3 misses, as the model gives | `make test-default.burst_catchup` |
| deadline miss with `DEADLINE` below the schedule | one miss per evaluation, and `DEADLINE_MISS` and `DISARM_CAUSE` change at the edge ending latency `DEADLINE` + 1 | as specified, read at latencies 17 and 18 with `DEADLINE` 16 | `make test-default.deadline_miss` |
| a decision withheld at the sequencer's output, once of the last cavity while armed and once of cavity 2 | exactly one miss for that evaluation and none in the seven after, no decision reaches the cavity | one miss each and none in the seven evaluations after. `SCORE` of the withheld cavity unchanged, and `DEADLINE_MISS`, `DISARM_CAUSE`, `SCHED_ERR` and the drained tick records equal to the model. The queue's two-copy control drops a waiting trigger, which raises one miss and none in the seven evaluations after. 155 evaluations, 1,240 scores, no mismatch | `make test-default.deadline_lost_decision` |
| one upset of a tag, valid, first, last or take flop of a MAC pass, or of one copy of the feed's voted state | no decision lost, added or moved, and one schedule error per pass flip, counted once, with the specified disarm and refill restart | 24 flips (18 on pass flops of the array, requantizer and head, 6 on feed copies) gave 18 schedule errors, each counted in `SCHED_ERR` with `IRQ_STATUS.ECC_UNCORR` and `DISARM_CAUSE.ECC` and at most one refill restart, none from a feed copy. One decision per cavity per evaluation at the sequencer's output throughout, and scores equal to the model except those of cavities hit by a flip that can change data | `make test-default.seu_tags` |
| one upset of a single flop (counter, sticky status, swap count, APB request, latency counter, backstop stage, walk accumulator, ingest) while armed | only the effect that "Single upsets" names | default: 41 flips, all as specified (2 backstop hits raised, 4 latency figures moved, 3 walk swaps failed the digest, 2 protected writes failed the digest), 465,155 cycles. Small: 57 flips including all 22 ingest flops, three of them outside the specification (see Known issues), 599,869 cycles | `make test-default.seu_single`, `make test-small.seu_single` |
| stream fault of an armed block | refill restarts, a window completed before the fault is invalid, no arming before `RF` new valid evaluations | as specified over 263 evaluations with no score mismatch | `make test-default.fault_refill` |
| closing beat 0 against the window buffer of its parity | waits while that buffer is held by another window | waited 951 cycles, past the end of the evaluation that held it | `make test-default.parity_stall` |
| stale timers while a beat waits on `s_axis_tready` | idle and completion timers hold, the skew timer runs | unit test: ready, faults and triggers equal to the testbench's own stream reference in every cycle, over directed cases (a corrupt closing beat and a silent cavity released by the skew timer in a stall, idle limits reached as a stall starts, limit writes in and out of a stall, misframed closing beats) and a random stream of 2,000 sample instants (11 skew declarations in stall cycles, 60 stall cycles that held a timer back from its limit). Top level: no stale fault over 1,814 stall cycles, the longest 496, with counters, causes and `DISARM_CAUSE` equal to the model | `make test-overrun`, `make test-default.stale_stall` |
| skew declarations in a stall and at its edges, and misframed closing beats that wait | declaration cycle, faults, causes, `s_axis_tready` and scores as specified | a declaration inside a stall, in the cycle a stall starts, in its last cycle and in the cycle its beat is accepted, and a lone beat 0, a cavity index past the build and a beat 1 without `TLAST` that wait. Counters, causes, `DISARM_CAUSE` at the edge and scores equal to the model, and the waits equal to the specification's rule | `make test-default.stall_skew`, `make test-default.stall_edges`, `make test-default.stall_misframe` |
| a cavity whose source lags by two and then three windows while no window is open | that cavity takes the order fault, no other cavity faults | 9 closing samples of cavity 7 behind the last triggered window: `FAULT_ORDER` 9, `FAULT_CAV[7]` 9, order cause on cavity 7 only, and evaluations, causes and scores equal to the model | `make test-default.order_lag`, `make test-overrun` (lags of 2, 3, 4,095 and 4,096 windows, the wrap at 8,192, an outage) |
| a `CAV_EN` write that disables the last cavity still expected | reference cycle the cycle after the write completes, latency from it | reference cycle and latency (`MAX_LATENCY`, tick records) equal to the model | `make test-default.cav_en_release` |
| disarm event at the edge of an arming swap | the bank changes, the flag stays clear, `ARM_STATUS` bit 12 reads 0 | as specified for an event one edge before, at and one edge after the swap | `make test-default.swap_edge_event`, `make test-ctrl` |
| trip records into a full FIFO | a `TRIP_POP` in the trip cycle or the push cycle frees an entry, a later one does not, and `IRQ_STATUS.TRIP` is set for every edge | 5 cases. FIFO state, `TRIP_COUNT`, `IRQ_STATUS` and all five words of every popped record equal to the model | `make test-default.trip_fifo_full` |
| bank port at the APB edges | `BANK_CMD` done at most 40 cycles after the init pass, every other access in the cycle after setup | first `BANK_CMD` after reset done 513 to 515 cycles after the first cycle. Two runs of 220 transfers with no idle cycle (idle and beside an evaluation) waited 4 cycles at most. Every word read back through a read command and `BANK_DATA` equal to the model, and a `BANK_DATA` write right after a read command wins over the loaded word | `make test-default.regs_access` |
| network trip on a quench record with thresholds fixed per weight set | one trip, of the quench cavity, inside its precursor | default: evaluation 182 of 150 to 199, permit drop 523 cycles after the reference. Small: 76 of 50 to 99, 117 cycles. c2_16_7: 307 of 280 to 329, 177 cycles | `make test-default.e2e_quench`, `make test-small.e2e_quench`, `make test-c2_16_7.e2e_quench` |
| post-mortem drain, memory always ready | | 6,164 cycles for 6,160 beats | `make test-pm` |

## Sign-off

Sign-off runs on ASAP7 with the stock OpenROAD flow (`FLOW_HOME`), outside
CI, from one configuration and SDC in `syn/`.

### Synthesis

The default and small builds were synthesized at 3.0 ns on the RTL of commit
1aab576, which the RTL on main equals. The large build was last synthesized
on the RTL of commit 3bc9706, before the weight register set was split into
column modules and the arm monitor's disarm pulse became combinational. Hold
figures are with an ideal clock.

| build | RTL | cells | area (um2, with macros) | flops | fakeram macros | setup WC / BC (ps) | hold WC / BC (ps) | failing endpoints | run time, peak memory | make target |
|---|---|---|---|---|---|---|---|---|---|---|
| default | 1aab576 | 931,683 | 186,373 | 116,034 | 106 | +1,178 / +1,535 | +67 / +25 | none at WC or BC | 63 min, 5.4 GB | `make synth` |
| small | 1aab576 | 541,848 | 120,079 | 53,207 | 70 | +1,384 / +1,646 | +67 / +30 | none | 43 min, 3.2 GB | `make synth SYN_BUILD=small` |
| large | 3bc9706 | 960,784 | 231,441 | 117,615 | 166 | +1,162 / +1,564 | +67 / +25 | none | | `make synth SYN_BUILD=large` |

The copy check of `syn/sta.tcl` (in `make synth`) finds three flops for every
voted bit. The default netlist has 239 `gq_tmr_reg` instances (6,000 bits),
among them the deadline timers (78 bits), the two trigger queue entries (34
bits each), the sequencer's and the output schedule's voted state (30 and 22
bits) and the history unit's window events and feed (21 and 23 bits), and 96
decision and 12 permit bits, each in three copies. Each of its 27 permit pins
is driven from its own copy. The small netlist has 71 instances (1,368 bits).

### Layout

Every build is far past 40,000 cells, so `make pnr-all` lays out the units of
the default build one at a time from the same configuration and SDC. Units
past 40,000 cells are laid out as their sub-units: the feature front end as
`gq_sample_calc`, `gq_decimate` and `gq_featmap`, the weight store as
`gq_wstore_bank`, the MAC array as `gq_mac_row`, the requantizer as
`gq_requant_lane`, the history unit as its rings and refill, the registers as
`gq_regs_cfg`, `gq_regs_cnt` and `gq_regs_bank`, and the post-mortem as
`gq_pm_mem`. The weight register set is laid out as one of its eight columns
(`gq_wregs_lane`) and its constant set (`gq_wregs_const`). These two, the
whole history unit and the configuration registers are laid out at the small
build. Every data input and output carries a maximum delay of 20 % and a
minimum delay of 5 % of the clock period, counted from a virtual launching
clock with 22 ps of source latency.

The glue outside the laid-out units is in no layout: `gq_net`, `gq_wstore`,
`gq_pm`, `gq_feature`, `gq_requant`, `gq_regs` and `gq_wregs` outside their
sub-units, the slice counter of `gq_mac_array` and the wiring of `gq_top`.

The table holds the 28 units of `PNR_UNITS` that are laid out, each with
every net routed, no router DRC violation and no negative slack at WC or BC.
The RTL column names the commit the layout ran on. The RTL of every one of
these modules on main differs from it in comments at most, except where the
row says otherwise.

| unit | build | cells | macros | area (um2) | unrouted nets | DRC | setup WC / BC (ps) | hold WC / BC (ps) | RTL | command |
|---|---|---|---|---|---|---|---|---|---|---|
| `gq_permit` | default | 99 | 0 | 10.7 | 0 | 0 | +2,210 / +2,307 | +113 / +142 | a2a0f6a | `make pnr PNR_UNIT=gq_permit` |
| `gq_vote` (utilization 15 % for 396 pins) | default | 495 | 0 | 41.9 | 0 | 0 | +1,680 / +1,733 | +391 / +357 | 8b2ba2d | `make pnr PNR_UNIT=gq_vote` |
| `gq_timebase` | default | 590 | 0 | 67.2 | 0 | 0 | +2,056 / +2,237 | +93 / +45 | 8b2ba2d | `make pnr PNR_UNIT=gq_timebase` |
| `gq_arm` | default | 1,357 | 0 | 154.0 | 0 | 0 | +1,371 / +1,594 | +53 / +42 | 99b782e | `make pnr PNR_UNIT=gq_arm` |
| `gq_decide` | default | 1,588 | 0 | 167.1 | 0 | 0 | +1,692 / +2,064 | +80 / +123 | 0730579 | `make pnr PNR_UNIT=gq_decide` |
| `gq_outsched` | default | 666 | 0 | 78.7 | 0 | 0 | +1,577 / +1,686 | +82 / +37 | 0730579 | `make pnr PNR_UNIT=gq_outsched` |
| `gq_regs_bank` | default | 34 | 0 | 3.3 | 0 | 0 | +1,636 / +1,712 | +110 / +50 | 0730579 | `make pnr PNR_UNIT=gq_regs_bank` |
| `gq_regs_cnt` | default | 7,998 | 0 | 1,092.6 | 0 | 0 | +724 / +1,288 | +45 / +41 | 0730579 | `make pnr PNR_UNIT=gq_regs_cnt` |
| `gq_ingest` | default | 5,013 | 0 | 687.4 | 0 | 0 | +1,077 / +1,463 | +32 / +40 | a2a0f6a | `make pnr PNR_UNIT=gq_ingest` |
| `gq_seq` | default | 5,130 | 0 | 624.6 | 0 | 0 | +1,553 / +1,676 | +27 / +42 | 8b2ba2d | `make pnr PNR_UNIT=gq_seq` |
| `gq_head` | default | 13,725 | 0 | 1,661.7 | 0 | 0 | +1,030 / +1,782 | +33 / +22 | a2a0f6a | `make pnr PNR_UNIT=gq_head` |
| `gq_hist_ring0` | default | 7,943 | 0 | 1,239.3 | 0 | 0 | +1,327 / +1,891 | +43 / +34 | 0730579 | `make pnr PNR_UNIT=gq_hist_ring0` |
| `gq_wregs_lane` (on main its two always blocks take separate loop variables) | small | 9,039 | 0 | 1,248.8 | 0 | 0 | +1,694 / +2,051 | +37 / +41 | 0730579 | `make pnr PNR_UNIT=gq_wregs_lane PNR_BUILD=small` |
| `gq_wregs_const` | small | 11,867 | 0 | 1,761.4 | 0 | 0 | +956 / +1,331 | +37 / +51 | 99b782e | `make pnr PNR_UNIT=gq_wregs_const PNR_BUILD=small` |
| `gq_mac_row` | default | 5,010 | 0 | 612.4 | 0 | 0 | +1,537 / +2,003 | +109 / +54 | 99b782e | `make pnr PNR_UNIT=gq_mac_row` |
| `gq_pm_mem` | default | 8,303 | 10 | 8,009.0 | 0 | 0 | +1,307 / +1,886 | +12 / +3 | 99b782e | `make pnr PNR_UNIT=gq_pm_mem` |
| `gq_trip_fifo` | default | 14,960 | 0 | 2,046.2 | 0 | 0 | +929 / +1,395 | +27 / +50 | 0730579 | `make pnr PNR_UNIT=gq_trip_fifo` |
| `gq_sample_calc` | default | 43,699 | 0 | 6,130.9 | 0 | 0 | +517 / +1,692 | +52 / +23 | 1aab576 | `make pnr PNR_UNIT=gq_sample_calc` |
| `gq_regs_cfg` | small | 23,613 | 0 | 2,940.8 | 0 | 0 | +773 / +1,288 | +48 / +50 | 0730579 | `make pnr PNR_UNIT=gq_regs_cfg PNR_BUILD=small` |
| `gq_reset_sync` | default | 17 | 0 | 2.0 | 0 | 0 | +2,214 / +2,314 | +75 / +34 | before b287707 | `make pnr PNR_UNIT=gq_reset_sync` |
| `gq_backstop` (utilization 15 % for 879 pins) | default | 2,505 | 0 | 222.2 | 0 | 0 | +1,348 / +1,937 | +106 / +56 | before b287707 | `make pnr PNR_UNIT=gq_backstop` |
| `gq_refill` | default | 1,651 | 0 | 183.0 | 0 | 0 | +1,947 / +2,191 | +46 / +97 | before b287707 | `make pnr PNR_UNIT=gq_refill` |
| `gq_crc_walk` | default | 6,946 | 0 | 1,095.7 | 0 | 0 | +2,038 / +2,220 | +62 / +38 | before b287707 | `make pnr PNR_UNIT=gq_crc_walk` |
| `gq_dma` | default | 10,816 | 0 | 1,517.5 | 0 | 0 | +1,722 / +2,115 | +29 / +46 | before b287707 | `make pnr PNR_UNIT=gq_dma` |
| `gq_requant_lane` | default | 8,173 | 0 | 1,006.5 | 0 | 0 | +935 / +1,708 | +61 / +33 | before b287707 | `make pnr PNR_UNIT=gq_requant_lane` |
| `gq_decimate` | default | 11,465 | 0 | 1,764.3 | 0 | 0 | +1,556 / +2,028 | +35 / +45 | before b287707 | `make pnr PNR_UNIT=gq_decimate` |
| `gq_featmap` | default | 4,612 | 0 | 594.6 | 0 | 0 | +1,290 / +1,880 | +38 / +34 | before b287707 | `make pnr PNR_UNIT=gq_featmap` |
| `gq_hist_ring` (layer 5, 512 words per port) | default | 9,155 | 10 | 8,089.3 | 0 | 0 | +1,263 / +1,837 | +54 / +12 | before b287707 | `make pnr PNR_UNIT=gq_hist_ring` |

Notes on the rows:

- `gq_hist_ring` takes a hold margin of 20 ps in its post-CTS repair, which
  placed 2,539 hold buffers and took 100 min.
- `gq_backstop` and `gq_vote` are bound by their pins, so their cores are
  sized at 15 % utilization. At 40 % the pins of `gq_backstop` could not be
  placed.
- `gq_dma` was laid out with the register map include from before it gained
  the `SCHED_ERR` offset, which that unit does not read.
- Detailed routing took 20 to 100 minutes for 5,000 to 15,000 cells on this
  eight-core machine while five layouts, two syntheses and the tests shared
  it. Peak memory was 1 to 6.4 GB per unit. `gq_sample_calc` (43,699 cells)
  took 174 minutes in all with three routing threads and a 14.1 GB peak.
- `gq_trip_fifo` and `gq_regs_cfg` resumed detailed routing from the global
  route of a run on the same RTL and SDC that had been stopped for time.
  `gq_regs_cfg` at the default build has 113,364 cells, about 34 GB by the
  observed memory rate, so `PNR_UNITS` takes its one-cavity small build
  (7.6 GB peak).

Units of `PNR_UNITS` not laid out, with their attempts:

| unit | attempts | outcome |
|---|---|---|
| `gq_wstore_bank` | 2 | Both stopped in detailed routing for memory, with no routed figure. The first ran the machine out of memory at a 9.3 GB peak beside other builds. The second was stopped at 10.4 GB, 60 % into the first routing pass with 2,054 violations, when the machine had 0.4 GB left |
| `gq_hist` (small) | 1 | 37,246 instances and no macros at the small build. Stopped for time in the pin access of detailed routing, 52 minutes after it started, with placement, clock tree and global routing done. By the rate of `gq_sample_calc` it needs about two more hours |

### Gate-level checks

The gate-level checks ran on the small build's netlist of commit 1aab576,
whose RTL main equals, with the testbench of that commit. The ready monitor
and the armed-flag comparison came later and have not run on a netlist. Both
targets take an existing netlist as it is, so `make synth SYN_BUILD=small`
comes first after an RTL change.

| check | target | measured | make target |
|---|---|---|---|
| netlist from unknown state in Icarus | every control output known after reset | pass, 3,000 cycles after reset, 541,848 cells. 15 min, 5.8 GB peak | `make gl-reset` |
| netlist running the smoke test against the reference model | pass | 38,349 cycles, 25 of 25 scores equal to the model, 0 errors | `make gl-smoke` |
| single-copy upsets of voted flops in the netlist | no output pin changes | 19 upsets (armed flag copy b, trip latch copy 1, permit phase copy 1). Smoke passes and the trace of every output pin (10,736 changes) equals the clean run. The two-copy control (25 upsets) changes the trace and fails the smoke test with 12 errors | `make gl-smoke` |
| netlist running the armed end-to-end test against the reference model | pass, and a single-copy upset of the armed flag leaves every pin as it was | `e2e_quench` over 144,803 cycles, armed at cycle 48,193, 105 of 105 scores equal to the model, permit drop 117 cycles after the model's trip at cycle 106,549. Copy b of the armed flag flipped 100 cycles after arming leaves the voted flag at 1, the test passes and the pin trace (28,090 changes) equals the clean run. With copies b and c flipped the flag clears and the permit stays up through the model's trip, so the test fails with 16 errors | `make gl-e2e` (also the last step of `make gl-smoke`) |
| random initial state in the netlist block libraries | each library takes `+verilator+rand+reset` and the seed | a probe of the DMA library before reset read all zeros with `rand+reset+0`, all ones with `+1`, and values that repeat for a seed and change with it for `+2`. Only seed 1 is run | probe outside the suite, on the netlist of commit 3bc9706 |

`make gl-smoke` with `gl-e2e` took 85 min here, most of it the 35 block
libraries, with a 1.7 GB peak.

## Known issues

Each line is a failing check, a missed target, a feature not built yet or a
weakness found by a test, a probe or by reading.

### Sign-off

- Release 1.0 is not claimed. `gq_wstore_bank` missed its layout in two
  attempts, both out of memory in detailed routing, `gq_hist` (small) has
  not been laid out, and the glue outside the laid-out units is in no
  layout (see Layout). The default and small netlists and the gate-level
  checks are of the landed RTL. Whole-block synthesis took 43 to 63 minutes
  per build here, because ABC runs once for every kept module instance.
- At synthesis the reset net's load pins are given 320 ps, the libraries'
  maximum transition, because the net is unbuffered until placement. Its slew
  of 35.7 ns otherwise ran through the `s_axis_tready` gate into the ingest
  data paths (-8,071 ps on 704 endpoints). The ready gate now takes a copy of
  the synchronizer's last stage with a single load. The real reset tree is
  timed only after layout.
- A unit laid out alone takes its input delays from a virtual launching clock
  with 22 ps of source latency, just below the smallest insertion delay
  measured (22.8 ps at BC in `gq_reset_sync`), while its own flops see 200 to
  400 ps of clock tree. Most input-fed endpoints still need a hold fix (3,492
  buffers after clock tree synthesis in `gq_wstore_bank`). This is an
  artifact of unit-by-unit layout, not of the block.
- The gate-level checks run on the small netlist only. Icarus needed 5.8 GB
  for it, so the default netlist (931,683 cells) would need about 10 GB for
  `make gl-reset GL_BUILD=default`, which this machine cannot spare beside
  other runs.
- `make gl-smoke` verilates each large instance of `gq_top` alone into a
  library with a wrapper, because the whole netlist in one Verilator run needs
  about 25 kB per cell. The wrapper calls the library on every change of its
  clock, reset or inputs. The upset flops sit outside the libraries, so upsets
  reach only the top level's own voted flops.
- `make elab` flattens the design, and Yosys then merges the voted copies.
  Only the synthesis flow, which keeps the hierarchy, preserves them.

### Targets and test scope

- The 800-cycle decision target is met at the specification's stream rate of
  2 MS/s. A controller that keeps the stream ahead of the network is stalled
  for most of an evaluation at every window. Its cavities do not fault stale,
  but evaluations that wait behind others end late and raise deadline misses,
  which disarm the block (13 misses for a burst of 12 windows in
  `default.stream_overrun`, and 3 for three windows caught up after a pause
  in `default.burst_catchup`, at latencies up to 1,571).
- The float64 misses are given in "Measured results" of `dv/model/README.rst`
  as the worst record of each weight set and where the misses fall, not tick
  by tick.
- The weight sets are trained on twelve records of one envelope model, and
  their thresholds (`TRIP_HI`, `TRIP_LO` and `PERSIST`, chosen per set by the
  generator from its training scores) have been tried only on its records.
  onnxruntime requantizes in float32, so an output within about 1e-5 of a
  rounding tie can differ by 1 LSB.
- The steady bound of `pd_residual` is checked on the model's Pd. The block's
  Pd is tied to it through the backstop levels only, not sample by sample.
- No 32-bit counter can saturate in simulation, so saturation is tested in
  the register unit test only.
- `make coverage` counts the unit tests and the default build only. The other
  nine builds run the same RTL with other parameters and carry no counters.
  Unit tests that share a testbench under several parameter sets are counted
  once per set, and the word-2 arm of the record assembly in `gq_pm.v` cannot
  be taken in `pm_small` (a hole of 3 branch points).
- In `cav_en_release` the `CAV_EN` write itself disarms the block, so no
  network trip can follow, and the latency of the released evaluation is
  checked through `MAX_LATENCY` and the tick records, not at the pins.

### Upsets and error counting

- The network datapath is single flops: the feature front end and its window
  buffer, the activation buffers and tap registers, the MAC, requantizer and
  head pipelines, and the weight register set. One upset there can change a
  score, and a history ring then carries the error into the cavity's scores
  for up to the receptive field. Persistence covers a single corrupted score
  only in part. An upset of a control flop that the schedule checks see (an
  accumulate enable, a first or last flag, a tag) disarms the block, but an
  upset of the head's take or first flag gives one wrong score that is taken
  while still armed, because the disarm follows the failing cycle (see
  "Single upsets" in doc/interface.rst).
- Counters, sticky status bits, the APB request registers, the sequencer's
  latency counter, the ingest state, the backstop compare stage and the
  digest walk's accumulator are single flops. `seu_single` upsets them one
  bit at a time while armed and holds each outcome against "Single upsets"
  in doc/interface.rst. The default build draws 6 of the 22 ingest flops,
  the small build flips all of them. The APB request's valid and write flags
  and the beat-0 probe data have no row in "Single upsets", so for them only
  the permits and the armed state are checked. Assertions are off for 8
  cycles after a flip of the valid flag (it raises `pready` with `psel` low,
  which `gq_apb_chk` forbids), from a latency flip until `MAX_LATENCY` is
  cleared, and from an ingest flip until the block agrees with the model
  again. The APB command and error flops were not upset.
- A trigger dropped from the voted queue (two upset copies) raises its miss
  at once, but the rings then take the windows either side of it as
  consecutive while every refill count stays full, so the host can re-arm on
  a receptive field with a missing window. The case is open in section
  "Decisions, deadline monitor and order check" of doc/design_review.rst. By
  reading only, the ingest then releases each window buffer one evaluation
  late until reset.
- `small.seu_single` fails (a known failure in `KNOWN_FAIL`), because three
  single ingest flops do more than the ingest row of "Single upsets" allows
  (one stream fault or one wrong window). An upset of `ing_held_q` stalls the
  stream for good: `s_axis_tready` stays low, no evaluation follows, and no
  fault, miss or disarm is raised, so an armed block keeps its permits up
  while the network and the backstop see no data. This is the most serious
  weakness known. An upset of `ing_open_q` triggers the last window again
  (one evaluation too many, a refill restart and a failing
  `a_one_trigger_per_window`), and one of `ing_have_q` changes the features
  of a valid window. A probe of the default build, outside the suite, found
  two more: an upset of `ing_trig_win_q` makes every cavity's next closing
  sample an order fault and loses that window, and one of `ing_b0_cav_q`
  moves a sample to another cavity, with a gap fault on one and an order
  fault on the other.
- The ingest's trigger flops (`ing_trig`, `ing_trig_slot`, `ing_trig_valid`)
  and its open-window state are single. One upset there can drop an
  evaluation, add one that repeats the last window, or run one on the other
  window buffer. No deadline miss follows, the refill counts stay full and
  the block stays armed, so the rings take a missing or repeated window as
  consecutive (see "Single upsets" in doc/interface.rst). A simulation probe
  of `gq_ingest`, `gq_seq` and `gq_refill` with two cavities, not kept,
  showed all three cases. The release strobe `hs_feat_release` of `gq_hist`
  is single too, and by reading a false release frees a waiting window
  buffer early when the stream runs ahead of the network. Triplicating the
  ingest's control state is a change that has not been made.
- Each `gq_tmr_reg` has one voter, which feeds the repair of all three
  copies, and one `gq_vote` serves the three decision copies. A glitch on a
  voter output at the clock edge therefore loads every copy. This is outside
  the single flipped bit of the requirements.
- `SCHED_ERR` counts the first schedule error of an evaluation only, so two
  upsets in one evaluation count once, as the specification states.
- A word with a single-bit error is counted at every read until it is
  rewritten, as the specification states, so `ECC_CORR_*` counts reads, not
  upsets (`ECC_CORR_WBANK` read 63 for 60 planted errors in
  `default.seu_sram`).

### Stream and ingest

- A `NORM` or `CAL` write restarts the refill of its cavity but does not
  exclude evaluations triggered before it, as the specification does for
  stream faults. With a second window queued, the first armed receptive
  field can therefore hold one window normalized before the write (by
  reading).

- A pause of two windows is longer than the completion limit at the reset
  `SKEW_LIMIT` (1,332 + 192 cycles), so every cavity faults stale, as the
  specification requires. `burst_catchup` therefore raises `SKEW_LIMIT` to
  2,000 before its pause. Its three windows cause no stall, which
  `stale_stall` and `stream_overrun` exercise instead.
- A cavity whose source runs 4,096 to 8,191 windows off the others counts as
  ahead by the modular window compare, so its closing sample opens a new
  window, and the healthy cavities take order faults for as long as that
  source runs.
- `s_axis_tready` depends combinationally on `s_axis_tdata`, because the
  stall rule compares the sequence number of a closing beat 0 with the held
  window buffers. The path from a stream input to its ready is combinational.
- The ingest's window-buffer sequence registers (`ing_held_win_q`) and the
  sequence and cavity registers of beat 0 (`ing_b0_seq_q`, `ing_b0_cav_q`)
  have no reset. They are data registers, written before they are read.

### Checkers and proofs

- The proofs hold at the wrapper sizes only (2 cavities, and 16 channels and
  4 layers for the sequencer). The decision bound of the default and large
  builds is measured by the top-level tests, not proved.
- The decision bound of `gq_seq_fv_chk` (`a_decision_bound`, 784 cycles for
  triggers taken after `INIT_DONE`, as proved) does not count the cycles an
  evaluation waited for the sequencer, because in the default build an
  evaluation that waits behind another can legally exceed it (104 decisions
  in `default.stream_overrun`). The specification gives no figure from the
  start of an evaluation to its decisions, so no bound that also counts the
  waited cycles is asserted.
- `gq_vote_chk` checks the voter at its ports. The `vote` proof's comparison
  of the whole path with a fault-free copy is not one assertion in
  simulation, and follows from `gq_vote_chk` and `gq_decide_chk` together.
  The checker takes its clock from the sibling instance `u_decide0` by an
  upward name, because the voter has no clock. `default.seu_voted` reaches
  a single copy lacking a held trip (the masking case) in only 2 cycles,
  because its decision-copy upsets are drawn at random times.
- The `seq` proof takes single-copy upsets of the deadline timers, but
  loses decisions and queue entries only as two upset copies of the
  decision strobe or of an entry's valid bit would, and its `prove` task
  never loses entry 0 alone while entry 1 waits. After such a loss entry 1
  waits for the next trigger and starts after it, out of arrival order, and
  can raise a miss that the loss caused, which the Latency section rules
  out. With no later trigger it never starts: `make formal-seq-loss0`,
  outside CI, reaches a cover of entry 1 still waiting 176 cycles after the
  loss with the sequencer idle. This needs two upset copies, which the
  single-upset targets do not cover.
- The `seq` proof's `cover_loss` task does not check the properties along
  its traces, because sby's `cover_assert` option made it about three times
  slower.
- A trigger that meets the full queue is sent only by the `deadline` unit
  test and taken only by the `seq` proof. The `overrun` scoreboard and the
  `a_trigger_kept` assertion of `gq_seq_chk` assume the stall of the Trigger
  section and fail on one.
- The branch for a trigger that finds all three deadline timers busy is
  reached only by an upset and stays uncovered, because a trigger that meets
  the full queue takes the full-queue branch first. The sequencer's saturating
  age and latency counters saturate only while no trigger waits, and their
  value is then discarded, so no test can see the saturation.
- The sequencer's trigger ages and latency counters and the deadline timers
  take their width from `GQ_OFS_W`, the name of the trip record's cycle
  offset width, rather than a width of their own.
- The schedule checkers follow a withheld decision, a lost trigger and a
  pass flip only when the testbench reports them. From a reported pass flip
  to the end of that evaluation they excuse the datapath's tags and constant
  halves, and only the check of the tag check itself stays on. A lost
  trigger is modelled with one trigger waiting. `seu_voted` still turns
  assertions off in its two-copy control at the end.

### Reference model and testbench

- The reference model gives `s_axis_tready` for every beat from the
  specification's stall rule, and a monitor holds the pin against it in
  every cycle of every top-level test. The specification bounds the read of
  a window buffer at 64 cycles after the start of its evaluation, which the
  ports do not show, so the monitor checks only that the read ends by latency
  `DEADLINE` + 64 of the reading evaluation. It checks no bound for an
  evaluation that raised a deadline miss or that a miss read back later may
  belong to (`stream_overrun`, `burst_catchup`, `disarm_causes`). A buffer
  released late is seen only where a closing beat 0 of its parity comes
  before that bound, which never happens at 2 MS/s. Only `stall_skew`
  presents a beat that must wait before the holding window triggers, and the
  waiting beat of the stall tests always comes from a disabled cavity or a
  misframed packet, never from an enabled cavity. The `overrun` unit test
  checks the pin against its own stream reference, which was written
  alongside the RTL and is not independent of it. The stall tests take the
  trigger reference cycle from the drained tick records and assume a fixed
  distance from it to the end of a plain evaluation.
- The top-level tests take the edge of an uncorrectable error as two cycles
  before `irq` rises, because the specification does not place the failing
  read, so a block that delayed the registers and `irq` alike would pass.
  `edges` does this in its own code, and the other tests through the
  environment's watch. From the first planted double-bit error, the model's
  armed flag is compared in every cycle with the block's, read through the
  upset agent's hooks on its three copies (the block has no port for it),
  except in the last two cycles of a test. In `dbe_postmortem` the block is
  never armed and no counter read falls within two cycles of an error, so a
  report two cycles late would pass there.
- While a swap is pending (in `dbe_bank`), `irq` is left to the swap and the
  counter is read instead, so an error is placed at the latest edge the reads
  allow, up to three cycles after the block's. The block is disarmed then.
  Two errors of one memory class before the clear of
  `IRQ_STATUS.ECC_UNCORR` completes show as one rise of `irq`, so the second
  would not be reported and the next counter read would fail. None occurred
  in the runs.
- `seu_tags` and `deadline_lost_decision` report a schedule error in the
  cycle in which they see `irq`, and `seu_tags` only after reading the
  refill counts, so the model changes `SCHED_ERR`, `IRQ_STATUS` bit 3,
  `DISARM_CAUSE.ECC` and the armed flag three or more edges after the block
  does.
- `expect_model` in the control tests, and `model_value` and the swap checks
  of `swap_edge_event` in the review tests, ask the model for a register in
  the current cycle. This moves the model ahead of the scoreboard, so an
  event reported afterwards for an earlier cycle would be refused as a
  misuse.
- The `edges` tests place the edge of a schedule error, like that of an
  uncorrectable error, two cycles before `irq` rises, because the
  specification does not place the failing cycle of an upset tag. A swap's
  edge is placed from the distance of the swap before it. A protected write
  cannot be read next to its edge, because the write holds the APB port in
  the cycle before its edge and in the cycle of it.
- The specification does not give the edge at which a ring error restarts
  its owner's refill count. The model restarts it at the error and counts
  each evaluation at its trigger, so after an error between a trigger and
  the end of that evaluation `REFILL` of an enabled owner reads one lower in
  the model than in the block until the count is full. `edges_ecc` therefore
  plants ring errors in a disabled cavity's words, or in the small build
  refills after each one.
- The scoreboard checks the reads of a cycle before a swap of that cycle, so
  a read in the first cycle after a swap's edge would see the state before
  the swap. Only `edges_swap` reports a swap early enough for such reads.
- A ring word of no cavity (word 1 of a layer-0 memory in a one-cavity build)
  is read again by the scrubber before `irq` rises and counts twice, so its
  edge is not tested.
- The `edges` tests run on the default and small builds only.

### RTL, by reading

- `STATUS.INIT_DONE` is built from the history and weight-store init passes
  only, not the post-mortem pass that the specification also counts. The
  passes are all 512 cycles long, so no test can tell.
- A bank-port write to the target bank granted in the cycle of a swap or the
  cycle before takes effect without restarting the walk, so `CRC_RESULT` and
  `ARM_STATUS` bit 8 then describe contents that the bank no longer holds. A
  bank-changing swap never arms, so the block stays safe.
- Naming and constants do not follow the house style everywhere: `gq_decide`,
  `gq_permit`, `gq_trip_fifo` and `gq_arm` have state without the unit
  prefix, `gq_backstop` uses the stage suffix `_b1`, five units define
  `CAV_W` locally, the schedule constants `P0`, `PN` and `AGE_NEW` are
  repeated in `gq_seq`, `gq_outsched` and `gq_deadline`, and a few widths are
  bare numbers (the sequencer's `C_PRE_WAIT` and the top's trip-count
  width). The release logic of `gq_ingest` and some sequencer registers use
  abbreviations.
- Two testbench tasks (`tb_preset` in `gq_regs_cnt`, `tb_upset` in
  `gq_tmr_copy`) and the `arm_swap_done` flop, read by the checkers only,
  sit in the RTL.
- `ing_smp_cav` in `gq_ingest` has no reset. It is qualified by its valid
  bit.

### Tools

- The include files in `rtl/include` turn the formatter off to keep their
  tables aligned, and `dv/top/gq_upset_agent.sv` turns it off for one
  hierarchical path that does not fit on a line.
- The top-level builds run with Verilator's data-flow optimizer off
  (`-fno-dfg`), because its one-hot tables for the SECDED syndromes made
  g++ 12 take about 4 GB and over half a minute for each of two files of the
  small build. Without it the trip FIFO's rank chain (`rise_rank` in
  `gq_trip_fifo`) is reported as a combinational loop (UNOPTFLAT), which
  `dv/top/top.vlt` waives for the simulation builds only. `make lint` and the
  unit and mutant builds keep the optimizer.
