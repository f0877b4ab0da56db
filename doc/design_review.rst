Design review
=============

The plan was reviewed twice before the RTL was written, by reviewers who had
no part in it and who worked concrete cases through it. Every finding below
held for the plan and changed it. The last column names the test or run that
covers the case today, or says plainly that none does yet. Test names are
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
       bit of the small build. The netlist upset run ``make gl-smoke`` exists
       but has not run.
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
