Sign-off
========

Sign-off runs on ASAP7 with the stock OpenROAD flow (``FLOW_HOME``), outside
CI, from one configuration and SDC in ``syn/``. The synthesis figures of each
build are in the README under Measured results, and the open points are
listed under Sign-off in doc/known_issues.rst.

Voted copies in the netlist
---------------------------

The copy check of ``syn/sta.tcl`` (in ``make synth``) finds three flops for
every voted bit. The default netlist of commit 2915acc has 256
``gq_tmr_reg`` instances (6,570 bits), and 96 decision and 12 permit bits,
each in three copies. Each of its 27 permit pins is driven from its own
copy. The voted state of the ingest takes 560 bits: 53 for each cavity, 52
for the open window, 31 for the window buffers, 18 for the trigger tags, 14
for the input slice, 11 for the trigger outputs, 6 for the framing state and
4 for the sample strobe. Among the rest are the deadline timers (78 bits),
the two trigger queue entries (35 bits each), the sequencer's and the output
schedule's voted state (30 and 22 bits) and the history unit's window events
and feed (21 and 23 bits). The large netlist has 256 instances (6,588 bits)
and the small netlist 81 (1,547 bits).

Layout
------

Every build is far past 40,000 cells, so ``make pnr-all`` lays out the units
of the default build one at a time from the same configuration and SDC.
Units past 40,000 cells are laid out as their sub-units:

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
``syn/constraint.sdc``, the one SDC of every unit and of the whole block:

- Inputs have a maximum delay of 20 % and a minimum delay of 5 % of the
  period (600 ps and 150 ps), counted from a virtual launching clock with
  22 ps of source latency. The driver is assumed to hold its data 150 ps
  past its edge.
- Outputs have a maximum delay of 20 % and a minimum delay of -5 % of the
  period (600 ps and -150 ps), counted from ``clk`` with no latency. Every
  output must therefore hold its data 150 ps past the edge, which is what
  the input side assumes of the driver, so the hold budget closes at the
  edge between two units.

Hold is repaired after clock tree synthesis with a 20 ps margin and a buffer
budget of 60 % of the cells (``syn/cts_hold.tcl``), because the hold buffers
of the output ports exceed the flow's budget of 20 % in units with many
outputs. The smallest units are placed at 15 % utilization to leave room for
them.

The glue outside the laid-out units is in no layout. It consists of
``gq_net``, ``gq_wstore``, ``gq_pm``, ``gq_feature``, ``gq_requant``,
``gq_regs`` and ``gq_wregs`` outside their sub-units, the slice counter of
``gq_mac_array`` and the wiring of ``gq_top``.

The table holds the 30 units of ``PNR_UNITS``, each with
every net routed, no router DRC violation and no negative slack at WC or BC.
The RTL column names the commit the layout ran on. The RTL of every one of
these modules on main differs from it in comments at most, except where the
row says otherwise. Every row was measured by the command in its last column.

A module whose change since its layout is a rename only is not laid out
again. ``make eqy-rename`` takes the module's file and include folder at the
commit of its layout and proves them equal to the file on main with eqy, at
the parameters of the default build, and its row names both commits. This
covers the renames in ``gq_decide``, ``gq_permit``, ``gq_trip_fifo``,
``gq_backstop`` and ``gq_outsched``, and the shared include of the cavity
index width in ``gq_sample_calc`` and ``gq_decimate``. The target fails on a
partition it cannot prove, and it did fail on copies with a planted fault
(mutants ``m55`` and ``m02``). ``gq_arm``, ``gq_regs_bank``, ``gq_seq`` and
``gq_ingest`` changed behaviour and were laid out again on the landed RTL.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 6 8 7 5 12 10 12 22

   * - unit
     - build
     - cells
     - macros
     - area (um2)
     - unrouted nets
     - DRC
     - setup WC / BC (ps)
     - hold WC / BC (ps)
     - RTL
     - command
   * - ``gq_permit``
     - default
     - 99
     - 0
     - 10.7
     - 0
     - 0
     - +2,210 / +2,307
     - +113 / +142
     - a2a0f6a, equal by ``make eqy-rename`` to the file of 4a19824, which main equals
     - ``make pnr PNR_UNIT=gq_permit``
   * - ``gq_vote`` (utilization 15 % for 396 pins)
     - default
     - 495
     - 0
     - 41.9
     - 0
     - 0
     - +1,680 / +1,733
     - +391 / +357
     - 8b2ba2d
     - ``make pnr PNR_UNIT=gq_vote``
   * - ``gq_timebase``
     - default
     - 590
     - 0
     - 67.2
     - 0
     - 0
     - +2,056 / +2,237
     - +93 / +45
     - 8b2ba2d
     - ``make pnr PNR_UNIT=gq_timebase``
   * - ``gq_arm``
     - default
     - 1,332
     - 0
     - 152.9
     - 0
     - 0
     - +1,394 / +1,601
     - +58 / +42
     - 041eaa8, equal to main
     - ``make pnr PNR_UNIT=gq_arm``
   * - ``gq_decide``
     - default
     - 1,588
     - 0
     - 167.1
     - 0
     - 0
     - +1,692 / +2,064
     - +80 / +123
     - 0730579, equal by ``make eqy-rename`` to the file of 4a19824, which main equals
     - ``make pnr PNR_UNIT=gq_decide``
   * - ``gq_outsched``
     - default
     - 666
     - 0
     - 78.7
     - 0
     - 0
     - +1,577 / +1,686
     - +82 / +37
     - 0730579, equal by ``make eqy-rename`` to the file of a956385, which main equals
     - ``make pnr PNR_UNIT=gq_outsched``
   * - ``gq_regs_bank``
     - default
     - 37
     - 0
     - 3.5
     - 0
     - 0
     - +1,637 / +1,713
     - +97 / +43
     - 041eaa8, equal to main
     - ``make pnr PNR_UNIT=gq_regs_bank``
   * - ``gq_regs_cnt``
     - default
     - 7,998
     - 0
     - 1,092.6
     - 0
     - 0
     - +724 / +1,288
     - +45 / +41
     - 0730579
     - ``make pnr PNR_UNIT=gq_regs_cnt``
   * - ``gq_ingest``
     - default
     - 14,206
     - 0
     - 1,795.4
     - 0
     - 0
     - +1,294 / +1,740
     - +46 / +52
     - a751bc7, equal to main
     - ``make pnr PNR_UNIT=gq_ingest``
   * - ``gq_seq``
     - default
     - 5,217
     - 0
     - 636.3
     - 0
     - 0
     - +1,632 / +1,712
     - +32 / +48
     - 041eaa8, equal to main
     - ``make pnr PNR_UNIT=gq_seq``
   * - ``gq_head``
     - default
     - 13,725
     - 0
     - 1,661.7
     - 0
     - 0
     - +1,030 / +1,782
     - +33 / +22
     - a2a0f6a
     - ``make pnr PNR_UNIT=gq_head``
   * - ``gq_hist_ring0``
     - default
     - 7,943
     - 0
     - 1,239.3
     - 0
     - 0
     - +1,327 / +1,891
     - +43 / +34
     - 0730579
     - ``make pnr PNR_UNIT=gq_hist_ring0``
   * - ``gq_wregs_lane`` (on main its two always blocks take separate loop
       variables)
     - small
     - 9,039
     - 0
     - 1,248.8
     - 0
     - 0
     - +1,694 / +2,051
     - +37 / +41
     - 0730579
     - ``make pnr PNR_UNIT=gq_wregs_lane PNR_BUILD=small``
   * - ``gq_wregs_const``
     - small
     - 11,867
     - 0
     - 1,761.4
     - 0
     - 0
     - +956 / +1,331
     - +37 / +51
     - 99b782e
     - ``make pnr PNR_UNIT=gq_wregs_const PNR_BUILD=small``
   * - ``gq_mac_row``
     - default
     - 5,010
     - 0
     - 612.4
     - 0
     - 0
     - +1,537 / +2,003
     - +109 / +54
     - 99b782e
     - ``make pnr PNR_UNIT=gq_mac_row``
   * - ``gq_pm_mem``
     - default
     - 8,303
     - 10
     - 8,009.0
     - 0
     - 0
     - +1,307 / +1,886
     - +12 / +3
     - 99b782e
     - ``make pnr PNR_UNIT=gq_pm_mem``
   * - ``gq_trip_fifo``
     - default
     - 14,960
     - 0
     - 2,046.2
     - 0
     - 0
     - +929 / +1,395
     - +27 / +50
     - 0730579, equal by ``make eqy-rename`` to the file of 4a19824, which main equals
     - ``make pnr PNR_UNIT=gq_trip_fifo``
   * - ``gq_sample_calc``
     - default
     - 43,699
     - 0
     - 6,130.9
     - 0
     - 0
     - +517 / +1,692
     - +52 / +23
     - 1aab576, equal by ``make eqy-rename`` to the file of a956385, which main equals
     - ``make pnr PNR_UNIT=gq_sample_calc``
   * - ``gq_regs_cfg``
     - small
     - 23,613
     - 0
     - 2,940.8
     - 0
     - 0
     - +773 / +1,288
     - +48 / +50
     - 0730579
     - ``make pnr PNR_UNIT=gq_regs_cfg PNR_BUILD=small``
   * - ``gq_reset_sync``
     - default
     - 17
     - 0
     - 2.0
     - 0
     - 0
     - +2,214 / +2,314
     - +75 / +34
     - before b287707
     - ``make pnr PNR_UNIT=gq_reset_sync``
   * - ``gq_backstop`` (utilization 15 % for 879 pins)
     - default
     - 2,505
     - 0
     - 222.2
     - 0
     - 0
     - +1,348 / +1,937
     - +106 / +56
     - 7d3830c (before b287707), equal by ``make eqy-rename`` to the file of 4a19824, which main equals
     - ``make pnr PNR_UNIT=gq_backstop``
   * - ``gq_refill``
     - default
     - 1,651
     - 0
     - 183.0
     - 0
     - 0
     - +1,947 / +2,191
     - +46 / +97
     - before b287707
     - ``make pnr PNR_UNIT=gq_refill``
   * - ``gq_crc_walk``
     - default
     - 6,946
     - 0
     - 1,095.7
     - 0
     - 0
     - +2,038 / +2,220
     - +62 / +38
     - before b287707
     - ``make pnr PNR_UNIT=gq_crc_walk``
   * - ``gq_dma``
     - default
     - 10,816
     - 0
     - 1,517.5
     - 0
     - 0
     - +1,722 / +2,115
     - +29 / +46
     - before b287707
     - ``make pnr PNR_UNIT=gq_dma``
   * - ``gq_requant_lane``
     - default
     - 8,173
     - 0
     - 1,006.5
     - 0
     - 0
     - +935 / +1,708
     - +61 / +33
     - before b287707
     - ``make pnr PNR_UNIT=gq_requant_lane``
   * - ``gq_decimate``
     - default
     - 11,465
     - 0
     - 1,764.3
     - 0
     - 0
     - +1,556 / +2,028
     - +35 / +45
     - 7d3830c (before b287707), equal by ``make eqy-rename`` to the file of a956385, which main equals
     - ``make pnr PNR_UNIT=gq_decimate``
   * - ``gq_featmap``
     - default
     - 4,612
     - 0
     - 594.6
     - 0
     - 0
     - +1,290 / +1,880
     - +38 / +34
     - before b287707
     - ``make pnr PNR_UNIT=gq_featmap``
   * - ``gq_hist_ring`` (layer 5, 512 words per port)
     - default
     - 9,155
     - 10
     - 8,089.3
     - 0
     - 0
     - +1,263 / +1,837
     - +54 / +12
     - before b287707
     - ``make pnr PNR_UNIT=gq_hist_ring``
   * - ``gq_wstore_bank``
     - default
     - 18,476
     - 20
     - 16,248.4
     - 0
     - 0
     - +851 / +1,421
     - +54 / +14
     - d9e573f
     - ``make pnr PNR_UNIT=gq_wstore_bank``
   * - ``gq_hist`` (no macros at this build)
     - small
     - 35,748
     - 0
     - 5,545.5
     - 0
     - 0
     - +1,170 / +1,650
     - +63 / +27
     - c781531
     - ``make pnr PNR_UNIT=gq_hist PNR_BUILD=small``

Notes on the rows:

- ``gq_hist_ring`` takes a hold margin of 20 ps in its post-CTS repair, which
  placed 2,539 hold buffers and took 100 min.
- ``gq_backstop`` and ``gq_vote`` are bound by their pins, so their cores are
  sized at 15 % utilization. At 40 % the pins of ``gq_backstop`` could not be
  placed.
- ``gq_dma`` was laid out with the register map include from before it gained
  the ``SCHED_ERR`` offset, which that unit does not read.
- Detailed routing took 20 to 100 minutes for 5,000 to 15,000 cells on this
  eight-core machine while five layouts, two syntheses and the tests shared
  it. Peak memory was 1 to 6.4 GB per unit. ``gq_sample_calc`` (43,699
  cells) took 174 minutes in all with three routing threads and a 14.1 GB
  peak.
- ``gq_trip_fifo`` and ``gq_regs_cfg`` resumed detailed routing from the
  global route of a run on the same RTL and SDC that had been stopped for
  time.
- ``gq_ingest`` took 37 minutes of detailed routing with two threads at a
  4.6 GB peak, while the tests shared the machine.
- ``gq_regs_cfg`` at the default build has 113,364 cells, about 34 GB by the
  observed memory rate, so ``PNR_UNITS`` takes its one-cavity small build
  (7.6 GB peak).

The weight bank and the history unit took more than one attempt:

.. list-table::
   :header-rows: 1
   :widths: 18 8 74

   * - unit
     - attempts
     - outcome
   * - ``gq_wstore_bank``
     - 4
     - The first two stopped in detailed routing for memory, with no routed
       figure (9.3 GB and 10.4 GB peaks beside other builds). The third, on
       the RTL of ddfefd5, routed every net with no DRC violation but missed
       BC hold by 2.0 ps at a macro write-data pin fed by the scrubber's
       write-back register (``ws_sc_wb_data_q``). The fourth, the row above,
       takes the 20 ps hold margin of ``syn/config.mk`` in its post-CTS and
       post-global-route repairs, which placed 3,827 and 990 hold buffers.
       BC hold is then met by 14.2 ps. Detailed routing took 73 min with
       three threads at a 12.8 GB peak
   * - ``gq_hist`` (small)
     - 2
     - The first run was stopped for time in the pin access of detailed
       routing. The second, the row above, was stopped for time after its
       first detailed routing pass, and its detailed routing was run again
       from its global route. It took 83 min with three threads at an
       11.7 GB peak, and every violation was gone after the fifth pass

Both were routed side by side, with swap space on the disk taking what the
two routers held beyond the machine's memory.

Gate-level checks
-----------------

The gate-level checks ran on the small build's netlist of commit 2915acc,
whose RTL main equals, with the testbench of that commit. ``make gl-reset``
also ran on the default build's netlist of that commit. Both targets take
an existing netlist as it is, so ``make synth SYN_BUILD=small`` comes first
after an RTL change. The checkers bind to RTL modules and are left out of the
netlist build, while the scoreboard and the ready monitor run.

.. list-table::
   :header-rows: 1
   :widths: 20 20 45 15

   * - check
     - target
     - measured
     - make target
   * - netlist from unknown state in Icarus
     - every control output known after reset
     - pass, 3,000 cycles after reset, 545,145 cells. 8 min
     - ``make gl-reset``
   * - the default netlist from unknown state in Icarus
     - every control output known after reset
     - pass, 3,000 cycles after reset, 948,036 cells. 16 min, 10.1 GB peak
     - ``make gl-reset GL_BUILD=default``
   * - netlist running the smoke test against the reference model
     - pass
     - 37,544 cycles, 24 of 24 scores equal to the model, ``s_axis_tready``
       equal to the model in every cycle, 0 errors
     - ``make gl-smoke``
   * - single-copy upsets of voted flops in the netlist
     - no output pin changes
     - 19 upsets (armed flag copy b, trip latch copy 1, permit phase copy 1).
       Smoke passes and the trace of every output pin (10,556 changes) equals
       the clean run. The two-copy control (25 upsets) changes the trace and
       fails the smoke test with 12 errors
     - ``make gl-smoke``
   * - netlist running the armed end-to-end test against the reference model
     - pass, and a single-copy upset of the armed flag leaves every pin as it
       was
     - ``e2e_quench`` over 144,666 cycles, read armed in cycle 48,194, 105 of
       105 scores equal to the model, permit drop 117 cycles after the
       model's trip in cycle 106,550. Copy b of the armed flag flipped in
       cycle 48,294 leaves the voted flag at 1, the test passes and the pin
       trace (28,015 changes) equals the clean run. With copies b and c
       flipped the flag clears and the permit stays up through the model's
       trip, so the test fails with 16 errors
     - ``make gl-e2e`` (also the last step of ``make gl-smoke``)
   * - random initial state in the netlist block libraries
     - each library takes ``+verilator+rand+reset`` and the seed
     - a probe of the DMA library before reset read all zeros with
       ``rand+reset+0``, all ones with ``+1``, and values that repeat for a
       seed and change with it for ``+2``. Only seed 1 is run
     - probe outside the suite, on the netlist of commit 3bc9706

``make gl-smoke`` with ``gl-e2e`` took 21 min here with three block libraries
built at once (``GL_BLOCK_LANES=3``), most of it the 36 block libraries.
