Design review
=============

The plan was reviewed before any RTL was written. The reviewers had no part
in the plan and were given only the requirements and the plan. They worked
concrete cases through it, and every finding changed the plan. Later changes
to the architecture were reviewed in the same way, from the requirements, the
plan and the specification. Their findings were decided and their rules
written into the specification, except rows 35, 61, 67, 79 to 84, 86 and 87,
which are open.

Each row gives the failing case that was shown, its severity, the fix or the
reason for none, and the test or run that covers the case today. Test names
are ``make test`` entries, and top-level tests are named ``build.test``. An
open rule is a case that the specification did not settle.

Plan, first review
------------------

.. list-table::
   :header-rows: 1
   :widths: 5 42 11 24 18

   * - row
     - failing case
     - severity
     - fix, or reason for none
     - covered by
   * - 1
     - Armed on bank A, the host loads bank B and swaps to it without a new
       digest. Nothing clears the flag, so the network may trip on unchecked
       weights.
     - high
     - Every swap loads the armed flag with the result of its own checks.
     - ``default.dr_swap_no_digest``, proof ``arm``
   * - 2
     - After a full refill on bank A the host swaps to bank B and arms at once.
       For 126 evaluations the deeper layers read history made with bank A.
     - high
     - A bank-changing swap restarts every refill count and never arms. The
       host arms with a same-bank swap after the refill.
     - ``default.dr_bank_change_no_arm``, ``default.swap_inflight``
   * - 3
     - Staleness is defined as no completed window within a tick. A window
       closing one cycle either side of the strobe raises a false fault, and
       one lost sample locks the cavity into faults.
     - high
     - Staleness is timed per cavity from its last completion or
       synchronization, with a limit of 1332 + ``SKEW_LIMIT`` cycles. The
       strobe only stamps records.
     - ``default.dr_window_edge``, ``default.dr_lost_sample``
   * - 4
     - A parked cavity keeps streaming while disabled. Each of its samples is
       an order fault, so no other cavity can ever arm.
     - high
     - Samples of disabled cavities are dropped and counted with no fault.
       Enabling a cavity resynchronizes it and restarts its refill.
     - ``default.dr_disabled_streams``
   * - 5
     - The largest build (8 cavities, 32 channels, 8 layers) reads one 256-bit
       weight word a cycle into one requantizer lane and takes about 888 cycles
       against 800.
     - high
     - Banks are read 512 bits a cycle and the requantizer has eight lanes.
       The head is folded onto the last layer's output.
     - ``large.dr_large_latency``, unit test ``hist8``
   * - 6
     - The tick record does not fit its words once the armed bit, flags and
       cycle offset are added.
     - medium
     - A record is three 256-bit words.
     - unit test ``pm``, ``default.dma_backpressure``
   * - 7
     - Post-mortem double-bit errors are seen only at drain and never disarm,
       and the buffer has no init pass. One port cannot scrub 5,120 words in a
       tick.
     - high
     - Three 512-word SECDED memories hold one record word each. Each is
       scrubbed every tick and initialized after reset, and disarms like every
       SRAM.
     - unit tests ``pm`` and ``ctrl``, ``default.dbe_postmortem``,
       ``large.dbe_postmortem``
   * - 8
     - A scrub pass paced once a tick revisits a word after just over a tick,
       and the 2,048-word ring of the 8-layer build needs 1.6 ticks a pass.
       Rows of the active bank beyond the image are never read.
     - medium
     - Passes run back to back. No scrubbed memory has more than 1,024 words
       behind one port, and the scrubber covers both whole banks.
     - unit tests ``wstore`` and ``hist8``
   * - 9
     - A controller that spreads the cavities over the sample period closes
       cavity 7's window 146 cycles after cavity 0's, so a 64-cycle skew limit
       declares cavities stale every tick.
     - medium
     - ``SKEW_LIMIT`` defaults to 192. Samples of one instant share a sequence
       number, and closing a different window is an order fault.
     - ``default.dr_spread``
   * - 10
     - Scores above ``TRIP_HI`` during the refill let the persistence count
       reach ``PERSIST`` while disarmed, so the arming swap trips at once.
     - medium
     - The count is held at zero while disarmed.
     - ``default.dr_refill_high_scores``

Plan, second review
-------------------

.. list-table::
   :header-rows: 1
   :widths: 5 42 11 24 18

   * - row
     - failing case
     - severity
     - fix, or reason for none
     - covered by
   * - 11
     - Synthesis merges the three copies of a voted flop, which have the same
       inputs, and the voter becomes a wire. One upset then trips a cavity or
       clears a trip, and no RTL check notices.
     - high
     - The state and next-state logic of each copy sit in a separate
       instance. ``keep_hierarchy`` on the instances and ``keep`` on the flops
       hold them through synthesis.
     - proof ``vote``, unit tests ``ctrl`` and ``tmr``, ``default.seu_voted``,
       the copy check of ``make synth``, ``make gl-smoke``
   * - 12
     - A dead cavity keeps counting refill, because every evaluation counts
       whatever its data, so the block can arm on filler history.
     - high
     - Only evaluations of valid windows count. Any other evaluation restarts
       the count, so a faulted cavity holds it at zero.
     - ``default.dr_dead_cavity``
   * - 13
     - A normalization write disarms the block but does not restart the refill,
       so a same-bank swap re-arms on history made with two scales.
     - high
     - Normalization and calibration writes restart the cavity's refill. The
       window in progress and any window waiting for its evaluation are
       invalid.
     - ``default.dr_norm_write``
   * - 14
     - The plain mean of a wrapped phase near half a turn jumps between about 0
       and 45 degrees from window to window.
     - high
     - A per-cavity phase reference is subtracted before wrapping, and the mean
       is taken over differences from the window's first sample.
     - ``default.dr_phase180``, unit test ``front``
   * - 15
     - After a sequence gap the samples up to the next window start are either
       discarded, which blinds the backstop for up to 832 cycles, or forwarded
       with ``D`` spanning two sample periods.
     - high
     - Every framed sample goes to the backstop, and ``D`` and ``dE`` are zero
       on the first sample after a discontinuity.
     - ``default.dr_gap_backstop``, unit test ``front``
   * - 16
     - The toggle period is not specified. A trip just after a falling edge is
       invisible at the pins until the next missing rising edge, which is in no
       latency budget.
     - medium
     - Permits toggle with a period of 8 cycles. A drop counts at the first low
       pin in a high phase, which adds at most 4 cycles to both budgets.
     - ``default.dr_permit_rule``, the permit monitor of every top-level test

Later changes
-------------

Four changes made after the plan's reviews alter the architecture:

- the layer-0 ring moved from flops into two SECDED memories;
- every trip edge pushes its own record;
- more state is held in three voted copies;
- the stream stalls when two window buffers are held.

We reviewed them at the sizes of the default build (8 cavities, 32 channels,
6 layers) and the large build (8, 32, 8).

.. list-table::
   :header-rows: 1
   :widths: 5 42 11 24 18

   * - row
     - failing case
     - severity
     - fix, or reason for none
     - covered by
   * - 17
     - Default build at the full AXI rate. While evaluation 9 runs, windows 10
       and 11 hold both buffers. After a gap the cavities resynchronize on
       window 14, whose closing beat 0 is checked against the free buffer of
       window 12. Window 14 then needs a third buffer.
     - medium
     - The ``w - 2`` wording of the specification was wrong. A closing beat 0
       now stalls while the buffer of its parity holds another window, as the
       RTL already did. Window 14 waits for window 10.
     - unit test ``overrun``, ``default.parity_stall``
   * - 18
     - Small build, armed with a full refill. A lost sample of window 12 makes
       the cavity wait, no window 12 trigger comes, and the cavity
       resynchronizes on window 13 with its count still at 127. A same-bank
       swap then arms on history that takes windows 11 and 13 as consecutive.
       The default build does the same when every cavity faults in one window.
     - high
     - A stream fault restarts the count at the edge that sets ``FAULT_CAUSE``.
       A complete window of the cavity not yet triggered becomes invalid.
       Every evaluation triggered before the fault that ends after it leaves
       the count at 0.
     - unit test ``overrun``, ``default.fault_refill``
   * - 19
     - An upset clears the single pulse that reports a bank change. Bank B
       becomes active with every count still at 127, so a same-bank swap arms
       on history made with bank A (row 2 after one upset).
     - medium
     - The counts restart when the voted active bank differs from its voted
       value of the previous cycle.
     - unit test ``ctrl``. The ``seu_voted`` tests upset the previous bank at
       same-bank swaps only, so this case is not run at the top level.
   * - 20
     - Disarmed with a full refill, the host writes ``SWAP`` to the active bank
       and then a new ``BS_PD[0]`` with no new digest. An upset clears the
       single pulse with which the protected write restarts the walk. The walk
       matches ``DIGEST`` on the old value, and the swap arms with a threshold
       that no digest covers.
     - medium
     - The walk start request is held in three voted copies. A done pulse in
       the cycle of the request is ignored as before.
     - unit test ``ctrl``, proof ``arm``. The ``seu_voted`` tests place no
       protected write in the walks they upset, so this case is not run at the
       top level.
   * - 21
     - A same-bank swap with every check met takes effect in the cycle in which
       the layer-0 scrubber finds a double-bit error. The specification's
       Meeting requests section settled this only for a protected write. If
       the swap wins, the block stays armed with ``ECC`` set and the cavity at
       zero refill. A deadline miss or a stream fault in the swap cycle meets
       the same gap.
     - high if the swap wins, open rule
     - The rule gives the edge at which the cause bit sets and the flag
       clears. The RTL already resolved every disarm event this way.
     - unit test ``ctrl``, ``default.swap_edge_event``
   * - 22
     - An upset in the trigger queue drops a waiting trigger or leaves the
       sequencer waiting for one. With no decision no miss is raised, and the
       block stays armed with the network blind. It is also open whether a
       late decision of an armed block can still trip.
     - medium, open rule
     - Timers kept apart from the trigger queue raise one miss per evaluation
       at latency ``DEADLINE + 1`` if its decisions are not all in. Decisions
       from latency ``DEADLINE + 2`` on find the block disarmed.
     - unit test ``overrun``, ``default.deadline_miss``,
       ``default.stream_overrun``
   * - 23
     - A ``CAV_EN`` write that disables the last cavity still expected releases
       the trigger. The reference cycle is defined only for a closing sample or
       a stale declaration, so ``MAX_LATENCY`` and the deadline check have no
       start.
     - low, open rule
     - The reference is the cycle after the write completes, as the RTL does.
     - unit test ``overrun``, ``default.cav_en_release``
   * - 24
     - A ``TRIP_POP`` of the empty FIFO completes in a push cycle. Meeting
       requests let both happen, with the pop freeing its entry first. This
       can be read as popping the record just pushed, which is a loss with no
       ``OVF``.
     - low, open rule
     - The rule is written as the RTL already behaves.
     - unit test ``ctrl``. Not run at the top level.
   * - 25
     - Eight trip edges in one cycle add 8 to ``TRIP_COUNT``. Meeting requests
       gave a clear in the same cycle with the increment of 1.
     - low, open rule
     - The rule is written as the RTL already behaves.
     - unit test ``regs``. Not run at the top level.
   * - 26
     - In the small build word 1 of each layer-0 memory belongs to no cavity.
       A double-bit error found there has no owner whose refill can restart.
     - low, open rule
     - The rule is written as the RTL already behaves.
     - unit test ``hist_small``

We also recomputed the budgets by arithmetic. A trip reaches the pins at most
6 cycles after its decision (2 to the pins and up to 4 to the next high
phase).

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - budget
     - computed
     - limit
   * - decision after the trigger reference, by the plan's schedule
     - 580 (default), 772 (large)
     -
   * - trip at the pins after the trigger reference
     - 586 (default), 778 (large)
     - 800
   * - trip at the pins for a decision at ``DEADLINE`` (784)
     - 790
     - 800
   * - layer-0 tap read and decode, which do not depend on the new window
     - inside the 40 cycles of the front end
     - 40
   * - large build at the pins with 3 cycles of tap read and decode in series
     - 19 cycles to spare
     - 800
   * - init pass of the largest memory behind one port (1,024 words)
     - 1,024 cycles
     - about 1,165 cycles, the earliest window close after reset at 2 MS/s

The image rows (283, 57, 389), the 6,160 drain beats in 385 bursts, the
``23 * N_CAV + 3`` digest registers, the 72-bit layer-0 words and the widths
of the refill count, the clear window and the FIFO count all check.

Stale timers in a stall
-----------------------

The stale timers used to run while ``s_axis_tready`` was 0, so a short burst
ahead of the rate had every cavity faulted stale by the block's own stall.
The change that holds the timers in a stall cycle was reviewed at the sizes
of the default build, with the rule as first proposed, which held all three
timers. Rows 27 to 31 changed that rule.

.. list-table::
   :header-rows: 1
   :widths: 5 42 11 24 18

   * - row
     - failing case
     - severity
     - fix, or reason for none
     - covered by
   * - 27
     - Armed at 2 MS/s with window 10 open, cavity 3 sends a closing beat 0
       whose flipped sequence bit reads as window 8. The beat waits for the
       even buffer that window 10 holds, which only the frozen skew timer could
       release. The stall never ends, and the block stays armed while neither
       the network nor the backstop sees a sample. A disabled cavity 16
       samples off, a resent old sample and a cavity index of ``N_CAV`` or
       more do the same.
     - high
     - The skew timer always advances. The open window therefore always
       triggers and every stall ends. Only the idle and completion timers hold
       in a stall cycle.
     - unit test ``overrun``, ``default.stall_skew``
   * - 28
     - At the full rate a silent cavity keeps window 10 open while a closing
       beat of window 11 waits for the buffer of window 9. With the skew timer
       frozen the beat is accepted with window 10 still open. Seven healthy
       cavities then get order faults for one silent one.
     - medium
     - As row 27.
     - unit test ``overrun``, ``default.stall_edges``. The order faults of
       healthy cavities are not run at the top level.
   * - 29
     - The specification still says that a controller running ahead of the
       network has its cavities fault stale. Such a burst disarms the block
       through a deadline miss instead, without restarting any refill count,
       when two windows close less than about ``2E - DEADLINE`` cycles apart
       (``E`` the latency of an evaluation that starts at once).
     - medium
     - The sentence is replaced by this outcome.
     - unit test ``overrun``, ``default.stream_overrun``,
       ``default.burst_catchup``, ``default.stale_stall``
   * - 30
     - The cycle of a stale declaration next to a stall is undefined, for an
       idle limit reached as a stall starts and for ``STALE_LIMIT`` written
       lower during a stall. That cycle can be a trigger reference and decides
       which evaluations count toward the refill.
     - low
     - A timer declares in the first advancing cycle at or above the limit in
       effect. A new limit is in effect for all three timers from the cycle
       after its write. The RTL was changed so that the completion timer
       compares with the register directly.
     - unit test ``overrun``, the ingest checker, ``default.stall_skew``,
       ``default.stall_edges``, ``default.stale_stall``. The idle limit at a
       stall start and limit writes in a stall are run in the unit test only.
   * - 31
     - It is unclear which misframed beats wait (for example a beat 0 with
       ``TLAST`` and ``seq[2:0] = 7``, or the beats dropped after a beat 1
       without ``TLAST``).
     - low
     - Every beat taken as beat 0 with ``seq[2:0] = 7`` waits. A beat 1 or a
       dropped beat never waits. The RTL already did this.
     - unit test ``overrun``, ``default.stall_misframe``

Decisions, deadline monitor and order check
-------------------------------------------

Three faults found in the landed block were fixed together, and the change
was reviewed before its RTL was written. A single upset of a tag or strobe
flop of a MAC pass could drop, add or move a decision or write a layer output
into another cavity's ring. The deadline timers could fall a trigger behind
for good after one lost decision. The ingest compared a closing window with
the last triggered window only.

.. list-table::
   :header-rows: 1
   :widths: 5 42 11 24 18

   * - row
     - failing case
     - severity
     - fix, or reason for none
     - covered by
   * - 32
     - Before the first trigger the last triggered window T holds its reset
       value. A controller that starts at window 6,250 then has every cavity
       fault at every window for up to 4,096 windows. A stream outage or a
       pause with every cavity disabled does the same.
     - high
     - T is forgotten at reset and in every cycle with no synchronized enabled
       cavity and no trigger. While T is forgotten, a closing sample with no
       window open opens its window.
     - unit test ``overrun``, ``default.order_lag``
   * - 33
     - The armed flag can still read 1 in the cycle after a protected write
       completes, while the new ``TRIP_HI`` is already in effect. A decision
       then trips on an unchecked threshold with the armed bit set in its
       record.
     - high
     - A protected write clears the flag at the edge that completes it, as the
       RTL does. The specification names the edge of every event. The model
       cleared the flag one edge later and was fixed.
     - model self-test, ``default.policy_trip``, ``default.trip_fifo_full``
   * - 34
     - At the full rate a two-copy upset drops a queued trigger while another
       waits behind it. The lost trigger's timer raises no miss, or keeps
       running while the next trigger finds every timer in use.
     - medium
     - A timer whose queue entry is gone raises its miss at once and is freed.
       A trigger that finds all three timers busy raises its miss at once.
     - unit test ``deadline``, ``default.deadline_lost_decision``
   * - 35
     - After the same dropped trigger every ring takes the neighbours of the
       lost window as consecutive with every refill count full, so the host can
       re-arm on a receptive field with a missing window.
     - medium
     - None, because the case needs two upsets in one voted register. The miss
       disarms. The missing refill restart is listed among the known
       issues.
     - none
   * - 36
     - A tag flip ahead of the requantizer's four group outputs fails in four
       cycles and again at the head, so one upset adds 1 to 5 to the error
       counter. A flip while idle depends on leftover tags.
     - medium
     - Every failing cycle disarms, but ``SCHED_ERR`` and
       ``IRQ_STATUS.ECC_UNCORR`` take only the first failure after reset or
       after an evaluation ends.
     - ``default.seu_tags``, unit test ``mac32``
   * - 37
     - A flip of one slice's accumulate enable corrupts a 12-slice pass while
       its tags stay right, so no check sees it and the block stays armed.
     - medium
     - The array strobes a pass only after the slice count of its layer. The
       window events and the MAC feed control are voted, because a lost slice
       strobe would misrotate the weights of every later pass.
     - ``default.seu_tags``, unit tests ``mac32`` and ``hist``
   * - 38
     - In the last layer the requantizer and head checks are live in one cycle
       for two cavities, and between evaluations no cavity is scheduled. The
       refill count that a schedule error restarts is undefined.
     - low
     - The count of the cavity expected at the failing check restarts. No
       count restarts when that check expects no output.
     - ``default.seu_tags``
   * - 39
     - A head-check error at the last cavity's decision restarts its count on
       the edge at which the evaluation ends, so ``REFILL`` can read 0 or 1.
     - low
     - The count restarts at the edge after the failing cycle and again at the
       end of the evaluation, so it reads 0.
     - ``default.seu_tags``
   * - 40
     - The error table of the Memories and errors section has lost its rows,
       while the schedule error is defined by reference to it.
     - low
     - The table is restored, with a schedule-error row.
     - reading
   * - 41
     - A stale declaration releases the open window in the cycle in which
       another cavity's closing sample of the next window is accepted. Whether
       a window is open for that sample is undefined.
     - low
     - The sample sees the open window as it stood at the start of its cycle
       and is an order fault, as the RTL and the model already did.
     - unit test ``overrun``

Input slice, stall bound and control fixes
------------------------------------------

The change did the following:

- the control state of the ingest is voted;
- a two-entry input slice ahead of the stream checks drives
  ``s_axis_tready`` from flops;
- a stall bound keeps a buffer that is never released from stopping the
  stream for good.

In the same change a ``NORM`` or ``CAL`` write was made to break the history
of a cavity like a stream fault, ``STATUS.INIT_DONE`` was made to wait for
the post-mortem pass, and a bank port write was ordered against a swap. The
specification text of all three parts was reviewed before the RTL landed, by
a reviewer who read no RTL. Rows with severity "none" are cases that were
worked through and held.

.. list-table::
   :header-rows: 1
   :widths: 5 42 11 24 18

   * - row
     - failing case
     - severity
     - fix, or reason for none
     - covered by
   * - 42
     - A release is lost to two upset copies, and the controller stops between
       the two beats of the closing sample that waits for it. The slice holds
       one beat, so ``s_axis_tready`` stays 1. A bound that counts cycles with
       ``s_axis_tready`` at 0 never comes. The idle and completion timers hold
       in every stall cycle, and the outage raises no fault.
     - medium
     - The bound counts consecutive stall cycles, whatever ``s_axis_tready``
       shows. A lone waiting beat reaches it at its 4,096th stall cycle.
     - ``default.stall_stuck`` (a lone closing beat 0 with its beat 1 held
       back), unit test ``overrun``
   * - 43
     - During a legal wait the controller pauses between beat 0 and beat 1 of
       the waiting sample. The idle timers of the other cavities hold until
       the wait ends, and the port does not show that cycle.
     - low
     - Not fixed. The read schedule gives the release of an evaluation that
       starts on a free network. The model learns the end of a wait from
       ``s_axis_tready`` and keeps the beat waiting until then.
     - known issue, no test
   * - 44
     - An evaluation is part way through its read at the stall bound. The
       flush kept the features it had taken. The Windows rule, the tick record
       and Refill gave three different answers.
     - medium
     - Validity follows the take. Cavities taken up to the bound cycle keep
       their features and valid windows. The others use zero features and
       have no valid window. Refill names the flush as the exception.
     - unit test ``hist`` (12 recovery cases), proof ``seq``, model self-test,
       ``default.stall_partial``
   * - 45
     - A ``NORM`` write completes in the cycle after the trigger reference
       cycle of a window. The specification did not say whether its closing
       sample and INT8 mapping use the old or the new value.
     - medium
     - A write from the window's sample 0 up to 33 cycles after its closing
       sample stores the window as zeros and counts no saturation.
     - unit test ``front`` (writes 1, 33 and 34 cycles after the closing
       sample), ``default.norm_queued``
   * - 46
     - Four sentences contradicted the bound: a waiting cavity raising no
       further fault, the open window always triggering, a release in
       ``R + 1``, and a cross-reference to the wrong section.
     - low
     - All four name the stall bound as the exception.
     - reading
   * - 47
     - A trigger arrives during the init pass, whose length was given only as
       at most 1,024 cycles. The start of its evaluation and its deadline
       outcome could not be predicted.
     - low
     - The specification gives the length of every pass. ``STATUS.INIT_DONE``
       reads 1 from cycle ``P + 2``. A held trigger starts after the weight
       load that follows the pass, which ends in cycle ``P + 87`` in the
       default and large builds.
     - ``default.init_done``, ``small.init_done`` (the ``INIT_DONE`` cycle
       only)
   * - 48
     - A trigger whose reference cycle is 474 or 475 in the default build
       starts in cycle 513 or 514 by the read schedule but after cycle 514 by
       the init-pass text.
     - low
     - Both texts now include the weight load that follows the init pass.
       Both triggers start in cycle 599.
     - probe runs outside the suite
   * - 49
     - A ``BANK_CMD`` write with partial strobes both had no effect and held
       a pending swap.
     - low
     - The hold applies only to a ``BANK_CMD`` write with ``pstrb`` of 0xF.
     - reading
   * - 50
     - A ``SWAP`` write completes during the init pass, and its walk reads
       words that the pass then overwrites.
     - low
     - A walk starts and restarts only once the pass of its bank has
       finished.
     - reading
   * - 51
     - The latency targets count from the slice take, one cycle after the
       transfer of beat 1 at the port.
     - low
     - The specification counts from acceptance at the slice output, and
       gives the backstop figures from the port transfer as well.
     - ``default.pd_residual``, ``default.dr_gap_backstop``,
       ``default.trip_retrip``
   * - 52
     - A release arrives one cycle before the bound cycle, in it, or one cycle
       after it.
     - none
     - The buffer is free from the cycle after its release. A release in the
       bound cycle has no further effect, and one in ``R + 1`` frees nothing.
     - unit test ``overrun`` (releases 4,093, 4,094 and 4,095 cycles into the
       stall)
   * - 53
     - A skew declaration falls in the bound cycle.
     - none
     - It gives the same stale fault. The open window is dropped with no
       trigger.
     - unit test ``overrun``
   * - 54
     - Reset asserts with beat 0 in the slice and beat 1 at the port.
     - none
     - The slice is emptied by reset, and ``s_axis_tready`` is 0 until the
       first cycle after reset.
     - ``default.reset_mid_packet`` (a reset in mid-packet, not placed on
       this exact beat pair)
   * - 55
     - A ``NORM`` write in the cycle of a trigger reference cycle, and in the
       cycles either side, with a second window queued.
     - none
     - The Windows and Refill rules give the same outcome.
     - ``default.norm_queued``
   * - 56
     - A bank port write to the target bank two cycles before, one before, at
       and one after a swap.
     - none
     - The first three hold the swap until a new walk has finished. The last
       is refused as a write to the active bank.
     - ``default.bank_swap_order``, unit test ``ctrl``
   * - 57
     - A ``CAV_EN`` write completes in the bound cycle.
     - none
     - A cavity that the write disables still takes the bound fault. The
       buffers recover either way.
     - reading
   * - 58
     - A stall bound during the init pass.
     - none
     - The earliest bound cycle is 4,097 cycles after reset, and the init pass
       takes at most 1,024.
     - reading

Walk budget of the weight banks
-------------------------------

A digest walk goes ahead of its bank's scrubber for a budget of at most
``IMAGE_ROWS`` reads, and the budget returns only after 512 scrub reads with
no walk read ahead of the scrubber. We reviewed the change from the
specification and the RTL of the bank port, in every shipped build. The pass
lengths below come from a cycle model of the port arbiter with the loads
placed on the sequencer's schedule, and the figure of row 59 was also run on
the RTL. A double-bit error is flagged one cycle after the scrub read that
finds it.

.. list-table::
   :header-rows: 1
   :widths: 5 42 11 24 18

   * - row
     - failing case
     - severity
     - fix, or reason for none
     - covered by
   * - 59
     - Large build, with the same-bank swap that arms the block. Its walk
       takes all 389 reads of its budget ahead of the active bank's
       scrubber, and one trigger reference comes 192 cycles late (the skew
       limit) while the next is on time, so two evaluations start 1,140
       cycles apart. The loads of both then fall in one scrub pass, and a
       double-bit error past the image that was planted just after its scrub
       read is flagged 1,503 cycles later. Triggers 1,288 cycles apart already
       give 1,344. The other builds stay within the tick at the 1,140-cycle
       spacing (``c7_32_7`` 1,291).
     - medium
     - The budget is gone. The walk reads a row only in the scrub read of
       that row, so a pass waits only for the loads or bank port commands of
       its time. At the 1,140-cycle spacing the model gives 902 cycles on the
       active bank of the large build, 849 in ``c7_32_7`` and 796 in the
       default build. Row 66 covers every spacing.
     - unit tests ``wstore_large`` and ``wstore_large_skew``
   * - 60
     - The listed case. A bank takes bank port commands at the full rate (one
       in 4 cycles) under a pending swap, the swap makes it active, and an
       evaluation's loads follow in the same pass. With triggers one tick
       apart the next evaluation's loads start about 600 cycles after the
       swap, and a double-bit error is flagged at most 1,330 cycles after it
       is planted in the large build, 1,197 in ``c7_32_7`` and 1,127 in the
       default build. The estimates of 1,500 and 1,380 added a whole image of
       loads after the swap. With closer triggers the case is that of row 59,
       and the commands add nothing.
     - none
     - The known issue is restated with these figures.
     - computation only
   * - 61
     - A stream faster than 2 MS/s keeps the evaluations back to back. The
       active bank then takes the loads of two or more evaluations in a pass,
       and with a walk a double-bit error is flagged after 1,539 cycles in the
       default build, 1,751 in the large build and 1,893 in ``c5_32_5``. In
       ``c5_32_5`` the loads alone make it 1,433, as they did before the
       change.
     - low, open
     - Not fixed. Since the walk reads only in the scrub reads, it adds
       nothing, and the figures with a walk no longer apply. The loads alone
       still pass the tick in ``c5_32_5`` (1,433) and ``c4_32_4`` (1,398),
       and row 67 shows that the block stays armed through such a stream.
       Listed in the known issues.
     - cycle model, probe runs (row 67)
   * - 62
     - The walk budget (``ws_wk_budget_q``) and the scrub read count
       (``ws_sc_quiet_q``) are single flops that "Single upsets" does not
       name. An upset can raise the budget (256 to 384 in the large build),
       or set the count to 512 just after a walk read and refill the budget
       in mid-pass, so a walk that restarts can take up to two budgets ahead
       of the scrubber in one pass. A flip the other way delays a walk by one
       pass.
     - low
     - Both flops are gone with the budget, because the walk reads only in
       the scrub read of the same row. Row 69 takes the flops of the new
       rule.
     - reading
   * - 63
     - Cases that held: a walk restarted in the refill cycle, a refill that
       meets a walk read (the decremented budget is kept), a budget spent in
       mid-walk, reset and the init pass in mid-pass, and a swap in mid-pass.
       The budget falls only on a walk read over a requesting scrubber and
       the count restarts only then, so with the budget spent the scrubber
       runs and refills it within a pass, and every walk ends unless bank
       port writes keep restarting it. The host keeps its place ahead of the
       walk, so the 40-cycle bound holds. Before the cap of row 59 the pass
       lengths with triggers one tick apart were 1,078 and 1,060 (default),
       1,290 and 1,202 (large) and 1,184 and 1,131 (``c7_32_7``), for the
       active and the inactive bank.
     - none
     - None needed.
     - unit tests ``wstore`` and ``wstore_large``, computation
   * - 64
     - Cases that held in the other SECDED memories, whose scrubbers also
       yield to their users. A history ring's users are three operations per
       cavity and evaluation, which cannot restart, and its largest memory
       behind one port has 1,024 words, so a pass takes at most about 1,075
       cycles. A layer-0 memory holds ``N_CAV`` words rounded up to a power of
       two. A drain reads each post-mortem memory twice within about 3
       cycles at its start and then at most once per 12 beats, and its own
       reads pass the decoder, so a pass takes about 565 cycles by reading and at most
       960 in a probe of the ``pm`` unit test with drains running.
     - none
     - None needed.
     - ``dbe_deep_history`` (460 cycles for a word only the scrubber
       reaches), reading and a probe outside the suite
   * - 65
     - The host raises ``SKEW_LIMIT`` (and ``STALE_LIMIT`` to at least
       ``SKEW_LIMIT`` + 167), and one cavity stops sending. Its stale fault
       at ``SKEW_LIMIT`` cycles after the others closed window k releases
       trigger k, while window k + 1 triggers on time, so at 2 MS/s two
       evaluations start 1,332 - ``SKEW_LIMIT`` cycles apart. A same-bank
       swap then walks the active bank. The walk's 256 reads, the hidden
       layer loads of both evaluations and the preload between them fall in
       one scrub pass, and a double-bit error past the image that was planted
       just after its scrub read is flagged 1,476 cycles later in the large
       build (``SKEW_LIMIT`` 400, and any value of 312 or more) and 1,335 in
       the default build (``SKEW_LIMIT`` 600, 580 or more). The small build's
       budget of 57 rows keeps it within the tick. A cavity that lags and is
       disabled by a ``CAV_EN`` write between the two windows gives the same
       spacing. Row 59 took the reset value of ``SKEW_LIMIT`` as the worst.
     - low
     - The walk reads a row only in the scrub read of the same row, so its
       reads add nothing to a pass. Both unit tests pass, with the error
       flagged at worst 902 cycles after planting at either size. Over every
       ``SKEW_LIMIT`` the model gives at most 1,008 cycles in the default
       build and 1,038 in the large build (row 66).
     - unit tests ``wstore_skew`` and ``wstore_large_skew``

Walk in the scrub reads of the weight banks
-------------------------------------------

The walk budget of rows 59 to 65 was replaced by a simpler rule. The digest
walk takes no port slot of its own and reads a row only in the scrub read of
that same row, which is decoded once and checks the word for both. A scrub
pass of a weight bank therefore waits only for the layer loads or bank port
commands of its time, and a walk waits for the scrub pointer to reach row 0
and then keeps the scrubber's pace. A corrected word drops the two scrub
reads in flight and rewinds the pointer to the row after it, so together with
its write-back it costs a pass three port cycles.

We reviewed the change from the specification and the RTL of the bank port,
the walk, the sequencer's load schedule and the arm monitor, in every shipped
build. The figures come from a cycle model of the port arbiter with the loads
placed on the sequencer's schedule, whose load cycles and decision latencies
match the Latency table of the specification in every build. The model gives
the flag latency that the unit tests ``wstore_skew`` and ``wstore_large_skew``
measure at all 102 alignments they run, and it gives every figure of six
probe runs of the same testbench outside the suite. As in the unit test, the
error is planted in row 511, past the image, where only the scrubber reads
it, in the cycle after its scrub read, and the latency counts from there to
the cycle in which the next scrub read of the row raises the uncorrectable
flag. At 2 MS/s a trigger is late by at most 1,331 cycles, because with a
window still open the next window's closing samples are order faults. The
small build has one cavity and no skew, so its triggers stay a tick apart.

.. list-table::
   :header-rows: 1
   :widths: 5 42 11 24 18

   * - row
     - failing case
     - severity
     - fix, or reason for none
     - covered by
   * - 66
     - Cases that held at 2 MS/s: the double-bit error of row 65 for every
       ``SKEW_LIMIT`` from 0 to 1,331, with the late trigger from a stale
       fault or a ``CAV_EN`` write, so that two evaluations start
       1,332 - ``SKEW_LIMIT`` cycles apart or back to back. The bank is the
       active one, or it takes bank port commands at one in 4 cycles until a
       swap makes it active, or it is active until a swap makes it inactive
       and the commands start, or it is swapped in and out again within one
       pass. The longest flag is 1,138 cycles in ``c7_32_7`` and 1,038 in
       the large build, 194 and 294 cycles within the tick. The table below
       gives every build. With the most loads in a pass, 39 corrected words
       in that pass would take ``c7_32_7`` past the tick and 45 the large
       build, and the other builds need 72 or more.
     - none
     - None needed.
     - unit tests ``wstore_skew``, ``wstore_large_skew`` and
       ``wstore_c5_32_5_skew`` over ``SKEW_LIMIT`` values from 192 to 1,332
       with the scrub read of row 511 placed in the last free cycle before
       each load (worst 1,008, 1,026 and 973 cycles), cycle model, probe
       runs
   * - 67
     - The host raises ``SKEW_LIMIT`` above a pause of the whole stream,
       and the controller then sends the windows it held back ``N`` cycles
       apart, where ``N`` is the distance between the starts of two
       evaluations back to back (371 in ``c5_32_5``, 288 in ``c4_32_4``).
       No window is open in the pause, and every evaluation of the catch-up
       starts at latency 39, so no fault or deadline miss follows and the
       block stays armed. The layer loads of four or more evaluations then
       fall in one scrub pass, and a double-bit error past the image that
       was planted just after its scrub read is flagged after 1,433 cycles
       in ``c5_32_5`` (a pause of about 3,840 cycles and five windows, or
       1,362 after about 2,880 cycles and four) and 1,398 in ``c4_32_4``
       (six windows or more). The other builds stay within the tick (1,275
       in ``c3_16_8`` at most). With
       every source at 2 MS/s, lags removed one window at a time bring three
       evaluations back to back only in the large build (lags 1,331, 817
       and 303 cycles), which gives the figures of row 66.
     - low, open
     - Not fixed. Every image row is read by the loads of each evaluation,
       here ``N`` cycles apart, so the late flag belongs to a row past the
       image, which holds no weights. No score depends on it, and what comes
       late is the error's report and ``DISARM_CAUSE.ECC``, by up to 101
       cycles. A mend would need scrub reads that the loads cannot hold off.
       This is row 61 without the walk's share.
     - cycle model, probe runs at the sizes of ``c5_32_5`` (1,433 and
       1,362) and ``c4_32_4`` (1,398)
   * - 68
     - Cases that held in the walk. A walk started just after the scrub
       read of row 0 waits a whole pass, then takes ``IMAGE_ROWS`` scrub
       reads, and is done ``23 * N_CAV + 12`` cycles after its last row
       read. The longest at 2 MS/s is 1,956 cycles in ``c7_32_7`` and 1,944
       in the large build, and 2,176 in ``c5_32_5`` under the catch-up of
       row 67, against the checker's bound of two ticks (2,664). A walk of a
       bank under bank port commands at the full rate takes at most 1,395
       cycles. About 134 corrected words in one walk would take the large
       build to the bound. ``SWAP``, a protected write and a bank port write
       to the target restart the walk and the checker's count. The active
       bank cannot change during a walk, because a swap takes effect only
       after its walk is done and a ``SWAP`` write restarts the walk with its
       new target. The pointer holds at row 0 during the init pass, so a
       walk requested then reads from row 0 once the pass ends, and reset
       ends any walk. A rewind puts the pointer back at most two rows behind
       the walk's next row, and the walk keeps the corrected data of the
       rows it has read. The pointer visits every row in every pass, and the
       loads or commands never take every cycle of a bank, so a walk that is
       not restarted always ends.
     - none
     - None needed.
     - unit tests ``wstore_skew`` and ``wstore_large_skew`` (walks of up
       to 1,821 cycles), cycle model
   * - 69
     - The scrub pointer (``ws_sc_ptr_q``), the walk's row counter
       (``ws_row_q``) and its issued flag (``ws_rows_issued_q``) are single
       flops, and "Single upsets" named the budget flops, which are gone,
       and not these. A pointer flip skips or repeats up to 256 rows of one
       pass, so a double-bit error in a skipped row is flagged up to about
       two passes after planting, and a repeat lengthens the pass by up to
       256 reads. The walk cannot skip a row or take another row's data,
       because the pointer gives both the address and the match, and a
       pointer flip only delays it by up to a pass, which can take it past
       the checker's two ticks. A row counter flip makes the walk digest
       other rows (above the last image row it reads on through row 511 and
       wraps, at most a pass more), and an issued flag flip ends the rows
       early or, in the four drain cycles, reads on. The digest then differs
       and the block stays disarmed, as for the CRC flops. A flip of the
       walk state to idle ends the walk with no done, so the swap waits for
       the next ``SWAP`` write, which "Single upsets" did not state.
     - low
     - "Single upsets" now names these flops with their outcomes, the
       hanging walk included, and no longer the budget flops. A late flag
       needs a double-bit error as well, so it takes two faults. No test
       upsets the pointer, the counter or the flag. Row 72 votes the walk
       state.
     - reading, and unit test ``wstore_seu_walk`` for the walk state
   * - 70
     - The write-back buffer of a weight bank keeps the decoded data, row
       and half mask of the last corrected word after its write-back, and
       it is encoded only when written. The host loads the inactive bank
       after the scrubber has corrected and written back one of its words,
       so the buffer holds that word's old data. The bank is swapped in and
       armed with a matching digest. One flip of ``ws_sc_wb_q`` from 0 to 1
       then writes the old data with fresh check bits over the new word. No
       ECC event follows, the block stays armed, and every later evaluation
       uses the old weights until the next walk of the bank. A flip of the
       buffer's data or row while a write-back waits for the port (up to 53
       cycles behind a load) writes a wrong word in the same way.
       "Single upsets" has no row for the buffer.
     - medium
     - Every group of single flops that can cause a write-back, in the
       weight banks and in ``gq_scrub``, carries a guard flop with its even
       parity. A group whose parity fails is treated as empty, so a failing
       hold drops its write-back and clears the buffer, and the next pass
       finds the error again. The weight bank's buffer holds the two code
       words encoded at the correction and writes them unchanged, so a data
       flip is a correctable error, and its half mask is cleared when the
       write-back is done. A bank port request whose copy fails parity
       writes nothing. "Single upsets" lists the groups.
     - unit tests ``wstore_seu_wb`` and ``hist_seu_wb`` (``gq_scrub`` of a
       history ring)
   * - 71
     - Cases that held in the other SECDED memories with evaluations closer
       than a tick. The users of a history ring port are three operations
       for each of its cavities in each evaluation, and evaluations start at
       least ``N`` cycles apart at any stream rate. The largest port (1,024
       words of layer 6 in the large build, ``N`` = 818) fits two
       evaluations in a pass, which then takes at most 1,073 cycles. A
       layer-0 memory holds at most eight words. A post-mortem memory gains
       one capture write per evaluation, and its drain reads follow the DMA,
       not the evaluations. The figures of row 64 stand.
     - none
     - None needed.
     - probe of one 1,024-word ring port over 2,500 passes with the
       operations of evaluations 818 apart (1,073 cycles), cycle model. The
       ``hist`` and ``pm`` unit tests were not run for this.
   * - 72
     - The init pass flag of every SECDED memory (``ws_init_q`` of a weight
       bank, ``hs_init_q`` of a history ring, ``pm_init_q`` of a
       post-mortem memory) is a single flop. A flip that sets it after
       reset runs the init pass again, which writes zero with valid check
       bits into every word and flags nothing. An active weight bank then
       gives zero weights to every later evaluation while the block stays
       armed, so the network cannot trip, a ring gives zero history taps,
       and a post-mortem memory loses one word of every record of a frozen
       capture.
     - medium
     - The init flag of every memory is voted, so one upset copy is
       outvoted at once and repaired at the next edge. The row counters of
       the passes stay single, because they act only in the pass after
       reset. The walk state of row 69 is voted in the same way, so every
       walk that is not restarted finishes.
     - unit tests ``wstore_seu_init``, ``hist_seu_init``,
       ``hist_seu_init0``, ``pm_seu_init`` and ``wstore_seu_walk``

The figures of the cycle model per build, for the double-bit error past the
image at 2 MS/s over every ``SKEW_LIMIT`` (rows 66 and 67) and for the walk
(row 68), are given below. The swap columns take bank port commands at one in
4 cycles before or after the swap. The catch-up column is the pass of row 67
with the loads alone.

.. list-table::
   :header-rows: 1
   :widths: 12 8 10 10 10 8 9 9 12 12

   * - build
     - image rows
     - active bank
     - swapped in
     - swapped out
     - margin
     - corrected words to pass the tick
     - catch-up
     - walk at 2 MS/s
     - walk in the catch-up
   * - default
     - 283
     - 1,008
     - 932
     - 1,008
     - 324
     - 72
     - 1,026
     - 1,626
     - 1,732
   * - small
     - 57
     - 570
     - 708
     - 704
     - 624
     - 157
     - 999
     - 792
     - 1,145
   * - large
     - 389
     - 1,026
     - 1,038
     - 1,008
     - 294
     - 45
     - 1,026
     - 1,944
     - 1,944
   * - c3_16_8
     - 117
     - 747
     - 797
     - 846
     - 486
     - 122
     - 1,275
     - 942
     - 1,633
   * - c5_32_5
     - 230
     - 973
     - 935
     - 991
     - 341
     - 86
     - 1,433
     - 1,327
     - 2,176
   * - c2_16_7
     - 102
     - 717
     - 785
     - 821
     - 511
     - 128
     - 1,227
     - 875
     - 1,516
   * - c8_16_6
     - 87
     - 687
     - 756
     - 765
     - 567
     - 143
     - 921
     - 993
     - 1,258
   * - c4_32_4
     - 177
     - 867
     - 892
     - 905
     - 427
     - 107
     - 1,398
     - 1,145
     - 1,959
   * - c6_16_5
     - 72
     - 657
     - 753
     - 758
     - 574
     - 144
     - 991
     - 927
     - 1,281
   * - c7_32_7
     - 336
     - 1,132
     - 1,138
     - 1,114
     - 194
     - 39
     - 1,185
     - 1,956
     - 2,027

Single upsets of the bank port, the drain and the memory control
----------------------------------------------------------------

Once rows 70 and 72 were mended, we read every file under ``rtl/`` for single
flops whose one upset writes a SECDED word with valid check bits, aims a
write at another word, or stops an operation for good. Flops that rows 69 to
72 already cover were left out. Every effect was derived by reading, and two
were then shown by probes on copies of the unit testbenches, outside the
suite (rows 76 and 78). The handshake of the bank port and the freeze and
count flags of the post-mortem buffer were then voted, and the drain's count
of reads in flight was changed. "Single upsets" in the specification gives
every outcome that remains.

.. list-table::
   :header-rows: 1
   :widths: 5 42 11 24 18

   * - row
     - failing case
     - severity
     - fix, or reason for none
     - covered by
   * - 73
     - The request flag of the bank port in ``gq_wstore`` (``ws_hs_pend_q``)
       flips to 1 with no command. The bank runs a command with the held
       fields of ``BANK_ADDR`` and ``BANK_DATA`` and the direction of the
       latest APB setup, which often says write. If ``BANK_ADDR`` names the
       inactive bank, ``BANK_DATA`` is stored there with fresh check bits.
       The register file drops the answer, so there is no bank write event,
       no walk restart and no swap hold. Nothing changes while ``BANK_DATA``
       holds the word last written or read at ``BANK_ADDR``. If the host has
       written either register since its last command, and the bank is the
       target of a pending swap whose walk has read that row, the swap can
       arm on a bank that no longer matches its digest.
     - medium
     - The request flag is voted (``u_hs_pend``), with the same request and
       grant cycles.
     - unit test ``regs_port_seu_pend``, ``default.seu_port``
   * - 74
     - The command direction of ``gq_regs`` (``rg_cmd_we_q``) flips from 1
       to 0 in the cycle before the grant of a write command or between the
       grant and its answer. The bank writes, because its own copy was
       loaded a cycle earlier, but the register file takes the answer as a
       read, so the write raises no bank write event. For a write to the
       target of a pending swap the outcome is that of row 73. A flip earlier
       in the command turns the write into a read, and a flip from 0 to 1
       acks a read as a write and restarts the walk, both fail-safe.
     - medium
     - The command flag and its direction are one voted register
       (``u_cmd``), loaded at the setup of every access.
     - unit test ``regs_seu_command``, ``default.seu_port``
   * - 75
     - The command flag of ``gq_regs`` (``rg_cmd_q``) flips to 1 in the
       access phase of another access and runs a bank command with the held
       fields. A write to the inactive bank restarts the walk, and one to the
       active bank is refused as a protected write, so the case is
       fail-safe. The flag also stayed set after a command, so a flip of the
       APB valid flag between transfers issued the last command again.
     - low
     - Voted with the direction as in row 74, and cleared when its access
       completes.
     - unit test ``regs_seu_command``
   * - 76
     - The bank port handshake hangs. A flip that sets the issued flag of
       ``gq_regs_bank`` (``rg_issued_q``) between commands makes the next
       ``BANK_CMD`` write raise no request. A flip that clears the request
       flag of ``gq_wstore`` while a command waits behind loads or the init
       pass, or one of its answer flags (``ws_hs_ack_q``, ``ws_hs_rd_s1``,
       ``ws_hs_rd_s2``), loses the command or its answer. In each case
       ``pready`` never rises, so no register can be read or written and no
       clear, swap or drain start can be made until reset. A probe of the
       ``regs`` unit testbench set the issued flag between commands, and the
       next ``BANK_CMD`` write made no request and did not complete.
     - high
     - The issued flag (``u_issued``), the request flag (``u_hs_pend``) and
       the acknowledge, error and read stage flags (``u_hs_answer``) are
       voted, with the same cycles for request, grant, acknowledge and
       ``pready``.
     - unit tests ``regs_seu_issued``, ``regs_port_seu_pend`` and
       ``regs_port_seu_answer``, ``default.seu_port``
   * - 77
     - The freeze flag of ``gq_pm`` (``pm_frozen_q``) flips to 0 while a
       capture is frozen or drained, and every later evaluation writes its
       record over the capture, also during the drain. A flip to 1 freezes
       the buffer with no event and no ``IRQ_STATUS.PM_FROZEN``, and every
       trip is missed until the host writes ``UNFREEZE``. A flip of the count
       flag (``pm_count_q``) to 1 starts a count with no trip, which freezes
       up to 512 records later with an old header, and a flip to 0 loses the
       freeze of a capture. "Single upsets" allowed the content of one
       record.
     - medium
     - The freeze and count flags are one voted register (``u_capture``),
       with the same load cycles.
     - unit tests ``pm_seu_frozen`` and ``pm_seu_count``,
       ``default.seu_port``
   * - 78
     - The drain's count of reads in flight (``dma_rd_out_q`` in ``gq_dma``)
       was not cleared by a start and counted every read return, also while
       no drain ran. A flip of a read flag of a post-mortem memory
       (``pm_op_s1``, ``pm_op_s2``) in an idle cycle, in which the decoder
       nearly always holds a scrub word, returns a word that no drain asked
       for. The count then wraps, the next drain never finishes and busy
       stays 1 until reset, so the buffer stays frozen and every later trip
       is missed. A probe of the ``pm`` unit testbench, with the assertions
       off, set ``pm_op_s1`` while idle and showed the next drain not
       finishing.
     - medium
     - The count is cleared at a start and counts returns only while busy.
     - unit test ``pm_seu_stray``
   * - 79
     - A flip inside a running drain: a read return lost or added (a read
       flag of a memory, the decoder's valid flop, or the read queue count
       flipped down), or a flip of most drain counters and flags
       (``dma_ret_rec_q``, ``dma_issue_rec_q``, ``dma_w_beat_q``,
       ``dma_aw_cnt_q``, ``dma_b_cnt_q``, ``dma_awvalid_q``, ``dma_busy_q``
       and others). The drain then never finishes, with the outcome of row
       78, and some of these flips also break the AXI write (``WLAST`` on
       the wrong beat, or an address with no data). Scores, permits and
       arming are not affected.
     - medium, open
     - Not fixed. A mend needs a progress time-out that ends the drain with
       ``ERROR``, and none exists. "Single upsets" states the outcome, and
       the case is listed in the known issues.
     - reading
   * - 80
     - The read queue count of ``gq_pm`` (``pm_rdq_cnt_q``) flips upward
       while no drain runs. One read is issued from a stale entry, and the
       queue's pointers then stay one entry out of step, so every later
       drain until reset takes its words from the wrong entries and drains
       wrong records. The drains still finish.
     - low, open
     - Not fixed. Reporting only, stated in "Single upsets" and listed in
       the known issues.
     - reading
   * - 81
     - The record write flag and slot address (``pm_wr_s1``,
       ``pm_wr_addr_s1``) and the record pointer (``pm_ptr_q``) of ``gq_pm``
       are single. A flip writes the latest record again over the oldest,
       puts one record into another slot so that two are wrong, or moves the
       write position so that up to 511 older records are overwritten early,
       pre-trip records of a counting capture among them. "Single upsets"
       allowed one record.
     - low, open
     - Not fixed, because it is reporting only. The row of "Single upsets"
       now gives one or more records and these outcomes.
     - reading
   * - 82
     - The valid flag of the APB request (``rg_vld_q``) flips to 1 in the
       setup cycle of an access. The access completes at once as a repeat of
       the previous access, with its address, write data and error, and the
       host's own access is lost with no sign, a ``BANK_CMD`` command
       included. A repeated write acts again, so a ``SWAP`` is requested
       again, a second ``TRIP_POP`` removes a record and a protected write
       disarms.
     - low, open
     - Not fixed. A lost protected write leaves the value that the digest
       covers, and a repeated ``SWAP`` arms only on its own checks. "Single
       upsets" lists the flag, and the known issues list the case.
     - ``default.seu_single`` flips the flag and checks the permits and the
       armed state only
   * - 83
     - The row of the bank port request copy in a weight bank
       (``ws_hs_row_q``) flips in the grant cycle of a read. The guard
       parity of the copy is checked for writes only, so the read takes the
       same word of another row, and ``BANK_DATA`` holds it with no error.
     - low, open
     - Not fixed. A read changes no bank, and the walk digests the bank as
       it stands. "Single upsets" states it.
     - reading
   * - 84
     - The output register of a decoder with one (``data_q`` of
       ``gq_secded_dec``, in the weight banks, the rings of layers 1 and up
       and the post-mortem memories) flips in the one cycle in which it
       holds a corrected scrub word. The buffer encodes the flipped data, and
       the write-back stores a wrong bit with valid check bits.
     - low, open
     - Not fixed, because the word must already hold a correctable error, so
       the case takes two faults. Listed in the known issues.
     - reading
   * - 85
     - The macro row select of a memory built from more than one macro row
       (``row_q`` of ``gq_ram_sp``, synthesis only) flips while read data is
       on the outputs, so one read returns the same word of another macro
       row, a valid code word with no error. A load takes one wrong row, as
       in the load-path row of "Single upsets". A scrub read writes that
       other word back only if it has a correctable error.
     - low
     - None needed. A wrong write takes two faults, and the load case is
       that of the load path. Listed in the known issues.
     - reading
   * - 86
     - Two flips in one parity-guarded group of row 70, such as a double
       upset of neighbouring flops, pass the guard parity and
       can start or aim a write-back, or aim a bank port write, with valid
       check bits.
     - low, open
     - None in the RTL, because the single-upset target is one flipped bit.
       The layout should keep the flops of a group apart, and no placement
       rule does this yet. Listed in the known issues.
     - reading
   * - 87
     - The row counters of the init passes (``ws_init_row_q``,
       ``hs_init_addr_q``, ``pm_init_addr_q``) stay single after row 72. A
       flip in the pass after reset skips or repeats words. A skipped word
       keeps its power-up content until it is written. A ring word is
       written within 2^(l+1) evaluations and a record slot within 512, but
       a weight bank row past the image is written only over the bank port,
       so if it reads as uncorrectable it disarms the block at every scrub
       pass until the host writes it while its bank is inactive.
     - low, open
     - Not fixed. "Single upsets" states the outcome, and the known issues
       list it. Voting the counters would close it.
     - reading
   * - 88
     - The bank select of the weight load (``ws_ld_bank_q``) and the read
       flags of the history rings (``hs_rd_s1``, ``hs_sched_s1``,
       ``hs_sched_s2``, ``sched_s1``) are single and were named nowhere in
       "Single upsets". A flip loads one layer from the other bank, or zeroes
       a history tap or ORs another word into it.
     - low
     - None needed. The outcomes are those of the load-path and history
       rows of "Single upsets", which now name these flops.
     - reading
