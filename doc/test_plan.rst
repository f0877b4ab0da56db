Test plan
=========

``make test`` runs the simulation tests of the block at two levels, with
assertions on and random initial state. The top-level testbench drives
``gq_top`` through its ports only. It contains an LLRF stream driver fed by
records from the cavity envelope model, an APB master, a timing receiver and an
AXI memory model with configurable backpressure and error responses.

A scoreboard compares the features, scores and decisions of every evaluation
with the C reference model over DPI-C. A permit monitor measures every permit
drop against its latency budget. A ready monitor compares ``s_axis_tready``
with the model in every cycle. The model keeps an input slice of its own and
applies the stall rule and the stall bound at its output. An uncorrectable
error goes to the model at its edge, and from the first planted one the armed
flag of the model is compared with that of the block in every cycle.

The bound checkers of ``dv/checkers`` carry the concurrent assertions and are
compiled into every build. The hardest units also have testbenches of their
own, each against a model written from the specification. The proofs (``make
formal``), the mutants (``make mutants``) and the checks of the network
against float64 and onnxruntime (``make model-float``, ``make model-onnx``)
run apart from ``make test``. Their notes are in ``dv/formal``,
``dv/mutants`` and ``dv/model``.

Every test is a ``make test`` entry. Top-level tests are named
``build.test`` and run with seed 1. They run on the ten builds that have file
lists in ``rtl/``. In the builds column, matrix stands for the seven builds
c3_16_8, c5_32_5, c2_16_7, c8_16_6, c4_32_4, c6_16_5 and c7_32_7. These run
``smoke``, ``e2e_quench``, ``stream_faults``, ``swap_inflight``, ``seu_sram``
and ``dbe_deep_history``.

Top-level tests
---------------

.. list-table::
   :header-rows: 1
   :widths: 22 16 62

   * - test
     - builds
     - what it checks
   * - ``smoke``
     - default, small, large, matrix
     - ``ID`` and ``BUILD``, a bank loaded through the bank port, the digest
       walk against the model and the image generator, a bank-changing swap
       that does not arm, and every evaluation of a steady record against
       the model.
   * - ``e2e_quench``
     - default, small, large, matrix
     - A quench record with the weight set's own ``TRIP_HI``, ``TRIP_LO``
       and ``PERSIST``, which the generator chose from its training records.
       The block arms after the refill and before the precursor. Exactly one
       network trip follows before the collapse. It trips the quench cavity
       on a decision inside its precursor, and its record carries the cause,
       the armed bit and the score.
   * - ``reset_traffic``
     - default
     - Reset during a drain under backpressure, background APB accesses and
       streaming. After it the block refills, refuses to arm halfway, shows no
       network trip before the refill, and trips every cavity once armed.
   * - ``reset_mid_packet``
     - default
     - Reset three times just after the edge that takes beat 0 of a sample,
       held 2, 7 and 4 cycles, so that beat 1 waits on the bus in reset.
       ``s_axis_tready`` stays low in reset, the packet sent in the first
       cycle after reset is taken as a new one, and after each recovery
       ``FAULT_FRAME`` and ``MODULE_FAULT`` read 0 and every evaluation
       matches the model.
   * - ``swap_inflight``
     - default, matrix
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
   * - ``stream_faults``
     - default, matrix
     - A repeated sample, a lone beat 0, a beat 1 without ``TLAST``, a
       cavity index past the build and 700 idle cycles of the whole stream,
       each followed by recovery. ``FAULT_ORDER`` reads 1, ``FAULT_FRAME`` 3
       and ``FAULT_STALE`` one per cavity. ``MODULE_FAULT`` shows the framing
       fault, and ``FAULT_CAUSE`` of the repeating cavity shows the order
       fault.
   * - ``pd_residual``
     - default
     - The energy balance on the quench record with the envelope model's
       calibration. Every 128-sample mean of the model's ``Pd`` of a steady
       cavity stays within the specification's bound and the collapse lifts
       it above four times the forward term. With ``BS_PD`` of each steady
       cavity at its largest ``Pd`` the block must not trip it. With
       ``BS_PD`` of the quench cavity at three times its largest steady
       ``Pd``, the first sample above it must drop the permit within the
       backstop budget.
   * - ``trip_retrip``
     - default
     - Every cavity is cleared and tripped again, by the policy 2 to 12 cycles
       after the clear (2 is two back-to-back APB writes), by a policy trip,
       clear and re-trip in one burst of writes (the two trips 6 to 16 cycles
       apart), and by a backstop hit on a sample accepted 0 to 12 cycles after
       the clear. Each trip edge gives exactly one record. It is checked
       against the record of the model for cause, armed bit, digest
       (rewritten before every trip) and time.
   * - ``clear_auth``
     - default
     - Key then mask, a wrong key, a wrong key after the right one, a mask
       with no key, masks 64 and 65 cycles after the key, a second mask after
       a clear, clears refused while the backstop level or the policy holds,
       clears 24 and 25 cycles after the acceptance of a hitting sample and
       of one that does not hit (the first is taken and the hit trips again
       with a new record), clears of a cavity that is not tripped or not
       enabled. Trip latches,
       ``TRIP_COUNT`` and ``IRQ_STATUS.TRIP`` are compared with the model.
       The refusal while the network alarm holds is tested in
       ``disarm_causes``.
   * - ``policy_trip``
     - default
     - ``POLICY.DROP`` written 300 cycles into an evaluation while disarmed
       trips every enabled cavity, and no disabled one, with cause POLICY in
       cavity order. Clears are refused while it holds. With the policy clear
       and thresholds that would trip every armed decision, only a backstop
       hit trips.
   * - ``disarm_causes``
     - default
     - Armed after the refill with thresholds that make every armed decision
       an alarm, then disarmed by a protected write, by a deadline miss (four
       windows back to back) and by a gap fault in turn, re-armed between.
       The flag is clear in the read after the write or after
       ``DEADLINE_MISS`` rose and within a tick of the gap, with the cause
       bit, ``IRQ_STATUS.DISARM`` and the ``irq`` pin. Records before carry
       armed 1 and a backstop record after carries armed 0. Clears are
       refused while the alarm holds.
   * - ``deadline_miss``
     - default
     - ``DEADLINE`` of 16 makes every decision of every cavity late.
       ``DEADLINE_MISS`` counts exactly one miss per evaluation, and it and
       ``DISARM_CAUSE.DEADLINE``, read at latencies 17 and 18, change at the
       edge between them. ``IRQ_STATUS.DEADLINE`` and the ``irq`` pin follow,
       ``MAX_LATENCY`` reads above 16, and no miss or cause follows once
       ``DEADLINE`` is back at 784.
   * - ``skew_release``
     - default
     - One cavity (3, then 0) closes its window ``SKEW_LIMIT`` + 48 cycles
       after the others. The trigger reference is ``SKEW_LIMIT`` cycles after
       the first close, the window is invalid with zero features, the stale
       fault is counted and the refill restarts.
   * - ``stream_overrun``
     - default
     - Twelve windows back to back at the full AXI rate. ``s_axis_tready``
       falls while a closing beat 0 waits at the slice output, and beats wait
       longer than ``STALE_LIMIT``. The idle and completion timers hold while a
       beat waits. No fault of any kind is counted, and every window of the
       burst has one evaluation with all cavities valid. ``EVAL_COUNT`` and the
       drained tick records hold every evaluation against the model.
       Evaluations that end more than 40 cycles past ``DEADLINE`` must have
       counted misses, and none may be counted for evaluations that ended in
       time.
   * - ``trip_fifo``
     - default
     - A policy trip of every cavity in one cycle gives records in cavity
       order. Three such trips fill the FIFO, lose eight records and set
       ``OVF`` and ``IRQ_STATUS.FIFO_OVF``. The FIFO is also popped while
       empty, and 2 to 11 cycles after a trip of every cavity into a
       half-full FIFO.
   * - ``trip_fifo_full``
     - default
     - A policy trip of every cavity into a full FIFO, with a pop in the
       trip cycle, in the push cycle (the cycle after) and one cycle later.
       The trips come from a ``POLICY`` write, and from a framing fault that
       disarms a block armed with ``POLICY.DROP`` set. ``TRIP_FIFO_STAT``,
       ``TRIP_COUNT``, ``IRQ_STATUS`` and all five words of every popped
       record are held against the model.
   * - ``stale_stall``
     - default
     - Six windows at the full AXI rate with ``STALE_LIMIT`` at 240, so
       closing beats 0 wait at the slice output, with ``s_axis_tready`` low,
       for longer than the limit. The idle and completion timers hold in
       every such cycle, and the model declares no stale fault. The fault
       counters and causes read zero, and every evaluation from the burst on
       has all cavities valid. The counters, causes, ``DISARM_CAUSE`` and the
       drained tick records (scores and features of the burst) match the
       model.
   * - ``burst_catchup``
     - default
     - The disarmed block with every cavity enabled gets no beat for two
       windows, then the three windows it missed back to back at the full
       AXI rate. ``SKEW_LIMIT`` is raised to 2,000 for the pause, because
       at 192 the completion limit of 1,524 cycles alone would make every
       cavity stale. No fault of any kind follows, each window of the burst
       has one evaluation with all cavities valid, ``EVAL_COUNT`` and the
       drained tick records match the model, and the deadline misses equal
       the evaluations that end late. An evaluation ending within 40 cycles
       after latency ``DEADLINE`` + 1 cannot be classified and fails the
       test.
   * - ``burst_one_cavity``
     - default, small
     - Cavity 0 alone is enabled and sent. After a pause of 300 cycles its
       source sends six windows back to back at the full AXI rate, so the
       first two closing samples are accepted 16 cycles apart and two of its
       windows are in the feature front end at once, which the feature
       checker must follow. In the default build eight cavities would keep
       one cavity's windows 128 cycles apart. Later closing beats 0 wait for
       the buffer of their parity. ``DEADLINE`` is raised for the burst, and
       ``SKEW_LIMIT`` until the block has worked off the queue. Every window
       of the burst has one evaluation at its close with a valid window, no
       fault of any kind follows, and ``EVAL_COUNT``, ``REFILL`` and the
       drained tick records (scores and features of the burst) match the
       model.
   * - ``fault_refill``
     - default
     - Design review case 18. With the block armed, the last cavity in the
       driver's order repeats sample 0 of a window while the evaluation of
       the window before runs, and later the first cavity repeats its closing
       sample before the others close. The first fault disarms with
       ``DISARM_CAUSE.STREAM`` and leaves its cavity's ``REFILL`` at 0
       after the running evaluation, and the second makes the window it
       completed invalid. A swap four evaluations later does not arm, and one
       after ``RF`` evaluations with valid windows of both cavities arms.
       ``REFILL`` is read against the model throughout.
   * - ``swap_edge_event``
     - default
     - Case 21. With the stream paused at a window boundary a same-bank swap
       waits with its walk finished and takes effect at the end of the first
       evaluation after the stream resumes. A first swap with no event
       measures that distance and arms. A framing fault then clears the
       armed flag by the second cycle after it, and three more swaps each
       meet a framing fault whose disarm edge is one edge before, at and one
       edge after the swap's edge. The swap cycle does not move, the block
       ends disarmed with ``DISARM_CAUSE.STREAM``, and ``ARM_STATUS`` and
       ``IRQ_STATUS.DISARM`` match the rule for each order and the model.
       ``SKEW_LIMIT`` is at its largest, so the pauses raise no stale fault.
   * - ``parity_stall``
     - default
     - Case 17. Windows at the full AXI rate, with the sequence skipping
       three windows after the second, so the third (W + 5) has the parity
       of W + 1. Its closing beat 0 must wait at the slice output until
       after the evaluation of W has ended, although W + 3 was never held.
       The test takes the cycles it stood there and left from the model,
       which finds them from ``s_axis_tready``. ``DEADLINE`` is raised for
       the burst, so the queued evaluations raise no miss.
   * - ``order_lag``
     - default
     - The source of one cavity runs two windows behind the others, then
       three, with its own sequence numbers continuous. Each of its closing
       samples comes when no window is open and closes a window that has
       triggered, so each one is an order fault and the cavity synchronizes
       again on its next sample 0. ``FAULT_ORDER``, ``FAULT_CAV`` and
       ``FAULT_CAUSE`` count exactly these closes, and no other cavity
       faults. ``EVAL_COUNT`` matches the model, and every evaluation
       meanwhile has only the lagging cavity invalid.
   * - ``outage_same_window``
     - default, small
     - Cavity 0 alone is enabled and sent, with the reset limits. It closes
       window W, which triggers, and its source then sends nothing for 3,000
       cycles, so the cavity faults stale on its completion timer and the
       block forgets W. The source comes back with sample 0 of W under the
       same sequence numbers. W must open and trigger a second time with a
       valid window and no order fault, which the ingest checker must accept.
       ``FAULT_STALE``, ``FAULT_ORDER``, ``FAULT_CAV``, ``FAULT_CAUSE``,
       ``DISARM_CAUSE``, ``EVAL_COUNT``, ``REFILL`` (one for each evaluation
       since the return), every score and the drained tick records, both
       evaluations of W included, match the model.
   * - ``cav_en_release``
     - default
     - A ``CAV_EN`` write disables the last cavity still expected for the
       open window, whose close comes 120 cycles late. The write completes
       57 and 97 cycles after the last of the others closed it. The trigger
       reference of the model is the cycle after the write. ``MAX_LATENCY``
       of the block for the released evaluation equals that of a plain one,
       and the drained tick records show it ending as long after that
       reference as every plain evaluation after its own. The write
       disarms, so no network trip can follow.
   * - ``stall_skew``
     - default
     - A disabled cavity's closing beat 0 numbered for window V + 2 waits
       while V holds its buffer, and the cavity behind it in the driver's
       order is declared stale by the skew timer, which ends the stall. The
       declaration falls about 180 cycles into the stall, in its second and
       first cycle, and in the cycle before it. Each time the declaration is
       ``SKEW_LIMIT`` cycles after the first close, and the drained tick
       records show the trigger taken in its cycle. ``DISARM_CAUSE`` changes
       at the edge that ends the cycle after it. ``FAULT_STALE``,
       ``FAULT_CAV``, ``FAULT_CAUSE`` and ``IRQ_STATUS`` read in its cycle and
       two cycles later match the model. The beat leaves the slice the same
       number of cycles after the trigger every time, and the beat behind it
       waits at the port as long as it waits at the slice output.
   * - ``stall_edges``
     - default
     - After a pause that lets the network finish, three windows at the full
       AXI rate, so window V - 1 waits for the evaluation of V - 2 and holds
       the odd buffer while V is open. A closing beat 0 of a disabled cavity,
       numbered for V + 1, waits until the network reads V - 1. A first burst
       measures the wait. ``SKEW_LIMIT`` is then set so that the cavity behind
       the staller is declared stale in the last cycle of the stall and in the
       cycle the beat is taken. The wait repeats to the cycle, and the
       declaration cycle, the trigger reference, ``DISARM_CAUSE`` on either
       side of the edge of the event and ``FAULT_STALE`` match the model.
   * - ``stall_misframe``
     - default
     - Closing beats 0 numbered for window V + 2 follow the trigger of V at
       once: a well-formed sample of a disabled cavity, a beat 0 with
       ``TLAST`` set, a packet with a cavity index past the build and a
       packet whose beat 1 lacks ``TLAST``. Each is taken as beat 0 and
       waits at the slice output exactly as long as the well-formed one, and
       the beat behind a misframed one waits at the port as long. The
       misframed ones raise their framing fault when accepted.
       ``FAULT_FRAME`` read in the cycle of the fault and three cycles
       later, ``DISARM_CAUSE`` read on either side of the edge of the event,
       ``MODULE_FAULT`` and ``DROPPED`` match the model.
   * - ``stall_stuck``
     - default, small
     - Two copies of the history unit's voted release are upset in the cycle
       of the release of window V, so the ingest keeps V's buffer. At the
       closing instant of W = V + 1 a disabled cavity follows the first
       cavity with a closing beat 0 numbered for V + 2, which waits at the
       slice output for good. The other cavities' closes of W wait behind it,
       so no evaluation runs and ``s_axis_tready`` stays 0 until the stall
       bound. In the first stall ``SKEW_LIMIT`` lies beyond the bound and the
       block is armed. In the second the skew declaration of the other
       cavities triggers W 20 cycles before the bound cycle. W's evaluation
       would free V's buffer, because releases free the buffers in trigger
       order, but it takes its features after the bound cycle and so
       releases nothing. The ready
       monitor holds ``s_axis_tready`` to the model in every cycle, so the
       bound cycle and the resumption (0 in the cycle after it, 1 in the next)
       are exact. ``STATUS``, ``FAULT_STALE`` and ``DISARM_CAUSE`` read in the
       cycle after the bound cycle and two cycles later, and ``FAULT_STALE``,
       ``FAULT_CAV``, ``FAULT_CAUSE``, ``IRQ_STATUS``, ``DISARM_CAUSE`` and
       ``DROPPED`` read after the stall, match the model. W gets no evaluation
       in the first stall. Every score matches the model, which gives W's
       evaluation in the second stall zero features because it takes them after
       the bound cycle. The block must refuse to arm before the refill after
       the first stall and arm after it.

       A third stall comes between the two. The controller stops after
       the disabled cavity's closing beat 0 and sends its beat 1 only 100
       cycles after the bound cycle, so the beat waits alone in the slice and
       ``s_axis_tready`` must stay 1. The bound must still fall in the
       4,096th stall cycle. ``STATUS`` is read in the cycle before the bound
       cycle and two cycles after it, ``FAULT_STALE`` in the cycle after it
       and ``DISARM_CAUSE`` four cycles after it, each against the model.
       The block must refuse to arm before the following refill and arm
       after it.

       With fewer than three cavities no disabled cavity can stall while
       another keeps W open, so the staller is the last cavity in the
       driver's order, enabled, and its own closing sample of W is numbered
       for V + 2. In the small build W then never opens and no skew timer
       runs, so only the first two stalls are made. In the first stall the
       controller stays away until about 200 cycles after the bound, so
       that no sample of W + 1 waits behind the staller.
   * - ``stall_partial``
     - default
     - The stall of ``stall_stuck`` with V's release upset away, but the
       waiting beat is cavity 7's own close of W, and cavity 7 is enabled
       and synchronized inside W. Cavities 0, 3, 4 and 5 close W ahead of
       it. Once the stall runs, ``SKEW_LIMIT`` is set so that the skew
       declaration triggers W with the read of cavity 4 due 2 cycles after
       the bound cycle, then in the bound cycle, then 1 cycle after it, so
       W's evaluation is part way through its read at the bound. Cavities
       read up to the bound cycle must keep their features and valid
       windows, and the others must use zero features with no valid
       window, as the model gives them. The drained tick records written
       since the latest unfreeze, W's included, and every score must match
       the model. W releases nothing, so the waiting beat must be taken in
       the cycle after the bound cycle, and the ready monitor holds
       ``s_axis_tready`` to the model in every cycle. Reads in chosen
       cycles, each against the model, follow a ``DISARM_CAUSE`` clear 16
       cycles before the bound cycle. ``FAULT_STALE`` must rise by eight
       from the cycle before the bound cycle to seven cycles after it,
       ``DISARM_CAUSE.STREAM`` must read 0 one cycle after it and 1 five
       cycles after it, and ``FAULT_CAUSE[4]`` must show its stale bit
       three cycles after it. ``REFILL``, ``FAULT_CAV``, ``FAULT_CAUSE``,
       ``IRQ_STATUS``, ``DISARM_CAUSE`` and ``STATUS`` must match the model
       after the stall, with every ``REFILL`` at most the number of
       evaluations since W. Every stall starts armed and refilled, and the
       block must refuse to arm before the next refill and arm after it.
   * - ``pm_errors``
     - default
     - A drain start while not frozen (``REFUSED``), a trip while counting and
       one while frozen (``MISSED_CAPTURE``), ``UNFREEZE`` while counting and
       while frozen, ``SLVERR`` on burst 5 and ``DECERR`` on burst 200 of two
       drains (the second starting 128 bytes below a 4 KB boundary), a full
       drain with low address bits set, and reset with three bursts
       outstanding followed by a new capture and drain. The memory model
       checks the burst rules.
   * - ``dma_status_edge``
     - default
     - Eight drains of one freeze to an always-ready memory with OKAY
       responses, then eight that get DECERR on burst 150. An APB read
       completes in the cycle after its setup phase, so back-to-back reads
       sample every second cycle. Reads of ``DMA_STATUS``, ``STATUS``,
       ``DMA_STATUS`` and ``PM_STATUS`` run back to back from the ``START``
       write until 40 reads after the outcome, each drain starting them one
       cycle later. Merged by their offset from the last write response at the
       ports, they read every register in every cycle from 24 cycles before
       that response to 24 cycles after the outcome, and ``DMA_STATUS`` in the
       cycle of the error response and the one after it. Busy must read 1
       until ``DONE`` or ``ERROR`` first reads 1 and 0 from then on, no read
       may show none of the three, bits 5:4 must read 0 up to the cycle of the
       error response and its code from the next cycle on, and ``STATUS`` bit
       3 and ``PM_STATUS`` bit 2 must equal busy in the cycle they sample.
       ``irq``, enabled for the DMA events only, is sampled in every cycle and
       must rise one cycle after the first cycle that reads the outcome, and
       ``IRQ_STATUS`` must then hold ``DMA_DONE`` or ``DMA_ERR`` as the outcome
       gives. The finish must keep its offset from that response in every
       drain, and the clean drains are compared with the model. Scores are not
       read while the reads hold the port.
   * - ``regs_access``
     - default
     - Reset values of every register, twice, the first time after an APB
       write and a stream beat in the first cycle after reset. Writes to
       read-only registers, reads and writes of unused offsets, writes with
       partial ``pstrb`` to protected and plain registers (no effect and no
       disarm), refused bank commands, ``IRQ_RAW``, ``IRQ_ENABLE`` and the
       ``irq`` pin, and a W1C or WC in the cycle of a framing fault. No
       counter can reach saturation in a simulation.

       The bank port is also driven in bursts with no idle cycle, each setup
       phase in the cycle after the previous completion, which a port
       monitor in the test asserts. Four bursts start in the first cycle
       after reset: a write command and a read command with the reset
       address (refused, the write a protected write), address, data and a
       write command followed by read-back through a read command, and a
       read command inside the init pass, which must load the zero word.
       Two bursts at the full rate, one idle and one under traffic, write
       six words over both halves and rows from 0 to 511 of the inactive
       bank, refuse a command with both bits, one with neither and a read and
       a write to the active bank, and read every word back with the
       ``BANK_DATA`` reads in the first cycles after the read command. A
       ``BANK_DATA`` write right after a read command must win over the
       loaded word, and a write command right after a read command must
       store the loaded word. Every ``pslverr``, ``BANK_STATUS``,
       ``DISARM_CAUSE.PROT`` and ``BANK_DATA`` value is checked against the
       register descriptions and the model. Every ``BANK_CMD`` must complete
       within 40 cycles of its setup phase, or of the 1,024-cycle bound of
       the init pass when it was set up before that.
   * - ``stale_midtick``
     - default
     - Each cavity in turn stops after sample 2 of a window and goes stale in
       the middle of the tick while the others stream on. Its window alone is
       invalid, and the fault and cause registers count it.
   * - ``seu_sram``
     - default, large, matrix
     - Hundreds of single-bit errors across both weight banks, every history
       ring held in SRAM and the three post-mortem memories, during
       streaming with scrubbing, background writes to ``SCRATCH`` and
       ``IRQ_ENABLE``, three rounds of network trips of every cavity and a
       drain under AW, W and B backpressure. Every score, decision, permit,
       trip record and drained record matches the model, no uncorrectable
       error is counted, every error raises its class's ``ECC_CORR``
       counter by three cycles after its word is rewritten, and every
       network trip drops its permit within 800 cycles. This run is the
       latency condition of the requirements.
   * - ``seu_postmortem``
     - default
     - Single-bit errors in the three post-mortem memories, one outstanding
       at a time, while tick records are written, while the buffer is
       frozen and while it drains under AW, W and B backpressure. Each
       error must raise ``ECC_CORR_PM`` by the time its word is fixed, no
       uncorrectable error is counted, nothing disarms, and the drain matches
       the model.
   * - ``seu_bank``
     - default
     - The weight bank part of ``seu_sram`` alone, with the same checks. It
       plants 60 single-bit errors in both banks, one outstanding at a time,
       during three rounds of arming swaps (each walks the active bank),
       network trips of every cavity and clears. The block must stay armed
       through the trips of each round, and no error may be counted as
       uncorrectable or disarm.
   * - ``seu_voted``
     - default, large
     - Single copies of every voted register, decision copy (count, trip,
       cause) and permit copy (phase, pin flops) upset at random cycles
       during arming swaps, network and backstop trips, clears and
       protected writes. Nothing seen at the ports changes. The walk's bank
       and done, the previous bank and the walk start get one register
       draw in eight, taken in turn, and every one during an arming swap.
       Each must be upset at least once during a swap, and every register
       upset must leave the upset copy differing from the other two. The
       window-buffer release gets one of the other draws in sixteen and must
       be upset at least once.
       ``gq_vote_chk`` asserts in every cycle that two agreeing decision or
       phase copies give the voted value, so a vote that follows the upset
       copy fails the run in that cycle.

       As a control, after the stream has stopped, two copies of each of these
       are upset in turn: the previous bank, one trip latch, the armed flag and
       the valid bit of the first deadline timer. Every refill count must fall
       from ``RF`` to 0 with the active bank and ``FAULT_CAV`` unchanged. The
       latch must set and drop the permit, the block must read disarmed, and
       ``DEADLINE_MISS`` must rise from 0 within ``DEADLINE`` + 16 cycles. The
       walk start has no control. With no swap pending a walk shows nothing at
       the ports (a probe outside the suite read the same ``ARM_STATUS`` and
       ``CRC_RESULT`` for 20,000 cycles after two copies were upset). With a
       swap pending it would only restart the walk, which delays the swap by an
       amount the specification leaves open.
   * - ``seu_port``
     - default
     - The steady record runs with trip levels that trip every cavity at its
       first armed decision, and the block is armed on bank 1, where the
       trips are popped and left latched. One copy of a voted bank port flag
       is then upset in every bank command while bank 0 is loaded
       over the port (566 words) and 32 of its words are read back. The flags
       are taken in turn, separately for writes and reads: the issued flag,
       the command flag, the direction, the request flag and the acknowledge
       while they are set, the error flag at the acknowledge, and the read
       stage flags of reads while they are set. A flip waits up to 6 access
       cycles for that moment and is counted as on time only if it found
       it. The block must stay armed, a bank-changing swap to bank 0 must
       not arm, and after the refill a same-bank swap must arm with the
       digest of the image but not with a wrong one. Then a network trip is
       captured with ``PM_POST`` 16 and drained under backpressure while one
       copy of the freeze or count flag is upset every 20 to 300 cycles. The
       drained records must equal the model's, and the block must still be
       armed after the unfreeze. Every flag must have been upset at least
       once at its moment, and each capture flag at least once while set.

       In ``make test-default.seu_port`` every one of 598 port flips met its
       moment (99, 99, 98, 98, 98 and 98 for the issued, command, direction,
       request, acknowledge and error flags, 4 for each read stage), the
       freeze flag took 331 flips (221 while set) and the count flag 306 (59
       while set), and the 512 drained records differed in no beat.
   * - ``seu_mem_ctl``
     - default
     - The quench record runs with the block armed on bank 1. One copy of
       the active bank's voted init flag is upset in every other cycle of two
       ticks and then within 16 cycles of the layer-0 load start of
       evaluations 131 to 201. Each upset must leave the copies disagreeing,
       and they must agree again at the next. Then a single-bit error is
       planted in head row 282 of bank 0, and once the scrubber has
       corrected it and ``ECC_CORR_WBANK`` has counted it the word is
       rewritten over the bank port with a head bias that moves the scores.
       ``DIGEST`` is written for the new image, the block swaps to bank 0
       and arms after the refill, and the bank's write-back flag is flipped
       4 times. The row must keep the written word, and every score, permit,
       trip record and the armed flag in every cycle must equal the model
       computed with it. In ``make test-default.seu_mem_ctl`` 2,503 init
       flag upsets and 4 flag flips changed none of 2,288 scores, the armed
       flag equalled the model's in 398,064 cycles and the row never
       changed.
   * - ``seu_layer0``
     - default
     - Single-bit errors in the layer-0 history ring between evaluations,
       with every score compared.
   * - ``dbe_deep_history``
     - default, large, matrix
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
   * - ``dbe_bank_loading``
     - default, small
     - The block is armed on bank 0 with ``POLICY.DROP`` set. The host
       requests a swap to bank 1 and loads the whole image into it, one
       ``BANK_CMD`` write every 40 to 60 cycles (drawn from the seed). One to
       two ticks into the load, a double-bit error is planted between two
       writes in a bank 1 row past the image, which the digest walk never
       reads. With ``IRQ_ENABLE`` at ``SWAP`` and ``ECC_UNCORR``, ``irq``
       must rise within one tick (1,332 cycles) of the planting, and the
       rise goes to the model as the error. The block must then read
       disarmed with the swap still pending, with ``DISARM_CAUSE.ECC``,
       ``IRQ_STATUS.ECC_UNCORR`` and ``DISARM``, ``IRQ_RAW`` bit 5, and
       ``ECC_UNCORR_WBANK`` one above its value before. The load goes on to
       the end, the swap then takes effect without arming, and one policy
       trip record per cavity shows the block disarmed.
   * - ``dbe_skew_walk``
     - default
     - ``SKEW_LIMIT`` is raised to 600, 700 and 400 cycles, with
       ``STALE_LIMIT`` 500 above it and ``DEADLINE`` lowered to 590 so that
       the scores of each evaluation can be read before the next trigger.
       In each case the stream stops at a window boundary until every
       cavity has faulted stale, so nothing loads the bank, and single-bit
       errors in row 511 of the active bank give the scrub pass, because the
       scrubber writes the word back just after it has read the row. The
       stream then returns at 2 MS/s in the cycle that places the first
       evaluation against a later scrub read of that row. One cavity leaves
       out samples 6 and 7 of the first window W, so its skew declaration
       releases W ``SKEW_LIMIT`` cycles after the first close, and W + 1
       triggers on time (744, 644 and 944 cycles later). At that scrub read
       a double-bit error is planted in place of the single-bit error, and
       ``SWAP`` to the active bank is written at once, so the walk runs
       while both evaluations load. With ``IRQ_ENABLE`` at ``SWAP`` and
       ``ECC_UNCORR``, ``irq`` must rise within one tick (1,332 cycles) of
       the planting. Each rise goes to the model as the error or as the swap
       once a read of ``IRQ_STATUS`` has named it, and the model trails the
       block by 40 cycles meanwhile. The word is restored at the flag.
       ``ECC_UNCORR_WBANK`` must be one up and ``DISARM_CAUSE.ECC`` set, and
       after the swap ``ARM_STATUS`` and ``CRC_RESULT`` must show the digest
       of the reference. The planting is swept from 40 cycles before the
       start of the first evaluation to 36 after it, in steps of one cycle
       from 24 to 36 at ``SKEW_LIMIT`` 600 (23 cases). A planting planned
       later meets the first layer load, which delays the scrub read, and
       that case is measured where the read falls.
   * - ``dbe_postmortem``
     - default, large
     - Double-bit errors in one word of each post-mortem memory, found by
       the scrubber, then drained. The drained records show the data as
       read with the uncorrectable flags of exactly the planted words.
   * - ``deadline_lost_decision``
     - default
     - The upset agent forces the sequencer's decision strobe low for the
       one cycle of the next decision of the last cavity, later of cavity
       2, and the model is told beforehand. For the last cavity the block is
       armed at levels where every decision trips, and that cavity must stay
       untripped while the others trip. Cavity 2 is withheld while disarmed,
       because the tag check may see the missing strobe and disarm before
       the later cavities decide. Each withheld cavity must keep its
       ``SCORE``, and the block must raise exactly one miss for that
       evaluation and none in the seven after, with ``DEADLINE_MISS``,
       ``DISARM_CAUSE``, ``SCHED_ERR`` and the drained tick records equal to
       the model. As a control, with the model stopped, two copies of the
       valid bit of the trigger queue's head entry are upset while a
       trigger waits in it. The lost trigger must raise one miss and the
       seven evaluations after it none. The agent tells the checkers of the
       sequencer and the output schedule of each withheld strobe and of the
       lost trigger, so assertions stay on throughout.
   * - ``seu_tags``
     - default
     - 24 flips through the hooks of the checkers bound to the MAC array,
       the requantizer and the head, each of one control flop (valid,
       first, last, take, group or tag) once it carries a pass, and every
       fourth of one copy of the history feed's voted window events or feed
       control. The first comes while armed. A pass flip must raise exactly
       one schedule error, counted in ``SCHED_ERR`` with
       ``IRQ_STATUS.ECC_UNCORR`` and ``DISARM_CAUSE.ECC``, and restart at
       most one refill count, and a feed flip nothing. Every cavity must
       still get exactly one decision per evaluation at the sequencer's
       output, and every score must match the model, except those of a
       cavity hit by a pass flip that can change data (all but the head's
       cavity flops). A pass flip is requested at a random point of an
       evaluation, so it lands on the next pass of any cavity and layer. The
       agent tells the checkers of the sequencer and the output schedule of
       each pass flip, and they excuse the datapath's tags and constant
       halves until that evaluation ends, with assertions on throughout.
   * - ``seu_single``
     - default, small
     - Single flops with no copy, upset one bit at a time at seeded random
       cycles while the block is armed and runs the steady record with levels
       that never trip, each outcome held against "Single upsets" in the
       interface specification. A counter must read off by the flipped bit and
       count on from there, and so must the swap count in ``ARM_STATUS``. A
       sticky status bit (fault cause, ``MODULE_FAULT``, FIFO overflow,
       ``DMA_STATUS`` and ``IRQ_STATUS``) must read set with the ``IRQ_RAW``
       bit derived from it, and ``irq`` must rise in the next cycle for an
       interrupt status bit only. The address or data of an APB write is
       flipped in its access cycle, and the model is told of the write as
       changed. A SCRATCH value or register changes, a protected write disarms,
       and a changed ``PERSIST`` value fails the digest at the next swap. The
       sequencer's latency counter, flipped before the first decision, must
       move ``MAX_LATENCY`` by the flipped bit or leave it clean, with no miss
       and no disarm, and the next evaluation must read clean. A backstop stage
       flip may trip one cavity by the backstop, with its record, count and
       permit drop within 48 cycles, and nothing else. A flip of the walk's CRC
       accumulator must fail the arming swap (``DISARM_CAUSE.SWAP``,
       ``ARM_STATUS`` bits 8 and 12 clear, a ``CRC_RESULT`` other than
       ``DIGEST``). An ingest flip may raise one stream fault, a framing fault
       with its gap, or one wrong window, and nothing else. The evaluation,
       miss, drop, trip and schedule error counts, ``s_axis_tready`` and the
       scores of the other cavities must stay equal to the model. Every other
       register is read against the model after each flip, and the block must
       stay armed unless the specification names a disarm. The valid and write
       flags of the APB request and the beat-0 probe data have no row in the
       specification, so for them only the permits and the armed state are
       checked. The default build draws six ingest flops, and the small build
       flips every one.
   * - ``edges``
     - default, small
     - The edges of the disarm events that the stream, a planted error and
       the deadline can make: gap, order and stale faults, a framing fault
       on ``TLAST``, a double-bit error in the inactive bank and a deadline
       miss. Back-to-back reads are placed so that ``STATUS``,
       ``ARM_STATUS``, ``IRQ_STATUS``, ``IRQ_RAW``, ``DISARM_CAUSE``, the
       four stream fault counters, ``DEADLINE_MISS``, ``FAULT_CAV`` and
       ``FAULT_CAUSE`` of the faulting cavity, ``MODULE_FAULT`` and the
       three ``ECC_UNCORR`` counters are each read, for every kind of
       event, in the cycle before the cycle that the edge ends, in that
       cycle and in the cycle after. Every read is held against the model
       with no settle time. Each read next to an edge is also held against
       the value that the specification gives from the registers read before
       the event. The flag registers are read at events of an armed block.
       The others are also read at stream faults of a disarmed block, which
       change them at the same edge, so that fewer refills are needed.

       The scrubber's read cannot be placed, so the edge of an error is
       taken as two cycles before ``irq`` rises. Errors are planted until
       every register has been read on every side of one. With ``DEADLINE``
       at 200 every evaluation misses. The block is therefore armed by a
       same-bank swap at the end of an evaluation whose miss has been cleared
       from ``DISARM_CAUSE``, and the miss of the next evaluation is the
       event. A protected write is left out, because the APB port completes
       no other transfer in the cycle before, in or after the write.
       ``SCHED_ERR`` is read around every event.
   * - ``edges_ecc``
     - default, small
     - The same reads around double-bit errors in a history ring and in the
       post-mortem buffer. A ring error goes into the deepest slot that the
       last evaluation wrote, so the scrubber finds it before the network reads
       it. In the default build it goes into the words of a disabled cavity, so
       that the block can re-arm at once. A post-mortem error goes 200 to 299
       slots ahead of the next tick record.
   * - ``edges_schedule``
     - default, small
     - The same reads around schedule errors, made by flipping the head's
       cavity flop in the decision cycle of a chosen cavity, so that every
       cavity is named in turn. The edge is taken as two cycles before
       ``irq`` rises.
   * - ``edges_swap``
     - default, small
     - The same reads around swaps whose digest does not match. The other
       bank holds the image with one bit changed in a byte of the head row
       that the network does not use, so the scores stay the same. Armed
       events swap to that bank, and disarmed events are same-bank swaps in
       the refill wait.
   * - ``norm_queued``
     - default, small
     - With the block armed and every cavity refilled, window W goes out at
       the normal rate and W + 1 at the full AXI rate after a pause, so
       that the trigger of W + 1 comes about 100 cycles before the
       evaluation of W ends and waits in the sequencer's queue. The lead is
       cut to the evaluation's length less the burst (16 cycles per cavity
       and 2) and 40 cycles where that is shorter, as in the small build,
       and must be at least 30. A ``NORM``
       write of one cavity and a ``CAL`` write of another complete while
       it waits, each writing back the value it read, and ``EVAL_COUNT``
       read after them must still show W running. Both writes complete
       within 33 cycles of their cavities' closing samples of W + 1, so the
       features of those windows are zero although the windows stay valid.
       ``SCORE`` of every cavity, read right after each of the two
       evaluations ends, matches the model. No deadline miss is counted, and
       both written ``REFILL`` counts read 0 once no trigger or restart is
       within ``DEADLINE``.
       Then, at the normal rate, where the acceptance cycles follow from the
       driver's schedule, a ``CAL`` write completes in the cycle in which
       its cavity's sample 0 of window X is accepted and a ``NORM`` write in
       the trigger reference cycle of X. Both windows of X must be invalid
       in the model, and both counts read 1 after X + 1. A same-bank swap
       is then placed so that the model's count of both written cavities is
       ``RF`` - 1 at its boundary. It must not arm, with ``ARM_STATUS`` bit
       9 clear, and a swap after the full refill arms. The swap tells a
       counted evaluation apart only when both written cavities have one,
       so the ``REFILL`` reads are the check of each cavity.

       In the small build both writes go to cavity 0, where either write
       alone restarts the count. The queued case and the case of the trigger
       and sample 0 are therefore each run twice, once with the ``NORM``
       write alone and once with the ``CAL`` write alone, each checked as
       above.
   * - ``bank_swap_order``
     - default, small
     - Both banks hold the image. With the stream paused, a same-bank swap
       arms the block and measures where a swap requested with its walk
       finished takes effect after the stream resumes. Five bank-changing
       swaps follow, each with a bank port write to the target bank. The
       write changes a bit of a word of the head row that the network does
       not use. With ``s`` the cycle whose ending edge the swap was due at,
       the writes are placed as follows: completing two cycles before ``s``
       (the block still armed), with the access phase starting in ``s + 1``,
       completing in ``s - 1``, completing in ``s``, and with the access
       phase starting in ``s``. The access cycles of such a write are
       measured beforehand and must not vary.

       ``ARM_STATUS``, ``STATUS``, ``DISARM_CAUSE``, ``CRC_RESULT`` and
       ``BANK_STATUS`` are read back to back from the second cycle after the
       completion of the write, and again after the swap. All are held
       against the model with no settle time. The model rejects a swap at an
       edge inside the access phase of the write or within two edges after
       its completion. A stored write must leave the swap later, with
       ``CRC_RESULT`` the digest of the bank with the write and
       ``DISARM_CAUSE.SWAP``. A write after the swap is refused with
       ``BANK_STATUS.REFUSED`` and ``DISARM_CAUSE.PROT``, and the swap takes
       effect in the cycle predicted with the digest of the bank as it
       was.
   * - ``init_done``
     - default, small
     - ``STATUS`` is read every second cycle from the fourth cycle after
       reset to the 1,100th, once from even and once from odd cycles after
       two resets, each read against the model, which gives ``INIT_DONE``
       from cycle ``P + 2`` (514 in both builds). ``INIT_DONE`` must not
       fall once it has read 1 and must rise in the same cycle after both
       resets. After a third reset a bank port read of the inactive bank set
       up in the first cycles waits for the pass of the banks, and
       ``INIT_DONE`` must not have risen more than 40 cycles before the read
       completed.

       The passes of the weight banks and the post-mortem memories take 512
       cycles in every build. The history pass takes 512 cycles in the
       default build, so there the test cannot tell which pass
       ``INIT_DONE`` waits for. In the small build it takes 16 cycles (one
       cavity of 2^4 words), so the test also requires the first 1 exactly
       ``P + 1`` = 513 cycles after the first cycle after reset, computed
       from the pass lengths, which fails a block that waits for the history
       pass alone (a rise after 17 cycles). A block that ignored the bank
       pass or the post-mortem pass but not both, or one that ignored the
       history pass, would still pass both builds. Only a build whose longest pass is the history rings
       (large, c3_16_8) would show a block that ignored them.
   * - ``cav_reenable``
     - default
     - With the block armed, a ``CAV_EN`` write disables one cavity while its
       source keeps streaming. The flag falls with ``DISARM_CAUSE.PROT`` and
       ``IRQ_STATUS.DISARM``, and ``REFILL`` of the cavity still reads ``RF``
       after the write. Three windows later it reads 0, the three
       evaluations have the cavity's window invalid in the model, ``DROPPED``
       has risen by at least two windows of samples and no fault is counted.
       An enable between evaluations restarts the count, which reads 0, 1
       and 2 after the next three evaluations. Twice more the cavity is
       disabled 60 cycles after the trigger of a window W that it completed
       and enabled while the evaluation of W runs, as ``EVAL_COUNT`` read
       after the enable shows, once before the cavity's sample 0 of W + 1
       and once 60 cycles after that instant. ``REFILL`` must read 0 right
       after the enable and 1 at the end of W, because an enable is not a
       break, then 2 and 3 or 0 and 1 after W + 1 and W + 2. The block then
       refills, arms with a same-bank swap and runs eight windows armed.
   * - ``trip_burst``
     - default
     - Six windows back to back at the full AXI rate, so that evaluations
       wait behind each other. Once the model holds three evaluations that
       ``EVAL_COUNT`` does not show yet, and a stall has kept the samples of
       cavity 0 away for 56 cycles, ``BS_PR`` of cavity 0 is set to 0 and its
       next sample trips. The record's score may come from any evaluation
       back to the latest one that must have decided by the trip cycle. The
       test fails unless the score differs from those of the two latest
       evaluations that the model has at the trip cycle.

Upset tests
-----------

The upset tests reach the storage of the block from the testbench. An upset
driver module in ``tb_top`` (``gq_upset_agent``) calls ``tb_flip`` of the RAM
wrapper in every weight bank, history ring and post-mortem memory,
``tb_upset`` of each copy of a voted register, the upset hooks of the decision
checker bound to each decision copy, and deposits a flipped value into the
permit copies, which have no task. The classes post their requests to it
through an interface. Nothing is added to the RTL for this. The decision
copies are reached through their bound checker because Verilator 5.052 stops
with an internal fault on a direct deposit into them from the upset driver in
the large build, where only the driver is specialized by a parameter.

We keep every single-bit error a single-bit error. A word is hit again only
after its earlier error is gone, and only one error per memory class is
outstanding, so the counter rise belongs to that error. An error is done when
the word no longer holds the flipped value, either written back or rewritten
by its user. A ring word is hit only between evaluations, and a post-mortem
word never in the eight slots after the write pointer, so every error must be
read or scrubbed before its word is rewritten. The test reads the class
counter three cycles after it sees the word rewritten, the latest point at
which the specification lets the count of that read land, and the counter
must have risen. A word read several times before the scrubber writes it back
counts more than once, so the count per error has no upper bound.

The three memory classes plant and look up their errors in parallel threads.
The upset driver handles one request per time step, so the requests take
turns, and the run reports how many had to wait.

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
       random sequences, single-copy upsets and pin drops. Every cavity is
       cleared and tripped again 0 to 12 cycles after a trip of all cavities,
       and must leave two records in edge order. Every disarm event at the
       edge of an arming swap, same-bank and bank-changing, one-copy upsets
       of the voted bank change and walk start state in the cycle they are
       due and outside it, and a pop of the empty FIFO in a push cycle. The
       persistence count saturates at 255 and falls to 0 below ``TRIP_LO``,
       and with no tick for 65,600 cycles the cycle offset holds at 65,535,
       also in a trip record. The voter checker ``gq_vote_chk`` runs here
       too.
   * - ``front``
     - Ingest, CORDIC, per-sample values, decimation, feature mapping and
       backstop against the C model. Stream faults of every kind. Samples
       with every I and Q at -32768, whose power sums saturate, and a
       silence of 140,000 cycles, longer than the stream timers count,
       followed by resynchronization.
   * - ``hist``, ``hist8``, ``hist_small``
     - History rings, refill counts and sequencer against a reference
       history, for the default, 8-layer and small builds. Layer-0 cases:
       single-bit errors in both slots read in the cycle of the window
       (taps corrected, one correction counted), a double-bit error read by
       the window (data used as read, flagged, owner's refill restarted), an
       idle single-bit error repaired and counted by the scrubber, an idle
       double-bit error flagged by the scrubber with the refill restarted
       before the evaluation, and scrub races with ring writes. One
       evaluation has an invalid window for the last cavity, so that the
       one-cavity build also restarts a refill on it. ``MAX_LATENCY`` is
       cleared in the cycle of a decision and must keep its figure. The
       stream then stops for 70,000 cycles, past the range of the 16-bit
       latency counters, and the figures and deadline checks of the next
       evaluations must follow the schedule again. Twelve evaluations at the
       end take recovery pulses: with the engine empty, with the trigger,
       at the start, as the middle and as the last cavity's features are
       taken, one cycle after that, and with one and with two triggers
       waiting. A flushed evaluation must use zero features from the pulse
       on, report only the cavities taken before it as valid, and release
       nothing, while every other evaluation releases once. The start at
       latency 39 and the takes at latency ``41 + c * P0`` are checked
       against the specification.
   * - ``hist_seu_init``, ``hist_seu_init0``, ``hist_seu_wb``
     - One flop of a ring memory is upset at the boundary before evaluation
       8 of a clean run: one copy of the voted init flag of the layer-1 ring
       or of the layer-0 ring, or the write-back flag of the layer-1 ring's
       scrubber, a single flop of its guarded hold, after a corrected word
       has been overwritten by its ring write. The four evaluations after
       the upset must read the reference history in the pass checks, or an
       uncorrectable error must be flagged. The bound checkers compare every
       write-back with the ring data, so ``hist_seu_wb`` turns assertions off
       at the flip. For the init flags the run reports the cycles with init
       done low in the 40 after the upset and the ring words that read zero,
       and neither is checked. In the runs of ``make test-<test>`` init done
       stayed high, and every case read the reference history with no flag.
   * - ``hist_seu_wb_addr``, ``hist_seu_wb_code``, ``hist_seu_wb_guard``,
       ``hist_seu_stage``, ``hist_seu_stage0``
     - A single-bit error is planted in one ring word, and one flop of the
       scrubber is flipped at the moment that matters: a bit of the held
       address, of the held code word or the hold's guard bit, while the
       write-back waits behind a window's reads and write and again in its
       write cycle, or the valid, address, dirty and guard bits of the read
       stages when a corrected scrub read (or, for a raised valid bit, a
       corrected functional read) reaches the decode, in the layer-1 ring
       and in a layer-0 slot memory. Every write-back in the following
       cycles and every word of the memory must equal the test's own shadow,
       built from the reference history with an encoder of the testbench,
       and the evaluations after it must read the reference history. A
       flipped code word must come back as a counted corrected error. In the
       runs of ``make test-<test>`` every address, valid, dirty and guard
       flip dropped its write-back and the next pass cleaned the word, and
       the code word flip wrote one wrong bit that was corrected again.
   * - ``mac32``, ``mac16``
     - MAC array, requantizer and head against the C arithmetic.
   * - ``overrun``
     - Ingest, sequencer and refill counts with a model of the rings and head,
       fed back to back windows at full AXI rate for one, two and eight
       cavities. No trigger may be lost. A trigger whose last decision has not
       come by ``DEADLINE`` after its reference, taken from the stream, must
       raise one miss at ``DEADLINE + 1``, also when an upset drops it from the
       queue. A closing sample of a window up to 4,095 windows behind the last
       triggered one must fault, across the wrap and after an outage that
       forgets the last trigger. Further cases are gap faults while a window is
       evaluated and while it waits for a late cavity, with the refill count
       after every evaluation and the valid mask of every trigger, and a
       ``CAV_EN`` write that releases the trigger. A stream reference in the
       testbench, written from the specification, predicts ``s_axis_tready``,
       every fault output and every trigger with its slot and valid mask, and
       is compared in every cycle. Cases with the reset limits check the stale
       timers in a stall: bursts with no stale fault while the stream runs, a
       closing beat with a corrupt sequence number and a silent cavity, both
       released by the skew timer in a stall, idle limits reached as a stall
       starts and one cycle before, ``STALE_LIMIT`` lowered below the count
       outside and inside a stall, and misframed closing beats. The stall bound
       cases number the stall cycles of a closing beat 0 that waits for good. A
       release two or one cycles before the 4,096th stall cycle ends the stall
       with no bound. A release in that cycle, no release, a skew declaration
       in it, and a lone waiting beat whose beat 1 is held back, so that
       ``s_axis_tready`` stays 1, all reach the bound in exactly that cycle. A
       random stream of four cavities with bursts, pauses, lost, repeated and
       corrupted samples, framing errors and limit writes must produce every
       kind of stale declaration, a skew declaration in a stall and a stall
       that holds a timer back from its limit.
   * - ``deadline``, ``deadline_large``
     - The deadline monitor inside the sequencer, against a reference of
       the testbench written from the Latency section. A withheld decision
       of the last cavity and then of another cavity each raise exactly one
       miss and none in the seven evaluations after. A trigger dropped from
       the queue by two upset copies raises one miss in the next cycle. Late
       evaluations back to back raise one miss each, and ``DEADLINE`` writes
       during an evaluation raise the miss in the second cycle after the
       write. A trigger that finds two others waiting is lost with one
       miss in the next cycle when it comes during an evaluation, during one
       whose own miss has already freed its timer, and during the preload
       between two evaluations. One that comes in the cycle in which an
       evaluation starts is queued behind the other two and is in time. The
       reference takes a start from the first window in the next cycle. Two
       triggers 16 cycles apart, held over an init pass of 1,024 cycles, both
       miss. ``deadline_large`` runs the cases with eight layers, where the
       second of them starts more than 1,808 cycles after its reference
       cycle.
   * - ``outsched``
     - The failing-cycle flag, the ``SCHED_ERR`` count event and the refill
       restarts of the output schedule's tag check against a reference. No
       window is issued, so every failing cycle comes from the head's strobe
       against the scheduled decision. Directed cases put failures in the
       cycle that ends an evaluation and runs across an end, and 40,000
       random cycles follow. The bound checker ``gq_sched_err_chk`` asserts
       the counting rule of ``SCHED_ERR`` from the failing-cycle flag and the
       end strobe, here and in every top-level build.
   * - ``pm``, ``pm_small``
     - Post-mortem capture, memories and drain against a reference and an
       AXI memory model, with ECC faults and a scrub race, for eight and for
       three cavities. With three, the slots of the missing cavities must
       read zero. The register unit ``gq_regs_cnt`` sits beside the DMA, and
       ``DMA_STATUS`` is read in every cycle of every drain. Busy must fall
       after the last response, at the edge at which ``DONE`` or ``ERROR``
       sets, and ``irq`` must rise one cycle later. Bits 5:4 may change only
       at the edge that takes an error response, to its code, and at the
       edge that takes a start, to 0. A start and an unfreeze
       are placed 0 to 3 cycles after the last response of an OKAY and of a
       SLVERR drain, and each must be ignored exactly when busy reads 1 in
       its cycle.
   * - ``pm_seu_init``
     - With every slot holding a record and a capture frozen, one copy of
       the voted init flag of the memory of record word 0 is upset. After
       1,024 idle cycles the drain must give every record word as captured
       or flagged. In ``make test-pm_seu_init`` init done stayed high and
       every record came back as captured.
   * - ``pm_seu_frozen``, ``pm_seu_count``, ``pm_seu_stray``
     - The buffer wraps, capture is enabled and a trip is captured and
       frozen, with the capture state (frozen, counting, slot, oldest slot)
       and the freeze and missed-capture events held against the reference
       at each step. ``pm_seu_frozen`` upsets one copy of the voted freeze
       flag before the trip, and ``pm_seu_count`` one copy of the voted
       count flag before the trip and 10 evaluations into a count of 30.
       Both then upset the freeze flag while the capture is frozen and 300
       cycles into its drain, with evaluations after each upset.
       ``pm_seu_stray`` drains the capture, then makes
       memory 1 return a read in three idle cycles whose decoder holds a
       scrub word, as an upset of its read flag would, and drains again.
       Every drain must match the reference beat for beat with no error
       event.
   * - ``pm_seu_wb_addr``
     - A single-bit error is planted in a record-word 0 slot, and a bit of
       the scrubber's held write-back address is flipped while the
       write-back waits behind a record write, and again in the cycle of
       its write. Every word of the memory must equal the test's own shadow
       of the records, written with an encoder of the testbench, and the
       drained image must equal the reference. In ``make
       test-pm_seu_wb_addr`` both write-backs were dropped, the word was
       cleaned by the next pass and the drain matched.
   * - ``ram``, ``ram_macro``
     - RAM wrapper shapes against a reference, in flops and mapped to
       macros.
   * - ``regs``, ``regs_small``
     - Register file against the register map of the specification, cycle by
       cycle, with the bank port.
   * - ``regs_seu_issued``, ``regs_seu_command``
     - The register file against the same cycle reference, with the bank
       answering 4 to 12 cycles after each request. ``regs_seu_issued`` sets
       one copy of the voted issued flag between commands and, in a later
       command, clears the same copy in the cycle after the request, four
       times, alternating writes and reads. ``regs_seu_command`` upsets one
       copy of the voted command flag, or in turn of the direction, in the
       cycle after the request of a read, then one copy of each in two
       writes, and then sets the APB valid flag between transfers with
       assertions off for 4 cycles, four times. Every command must raise its
       request in exactly one cycle and complete as the reference gives, and
       ``BANK_STATUS`` is read against it after each round.
   * - ``regs_port_seu_pend``, ``regs_port_seu_answer``
     - The register file and the weight store together (``tb_gq_port``),
       driven over APB. A reference of the words written checks every read
       back. Every write command to the inactive bank must raise exactly one
       bank write pulse for its bank in the cycle that completes it, a
       refused one the protected write pulse, and nothing else either pulse,
       and every access must complete within 2,040 cycles, the bench's init
       limit and 40. ``regs_port_seu_pend`` upsets one copy of the voted
       request flag, copies a, b and c in turn, in commands held by the init
       pass after reset (three resets) and with no command, after
       ``BANK_DATA`` has changed and with the write direction in the last
       setup. ``regs_port_seu_answer`` upsets the acknowledge of writes and
       reads and the error flag at the acknowledge, and each read stage flag
       while it is set, in 15 commands. A bank write from a stray request
       would change a word and fail the read back. ``make test-<test>`` gave
       16 bank writes with 9 flips and 18 bank writes with 15 flips.
   * - ``reset_sync``
     - Reset assertion and release timing.
   * - ``secded``
     - Encoder and decoder at every data width, with single-bit and
       double-bit errors.
   * - ``tmr``
     - Voted registers and single-copy upsets. The checker ``gq_tmr_chk``,
       bound to every ``gq_tmr_reg``, asserts the majority and the repair
       of disagreeing copies at the next edge.
   * - ``wregs``
     - Double-buffered layer register loads.
   * - ``wstore``, ``wstore_large``, ``wstore_skew``, ``wstore_large_skew``,
       ``wstore_c5_32_5_skew``
     - Weight banks, host port, layer loads, CRC walk and scrub passes. Host
       writes meet a scrub correction of the same row at its grant, at its
       read and while its write-back waits for the port. The host data must
       win, and a host write to the other word of the row must leave the
       write-back of the corrected word in place. A walk that starts while
       the scrubber corrects row 511, in the cycle of the correction and
       while a load holds the write-back off, meets the rewound pointer at
       its own first row and must still give the digest.

       A double-bit error past the image is planted just after the scrubber
       has read its row, and the flag must rise within one tick (1,332
       cycles). It is placed in two cases:

       * the walk restarts every 40 to 60 cycles, on the inactive bank by
         host writes and on the active bank under layer loads,
       * a same-bank swap walks the active bank from the cycle after the
         planting, while three evaluations load it. The first trigger is late
         by ``SKEW_LIMIT`` and the next two are on time, so the evaluations
         start at 0, 1,332 - ``SKEW_LIMIT`` and 2,664 - ``SKEW_LIMIT``, each
         no earlier than the waiting start after the end of the one ahead.
         The loads follow the sequencer's schedule, whose last decision and
         waiting start are checked against the Latency table, whose entries
         the testbench holds for every shipped build. The scrub read of row
         511 is placed in the last free cycle before each load of the first
         two evaluations in turn, which gives the longest pass of every
         alignment because the bank is scrubbed in every free cycle. Every
         case must meet the tick, and each walk must still end with the
         digest of the reference.

       The bound checker ``gq_wstore_bank_chk`` asserts that a walk read is
       granted only as the scrub read of the same row, never in a slot of
       its own or with a write-back, and that a load is never held off.
       ``gq_wstore_chk`` bounds a walk at two ticks.

       ``wstore`` and ``wstore_large`` (8 cavities, 32 channels, 8 layers,
       the largest image of 389 rows) run the second case at the reset
       ``SKEW_LIMIT`` of 192 cycles. A walk reads only with the scrubber,
       so there the walks of the tick and restart cases are bounded by the
       checker's two ticks. The specification leaves the length of a walk
       free.

       ``wstore_skew``, ``wstore_large_skew`` and ``wstore_c5_32_5_skew``
       (the build with the most load rows for the length of its
       evaluation) run it at ``SKEW_LIMIT`` 192, 300 to 1,300 in steps of
       100, the smallest value that runs the first two evaluations back to
       back (708, 514 and 961) and 1,332. A larger ``SKEW_LIMIT`` turns the
       second window's closing samples into order faults and gives no new
       spacing. The worst flags measured by ``make test-<test>`` are listed
       below.

       =======================  ===========  ==========================
       test                     worst flag   at ``SKEW_LIMIT``
       =======================  ===========  ==========================
       ``wstore_skew``          1,008        700 and above
       ``wstore_large_skew``    1,026        1,000 and above
       ``wstore_c5_32_5_skew``  973          800 and above
       =======================  ===========  ==========================

   * - ``wstore_seu_wb``, ``wstore_seu_init``, ``wstore_seu_walk``
     - Bank 1 gets a random image, is walked to the reference digest and is
       made active. In ``wstore_seu_wb`` row 5 of layer 2 is corrected by
       the scrubber and then written again over the bank port, and the
       write-back flag, a single flop of the guarded hold, is set once the
       bank is active. The layer is then loaded, and its rows must equal the
       image, or an uncorrectable error must be flagged. In
       ``wstore_seu_init`` one copy of the voted init flag is set in the
       cycle after a layer-0 load starts, and every layer is loaded twice
       after it. Init done must not fall in the next 1,024 cycles, no word
       of the bank may read zero, every loaded row must equal the image and
       every word must keep its code word. In ``wstore_seu_walk`` one copy
       of the walk state leaves the row state 20 rows into a walk, for idle,
       and in a second walk two bits of another copy turn it to the register
       state. Each walk must give the reference digest within 2,664 cycles
       of its start with no restart.

       In ``make test-<test>`` no write-back followed the flag and the 53
       rows of layer 2 loaded as the image, 566 rows loaded as the image
       after the init flag upset, and the two walks gave the digest 985 and
       510 cycles after their starts, 458 cycles after each upset.
   * - ``wstore_seu_hold``, ``wstore_seu_buffer``, ``wstore_seu_read``,
       ``wstore_seu_tracking``, ``wstore_seu_host``
     - Each flop of a guarded group in the scrub control of bank 1, the
       guard included, is inverted at the cycle in which it matters, while
       bank 1 is inactive and holds a random image. A single-bit error is
       planted in half 0 of a row ahead of the scrub pointer for every
       group but the request copy, and the flop is inverted at a point of
       its correction. The cases are:

       * the hold while the write-back waits: a row bit, the guard, a mask
         bit with a double-bit error planted in half 1, and a dirty bit
         after a bank port write of half 1 has met the correction,
       * the buffer's code word, bits 100 and 260, while the write-back
         waits,
       * the read stages at the RAM output and at the decode: a row bit and
         the guard during the scrub read, and the valid flag set at a bank
         port read of a corrected word,
       * the tracking stage at the decode of a row written over the bank
         port in the cycle after its scrub read: valid, a row bit, a mask
         bit and the guard,
       * the bank port request copy in the grant cycle of a command to word
         1 of an image row: the write flag of a read, and a row bit, the
         half and the guard of a write.

       Every case ends with every word of bank 1 holding the image data and
       the code word that it held before. A word still in error must read
       back over the port as the image with a correction counted, and a
       later scrub pass must restore it. A read must return the image. A
       write whose copy was upset must leave the bank unchanged, and the
       walk must then give a digest other than that of the written image,
       so a swap would not arm.

       In ``make test-<test>`` every hold and read stage case dropped its
       write-back, and the scrubber restored the word 515 to 517 cycles
       after the upset (258 and 259 cycles for the valid flags). Both buffer
       cases wrote back a word with one bit in error, which read back
       corrected. Every tracking case cancelled the write-back, and no host
       copy case wrote the bank.

Deadline monitor checker
------------------------

The checker ``gq_deadline_chk`` is bound to ``gq_deadline`` in the
``deadline`` and ``overrun`` unit tests and in every top-level build. We
call a timer late when its evaluation has a decision outstanding at the end
of the cycle and has reached ``DEADLINE``, has ended, or has left the queue
unstarted. The checker asserts the following:

* a miss is raised exactly when a timer is late or a trigger meets two
  waiting with no start, or (after an upset) when a trigger finds every
  timer taken,
* a timer is taken only by a trigger, never by one that the full queue
  drops, and exactly one is taken by any other trigger while one is free,
* a free timer is clear and a waiting one holds no decision,
* a late or complete timer is free in the next cycle, so no evaluation
  raises a second miss,
* a running timer counts up by one and collects the decisions of its
  evaluation,
* a timer is attached only at a start, to the oldest queue entry, at most
  one timer is attached, and no two timers share an age.

Each assertion was seen to fail on a copy of ``gq_deadline.v`` with one of
the faults below, run against the ``deadline`` test. These are deliberate
test bugs, planted in a copy and never in the product. The copy read its
fault number from a plusarg, so that one build served every row.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - planted fault
     - assertions that failed
   * - a timer whose decisions are all in still raises a miss
     - ``a_miss_has_cause``
   * - a trigger dropped by the full queue raises no miss
     - ``a_late_raises_miss``
   * - a start without a trigger takes a timer
     - ``a_timer_only_for_trigger``
   * - a trigger dropped by the full queue takes a timer as well
     - ``a_full_drop_takes_no_timer``
   * - a new timer is written with its valid bit clear
     - ``a_trigger_takes_timer``, ``a_free_timer_clear``
   * - a freed timer keeps its age
     - ``a_free_timer_clear``
   * - decisions are collected by waiting timers too
     - ``a_waiting_undecided``, ``a_timer_advances``
   * - a late or complete timer stays valid
     - ``a_timer_freed``
   * - a running timer counts up by two
     - ``a_timer_advances``
   * - timers are attached again at every decision
     - ``a_waiting_undecided``
   * - the start attaches the timer of entry 1
     - ``a_start_attaches_oldest``
   * - a trigger takes every free timer
     - ``a_trigger_takes_timer``, ``a_ages_distinct``
   * - the start attaches every valid timer
     - ``a_one_attached``, ``a_start_attaches_oldest``
   * - a new timer is attached at once
     - ``a_attach_at_start``, ``a_trigger_takes_timer``

Trip FIFO checker
-----------------

The checker ``gq_trip_fifo_chk`` is bound to ``gq_trip_fifo`` in the
``ctrl`` unit test and in every top-level build. It keeps a queue of the
records expected by the Trip records section of the specification. At every
edge a pop of a non-empty queue removes the head first, and then the latches
that rose in the cycle append their records in cavity order while the queue
holds fewer than ``GQ_TRIP_FIFO_DEPTH``. A record is built from the cavity
number, its cause, the cavity's latest score up to the trip cycle, and the
armed flag, digest, timestamp and cycle offset of the trip cycle. The checker
asserts the following:

* ``tf_count`` equals the queue size in every cycle,
* ``tf_rec`` equals the queue head while the count is not zero, and is zero
  otherwise,
* ``tf_push_rec`` is the record of the lowest cavity whose latch rose,
* the count steps by the records pushed less the pop, and ``tf_overflow`` is
  set exactly when the edges of a cycle find too few free entries.

The queue assertions were seen to fail in the ``ctrl`` unit test on copies
of the checker with one of the faults below planted in its queue, and the
first fault failed ``default.trip_fifo`` as well. The copies were not kept.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - planted fault
     - assertion that failed
   * - the edges of a cycle are appended from the highest cavity down
     - ``a_head_is_reference``
   * - bit 0 of the score is flipped in every appended record
     - ``a_head_is_reference``
   * - the queue holds up to 17 records
     - ``a_count_is_reference``

Upset injection points
----------------------

Upsets are planted by hierarchical calls from the testbench. Every memory sits
behind ``gq_ram_sp``, whose task ``tb_flip(address, bitpos)`` inverts one bit
of one word in the simulation array. Every voted register is a ``gq_tmr_reg``,
and each of its copies ``u_copy_a``, ``u_copy_b`` and ``u_copy_c`` has the task
``tb_upset(bitpos)``. The decision and permit copies are plain flops and are
written directly. Paths below are relative to ``tb_top.dut``, and ``c`` is a
cavity.

In a memory word the data bits are the low bits, and the check bits sit
above them.

=========  =========  ==========
word       data bits  check bits
=========  =========  ==========
72 bits    63:0       71:64
137 bits   127:0      136:128
266 bits   255:0      265:256
=========  =========  ==========

Ring words use 266 bits in the builds with 32 channels and 137 bits in the
small build.

.. list-table:: Memories
   :header-rows: 1
   :widths: 20 40 18 22

   * - memory
     - instance
     - words
     - address
   * - weight bank ``b``, half ``h``
     - ``u_net.u_wstore.g_bank[b].u_bank.g_half[h].u_ram``
     - 512 of 266 bits
     - image row. Half ``h`` holds row bits ``256h+255`` to ``256h``. Rows
       from ``IMAGE_ROWS`` (283, 57, 389) up are unused.
   * - layer-0 ring, slot ``s`` (0 or 1)
     - ``u_net.u_hist.g_layer[0].g_ring0.u_ring.g_slot[s].u_ram``
     - 8 of 72 bits (2 in the small build)
     - ``c``. Word 1 of the small build is unused.
   * - ring of layer ``l``, 1 to ``N_LAYERS`` - 1
     - ``u_net.u_hist.g_layer[l].g_ring.g_port[0].g_mem.u_ring.u_ram``
     - ``N_CAV`` * 2^(l+1)
     - ``c`` * 2^(l+1) + ``s``, with ``s`` below 2^(l+1)
   * - ring of layer 7 in the large build, cavities 0 to 3
     - ``u_net.u_hist.g_layer[7].g_ring.g_port[0].g_mem.u_ring.u_ram``
     - 1024
     - ``c`` * 256 + ``s``
   * - ring of layer 7 in the large build, cavities 4 to 7
     - ``u_net.u_hist.g_layer[7].g_ring.g_port[1].g_mem.u_ring.u_ram``
     - 1024
     - (``c`` - 4) * 256 + ``s``
   * - post-mortem word ``w`` (0 to 2)
     - ``u_pm.g_word[w].u_mem.u_ram``
     - 512 of 266 bits
     - record slot

Layers 1 to 6 of the large build have one port each, like every layer of the
default and small builds. A ring word of slot ``s`` in layer ``l`` (layer 0
included) holds the layer input of the latest evaluation ``t`` with ``t`` mod
2^(l+1) equal to ``s``, where ``t`` counts evaluations since reset. It is read
by the evaluations ``t`` + 2^l and ``t`` + 2^(l+1) and then overwritten. A flip
in a live word therefore reaches a score within 2^(l+1) evaluations unless the
scrubber corrects it first. Every memory is also read by its scrubber, so a
flip in a word that the schedule never reads is still counted.

.. list-table:: Voted registers (``gq_tmr_reg``)
   :header-rows: 1
   :widths: 42 10 48

   * - instance
     - bits
     - contents
   * - ``u_arm.u_armed``
     - 1
     - armed flag
   * - ``u_arm.u_active_bank``
     - 1
     - active bank
   * - ``u_arm.u_control``
     - 4
     - swap control: pending, target, walking, ready (bits 0 to 3)
   * - ``u_arm.u_cause``
     - 6
     - ``DISARM_CAUSE``
   * - ``u_arm.u_crc_result``
     - 32
     - digest of the latest finished walk
   * - ``u_arm.u_outcome``
     - 5
     - swap outcome, ``ARM_STATUS`` bits 12:8
   * - ``u_arm.u_prev_bank``
     - 1
     - active bank of the previous cycle (bank change)
   * - ``u_arm.u_wk_start``
     - 1
     - walk start request
   * - ``u_net.u_wstore.u_walk.u_bank``
     - 1
     - bank of the digest walk in progress
   * - ``u_net.u_wstore.u_walk.u_done``
     - 1
     - done pulse of the digest walk
   * - ``u_net.u_wstore.u_walk.u_state``
     - 2
     - state of the digest walk
   * - ``u_net.u_wstore.g_bank[b].u_bank.u_init``
     - 1
     - init pass flag of weight bank ``b``
   * - ``u_net.u_hist.g_layer[l].g_ring.g_port[p].g_mem.u_ring.u_init``
     - 1
     - init pass flag of a ring memory of layer ``l``, 1 and up
   * - ``u_net.u_hist.g_layer[0].g_ring0.u_ring.u_init``
     - 1
     - init pass flag of the layer-0 ring
   * - ``u_pm.g_word[w].u_mem.u_init``
     - 1
     - init pass flag of post-mortem memory ``w``
   * - ``u_regs.u_bank.u_issued``
     - 1
     - bank command issued
   * - ``u_regs.u_cmd``
     - 2
     - bank command flag (bit 1) and direction (bit 0)
   * - ``u_net.u_wstore.u_hs_pend``
     - 1
     - bank port request pending
   * - ``u_net.u_wstore.u_hs_answer``
     - 4
     - bank port acknowledge, error, read stage 1 and read stage 2 (bits 3
       to 0)
   * - ``u_pm.u_capture``
     - 2
     - post-mortem freeze flag (bit 1) and count flag (bit 0)
   * - ``u_net.u_hist.u_refill.u_enable``
     - ``N_CAV``
     - cavity enables of the previous cycle (enable edge)
   * - ``u_net.u_hist.u_refill.g_cav[c].u_count``
     - ``N_LAYERS`` + 1
     - refill count of cavity ``c``
   * - ``u_regs.u_clear_win``
     - 7
     - clear-key window, cycles left
   * - ``u_net.u_seq.u_queue0``, ``u_queue1``
     - 2 ``N_CAV`` + 19
     - trigger queue entry 0 (oldest) and 1: valid, slot, cavity mask, skip
       marks, flush mark and age, from the top bit down
   * - ``u_net.u_seq.u_sched``
     - 30 (default, large)
     - schedule: state, preload step, preload timer, layer, layer cycle,
       step and window cavity, from the top bit down
   * - ``u_net.u_seq.u_eval``
     - 2 ``N_CAV`` + 2
     - running evaluation: slot, cavity mask, skip marks and flush mark
   * - ``u_net.u_seq.u_events``
     - 3
     - init done, evaluation done and boundary flags (bits 2 to 0)
   * - ``u_net.u_seq.u_deadline.u_timers``
     - 3 ``N_CAV`` + 54 (78 default)
     - deadline timers 2 to 0 from the top bit down: valid bits, attached
       bits, decided cavities (``N_CAV`` bits each) and ages (16 bits
       each), timer 0 lowest in every field
   * - ``u_net.u_seq.u_dec``
     - 1 + ``CAV_W``
     - decision strobe and cavity
   * - ``u_net.u_outsched.u_sched``
     - by build
     - output schedule: countdown, layer, step and cavity of the expected
       requantizer output
   * - ``u_net.u_hist.u_events``, ``u_feed``
     - by build
     - window events of the rings (strobe, layer and cavity for three
       cycles after a window) and the MAC feed control
   * - ``u_net.u_hist.u_count``
     - ``N_LAYERS``
     - evaluation count that selects the ring slots
   * - ``u_net.u_hist.u_release``
     - 1
     - window-buffer release
   * - ``u_regs.u_cfg.u_scratch``, ``u_digest``
     - 32
     - ``SCRATCH``, ``DIGEST``
   * - ``u_regs.u_cfg.u_cav_en``
     - ``N_CAV``
     - ``CAV_EN``
   * - ``u_regs.u_cfg.u_policy``, ``u_bank_sel``, ``u_pm_capture``
     - 1
     - ``POLICY.DROP``, ``BANK_ADDR`` bit 16, ``PM_CTRL.CAPTURE``
   * - ``u_regs.u_cfg.u_stale_limit``, ``u_skew_limit``, ``u_deadline``
     - 16
     - ``STALE_LIMIT``, ``SKEW_LIMIT``, ``DEADLINE``
   * - ``u_regs.u_cfg.u_trip_hi``, ``u_trip_lo``, ``u_persist``
     - 8
     - ``TRIP_HI``, ``TRIP_LO``, ``PERSIST``
   * - ``u_regs.u_cfg.u_irq_enable``
     - 11
     - ``IRQ_ENABLE``
   * - ``u_regs.u_cfg.u_bank_word``
     - 10
     - ``BANK_ADDR`` bits 9:0, word and row
   * - ``u_regs.u_cfg.g_bank_data[k].u_data``, ``k`` 0 to 7
     - 32
     - bank port data words
   * - ``u_regs.u_cfg.u_pm_post``
     - 9
     - ``PM_POST``
   * - ``u_regs.u_cfg.u_dma_lo``
     - 25
     - ``DMA_ADDR_LO`` bits 31:7
   * - ``u_regs.u_cfg.u_dma_hi``
     - 32
     - ``DMA_ADDR_HI``
   * - ``u_regs.u_cfg.g_cav[c].g_feat[j].u_off``
     - 32
     - offset of feature ``j``
   * - ``u_regs.u_cfg.g_cav[c].g_feat[j].u_scl``
     - 22
     - scale and shift of feature ``j``
   * - ``u_regs.u_cfg.g_cav[c].g_cal[k].u_cal``, ``k`` 0 to 2
     - 32
     - ``CAL_KF``, ``CAL_KR``, ``CAL_KU``
   * - ``u_regs.u_cfg.g_cav[c].u_phi_ref``
     - 16
     - ``PHI_REF``
   * - ``u_regs.u_cfg.g_cav[c].g_bs[k].u_bs``, ``k`` 0 to 2
     - 32
     - ``BS_PD``, ``BS_D``, ``BS_PR``

.. list-table:: Decision and permit copies (plain flops, ``k`` 0 to 2)
   :header-rows: 1
   :widths: 42 10 48

   * - register
     - bits
     - contents
   * - ``u_decide<k>.g_cav[c].dc_count_q``
     - 8
     - persistence count
   * - ``u_decide<k>.g_cav[c].dc_trip_q``
     - 1
     - trip latch
   * - ``u_decide<k>.g_cav[c].dc_cause_q``
     - 3
     - trip cause: ``NET``, ``BACKSTOP``, ``POLICY`` (bits 0 to 2)
   * - ``u_permit<k>.pmt_phase_q``
     - 3
     - permit phase counter
   * - ``u_permit<k>.pmt_cav``
     - ``N_CAV``
     - permit pins of copy ``k``
   * - ``u_permit<k>.pmt_sum``
     - 1
     - summary permit pin of copy ``k``

The pin flops ``pmt_cav`` and ``pmt_sum`` are not voted. Each drives its own
output copy, and the external interlock votes the three copies.

``seu_single`` reaches flops that have no task by depositing a flipped value
from the upset driver, which reads them back for the timing of a flip.

.. list-table:: Single flops
   :header-rows: 1
   :widths: 42 58

   * - register
     - contents
   * - ``u_regs.u_cnt.rg_cnt_q``
     - every counter, 32 bits each, in the order of their offsets
   * - ``u_regs.u_cnt.rg_fault_cause_q``, ``rg_frame_q``, ``rg_fifo_ovf_q``,
       ``rg_dma_sticky_q``, ``rg_irq_status_q``
     - ``FAULT_CAUSE`` (3 bits per cavity), ``MODULE_FAULT.FRAME``,
       ``TRIP_FIFO_STAT.OVF``, ``DMA_STATUS`` bits 3:1, ``IRQ_STATUS``
   * - ``u_arm.arm_swaps_q``
     - ``ARM_STATUS`` bits 23:16
   * - ``u_regs.rg_addr_q``, ``rg_wdata_q``, ``rg_vld_q``, ``rg_write_q``
     - APB request
   * - ``u_net.u_seq.sq_latency_q``
     - latency of the running evaluation
   * - ``u_backstop.bs_vld_s1``, ``bs_over_s1``, ``bs_cav_s1``
     - backstop compare stage
   * - ``u_net.u_wstore.u_walk.ws_crc_q``
     - CRC accumulator of the digest walk
   * - ``u_ingest`` flops ``ing_*_q`` and ``g_cav[c]`` flops
     - framing, beat 0, window buffers, open and last triggered window, skew
       timer and enables, and per cavity the sequence, timers and window
       flags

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
     - ``u_arm.arm_swap_done``
   * - ``c_swap_bank1``
     - a swap takes effect with bank 1 active
     - ``u_arm.arm_swap_done``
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
     - ``tf_count``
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
``c_reset_traffic`` rather than by a point of its own. ``make coverage`` fails
when any point is not hit (see the Coverage notes in ``dv/coverage``). The
measured results in the README give the figures of its last run.

Specified cases
---------------

The table gives the cases for which the specification fixes an outcome, with
what the tests measured. Every test named passed in the ``.ci/run`` of commit
271fa47, the landed RTL. The figures were read from earlier runs of the same
tests, before commit 2081727, and were not read again.

.. list-table::
   :header-rows: 1
   :widths: 22 24 38 16

   * - case
     - expected
     - measured
     - make target
   * - energy balance on steady cavities
     - every 128-sample mean of Pd within 1/8 of the forward term
     - largest 0.071 over 100 blocks, and the collapse lifts it to 19.8 times
       the forward term
     - ``make test-default.pd_residual``
   * - trip records on clear and re-trip
     - one record per trip edge, in order
     - 208 cases in the unit test (8 cavities, offsets 0 to 12, two orders).
       At the top level 8 cavities with policy, burst and backstop re-trips
     - ``make test-ctrl``, ``make test-default.trip_retrip``
   * - windows back to back at the full AXI rate
     - no trigger lost, one deadline miss at latency ``DEADLINE`` + 1 for
       every evaluation whose decisions are late
     - In the unit test 150 windows gave 150 evaluations, 1,200 late
       decisions and 150 misses, and a trigger dropped from the queue raised
       its miss in the next cycle. At the top level a burst of 12 windows
       lost no window and gave 14 evaluations, 13 of them late, and 13
       misses
     - ``make test-overrun``, ``make test-default.stream_overrun``
   * - three windows at the full AXI rate after a pause of two windows, every
       cavity enabled (``SKEW_LIMIT`` 2,000 for the pause)
     - no fault, no lost trigger, scores equal to the model, the specified
       deadline misses
     - no fault, one evaluation per window, no score mismatch, 3 late
       evaluations (latencies 1,075 and 1,571, and 995 for the first window
       after the burst) and 3 misses, as the model gives
     - ``make test-default.burst_catchup``
   * - deadline miss with ``DEADLINE`` below the schedule
     - one miss per evaluation, and ``DEADLINE_MISS`` and ``DISARM_CAUSE``
       change at the edge ending latency ``DEADLINE`` + 1
     - as specified, read at latencies 17 and 18 with ``DEADLINE`` 16
     - ``make test-default.deadline_miss``
   * - a decision withheld at the sequencer's output, once of the last cavity
       while armed and once of cavity 2
     - exactly one miss for that evaluation and none in the seven after, no
       decision reaches the cavity
     - one miss each and none in the seven evaluations after. ``SCORE`` of the
       withheld cavity unchanged, and ``DEADLINE_MISS``, ``DISARM_CAUSE``,
       ``SCHED_ERR`` and the drained tick records equal to the model. The
       queue's two-copy control drops a waiting trigger, which raises one miss
       and none in the seven evaluations after. 155 evaluations, 1,240 scores,
       no mismatch
     - ``make test-default.deadline_lost_decision``
   * - one upset of a tag, valid, first, last or take flop of a MAC pass, or
       of one copy of the feed's voted state
     - no decision lost, added or moved, and one schedule error per pass flip,
       counted once, with the specified disarm and refill restart
     - 24 flips (18 on pass flops of the array, requantizer and head, 6 on
       feed copies) gave 18 schedule errors, each counted in ``SCHED_ERR``
       with ``IRQ_STATUS.ECC_UNCORR`` and ``DISARM_CAUSE.ECC`` and at most one
       refill restart, none from a feed copy. One decision per cavity per
       evaluation at the sequencer's output throughout, and scores equal to
       the model except those of cavities hit by a flip that can change data
     - ``make test-default.seu_tags``
   * - one upset of a single flop (counter, sticky status, swap count, APB
       request, latency counter, backstop stage, walk accumulator, ingest)
       while armed
     - only the effect that "Single upsets" names
     - The default build took 41 flips in 465,155 cycles, all as specified
       (2 backstop hits raised, 4 latency figures moved, 3 walk swaps failed
       the digest, 2 protected writes failed the digest). The small build
       took 57 flips in 599,869 cycles, including all 22 ingest flops. Three
       of them were outside the specification and are listed among the known
       issues
     - ``make test-default.seu_single``, ``make test-small.seu_single``
   * - stream fault of an armed block
     - refill restarts, a window completed before the fault is invalid, no
       arming before ``RF`` new valid evaluations
     - as specified over 263 evaluations with no score mismatch
     - ``make test-default.fault_refill``
   * - closing beat 0 against the window buffer of its parity
     - waits while that buffer is held by another window
     - waited 951 cycles, past the end of the evaluation that held it
     - ``make test-default.parity_stall``
   * - stale timers while a beat waits on ``s_axis_tready``
     - idle and completion timers hold, the skew timer runs
     - In the unit test, ready, faults and triggers were equal to the stream
       reference of the testbench in every cycle, over directed cases (a
       corrupt closing beat and a silent cavity released by the skew timer in a
       stall, idle limits reached as a stall starts, limit writes in and out of
       a stall, misframed closing beats) and a random stream of 2,000 sample
       instants (11 skew declarations in stall cycles, 60 stall cycles that
       held a timer back from its limit). At the top level there was no stale
       fault over 1,814 stall cycles, the longest 496, and counters, causes and
       ``DISARM_CAUSE`` were equal to the model
     - ``make test-overrun``, ``make test-default.stale_stall``
   * - skew declarations in a stall and at its edges, and misframed closing
       beats that wait
     - declaration cycle, faults, causes, ``s_axis_tready`` and scores as
       specified
     - a declaration inside a stall, in the cycle a stall starts, in its last
       cycle and in the cycle its beat is accepted, and a lone beat 0, a
       cavity index past the build and a beat 1 without ``TLAST`` that wait.
       Counters, causes, ``DISARM_CAUSE`` at the edge and scores equal to the
       model, and the waits equal to the specification's rule
     - ``make test-default.stall_skew``, ``make test-default.stall_edges``,
       ``make test-default.stall_misframe``
   * - a cavity whose source lags by two and then three windows while no
       window is open
     - that cavity takes the order fault, no other cavity faults
     - 9 closing samples of cavity 7 behind the last triggered window:
       ``FAULT_ORDER`` 9, ``FAULT_CAV[7]`` 9, order cause on cavity 7 only,
       and evaluations, causes and scores equal to the model
     - ``make test-default.order_lag``, ``make test-overrun`` (lags of 2, 3,
       4,095 and 4,096 windows, the wrap at 8,192, an outage)
   * - a ``CAV_EN`` write that disables the last cavity still expected
     - reference cycle the cycle after the write completes, latency from it
     - reference cycle and latency (``MAX_LATENCY``, tick records) equal to
       the model
     - ``make test-default.cav_en_release``
   * - disarm event at the edge of an arming swap
     - the bank changes, the flag stays clear, ``ARM_STATUS`` bit 12 reads 0
     - as specified for an event one edge before, at and one edge after the
       swap
     - ``make test-default.swap_edge_event``, ``make test-ctrl``
   * - trip records into a full FIFO
     - a ``TRIP_POP`` in the trip cycle or the push cycle frees an entry, a
       later one does not, and ``IRQ_STATUS.TRIP`` is set for every edge
     - 5 cases. FIFO state, ``TRIP_COUNT``, ``IRQ_STATUS`` and all five words
       of every popped record equal to the model
     - ``make test-default.trip_fifo_full``
   * - bank port at the APB edges
     - ``BANK_CMD`` done at most 40 cycles after the init pass, every other
       access in the cycle after setup
     - first ``BANK_CMD`` after reset done 513 to 515 cycles after the first
       cycle. Two runs of 220 transfers with no idle cycle (idle and beside an
       evaluation) waited 4 cycles at most. Every word read back through a
       read command and ``BANK_DATA`` equal to the model, and a ``BANK_DATA``
       write right after a read command wins over the loaded word
     - ``make test-default.regs_access``
   * - network trip on a quench record with thresholds fixed per weight set
     - one trip, of the quench cavity, inside its precursor
     - Evaluation 182 of 150 to 199 in the default build, with the permit
       drop 523 cycles after the reference. Evaluation 76 of 50 to 99 and
       117 cycles in the small build, and 307 of 280 to 329 and 177 cycles in
       c2_16_7
     - ``make test-default.e2e_quench``, ``make test-small.e2e_quench``,
       ``make test-c2_16_7.e2e_quench``
   * - post-mortem drain, memory always ready
     -
     - 6,164 cycles for 6,160 beats
     - ``make test-pm``
