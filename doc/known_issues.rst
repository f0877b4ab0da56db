Known issues
============

Each item is a failing check, a missed target, a feature not built yet or a
weakness found by a test, a probe or by reading, with its reason. A test that
is expected to fail is named in ``KNOWN_FAIL`` of the Makefile and is listed
here.

Sign-off
--------

- ``gq_hist`` at the small build is not laid out on the current RTL. Its
  layout on commit 324e492 reached 0 router violations in detailed routing
  after 2 h 42 min on shared cores, but the make was terminated during the
  router's post-processing and wrote no routed layout or timing. Its row in
  doc/signoff.rst holds the layout of the RTL before the mend. Every other
  unit of ``PNR_UNITS`` is laid out as it stands.
- The glue outside the laid-out units is in no layout (see Layout in
  doc/signoff.rst). Its timing is known from whole-block synthesis only,
  whose hold figures are no check (see Synthesis in the README).
- ``gq_sample_calc``, ``gq_hist`` (small) and ``gq_wstore_bank`` need 11 to
  12.5 GB each in detailed routing (see Layout in doc/signoff.rst), so no two
  of them can be routed side by side in 24 GB of memory without swap space on
  the disk.
- The gate-level checks run the ``smoke`` and ``e2e_quench`` tests only, on
  the small netlist and seed 1. ``make gl-smoke
  GL_BUILD=default`` was stopped for time, because Verilator had not finished
  the block library of the network (``gq_net``) after 35 minutes at 6 GB. The
  random initial state of the block libraries was probed on an older netlist
  (commit 3bc9706).
- Whole-block synthesis takes 1 h 12 min to 1 h 46 min per build on shared
  cores (see Synthesis in the README). Most of it is ABC, which runs once for
  every kept module instance.
- Hold at BC after routing is met in every laid-out unit but is below 5 ps
  in several (+0.7 ps in ``gq_wregs_lane``, +0.8 ps in ``gq_seq``). The hold
  repair aims 20 ps past zero on estimated parasitics, and the routed
  parasitics take most of that back.
- At synthesis the reset net's load pins are given 320 ps, the libraries'
  maximum transition, because the net is unbuffered until placement and
  would otherwise show a slew of 35.7 ns. The real reset tree is timed only
  after layout.
- A unit laid out alone takes an input as changing 150 ps after the ideal
  edge for hold, while its own flops see 200 to 400 ps of clock tree, so most
  input-fed endpoints need a hold fix (3,731 buffers after clock tree
  synthesis and 481 after global routing in ``make pnr
  PNR_UNIT=gq_wstore_bank``). This is an artifact of unit-by-unit layout, not
  of the block.
- The layouts were made with an SDC whose launching clock also carried its
  22 ps of latency for hold, so their hold repair aimed at inputs changing
  172 ps after the edge. They are timed with the current SDC by ``make
  pnr-sta``, and the rows of doc/signoff.rst give that timing.
- ``make gl-smoke`` verilates each large instance of ``gq_top`` alone into a
  library with a wrapper, because the whole netlist in one Verilator run
  needs about 25 kB per cell. The wrapper calls the library on every change of
  its clock, reset or inputs. The upset flops sit outside the libraries, so
  upsets reach only the top level's own voted flops.
- ``make elab`` flattens the design, and Yosys then merges the voted copies.
  Only the synthesis flow, which keeps the hierarchy, preserves them.

Targets and test scope
----------------------

- The 800-cycle decision target is met at the specification's stream rate of
  2 MS/s. A controller that keeps the stream ahead of the network is stalled
  for most of an evaluation at every window. Its cavities do not fault stale,
  but evaluations that wait behind others end late and raise deadline misses,
  which disarm the block. A burst of 12 windows raised 13 misses in
  ``default.stream_overrun``, and three windows caught up after a pause raised
  3 in ``default.burst_catchup``, at latencies up to 1,571.
- The float64 misses are given in "Measured results" of
  ``dv/model/README.rst`` as the worst record of each weight set and where the
  misses fall, not tick by tick.
- The weight sets are trained on twelve records of one envelope model. Their
  thresholds (``TRIP_HI``, ``TRIP_LO`` and ``PERSIST``, chosen per set by the
  generator from its training scores) have been tried only on its records.
- onnxruntime requantizes in float32, so an output within about 1e-5 of a
  rounding tie can differ by 1 LSB.
- The steady bound of ``pd_residual`` is checked on the model's Pd. The
  block's Pd is tied to it through the backstop levels only, not sample by
  sample.
- No 32-bit counter can saturate in simulation, so saturation is tested in
  the register unit test only.
- ``make coverage`` counts the unit tests and the default build only. The
  other nine builds run the same RTL with other parameters and carry no
  counters. Unit tests that share a testbench under several parameter sets
  are counted once per set.
- The word-2 arm of the record assembly in ``gq_pm.v`` cannot be taken in
  ``pm_small``, which leaves a hole of 3 branch points.
- In ``cav_en_release`` the ``CAV_EN`` write itself disarms the block, so no
  network trip can follow. The latency of the released evaluation is checked
  through ``MAX_LATENCY`` and the tick records, not at the pins.

Upsets and error counting
-------------------------

- The network datapath is built of single flops: the feature front end and
  its window buffer, the activation buffers and tap registers, the MAC,
  requantizer and head pipelines, and the weight register set. One upset
  there can change a score, and a history ring then carries the error into
  the cavity's scores for up to the receptive field. Persistence covers a
  single corrupted score only in part.
- An upset of a datapath control flop that the schedule checks see (an
  accumulate enable, a first or last flag, a tag) disarms the block. An upset
  of the head's take or first flag, however, gives one wrong score that is
  taken while still armed, because the disarm follows the failing cycle (see
  "Single upsets" in doc/interface.rst).
- Counters, sticky status bits, the APB request registers, the sequencer's
  latency counter, the ingest's beat and sample data, the backstop compare
  stage and the digest walk's accumulator are single flops. ``seu_single``
  upsets them one bit at a time while armed and holds each outcome against
  "Single upsets" in doc/interface.rst. The small build flips all 15 single
  ingest flops while they hold a value in use, and the default build draws
  some of them.
- The skid entry of the input slice never holds a beat in a clean stream, so
  ``seu_single`` always flips it while it is empty.
- The APB request's write flag has no row in "Single upsets", and the row of
  its valid flag allows a repeated or lost access, so for both flags
  ``seu_single`` checks only the permits and the armed state.
- An address flip that moves a write onto a normalization or calibration
  register stores the data of the latest access to those registers, because
  they are written from a data register of their own. "Single upsets" allows
  it, and ``seu_single`` then leaves that register out of the comparison
  until its restore.
- ``seu_single`` turns assertions off for 8 cycles after a flip of the APB
  valid flag, because the flip raises ``pready`` with ``psel`` low, which
  ``gq_apb_chk`` forbids. Assertions are also off from a latency flip until
  ``MAX_LATENCY`` is cleared, and from an ingest flip until the block agrees
  with the model again.
- The APB error flops (``rg_err_q``, ``rg_cmd_bad_q``) are single and were
  not upset. The command flag and its direction are voted, and
  ``regs_seu_command`` and ``default.seu_port`` upset one copy of each.
- By reading only, a flip of a sample's slot bit could change a second
  window in a stream that runs ahead of the network. No test places it.
- A release lost to two upset copies leaves every later window buffer
  released one evaluation late, because releases free the buffers in trigger
  order. At 2 MS/s nothing stalls, so this lasts until reset, as the
  specification states.
- ``seu_voted`` sends one register draw in sixteen to the history unit's
  release group, so that group takes far more single-copy upsets than any
  other.
- The features handed to the post-mortem buffer (``hs_feat_vld``,
  ``hs_feat_use_cav``, ``hs_feat_use``) are single flops. One upset changes
  one cavity's features in one tick record, as "Single upsets" states.
- The swap hold of a bank port write comes from the voted command flag and
  direction of ``gq_regs`` and from the valid flag of the APB request
  (``rg_vld_q``), which is single. An upset of the valid flag at a boundary
  can drop the hold for one cycle, and the bank-changing swap it lets through
  never arms.
- The write flags of ``gq_feature`` that zero a window across a ``NORM`` or
  ``CAL`` write are single flops, listed in "Single upsets" with the other
  front-end data.
- A trigger dropped from the voted queue (two upset copies) raises its miss
  at once. The rings then take the windows either side of it as consecutive
  while every refill count stays full, so the host can re-arm on a receptive
  field with a missing window. The case is open in section "Decisions,
  deadline monitor and order check" of doc/design_review.rst.
- Each ``gq_tmr_reg`` has one voter, which feeds the repair of all three
  copies, and one ``gq_vote`` serves the three decision copies. A glitch on a
  voter output at the clock edge therefore loads every copy. This is outside
  the single flipped bit of the requirements.
- ``SCHED_ERR`` counts the first schedule error of an evaluation only, so two
  upsets in one evaluation count once, as the specification states.
- A word with a single-bit error is counted at every read until it is
  rewritten, as the specification states, so ``ECC_CORR_*`` counts reads, not
  upsets. This is why the weight bank counter of ``seu_sram`` exceeds the
  number of planted errors (see "Measured results" in the README).
- The backstop condition of each cavity (``bs_level`` in ``gq_backstop``) is
  a single flop, as the "Single upsets" table gives for the backstop compare
  stage. A flip that hides a holding condition lets an authorized clear
  through until the cavity's next sample trips the latch again, so the
  cavity's permit can toggle for up to one sample period (about 190 cycles
  at 2 MS/s). This was shown with a unit-level probe and is not in the suite.
  No test upsets ``bs_level`` or ``bs_hit``.
- The per-sample tag of the feature front end (``fe_tag_q`` in
  ``gq_sample_calc``) is single. A flip of its cavity bits sends one sample
  to another cavity's backstop, previous-sample registers and window, which
  touches two cavities where the "Single upsets" table names one. Found by
  reading and not tested.
- The last two stages of the reset synchronizer are single flops. One upset
  there resets the whole block, which sets every trip latch and drops every
  permit. This is fail-safe and is listed in "Single upsets". Found by
  reading.
- The scrub pointer of each weight bank (``ws_sc_ptr_q``) is single, as
  "Single upsets" in doc/interface.rst states. A flip that moves it past a
  row leaves that row unscrubbed until the next pass, so a double-bit error
  there that no load reads can be flagged after the tick. This takes two
  faults. Found by reading.
- A flip inside a running drain can stop it for good. The drain is kept by
  single flops: the counters and flags of ``gq_dma``, the read queue of
  ``gq_pm`` and the read flags of each post-mortem memory (``pm_rd_s1``,
  ``pm_op_s1``, ``pm_op_s2`` and the decoder's valid flop). A read return lost
  or added during a drain, and most flips of the drain's counters and flags,
  leave the drain unfinished, so its busy bit stays 1 until reset. Starts and
  ``UNFREEZE`` are ignored while a drain runs, so the buffer stays frozen and
  every later trip counts as a missed capture. Some of these flips also break
  the AXI write (``WLAST`` on the wrong beat, or an address with no data).
  Scores, permits and arming are not affected. This is a hang of the drain
  until reset, as "Single upsets" states, and no drain has a progress
  time-out. Found by reading, not tested. A return while no drain runs is not
  counted, and a start clears the count, so the stray return of an idle
  cycle no longer hangs the next drain (``pm_seu_stray``).
- A flip that raises the read queue count of ``gq_pm`` (``pm_rdq_cnt_q``)
  while no drain runs issues one read from a stale queue entry. The read and
  write pointers of the queue then stay one entry out of step, so the next
  drain, and by reading every drain after it until reset, takes its words
  from the wrong entries and drains wrong records. The drain still finishes.
  Found by reading, not tested.
- The record write flag and address (``pm_wr_s1``, ``pm_wr_addr_s1``) and the
  record pointer (``pm_ptr_q``) of ``gq_pm`` are single. A flip writes the
  latest record again over the oldest, sends one record to another slot so
  that two slots are wrong, or moves the write position so that up to 511
  records are overwritten early, pre-trip records of a counting capture among
  them. This affects reporting only, as "Single upsets" states. Found by
  reading, not tested.
- The valid flag of the APB request (``rg_vld_q`` in ``gq_regs``) is single. A
  flip that sets it in the setup cycle of an access completes that access at
  once as a repeat of the previous one, with its address, write data and
  error. The host's own access is lost with no sign, a ``BANK_CMD`` command
  included, and a repeated write acts again: a ``SWAP`` is requested again, a
  second ``TRIP_POP`` removes a record, a W1C or WC write clears again, and a
  protected write disarms. "Single upsets" lists it. Found by reading.
  ``seu_single`` flips the flag but checks only the permits and the armed
  state after it, and ``regs_seu_command`` sets it between transfers only,
  where it no longer issues the last command again.
- A bank port read whose row copy (``ws_hs_row_q`` in ``gq_wstore_bank``) is
  upset in its grant cycle reads the same word of another row, so
  ``BANK_DATA`` holds that word and no error is raised. The guard parity of
  the copy is checked for writes only. "Single upsets" states it. Found by
  reading, not tested.
- The guard parity of a scrub group or of the bank port request copy detects
  one flipped flop. Two flips in one group, such as a double upset of
  neighbouring flops, can pass the check, and a write-back can then start or
  go to another row, or a bank port write go to another row or half, with
  valid check bits. The layout should keep the flops of a group apart, and
  no placement rule does this yet. Found by reading.
- The row counters of the init passes are single, as "Single upsets" states. A
  flip in the pass after reset that skips a weight bank row past the image
  leaves that row with its power-up content, which, if random, reads as
  uncorrectable in about three cases out of four. No load writes the row, so
  every scrub pass flags it and disarms the block until the host writes the
  row over the bank port, which it can do only while the bank is inactive.
  Found by reading, not tested.
- With a correctable error already in a word, a flip of the decoder's output
  register (``data_q`` of every decoder with an output register, in the weight
  banks, the rings of layers 1 and up and the post-mortem memories) in the
  cycle after the decode of a corrected scrub word is encoded into the
  write-back buffer, and the write-back then stores a wrong bit with valid
  check bits. In a memory built from more than one macro row, a flip of the
  row select in ``gq_ram_sp`` makes one read return the same word
  of another macro row, a valid code word. A load then takes one wrong row,
  and a scrub read writes back that other word only if it has a correctable
  error. The writes take two faults. Found by reading.
- The bank select of the weight load (``ws_ld_bank_q`` in ``gq_wstore``) and
  the read flags of the history rings (``hs_rd_s1``, ``hs_sched_s1`` and
  ``hs_sched_s2`` in ``gq_hist_ring``, ``sched_s1`` in ``gq_hist_ring0``) are
  single. A flip loads one layer from the other bank, whose image no digest
  may have checked, or zeroes a history tap or ORs a scrubbed word into it.
  The rows for the load path and for ``gq_hist`` in "Single upsets" name
  them with this outcome. Found by reading.
- The weight store's load-busy flag (``ws_ld_q``) is single. A flip delays
  the next weight load by up to 127 cycles, and an evaluation waiting behind
  it can raise a deadline miss, which disarms. Found by reading.
- The trip edge detector of the trip FIFO (``tf_trip_d1``) is single. A flip
  of a set latch's bit pushes a record with no latch edge, adds one to
  ``TRIP_COUNT``, sets ``IRQ_STATUS.TRIP`` and can start a post-mortem
  capture. A flip in the trip cycle loses a real record. This affects
  reporting only, as the "Single upsets" table states. Shown with a
  unit-level probe, not in the suite.
- A stream faster than 2 MS/s that keeps the evaluations back to back puts
  the loads of four or more evaluations into one scrub pass of a weight
  bank. A controller does this when it sends the windows that it held back
  in a pause of the whole stream while ``SKEW_LIMIT`` is raised above the
  pause, one evaluation length apart, so that no fault follows and the block
  stays armed. A double-bit error past the image can then be flagged after
  the tick, by up to 101 cycles (a pass of 1,433 cycles in ``c5_32_5`` and
  1,398 in ``c4_32_4``, design review row 67). Errors in the image rows are
  flagged by the loads, so no weight is read unchecked. Found by the cycle
  model and probe runs, not in the suite.

Stream and ingest
-----------------

- A ``CAV_EN`` write that enables a cavity again while an evaluation
  triggered before it is queued or running, with a valid window from before
  the disable, lets that evaluation count toward the refill once. The Refill
  section restarts the count at the enable, and unlike a fault or a ``NORM``
  or ``CAL`` write the enable is not a break, so the evaluation adds one when
  it ends. ``cav_reenable`` places the enable 100 and 227 cycles after the
  trigger of a running evaluation, and the block reads 1 at its end, as
  specified. With the enable before the cavity's next sample 0 the count
  then stays one above the windows taken since the enable (2 and 3 after the
  next two evaluations), so by the Swap rule a swap can arm after ``RF`` - 1
  of them. An enable while the evaluation waits in the sequencer's queue is
  not placed.
- A window zeroed by a ``NORM`` or ``CAL`` write after its trigger reference
  cycle keeps its valid bit in the tick record, so a record can show a valid
  window with zero features.
- The backstop condition takes a sample's result one cycle before a hit sets
  the latch (at the edges that end cycles ``a + 24`` and ``a + 25`` after
  the acceptance in cycle ``a``), as measured at the ports in the default,
  small and large builds. A clear in cycle ``a + 25`` after a hitting sample
  is therefore refused by the condition, so the rule that a trip in the cycle
  of a clear keeps the latch set never decides a backstop case. Whether the
  condition of a hit rises at ``a + 24`` or ``a + 25`` cannot be told apart
  at the ports except through the backstop bits of a tick record, which the
  model leaves out of its comparison.
- No test places a cavity disable and enable, or a ``BS_*`` write, while a
  sample is on its way to the backstop. The tests keep such writes at least
  56 cycles after a sample.
- A ``CLEAR_MASK`` of 0xFF also clears the latches of disabled cavities,
  which have no condition. A later ``CAV_EN`` write then lets those permits
  toggle before the backstop has seen a sample of theirs. The block follows
  the specification here.
- A protected register write in the cycle in which a swap takes effect lets
  the swap record a digest of the old register values. The flag stays clear,
  so the block is safe, but ``CRC_RESULT`` does not describe the registers.
- A ``SKEW_LIMIT`` above about 1,400 cycles lets a stall behind an open window
  whose cavity stopped reach the stall bound, which then treats it as a stale
  stream. This is fail-safe.
- The stall bound has no cavity to fault when no cavity is enabled. It then
  recovers the buffers with no fault and no disarm, as specified.
- The first evaluation after reset starts only when the weight load that
  follows the init pass ends (cycle 599 in the default build, 1,111 in the
  large). A stream faster than 2 MS/s right after reset can therefore
  trigger an evaluation that misses ``DEADLINE`` (reference cycles up to 352
  in the default build and up to 1,058 in the large). In the large build the
  last decision of a trigger with reference cycle 1,027 to 1,042 comes 801
  or more cycles after it, past the 800-cycle target. The block cannot be
  armed then, because the refill needs ``RF`` evaluations, so no permit
  depends on these decisions. At 2 MS/s the first closing sample comes at
  about cycle 1,166. This was found by probe runs and no test of the suite
  places such a trigger.
- One flipped bit of the sequence number of a closing beat 0 in the input
  slice can make the beat wait for a buffer that another window holds. The
  stream then stalls until the open window's skew limit, and every cavity
  behind the beat faults stale (seven in a probe run, with a 262-cycle
  stall). This is fail-safe and is stated in "Single upsets", but one
  data upset disarms the block and zeroes a window of several cavities. The
  sequence number is not voted.
- A beat 0 whose cavity index is ``N_CAV`` or more in a build whose
  cavity count is not a power of two indexes past the per-cavity vectors in
  ``gq_ingest``, so four single sample flags take X in simulation. The bad
  beat commits nothing, so the netlist is unaffected. Found by reading.
- A pause of two windows is longer than the completion limit at the reset
  ``SKEW_LIMIT`` (1,332 + 192 cycles), so every cavity faults stale, as the
  specification requires. ``burst_catchup`` therefore raises ``SKEW_LIMIT``
  to 2,000 before its pause. Its three windows cause no stall, which
  ``stale_stall`` and ``stream_overrun`` exercise instead.
- A cavity whose source runs 4,096 to 8,191 windows off the others counts as
  ahead by the modular window compare, so its closing sample opens a new
  window. The healthy cavities take order faults for as long as that source
  runs.
- ``s_axis_tready`` is the AND of the reset synchronizer's port copy and the
  vote of the three copies of the slice's full flag, so it comes from flops
  through two gate levels rather than from a single flop.
- The input slice's beat words, the sequence number and probe data of beat 0
  and the sample outputs have no reset. They are data registers, written
  before they are read.
- The history unit's flush strobe ``sq_flush`` is combinational from the
  recovery pulse into the feature mux and the release vote. It was timed only
  inside the units laid out alone.

Checkers and proofs
-------------------

- The proofs hold at the wrapper sizes only (2 cavities, and 16 channels and
  4 layers for the sequencer). The decision bound of the default and large
  builds is measured by the top-level tests, not proved.
- The decision bound of ``gq_seq_fv_chk`` (``a_decision_bound``, 784 cycles
  for triggers taken after ``INIT_DONE``, as proved) does not count the
  cycles an evaluation waited for the sequencer. In the default build an
  evaluation that waits behind another can legally exceed it (104 decisions
  in ``default.stream_overrun``). The specification gives no figure from the
  start of an evaluation to its decisions, so no bound that also counts the
  waited cycles is asserted.
- ``gq_vote_chk`` checks the voter at its ports. The ``vote`` proof's
  comparison of the whole path with a fault-free copy is not one assertion in
  simulation, and follows from ``gq_vote_chk`` and ``gq_decide_chk``
  together.
- ``gq_vote_chk`` takes its clock from the sibling instance ``u_decide0`` by
  an upward name, because the voter has no clock.
- ``gq_trip_fifo_chk`` keeps a reference queue that it fills from the Trip
  records section of the specification, and asserts that the FIFO count
  equals the queue size and that the oldest record equals the queue head.
  It builds its records from the ports of ``gq_trip_fifo``, so a wrong cause,
  score, digest or time at those ports is left to the top-level record
  reads. It has no cavity enable and relies on the decision
  copies never to set the latch of a disabled cavity.
- The order and content of trip records are asserted in simulation only. No
  proof covers the trip FIFO.
- ``default.seu_voted`` reaches a single copy lacking a held trip (the
  masking case) in only 2 cycles, because its decision-copy upsets are drawn
  at random times.
- The ``seq`` proof takes single-copy upsets of the deadline timers, but
  loses decisions and queue entries only as two upset copies of the decision
  strobe or of an entry's valid bit would. Its ``prove`` task never loses
  entry 0 alone while entry 1 waits.
- After such a loss entry 1 waits for the next trigger and starts after it,
  out of arrival order. It can then raise a miss that the loss caused, which
  the Latency section of the specification rules out. With no later trigger
  it never starts. ``make formal-seq-loss0``, outside CI, reaches a cover of
  entry 1 still waiting 176 cycles after the loss with the sequencer idle.
  This needs two upset copies, which the single-upset targets do not cover.
- The ``seq`` proof's ``cover_loss`` task does not check the properties along
  its traces, because sby's ``cover_assert`` option made it about three times
  slower.
- A trigger that meets the full queue is sent only by the ``deadline`` unit
  test and taken only by the ``seq`` proof. The ``overrun`` scoreboard and the
  ``a_trigger_kept`` assertion of ``gq_seq_chk`` assume the stall of the
  Trigger section and fail on one.
- The branch for a trigger that finds all three deadline timers busy is
  reached only by an upset and stays uncovered, because a trigger that meets
  the full queue takes the full-queue branch first.
- The sequencer's saturating age and latency counters saturate only while no
  trigger waits, and their value is then discarded, so no test can see the
  saturation.
- The flush is proved only at the ``seq`` proof's size (2 cavities, 16
  channels, 4 layers). The history unit's use of the flush mark is checked by
  the ``hist`` unit test, not proved.
- The schedule checkers follow a withheld decision, a lost trigger and a pass
  flip only when the testbench reports them. From a reported pass flip to the
  end of that evaluation they excuse the datapath's tags and constant halves,
  and only the check of the tag check itself stays on. A lost trigger is
  modelled with one trigger waiting.
- ``seu_voted`` turns assertions off for its two-copy control at the end of
  the test.

Reference model and testbench
-----------------------------

- The reference model gives ``s_axis_tready`` for every beat from the
  specification's stall rule, and a monitor holds the pin against it in every
  cycle of every top-level test. The specification bounds the read of a window
  buffer at 64 cycles after the start of its evaluation, which the ports do
  not show. The monitor therefore checks only that the read ends by latency
  ``DEADLINE`` + 64 of the reading evaluation.
- The ready monitor checks no read bound for an evaluation that raised a
  deadline miss or that a miss read back later may belong to
  (``stream_overrun``, ``burst_catchup``, ``disarm_causes``).
- A buffer released late is seen only where a closing beat 0 of its parity
  comes before that bound, which never happens at 2 MS/s.
- Only ``stall_skew`` presents a beat that must wait before the holding
  window triggers. The waiting beat comes from an enabled cavity only in
  ``stall_partial``, where it is a synchronized cavity's own close of the
  open window, and in ``small.stall_stuck``, where it is the closing sample
  of the build's one cavity, numbered for the window after next. In the
  other stall tests it comes from a disabled cavity or a misframed packet.
- The ``overrun`` unit test checks the pin against its own stream reference,
  which was written alongside the RTL and is not independent of it.
- Where a waiting beat's read may end while the slice has room behind it, the
  port does not show when the beat left the slice. The model keeps it waiting
  until the port decides, so the idle and completion timers of such a stream
  could fire later in the model than in the block. Only the well-formed case
  of ``stall_misframe`` has such a beat, and no timer is near its limit there.
- At the stall bound the model takes every evaluation to have started at
  latency 39 on a free network. A flushed evaluation that waited could keep
  features in the model that the block zeroes. The flushed evaluations of
  ``stall_stuck`` and ``stall_partial`` start on a free network.
- ``stall_partial`` reaches the stall bound while an evaluation is part way
  through its read, with the read of cavity 4 due two cycles after the bound
  cycle, in it and one cycle after it. The evaluation always starts on a free
  network. The scores of the steady record hardly move with one window's
  features (the flush changed no score of the flushed evaluation in two of
  the three stalls and two in the third), so the flush is checked in the
  drained tick records.
  After a freeze the test finds the records by the slot that ``PM_STATUS``
  gives at the unfreeze.
- From the trigger of the flushed evaluation of ``stall_partial`` up to the
  bound cycle the model leaves its read free to end, so the ready monitor
  alone would accept a release there. The test checks that the waiting beat
  left the slice in the cycle after the bound cycle.
- The specification fixes the release of an evaluation that starts on a free
  network, but the model leaves every read free to end up to latency
  ``DEADLINE`` + 64 and learns its end from ``s_axis_tready``. A block that
  released late within that bound passes the ready monitor.
- A testbench that holds the model behind the port (``model_lag`` in the
  ``edges`` tests) gets ``s_axis_tready`` predicted with every unprocessed
  beat leaving the slice, or either value where the stall rule could stop one.
- The model reports a swap inside the access phase of a bank port write to its
  target, or within two edges after it, through ``gqm_error``, so the
  scoreboard prints it as a model misuse rather than a register mismatch.
- ``SAT_CAV`` is not compared for 33 cycles after a closing sample with
  saturations, because the model takes the count back when a write zeroes
  the window.
- The model leaves ``PM_STATUS``, ``DMA_STATUS``, ``MISSED_CAPTURE``,
  ``MAX_LATENCY`` and ``IRQ_STATUS`` bits 2, 7, 8 and 9 out of its general
  register check, so the cycle in which they change is checked only where a
  test reads them itself.
- A ``NORM`` or ``CAL`` write that zeroes a window already used by a later
  evaluation, or two windows of one cavity (both possible only with windows
  less than 33 cycles apart), is not modelled. The model reports the first
  case as an error. In the second it keeps only the latest closing sample of
  the cavity and zeroes only the later window, with no error. No test places
  either write.
- The model does not check that a protected or ``SWAP`` write one or two
  cycles before a boundary holds the swap.
- The arming swap of ``norm_queued`` tells a wrongly counted evaluation apart
  only if both written cavities have one. The ``REFILL`` reads are the
  per-cavity check.
- ``norm_queued``, ``bank_swap_order``, ``init_done`` and ``stall_stuck`` run
  on the default and small builds only, and ``cav_reenable`` and
  ``stall_partial`` on the default build only.
- ``small.stall_stuck`` makes two of the three stalls. With one cavity no
  disabled cavity is left, so the staller is that cavity's own closing sample
  of the stalled window. That window then never opens, and no skew
  declaration can trigger it before the bound. The flush of an evaluation
  triggered before the bound is therefore seen in the default build only.
- In ``small.norm_queued`` the ``NORM`` and ``CAL`` writes both go to cavity
  0, so each placement runs twice with one write, and no run has two written
  cavities for the arming swap to tell apart. The queued window is triggered
  about 60 cycles before the evaluation ahead of it ends, not about 100,
  because an evaluation of that build ends 117 cycles after its trigger
  (``make test-small.norm_queued``).
- The stall tests take the trigger reference cycle from the drained tick
  records and assume a fixed distance from it to the end of a plain
  evaluation.
- ``dma_status_edge`` takes the finish of a drain from the first read of
  ``DONE`` or ``ERROR`` and checks busy, ``STATUS``, ``PM_STATUS`` and
  ``irq`` against it, and the ``pm`` unit tests check only that it comes
  after the last response. Neither checks it against the edge that the Drain
  section gives, so a block that finished later with every bit delayed alike
  would pass both. The block shows the outcome from the third cycle after
  that of the last response, which is that edge (``make
  test-default.dma_status_edge``, ``outcome first read`` line).
- The top-level tests take the edge of an uncorrectable error as two cycles
  before ``irq`` rises, because the specification does not place the failing
  read. A block that delayed the registers and ``irq`` alike would therefore
  pass. ``edges`` does this in its own code, and the other tests through the
  environment's watch.
- From the first planted double-bit error, the model's armed flag is compared
  in every cycle with the block's, except in the last two cycles of a test.
  The block has no port for the flag, so it is read through the upset agent's
  hooks on its three copies.
- In ``dbe_postmortem`` the block is never armed and no counter read falls
  within two cycles of an error, so a report two cycles late would pass
  there.
- While a swap is pending (in ``dbe_bank``), ``irq`` is left to the swap and
  the counter is read instead. An error is then placed at the latest edge the
  reads allow, up to three cycles after the block's. The block is disarmed
  then.
- In ``dbe_bank_loading`` a swap is pending while the error is planted, and
  ``IRQ_ENABLE`` holds both ``SWAP`` and ``ECC_UNCORR``. The first rise of
  ``irq`` after the planting is taken as the error, and the ``IRQ_STATUS``
  read that follows must show ``SWAP`` clear. If no rise comes before the end
  of the load, the test leaves ``irq`` to the swap and reads the counter
  instead, so the error is then placed at the latest edge the reads allow.
- Two errors of one memory class before the clear of
  ``IRQ_STATUS.ECC_UNCORR`` completes show as one rise of ``irq``, so the
  second would not be reported and the next counter read would fail. None
  occurred in the runs.
- ``seu_tags`` and ``deadline_lost_decision`` report a schedule error in the
  cycle in which they see ``irq``, and ``seu_tags`` only after reading the
  refill counts. The model therefore changes ``SCHED_ERR``, ``IRQ_STATUS``
  bit 3, ``DISARM_CAUSE.ECC`` and the armed flag three or more edges after
  the block does. The ``REFILL`` reads by which ``seu_tags`` finds the named
  cavity are not compared with the model, which has not seen the restart
  yet. The test compares them with the counts the model gave before the flip.
- ``expect_model`` in the control tests, and ``model_value`` and the swap
  checks of ``swap_edge_event`` in the review tests, ask the model for a
  register in the current cycle. This moves the model ahead of the
  scoreboard, so an event reported afterwards for an earlier cycle would be
  refused as a misuse.
- The ``edges`` tests place the edge of a schedule error, like that of an
  uncorrectable error, two cycles before ``irq`` rises, because the
  specification does not place the failing cycle of an upset tag. A swap's
  edge is placed from the distance of the swap before it.
- A protected write cannot be read next to its edge, because the write holds
  the APB port in the cycle before its edge and in the cycle of it.
- The specification does not give the edge at which a ring error restarts
  its owner's refill count. The model restarts it at the edge of the error
  as reported and takes each evaluation's refill step at its end. An error
  reported within a few cycles of the end of an evaluation can therefore be
  ordered against that step differently in the model and in the block, and
  ``REFILL`` of an enabled owner would then differ by one until the count is
  full. ``edges_ecc`` plants ring errors in a disabled cavity's words, or in
  the small build refills after each one.
- The scoreboard checks the reads of a cycle before a swap of that cycle, so
  a read in the first cycle after a swap's edge would see the state before
  the swap. Only ``edges_swap`` reports a swap early enough for such reads.
- A ring word of no cavity (word 1 of a layer-0 memory in a one-cavity build)
  is read again by the scrubber before ``irq`` rises and counts twice, so its
  edge is not tested.
- The ``edges`` tests run on the default and small builds only.

RTL, by reading
---------------

- The layer-0 ring words that hold no cavity exist in every build whose
  cavity count is not a power of two (c3, c5, c6, c7), where the
  specification names only word 1 of the one-cavity build. The block treats
  them by the general rule.
- In the weight store, post-mortem and DMA some port widths are bare
  numbers, ``BEAT_W_LOG2`` in ``gq_dma`` is the beat index within a burst
  rather than a logarithm, ``hs`` (host) in ``gq_wstore`` and ``rg`` (ring) in
  ``gq_hist`` clash with other units' prefixes, the signals in the generate
  block of ``gq_hist_ring0`` have no unit prefix, and the read-queue depth of
  4 is set separately in ``gq_dma``, ``gq_pm`` and the checker.
- ``init_done`` cannot tell the pass of the weight banks from that of the
  post-mortem memories, because both take 512 cycles in every build. In the
  default build the history pass takes 512 cycles too. In the small build it
  takes 16, so ``small.init_done`` fails a block whose ``STATUS.INIT_DONE``
  waits for the history pass alone, but a block that ignored the history
  pass would pass both builds.
- A few widths in ``gq_top`` are bare numbers (the 32-bit register
  words, the 64-bit ports, ``fe_sat_cnt``, ``pm_rd_word``, ``pm_header`` and
  ``permit_sum``), and ``gq_pm`` and ``gq_regs`` define the trip-record and
  count widths locally.
- Instance names inside ``gq_arm`` (such as ``u_prev_bank``) and some unit
  ports keep their abbreviations, because the upset agent and the tests reach
  them by name.
- Two testbench tasks (``tb_preset`` in ``gq_regs_cnt``, ``tb_upset`` in
  ``gq_tmr_copy``) sit in the RTL, inside ``ifndef SYNTHESIS``.
- ``gq_ingest`` and ``gq_seq`` have bare widths for their two- and
  three-bit states and buffer vectors and for the field counts of some voted
  groups, short names without the unit prefix for combinational terms
  (``stall``, ``commit``, ``first``), abbreviations (``smp``, ``flt``,
  ``b0``) and voted outputs without a stage suffix (``ing_trig``,
  ``sq_init_done``, ``sq_dec_vld``).
- ``ing_smp_cav`` in ``gq_ingest`` has no reset. It is qualified by its valid
  bit.
- ``bs_hit`` and ``bs_level`` in ``gq_backstop`` and ``pmt_cav`` and
  ``pmt_sum`` in ``gq_permit`` are flops without a stage suffix, and
  ``tf_trip_d1`` uses ``_d1`` for a delayed copy where other units use ``_d``
  for next state. The walk signals keep the abbreviation ``wk``.
- The field positions of a trip record and its 32-bit words are given again
  in ``gq_trip_fifo`` and in its checker, because the include files name only
  the record width.
- ``gq_top`` forms the stream disarm event again from the three fault vectors,
  where ``ing_flt_cav`` already holds their OR.

Tools
-----

- The include files in ``rtl/include`` turn the formatter off to keep their
  tables aligned, and ``dv/top/gq_upset_agent.sv`` turns it off for one
  hierarchical path that does not fit on a line.
- The top-level builds run with Verilator's data-flow optimizer off
  (``-fno-dfg``), because its one-hot tables for the SECDED syndromes made
  g++ 12 take about 4 GB and over half a minute for each of two files of the
  small build. Without the optimizer the trip FIFO's rank chain
  (``tf_rise_rank`` in ``gq_trip_fifo``) is reported as a combinational loop
  (UNOPTFLAT), which ``dv/top/top.vlt`` waives for the simulation builds
  only. ``make lint`` and the unit and mutant builds keep the optimizer.
