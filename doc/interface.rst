Greenlet-QDS interface specification
====================================

Greenlet-QDS watches up to eight superconducting cavities and drops a
triple-voted toggling permit when a quench precursor shows up. It takes the
LLRF controller's probe, forward and reflected I/Q on an AXI4-Stream, turns
every window of eight samples into eight INT8 features per cavity, runs a
dilated temporal convolution network over the feature history, and compares
each cavity's score against thresholds with persistence. A classical backstop
compares every sample against thresholds. An arm monitor decides whether the
network may trip at all.

This document is what the block shows at its ports and registers. The
reference model and the top-level tests are written from it alone. Where it
gives a rule, the rule is exact. Where it says the order of two events is
free, a test must accept either outcome.

Build parameters
----------------

The block is built for one set of parameters, given to ``gq_top``.

============  =======  ===========  ==============================================
parameter     default  allowed      meaning
============  =======  ===========  ==============================================
``N_CAV``     8        1 to 8       cavities
``N_CH``      32       16, 32       channels of every hidden layer
``N_LAYERS``  6        4 to 8       convolution layers, layer l has dilation 2^l
============  =======  ===========  ==============================================

Ten builds ship with file lists: default (8, 32, 6), small (1, 16, 4),
large (8, 32, 8) and seven named by their cavities, channels and layers
(c3_16_8, c5_32_5, c2_16_7, c8_16_6, c4_32_4, c6_16_5 and c7_32_7). The
receptive field is ``RF = 2^(N_LAYERS+1) - 1`` evaluations (127 for six
layers). ``N_LANE = 256 / N_CH`` is the number of inputs each MAC row takes
per cycle.

Ports
-----

Everything runs on one clock. Every input is sampled at the rising edge of
``clk`` and every output changes only after it.

Clock, reset and timing
~~~~~~~~~~~~~~~~~~~~~~~

=============  =====  =====  ==========================================================
port           dir    width  description
=============  =====  =====  ==========================================================
``clk``        in     1      333 MHz clock, 3.0 ns period
``rst_n``      in     1      asynchronous reset, active low, release synchronized inside
``tm_time``    in     64     machine timestamp, qualified by ``tm_tick``
``tm_tick``    in     1      one-cycle tick strobe from the timing receiver, every 1,332 cycles
=============  =====  =====  ==========================================================

LLRF stream (AXI4-Stream slave)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=================  =====  =====  ===========================================
port               dir    width  description
=================  =====  =====  ===========================================
``s_axis_tvalid``  in     1      beat valid
``s_axis_tready``  out    1      beat accepted when valid and ready are both 1
``s_axis_tdata``   in     64     beat data
``s_axis_tlast``   in     1      second beat of a sample
=================  =====  =====  ===========================================

Configuration (APB4 slave)
~~~~~~~~~~~~~~~~~~~~~~~~~~

=============  =====  =====  ==================================================
port           dir    width  description
=============  =====  =====  ==================================================
``psel``       in     1      select
``penable``    in     1      access phase
``pwrite``     in     1      write
``paddr``      in     12     byte address, bits 1:0 ignored
``pwdata``     in     32     write data
``pstrb``      in     4      write strobes, must be all ones for a write
``pprot``      in     3      ignored
``prdata``     out    32     read data, valid in the completing cycle
``pready``     out    1      transfer completes when ``psel``, ``penable`` and ``pready`` are 1
``pslverr``    out    1      error, valid in the completing cycle
=============  =====  =====  ==================================================

Post-mortem write master (AXI4, write channels only)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==================  =====  =====  ====================================================
port                dir    width  description
==================  =====  =====  ====================================================
``m_axi_awid``      out    4      always 0
``m_axi_awaddr``    out    64     burst address, 128-byte aligned
``m_axi_awlen``     out    8      beats minus one, always 15
``m_axi_awsize``    out    3      always 3 (eight bytes)
``m_axi_awburst``   out    2      always 1 (INCR)
``m_axi_awcache``   out    4      always 0
``m_axi_awprot``    out    3      always 0
``m_axi_awvalid``   out    1
``m_axi_awready``   in     1
``m_axi_wdata``     out    64
``m_axi_wstrb``     out    8      always all ones
``m_axi_wlast``     out    1      last beat of a burst
``m_axi_wvalid``    out    1
``m_axi_wready``    in     1
``m_axi_bid``       in     4      ignored
``m_axi_bresp``     in     2      OKAY (0) or EXOKAY (1) is success, SLVERR and DECERR fail
``m_axi_bvalid``    in     1
``m_axi_bready``    out    1
==================  =====  =====  ====================================================

Every burst is INCR with 16 beats of 8 bytes, so it is 128 bytes long and
128-byte aligned and never crosses a 4 KB boundary. At most four bursts are
outstanding (address accepted, response not yet received). Write data of a
burst may be presented before its address is accepted. Write data are
presented in address order.

Interlock outputs
~~~~~~~~~~~~~~~~~

==============  =====  =======  ======================================================
port            dir    width    description
==============  =====  =======  ======================================================
``permit0``     out    N_CAV    copy 0 of every cavity's toggling permit
``permit1``     out    N_CAV    copy 1
``permit2``     out    N_CAV    copy 2
``permit_sum``  out    3        copies 0, 1 and 2 of the module summary permit
``irq``         out    1        level interrupt, active high
==============  =====  =======  ======================================================

Clock and reset
---------------

``rst_n`` asserts asynchronously. Its release is synchronized by three flops,
so the block leaves reset at the third rising edge of ``clk`` that samples
``rst_n`` high. We call the cycle that follows that edge the first cycle after
reset. While the block is in reset:

* ``s_axis_tready``, ``pready``, ``pslverr``, ``m_axi_awvalid``,
  ``m_axi_wvalid``, ``m_axi_bready``, every permit and ``irq`` are 0, and
  ``prdata`` is 0. No port accepts a transfer.
* Every register takes its reset value, every trip latch is set, the armed
  flag is clear and the disarm cause register holds the reset cause.

In the first cycle after reset ``s_axis_tready`` is 1 and the APB slave
completes accesses with no wait state, so a beat or an APB access presented
in that cycle is transferred at the next edge. An access whose setup phase
falls in reset gets one wait state and completes in the second cycle after
reset. Register reads return reset values.

After reset every SRAM is written once with zero data and valid check bits,
one word per cycle from the first cycle after reset (the init pass). The pass
of a weight bank or of a post-mortem memory takes 512 cycles, and that of the
history rings takes as many cycles as the largest ring memory has words,
``min(N_CAV * 2^N_LAYERS, 1024)``. Counting the first cycle after reset as
cycle 1, ``STATUS.INIT_DONE`` reads 1 from cycle ``P + 2``, where ``P`` is the
longest of these passes (cycle 514 in the default build, 1,026 in the large
build), and it stays 1 until the next reset. During the pass the stream is
accepted and windows are tracked. A bank port command waits, with ``pready``
low, until the pass of the banks has finished. When the pass ends, the
sequencer loads the weights of the first layers, as it does after every
evaluation. A trigger that arrives before this load has ended is held, and its
evaluation starts in cycle ``P + 87`` in the builds with 32 channels and
``P + 43`` in those with 16 channels. The cycle of every shipped build is in
the table under Latency. The history rings and post-mortem memories read as
zero until written, so the first evaluations after reset see zero history.

The block has one reset domain. There is no partial reset. The AXI write
slave must be reset with ``rst_n``, because a reset in mid-drain abandons the
drain's bursts and the block never takes a late response.

Stream format
-------------

A cavity sample is a packet of two beats. Signals are 16-bit two's
complement.

====  =====  ================
beat  bits   field
====  =====  ================
0     63:48  sequence number
0     47:40  cavity index
0     39:32  reserved
0     31:16  probe I
0     15:0   probe Q
1     63:48  forward I
1     47:32  forward Q
1     31:16  reflected I
1     15:0   reflected Q
====  =====  ================

``TLAST`` is 0 on beat 0 and 1 on beat 1. Reserved bits are ignored. Samples
taken at the same instant carry the same 16-bit sequence number for every
cavity, and the number wraps from 65535 to 0.

Input slice
~~~~~~~~~~~

Beats enter through a two-entry register slice, which hands them on to the
stream checks in arrival order and unchanged. ``s_axis_tready`` is driven from
flops and has no combinational path from any ``s_axis_*`` input. The slice is
empty in the first cycle after reset and is emptied by reset, so a beat held in
it when reset asserts is lost.

Let ``n`` be the number of beats the slice holds in a cycle. In every cycle out
of reset, ``s_axis_tready`` is 1 exactly when ``n`` is 0 or 1. The number in
the next cycle is ``n + a - t``, where ``a`` is 1 when a beat is transferred at
the port in the cycle (``s_axis_tvalid`` and ``s_axis_tready`` both 1) and
``t`` is 1 when the beat at the slice output is taken. The beat at the slice
output is the oldest beat held. It is taken in every cycle in which ``n`` is
at least 1, unless it waits under the stall rule (see Trigger).

Everywhere else in this document, a beat is accepted in the cycle in which it
is taken from the slice, and the stream checks, timers, stall cycles and
trigger reference cycles count from that cycle. A sample counts as accepted in
the cycle in which its beat 1 is taken. A beat transferred at the port in
cycle ``k`` that does not wait is therefore accepted in cycle ``k + 1``.

Windows
~~~~~~~

A window is the eight samples of one cavity whose sequence numbers share bits
15:3. The window number is ``seq[15:3]``. The sample with ``seq[2:0] = 0``
opens a window and the sample with ``seq[2:0] = 7`` closes it.

Each enabled cavity is either synchronized or waiting. After reset, after it
is enabled, and after a fault it waits. A waiting cavity synchronizes on its
next correctly framed sample with ``seq[2:0] = 0``, which opens a window.
Every later sample must carry the previous sample's number plus one.

A window is complete when its cavity accepted all eight samples in order while
synchronized. It is valid when, in addition, from the acceptance of its
sample 0 up to and including the trigger reference cycle, no write to
``CAV_EN`` that enables the cavity and no write to its normalization or
calibration registers completed, and the cavity had no gap, order or stale
fault (see Trigger and Refill). Features of a window that is not valid are replaced by zero in the
evaluation, and the evaluation does not count toward the cavity's refill.

Checks
~~~~~~

The checks run per cavity on every correctly framed sample of an enabled
cavity.

* Framing (module). A beat 0 with ``TLAST`` set, a beat 1 with ``TLAST``
  clear, or a cavity index of ``N_CAV`` or more is a framing fault. The beat
  or packet is dropped. After a beat 0 with ``TLAST`` set the next beat is
  taken as beat 0. After a beat 1 without ``TLAST`` beats are dropped up to and
  including the next beat with ``TLAST`` set. The fault belongs to the beat
  that shows it, which for a cavity index out of range is beat 0. Its beat 1
  is then dropped, with a second fault only if it lacks ``TLAST``. The fault cannot be tied to a
  cavity, so it sets ``MODULE_FAULT.FRAME``.
* Gap. A synchronized cavity's sample whose number is ahead of the expected
  one by 1 to 32767.
* Order. A synchronized cavity's sample whose number repeats or is behind the
  expected one (ahead by 32768 to 65535 counts as behind). A synchronized
  cavity's closing sample is an order fault too when a window is open (see
  Trigger) and the sample closes another window, or when no window is open
  and the sample closes a window that has already triggered. A window has
  already triggered when it is the last triggered window or one of the 4,095
  windows before it, with window numbers counted modulo 8192. For example,
  with window 2 the last triggered, windows 4,099 to 8,191 and 0 to 2 have
  triggered, and a closing sample of window 4,098 opens that window.
* Stale. A synchronized cavity that accepts no sample for ``STALE_LIMIT``
  cycles between opening and closing a window (the idle timer), or completes
  no window within ``1332 + SKEW_LIMIT`` cycles of its last completed window
  or of its synchronization (the completion timer), or has not closed the
  open window ``SKEW_LIMIT`` cycles after the first cavity closed it (the skew
  timer). How the timers count through a stall, and the exact cycle of the
  declaration, are given under Trigger.

The block forgets the last triggered window at reset and at the end of every
cycle in which no enabled cavity is synchronized, unless a window triggers in
that cycle. While it is forgotten no window counts as triggered. So before the
first trigger after reset, and after an outage in which every cavity went
stale or was disabled, a closing sample with no window open always opens its
window. A closing sample sees the open window as it stood at the start of its
cycle. A window that a stale declaration releases in the same cycle therefore
still counts as open for it.

A gap, order or stale fault sets the cavity's sticky ``FAULT_CAUSE`` bit,
increments the cause counter and the cavity's ``FAULT_CAV`` counter, sets
``IRQ_STATUS.STREAM``, disarms the block (cause ``STREAM``), and makes the
cavity wait. The sample that revealed a gap or order fault is not used to
synchronize, even if its ``seq[2:0]`` is 0. A waiting cavity raises no
further fault until it synchronizes again, except at the stall bound (see
Stall bound). Several cavities can fault in one cycle, and each counts.

Samples of a disabled cavity are dropped with no check and no fault.
``DROPPED`` counts each at the edge that ends the cycle after the one in which
the sample was accepted.

Every correctly framed sample of an enabled cavity, including samples of a
waiting cavity and the sample that revealed a fault, goes to the backstop.
Only samples of complete windows go to the decimator.

Trigger
~~~~~~~

The network runs once per window. When a synchronized cavity closes window
``w``, no window is open and ``w`` has not already triggered (see Checks),
``w`` becomes the open window and the skew timer starts. The trigger for the open window comes in the cycle in which no
enabled cavity is still expected to close it, where a cavity is expected while
it is synchronized and the sequence number it expects next lies in the open
window. A cavity that reaches the skew
limit is declared stale at that moment and stops being expected.

The trigger reference cycle is the cycle in which the last closing sample was
accepted, the cycle of the stale declaration that released the trigger, or the
cycle in which the sample that revealed a gap or order fault of the last
expected cavity was accepted. When
a ``CAV_EN`` write disables the last cavity still expected, the reference cycle
is the cycle after the write completes, the first in which the new enables are
in effect. Latency figures count from the reference cycle, in which the
latency is 0. The trigger is also issued when no cavity
completed the window validly, and all cavities then evaluate zero features.

The beat at the slice output is taken in every cycle, with one exception.
The block keeps two window buffers, one for windows with an even number and
one for odd numbers. A window's buffer is held from the acceptance of the
closing sample that makes it the open window until the network has read the
window's features, which happens within 64 cycles of the start of its
evaluation. A beat at the slice output that would be taken as beat 0 (see
Checks) and whose sequence number has ``seq[2:0] = 7`` waits in the slice
while the buffer of its window number's parity is held by a different window.
The rule looks only at that beat and at the buffers as they stand at the start
of the cycle. It applies to every such beat, whatever its ``TLAST``, cavity
index, enable and synchronization, and whatever the window numbers of the
held windows, so a beat 0 with ``TLAST`` set can wait and raises its framing
fault when it is accepted. A beat taken as beat 1 never waits, and neither
does a beat dropped after a beat 1 without ``TLAST``. For example, with
windows 10 and 11 held, the closing beat 0 of window 14 waits until window 10
is released. A buffer is free from the cycle after the cycle of its release,
so a beat waiting for it is taken in that cycle. While a beat waits the slice
fills, and ``s_axis_tready`` falls once it holds two beats. A controller that
keeps to the 2 MS/s rate never sees this.

Each release of the network frees the buffer of the oldest window that has
triggered and has not been freed, so releases free the buffers in trigger
order. A release that is lost (it takes two upset copies) leaves every later
buffer held for one evaluation more, until the stall bound or a reset clears
the buffers. At the 2 MS/s rate this causes no stall.

We call a cycle in which the slice holds a beat and the beat at its output
waits a stall cycle. The idle and completion timers do not advance in a stall
cycle and hold their value, while the skew timer advances in every cycle. A timer counts the cycles after its start event (the
acceptance of the sample named in the Stale check) in which it advances. The
cavity is declared stale in the first of these cycles in which the count is
at or above the limit in effect and the cavity accepts no sample. A limit of
L is therefore reached in the L-th advancing cycle after the start event (a
limit of 0 acts as 1), and no idle or completion declaration falls in a stall
cycle. A sample accepted in the limit cycle takes effect first, and the check
is made again in the timer's next advancing cycle. A new ``STALE_LIMIT`` or
``SKEW_LIMIT`` is in effect for every timer from the cycle after its write
completes, so a timer that is already at or above its new limit declares in
that cycle, or in its first later advancing cycle.

Because the skew timer runs through a stall, the open window of a stall
shorter than the stall bound always triggers and every stall of a legal
stream ends. A well-formed stream loses
nothing to this, because between the first and the last closing sample of a
window it carries only closing samples of that window, and those never wait. The stall bounds
the waiting triggers to two, so no trigger is lost however fast the stream
runs. An evaluation that waits behind earlier evaluations is still timed from
its own trigger reference cycle (see Latency).

A controller that keeps the stream ahead of the network is stalled for most
of an evaluation at every window, and its cavities do not fault stale for it.
Its evaluations still wait behind each other. If ``E`` is the latency of an
evaluation that starts at its own reference cycle, a window that closes less
than about ``2E - DEADLINE`` cycles after the previous one gets a deadline
miss. The miss disarms the block (cause ``DEADLINE``) and restarts no refill
count.

An evaluation reads its window buffer one cavity at a time, in cavity order,
``P0`` cycles apart, where ``P0`` is the window period of layer 0 (the larger
of ``ceil(24 / N_LANE)`` and ``N_CH / 8``, 4 in the default build). It takes
the features of cavity 0 two cycles after it starts and releases the buffer
in the cycle after it takes those of the last cavity. An evaluation starts
at latency 39 when the network is free by then, that is when the init pass
and the weight load that follows it have ended, no earlier evaluation runs or
waits, and the weight load that follows the previous evaluation is done. It then takes the features of
cavity ``c`` at latency ``41 + c * P0``. An evaluation that waits starts a
fixed number of cycles after the cycle in which the evaluation ahead of it
ended (see Latency).

Stall bound
~~~~~~~~~~~

The longest stall of a legal stream is about 2,740 cycles: a window whose
trigger is held over the init pass and the weight load after it (up to 1,111
cycles), two evaluations
ahead of the waiting beat at the large build's latency of up to about 780
cycles each, and the 64-cycle read of the window buffer. A stall that lasts
much longer means that a buffer will not be released, for example after a
lost release, and it would stop the stream for good. The block therefore
bounds it at ``GQ_STALL_LIMIT`` = 4,096 stall cycles, the next power of two
above the legal stall.

We number the consecutive stall cycles after reset (see Trigger), from 1 in
the first stall cycle of a run. The number restarts at 1 after a cycle that
is not a stall cycle and after the bound cycle. The bound cycle is the stall
cycle numbered 4,096. In it:

* the beat at the slice output waits, as in every stall cycle, so no beat is
  accepted,
* every enabled cavity is declared stale, synchronized or waiting, and takes
  one stale fault with all of its effects (the ``FAULT_CAUSE[c]`` stale bit,
  ``FAULT_STALE``, ``FAULT_CAV[c]``, ``IRQ_STATUS.STREAM``, a disarm of cause
  ``STREAM`` and a restart of its refill count, see Refill),
* no window triggers, even when the open window loses its last expected
  cavity.

An idle, completion or skew declaration of a cavity in the bound cycle is the
same fault and counts once. With no cavity enabled there is no fault and no
disarm. At the edge that ends the bound cycle the window buffers recover. Both
buffers are free, no window is open or waits for its read, and the last
triggered window is forgotten. A buffer release in the bound cycle has no
further effect.

We call the bound cycle the recovery cycle ``R``. No evaluation may read a
recovered buffer, so every evaluation whose trigger reference cycle is ``R``
or earlier, and which takes the features of its last cavity after ``R``, is
flushed:

* it uses zero features for every cavity whose features it takes after
  ``R``, and the windows of those cavities are not valid (the tick record's
  field and the refill),
* the cavities whose features it took up to ``R`` keep their features and
  their valid windows,
* it releases no window buffer,
* it still runs, and its decisions, deadline timing and latency figures are
  those of any other evaluation.

A flushed evaluation that is still waiting when ``R`` ends therefore uses
zero features and has no valid window. Because a flushed evaluation never
releases, every release from ``R + 2`` on belongs to a window that opened
after the recovery, and releases keep their one-to-one order with the
triggers. A release in ``R + 1`` can only come from an evaluation that took
its last features in ``R``, and it frees nothing, because both buffers are
already free. Every enabled cavity takes its stale fault in ``R``, so every
evaluation triggered before ``R`` leaves its refill count at 0 whatever its
valid windows (see Refill).

The count looks at the waiting beat and not at ``s_axis_tready``, because
a controller that stops after the beat leaves it alone in the slice.
``s_axis_tready`` follows the slice fill in every cycle of a stall, the bound
cycle included. It is 1 while the slice holds only the waiting beat and 0
once a second beat has been transferred, so a stall behind a lone beat 0
reaches the bound with ``s_axis_tready`` at 1 throughout.

In the cycle after the bound cycle the waiting beat meets free buffers and is
taken, and that cycle is not a stall cycle. ``s_axis_tready`` is 0 in it when
the slice holds two beats and 1 when it holds one, and it is 1 in the next
cycle. The cavities synchronize again on the stream's next opening
samples, the refill counts start from 0, and the block can be armed again
once every enabled cavity has refilled, as after any stale fault.

Feature arithmetic
------------------

All arithmetic is two's complement integer. ``>>>`` is an arithmetic shift
right (floor division by a power of two). ``wrap16(x)`` keeps bits 15:0 as a
signed value. ``sat(x, n)`` clamps to the signed n-bit range.
``rhe(x, s)`` divides by 2^s with round half to even: for ``s = 0`` it is
``x``; otherwise with ``q = x >>> s`` and ``r = x - q * 2^s``, the result is
``q + 1`` when ``r > 2^(s-1)`` or when ``r = 2^(s-1)`` and ``q`` is odd, and
``q`` otherwise.

CORDIC
~~~~~~

One vectoring CORDIC gives amplitude and phase of the probe and of the forward
signal. For an input ``(I, Q)``:

1. If ``I < 0`` then ``X = -I``, ``Y = -Q``, ``Z = -32768`` (half a turn),
   otherwise ``X = I``, ``Y = Q``, ``Z = 0``.
2. ``X`` and ``Y`` are multiplied by 4 and held as 20-bit signed values. ``Z``
   is a 16-bit angle in units of 2^-16 turn that wraps.
3. For ``i = 0`` to ``15``: if ``Y >= 0`` then ``X' = X + (Y >>> i)``,
   ``Y' = Y - (X >>> i)``, ``Z' = Z + T[i]``, otherwise
   ``X' = X - (Y >>> i)``, ``Y' = Y + (X >>> i)``, ``Z' = Z - T[i]``, where
   both shifts use the old ``X`` and ``Y``.
4. The amplitude is ``min((X * 39797 + 2^17) >>> 18, 65535)``, unsigned
   16 bits, where 39797 is ``round(2^16 / K)`` for the gain ``K`` of 16
   iterations. The phase is ``Z`` as a signed 16-bit angle.

The table ``T`` is ``round(atan(2^-i) / 2pi * 65536)``:

====  =====  =====  =====  =====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====
i     0      1      2      3      4     5     6     7     8     9     10    11    12    13    14    15
T     8192   4836   2555   1297   651   326   163   81    41    20    10    5     3     1     1     0
====  =====  =====  =====  =====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====

Per-sample values
~~~~~~~~~~~~~~~~~

For sample ``n`` of cavity ``c`` with probe ``(pI, pQ)``, forward ``(fI, fQ)``
and reflected ``(rI, rQ)``:

=========  =====================================================================  =========
value      definition                                                             width
=========  =====================================================================  =========
``A``      CORDIC amplitude of ``(pI, pQ)``                                       u16
``phi``    ``wrap16(angle(pI, pQ) - angle(fI, fQ) - PHI_REF[c])``                 s16
``E``      ``min(pI^2 + pQ^2, 2^31 - 1)``                                         u31
``Pf``     ``min(fI^2 + fQ^2, 2^31 - 1)``                                         u31
``Pr``     ``min(rI^2 + rQ^2, 2^31 - 1)``                                         u31
``dE``     ``E[n] - E[n-1]``, or 0 at a discontinuity                             s32
``Pd``     ``sat((KF[c] * Pf - KR[c] * Pr - KU[c] * dE) >>> 20, 32)``              s32
``D``      ``A[n-1] - A[n]``, or 0 at a discontinuity                             s17
=========  =====================================================================  =========

``KF``, ``KR`` and ``KU`` are unsigned 32-bit calibration values with 20
fraction bits (u12.20), and the products and their sum are exact. A discontinuity is the first sample of the cavity after
reset or after the cavity is enabled, and every sample whose sequence number
is not the previous sample's plus one, so after a gap ``D`` and ``dE`` never
span two sample periods. The previous sample is the cavity's last sample that
went to the backstop.

Energy balance
~~~~~~~~~~~~~~

``Pd`` is the power dissipated in the cavity wall, the forward power less the
reflected power and the rise of the stored energy. For a cavity whose
forward, reflected and probe signals give an energy balance
``kf Pf - kr Pr - ku dE`` in counts per sample period, the registers are

``KF = round(g kf 2^20)``, ``KR = round(g kr 2^20)``, ``KU = round(g ku 2^20)``

with one gain ``g`` for the cavity. The energy constant ``ku`` is the stored
energy in units of one sample period of forward power, about 2,000 to 13,000
for loaded half bandwidths of 100 Hz down to 16 Hz, so ``KU`` needs the 12
integer bits. We use ``g = 1/32``. The largest collapse in the envelope
model's records (2e10 counts for a 26 Hz cavity) scaled to a 16 Hz cavity
then stays near half of the s32 range of ``Pd``, and ``KF`` and ``KR`` keep
15 significant bits.

Per sample, ``Pd`` is dominated by probe noise through ``KU * dE``. Because
``dE`` sums to the change of the stored energy, the mean over many samples
converges. With a correct calibration, a cavity held at constant field (with
microphonics and Lorentz-force detuning) has a mean ``Pd`` over every 128
consecutive samples within one eighth of the mean of
``(KF * Pf) >>> 20`` over the same samples. A quench raises ``Pd`` well above
that, to several times the forward term during the collapse, which is what
``BS_PD`` is set against.

Window features
~~~~~~~~~~~~~~~

For a complete window with samples ``k = 0`` to ``7``, the raw features are
32-bit signed values:

===  =============  ======================================================================
j    name           raw value
===  =============  ======================================================================
0    mean A         ``(sum A[k]) >>> 3``
1    mean phi       ``wrap16(phi[0] + ((sum wrap16(phi[k] - phi[0])) >>> 3))``
2    mean Pf        ``(sum Pf[k]) >>> 3``
3    mean Pr        ``(sum Pr[k]) >>> 3``
4    mean Pd        ``(sum Pd[k]) >>> 3``, the sum held exactly
5    mean D         ``(sum D[k]) >>> 3``
6    phi change     ``wrap16(phi[7] - phi[0])``
7    peak Pd        ``max Pd[k]``
===  =============  ======================================================================

Feature 1 averages the wrapped differences from the window's first sample, so
a phase sitting near half a turn averages correctly. Each raw value ``r`` is
mapped to INT8 with the cavity's offset ``OFF`` (s32), scale ``SCL`` (s16) and
shift ``SHF`` (0 to 63):

``q = sat(rhe((r - OFF) * SCL, SHF), 8)``

where ``r - OFF`` and the product are exact. A result that ``sat`` clamps is a
saturation. The saturations of a window are added to ``SAT_CAV[c]`` at one
edge, which may be any edge from the one that ends the 34th cycle after the
acceptance of the window's closing sample up to the one that ends the 41st. The eight features of a cavity form
a 64-bit vector with feature ``j`` in bits ``8j+7:8j``.

A write to a cavity's ``NORM`` or ``CAL`` registers (``PHI_REF`` included)
that completes from the acceptance of a window's sample 0 up to and including
the 33rd cycle after the acceptance of its closing sample replaces all eight
features of that window by zero, and the window adds nothing to
``SAT_CAV[c]``. Every other window is computed from register values that do
not change over that span, and uses them. The window keeps the valid bit that
its trigger reference cycle gave it (see Windows), so the tick record can show
a valid window with zero features. Its evaluation counts toward no refill (see
Refill).

Network
-------

Evaluation ``t`` (counted from reset) runs layer by layer. Layer 0 takes the
cavity's eight features (or zeros, see Windows). Layer ``l`` has dilation
``d = 2^l``, input width ``Cin`` (8 for layer 0, ``N_CH`` otherwise) and
``N_CH`` outputs. Its input vector is the concatenation

``v = x_l[t] || x_l[t-d] || x_l[t-2d]``, so ``v[tap * Cin + i] = x_l[t - tap * d][i]``

where ``x_l[u]`` is the cavity's layer-``l`` input at evaluation ``u`` and
is zero for every ``u`` before the first evaluation after reset. For output
``o``:

* ``acc = sum_k W_l[o][k] * v[k]``, exact,
* ``y = max(0, sat(rhe(sat(acc + B_l[o], 32) * M_l[o], S_l[o]), 8))``,

with INT8 weights ``W``, INT32 bias ``B``, INT32 multiplier ``M`` and shift
``S`` of 0 to 63. The product of the saturated sum and ``M`` is exact (64 bits).
``x_{l+1}[t] = y``. The head takes the last layer's outputs:

``score = sat(rhe(sat(sum_o H[o] * y[o] + HB, 32) * HM, HS), 8)``

with no ReLU, so the score is a signed INT8. Every cavity is evaluated in
every evaluation, including disabled and invalid ones, and their history is
kept. History is never cleared except by the init pass after reset.

Weight bank image
-----------------

A bank is 512 rows of 512 bits, each row held as two 256-bit words (word 0
is row bits 255:0). Byte ``b`` of a row is bits ``8b+7:8b``, and multi-byte
values are little-endian. The image of a network is stored from row 0:

* Layer blocks in layer order. A block holds the layer's weight slices, then
  its constant rows.
* A slice is 256 bytes, four consecutive rows. Slice ``s`` byte
  ``o * N_LANE + j`` holds ``W_l[o][s * N_LANE + j]``, or 0 where
  ``s * N_LANE + j >= 3 * Cin``. A layer has ``ceil(3 * Cin / N_LANE)`` slices.
* The constant rows are the biases (``N_CH`` little-endian INT32 from the first
  bias row, channel ``o`` at byte ``4o``), then the multipliers in the same
  form, then one row of shifts (byte ``o``, bits 5:0, upper bits ignored). Bias
  and multiplier parts take ``ceil(4 * N_CH / 64)`` rows each.
* The last row is the head: bytes 0 to ``N_CH - 1`` hold ``H``, bytes 32 to 35
  ``HB``, bytes 36 to 39 ``HM``, byte 40 ``HS``.

=========================  =============  ============  ============
quantity                   default        small         large
=========================  =============  ============  ============
slices, layer 0 / others   3 / 12         2 / 3         3 / 12
rows, layer 0 / others     17 / 53        11 / 15       17 / 53
image rows (IMAGE_ROWS)    283            57            389
=========================  =============  ============  ============

Rows from ``IMAGE_ROWS`` to 511 are not used by the network but are stored,
scrubbed and checked like the rest.

The digest
~~~~~~~~~~

The digest is the standard CRC-32 (polynomial 0x04C11DB7, reflected, initial
value 0xFFFFFFFF, final XOR 0xFFFFFFFF, the CRC of the ASCII string
``123456789`` being 0xCBF43926). It is computed over this byte sequence:

1. Every word of rows 0 to ``IMAGE_ROWS - 1`` of the bank, in row order and
   word 0 before word 1, each word from byte 0 to byte 31.
2. The protected calibration registers as 32-bit little-endian values as they
   read back, in this order: for each cavity ``c`` from 0 and each feature
   ``j`` from 0, ``NORM_OFF[c][j]`` then ``NORM_SCL[c][j]``; for each cavity
   ``CAL_KF``, ``CAL_KR``, ``CAL_KU``, ``PHI_REF``; for each cavity
   ``BS_PD``, ``BS_D``, ``BS_PR``; then ``TRIP_HI``, ``TRIP_LO``,
   ``PERSIST``. That is ``23 * N_CAV + 3`` registers.

Arming
------

The armed flag is held in three voted copies. It can be set only when a swap
takes effect, and every swap sets it to the result of its own checks.

Swap
~~~~

A write to ``SWAP`` requests a swap to the bank in bit 0, which may be the
active bank. The request starts a walk that computes the digest over the
target bank and the calibration registers. The walk reads each row of the
bank in the bank's scrub read of that row (see Memories and errors), and the
registers after the rows. It reads no word of the bank before the init pass
of the bank has finished, so a walk requested during the pass digests the
bank as the pass leaves it. The length of a walk is free. It ends at one
edge, at which ``ARM_STATUS`` bit 3 falls, bit 4 rises and ``CRC_RESULT``
takes the new digest. The walk is restarted from the beginning by a new
``SWAP`` write (which also replaces the target), by any protected write, and
by a bank port write to the target bank. When the walk has finished, the swap
takes effect at the next schedule boundary. A boundary follows every evaluation and one
follows the init pass. Evaluations never mix banks, because the layer loads of
an evaluation start after the boundary.

A bank port write to the target bank is ordered before the swap, so that the
digest a swap records always describes the bank it makes active. The swap does
not take effect at the edge that ends any cycle of the access phase of a
``BANK_CMD`` write command (``pstrb`` 0xF, bit 0 set, bit 1 clear) whose
``BANK_ADDR`` bank is the target, from the first cycle of the access phase up
to and including the cycle in which the write completes. The write completes
and restarts the walk, and the swap takes effect at the first boundary after
the new walk has finished. A bank port command whose access phase starts after
the swap has taken effect finds the bank active and is refused (see Bank
port).

For example, take a pending swap to the inactive bank whose walk has
finished, and whose boundary would let it take effect at the edge that ends
cycle ``s``. A write to that bank:

* completing in cycle ``s - 2`` or ``s - 1`` restarts the walk at the edge that
  completes it, so ``ARM_STATUS`` bit 4 is 0 in cycle ``s`` and the swap does
  not take effect then,
* with cycle ``s`` in its access phase holds the swap and restarts the walk at
  the edge that completes it,
* whose access phase starts in cycle ``s + 1`` is refused, because the bank is
  active from that cycle on. It leaves the bank unchanged, sets
  ``BANK_STATUS.REFUSED`` and is a protected write.

Except in the last case the swap takes effect later, and ``CRC_RESULT`` and
``ARM_STATUS`` bit 8 of that swap describe the bank with the write. In the
last case the swap took effect at the edge that ends ``s`` with the digest of
the bank as it stands, and the refused write sets ``DISARM_CAUSE.PROT`` and
restarts no walk unless another swap is pending.

When the swap takes effect:

* the active bank becomes the target,
* if the bank changed, every refill count restarts at the next edge,
* the armed flag becomes 1 exactly when the digest matches ``DIGEST``, the
  bank did not change, at least one cavity is enabled, every enabled cavity's
  refill count equals ``RF``, and ``DISARM_CAUSE`` is zero,
* ``ARM_STATUS`` records the outcome of each check, ``IRQ_STATUS.SWAP`` is set
  and a digest mismatch sets ``DISARM_CAUSE.SWAP``.

A bank-changing swap therefore never arms. The normal sequence is to load the
inactive bank, swap to it, let the history refill for ``RF`` evaluations, then
clear ``DISARM_CAUSE`` and arm with a swap to the same bank.

Refill
~~~~~~

Each cavity has a refill count from 0 to ``RF`` (``REFILL[c]``). At the end of
every evaluation it increases by one, saturating, if the cavity's window was
valid, and restarts at 0 otherwise. It also restarts at 0 on reset, on a
write to the cavity's normalization or calibration registers, when the cavity
is enabled, on an uncorrectable error in a history ring word that holds the
cavity's data, and for every cavity on a bank-changing swap. A restart in the
cycle of an increase wins. An uncorrectable error in a ring word that holds no
cavity's data (word 1 of each layer-0 memory in a one-cavity build) counts and
disarms like any other and restarts no count.

A schedule error (see Single upsets) restarts the count of the cavity that
the failing check names at the edge that ends the cycle after the failing
cycle, and again at the end of the evaluation in progress, so that evaluation
leaves the count at 0. A check that expects no output in the failing cycle
names no cavity.

A gap, order or stale fault of a cavity and a write to its ``NORM`` or ``CAL``
registers both break the cavity's history. We call the cycle of the break:

* for a gap or order fault, the cycle in which the sample that revealed it was
  accepted,
* for a stale fault, the cycle of the declaration,
* for a write, the cycle in which the write completes.

The count restarts at the edge of the break, which is the edge that sets the
``FAULT_CAUSE`` bit for a fault (the edge that ends the cycle after the
break) and the edge that completes the write for a write (the edge that ends
the cycle of the break). The windows that the cavity completed before the
break are from before the discontinuity, so none of them may count:

* a window that the cavity completed before the break, but whose trigger
  reference cycle is the cycle of the break or later, is not valid (see
  Windows),
* every evaluation whose trigger reference cycle came before the cycle of the
  break and that ends at or after the edge of the break leaves the cavity's
  count at 0 at its end instead of increasing it. Its features are used as
  they are, valid or not, except in a flush at the stall bound (see Stall
  bound).

The end of an evaluation is the edge at which ``EVAL_COUNT`` increments. For
example, with a ``NORM_OFF`` write of cavity 2 completing in cycle ``n``, an
evaluation whose trigger reference cycle is ``n - 1`` and a second one already
queued both leave ``REFILL[2]`` at 0 when they end, however valid their
windows were, and a window whose trigger reference cycle is ``n`` is not
valid. The first window that can count again is one whose sample 0 was
accepted after cycle ``n``.

Disarm causes
~~~~~~~~~~~~~

Each of these events clears the armed flag and sets the matching
``DISARM_CAUSE`` bit, whether or not the block was armed. The flag clears and
the bit sets at one edge, which we call the edge of the event. The event's own
status bits and counters change at the same edge.

.. list-table::
   :header-rows: 1
   :widths: 20 44 36

   * - event
     - edge of the event
     - also changing at that edge
   * - protected write
     - the edge that completes the write, at which its value takes effect
     - the written register
   * - gap, order or stale fault of cavity ``c``
     - the edge that ends the cycle after the fault's cycle (see Refill)
     - the ``FAULT_CAUSE[c]`` bit, ``FAULT_GAP``, ``FAULT_ORDER`` or
       ``FAULT_STALE``, ``FAULT_CAV[c]`` and ``IRQ_STATUS.STREAM``
   * - framing fault
     - the edge that ends the cycle after the one in which the beat was
       accepted
     - ``MODULE_FAULT.FRAME``, ``FAULT_FRAME`` and ``IRQ_STATUS.STREAM``
   * - uncorrectable error
     - the edge at which the failing read is flagged
     - the ``ECC_UNCORR`` counter of the memory and
       ``IRQ_STATUS.ECC_UNCORR``
   * - schedule error
     - the edge that ends the cycle after the failing cycle (see Single
       upsets)
     - ``SCHED_ERR`` and ``IRQ_STATUS.ECC_UNCORR`` when the failing cycle is
       counted
   * - deadline miss
     - the edge that ends the cycle of the miss (see Latency)
     - ``DEADLINE_MISS`` and ``IRQ_STATUS.DEADLINE``
   * - swap whose digest did not match
     - the edge at which the swap takes effect
     - the swap's ``ARM_STATUS`` fields and ``IRQ_STATUS.SWAP``

``IRQ_STATUS.DISARM`` sets at every edge at which the flag falls from 1 to 0,
and at no other. ``STATUS.armed``, ``ARM_STATUS`` bit 0 and ``IRQ_RAW`` bit 5
all show the flag. A read that completes in the cycle that the edge of the
event ends still returns every one of these registers as it was before the
event, and a read that completes in the next cycle returns the new values. For
example, for a gap fault revealed by a sample accepted in cycle ``n``, reads
completing in cycle ``n + 1`` return ``STATUS.armed`` 1 and the old
``FAULT_GAP``, and reads completing in cycle ``n + 2`` return 0 and the
incremented count. Since ``irq`` is a flop, an enabled interrupt of the event
rises in the cycle after that.

In every cycle the decision path uses the same flag that a ``STATUS`` or
``ARM_STATUS`` read completing in that cycle returns. A decision in the first
cycle after the edge therefore finds the block disarmed, and a policy trip
caused by the event has that cycle as its trip cycle. The bits are
write-one-to-clear.

===  ============  =============================================================
bit  name          event
===  ============  =============================================================
0    ``RESET``     reset (the register's reset value is 0x1)
1    ``PROT``      any APB write to a protected register, or a bank port write
                   to the active bank
2    ``ECC``       an uncorrectable error in any SRAM, or a failing cycle of
                   the tag check (a schedule error)
3    ``DEADLINE``  a deadline miss
4    ``STREAM``    a gap, order, stale or framing fault
5    ``SWAP``      a swap whose digest did not match
===  ============  =============================================================

Protected registers are ``CAV_EN``, ``POLICY``, ``STALE_LIMIT``,
``SKEW_LIMIT``, ``DEADLINE``, ``DIGEST``, ``TRIP_HI``, ``TRIP_LO``,
``PERSIST`` and every ``NORM``, ``CAL`` and ``BS`` register. Every write to
them counts, whatever the value.

When the edge of a disarm event of any kind is the edge at which a swap takes
effect, the swap still changes the active bank (and restarts the refill counts
if the bank changed), but the flag is 0 after the edge, ``ARM_STATUS`` bit 12
reads 0, and the event's ``DISARM_CAUSE`` bit is set. ``ARM_STATUS`` bits 8 to
11 record the checks as they stood before the edge. A swap at a later edge
finds the cause bit set and does not arm.

Decision path
-------------

Each cavity has a persistence count, a trip latch and the latched trip cause,
all held in three copies that each step from the voted state, so one upset
copy is repaired in the next cycle.

Persistence
~~~~~~~~~~~

When the network's decision for enabled cavity ``c`` with score ``s`` arrives:

* while disarmed the count stays 0,
* otherwise, if ``s >= TRIP_HI`` the count increases by one, saturating at
  255, if ``s < TRIP_LO`` it returns to 0, and otherwise it holds.

The first rule that holds applies. Scores and thresholds are signed. The count is also forced to 0 in every cycle
in which the block is disarmed. The network alarm is ``armed`` and ``count >=
max(PERSIST, 1)`` after the update.

Trip
~~~~

A cavity's trip latch is set by:

* the network alarm at a decision (cause bit ``NET``),
* a backstop hit on any sample of the cavity (cause ``BACKSTOP``), armed or
  not,
* every cycle in which the block is disarmed and ``POLICY.DROP`` is 1 (cause
  ``POLICY``).

Trips of disabled cavities are ignored. Reset sets every trip latch with no
cause. The trip cause register of a cavity holds the cause bits of the cycle
in which the latch was set.

Backstop
~~~~~~~~

A sample of cavity ``c`` hits when ``Pd > BS_PD[c]`` or ``D > BS_D[c]`` (both
signed) or ``Pr > BS_PR[c]`` (unsigned). The backstop condition of a cavity
is the hit result of its latest sample. It is cleared by reset and when the
cavity is disabled.

For a sample accepted in cycle ``a``, the condition takes the sample's result
at the edge that ends cycle ``a + 24``, and a hit sets the trip latch at the
edge that ends cycle ``a + 25``, which is the hit's trip cycle. A clear that
completes in cycle ``a + 24`` therefore still sees the condition of the
sample before, and one in cycle ``a + 25`` sees the new one.

A ``BS_*`` or ``CAL_*`` write applies from the cavity's first sample accepted
after the write completes. A sample accepted in the 32 cycles up to and
including that cycle may see either value. A sample still on its way when its
cavity is disabled sets the condition and hits only if the cavity is enabled
again in cycle ``a + 24``, that is, by a write that completes by cycle
``a + 23``.

Authorized clear
~~~~~~~~~~~~~~~~

A write of 0xC1EA5AFE to ``CLEAR_KEY`` opens a window of 64 cycles. A
``CLEAR_MASK`` write is inside the window when its access completes 1 to 64
cycles after that of the key. It closes the window and clears the trip latch of
every cavity in the mask whose conditions are gone: the network alarm after a
decision in the clear's own cycle is false, the backstop condition is false,
and the policy is not dropping permits. Any other value written to ``CLEAR_KEY`` closes the window, and a
``CLEAR_MASK`` write outside a window does nothing. If a trip is set in the
cycle of the clear, the latch stays set.

Permits
~~~~~~~

Each permit copy toggles with a period of 8 cycles, 4 cycles high and 4
low, from a phase counter held in three voted copies. The counter is 0 in the
first cycle after reset and increments every cycle, and phases 0 to 3 are the
high half.
All copies and cavities toggle in phase. Output copy ``k`` of cavity ``c`` is
driven straight from copy ``k``'s own flop, which loads the high phase while
the voted trip of ``c`` is clear and ``c`` is enabled, and 0 otherwise. The
summary copy ``k`` toggles while at least one cavity is enabled and every
enabled cavity's voted trip is clear.

A trip set by a decision or backstop hit in cycle ``n`` forces the pins low
from cycle ``n + 2``. The external interlock sees a permit as dropped when a
high phase does not come, so a permit counts as dropped at the pins in the
first cycle in which it is low while the phase counter is in its high half.
The tests measure drops by this rule.

Latency
~~~~~~~

An evaluation that starts at latency 39 gives the decision of cavity ``c`` at
the latency in the table, ``PN`` cycles after that of cavity ``c - 1``. The
evaluation ends at the edge that ends the cycle after its last decision, and
``EVAL_COUNT`` increments at that edge. The schedule boundary after it is the
next cycle, so a swap whose walk has finished takes effect at the next edge.
An evaluation that waits behind another starts the number of cycles in the
last column after the cycle in which the one ahead of it ended, and its
decisions then come at the same distances from its start. A trigger held over
the init pass starts its evaluation in the cycle given, counting the first
cycle after reset as 1 (see Clock and reset).

=========  ======  ======  ===============  ===============  ==============
build      ``PN``  ``P``   held trigger     decision of      waiting start
                           starts in cycle  cavity ``c``     after the end
=========  ======  ======  ===============  ===============  ==============
default    12      512     599              ``493 + 12c``    85
small      3       512     555              115              41
large      12      1,024   1,111            ``687 + 12c``    85
c3_16_8    3       768     811              ``191 + 3c``     41
c5_32_5    12      512     599              ``276 + 12c``    85
c2_16_7    3       512     555              ``172 + 3c``     41
c8_16_6    3       512     555              ``179 + 3c``     41
c4_32_4    12      512     599              ``205 + 12c``    85
c6_16_5    3       512     555              ``134 + 3c``     41
c7_32_7    12      896     983              ``526 + 12c``    85
=========  ======  ======  ===============  ===============  ==============

The network decision of every cavity in an evaluation is due no later than
``DEADLINE`` cycles after the trigger reference cycle, and ``MAX_LATENCY``
holds the largest decision latency seen. An evaluation whose decisions have not
all come by latency ``DEADLINE`` raises one deadline miss in the cycle at
latency ``DEADLINE + 1``, whether it is running or still waiting, so
``DISARM_CAUSE.DEADLINE``, ``IRQ_STATUS.DEADLINE`` and ``DEADLINE_MISS`` change
at the edge that ends that cycle. An evaluation raises no further miss. Its
later decisions are still taken and update ``SCORE`` and ``MAX_LATENCY``. A
decision at latency ``DEADLINE + 1`` still finds the flag as it was, and from
latency ``DEADLINE + 2`` on the block is disarmed, so a late decision can then
no longer raise the network alarm. A ``DEADLINE`` write is protected, and an
evaluation whose latency is already at or above the new value, and whose
decisions are not all in, raises its miss in the second cycle after the write
completes unless it has raised one. A decision in the first cycle after the
write still counts as in.

Every evaluation expects one decision from each of the ``N_CAV`` cavities,
enabled or not, so a decision that is lost for any cavity makes its evaluation
late. Two cases can raise the miss before latency ``DEADLINE + 1``, unless the
evaluation has raised one already:

* an evaluation that ends with a cavity undecided raises its miss in the first
  cycle after its end,
* a trigger that is lost from the trigger queue raises its miss in the cycle
  after the first cycle in which the queue no longer holds it, and a trigger
  that arrives while two others wait and no evaluation starts raises its miss
  in the next cycle.

The first trigger case takes an upset of two voted copies, and the second a
stream that breaks the Trigger rules. A lost decision or trigger changes no
miss of any other evaluation. Misses of several evaluations that fall in one
cycle are one event, and ``DEADLINE_MISS`` counts one. Only a ``DEADLINE``
write or a loss can make two misses meet. Timing starts at latency 2, so a
``DEADLINE`` of 0 or 1 acts as 2.

The targets of the block are measured at the pins:

* a network trip drops the permit at most 800 cycles after the trigger
  reference cycle,
* a backstop trip drops the permit at most 48 cycles after the cycle in which
  the sample's beat 1 is accepted.

Trip records
------------

Every rising edge of a voted trip latch of an enabled cavity pushes its own
record into a 16-entry FIFO and increments ``TRIP_COUNT``. We call the cycle
in which the latch is set (the cycle before it reads 1) the trip cycle. The
record is pushed at the edge that ends the cycle after the trip cycle, so a
read that completes two cycles after the trip cycle sees it. ``TRIP_COUNT``
and ``IRQ_STATUS.TRIP`` change at the same edge.

Records of latches that rise in the same cycle are pushed together, in cavity
order. A ``TRIP_POP`` write that completes in the push cycle removes the
oldest record held before the push and so frees its entry first. A pop of an
empty FIFO removes nothing, also in a push cycle, so the records pushed in that
cycle are all kept. Records that find no free entry
are lost and set ``TRIP_FIFO_STAT.OVF``, so when the FIFO fills the records
of the higher cavities are the ones lost. A lost record still counts in
``TRIP_COUNT``.

A latch that is cleared and set again pushes a second record, however soon
after the first, and the records of one cavity are always in the order of its
edges. The earliest a cleared latch can be set again is the cycle after the
clear, so two edges of one cavity are at least two cycles apart.
``TRIP_REC0`` to ``TRIP_REC4`` show the oldest record (zero when empty) and
a write to ``TRIP_POP`` removes it.

=========  ======  ===================================================
register   bits    field
=========  ======  ===================================================
REC0       2:0     cavity
REC0       6:4     cause (bit 4 network, 5 backstop, 6 policy)
REC0       8       armed flag in the trip cycle
REC0       23:16   the cavity's latest score, including a decision in the
                   trip cycle (0 before its first decision)
REC1       31:0    ``DIGEST`` in the trip cycle
REC2       31:0    timestamp bits 31:0 in the trip cycle
REC3       31:0    timestamp bits 63:32 in the trip cycle
REC4       15:0    cycle offset in the trip cycle
=========  ======  ===================================================

The timestamp is ``tm_time`` sampled with the latest ``tm_tick`` (0 before the
first), and the cycle offset counts cycles since that tick, starting at 0 in
the cycle after the tick edge and saturating at 65535. Before the first tick
the offset counts from the first cycle after reset, in which it is 0.

Post-mortem
-----------

At the end of every evaluation a tick record of three 256-bit words is written
into slot ``p`` of a 512-slot circular buffer, and ``p`` advances.

========  ========  ==========================================================
word      bits      field
========  ========  ==========================================================
0         63:0      timestamp of the cycle whose ending edge increments
                    ``EVAL_COUNT``
0         79:64     cycle offset of that cycle
0         80        armed flag
0         81        active bank
0         95:88     voted trip latches, cavity ``c`` at bit ``88 + c``
0         103:96    valid windows of the evaluation
0         111:104   backstop conditions
0         127:112   largest decision latency of the evaluation
0         191:128   scores, cavity ``c`` at bits ``128 + 8c``
1         255:0     features of cavities 0 to 3, cavity ``c`` at ``64c``
2         255:0     features of cavities 4 to 7, cavity ``c`` at ``64(c-4)``
========  ========  ==========================================================

Features are those the network used (zero for invalid windows). Unused bits
are zero.

With ``PM_CTRL.CAPTURE`` set, the first trip record pushed while the buffer is
neither frozen nor counting starts the post-trigger count, whether or not the
record fitted in the trip FIFO. When several records are pushed in that cycle,
the lowest cavity's record starts the count and goes into the drain header,
and the others belong to the same capture. ``PM_POST`` is taken when the count starts. After
that many more tick records the buffer freezes, no further records are
written and ``PM_STATUS.FROZEN`` is set. ``IRQ_STATUS.PM_FROZEN`` sets one
edge after ``PM_STATUS.FROZEN``. With ``PM_POST`` of 0 it freezes at once. A tick record written in the cycle in which the trip record is pushed
counts as written before it. Every trip record pushed while frozen, draining
or counting increments ``MISSED_CAPTURE`` one edge after ``TRIP_COUNT``, so
several in one cycle add several. Writing ``PM_CTRL.UNFREEZE`` while frozen and no drain
runs ends the freeze. It is ignored while counting, and clearing ``CAPTURE``
does not stop a count in progress.

Drain
~~~~~

A write of 1 to ``DMA_CTRL.START`` while frozen and idle starts the drain to
``DMA_ADDR`` (bits 6:0 are taken as zero). ``DMA_ADDR`` is taken when the
drain starts. A start while not frozen sets
``DMA_STATUS.REFUSED`` and does nothing, and a start while a drain runs is
ignored. The drain writes 6,160 beats in 385 bursts: a 16-beat header, then
the 512 records from the oldest (slot ``p``) onward, 12 beats each (word 0
bits 63:0 first, up to word 2 bits 255:192).

=====  ==========================================================================
beat   header content
=====  ==========================================================================
0      15:0 0x5147, 23:16 version, 31:24 ``N_CAV``, 47:32 512, 63:48 oldest slot
1      31:0 REC0, 63:32 REC1 of the trip that started the capture
2      31:0 REC2, 63:32 REC3
3      31:0 REC4, 63:32 ``PM_POST``
4-15   zero
=====  ==========================================================================

In beat 3 of each record (word 0 bits 255:192), bit 63 is replaced by the
uncorrectable flag of word 0 as read, bit 62 by that of word 1 and bit 61 by
that of word 2.

The drain finishes at the edge that ends the second cycle after the one in
which the last write response is received. Busy (``DMA_STATUS`` bit 0,
``STATUS`` bit 3 and ``PM_STATUS`` bit 2) falls at that edge, at which
``DMA_STATUS.DONE`` and ``IRQ_STATUS.DMA_DONE`` set, so every read shows the
drain either running or finished. For the start and ``UNFREEZE`` rules, a
drain runs in every cycle in which busy reads 1.
``DONE`` and ``ERROR`` stay set until written with 1. The decision path never
waits for the drain.

An error response stops new bursts. Bursts whose address or data have already
started are completed, and the drain waits for every outstanding response.
It finishes at the same edge after the last of them, where busy falls and
``DMA_STATUS.ERROR`` and ``IRQ_STATUS.DMA_ERR`` set, and that drain sets
neither ``DONE`` nor ``IRQ_STATUS.DMA_DONE``. ``DMA_STATUS`` bits 5:4 take the
code of every error response at the edge at which it is received, and a new
start clears bits 5:4 only.

Memories and errors
-------------------

Every SRAM word carries a Hsiao SECDED code. Check bits are appended above the
data, R = 8, 9 and 10 for 64, 128 and 256 data bits. Data bit ``j``'s column
in the parity-check matrix is the ``j``-th ``R``-bit vector of odd weight 3 or
more, in order of weight and then value. Single-bit errors are corrected on
every read, so they never change a score, a record or the digest. Every
memory is scrubbed in slots its users leave free, passes running back to back,
and a corrected word is written back unless the word was written since the
scrub read. Events are counted once per memory class per cycle.

Each weight bank has one port. In every cycle it serves the first of these
users that asks:

1. the init pass,
2. a layer load, which is never held off,
3. a bank port command, which reaches the inactive bank only (see Bank port),
4. the scrubber, with its write-back if one is pending and otherwise a read of
   the row at its pointer.

The digest walk takes no slot of its own. It reads a row only in the scrub
read of that row, and that one read and its decode serve both, so the walk's
reads are scrub reads of the rows they cover and a corrected word is written
back by the scrubber. A walk therefore starts reading when the scrub pointer
reaches row 0 and then keeps the scrubber's pace, so it can wait up to a scrub
pass before its first read.

A scrub pass of a weight bank reads the 512 rows in order. A corrected row
drops the scrub reads in flight (up to two), and the pointer resumes at the
row after it once the write-back is done or dropped. Besides its own
write-backs, a pass waits only for the loads and bank port commands of its
time. A double-bit error in a bank word is flagged by the next read of that
word, which is a load, a bank port read or, at the latest, the next scrub read
of its row, within one pass.

====================  ==================================  =====================  =======
error                 effect                              counter                disarms
====================  ==================================  =====================  =======
gap, order, stale     cavity waits, window invalid,       ``FAULT_*``,           yes
                      refill restarts                     ``FAULT_CAV``
framing               beat or packet dropped              ``FAULT_FRAME``        yes
disabled cavity       sample dropped                      ``DROPPED``            no
single-bit ECC        corrected                           ``ECC_CORR_*``         no
double-bit ECC        flagged, data used as read, ring    ``ECC_UNCORR_*``       yes
                      owner's refill restarts
schedule error        decision still given to the         ``SCHED_ERR``          yes
                      scheduled cavity, named cavity's
                      refill restarts
deadline miss         late decisions still taken          ``DEADLINE_MISS``      yes
digest mismatch       swap leaves the block disarmed      none                   yes
protected write       write takes effect                  none                   yes
active bank access    refused with ``pslverr``            none                   writes
feature saturation    clamped                             ``SAT_CAV``            no
trip FIFO full        record lost                         ``OVF`` flag           no
trip during capture   capture not restarted               ``MISSED_CAPTURE``     no
DMA error response    drain stops                         ``DMA_STATUS.ERROR``   no
====================  ==================================  =====================  =======

Single upsets
-------------

Every SRAM word carries its own SECDED code, the layer-0 ring included (two
memories of 72-bit words, one per slot, addressed by cavity). The state that
decides whether the network may trip, whether a clear is accepted and what
the permits show is held in three copies, each in its own preserved instance,
and every copy reloads the vote each cycle, so an upset copy is outvoted at
once and repaired at the next edge:

* the armed flag, the active bank, the swap control, ``DISARM_CAUSE``, the
  digest of the latest walk and the swap outcome bits of ``ARM_STATUS``,
* the init flag of every SECDED memory (each weight bank, history ring
  memory and post-mortem memory), which starts the pass that zeroes it,
* the walk's state, its bank, its start request and its done pulse,
* the bank port handshake: the command flag, its direction and the issued
  flag of the register file, and the request flag and the answer flags
  (acknowledge, error and both read stages) of the weight store,
* the freeze and count flags of the post-mortem buffer,
* the active bank of the previous cycle, from which the bank-change restart of
  the refill counts is derived,
* every cavity's refill count and the enable edge that restarts it,
* the clear-key window,
* the configuration registers, the decision state and the permit phase,
* the sequencer's trigger queue (valid bit, slot, cavity mask, skip marks,
  flush mark and age of both entries), its schedule (state, preload step and
  timer, layer, layer cycle, step and window cavity), the slot, mask, skip
  marks and flush mark of the running evaluation, its init, done and boundary
  flags, and its three deadline timers (valid, attached, decided cavities and
  age),
* the decision strobe and cavity, and the output schedule (countdown, layer,
  step and cavity of the expected requantizer output),
* the window events of the history rings (strobe, layer and cavity for three
  cycles after a window), the evaluation count that selects the ring slots,
  the release of the window buffer, and the control of the MAC feed (busy,
  layer-0 flag, slice, tag, and the valid, first, last and tag it hands to
  the array).
* the ingest's input slice (valid bits, and the cavity field and ``TLAST`` of
  both beats), the stall count, the framing state, its bad-cavity flag and
  the cavity index kept from beat 0, the held, triggered and oldest state of
  the window buffers and the window number each holds, the open window, its
  number and skew timer, the last triggered window and its flag, the enable
  history, every cavity's synchronized and first-sample flags, expected
  sequence number, idle and completion timers and clean and done flags, the
  trigger outputs (trigger, slot, cavity mask and recovery pulse), and the
  strobe and cavity of the sample it hands on.

The permit pin flops are one per output copy and are voted by the external
interlock. The CRC accumulator, read pipe, row and register counters, issued
flags and result of the walk are single flops, and so is the scrub pointer of
each weight bank. The walk's start request and the bank-change
restart come from voted state, so one flip can neither drop nor raise them.
A flip in a running walk changes its result, which then differs from
``DIGEST`` and leaves the block disarmed. It can arm only if the image
already fails the digest and the flip turns that wrong result into exactly
``DIGEST``. Some of these flips also change the length of the walk:

* A flip of the row counter makes the walk skip or repeat rows. A counter
  moved past the last image row reads on to row 511 and then from row 0, so
  the walk reads its last row within two scrub passes of the flip.
* A flip that sets the rows' issued flag early ends the walk without its
  remaining rows. One that clears it in the cycles after the last row makes
  the walk read on from the row after the last, as above. The register
  counter and its issued flag act alike on the register reads, which take a
  cycle each.

Because the walk's state is voted, no single flip can stop a walk, and every
walk that is not restarted finishes. A flip of the row counter or of the
rows' issued flag delays its end by at most two scrub passes of its bank, and
a flip of the register counter or of its issued flag by at most 512 cycles.

A flip of a weight bank's scrub pointer makes the scrubber skip or repeat
rows of its pass. A double-bit error in a skipped row is then flagged by a
load or by the scrub read of the next pass, up to a pass later than Memories
and errors gives, and a repeat delays the rest of the pass by as many reads.
The walk reads only the row at the pointer, so it still reads its rows in
order, but it can wait up to a pass for the pointer to come round to its next
row. A flip of the pointer changes no score, permit, digest or arming.

The single flops that could start a scrub write-back or aim a bank port
write are kept in groups, and each group carries one guard flop that holds
the even parity of the group. The guard is loaded in the same cycle as its
group, from the same next values. The groups are:

* in each history ring memory and post-mortem memory, the scrub read at the
  RAM output (valid and address), the scrub read at the decoder output
  (valid, address and dirty mark, where the decoder has an output register)
  and the write-back hold (flag and address),
* in each weight bank, the copy of the bank port request (write flag, half
  and row), the two scrub read stages (valid and row), the bank port write
  of the previous cycle (valid, row and half mask) and the write-back hold
  (flag, row, half mask and dirty halves).

A group whose parity fails is treated as empty. A failing read stage loads
nothing into the write-back buffer, and a failing bank port write stage
counts as a write to both halves of the row in correction, which cancels its
write-back. A failing hold drops its write-back and clears the buffer. A
dropped write-back leaves the correctable error in the SRAM for the next
scrub pass. The buffer holds the code words made at the correction, and the
write-back stores them unchanged, so a flip of the buffer data writes a word
with a single-bit error that the check bits correct. A weight bank clears the
half mask of the buffer once the write-back is done. A bank port request
whose copy fails parity writes nothing. The bank port reaches only the
inactive bank, and a swap to that bank arms only on a walk that digests the
bank as it stands. One upset in a group, the guard included, therefore has no
effect or drops one write-back or bank port write, and it never writes a
word. The copy is checked for writes only. A bank port read whose row copy is
upset in its grant cycle reads the same word of another row, and
``BANK_DATA`` then holds that word with no error.

The row counter of each init pass is a single flop and acts only in the pass
after reset. A flip there makes the pass skip or repeat words, so the pass
ends early or lasts up to one pass longer, and ``STATUS.INIT_DONE`` can rise
earlier or later by as much. A skipped word keeps its power-up content until
it is first written. A read of it returns arbitrary data, or it flags an
uncorrectable error, which counts and disarms like any other and recurs at
every scrub pass until the word is written. Every history ring word is
written before the refill allows arming, and every post-mortem slot by the
512th tick record. A weight bank row is written only over the bank port, so a
skipped row that the host never writes can disarm the block at every scrub
pass.

Because the bank port handshake is voted, one upset there cannot hold the APB
port, start a bank command that no ``BANK_CMD`` write asked for, issue a
command twice or lose one, or take a bank write for a read. Every bank write
that completes raises the bank write event of its bank, so it restarts the
walk of a swap pending to that bank. The command flag is cleared when its
access completes. The valid flag of the APB request stays single, and the
table gives its outcome.

The freeze and count flags of the post-mortem buffer are voted, so one upset
cannot let records overwrite a frozen capture, freeze the buffer with no trip,
or start or lose a capture. The record write flag, its slot address and the
record pointer are single, and so is the drain: the counters and flags of the
DMA, the read queue of the post-mortem buffer and the read pipe of each
post-mortem memory. A read return that no drain asked for is not counted
while no drain runs, and a start clears the count of reads in flight. A flip
inside a running drain can still stop it for good. A lost or added read
return, or a flip of most drain counters and flags, leaves the drain running
until reset, and some of these flips also break the AXI write (``WLAST`` on
the wrong beat, or an address with no data). Busy then stays 1, so
``DMA_CTRL.START`` and ``PM_CTRL.UNFREEZE`` are ignored, the buffer stays
frozen and every later trip counts in ``MISSED_CAPTURE``. A flip that raises
the read queue count while no drain runs issues one read from a stale queue
entry, and the queue then stays one entry out of step, so every later drain
until reset takes its words from the wrong queue entries. None of this changes
a score, a permit or the armed state.

One upset in the ingest's voted state therefore cannot stall the stream, cannot drop, add
or repeat an evaluation or move it to the other window buffer, and cannot
move a sample to another cavity. The data that travel with a beat or a sample
stay single: the rest of each beat in the input slice, the sequence number
and probe I/Q kept from beat 0 until its beat 1, and the sequence number,
data and flags of the sample handed to the feature front end and the
backstop. The fault and drop pulses are single too. A stall that still does
not end, for example after a release lost to two upset copies, ends at the
stall bound (see Stall bound).

The sequencer's window, load and flip strobes, the window's layer and cavity
and the load layer are decoded from the voted schedule in the same cycle and
have no flop of their own. One upset in the sequencer therefore cannot skip,
repeat, stall or misdirect a window, and it cannot drop a trigger or a
deadline timer. Its latency counter only feeds ``MAX_LATENCY`` and the
latency of the tick record, and its deadline miss flop is an event like the
others in the table, so both are single.

The features that the history unit hands to the post-mortem buffer, with
their strobe and cavity, go only into the tick record and are single. An
upset there changes the features of one cavity in one tick record.

Decisions and layer outputs follow the voted schedule, not the tags that
travel with a MAC pass. The decision of cavity ``c`` comes at a fixed cycle of
the last layer, ``PN`` cycles after that of cavity ``c - 1``, where ``PN`` is
the window period of a hidden layer (the larger of ``3 * N_CH / N_LANE`` and
``N_CH / 8``). Its strobe and cavity are decoded from the voted schedule, so
every evaluation gives exactly one decision to every cavity, in cavity order,
and ``MAX_LATENCY``, ``SCORE[c]``, the deadline monitor and the tick record
take the same strobe. The score is the head's output in that cycle. The
decisions come in the same cycles as the head's own strobe, and no latency
figure changes. A second voted counter, the output schedule, follows every
window by the fixed delay to its first requantizer output group and gives the
valid, layer, cavity and group expected from the requantizer in every cycle.
The head's control and every write of a layer output into the activation
buffers take layer, parity, cavity and group from it. Ring writes take layer,
cavity and slot from the voted window events.

The tags that travel with the pass are kept and only checked. In every cycle
two checks compare the datapath with the schedule:

* the requantizer output (valid, layer, cavity, group and last flag) with the
  output schedule,
* the head's strobe and cavity with the scheduled decision.

Tags are compared only while the schedule or the datapath shows a valid
output, so a flip of a tag that holds no pass has no effect and is not
reported. The MAC array strobes a result only when its pass accumulated
exactly the slices of its layer (3 for ``N_CH`` = 32 in layer 0, 12 in the
other layers), and the head strobes a score only when it took every group of
the pass, so an upset of an accumulate enable or a first or last flag drops
the strobe and fails a check. A cycle in which either check fails is a
schedule error. Every failing cycle is a disarm event of cause ``ECC``.
``SCHED_ERR`` counts one and ``IRQ_STATUS.ECC_UNCORR`` is set for a failing
cycle that follows a passing cycle (or reset) when no cycle has failed since
the end of the last evaluation. The cycle in which an evaluation ends belongs
to that evaluation, so a failure there does not hold back the count of a
failure in the next evaluation. Further failing cycles up to the end of an
evaluation are not counted, and a run of failing cycles that spans the end
counts at most once. ``DISARM_CAUSE.ECC``, ``SCHED_ERR``
and ``IRQ_STATUS.ECC_UNCORR`` change at the edge that ends the cycle after
the failing cycle. The decision is still given, to the
scheduled cavity, with the head's score, and the refill count of the cavity
the failing check names restarts (see Refill).

Every other flop is single. The table lists, by unit, each group in which
one upset can change a score, a decision or an evaluation, and what covers
it. ``RF`` is the receptive field (127 evaluations in the default build).
Persistence covers a corrupted score only in part. A single high score
cannot raise the alarm while the count is 0 and ``PERSIST`` is 2 or more,
but it completes an alarm that genuine scores have nearly reached, and a
single score below ``TRIP_LO`` returns the count to 0 and delays a genuine
trip by up to ``PERSIST`` evaluations.

.. list-table::
   :header-rows: 1
   :widths: 28 38 34

   * - flop group
     - what one upset can change
     - cover
   * - feature front end: CORDIC, per-sample values, window accumulators,
       INT8 mappers, flags of ``NORM`` and ``CAL`` writes, window buffer
     - the features of one window of one cavity (a flag upset zeroes them
       or keeps them). A flip of the cavity in a sample's tag moves that
       sample to another cavity's backstop and window and changes the next
       sample of both cavities. They are stored in the
       layer-0 ring, so the cavity's scores can change for up to ``RF``
       evaluations
     - not covered, persistence in part
   * - backstop compare stage and the per-sample values feeding it
     - one sample's hit of one cavity, either raised or lost
     - a raised hit trips, which is fail-safe. A lost hit is not covered,
       and the next sample of the cavity trips if the condition lasts
   * - activation buffers, tap registers, ring write code, ring read flags
       and MAC feed data (``gq_hist``)
     - one layer input of one cavity in one evaluation. The current
       activation and the write code also go into the ring, so the error
       reaches the cavity's scores for up to ``RF`` evaluations
     - not covered, persistence in part
   * - MAC products, adder trees and accumulators, requantizer data
       pipeline and group hold
     - one layer output of one cavity in one evaluation, stored in the next
       ring unless it is the last layer
     - one-tick lifetime for the last layer, otherwise as the row above
   * - head products, group sum, accumulator and score requantizer
     - one score of one cavity in one evaluation
     - one-tick lifetime, persistence in part
   * - valid, first, last and tag flops of the MAC array, group sequence and
       tags of the requantizer, take, first, last, valid and cavity flops of
       the head
     - the layer output or score of one pass, which is dropped or computed
       with the wrong constants. No decision is lost, added or moved to
       another cavity, and no layer output is written for another cavity or
       layer
     - one schedule error, which disarms and restarts the refill of the
       scheduled cavity. A wrong layer output goes only into that cavity's
       own ring. Upsets ahead of the head disarm before the pass's score is
       taken. An upset in the head fails the check in the decision cycle, so
       the wrong score is taken once while still armed (persistence in part)
   * - weight register set, head constants, the bank select of the layer
       load and the load path behind the bank decoders
     - one layer of every cavity in one evaluation, the set being reloaded
       for every layer of every evaluation. Errors below the last layer are
       stored in the rings. A flip of the bank select loads one layer from
       the other bank. A flip of the load's busy flag delays the next load by
       up to 127 cycles, which can delay an evaluation into a
       deadline miss
     - not covered. The digest covers the banks, not the register set. A
       deadline miss disarms, which is fail-safe
   * - sequencer latency counter
     - the latency of one evaluation in ``MAX_LATENCY`` and the tick record
     - reporting only, no effect on scores, permits or arming
   * - ingest beat data: the sequence number and data of a beat in the input
       slice, and the sequence number and probe I/Q kept from beat 0
     - one sample of its own cavity. It raises one gap or order fault, or it
       goes with wrong data to the backstop and into one window's features
       and saturation count. A changed closing beat 0 can wait under the
       stall rule. If it waits for a buffer that another window holds, the
       stream stalls until the skew limit of the open window, and every
       cavity that has not completed that window faults stale
     - a raised fault disarms and a raised backstop hit trips, which is
       fail-safe. Wrong features and a lost hit are not covered, as for the
       feature front end and the backstop
   * - ingest sample outputs: sequence number, data, discontinuity,
       in-window, first and last flags
     - one sample of its own cavity at the backstop and in one window's
       features and saturation count
     - a raised backstop hit trips, which is fail-safe. Otherwise not
       covered, persistence in part for the features
   * - event pulses on their way to the arm monitor and the counters
       (uncorrectable ECC, schedule error, deadline miss, stream fault,
       dropped sample)
     - one event raised or lost
     - a raised event disarms. A lost event needs the upset in the cycle of
       the event, so it takes two faults
   * - APB request registers (address, write data, strobes)
     - the register or the value of one write in progress. An address flip
       that moves a write onto a normalization or calibration register
       stores the data of the latest access to those registers, not the
       write's own data
     - a protected write disarms and its changed value fails the digest at
       the next swap. A changed ``CLEAR_MASK`` value inside an open window
       can clear another cavity whose conditions are gone, which is not
       covered
   * - the last two stages of the reset synchronizer
     - a reset of the whole block. Every trip latch sets, the armed flag and
       every refill count clear, and the beats in the input slice are lost
     - every permit drops, which is fail-safe
   * - counters, sticky status bits, interrupt status, swap count
     - a count, a status bit or one interrupt
     - reporting only, no effect on scores, permits or arming
   * - trip record capture and FIFO, timebase
     - the content or timestamp of a trip or tick record. A flip of the trip
       edge detector pushes a record with no latch edge, counts it in
       ``TRIP_COUNT``, sets ``IRQ_STATUS.TRIP`` and can start a capture, or
       loses the record of a real edge
     - reporting only, no effect on scores, permits or arming
   * - post-mortem capture registers (record data, write flag and slot
       address, record pointer, post count, oldest slot, trip header)
     - one or more tick records, or which records a capture keeps. A flip
       of the write flag writes the latest record again over the oldest, and
       one of the slot address writes a record into another slot, so two
       slots are wrong. A flip of the record pointer moves the write
       position, so up to 511 older records, pre-trip records of a counting
       capture among them, are overwritten early
     - reporting only, no effect on scores, permits or arming
   * - drain: DMA counters and flags, the read queue of the post-mortem
       buffer, the read pipe of each post-mortem memory
     - the drained records, or the drain itself. A flip in a running drain
       can leave it running until reset, with the buffer frozen and every
       later trip a missed capture, and some such flips break the AXI write.
       A flip of the read queue count while idle makes every later drain
       take wrong records
     - reporting only, no effect on scores, permits or arming. Only reset
       ends a drain that does not finish
   * - APB request valid flag (``rg_vld_q``)
     - set in the setup cycle of an access, it completes that access in its
       first access cycle as a repeat of the previous access, with that
       access's address, write data and error. The access itself is lost,
       a ``BANK_CMD`` command included, and the host is not told. A repeated
       write acts again (a second ``SWAP`` request, ``TRIP_POP`` or W1C or
       WC clear)
     - a repeated protected write disarms, and a lost one leaves the value
       that the digest covers. A repeated ``SWAP`` arms only on its own
       checks. The other outcomes are not covered

Registers
---------

Access types are RO (read only, writes ignored), RW, WO (reads 0), W1C (write
one to clear) and WC (any write clears). Bits that no field names read 0, and
writes to them are ignored. A write takes effect at the edge that
completes it. A read returns the register as it stands in the completing
cycle, so an event in that same cycle is not yet visible. Every access
completes in the cycle after the setup phase except a ``BANK_CMD`` command,
which is a ``BANK_CMD`` write with ``pstrb`` 0xF and exactly one of bits 0 and
1 set. A write with ``pstrb`` other than 0xF and every access to an unused
offset (including registers of cavities ``N_CAV`` and above) completes with
``pslverr`` and no effect, and reads 0. Counters are 32 bits and saturate.
``P`` marks a protected register.

Control and status
~~~~~~~~~~~~~~~~~~

=======  ====================  ======  ==========  ==================================================
offset   name                  access  reset       fields
=======  ====================  ======  ==========  ==================================================
0x000    ``ID``                RO      0x47514453
0x004    ``BUILD``             RO      build       3:0 N_CAV, 13:8 N_CH, 19:16 N_LAYERS, 31:24 version 1
0x008    ``SCRATCH``           RW      0           free for software
0x00C    ``STATUS``            RO      0           0 INIT_DONE, 1 armed, 2 PM frozen, 3 DMA busy
0x010    ``CAV_EN``            RW P    0           enable per cavity
0x014    ``POLICY``            RW P    0           0 DROP: drop permits while disarmed
0x018    ``STALE_LIMIT``       RW P    400         15:0 cycles
0x01C    ``SKEW_LIMIT``        RW P    192         15:0 cycles
0x020    ``DEADLINE``          RW P    784         15:0 cycles
0x024    ``DIGEST``            RW P    0           expected digest
0x028    ``SWAP``              WO      0           0 target bank, the write requests a swap
0x02C    ``ARM_STATUS``        RO      0           see below
0x030    ``CRC_RESULT``        RO      0           digest computed by the latest finished walk
0x034    ``DISARM_CAUSE``      W1C     0x1         5:0 causes
0x038    ``TRIP_HI``           RW P    0x7F        7:0 signed
0x03C    ``TRIP_LO``           RW P    0x7F        7:0 signed
0x040    ``PERSIST``           RW P    4           7:0
0x044    ``TRIP_STATUS``       RO      all ones    voted trip latch per cavity
0x048    ``CLEAR_KEY``         WO      0
0x04C    ``CLEAR_MASK``        WO      0
0x050    ``TRIP_FIFO_STAT``    RO/W1C  0           4:0 count, 8 OVF (W1C)
0x054    ``TRIP_POP``          WO      0           any write pops
0x058    ``TRIP_REC0..4``      RO      0           oldest record, to 0x068
0x06C    ``MAX_LATENCY``       RO/WC   0           15:0 largest decision latency
0x070    ``IRQ_STATUS``        W1C     0           latched events
0x074    ``IRQ_ENABLE``        RW      0           ``irq`` is the OR of status AND enable
0x078    ``IRQ_RAW``           RO      0x21        current level of each source, see below
0x07C    ``MODULE_FAULT``      W1C     0           0 FRAME
=======  ====================  ======  ==========  ==================================================

``TRIP_STATUS`` of cavities beyond ``N_CAV`` reads 0. ``ARM_STATUS`` fields:
0 armed, 1 active bank, 2 swap pending, 3 walk running, 4 walk finished and
waiting for the boundary, 5 pending target (0 while no swap is pending), and
for the latest swap that took effect 8 digest matched, 9 every enabled cavity
refilled (1 with none enabled), 10 no cause pending, 11 same bank, 12 armed
by it, and 23:16 the number of swaps taken, wrapping.

``IRQ_STATUS`` bits: 0 TRIP (a trip latch rose, whether or not its record
fitted in the FIFO), 1 STREAM (a stream fault), 2 ECC_CORR, 3 ECC_UNCORR
(also a counted schedule error), 4 DEADLINE, 5 DISARM (the armed flag fell),
6 SWAP (a swap took effect), 7 PM_FROZEN, 8 DMA_DONE, 9 DMA_ERR, 10 FIFO_OVF.
``IRQ_RAW`` gives, for the same bits, 0 any trip latched, 1 any
``FAULT_CAUSE`` or ``MODULE_FAULT`` bit set, 5 disarmed, 6 swap pending, 7
frozen, 8 ``DMA_STATUS.DONE``, 9 ``DMA_STATUS.ERROR``, 10
``TRIP_FIFO_STAT.OVF``, and 0 for the others. ``irq`` is a flop, so it
follows ``IRQ_STATUS`` and ``IRQ_ENABLE`` one cycle later.

Bank port
~~~~~~~~~

=======  ====================  ======  =====  =========================================
offset   name                  access  reset  fields
=======  ====================  ======  =====  =========================================
0x080    ``BANK_ADDR``         RW      0      0 word, 9:1 row, 16 bank
0x084    ``BANK_CMD``          WO      0      0 write ``BANK_DATA`` to the word, 1 read the word into ``BANK_DATA``
0x088    ``BANK_STATUS``       RO      0      0 latest command refused
0x0A0    ``BANK_DATA0..7``     RW      0      word bits 31:0 at 0x0A0 up to 255:224 at 0x0BC
=======  ====================  ======  =====  =========================================

A ``BANK_CMD`` write holds ``pready`` low until the bank has done the
command, at most 40 cycles after the init pass. A command to the active bank,
or with both or neither bits set, completes with ``pslverr``, sets
``BANK_STATUS.REFUSED`` and has no other effect. A
refused write to the active bank is a protected write. A write to the
inactive bank stores the word with fresh check bits. The bank of a command is
compared with the active bank as it stands in the second cycle of the access
phase. A swap can change the active bank during the access phase of a read or
of a write to the other bank, but never during that of a write to its target
(see Swap).

Post-mortem and DMA
~~~~~~~~~~~~~~~~~~~

=======  ====================  ======  =====  ==========================================================
offset   name                  access  reset  fields
=======  ====================  ======  =====  ==========================================================
0x100    ``PM_CTRL``           RW      0      0 CAPTURE, 1 UNFREEZE (write 1, reads 0)
0x104    ``PM_POST``           RW      64     8:0 records after the trip
0x108    ``PM_STATUS``         RO      0      0 frozen, 1 counting, 2 draining, 24:16 next slot
0x110    ``DMA_ADDR_LO``       RW      0      31:7 destination, 6:0 read 0
0x114    ``DMA_ADDR_HI``       RW      0      63:32 destination
0x118    ``DMA_CTRL``          WO      0      0 START
0x11C    ``DMA_STATUS``        RO/W1C  0      0 busy, 1 DONE, 2 ERROR, 3 REFUSED (1 to 3 W1C), 5:4 response
=======  ====================  ======  =====  ==========================================================

Counters
~~~~~~~~

All counters are WC with reset value 0.

=======  ==========================
offset   name
=======  ==========================
0x180    ``ECC_CORR_WBANK``
0x184    ``ECC_UNCORR_WBANK``
0x188    ``ECC_CORR_HIST``
0x18C    ``ECC_UNCORR_HIST``
0x190    ``ECC_CORR_PM``
0x194    ``ECC_UNCORR_PM``
0x198    ``TRIP_COUNT``
0x19C    ``DEADLINE_MISS``
0x1A0    ``FAULT_GAP``
0x1A4    ``FAULT_ORDER``
0x1A8    ``FAULT_STALE``
0x1AC    ``FAULT_FRAME``
0x1B0    ``MISSED_CAPTURE``
0x1B4    ``DROPPED``
0x1B8    ``EVAL_COUNT``
0x1BC    ``SCHED_ERR``
0x1C0    ``FAULT_CAV[c]``, stride 4
0x1E0    ``SAT_CAV[c]``, stride 4
=======  ==========================

Per-cavity status
~~~~~~~~~~~~~~~~~

=======  ====================  ======  =====  ====================================
offset   name                  access  reset  fields
=======  ====================  ======  =====  ====================================
0x200    ``FAULT_CAUSE[c]``    W1C     0      0 gap, 1 order, 2 stale, stride 4
0x220    ``REFILL[c]``         RO      0      refill count, stride 4
0x240    ``SCORE[c]``          RO      0      7:0 latest score, stride 4
=======  ====================  ======  =====  ====================================

``SCORE[c]`` changes in the cycle after the cavity's decision, and
``EVAL_COUNT`` increments at the end of every evaluation, after the last
score of that evaluation is visible.

Calibration
~~~~~~~~~~~

All are RW and protected. A write to a ``NORM`` register of cavity ``c``, or
to its ``CAL_KF``, ``CAL_KR``, ``CAL_KU`` or ``PHI_REF``, also restarts its
refill (see Refill). The backstop levels ``BS_*`` do not.

=============================  ==========  ======================================
offset                         reset       fields
=============================  ==========  ======================================
``0x400 + 64c + 8j``           0           ``NORM_OFF[c][j]``, s32
``0x404 + 64c + 8j``           0x1         ``NORM_SCL[c][j]``: 15:0 scale s16, 21:16 shift
``0x800 + 16c``                0           ``CAL_KF[c]``, u12.20
``0x804 + 16c``                0           ``CAL_KR[c]``, u12.20
``0x808 + 16c``                0           ``CAL_KU[c]``, u12.20
``0x80C + 16c``                0           ``PHI_REF[c]``, 15:0 angle
``0x880 + 16c``                0x7FFFFFFF  ``BS_PD[c]``, s32
``0x884 + 16c``                0x7FFFFFFF  ``BS_D[c]``, s32
``0x888 + 16c``                0x7FFFFFFF  ``BS_PR[c]``, u32
=============================  ==========  ======================================

Meeting requests
----------------

These are the outcomes where two requests meet on one register, address or
resource in the same cycle.

==========================================================  ====================================================
requests                                                    outcome
==========================================================  ====================================================
counter increment and its clear                             the counter reads the number of events of that cycle
event and W1C of the same status or cause bit               the bit stays set
trip and authorized clear of the same cavity                the trip latch stays set
two trip causes of one cavity in one cycle                  one record, cause bits ORed
clear and re-trip of one cavity before its record is read   two records, in the order of the edges
trip edges of several cavities in one cycle                 records pushed at one edge in cavity order,
                                                            the highest cavities lost when room runs out
any disarm event and swap taking effect at one edge         bank changes, flag stays clear, ``ARM_STATUS``
                                                            bit 12 is 0, the cause bit is set
``SWAP`` write while a swap is pending                      new target, walk restarts
``SWAP`` write in the cycle a swap takes effect             the old request takes effect, the new one is pending
bank port write and scrub write-back of the same word       the host data win, the write-back is dropped
bank port write to the target bank while a swap is pending  the walk restarts
bank port write to the target bank at the swap's boundary   the swap waits for a boundary after the restarted
                                                            walk, the write is stored
swap at the end of a bank command's first access cycle      the command sees the new active bank
``NORM`` or ``CAL`` write in a trigger reference cycle      the window of that cavity is not valid
``NORM`` or ``CAL`` write and evaluation end of its cavity  the count restarts, and every evaluation triggered
                                                            before the write leaves it at 0 when it ends
trip record push and ``TRIP_POP``                           both happen, the pop frees its entry first
trip record push and ``TRIP_POP`` of an empty FIFO          the pop removes nothing, every pushed record is kept
stream fault and evaluation end of the same cavity          the count restarts
schedule error and evaluation end naming the same cavity    the count restarts
two failing tag checks before an evaluation ends            ``SCHED_ERR`` counts one, each disarms
deadline miss and a decision of that evaluation             both are taken, the decision finds the flag as
                                                            it was before the miss
decision and ``MAX_LATENCY`` clear                          the new decision's figure is kept
DMA start while capture counts or runs                      refused (``DMA_STATUS.REFUSED``)
DMA start while a drain runs                                ignored
``UNFREEZE`` while a drain runs                             ignored
ring write and scrub write-back of the same word            the ring data win
post-mortem record write and scrub write-back               the record wins
two stream faults of different cavities                     both count
stall bound and a stale declaration of the same cavity      one stale fault
stall bound and a release of a window buffer                the buffers recover, the release has no further
                                                            effect
stall bound and the last expected cavity's declaration      no trigger, the open window is dropped
release of the waiting beat's buffer in stall cycle 4,095   the beat is taken in the next cycle, and no bound
                                                            cycle follows
==========================================================  ====================================================
