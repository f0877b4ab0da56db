Test plan
=========

The block is verified at two levels. The top-level testbench drives
``gq_top`` through its ports only: an LLRF stream driver fed by records from
the cavity envelope model, an APB master, a timing receiver and an AXI memory
model with configurable backpressure and error responses. A scoreboard
compares every evaluation's features, scores and decisions with the C
reference model over DPI-C, and a permit monitor measures every permit drop
against its latency budget. The bound checkers of ``dv/checkers`` carry the
concurrent assertions and are compiled into every build. The hardest units
also have testbenches of their own, each against a model written from the
specification.

Every test is a ``make test`` entry. Top-level tests are named
``build.test`` and run with seed 1.

Top-level tests
---------------

.. list-table::
   :header-rows: 1
   :widths: 22 16 62

   * - test
     - builds
     - what it checks
   * - ``smoke``
     - default, small, large
     - ``ID`` and ``BUILD``, a bank loaded through the bank port, the digest
       walk against the model and the image generator, a bank-changing swap
       that does not arm, and every evaluation of a steady record against
       the model.
   * - ``e2e_quench``
     - default, small, large
     - A quench record with thresholds from a dry run of the model. The
       block arms after the refill and before the precursor, and exactly one
       network trip follows, of the quench cavity, with cause, armed bit and
       score in its record.
   * - ``reset_traffic``
     - default
     - Reset during a drain under backpressure, background APB accesses and
       streaming. After it the block refills, refuses to arm halfway, shows no
       network trip before the refill, and trips every cavity once armed.
   * - ``swap_inflight``
     - default
     - Bank-changing swaps requested from 20 to 1,310 cycles after a
       trigger. None arms, ``ARM_STATUS`` records the outcome, and a same-bank
       swap after the refill arms.
   * - ``dma_backpressure``
     - default
     - Capture and freeze on a backstop trip, a drain under AW, W and B
       backpressure with long stalls and EXOKAY responses, and a second trip
       during the drain. The drain (385 bursts, 6,160 beats) is compared with
       the model. A second drain gets SLVERR on one burst and must stop with
       ``DMA_STATUS.ERROR`` and the response code.
   * - ``dr_swap_no_digest``
     - default
     - Design review case 1. A swap to a newly loaded bank without a new
       digest leaves the block disarmed with cause ``SWAP``.
   * - ``dr_bank_change_no_arm``
     - default
     - Case 2. A bank-changing swap with every other check met does not arm,
       and a same-bank swap arms only after a full refill.
   * - ``dr_window_edge``
     - default
     - Case 3. Windows closing within six cycles of the tick strobe raise no
       stale fault.
   * - ``dr_lost_sample``
     - default
     - Case 3. One lost sample gives exactly one gap fault, the cause bits
       and counters, and recovery with valid windows.
   * - ``dr_disabled_streams``
     - default
     - Case 4. A disabled cavity that keeps streaming neither faults nor
       trips, and the others arm and trip.
   * - ``dr_large_latency``
     - large
     - Case 5. Every cavity trips at the first armed decision within the
       800-cycle budget on the largest build.
   * - ``dr_spread``
     - default
     - Case 9. Cavities spread over the sample period with random beat gaps
       raise no fault.
   * - ``dr_refill_high_scores``
     - default
     - Case 10. High scores during the refill do not trip at the arming swap,
       and ``PERSIST`` of 3 trips at the third armed decision.
   * - ``dr_dead_cavity``
     - default
     - Case 12. A cavity that stops streaming goes stale, holds its refill at
       zero and keeps the block from arming until it has refilled.
   * - ``dr_norm_write``
     - default
     - Case 13. A normalization write restarts the cavity's refill and
       prevents arming until it completes.
   * - ``dr_phase180``
     - default
     - Case 14. The phase feature near half a turn, read back through the
       drain, has no jumps.
   * - ``dr_gap_backstop``
     - default
     - Case 15. Backstop levels placed so that only a correct discontinuity
       after a gap gives the expected hit.
   * - ``dr_permit_rule``
     - default
     - Case 16. Backstop trips accepted in every phase of the permit toggle
       drop the permit within the budget.
   * - ``seu_sram``
     - default, large
     - Hundreds of single-bit errors across both weight banks, every history
       ring held in SRAM and the three post-mortem memories, during
       streaming with scrubbing, background writes to ``SCRATCH`` and
       ``IRQ_ENABLE``, three rounds of network trips of every cavity and a
       drain under AW, W and B backpressure. Every score, decision, permit,
       trip record and drained record matches the model, no uncorrectable
       error is counted, every error raises its class's ``ECC_CORR``
       counter before the word is fixed, and every network trip drops its
       permit within 800 cycles. This run is the latency condition of the
       requirements.
   * - ``seu_voted``
     - default, large
     - Single copies of every voted register, decision copy (count, trip,
       cause) and permit copy (phase, pin flops) upset at random cycles
       during arming swaps, network and backstop trips, clears and
       protected writes. Nothing seen at the ports changes. As a control,
       two copies of one trip latch and then of the armed flag are upset,
       and the latch must set and drop the permit, and the block must read
       disarmed.
   * - ``seu_layer0``
     - default
     - Single-bit errors in the layer-0 history ring between evaluations,
       with every score compared.
   * - ``dbe_deep_history``
     - default, large
     - Double-bit errors in the deepest ring, in a word about to be read as
       ``x[t-2d]``, one about to be read as ``x[t-d]`` and one that only
       the scrubber reaches before its next read. The first comes while
       armed. Each raises ``IRQ_STATUS.ECC_UNCORR``, ``DISARM_CAUSE.ECC``
       and ``ECC_UNCORR_HIST`` and restarts the owner's refill, no network
       trip follows, and a same-bank swap arms only after the full refill.
   * - ``dbe_bank``
     - default, large
     - Double-bit errors in the inactive bank (found by the scrubber), in
       the swap target (met by the digest walk, whose digest over the data
       as read must then mismatch) and in the active bank while armed (met
       by a layer load). Scores with the corrupted target bank active match
       the model given the same data.
   * - ``dbe_postmortem``
     - default, large
     - Double-bit errors in one word of each post-mortem memory, found by
       the scrubber, then drained. The drained records show the data as
       read with the uncorrectable flags of exactly the planted words.

Upset tests
-----------

The upset tests reach the storage of the block from the testbench. An agent
module in ``tb_top`` calls ``tb_flip`` of the RAM wrapper in every weight
bank, history ring and post-mortem memory, ``tb_upset`` of each copy of a
voted register, and deposits a flipped value into the decision and permit
copies, which have no task. The classes post their requests to it through
an interface. Nothing is added to the RTL for this. Verilator 5.052 stops
with an internal fault on the deposits into the decision copies in the large
build, so that build upsets only the voted registers and the permit copies,
and its ``seu_voted`` has no trip latch control.

We keep every single-bit error a single-bit error. Each word is hit at most
once per run, and only one error per memory class is outstanding, so the
counter rise belongs to that error. An error is done when the word no longer
holds the flipped value, either written back or rewritten by its user. A
ring word is hit only between evaluations, and a post-mortem word never in
the eight slots after the write pointer, so every error must be read or
scrubbed before its word is rewritten and must raise the counter at least
once. A word read several times before the scrubber writes it back may count
more than once, so the count per error has no upper bound.

A double-bit error is planted with ``IRQ_ENABLE.ECC_UNCORR`` set, and the
time from the planting to ``irq`` is the figure reported. An error that the
network reads is planted less than 300 cycles before the trigger, so the
figure bounds the time from the read to the flag, and it must stay within
one tick (1,332 cycles). An error found by the scrubber is reported with its
figure and must be flagged before the word's next read. A word with a
double-bit error is flagged at every read until it is rewritten, and each
flag is passed to the model, which restarts the owner's refill and counts
it.

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - what it checks
   * - ``crc32``
     - The CRC-32 step against a C reference.
   * - ``ctrl``
     - Arm monitor, decision copies, voter, permits, timebase and trip FIFO,
       wired as in the top level, against a cycle reference. Directed and
       random sequences, single-copy upsets and pin drops.
   * - ``front``
     - Ingest, CORDIC, per-sample values, decimation, feature mapping and
       backstop against the C model. Stream faults of every kind.
   * - ``hist``, ``hist8``, ``hist_small``
     - History rings, refill counts and sequencer against a reference
       history, for the default, 8-layer and small builds.
   * - ``mac32``, ``mac16``
     - MAC array, requantizer and head against the C arithmetic.
   * - ``pm``
     - Post-mortem capture, memories and drain against a reference and an
       AXI memory model, with ECC faults and a scrub race.
   * - ``ram``, ``ram_macro``
     - RAM wrapper shapes against a reference, in flops and mapped to
       macros.
   * - ``regs``, ``regs_small``
     - Register file against the register map of the specification, cycle by
       cycle, with the bank port.
   * - ``reset_sync``
     - Reset assertion and release timing.
   * - ``secded``
     - Encoder and decoder at every data width, with single-bit and
       double-bit errors.
   * - ``tmr``
     - Voted registers and single-copy upsets.
   * - ``wregs``
     - Double-buffered layer register loads.
   * - ``wstore``
     - Weight banks, host port, layer loads, CRC walk and scrub passes.

Cover points
------------

The cover points are ``cover property`` statements in the checker
``gq_cover_chk``, bound to ``gq_top``. They are counted only in the coverage
build and must all be hit by the top-level tests of the default build. The
signal column names the ``gq_top`` signal that each one observes.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - cover point
     - event
     - signal
   * - ``c_swap_bank0``
     - a swap takes effect with bank 0 active
     - ``arm_swap_done``
   * - ``c_swap_bank1``
     - a swap takes effect with bank 1 active
     - ``arm_swap_done``
   * - ``c_swap_arms``
     - a swap arms the block
     - ``arm_armed``
   * - ``c_swap_digest_fail``
     - a swap with a digest mismatch
     - ``arm_status``
   * - ``c_swap_bank_change``
     - a bank-changing swap
     - ``arm_bank_change``
   * - ``c_swap_in_flight``
     - a ``SWAP`` write while an evaluation is in flight
     - ``rg_swap_req``
   * - ``c_disarm_prot``
     - a protected write while armed
     - ``rg_prot_wr``
   * - ``c_disarm_ecc``
     - an uncorrectable error while armed
     - ``net_ws_uncorr``, ``net_hs_uncorr``, ``pm_uncorr``
   * - ``c_disarm_deadline``
     - a deadline miss while armed
     - ``net_deadline_miss``
   * - ``c_disarm_stream``
     - a stream fault while armed
     - ``ing_flt_*``
   * - ``c_disarm_any``
     - the armed flag falls
     - ``arm_disarm``
   * - ``c_reset_traffic``
     - reset while the controller sends
     - ``rst_sync_n``
   * - ``c_fault_gap``, ``c_fault_order``, ``c_fault_stale``,
       ``c_fault_frame``
     - each stream fault kind
     - ``ing_flt_*``
   * - ``c_disabled_drop``
     - a sample of a disabled cavity dropped
     - ``ing_drop``
   * - ``c_skew_trigger``
     - a trigger released by a skew timeout
     - ``u_ingest.skew_fire``
   * - ``c_tready_low``
     - ``s_axis_tready`` low with a beat waiting
     - ``s_axis_tready``
   * - ``c_trip_net``, ``c_trip_backstop``, ``c_trip_policy``
     - a trip latch rises with each cause
     - ``tf_trip_rise``, ``vt_cause``
   * - ``c_clear_done``
     - an authorized clear drops a trip latch
     - ``vt_trip``
   * - ``c_clear_refused``
     - a ``CLEAR_MASK`` write outside the key window
     - ``u_regs.rg_mask_wr``
   * - ``c_trip_fifo_full``
     - the trip FIFO holds 16 records
     - ``u_trip_fifo.full``
   * - ``c_trip_fifo_overflow``
     - a trip record lost to a full FIFO
     - ``tf_overflow``
   * - ``c_trip_during_drain``
     - a trip while a drain runs
     - ``tf_trip_rise``, ``dma_busy``
   * - ``c_pm_freeze``
     - the post-mortem buffer freezes
     - ``pm_freeze_event``
   * - ``c_pm_missed``
     - a trip while frozen, counting or draining
     - ``pm_missed``
   * - ``c_dma_done``
     - a drain completes
     - ``dma_done_event``
   * - ``c_dma_error``
     - a drain stops on an error response
     - ``dma_err_event``
   * - ``c_dma_wready_low``
     - write data held by ``m_axi_wready``
     - ``m_axi_wready``
   * - ``c_ecc_corr_wbank``, ``c_ecc_corr_hist``, ``c_ecc_corr_pm``
     - a single-bit error corrected in each memory class
     - ``net_ws_corr``, ``net_hs_corr``, ``pm_corr``
   * - ``c_ecc_uncorr_wbank``, ``c_ecc_uncorr_hist``, ``c_ecc_uncorr_pm``
     - a double-bit error flagged in each memory class
     - ``net_ws_uncorr``, ``net_hs_uncorr``, ``pm_uncorr``
   * - ``c_ecc_uncorr_deepest``
     - a double-bit error in the deepest layer's history ring
     - ``u_net.u_hist.hs_rg_uncorr``
   * - ``c_deadline_miss``
     - an evaluation misses its deadline
     - ``net_deadline_miss``

Reset itself always disarms, so the reset cause is covered by
``c_reset_traffic`` rather than by a point of its own. The figures and the
points not yet hit are listed in the coverage note.
