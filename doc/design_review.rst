Design review
=============

The plan was reviewed twice before the RTL was written, by reviewers who had
no part in it and who worked concrete cases through it. Every finding of those
two reviews held for the plan and changed it. The later changes to the
architecture were reviewed in the same way, and the fix column gives the
decision taken for each of their findings. The last column names the test or
run that covers the case today, or says plainly that none does yet. Test names are
``make test`` entries (``build.test`` for top-level tests).

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - Armed on bank A, the host loads bank B and swaps to it without a new
       digest. The swap happens and nothing clears the flag, so the network
       may trip on unchecked weights.
     - high
     - Every swap loads the armed flag with the result of its own checks.
     - ``default.dr_swap_no_digest``, proof ``arm``
   * - 2
     - After a full refill on bank A the host swaps to bank B and arms at
       once. For 126 evaluations the deeper layers read history made with
       bank A.
     - high
     - A bank-changing swap restarts every refill count and never arms. The
       host arms with a same-bank swap after the refill.
     - ``default.dr_bank_change_no_arm``, ``default.swap_inflight``
   * - 3
     - Staleness defined as no completed window within a tick. A window
       closing one cycle either side of the strobe leaves a tick with none
       and raises a false fault, and one lost sample locks the cavity into
       faults.
     - high
     - Staleness is timed per cavity from its own last completion or
       synchronization, with a limit of 1332 + ``SKEW_LIMIT`` cycles. The
       strobe only stamps records.
     - ``default.dr_window_edge``, ``default.dr_lost_sample``
   * - 4
     - A parked cavity keeps streaming while disabled. Each sample was an
       order fault, so no other cavity could ever arm.
     - high
     - Samples of disabled cavities are dropped and counted with no fault.
       Enabling a cavity resynchronizes it and restarts its refill.
     - ``default.dr_disabled_streams``
   * - 5
     - The largest build (8 cavities, 32 channels, 8 layers) read one
       256-bit weight word a cycle and had one requantizer lane, so it took
       about 888 cycles against 800.
     - high
     - Banks are read 512 bits a cycle, the requantizer has eight lanes and
       the head is folded onto the last layer's output.
     - ``large.dr_large_latency``, unit test ``hist8``
   * - 6
     - The tick record did not fit its words once the armed bit, flags and
       cycle offset were added.
     - medium
     - A record is three 256-bit words.
     - unit test ``pm``, ``default.dma_backpressure``
   * - 7
     - Post-mortem double-bit errors were seen only at drain, never disarmed,
       and the buffer had no init pass. One port could not scrub 5,120 words
       in a tick.
     - high
     - Three 512-word SECDED memories, one per record word, each scrubbed
       every tick, initialized after reset and disarming like every SRAM.
     - unit tests ``pm`` and ``ctrl``, ``default.dbe_postmortem`` and
       ``large.dbe_postmortem`` (a double-bit error in each memory, found by
       the scrubber and at drain)
   * - 8
     - A scrub pass paced once a tick revisited a word after just over a
       tick, the 2,048-word ring of the 8-layer build needed 1.6 ticks a pass,
       and rows of the active bank beyond the image were never read.
     - medium
     - Passes run back to back, no scrubbed memory has more than 1,024 words
       behind one port, and the scrubber covers both whole banks.
     - unit tests ``wstore`` and ``hist8`` (pass lengths measured there)
   * - 9
     - A controller that spreads the cavities over the sample period closes
       cavity 7's window 146 cycles after cavity 0's, so a 64-cycle skew
       limit declared cavities stale every tick.
     - medium
     - ``SKEW_LIMIT`` defaults to 192. Samples of one instant share a
       sequence number, and closing a different window is an order fault.
     - ``default.dr_spread``
   * - 10
     - Scores above ``TRIP_HI`` during the refill let the persistence count
       reach ``PERSIST`` while disarmed, so the arming swap tripped at once.
     - medium
     - The count is held at zero while disarmed.
     - ``default.dr_refill_high_scores``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 11
     - Synthesis merges the three copies of a voted flop, because they have
       the same inputs, and the voter becomes a wire. One upset then trips a
       cavity or clears a trip, and no RTL check notices.
     - high
     - Each copy's state and next-state logic sit in their own instance kept
       through synthesis (``keep_hierarchy`` on the decision and permit
       copies and on every ``gq_tmr_reg`` copy, ``keep`` on the flops).
     - proof ``vote``, unit tests ``ctrl`` and ``tmr``, ``default.seu_voted``
       (one copy of every voted register upset at random cycles), and the
       copy check of ``make synth``, which found three flops for every voted
       bit of the small build, and ``make gl-smoke``, which upsets single
       copies in the small build's netlist with no change at the pins.
   * - 12
     - A dead cavity kept counting refill, because every evaluation counted
       whatever its data, so the block could arm on filler history.
     - high
     - Only evaluations of valid windows count. Any other evaluation
       restarts the count, so a faulted cavity holds it at zero.
     - ``default.dr_dead_cavity``
   * - 13
     - A normalization write disarmed the block but did not restart the
       refill, so a same-bank swap re-armed on history made with two scales.
     - high
     - Normalization and calibration writes restart the cavity's refill, and
       the window in progress and any window waiting for its evaluation are
       invalid.
     - ``default.dr_norm_write``
   * - 14
     - The plain mean of a wrapped phase near half a turn jumps between
       about 0 and 45 degrees from window to window.
     - high
     - A per-cavity phase reference is subtracted before wrapping, and the
       mean is taken over differences from the window's first sample.
     - ``default.dr_phase180``, unit test ``front``
   * - 15
     - After a sequence gap the samples up to the next window start could be
       discarded, so the backstop would be blind for up to 832 cycles, or
       forwarded with ``D`` spanning two sample periods.
     - high
     - Every framed sample goes to the backstop, and ``D`` and ``dE`` are
       zero on the first sample after a discontinuity.
     - ``default.dr_gap_backstop``, unit test ``front``
   * - 16
     - The toggle period was not specified. A trip just after a falling edge
       is invisible at the pins until the next missing rising edge, which was
       in no latency budget.
     - medium
     - Permits toggle with a period of 8 cycles. A drop counts at the first
       low pin in a high phase, which adds at most 4 cycles to both budgets.
     - ``default.dr_permit_rule`` and the permit monitor of every top-level test

Review of the later changes
---------------------------

Four changes made after the plan's reviews alter the architecture: the
layer-0 ring moved from flops into two SECDED memories, every trip edge pushes
its own record, more state is held in three voted copies, and the stream
stalls when two window buffers are held. We reviewed them from the
requirements, the plan and the specification alone, at the sizes of the
default build (8 cavities, 32 channels, 6 layers) and the large build (8, 32,
8). Every row was then decided and its rule written into the specification.
Where the last column says top-level open, the row is run by a unit test
only.

* Layer-0 ring. The review found no fault in the ring itself. We worked the
  port use per cavity (the memory of slot ``t mod 2`` takes one read and one
  write in the 4 cycles of a cavity at 32 channels and in 2 cycles at 16, the
  other memory one read), a scrub read between the ring's read and write of
  one word (the write-back is cancelled), a double-bit error read at
  evaluations ``t`` and ``t + 1`` during the refill (scores are corrupt up to
  ``t + 125``, and the count reaches 127 only after ``t + 127``, or 509 and
  511 in the large build), the init pass, and the budget with the memory's
  read latency below. Rows 21 and 26 give the two open rules it touches.
* Trip records. The review found no fault. We worked eight edges into a
  FIFO holding 15 records with a pop in the push cycle (cavities 0 and 1 kept),
  three all-cavity policy trips (eight lost), a clear and re-trip two cycles
  apart, and the capture start by the lowest cavity. Two rules are open (rows
  24 and 25).
* Voted state. An upset of one copy of any newly voted group in the cycle it
  is used is outvoted, which we worked for the swap checks, the walk's done
  pulse and result, the refill counts at the arming swap, the enable edge and
  the clear window at a mask write. Two single pulses that fed this state
  were not voted (rows 19 and 20).
* Stream stall. Rows 17, 18 and 22 apply. We also worked a stall that holds
  a closing beat for most of an evaluation, which faulted the cavities inside
  their windows stale as the specification then said (the stale timers now
  hold in a stall, see below), and a stall while the previous window is
  still open, which the skew timer releases.

We recomputed the budgets that the specification and the plan give, by
arithmetic and not by simulation. The plan's schedule puts the decision at
most 580 cycles after the trigger reference in the default build and 772 in
the large one, and a trip reaches the pins at most 6 cycles after its
decision (2 to the pins, up to 4 to the next high phase), so 586 and 778
against 800. A decision at ``DEADLINE`` (784) reaches the pins by 790. The
layer-0 taps do not depend on the new window, so their read and decode fit
inside the 40 cycles of the front end. Even 3 cycles of read and decode in
series would leave the large build 19 cycles at the pins. The init pass of
the largest memory behind one port (1,024 words) takes 1,024 cycles, and at
2 MS/s no window can close within about 1,165 cycles of reset. The image
rows (283, 57, 389), the 6,160 drain beats in 385 bursts, the
``23 * N_CAV + 3`` digest registers, the 72-bit layer-0 words and the widths
of the refill count, the clear window and the FIFO count all check.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 17
     - Stream at full AXI rate in the default build. Evaluation 9 runs,
       windows 10 and 11 hold both buffers. The controller skips to window
       13, whose sample 0 is a gap fault in every cavity, and the cavities
       resynchronize on window 14. Its closing beat 0 arrives about 320
       cycles into evaluation 9, which lasts about 580. The rule looks at the
       buffer of window 12, which is not held, so ``s_axis_tready`` stays 1
       and window 14 needs a third buffer. The specification promises that no
       trigger is lost however fast the stream runs, and gives no outcome.
     - medium
     - The RTL already keeps the buffers by window parity and stalls a
       closing beat 0 while its parity's buffer holds another window, so
       window 14 waits for window 10. The specification's ``w - 2`` wording
       was wrong and now states this rule by buffer.
     - unit test ``overrun`` (window 14 waits for window 10's buffer),
       ``default.parity_stall``
   * - 18
     - Small build (one cavity), armed with a full refill. One sample of
       window 12 is lost, so the next is a gap fault and the cavity waits. No
       window 12 trigger comes, because no cavity closes it. The cavity
       resynchronizes on window 13, which is complete and valid, so the count
       stays at 127. The host clears ``DISARM_CAUSE`` and a same-bank swap
       arms after its walk, on history that treats windows 11 and 13 as
       consecutive. The default build does the same when every cavity faults
       in one window (a controller restart). The plan restarts the refill on
       a stream fault, but the specification restarts it only through an
       invalid window of an evaluation that never happens.
     - high
     - Accepted and extended. The fault restarts the count at the edge that
       sets ``FAULT_CAUSE``, a complete window of the cavity not yet
       triggered becomes invalid, and every evaluation triggered before the
       fault that ends after it leaves the count at 0. Without the last two,
       window 11 of this case, evaluated after the fault, counts 1 and the
       count reaches 127 with window 11 still in the receptive field.
     - unit test ``overrun`` (gap while window 12 is evaluated, and while
       it waits for a late cavity), ``default.fault_refill``
   * - 19
     - Armed on bank A with a full refill. The host loads bank B with its
       digest and swaps to it, and an upset clears the single pulse that
       reports the bank change in its one cycle. Bank B becomes active with
       every count still at 127, so a same-bank swap requested at once arms
       after its walk, on history made with bank A. This is first-review
       case 2 after one upset. The specification says such a flip can delay
       arming but never arm, which holds only for a raised pulse.
     - medium
     - Accepted in the second form. The counts restart on the voted active
       bank differing from its voted value of the previous cycle.
     - unit test ``ctrl`` (one-copy upsets at the bank change). In
       ``default.seu_voted`` and ``large.seu_voted`` one copy of the previous
       bank is upset at random cycles during same-bank arming swaps, with
       the vote asserted by ``gq_tmr_chk`` and every swap still arming, and
       two upset copies restart every refill count as a control. No
       top-level test upsets it at a bank-changing swap, which is this row's
       case.
   * - 20
     - Disarmed with a full refill, ``DIGEST`` matching the configuration.
       The host writes ``SWAP`` to the active bank. Once the walk has passed
       ``BS_PD[0]``, or has finished and waits for the boundary, the host
       writes a new ``BS_PD[0]`` with no new digest and clears
       ``DISARM_CAUSE``. An upset clears the single pulse by which the
       protected write restarts the walk. The walk ends on the old value,
       matches ``DIGEST``, and the swap arms with a threshold that no digest
       covers, against the first formal property.
     - medium
     - Accepted in another form. The walk start request is held in three
       voted copies, so one flip can neither drop nor raise it, and a done
       pulse in the cycle of the request is ignored as before.
     - unit test ``ctrl`` (one-copy upsets of the walk start), proof
       ``arm``. In ``default.seu_voted`` and ``large.seu_voted`` one copy of
       the walk start is upset at random cycles during arming swaps, with the
       vote asserted by ``gq_tmr_chk``. No protected write is placed in
       those walks, so this row's case is not run at the top level.
   * - 21
     - A same-bank swap with every check met takes effect in cycle ``n``.
       The layer-0 scrubber finds a double-bit error in a word of cavity 2
       in the same cycle, so ``DISARM_CAUSE`` and ``REFILL[2]`` change only at
       the edge. The swap sets the flag from the old values, and the disarm
       rule clears it in the cycle after the error. The meeting table settles
       this only for a protected write. If the swap wins, the block stays
       armed with ``ECC`` set and cavity 2 at zero refill, which breaks the
       rule that every double-bit error disarms. A deadline miss or a stream
       fault in the swap cycle meets the same gap.
     - high if the swap wins, open rule
     - Accepted as a meeting row, stated by the edge at which the cause bit
       sets and the flag clears. The RTL already resolves every disarm event
       this way.
     - unit test ``ctrl`` (every disarm event at an arming swap),
       ``default.swap_edge_event``
   * - 22
     - An upset in the trigger queue drops a waiting trigger or leaves the
       sequencer waiting for one, so no decision comes. The specification
       makes a later decision the deadline miss, so with no decision no miss
       is raised and the block stays armed with the network blind, although
       the single-upset table counts on the miss to cover a stalled
       schedule. Whether a late decision of an armed block can still trip is
       open for the same reason.
     - medium, open rule
     - Accepted. One miss per evaluation is raised at latency ``DEADLINE +
       1`` if its decisions are not all in, running or waiting, from timers
       kept apart from the trigger queue. Decisions from latency ``DEADLINE +
       2`` on find the block disarmed.
     - unit test ``overrun`` (a trigger dropped from the queue, misses of
       late evaluations), ``default.deadline_miss``,
       ``default.stream_overrun``
   * - 23
     - A ``CAV_EN`` write disables the last cavity still expected to close
       the open window, which releases the trigger. The reference cycle is
       defined only for a closing sample or a stale declaration, so
       ``MAX_LATENCY`` and the deadline check have no defined start.
     - low, open rule
     - Accepted with one cycle's change. The reference is the cycle after
       the write completes, the first with the new enables, as the RTL does.
     - unit test ``overrun`` (trigger and latency after a ``CAV_EN``
       release), ``default.cav_en_release`` (``MAX_LATENCY`` and tick-record
       timing of the released evaluation against plain ones)
   * - 24
     - The FIFO is empty and a ``TRIP_POP`` write completes in a push cycle.
       The meeting table says both happen and the pop frees its entry first,
       which can be read as popping the record just pushed, a loss with no
       ``OVF``.
     - low, open rule
     - Accepted. The RTL already behaves this way.
     - unit test ``ctrl`` (pop of the empty FIFO in a push cycle),
       top-level open
   * - 25
     - Eight trip edges in one cycle add 8 to ``TRIP_COUNT`` (and several
       faults or missed captures add several), while a clear in the same
       cycle reads "the increment (1)" in the meeting table.
     - low, open rule
     - Accepted. The RTL already behaves this way.
     - unit test ``regs`` (eight trip edges and eight faults in the
       clearing cycle), top-level open
   * - 26
     - In the small build word 1 of each layer-0 memory belongs to no cavity.
       A double-bit error found there by the scrubber must restart the refill
       of its owner, which does not exist.
     - low, open rule
     - Accepted. The RTL already behaves this way.
     - unit test ``hist_small`` (a double-bit error in the unused word)

Stale timers in a stall
-----------------------

The stale timers used to run while ``s_axis_tready`` was 0, so a controller
that sent a short burst ahead of the rate had every cavity faulted stale by
the block's own stall. The change holds the timers in a stall cycle. It was
reviewed at the sizes of the default build in the same way as the changes
above, with the rule as first proposed, which held all three timers. Rows 27
to 31 changed that rule, and the specification (Stream format, Trigger) now
gives the result.

The review also worked these cases and found no fault: the first cavity's
closing beat held with no window open, a resynchronization behind a held
beat, a ``CAV_EN`` enable or disable during a stall, source silence just
before and just after a stall, a beat waiting across the release of reset, a
buffer that is never released, the refill and window validity rules, and the
trigger queue.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 27
     - Default build, armed, eight cavities at 2 MS/s. Cavities 0 to 2 close
       window 10 (sample 87), so it opens and the skew timer starts. Cavity
       3's closing beat 0 arrives with bit 4 of its sequence number flipped
       and reads 71 (window 8). The even buffer is held by window 10, so the
       beat waits, and the closing beats of cavities 3 to 7 are queued behind
       it. Only the skew limit can release window 10, and the rule froze that
       timer. The stall never ends, no trigger, deadline miss or fault comes,
       and the block stays armed while neither the network nor the backstop
       sees another sample. A disabled cavity that streams 16 samples off, a
       resent old sample and a cavity index of ``N_CAV`` or more do the same.
     - high
     - The skew timer always advances, so the open window always triggers and
       every stall ends. Only the idle and completion timers hold in a stall
       cycle. A well-formed stream loses nothing, because between the first
       and the last closing sample of a window it carries only closing samples
       of that window, and those never wait.
     - unit test ``overrun`` (corrupt closing beat, random stream),
       ``default.stall_skew`` (a disabled cavity's closing beat 16 samples
       ahead waits, and the skew timer ends the stall ``SKEW_LIMIT`` cycles
       after the first close)
   * - 28
     - Full rate, evaluation 8 running and window 9 waiting with the odd
       buffer. The source of cavity 5 stops after sample 86 and the other
       seven cavities close window 10. Cavity 0's closing beat of window 11
       waits for the buffer of window 9. With the skew timer frozen, window
       10 is still open when that beat is accepted, so seven healthy cavities
       get order faults for one silent one.
     - medium
     - As row 27.
     - unit test ``overrun`` (silent cavity at full rate),
       ``default.stall_edges`` (a late cavity declared stale by the skew
       timer in the last cycle of a stall and in the cycle the waiting beat
       is taken). The waiting beat there is a disabled cavity's, so the order
       faults of healthy cavities are not run at the top level.
   * - 29
     - With the stale faults gone, the specification still said that a
       controller running ahead of the network has its cavities fault stale.
       Such a burst can still disarm the block through a deadline miss. A
       window that closes while an earlier evaluation still runs gets a miss
       when the two windows close less than about ``2E - DEADLINE`` cycles
       apart (``E`` the latency of an evaluation that starts at once), and the
       miss disarms without restarting any refill count.
     - medium
     - The sentence is replaced by this outcome.
     - unit test ``overrun`` (bursts at full rate with the reset limits),
       ``default.stream_overrun``, ``default.burst_catchup``,
       ``default.stale_stall``
   * - 30
     - The cycle of a stale declaration next to a stall was undefined, for an
       idle limit reached exactly as a stall starts and for ``STALE_LIMIT``
       written lower during a stall while the count is above it. The cycle
       matters, because it can be a trigger reference cycle and it decides
       which evaluations count toward the refill.
     - low
     - A timer counts its advancing cycles and declares in the first of them
       at or above the limit in effect, so no idle or completion declaration
       falls in a stall cycle. A new ``STALE_LIMIT`` or ``SKEW_LIMIT`` is in
       effect for all three timers from the cycle after its write. The
       completion timer used to see a new ``SKEW_LIMIT`` one cycle later, and
       the RTL was changed so that it compares with the register directly.
     - unit test ``overrun`` (idle limit at a stall, limit writes, random
       stream), assertions of the ingest checker, ``default.stall_skew`` and
       ``default.stall_edges`` (skew declarations in and next to stall
       cycles), ``default.stale_stall`` (no idle or completion declaration
       while beats wait). An idle limit reached as a stall starts and limit
       writes during a stall are run in the unit test only.
   * - 31
     - It was unclear which misframed beats wait, which now also decides the
       stale timing: a beat 0 with ``TLAST`` set and ``seq[2:0] = 7`` while
       its parity buffer is held, and beats dropped after a beat 1 without
       ``TLAST``.
     - low
     - Every beat taken as beat 0 with ``seq[2:0] = 7`` waits, whatever its
       ``TLAST``, cavity index, enable and synchronization. A beat 1 and a
       dropped beat never wait. The RTL already behaves this way.
     - unit test ``overrun`` (misframed closing beats),
       ``default.stall_misframe`` (a beat 0 with ``TLAST``, a cavity index
       past the build and a beat 1 without ``TLAST`` wait exactly as long as
       a well-formed beat, and no other beat waits)

Decisions, deadline monitor and order check
-------------------------------------------

Three faults found in the landed block were fixed together: a single upset of
a tag or strobe flop of a MAC pass could drop, add or move a decision or write
a layer output into another cavity's ring, the deadline timers could fall a
trigger behind for good after one lost decision, and the ingest compared a
closing window with the last triggered window only. The proposed change was
reviewed before its RTL was written, against the requirements and the
specification alone. The reviewer worked these cases and found no fault: a
requantizer tag flip below the last layer, a head cavity or valid flip in the
decision cycle (a false trip at worst, which is fail-safe), a late evaluation
waiting behind another, ``DEADLINE`` below the schedule and a ``DEADLINE``
write mid-evaluation, a swap on the same edge as a schedule error, a miss or a
freed timer, refill restarts on one edge, a cavity lagging by 2, 3, 4,095 and
4,096 windows, the wrap at 8,192, a lagging cavity while a window is open, and
the decision bound.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 32
     - No window has triggered since reset, so the last triggered window T
       holds its reset value. A controller that starts at window 6,250 has
       every closing sample at most 4,095 windows behind T, so every cavity
       faults at every window and nothing is evaluated for up to 4,096
       windows. A stream outage or a pause with every cavity disabled does
       the same.
     - high
     - T is forgotten at reset and at the end of every cycle in which no
       enabled cavity is synchronized and no window triggers. While it is
       forgotten every closing sample with no window open opens its window.
     - unit test ``overrun`` (lag after an outage), ``default.order_lag``
   * - 33
     - The armed flag was said to clear in the cycle after an event. For a
       protected write completing in cycle n, a reading in which the flag is
       still 1 in cycle n + 1, while the new ``TRIP_HI`` is already in
       effect, lets a decision trip on an unchecked threshold with the armed
       bit set in its record.
     - high
     - The specification names the edge of every event. A protected write
       clears the flag at the edge that completes it, the edge at which its
       value takes effect, which is what the RTL does. The model cleared it
       one edge later and was fixed.
     - model self-test, ``default.policy_trip``, ``default.trip_fifo_full``
   * - 34
     - At the full rate a two-copy upset drops a queued trigger while another
       waits behind it. The lost trigger's timer either raises no miss, or
       keeps running while the next trigger finds every timer in use.
     - medium
     - A timer whose queue entry is gone raises its miss at once and is
       freed, and a trigger that finds all three timers busy raises its miss
       at once. Three timers then suffice.
     - unit test ``deadline`` (dropped trigger), ``default.deadline_lost_decision``
       (queue control)
   * - 35
     - After the same dropped trigger every ring takes the neighbours of the
       lost window as consecutive, while every refill count stays full, so
       the host can re-arm on a receptive field with a missing window.
     - medium
     - Open. It needs two upsets in one voted register. The miss disarms, and
       the refill restart that would close the hole is listed as a known
       issue.
     - none
   * - 36
     - A tag flip ahead of the requantizer's four group outputs mismatches in
       four cycles and once more at the head, so one upset adds 1 to 5 to the
       error counter, and a flip while idle depends on leftover tags.
     - medium
     - Every failing cycle disarms, but ``SCHED_ERR`` and
       ``IRQ_STATUS.ECC_UNCORR`` take only the first failure after reset or
       after an evaluation ends.
     - ``default.seu_tags``, unit test ``mac32``
   * - 37
     - A flip of one slice's accumulate enable in a 12-slice pass corrupts
       the pass's output while its tags stay right, so no check sees it and
       the block stays armed.
     - medium
     - The array strobes a pass only when it accumulated exactly its
       layer's slice count, so a lost or extra slice fails the output check.
       The window events and the MAC feed control are voted, because a lost
       slice strobe would also misrotate the weights of every later pass.
     - ``default.seu_tags``, unit tests ``mac32`` and ``hist``
   * - 38
     - In the last layer the requantizer check and the head check are live
       in one cycle for two cavities, and between evaluations no cavity is
       scheduled, so the refill count that a schedule error restarts was
       undefined.
     - low
     - The restarted count is the one of the cavity expected at the check
       that failed, and none when that check expects no output.
     - ``default.seu_tags``
   * - 39
     - A head-check error at the last cavity's decision restarts its refill
       count on the edge at which the evaluation ends, so ``REFILL`` could
       read 0 or 1.
     - low
     - The count restarts at the edge after the failing cycle and again at
       the end of the evaluation, so it reads 0 after that evaluation.
     - ``default.seu_tags``
   * - 40
     - The error table of Memories and errors had lost its rows, while the
       proposal defined the schedule error by reference to it.
     - low
     - The table is restored, with a schedule-error row.
     - reading
   * - 41
     - A stale declaration releases the open window in the same cycle in
       which another cavity's closing sample of the next window is accepted.
       Whether a window is open for that sample was undefined.
     - low
     - A closing sample sees the open window as it stood at the start of its
       cycle, so the sample is an order fault. The RTL and the model already
       behaved this way.
     - unit test ``overrun`` (closing sample at a skew release)
