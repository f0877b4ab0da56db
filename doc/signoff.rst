Sign-off
========

Sign-off runs on ASAP7 with the stock OpenROAD flow (``FLOW_HOME``), outside
CI, from one configuration and SDC in ``syn/``. The synthesis figures of each
build are in the README under Measured results, and the open points are
listed under Sign-off in doc/known_issues.rst.

Voted copies in the netlist
---------------------------

The copy check of ``syn/sta.tcl`` (in ``make synth``) counts the voted copies
of each netlist and fails on a copy flop without its two siblings. It passes
on the default, small and large netlists of commit 0e54d8d. The default netlist of commit 0e54d8d has 273
``gq_tmr_reg`` instances (6,593 bits), and 96 decision and 12 permit bits,
each in three copies. Each of its 27 permit pins is driven from its own
copy. The voted state of the ingest takes 560 bits: 53 for each cavity, 52
for the open window, 31 for the window buffers, 18 for the trigger tags, 14
for the input slice, 11 for the trigger outputs, 6 for the framing state and
4 for the sample strobe. Among the rest are the deadline timers (78 bits),
the two trigger queue entries (35 bits each), the sequencer's and the output
schedule's voted state (30 and 22 bits) and the history unit's window events
and feed (21 and 23 bits).

The single-upset mend added 17 instances (23 bits) to the default netlist
since commit 6b9ffb5:

- the init flags of the six history rings, the two weight banks and the three
  post-mortem memories (one bit each)
- the walk state (2 bits)
- the pending flag and the answer of the bank port (1 and 4 bits)
- the capture flags of the post-mortem (2 bits)
- the bank command of the register block and the issued flag of its bank
  register (2 and 1 bits)

The large netlist of commit 0e54d8d has 276 instances (6,614 bits), 20 more
(26 bits) than that of commit 6b9ffb5, because it has nine history rings. The small
netlist has 96 instances (1,568 bits), 15 more (21 bits), because it has
four.

Layout
------

Every build is far past 40,000 cells, so ``make pnr-all`` lays out the units
of the default build one at a time. Units past 40,000 cells are laid out as
their sub-units:

- the feature front end as ``gq_sample_calc``, ``gq_decimate`` and
  ``gq_featmap``
- the weight store as ``gq_wstore_bank``
- the MAC array as ``gq_mac_row``
- the requantizer as ``gq_requant_lane``
- the history unit as its rings and refill
- the registers as ``gq_regs_cfg``, ``gq_regs_cnt`` and ``gq_regs_bank``
- the post-mortem as ``gq_pm_mem``

The weight register set is laid out as one of its eight columns
(``gq_wregs_lane``) and its constant set (``gq_wregs_const``). These two, the
whole history unit and the configuration registers are laid out at the small
build.

Every data input and output carries a maximum and a minimum delay in
``syn/constraint.sdc``:

- Inputs have a maximum delay of 20 % and a minimum delay of 5 % of the
  period (600 ps and 150 ps), counted from a virtual launching clock. For
  setup it carries 22 ps of source latency, the launching flops' clock tree
  outside the unit, so an input arrives up to 622 ps after the edge of
  ``clk``. For hold its latency is 0, so an input may change 150 ps after
  the edge.
- Outputs have a maximum delay of 20 % and a minimum delay of -5 % of the
  period (600 ps and -150 ps), counted from ``clk`` with no latency. Every
  output must therefore hold its data 150 ps past the edge, which is what
  the inputs assume of their driver, so the hold budget closes at the edge
  between two units.
- An output wired straight from an input (``gq_vote``, and feedthroughs in
  ``gq_regs_bank`` and ``gq_seq``) meets its hold check by its wire delay
  alone, and an output tied to a constant has no hold check.

Hold is repaired after clock tree synthesis with a 20 ps margin and a buffer
budget of 60 % of the cells (``syn/cts_hold.tcl``), because the hold buffers
of the output ports exceed the flow's budget of 20 % in units with many
outputs. The smallest units are placed at 15 % utilization to leave room for
them.

The glue outside the laid-out units is in no layout. It consists of
``gq_net``, ``gq_wstore``, ``gq_pm``, ``gq_feature``, ``gq_requant``,
``gq_regs`` and ``gq_wregs`` outside their sub-units, the slice counter of
``gq_mac_array`` and the wiring of ``gq_top``.

The table below holds the 30 units of ``PNR_UNITS``. Each unit was laid out
by ``make pnr`` on the RTL of the commit in its layout RTL column. The seven
units laid out on the RTL of the single-upset mend (commits 324e492, 5955109
and 0e54d8d) were laid out with the current SDC, and their figures are those
of the timing step of ``make pnr`` itself. The other 23 layouts were made
with the SDC of commit 2439234, and every figure of their rows was measured
on the layout by ``make pnr-sta`` with the SDC of commit 35a6576, which is
the current one. The launching clock of the older SDC carried its 22 ps of
latency for hold as well, so their hold repair aimed at inputs that change
172 ps after the edge. Timed with the current SDC, the hold slack of an
input path is 22 ps lower and every other figure is unchanged.

The RTL last changed in commit 0e54d8d. For every row we ran ``git diff``
from its layout commit to commit e054860, the newest when these records were
closed, over the unit's file, every module inside it, the include files they
read and the parameter file of its build. It shows no change for 29 rows, so
those units are laid out as they stand. The one exception is ``gq_hist`` at
the small build, whose row still holds its layout of commit 317e3dc. Its
rings and their scrubber (``gq_hist_ring``, ``gq_hist_ring0`` and
``gq_scrub``) changed in the mend, so the small ``gq_hist`` is not laid out
as it stands. Its layout on commit 324e492 (``make pnr PNR_UNIT=gq_hist
PNR_BUILD=small``, two cores, started beside four other layouts and three
syntheses) did not finish. Detailed routing reached 0 violations after
2 h 42 min (peak 11,354 MB in the router log), and the make was then
terminated during the
router's post-processing, 4 h 24 min after it started. It wrote no routed
layout and no timing, and it was not started again. The mend also changed
the glue of ``gq_wstore``, ``gq_regs`` and ``gq_pm``, which is in no layout.
The flow scripts are the current ones, and no row needed their fallback
placement in ``syn/cts_hold.tcl``.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 6 8 7 5 12 10 9 22

   * - unit
     - build
     - cells
     - macros
     - area (um2)
     - unrouted nets
     - DRC
     - setup WC / BC (ps)
     - hold WC / BC (ps)
     - layout RTL
     - commands
   * - ``gq_reset_sync``
     - default
     - 25
     - 0
     - 2.6
     - 0
     - 0
     - +2,020 / +2,224
     - +71.9 / +19.1
     - 2439234
     - ``make pnr PNR_UNIT=gq_reset_sync``, ``make pnr-sta PNR_UNIT=gq_reset_sync``
   * - ``gq_permit``
     - default
     - 196
     - 0
     - 17.8
     - 0
     - 0
     - +2,008 / +2,218
     - +89.4 / +21.6
     - 2439234
     - ``make pnr PNR_UNIT=gq_permit``, ``make pnr-sta PNR_UNIT=gq_permit``
   * - ``gq_vote`` (utilization 15 % for 396 pins)
     - default
     - 495
     - 0
     - 41.9
     - 0
     - 0
     - +1,680 / +1,733
     - +69.2 / +35.1
     - 2439234
     - ``make pnr PNR_UNIT=gq_vote``, ``make pnr-sta PNR_UNIT=gq_vote``
   * - ``gq_timebase``
     - default
     - 1,047
     - 0
     - 100.4
     - 0
     - 0
     - +1,992 / +2,212
     - +70.2 / +11.3
     - 2439234
     - ``make pnr PNR_UNIT=gq_timebase``, ``make pnr-sta PNR_UNIT=gq_timebase``
   * - ``gq_arm``
     - default
     - 1,652
     - 0
     - 178.7
     - 0
     - 0
     - +1,381 / +1,595
     - +38.0 / +2.2
     - 2439234
     - ``make pnr PNR_UNIT=gq_arm``, ``make pnr-sta PNR_UNIT=gq_arm``
   * - ``gq_decide``
     - default
     - 2,165
     - 0
     - 210.2
     - 0
     - 0
     - +1,650 / +2,047
     - +70.9 / +15.1
     - 2439234
     - ``make pnr PNR_UNIT=gq_decide``, ``make pnr-sta PNR_UNIT=gq_decide``
   * - ``gq_backstop`` (utilization 15 % for 879 pins)
     - default
     - 2,610
     - 0
     - 229.9
     - 0
     - 0
     - +1,347 / +1,935
     - +82.5 / +14.5
     - 2439234
     - ``make pnr PNR_UNIT=gq_backstop``, ``make pnr-sta PNR_UNIT=gq_backstop``
   * - ``gq_refill``
     - default
     - 1,906
     - 0
     - 204.4
     - 0
     - 0
     - +1,906 / +2,166
     - +42.2 / +3.5
     - 2439234
     - ``make pnr PNR_UNIT=gq_refill``, ``make pnr-sta PNR_UNIT=gq_refill``
   * - ``gq_crc_walk``
     - default
     - 7,565
     - 0
     - 1,141.0
     - 0
     - 0
     - +1,949 / +2,187
     - +29.2 / +2.5
     - 5955109
     - ``make pnr PNR_UNIT=gq_crc_walk``
   * - ``gq_regs_bank``
     - default
     - 82
     - 0
     - 7.4
     - 0
     - 0
     - +1,637 / +1,711
     - +39.8 / +20.4
     - 0e54d8d
     - ``make pnr PNR_UNIT=gq_regs_bank SYN_CORES=1``
   * - ``gq_dma``
     - default
     - 11,431
     - 0
     - 1,547.4
     - 0
     - 0
     - +1,535 / +2,016
     - +37.8 / +4.2
     - 0e54d8d
     - ``make pnr PNR_UNIT=gq_dma SYN_CORES=1``
   * - ``gq_regs_cnt``
     - default
     - 8,002
     - 0
     - 1,092.9
     - 0
     - 0
     - +718 / +1,285
     - +20.4 / +4.5
     - f89e734
     - ``make pnr PNR_UNIT=gq_regs_cnt``, ``make pnr-sta PNR_UNIT=gq_regs_cnt``
   * - ``gq_requant_lane``
     - default
     - 8,201
     - 0
     - 1,008.5
     - 0
     - 0
     - +933 / +1,706
     - +39.0 / +11.9
     - 7bfd75e
     - ``make pnr PNR_UNIT=gq_requant_lane``, ``make pnr-sta PNR_UNIT=gq_requant_lane``
   * - ``gq_decimate``
     - default
     - 11,701
     - 0
     - 1,781.5
     - 0
     - 0
     - +1,560 / +2,028
     - +20.6 / +4.2
     - f89e734
     - ``make pnr PNR_UNIT=gq_decimate``, ``make pnr-sta PNR_UNIT=gq_decimate``
   * - ``gq_featmap``
     - default
     - 4,644
     - 0
     - 596.9
     - 0
     - 0
     - +1,290 / +1,880
     - +15.8 / +5.6
     - 7bfd75e
     - ``make pnr PNR_UNIT=gq_featmap``, ``make pnr-sta PNR_UNIT=gq_featmap``
   * - ``gq_mac_row``
     - default
     - 5,121
     - 0
     - 620.5
     - 0
     - 0
     - +1,532 / +2,000
     - +94.7 / +7.5
     - 7bfd75e
     - ``make pnr PNR_UNIT=gq_mac_row``, ``make pnr-sta PNR_UNIT=gq_mac_row``
   * - ``gq_hist_ring`` (layer 5, 512 words per port)
     - default
     - 7,598
     - 10
     - 7,965.1
     - 0
     - 0
     - +1,342 / +1,915
     - +28.3 / +20.1
     - 324e492
     - ``make pnr PNR_UNIT=gq_hist_ring``
   * - ``gq_pm_mem``
     - default
     - 7,385
     - 10
     - 7,965.9
     - 0
     - 0
     - +1,275 / +1,913
     - +23.7 / +16.3
     - 324e492
     - ``make pnr PNR_UNIT=gq_pm_mem``
   * - ``gq_wstore_bank``
     - default
     - 20,507
     - 20
     - 16,487.0
     - 0
     - 0
     - +1,130 / +1,482
     - +57.0 / +11.8
     - 5955109
     - ``make pnr PNR_UNIT=gq_wstore_bank SYN_CORES=4``
   * - ``gq_hist_ring0``
     - default
     - 8,013
     - 0
     - 1,252.8
     - 0
     - 0
     - +1,231 / +1,858
     - +53.9 / +13.2
     - 324e492
     - ``make pnr PNR_UNIT=gq_hist_ring0``
   * - ``gq_seq``
     - default
     - 5,317
     - 0
     - 643.6
     - 0
     - 0
     - +1,632 / +1,712
     - +0.0 / +0.0
     - 7bfd75e
     - ``make pnr PNR_UNIT=gq_seq``, ``make pnr-sta PNR_UNIT=gq_seq``
   * - ``gq_outsched``
     - default
     - 804
     - 0
     - 89.7
     - 0
     - 0
     - +1,437 / +1,627
     - +80.7 / +8.4
     - 2439234
     - ``make pnr PNR_UNIT=gq_outsched``, ``make pnr-sta PNR_UNIT=gq_outsched``
   * - ``gq_ingest``
     - default
     - 14,271
     - 0
     - 1,800.2
     - 0
     - 0
     - +1,293 / +1,740
     - +22.0 / +3.3
     - f89e734
     - ``make pnr PNR_UNIT=gq_ingest``, ``make pnr-sta PNR_UNIT=gq_ingest``
   * - ``gq_sample_calc``
     - default
     - 44,033
     - 0
     - 6,155.6
     - 0
     - 0
     - +494 / +1,700
     - +37.8 / +20.6
     - 317e3dc
     - ``make pnr PNR_UNIT=gq_sample_calc``, ``make pnr-sta PNR_UNIT=gq_sample_calc``
   * - ``gq_head``
     - default
     - 13,777
     - 0
     - 1,666.1
     - 0
     - 0
     - +1,056 / +1,787
     - +17.4 / +4.5
     - f89e734
     - ``make pnr PNR_UNIT=gq_head``, ``make pnr-sta PNR_UNIT=gq_head``
   * - ``gq_trip_fifo``
     - default
     - 15,106
     - 0
     - 2,056.7
     - 0
     - 0
     - +955 / +1,413
     - +23.4 / +10.9
     - f89e734
     - ``make pnr PNR_UNIT=gq_trip_fifo``, ``make pnr-sta PNR_UNIT=gq_trip_fifo``
   * - ``gq_regs_cfg``
     - small
     - 24,209
     - 0
     - 2,984.4
     - 0
     - 0
     - +787 / +1,303
     - +20.0 / +26.1
     - f89e734
     - ``make pnr PNR_UNIT=gq_regs_cfg PNR_BUILD=small``, ``make pnr-sta PNR_UNIT=gq_regs_cfg PNR_BUILD=small``
   * - ``gq_wregs_lane``
     - small
     - 9,296
     - 0
     - 1,267.6
     - 0
     - 0
     - +1,714 / +2,056
     - +19.3 / +0.7
     - f89e734
     - ``make pnr PNR_UNIT=gq_wregs_lane PNR_BUILD=small``, ``make pnr-sta PNR_UNIT=gq_wregs_lane PNR_BUILD=small``
   * - ``gq_wregs_const``
     - small
     - 12,501
     - 0
     - 1,807.7
     - 0
     - 0
     - +947 / +1,323
     - +17.6 / +6.8
     - f89e734
     - ``make pnr PNR_UNIT=gq_wregs_const PNR_BUILD=small``, ``make pnr-sta PNR_UNIT=gq_wregs_const PNR_BUILD=small``
   * - ``gq_hist`` (no macros at this build)
     - small
     - 36,076
     - 0
     - 5,569.6
     - 0
     - 0
     - +1,176 / +1,624
     - +0.0 / +0.0
     - 317e3dc
     - ``make pnr PNR_UNIT=gq_hist PNR_BUILD=small``, ``make pnr-sta PNR_UNIT=gq_hist PNR_BUILD=small``

Notes on the rows:

- A hold slack of +0.0 in ``gq_seq`` and ``gq_hist`` is that of an output
  wired straight from an input (``hd_score`` to ``sq_dec_score``,
  ``sq_slot`` to ``hs_feat_slot``). The input may change 150 ps after the
  edge and the output must hold 150 ps past it, so the wire's delay is the
  whole margin. In the block the wire only adds delay between a driving unit
  and a receiving one, each of which meets its own side of the budget. The
  feedthrough of ``gq_regs_bank`` (``rg_bank_sel`` to ``rg_bank_wr_bank``)
  took two hold buffers in its layout on commit 0e54d8d and has +39.8 ps at
  WC and +20.4 ps at BC.
- The layouts on the mended RTL ran on eight cores shared with three
  syntheses, the gate-level checks and each other, with the machine swapping
  for part of the time, so their times are longer than on a quiet machine.
  Times are those of the whole ``make pnr`` and of its route step, and the
  memory is the peak of the route step in the log of ``make pnr``.

  .. list-table::
     :header-rows: 1
     :widths: 30 15 20 20 15

     * - unit
       - cores
       - layout time
       - route step
       - peak memory
     * - ``gq_wstore_bank``
       - 4
       - 2 h 57 min
       - 2 h 33 min
       - 11.9 GB
     * - ``gq_dma``
       - 1
       - 2 h 49 min
       - 2 h 2 min
       - 3.3 GB
     * - ``gq_pm_mem``
       - 2
       - 1 h 31 min
       - 1 h 19 min
       - 5.7 GB
     * - ``gq_hist_ring``
       - 2
       - 1 h 24 min
       - 1 h 12 min
       - 5.5 GB
     * - ``gq_hist_ring0``
       - 2
       - 1 h 11 min
       - 59 min
       - 3.5 GB
     * - ``gq_crc_walk``
       - 2
       - 1 h 9 min
       - 58 min
       - 3.3 GB

- Of the older layouts, detailed routing needed 12.5 GB for
  ``gq_sample_calc`` and 11.6 GB for ``gq_hist`` (small) on commit 317e3dc.
- ``gq_regs_cfg`` at the default build has 113,364 cells, about 34 GB by the
  memory rate observed in layout, so ``PNR_UNITS`` takes its one-cavity small
  build.

``make eqy-rename`` proves the rename-only changes of seven modules equal to
the RTL of their earlier layouts. It passes on commit c9f2276, and no row
above relies on it.

Gate-level checks
-----------------

The gate-level checks ran on the netlists of commit 0e54d8d, whose RTL is
the current one, with the testbench of that commit.
All of them ran on the small build, and the reset check also on the default
build. The gate-level targets take the existing netlist as it is, so the
build is synthesized again (``make synth SYN_BUILD=small``) after an RTL
change. The checkers bind to RTL modules and are left out of the netlist
build, while the scoreboard and the ready monitor run.

.. list-table::
   :header-rows: 1
   :widths: 20 20 45 15

   * - check
     - target
     - measured
     - make target
   * - netlist from unknown state in Icarus
     - every control output known after reset
     - pass, 3,000 cycles after reset, 551,228 cells. 10 min, 5.9 GB
     - ``make gl-reset``
   * - the default netlist from unknown state in Icarus
     - every control output known after reset
     - pass, 3,000 cycles after reset, 952,331 cells. 26 min, 10.1 GB
     - ``make gl-reset GL_BUILD=default``
   * - netlist running the smoke test against the reference model
     - pass
     - 37,544 cycles, 24 of 24 scores equal to the model, ``s_axis_tready``
       equal to the model in all 37,537 checked cycles, 0 errors
     - ``make gl-smoke``
   * - single-copy upsets of voted flops in the netlist
     - no output pin changes
     - 19 upsets (7 of armed flag copy b, 6 of trip latch copy 1, 6 of
       permit phase copy 1). Smoke passes and the trace of every output pin
       (10,556 changes) equals the clean run. The two-copy control (25
       upsets) changes the trace and fails the smoke test with 12 errors
     - ``make gl-smoke``
   * - netlist running the armed end-to-end test against the reference model
     - pass, and a single-copy upset of the armed flag leaves every pin as it
       was
     - ``e2e_quench`` over 144,666 cycles, read armed in cycle 48,194, 105 of
       105 scores equal to the model, permit drop 117 cycles after the
       model's trip in cycle 106,550. Copy b of the armed flag flipped in
       cycle 48,294 leaves the voted flag at 1, the test passes and the pin
       trace (28,016 changes) equals the clean run. With copies b and c
       flipped the flag clears and the permit stays up through the model's
       trip, so the test fails with 17 errors
     - ``make gl-smoke`` (its last step, which ``make gl-e2e`` runs alone)
   * - random initial state in the netlist block libraries
     - each library takes ``+verilator+rand+reset`` and the seed
     - a probe of the DMA library before reset read all zeros with
       ``rand+reset+0``, all ones with ``+1``, and values that repeat for a
       seed and change with it for ``+2``. Only seed 1 is run
     - probe outside the suite, on the netlist of commit 3bc9706

The checks ran one at a time, ``make gl-reset`` first, then
``make gl-smoke`` and then the reset check of the default netlist. They ran
beside the layouts of ``gq_wstore_bank``, ``gq_dma`` and ``gq_hist`` and the
syntheses of the default and large builds, on eight shared cores with the
machine swapping.
``make gl-smoke`` with ``gl-e2e`` took 40 min and 1.7 GB with two block
libraries built at once (``GL_BLOCK_LANES=2``), and most of that time is the
build of the 36 block libraries. The times and peak memory are those of the
whole target (``/usr/bin/time``, maximum resident set).
