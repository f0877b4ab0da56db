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
  The disarm causes, the digest result, the swap outcome, the refill counts,
  the clear-key window and the sequencer's queue, schedule and deadline
  timers are voted too.
- Decisions and layer-output writes follow the voted schedule. The layer and
  cavity tags that travel with each MAC pass are only checked against it, and
  a mismatch is a schedule error that counts in `SCHED_ERR` and disarms like
  an uncorrectable error.
- A deadline timer for every outstanding evaluation that knows which cavities
  have decided, so a late or lost decision of any cavity raises exactly one
  miss.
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
| `syn/` | elaboration checks, synthesis and layout configuration, gate-level checks |
| `sw/` | C register header `gq_regs.h` |

## Running the tests

The test command, which `.ci/run` calls after installing what it needs, is:

```
make lint test coverage elab formal mutants model-float model-onnx
```

`.ci/run` runs it as three groups at once and fails if any group fails:
`make test coverage` at normal priority with one job per core, and
`make -k formal lint elab model-float model-onnx` and `make mutants` niced
with half as many jobs on the cores that the tests leave idle. Each group
writes `build/ci/<group>.log`, and the logs are printed in that order when
the last group ends, with a table of each group's result and seconds.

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
| `synth`, `pnr`, `gl-reset`, `gl-smoke` | sign-off flow on ASAP7, outside CI |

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

Within `make test` the C++ compile of every Verilator build shares make's
job slots with the test runs. The seven top-level builds are started ahead
of the unit tests, at most `TOP_LANES` (two) at a time in the order of
`TOP_BUILD_ORDER`, and ccache serves the objects that several builds compile
alike. `.ci/run` passed in 880 s on this machine (eight cores, nothing else
running), against the aim of half an hour. The groups took 682 s (`make test
coverage`), 880 s (checks, of which the `seq` cover task is the longest) and
846 s (`make mutants`). A run while layouts and the gate-level smoke test
shared the machine took 1,807 s.

## Measured results

Every figure names the run that measured it. The targets are the
requirements' figures.

| quantity | target | measured | run |
|---|---|---|---|
| network decision to permit drop at the pins under APB writes, DMA backpressure, scrubbing and injected single-bit errors, default build | at most 800 cycles after the trigger reference | 582 over 24 network drops in the same run | `make test-default.seu_sram` (`LATENCY` line) |
| the same, large build (8, 32, 8) | at most 800 | 775 | `make test-large.seu_sram` |
| network decision to permit drop, worst over every test of a build | at most 800 | default 582, large 775, small 117, c3_16_8 203, c5_32_5 326, c8_16_6 204, c2_16_7 177 | `make test` (`LATENCY` line of each `build/top/<build>/*/run.log`) |
| network decision latency, small build | at most 800 at the pins | 115 to the decision strobe | `make test-hist_small` |
| backstop trip to permit drop at the pins | at most 48 cycles after the sample's beat | 27 to 31, 27 on a quench collapse | `make test` (`default.pd_residual`, `default.dr_gap_backstop`, `default.dr_permit_rule`, `default.policy_trip`) |
| scores against the C model | bit exact | no mismatch in any passing top-level test | `make test` |
| single-bit errors in SRAM, default build | corrected, counted, nothing at the ports changes | 240 planted (60 weight bank, 120 history, 60 post-mortem), every score, record and drain bit exact, and every error counted by its class counter within three cycles of its word being rewritten; counters read 63, 120 and 60 (large build 66, 120, 60). Passes on c3_16_8, c5_32_5, c2_16_7 and c8_16_6 too | `make test-default.seu_sram` and the `seu_sram` test of each build |
| double-bit error in the deepest ring, flagged and disarmed | within one tick (1,332 cycles) | flag 55 cycles after planting a word read as x[t-2d], 97 for x[t-d], 461 for a word only the scrubber reaches; no network trip afterwards, refill restart and re-arm only after the full refill | `make test-default.dbe_deep_history` |
| one upset copy of any voted register | no score, permit or record changes | default: 922 register upsets drawn from every voted register (among them the sequencer's six groups, and 38, 38, 36 and 38 on the walk's bank and done, the previous bank and the walk start), 544 decision-copy and 360 permit-copy upsets, none changing a pin, score or record; the two-copy controls restart every refill count, drop the permit, clear the armed state and raise one deadline miss. Large build: 3,429 register, 2,022 decision-copy and 1,352 permit-copy upsets with no change, and the same controls | `make test-default.seu_voted`, `make test-large.seu_voted` |
| scores within 2 LSB of the float64 model | 99 % of ticks on every scenario record | worst record per weight set: default 100 %, small 100 %, large 99.56 %, c3_16_8 99.56 %, c5_32_5 99.11 %, c2_16_7 100 %, c8_16_6 99.17 % | `make model-float` |
| network against onnxruntime | within 1 LSB | every score of the seven weight sets on every scenario record | `make model-onnx` |
| energy balance on steady cavities | every 128-sample mean of Pd within 1/8 of the forward term | largest 0.071 over 100 blocks; the collapse lifts it to 19.8 times the forward term | `make test-default.pd_residual` |
| trip records on clear and re-trip | one record per trip edge, in order | 208 cases in the unit test (8 cavities, offsets 0 to 12, two orders); at the top level 8 cavities with policy, burst and backstop re-trips | `make test-ctrl`, `make test-default.trip_retrip` |
| windows back to back at the full AXI rate | no trigger lost, one deadline miss at latency `DEADLINE` + 1 for every evaluation whose decisions are late | unit test: 150 windows, 150 evaluations, 1,200 late decisions, 150 misses, and a trigger dropped from the queue raises its miss in the next cycle; top level: a burst of 12 windows, no window lost, 14 evaluations over the test, 13 of them late and 13 misses | `make test-overrun`, `make test-default.stream_overrun` |
| deadline miss with `DEADLINE` below the schedule | one miss per evaluation, `DEADLINE_MISS` and `DISARM_CAUSE` change at the edge ending latency `DEADLINE` + 1 | as specified, read at latencies 17 and 18 with `DEADLINE` 16 | `make test-default.deadline_miss` |
| stream fault of an armed block | refill restarts, a window completed before the fault is invalid, no arming before `RF` new valid evaluations | as specified over 263 evaluations with no score mismatch | `make test-default.fault_refill` |
| closing beat 0 against the window buffer of its parity | waits while that buffer is held by another window | waited 951 cycles, past the end of the evaluation that held it | `make test-default.parity_stall` |
| disarm event at the edge of an arming swap | the bank changes, the flag stays clear, `ARM_STATUS` bit 12 reads 0 | as specified for an event one edge before, at and one edge after the swap | `make test-default.swap_edge_event`, `make test-ctrl` |
| trip records into a full FIFO | a `TRIP_POP` in the trip cycle or the push cycle frees an entry, a later one does not, and `IRQ_STATUS.TRIP` is set for every edge | 5 cases; FIFO state, `TRIP_COUNT`, `IRQ_STATUS` and all five words of every popped record equal to the model | `make test-default.trip_fifo_full` |
| bank port at the APB edges | `BANK_CMD` done at most 40 cycles after the init pass, every other access in the cycle after setup | first `BANK_CMD` after reset done 513 to 515 cycles after the first cycle; two runs of 220 transfers with no idle cycle (idle and beside an evaluation) waited 4 cycles at most; every word read back through a read command and `BANK_DATA` equal to the model, a `BANK_DATA` write right after a read command wins over the loaded word | `make test-default.regs_access` |
| stale timers while a beat waits on `s_axis_tready` | idle and completion timers hold, the skew timer runs | unit test: ready, faults and triggers equal to the testbench's own stream reference in every cycle, over directed cases (a corrupt closing beat and a silent cavity released by the skew timer in a stall, idle limits reached as a stall starts, limit writes in and out of a stall, misframed closing beats) and a random stream of 2,000 sample instants (11 skew declarations in stall cycles, 60 stall cycles that held a timer back from its limit). Top level: no stale fault over 1,814 stall cycles, the longest 496, with counters, causes and `DISARM_CAUSE` equal to the model | `make test-overrun`, `make test-default.stale_stall` |
| three windows at the full AXI rate after a pause of two windows, every cavity enabled (`SKEW_LIMIT` 2,000 for the pause) | no fault, no lost trigger, scores equal to the model, the specified deadline misses | no fault, one evaluation per window, no score mismatch; 3 late evaluations (latencies 1,075 and 1,571, and 995 for the first window after the burst) and 3 misses, as the model gives | `make test-default.burst_catchup` |
| a decision withheld at the sequencer's output, once of the last cavity while armed and once of cavity 2 | exactly one miss for that evaluation and none in the seven after, no decision reaches the cavity | one miss each and none in the seven evaluations after each, `SCORE` of the withheld cavity unchanged, `DEADLINE_MISS`, `DISARM_CAUSE`, `SCHED_ERR` and the drained tick records equal to the model; the queue's two-copy control drops a waiting trigger, which raises one miss and none in the seven evaluations after; 155 evaluations, 1,240 scores, no mismatch | `make test-default.deadline_lost_decision` |
| one upset of a tag, valid, first, last or take flop of a MAC pass, or of one copy of the feed's voted state | no decision lost, added or moved; one schedule error per pass flip, counted once, with the specified disarm and refill restart | 24 flips (18 on pass flops of the array, requantizer and head, 6 on feed copies): 18 schedule errors, each counted in `SCHED_ERR` with `IRQ_STATUS.ECC_UNCORR` and `DISARM_CAUSE.ECC` and at most one refill restart, none from a feed copy; one decision per cavity per evaluation at the sequencer's output throughout; scores equal to the model except those of cavities hit by a flip that can change data | `make test-default.seu_tags` |
| a cavity whose source lags by two and then three windows while no window is open | that cavity takes the order fault, no other cavity faults | 9 closing samples of cavity 7 behind the last triggered window: `FAULT_ORDER` 9, `FAULT_CAV[7]` 9, order cause on cavity 7 only, evaluations, causes and scores equal to the model | `make test-default.order_lag`, `make test-overrun` (lags of 2, 3, 4,095 and 4,096 windows, the wrap at 8,192, an outage) |
| a `CAV_EN` write that disables the last cavity still expected | reference cycle the cycle after the write completes, latency from it | reference cycle and latency (`MAX_LATENCY`, tick records) equal to the model | `make test-default.cav_en_release` |
| skew declarations in a stall and at its edges, and misframed closing beats that wait | declaration cycle, faults, causes, `s_axis_tready` and scores as specified | a declaration inside a stall, in the cycle a stall starts, in its last cycle and in the cycle its beat is accepted, and a lone beat 0, a cavity index past the build and a beat 1 without `TLAST` that wait; counters, causes, `DISARM_CAUSE` at the edge and scores equal to the model, the waits equal to the specification's rule | `make test-default.stall_skew`, `make test-default.stall_edges`, `make test-default.stall_misframe` |
| network trip on a quench record with thresholds fixed per weight set | one trip, of the quench cavity, inside its precursor | default: evaluation 182 of 150 to 199, permit drop 523 cycles after the reference; small: 76 of 50 to 99, 117 cycles; c2_16_7: 307 of 280 to 329, 177 cycles | `make test-default.e2e_quench`, `make test-small.e2e_quench`, `make test-c2_16_7.e2e_quench` |
| post-mortem drain, memory always ready | | 6,164 cycles for 6,160 beats | `make test-pm` |
| proofs | pass, every cover point reached | `arm` and `vote` by induction (depth 20), `seq` by induction (depth 24), with a late evaluation raising exactly one miss and an evaluation whose decisions all come in time raising none; 31 of 31 cover points reached (11, 9 and 11), `seq` through a second evaluation at step 245 | `make formal` |
| mutants (deliberate test bugs in copies) | every row killed or proved equivalent, at most two waived | 32 rows: 31 killed, `m11` proved equivalent with eqy, none waived; `m01`, `m27`, `m41` and `m42` left the table when their lines went, and `m52` to `m57` were drawn in their place; `m54` keeps its row at its moved line, and this round `m02`, `m06`, `m08`, `m09`, `m21`, `m22`, `m40`, `m43`, `m46`, `m49` and `m51` took the lines their text moved to; every row killed again on the changed RTL (see `dv/mutants/README.rst`) | `make mutants` |
| CI command, eight cores | half an hour | 3,465 s this round on a machine shared with two layouts and the netlist tests (`make test coverage` 3,052 s, checks 3,465 s, `make mutants` 3,372 s); that run failed `large.seu_voted` alone, on a 64-bit copy compare in the upset agent that the wider deadline timers outgrew, which was fixed before landing and then passed alone (`make test-large.seu_voted`), and its `make coverage` was run after it with the landed exclusions. The last run on an otherwise idle machine took 880 s | `.ci/run` |
| line and branch coverage of `rtl/` | 90 % each, every cover point hit | lines 99.9 %, branches 99.8 %, 40 of 40 cover points, from 73 runs (the unit tests and the default build) | `make coverage` |
| synthesis at 3.0 ns, default build | no negative slack | 936,732 cells, 186,193 um2 with macros, 115,737 flops, 106 fakeram macros; setup WC +1,165 ps, BC +1,564 ps; hold WC +67 ps, BC +25 ps (ideal clock); no failing endpoint at either corner. RTL before the decision-path, deadline and order changes (commit 3bc9706) | `make synth` |
| synthesis at 3.0 ns, large build | no negative slack | 960,784 cells, 231,441 um2, 117,615 flops, 166 fakeram macros; setup WC +1,162 ps, BC +1,564 ps; hold WC +67 ps, BC +25 ps; no failing endpoint. RTL before the decision-path, deadline and order changes (commit 3bc9706) | `make synth SYN_BUILD=large` |
| synthesis at 3.0 ns, small build | no negative slack | 537,141 cells, 119,696 um2, 53,030 flops, 70 fakeram macros; setup WC +1,333 ps, BC +1,643 ps; hold WC +67 ps, BC +30 ps; no failing endpoint. RTL before the decision-path, deadline and order changes (commit 3bc9706) | `make synth SYN_BUILD=small` |
| failing setup endpoints by unit, default build | none | none at WC or BC. The first run with the registered bank write path (before the sequencer's voted state and the stall rule) gave WC +1,187 ps and BC +1,549 ps; the run before it, without that path, -641 ps on 812 endpoints, all from the APB write-data register | `make synth` (`failing setup endpoints` lines) |
| units synthesized alone, default build (ports at the SDC's default delays) | no negative slack | setup WC / BC in ps: `gq_wstore` +1,178 / +1,909, `gq_hist` +1,485 / +1,726 (window events and feed control voted), `gq_requant` +1,639 / +1,791, `gq_wregs` +1,541 / +1,676, `gq_head` +1,204 / +1,815, `gq_seq` +1,684 / +1,745 (with the voted decision strobe and the deadline monitor of one timer per evaluation), `gq_outsched` +1,654 / +1,726, `gq_refill` +2,069 / +2,238, `gq_feature` +794 / +1,636, `gq_ingest` +1,268 / +1,547 (with the modular window compare), `gq_backstop` +1,801 / +2,111, `gq_decide` +1,718 / +2,072, `gq_arm` +1,990 / +2,200, `gq_permit` +2,220 / +2,316, `gq_timebase` +2,169 / +2,289, `gq_trip_fifo` +1,229 / +1,526, `gq_regs` +1,135 / +1,597 (with `SCHED_ERR`), `gq_pm` +1,714 / +1,791, `gq_dma` +1,703 / +2,072 | `make synth SYN_UNIT=<module>`; the units named with a change were synthesized again on the landed RTL, the others on earlier RTL of their own modules, all with the SDC from before its launching clock latency |
| voted copies in the netlist | three flops for every voted bit | default: 235 `gq_tmr_reg` instances (5,906 bits), 96 decision and 12 permit bits, each in three copies, 27 permit pins each from its own copy; large 5,922 bits | `make synth` (copy check of `syn/sta.tcl`) |
| netlist from unknown state | every control output known after reset | pass, small build netlist of the RTL before the decision-path, deadline and order changes (commit 3bc9706, 537,141 cells, synthesized again this round with the same figures), 3,000 cycles after reset; 13.7 min, 5.7 GB peak in the Icarus compile | `make gl-reset` |
| netlist running the smoke test against the reference model | pass | small build netlist of commit 3bc9706, 38,349 cycles, 25 of 25 scores equal to the model, 0 errors; 78.5 min with the block builds this round on a shared machine (62 min of them the block builds), 1.75 GB peak, about 110 s per run | `make gl-smoke` |
| single-copy upsets of voted flops in the netlist | no output pin changes | 19 upsets (armed flag copy b, trip latch copy 1, permit phase copy 1), smoke passes and the trace of every output pin (10,736 changes) equals the clean run; the two-copy control (25 upsets) changes the trace and fails the smoke test with 12 errors | `make gl-smoke` |
| netlist running the armed end-to-end test against the reference model | pass, the armed flag's single-copy upset leaves every pin as it was | small build netlist of commit 3bc9706, `e2e_quench` over 144,803 cycles: 105 of 105 scores equal to the model, network permit drop 117 cycles after the model's trip; copy b of the armed flag flipped 100 cycles after arming, voted flag still 1, test passes and the pin trace (28,090 changes) equals the clean run; the control with copies b and c flipped clears the flag, and the permit keeps toggling through the model's trip, so the test fails with 16 errors; 20.8 min | `make gl-e2e` (also the last step of `make gl-smoke`) |
| random initial state in the netlist block libraries | each library takes `+verilator+rand+reset` and the seed | a probe of the DMA library before reset read all zeros with `rand+reset+0`, all ones with `+1`, and values that repeat for a seed and change with it for `+2`; only seed 1 is run | `make gl-smoke` (probe outside the suite) |
| layout of every unit, default build, one at a time | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC, minimum and maximum delays on every port | 17 of 28 units laid out, all clean, 16 of them on the landed RTL of their modules (the score head's row is of its RTL before this round's change); 11 not laid out (see Known issues) | `make pnr-all`, one unit `make pnr PNR_UNIT=<module>` |
| layout of `gq_reset_sync` (again with the launching clock latency) | the same | 17 cells, 2.0 um2, 0 unrouted, 0 DRC; setup WC +2,214 ps, BC +2,314 ps; hold WC +75 ps, BC +34 ps | `make pnr PNR_UNIT=gq_reset_sync` |
| layout of the permit copy `gq_permit` | the same | 100 cells, 10.8 um2, 0 unrouted, 0 DRC; setup WC +2,209 ps, BC +2,313 ps; hold WC +88 ps, BC +119 ps | `make pnr PNR_UNIT=gq_permit` |
| layout of the voter `gq_vote` (utilization 15 % for its 396 pins) | the same | 495 cells, 41.9 um2, 0 unrouted, 0 DRC; setup WC +1,702 ps, BC +1,755 ps; hold WC +369 ps, BC +335 ps | `make pnr PNR_UNIT=gq_vote` |
| layout of `gq_timebase` | the same | 590 cells, 67.2 um2, 0 unrouted, 0 DRC; setup WC +2,090 ps, BC +2,262 ps; hold WC +71 ps, BC +45 ps | `make pnr PNR_UNIT=gq_timebase` |
| layout of the arm monitor `gq_arm` | the same | 1,359 cells, 154.3 um2, 0 unrouted, 0 DRC; setup WC +1,573 ps, BC +1,699 ps; hold WC +31 ps, BC +42 ps | `make pnr PNR_UNIT=gq_arm` |
| layout of the decision copy `gq_decide` | the same | 1,588 cells, 167.1 um2, 0 unrouted, 0 DRC; setup WC +1,703 ps, BC +2,077 ps; hold WC +57 ps, BC +100 ps | `make pnr PNR_UNIT=gq_decide` |
| layout of the trip FIFO `gq_trip_fifo` | the same | 15,066 cells, 2,055.5 um2, 0 unrouted, 0 DRC; setup WC +948 ps, BC +1,418 ps; hold WC +30 ps, BC +50 ps | `make pnr PNR_UNIT=gq_trip_fifo` |
| layout of the deepest history ring `gq_hist_ring` (layer 5, 512 words per port, 10 fakeram macros placed) | the same | 9,155 cells, 8,089.3 um2, 0 unrouted, 0 DRC; setup WC +1,263 ps, BC +1,837 ps; hold WC +54 ps, BC +12 ps, with the launching clock latency and a hold margin of 20 ps in its post-CTS repair (first attempt of that approach, 2,539 hold buffers, 100 min) | `make pnr PNR_UNIT=gq_hist_ring` |
| layout of the MAC row `gq_mac_row` (earlier run, RTL unchanged since) | the same | 5,010 cells, 612 um2, 0 unrouted, 0 DRC; setup WC +1,564 ps, BC +2,025 ps; hold WC +94 ps, BC +52 ps | `make pnr PNR_UNIT=gq_mac_row` |
| layout of the score head `gq_head` (earlier run, on its RTL before this round's change) | the same | 13,950 cells, 1,680 um2, 0 unrouted, 0 DRC; setup WC +989 ps, BC +1,770 ps; hold WC +35 ps, BC +26 ps | `make pnr PNR_UNIT=gq_head` |
| layout of `gq_decimate` | the same | 11,465 cells, 1,764.3 um2, 0 unrouted, 0 DRC; setup WC +1,556 ps, BC +2,028 ps; hold WC +35 ps, BC +45 ps | `make pnr PNR_UNIT=gq_decimate` |
| layout of `gq_dma` | the same | 10,816 cells, 1,517.5 um2, 0 unrouted, 0 DRC; setup WC +1,722 ps, BC +2,115 ps; hold WC +29 ps, BC +46 ps | `make pnr PNR_UNIT=gq_dma` |
| layout of `gq_requant_lane` | the same | 8,173 cells, 1,006.5 um2, 0 unrouted, 0 DRC; setup WC +935 ps, BC +1,708 ps; hold WC +61 ps, BC +33 ps | `make pnr PNR_UNIT=gq_requant_lane` |
| layout of `gq_crc_walk` | the same | 6,946 cells, 1,095.7 um2, 0 unrouted, 0 DRC; setup WC +2,038 ps, BC +2,220 ps; hold WC +62 ps, BC +38 ps | `make pnr PNR_UNIT=gq_crc_walk` |
| layout of `gq_featmap` | the same | 4,612 cells, 594.6 um2, 0 unrouted, 0 DRC; setup WC +1,290 ps, BC +1,880 ps; hold WC +38 ps, BC +34 ps | `make pnr PNR_UNIT=gq_featmap` |
| layout of `gq_refill` | the same | 1,651 cells, 183.0 um2, 0 unrouted, 0 DRC; setup WC +1,947 ps, BC +2,191 ps; hold WC +46 ps, BC +97 ps | `make pnr PNR_UNIT=gq_refill` |
| layout of the backstop `gq_backstop` (utilization 15 % for its 879 pins; the first attempt at 40 % could not place its pins) | the same | 2,505 cells, 222.2 um2, 0 unrouted, 0 DRC; setup WC +1,348 ps, BC +1,937 ps; hold WC +106 ps, BC +56 ps | `make pnr PNR_UNIT=gq_backstop` |

## Known issues

Each line is a failing check, a missed target, a feature not built yet or a
weakness found by a test, a probe or by reading.

- The whole block has not been synthesized on the landed RTL. Runs of the
  default and small builds were started with the RTL changes and stopped
  unfinished, after 60 and 95 minutes in technology mapping, when the
  machine was shared with the CI run and two layouts. The whole-block rows
  above are of the RTL before the decision-path, deadline and order changes.
  The units that these changes touch were synthesized alone on the landed
  RTL with no negative slack at WC or BC (`gq_seq`, `gq_head`, `gq_outsched`,
  `gq_hist`, `gq_ingest` and `gq_regs`), except the MAC array, whose pass
  count changed, and the glue of `gq_net`, which are timed only in the
  whole block.
- At synthesis the reset net's load pins are given 320 ps, the libraries'
  maximum transition, because the net is unbuffered until placement. Its
  slew of 35.7 ns otherwise ran through the `s_axis_tready` gate into the
  ingest data paths (-8,071 ps on 704 endpoints). The ready gate now takes a
  copy of the synchronizer's last stage with a single load. The real reset
  tree is timed only after layout.
- Layout of every unit is not finished, so no release is claimed. Every build
  is far past 40,000 cells, so `make pnr-all` lays out the units of the
  default build one at a time from the same configuration and SDC, units past
  40,000 cells as their sub-units (the feature front end as `gq_sample_calc`,
  `gq_decimate` and `gq_featmap`, the weight store as `gq_wstore_bank`, the
  MAC array as `gq_mac_row`, the requantizer as `gq_requant_lane`, the
  history unit as its rings and refill, the registers as `gq_regs_cfg`,
  `gq_regs_cnt` and `gq_regs_bank`, the post-mortem as `gq_pm_mem`), and
  the weight register set and the whole history unit at the small build.
  Not laid out yet: `gq_wstore_bank` (detailed routing stopped by the
  machine running out of memory at a 9.3 GB peak beside other builds, first
  attempt), `gq_regs_cfg` (113,364 cells, about 34 GB by this round's rate,
  more than the machine has), `gq_wregs` at the small build (80,091 cells,
  about 24 GB), `gq_sample_calc` (43,416 cells), `gq_pm_mem`,
  `gq_regs_bank` and `gq_hist_ring0` (not reached), and the units changed
  this round, which are laid out only after their change: `gq_seq`,
  `gq_ingest`, `gq_regs_cnt` and `gq_hist` at the small build, and
  `gq_head` again. The `gq_dma` layout used the register map include before it gained
  the `SCHED_ERR` offset, which that unit does not read. Detailed routing
  took about an hour for 8,000 to 15,000 cells on this shared machine. The
  glue logic of `gq_net`, `gq_wstore`, `gq_pm`, `gq_feature`, `gq_requant`
  and `gq_regs` outside their sub-units is in no planned layout.
  Whole-block synthesis takes about 80 minutes per build here, because ABC
  runs once for every kept module instance.
- In a unit laid out alone the input delays count from a virtual launching
  clock with 22 ps of source latency, just below the smallest clock
  insertion delay measured in a laid-out unit (22.8 ps at BC in
  `gq_reset_sync`), while the unit's own flops see 200 to 400 ps of clock
  tree. Most input-fed endpoints therefore still need a hold fix (3,492
  buffers after clock tree synthesis in `gq_wstore_bank`). This is an
  artifact of unit-by-unit layout, not of the block.
- The gate-level checks have run on the small build only. Icarus needed
  5.7 GB to compile the small netlist, so the default netlist (936,732
  cells) would need about 10 GB for `make gl-reset GL_BUILD=default`, which
  this machine cannot spare. `make gl-smoke` builds each large instance of
  `gq_top` alone into a Verilator library with a wrapper, because the whole
  netlist in one Verilator run needs about 25 kB per cell. The wrapper
  calls the library on every change of its clock, reset or inputs. The upset
  flops sit outside the libraries, so upsets reach only the top level's own
  voted flops. The netlist tests ran on the small netlist of commit 3bc9706,
  before the decision-path, deadline and order changes, and not on the
  landed RTL. Both targets use an
  existing netlist as it is, so run `make synth` first after an RTL change.
- `make elab` flattens the design, and Yosys then merges the voted copies.
  Only the synthesis flow, which keeps the hierarchy, preserves them.
- The network datapath is single flops: the feature front end and its window
  buffer, the activation buffers and tap registers, the MAC, requantizer and
  head pipelines, and the weight register set. One upset there can change a
  score, and a value stored in a history ring then carries the error into the
  cavity's scores for up to the receptive field. Persistence covers a single
  corrupted score only in part. An upset of a pipeline control flop that the
  schedule checks see (an accumulate enable, a first or last flag, a tag)
  disarms the block, but an upset of the head's take or first flag gives one
  wrong score that is taken while the block is still armed, because the
  disarm follows the failing cycle. See "Single upsets" in doc/interface.rst.
- Counters, sticky status bits, the APB request registers, the sequencer's
  latency counter, the ingest state, the backstop compare stage and the
  digest walk's accumulator are single flops. No test upsets them.
- A trigger dropped from the voted queue (two upset copies) raises its miss
  at once, but the rings then take the windows either side of it as
  consecutive while every refill count stays full, so the host can re-arm on
  a receptive field with a missing window (design review row 35). By reading
  only, not by a test, the ingest then releases each window buffer one
  evaluation late until reset.
- `SCHED_ERR` counts the first schedule error of an evaluation only, so two
  upsets in one evaluation count once, as the specification states.
- A word with a single-bit error is counted at every read until it is
  rewritten, as the specification states, so `ECC_CORR_*` counts reads, not
  upsets (`ECC_CORR_WBANK` read 65 for 60 planted errors in
  `default.seu_sram`).
- A controller that keeps the stream ahead of the network is stalled for most
  of an evaluation at every window. Its cavities no longer fault stale for
  it, but evaluations that wait behind others end late and raise deadline
  misses, which disarm the block (13 misses for a burst of 12 windows in
  `make test-default.stream_overrun`, 3 for three windows caught up after a
  pause in `make test-default.burst_catchup`).
- A pause of two windows is longer than the completion limit at the reset
  `SKEW_LIMIT` (1,332 + 192 cycles), so every cavity faults stale, as the
  specification requires. `burst_catchup` therefore raises `SKEW_LIMIT` to
  2,000 before its pause and checks the catch-up with no fault. Its three
  windows cause no stall; the stall itself is exercised by `stale_stall` and
  `stream_overrun`.
- A cavity whose source runs 4,096 to 8,191 windows off the others counts
  as ahead by the modular window compare, so its closing sample opens a new
  window, and the healthy cavities then take order faults for as long as
  that source runs.
- The steady bound of `pd_residual` is checked on the model's Pd. The block's
  Pd is tied to it through the backstop levels only, not sample by sample.
- The weight sets are trained on twelve records of one envelope model, and
  their thresholds (`TRIP_HI`, `TRIP_LO` and `PERSIST`, chosen per set by
  the generator from its training scores) have been tried only on its
  records. onnxruntime
  requantizes in float32, so an output within about 1e-5 of a rounding tie can
  differ by 1 LSB.
- The proofs hold at the wrapper sizes only (2 cavities, and 16 channels and 4
  layers for the sequencer). The decision bound of the default and large
  builds is measured by the top-level tests, not proved.
- No 32-bit counter can saturate in simulation, so saturation is tested in the
  register unit test only.
- `make coverage` counts the unit tests and the default build only. The other
  six builds run the same RTL with other parameters and carry no counters.
- The reference model does not cover `s_axis_tready`, so `parity_stall`
  and the stall tests check the stall against the specification's rule
  alone. The `overrun` unit test checks it in every cycle against a stream
  reference of its own, which was written alongside the RTL and is not
  independent of it. The stall tests take the trigger reference cycle from
  the drained tick records and assume a fixed distance from it to the end of
  a plain evaluation, and their waiting beat always comes from a disabled
  cavity or a misframed packet, never from an enabled cavity. The bound of
  64 cycles from the start of an evaluation to the release of its window
  buffer cannot be seen at the ports and is not checked.
- The model shows `STATUS.armed`, `ARM_STATUS` bit 0 and `IRQ_STATUS.DISARM`
  one cycle before the edge of a stream, framing or uncorrectable-error
  event, and sets `IRQ_STATUS.ECC_UNCORR` one edge before it disarms. The
  top-level tests do not read these registers in that cycle. The
  specification does not say at which edge the stream fault counters
  (`FAULT_GAP` to `FAULT_FRAME`, `FAULT_CAV`) change, and the model changes
  them with the status bits.
- The checker of the output schedule counts decisions in cavity order from
  reset and does not recover after a withheld decision, and the sequencer's
  checker has no pause for upsets. `deadline_lost_decision` therefore runs
  with assertions off from its first withheld decision, and `seu_tags` from
  each flip until that evaluation has decided.
- The `seq` proof always delivers every decision and never drops a trigger,
  so lost decisions and lost triggers are checked by the `deadline` unit test
  and `default.deadline_lost_decision` only. The unit test has no trigger
  that arrives while the queue is full.
- The sequencer's saturating age and latency counters only saturate while no
  trigger waits, and their value is then discarded, so no test can see the
  saturation. The branch for a fourth outstanding trigger is reached only by
  an upset, and stays uncovered.
- Unit tests that share a testbench under several parameter sets are counted
  once per set. The word-2 arm of the record assembly in `gq_pm.v` cannot be
  taken in `pm_small` and stays a hole of 3 branch points.
- `make format-check` fails on `dv/top/gq_upset_agent.sv` alone, which
  Verible cannot parse because of its macro calls followed by `begin`. The
  include files in `rtl/include` turn the formatter off to keep their tables
  aligned.
- The top-level builds run with Verilator's data-flow optimizer off
  (`-fno-dfg`), because its one-hot tables for the SECDED syndromes made g++
  12 take about 4 GB and over half a minute for each of two files of the
  small build. Without it the trip FIFO's rank chain (`rise_rank` in
  `gq_trip_fifo`) is reported as a combinational loop (UNOPTFLAT), which
  `dv/top/top.vlt` waives for the simulation builds only. `make lint` and the
  unit and mutant builds keep the optimizer.
- In `cav_en_release` the `CAV_EN` write itself disarms the block, so no
  network trip can follow it, and the latency of the released evaluation is
  checked through `MAX_LATENCY` and the tick records, not at the permit
  pins.
