===============================================
Bariloche-TPG Interface Specification
===============================================

.. sectnum::

Design
======

Bariloche-TPG is a calorimeter trigger-primitive generator. For every bunch
crossing it turns four 12-bit samples per channel into one calibrated 8-bit
transverse-energy word per channel, at a fixed latency, and sends the energies
of all channels in one frame per crossing on each output lane. It keeps a raw
history of the input and returns the raw samples of accepted events in a slot
of every frame, beside the energies.

The block runs on one clock of 440 MHz. A crossing lasts 11 cycles, which are
called phases 0 to 10. Control is an APB3 slave on the same clock.

Two builds are made from the same RTL. Their constants are given in the
following table.

.. table:: Build constants

   ==================================  ===========  ===========
   Constant                            Large        Small
   ==================================  ===========  ===========
   Channels                            64           16
   Input beats per crossing            8            2
   FIR engines                         12           3
   Output lanes                        3            2
   Lane width (bits)                   64           32
   Frame length (bits, 11 beats)       704          352
   Raw slot (bits)                     144          176
   Raw samples per data slot           12           14
   Calibration LUT banks               8            2
   Latency ``LATENCY_CYCLES``          33           33
   ==================================  ===========  ===========

Every energy passes the same chain: pedestal subtraction, selection of two of
the four samples, a per-channel delay, an 8-tap FIR filter on two outputs per
crossing, a three-point peak detector, clipping, a scale shift and a
calibration lookup.

Ports
=====

All ports are synchronous to ``clk``. Inputs are sampled at the rising edge
that ends a cycle. ``lane_data`` and ``frame_start`` are driven from
registers. ``prdata``, ``pready`` and ``pslverr`` come from registers through
gating by ``presetn`` and ``rst_n``, so they have combinational paths from
those two inputs. The ports of the top level ``btp_top`` are listed in the following table.

.. table:: Top-level ports

   ====================  ======  ============  ==========================================
   Port                  Dir     Width         Function
   ====================  ======  ============  ==========================================
   ``clk``               in      1             Core and APB clock, 440 MHz
   ``rst_n``             in      1             Core reset, synchronous, active low
   ``presetn``           in      1             APB and configuration reset, synchronous, active low
   ``adc_data``          in      384           One input beat, eight channels of four samples
   ``adc_valid``         in      1             ``adc_data`` carries a beat
   ``adc_strobe``        in      1             Crossing strobe, with beat 0
   ``cmd_bcr``           in      1             Crossing-counter reset command
   ``cmd_l1a``           in      1             Level-1 accept command
   ``cmd_test_pulse``    in      1             Test-pulse command
   ``cmd_resync``        in      1             Resync command
   ``psel``              in      1             APB select
   ``penable``           in      1             APB enable
   ``pwrite``            in      1             APB write
   ``paddr``             in      20            APB byte address
   ``pwdata``            in      32            APB write data
   ``prdata``            out     32            APB read data
   ``pready``            out     1             APB ready
   ``pslverr``           out     1             APB error
   ``lane_data``         out     L x W         Lane ``l`` on bits ``[l*W +: W]``
   ``frame_start``       out     1             Beat 0 of a frame on every lane
   ====================  ======  ============  ==========================================

Input beats
-----------

Beat ``k`` of a crossing carries channels ``8k`` to ``8k+7``. Channel ``8k+i``
occupies ``adc_data[48*i +: 48]``, and its sample ``s`` (0 to 3, in time order)
occupies ``adc_data[48*i + 12*s +: 12]``. Beat 0 arrives with ``adc_strobe``
in phase 0, and beat ``k`` arrives in phase ``k`` with ``adc_valid`` high. In
the other phases ``adc_valid`` is low.

In this document ``T(n)`` is the cycle in which beat 0 of crossing ``n`` is at
the ports, and ``T(n) + x`` is the cycle ``x`` cycles later.

Lanes
-----

Every lane carries one 11-beat frame per crossing. Beat ``b`` of a frame is on
the lane in cycle ``F + b``, where ``F`` is the cycle in which ``frame_start``
is high. The lanes of a build are always aligned. When no frame is being sent
the lanes are idle: ``lane_data`` is zero and ``frame_start`` is low.

Clocks and resets
=================

``rst_n`` and ``presetn`` are synchronous and active low. Either can be
asserted alone. What each does is given in the following table.

.. table:: Resets

   =================================  ====================================  ===================================
   State                              ``rst_n`` low                         ``presetn`` low
   =================================  ====================================  ===================================
   Crossing timer                     Unlocked, crossing counter 0          Unchanged
   Trigger pipeline, warm-up          Emptied, warm-up restarts             Unchanged (channels become masked)
   Lanes                              Idle from the next cycle              Unchanged
   Status flags and counters          Cleared                               Unchanged
   Configuration registers            Unchanged                             Defaults (every channel masked)
   APB slave                          Works, core memories give PSLVERR     Accepts nothing, ``pready`` low
   Playback                           Run ended, disarmed                   Unchanged (a run keeps its length)
   LUT and other memory contents      Unchanged                             Unchanged
   =================================  ====================================  ===================================

While ``rst_n`` is low, the timing commands and input beats are ignored and the
lanes are idle. A frame in progress when ``rst_n`` falls is cut. After
``rst_n`` rises, the block waits for a strobe to lock the timer (section
Crossing timing).

The core memories are the calibration LUT, the test memory and the two
histories. An APB access to one of them whose setup cycle has ``rst_n`` low
completes with PSLVERR in its first access cycle. An access that is past its
setup cycle and has not completed when ``rst_n`` falls completes with PSLVERR
in the first cycle with ``rst_n`` low, whatever cycle its completion was due
in, and a read then returns zero.

While ``presetn`` is low, ``pready``, ``pslverr`` and ``prdata`` are low and no
transfer completes. A transfer in progress when ``presetn`` falls is lost and
must be started again. A transfer lost in its first access cycle may already
have started its memory access, so a write that it carried may or may not be
performed. A memory access that the lost transfer had already started still
runs to its end, which comes at most the limit of its window
after the first access cycle of the lost transfer. A transfer whose setup phase
is in the first cycle after ``presetn`` rises completes normally, with one
exception. A transfer to the same memory that finds such an access unfinished
waits for it, and its limit then counts from the second cycle after the last
cycle of that access when this is later than its first access cycle. Such a
transfer is also checked again in the cycle in which it starts the memory, so
a test-memory access is refused with PSLVERR in that cycle when
``STATUS.PLAYBACK`` is set. The trigger path keeps running while
``presetn`` is low. Because the defaults mask every channel, the energies of
every crossing whose beats enter after the reset are zero.

Crossing timing
===============

Timer lock
----------

The block has one crossing timer with phases 0 to 10. After ``rst_n`` rises
the timer is unlocked, input beats are ignored and the lanes are idle. The
first ``adc_strobe`` locks the timer. The cycle of that strobe is phase 0, and
the crossing it starts is the first crossing processed. From then on the timer
runs freely, and every later crossing starts at the next phase 0.

Input errors
------------

The following conditions are input errors while the timer is locked and no
resync is pending. Each cycle with at least one of them increments
``INPUT_ERR_COUNT`` by one and sets ``STATUS.INPUT_ERROR``. They never move
the timer.

* ``adc_strobe`` high in a phase other than 0.
* ``adc_strobe`` low in phase 0 (missing strobe).
* ``adc_valid`` low in a beat phase (0 to 7 in the large build, 0 to 1 in the
  small build). The missing beat is processed as if all its samples were 0.
* ``adc_valid`` high in a phase that is not a beat phase.

Timing commands
---------------

The commands ``cmd_bcr``, ``cmd_l1a``, ``cmd_test_pulse`` and ``cmd_resync``
are sampled in every cycle while the timer is locked. Their rules are the
following.

* A cycle with more than one command high is a command error. All its
  commands are ignored, ``CMD_ERR_COUNT`` increments and
  ``STATUS.CMD_ERROR`` is set.
* ``cmd_bcr``, ``cmd_l1a`` and ``cmd_test_pulse`` act only in phase 0. A
  single one of them high in another phase is a command error, is ignored and
  is counted likewise.
* ``cmd_resync`` alone is accepted in every phase, so that a block whose timer
  has drifted out of phase can always be recovered.

Before the timer locks, and while ``rst_n`` is low, every command is ignored
and nothing is counted, except that a resync alone before lock is accepted and
has no effect on the timer.

The effect of each accepted command is given in the following table.

.. table:: Timing commands

   ==================  ==========================================================================
   Command             Effect
   ==================  ==========================================================================
   BCR                 The crossing that starts in this phase 0 gets number ``BCR_OFFSET``. If
                       the number it would have had without the BCR differs, ``STATUS.MISALIGNED``
                       is set and ``MISALIGN_COUNT`` increments.
   L1A                 ``L1A_COUNT`` increments and one event is allocated in the readout.
   Test pulse          If playback is armed, a run starts with a following crossing (section Playback).
   Resync              A resync becomes pending (see Resync). The readout drops every event not yet
                       in transmission and clears the event number.
   ==================  ==========================================================================

Crossing counter
----------------

Every crossing processed has a 12-bit crossing number, sent in its frame
header. The locking crossing gets number 0, or ``BCR_OFFSET`` if a BCR comes
with its strobe, and no misalignment is checked for it. Each following phase 0
of the timer starts a crossing whose number is the previous number plus one,
or 0 when the previous number equals ``ORBIT_LEN`` - 1 or 4095. A BCR replaces
that number by ``BCR_OFFSET``.

Resync
------

An accepted resync makes the timer re-check the next strobe. From the cycle
after the resync until that strobe, no input error is detected. A strobe in the
same cycle as the resync belongs to the old timing. It ends a resync that was
already pending, and the new resync re-checks the strobe after it. The next
strobe then acts as follows.

* A strobe at phase 0 ends the pending resync and changes nothing else.
* A strobe at another phase, in cycle ``t``, re-locks the timer. Cycle ``t``
  is phase 0 of the re-locking crossing ``r``, whose number is the previous
  crossing's number plus one. A frame whose ``frame_start`` is at or before
  ``t + 3`` is sent whole. No other frame of a crossing before ``r`` is sent.
  For the timing commands, cycle ``t`` is phase 0.
  The lanes are idle until the frame of crossing ``r``, which starts at the
  usual latency. The energies of crossings ``r`` to ``r + 15`` are zero
  (warm-up).

The crossing number counts every phase 0 of the timer. With a strobe shifted
late, the old timer may pass one more phase 0 before the re-locking strobe,
and that phase 0 is counted too.

Trigger path
============

Sample conditioning
-------------------

For every crossing processed, each enabled channel ``c`` takes its four raw
samples ``r0`` to ``r3`` from its beat and computes the following.

* The phase-select bit ``PHASE_SEL`` keeps samples 0 and 2 (value 0) or
  samples 1 and 3 (value 1). They are called ``y[2n]`` and ``y[2n+1]`` for
  crossing ``n``.
* Each kept sample becomes ``r - PEDESTAL``, a 13-bit signed value.
* Each kept sample has a saturation flag, set when its raw value is 4095.

A channel with delay ``d`` (``DELAY``, 0 to 7) uses, in crossing ``n``, the
two conditioned samples and flags of crossing ``n - d``. Only the crossings in
which the channel was enabled are stored, and the warm-up (below) covers the
crossings that were not.

FIR filter
----------

Each channel has two coefficient banks of eight 10-bit signed taps ``a[0]`` to
``a[7]``. Tap 0 multiplies the newest sample. For crossing ``n`` the channel
computes two outputs with the bank ``B(n)`` active for that crossing::

   f[m] = sum over k = 0..7 of a[k] * y[m - k],   for m = 2n and m = 2n + 1

Every output is exact, 26 bits signed. Output ``m`` carries a saturation flag
that is set when any of ``y[m-7]`` to ``y[m]`` is flagged.

The FIR work is done by time-multiplexed engines. Job ``j = 2c + h`` computes
output ``2n + h`` of channel ``c`` and runs on engine ``j mod E`` in schedule
cycle ``s = floor(j / E)``, where ``E`` is the number of engines. Schedule
cycle ``s`` of crossing ``n`` is cycle ``T(n) + 5 + s``. Each enabled channel
is served exactly once per half-crossing, and the jobs of masked channels are
skipped.

Coefficient banks
-----------------

The active bank is one bit for the whole block, 0 after ``presetn``, which
also drops a pending swap. ``rst_n`` changes neither. Writing 1
to ``BANK_SWAP.SWAP`` requests a swap. The request sets ``STATUS.SWAP_PENDING``
and takes effect for the first crossing ``n`` with ``T(n) + 3`` at or after
the access cycle of the write, so both outputs of a crossing always use one
bank. A second request that applies to the same crossing as a pending one has
no further effect. A request with its access cycle at ``T(n) + 4`` therefore
applies to crossing ``n + 1``, also when a swap for crossing ``n`` has not yet
made its bank active. The bank of each crossing is sent in its frame header.

Crossing ``n`` takes the bank that is active in cycle ``T(n) + 5``, its first
schedule cycle, for both outputs and for its frame header. A swap that applies
to crossing ``n`` makes the other bank active from that cycle. ``presetn`` low
in cycle ``c`` makes bank 0 active from cycle ``c + 1``. Crossing ``n``
therefore has bank 0 when ``presetn`` is low in any cycle from ``T(n - 1) + 5``
to ``T(n) + 4``, unless a swap request with a later access cycle applies to
``n``. A ``presetn`` that is first low at ``T(n) + 5`` or later leaves crossing
``n`` the bank it had and acts from crossing ``n + 1``.

The peak decision of the first crossing after a swap compares outputs of both
banks. This is intended and is not suppressed.

A write to a coefficient of the active bank applies to every job whose
schedule cycle comes after the access cycle of the write (that is, the job in
schedule cycle ``s`` of crossing ``n`` uses the new value when the access cycle
is at or before ``T(n) + 4 + s``). Software that needs every output of a
crossing to use one coefficient set writes the inactive bank and swaps.

Peak detection
--------------

Output ``m`` of a channel fires when ``f[m] > f[m-1]`` and
``f[m] >= f[m+1]``. For the first crossing after ``rst_n``, the outputs of the
crossing before are taken as 0 with clear saturation flags. The energy of crossing ``n`` is taken from outputs
``2n - 1`` and ``2n``, of which at most one can fire. If neither fires the
energy is 0.

Energy
------

The fired output ``f`` gives the LUT address as follows.

#. Clip: ``v = max(f, 0)``.
#. Scale: ``v = floor(v / 2^SCALE)`` with ``SCALE`` from 0 to 15.
#. Saturate: ``a = min(v, 1023)``.

If ``a`` is 0 the energy is 0 and the LUT is not read. Otherwise the energy is
entry ``a`` of the channel's calibration LUT. Entry 0 is never used.

Saturation override
-------------------

A fired output whose saturation flag is set and whose LUT address is non-zero
is forced to energy 255, but only once per run of saturated windows. Each
channel keeps one bit ``USED``, cleared by ``rst_n``, at re-lock, and in every
crossing in which the channel is masked. The outputs ``2n - 1`` and ``2n`` are
then visited in that order, each as follows.

#. If the output's saturation flag is clear, ``USED`` is cleared.
#. Otherwise, if the output fires with a non-zero LUT address and ``USED`` is
   clear, the energy is forced to 255 and ``USED`` is set.

A fired output whose flag is set while ``USED`` is set takes its normal LUT
value. ``USED`` follows these steps in warm-up crossings too. A saturated flat top therefore fires exactly once, and an undershoot or
a noise peak later in the same saturated window is not raised to 255.

Warm-up
-------

Each channel has a warm-up count. It is set to 16 by ``rst_n``, at re-lock
(for crossing ``r``), and in every crossing in which the channel is masked. In
every crossing in which the channel is enabled and the count is non-zero, the
energy is forced to 0 and the count decrements. The first 16 crossings of an
enabled channel after a core reset, a re-lock or an unmask therefore give
energy 0, which covers the delay line, the filter window and the peak
decision.

Masking
-------

A channel is enabled when its ``MASK`` bit is 0. A masked channel stores no
sample, runs no FIR job, reads no LUT entry and has energy 0 in every frame.

Frames
======

Latency
-------

Beat 0 of the frame of crossing ``n`` leaves the block exactly
``LATENCY_CYCLES`` = 33 cycles after the last input beat of crossing ``n``.
``frame_start`` is therefore high in cycle ``T(n) + 7 + 33`` in the large build
and ``T(n) + 1 + 33`` in the small build. The latency is the same for every
channel, coefficient set and lane mode. A channel with delay ``d`` carries in
the frame of crossing ``n`` the energy computed from the samples of crossing
``n - d``.

Layout and bit order
--------------------

A frame is a vector of ``11 x W`` bits, where ``W`` is the lane width. Its most
significant bit is sent first: beat ``b`` carries bits
``[11W - 1 - W*b -: W]`` of the vector. The fields follow in this order, most
significant first.

.. table:: Frame fields

   ================  =============  =============  ===================================
   Field             Large (bits)   Small (bits)   Content
   ================  =============  =============  ===================================
   Header            32             32             See Header
   Energy            512            128            Channel 0 first, 8 bits each
   Raw slot          144            176            See Raw slots
   CRC               16             16             CRC-16 of all preceding bits
   ================  =============  =============  ===================================

In the large build, beat 0 holds the header and the energies of channels 0 to
3. In the small build, beat 0 holds the header and beats 1 to 4 hold the
energies.

Header
------

The header fields are given in the following table. A sticky flag shows its
status bit as an APB read with its access cycle at ``frame_start - 3`` would
return it. An input error, command error or misaligned BCR at the ports in
cycle ``t`` sets its status bit from cycle ``t + 2``, and a W1C write clears it
from the cycle after its access cycle.

.. table:: Header fields

   ========  ==================  ============================================================
   Bits      Field               Meaning
   ========  ==================  ============================================================
   31:20     XING                Crossing number
   19:18     MODE                This lane's mode (0 filtered, 1 raw-only)
   17:16     LANE                Lane number
   15        RAW_VALID           The raw slot carries event data
   14        RAW_FIRST           The raw slot is the header slot of an event
   13        RAW_LAST            The raw slot is the last slot of an event
   12        OVERFLOW            An accept was dropped since the previous frame
   11        FROZEN              The raw history is frozen
   10        PLAYBACK            The crossing was taken from the test memory
   9         BANK                Coefficient bank of the crossing
   8         WARMUP              An enabled channel's energy was forced to 0 by warm-up
   7         SATURATED           An energy of the crossing was forced to 255
   6         MISALIGNED          Sticky ``STATUS.MISALIGNED``
   5         INPUT_ERROR         Sticky ``STATUS.INPUT_ERROR``
   4         CMD_ERROR           Sticky ``STATUS.CMD_ERROR``
   3:0       Reserved            Zero
   ========  ==================  ============================================================

CRC
---

The CRC is CRC-16 with polynomial 0x1021 and initial value 0xFFFF, no
reflection and no final inversion (the check value of the ASCII string
``123456789`` is 0x29B1). It covers every frame bit before it, most significant
first.

Lane modes
----------

Each lane has a mode in ``LANE_MODE``. The modes of all lanes are captured once
per frame, in the cycle ``frame_start - 3``, and the captured set decides the
content of that frame on every lane. A write whose access cycle is at or before
``frame_start - 4`` applies to that frame.

.. table:: Lane modes

   ======  ============  ====================================================================
   Code    Mode          Lane content
   ======  ============  ====================================================================
   0       Filtered      Header, energies, this lane's raw slot, CRC
   1       Raw-only      Header, energy field zero, this lane's raw slot, CRC
   2       Constant      Every beat is ``LANE_CONST`` repeated to the lane width
   3       PRBS-31       Every bit follows the lane's own PRBS-31 sequence
   ======  ============  ====================================================================

The PRBS-31 sequence obeys ``bit[t] = bit[t - 31] XOR bit[t - 28]``. Bits are
taken in time order, most significant bit of a beat first. Each lane has its
own generator. It advances one beat per frame beat while the lane is in PRBS-31
mode and holds otherwise, so the sequence continues across frames. Its state
after ``rst_n`` is all ones. A receiver checks it by self-synchronising.

Raw slots
---------

Each framed lane carries one raw slot of the event stream (section Event
stream),
with its flags in the header.

Raw path
========

Raw history
-----------

The raw history keeps the input beats of the last 256 processed crossings in a
ring. Each beat is one 384-bit word, with the samples of masked channels
replaced by zero, so a crossing takes 8 words in the large build and 2 in the
small build. Ring position ``p`` (0 to 255) holds the crossing recorded ``p``
positions after the first one recorded following a core reset, modulo 256. A
beat whose channels are all masked is not written.

Each word has a map bit. It is set when the word is written and cleared when
its beat is skipped because every channel was masked, so a word whose map bit
is clear reads as zero over APB and in events. Beat 0 of a crossing also clears
the map bits of the other beats at its position. ``rst_n`` and an unfreeze
clear the whole map.

Spy history
-----------

The spy history keeps, for the last 128 processed crossings, both FIR outputs
of every channel after its scale shift (an arithmetic right shift by
``SCALE``), saturated to 16 bits signed, and the channel's energy. A masked
channel records zeros.

A crossing is stored as 11 words, one per schedule cycle, and each word holds
the channels that complete in its cycle. A word whose values are all zero is
not written, which includes every word whose channels are all masked. Each word
has a map bit. It is set when the word is written and cleared when the word is
skipped, and a word whose map bit is clear reads as zero. ``rst_n`` clears the
whole map, so the spy history reads as zero until it has recorded. An unfreeze
keeps the map.

Freeze
------

Each history freezes on an accept, if enabled in ``FREEZE_CFG``, or on a
software trigger through ``FREEZE_CMD``, in crossing ``a``. A software trigger
belongs to the crossing ``n`` with ``T(n)`` at or before its access cycle and
``T(n+1)`` after it. A software trigger whose access cycle comes after
``rst_n`` rises and before the strobe that locks the timer belongs to the
crossing before the locking crossing, so that history records the locking
crossing and then stops. A ``FREEZE_CMD`` write whose access cycle comes while
``rst_n`` is low has no effect. A frozen history records crossing ``a + 1`` and
then stops writing, so the triggering accept's own event is always recorded
whole. A trigger while frozen has no effect. Section Crossings cut by a re-lock
gives the case of a re-lock that cuts crossing ``a + 1``.

A raw trigger acts only in a crossing that the raw history records, and only
when no earlier raw trigger has acted since the last core reset or the last raw
unfreeze that took effect. Any other raw trigger has no effect, which includes
a trigger in crossing ``a`` or ``a + 1`` of an earlier trigger and a trigger
while a raw unfreeze waits. The crossing ``n`` with which a raw unfreeze takes
effect is recorded, so a raw trigger in it acts (an accept at ``T(n)``, or a
software trigger with its access cycle from ``T(n)`` on), although
``STATUS.RAW_FROZEN`` is still set in ``T(n)`` and ``T(n) + 1``.

Software unfreezes each history through ``FREEZE_CMD``. The spy history starts
recording again with a whole crossing, chosen by the access cycle of the
request. The unfreeze of the raw history is held pending, with recording
stopped and the map kept, until every event accepted before the request has
been copied. Then the map is cleared and recording starts again with the next
crossing. ``STATUS.RAW_FROZEN`` stays set while the unfreeze is pending.
``rst_n`` unfreezes both histories.

``STATUS.RAW_FROZEN`` is set from cycle ``T(a+1) + BEATS + 2``, when the last
beat of crossing ``a + 1`` has been written, and ``STATUS.SPY_FROZEN`` from
cycle ``T(a+1) + 26``, when its last spy word has been written. A raw unfreeze
waits for the events accepted before its access cycle and not dropped. Let
``W`` be the cycle from which the last of them counts as copied (section
Events). The unfreeze takes effect with the first crossing ``n`` whose
``T(n)`` is at or after both the access cycle of the request and ``W``.
Crossing ``n`` is recorded, and the status is clear from cycle ``T(n) + 2``.
When those events are all copied before the access cycle, ``n`` is thus the
first crossing that starts at or after it.
A raw unfreeze acts only when ``STATUS.RAW_FROZEN`` is set in the cycle after
its access cycle and no earlier raw unfreeze waits. Otherwise it has no effect,
so an unfreeze sent before a freeze has set the status leaves the history to
freeze.

A spy unfreeze acts only when ``STATUS.SPY_FROZEN`` is set in the cycle after
its access cycle and no earlier unfreeze is waiting for its crossing. Otherwise
it has no effect. The spy history resumes with the first crossing ``n`` for
which ``T(n) + 12`` is at or after the access cycle. When the access cycle is
``T(m)`` or ``T(m) + 1``, this is crossing ``m - 1``, and otherwise it is the
crossing ``m`` with ``T(m)`` before the access cycle and ``T(m+1)`` after it.
Crossing ``n`` and every later crossing are recorded, and no crossing between
the freeze and ``n`` is. ``STATUS.SPY_FROZEN`` is clear from cycle
``T(n) + 15``, and a trigger acts again from that cycle on. This holds for a
software trigger whose access cycle is at or after ``T(n) + 14`` and for an
accept in crossing ``n + 2`` or later.

The spy history records a crossing whole or not at all. Recording stops after
the last word of a crossing and starts with the first word of a crossing, so a
ring position never holds words of two crossings. A re-lock is the only event
that cuts a crossing, and section Crossings cut by a re-lock gives its effect.

APB reads a history only while it is frozen. A history read is decided first
by the frozen status of its history in its first access cycle ``A``, which is
the value that a ``STATUS`` read with its setup cycle in ``A`` returns. If the
status is clear, the read completes with PSLVERR in cycle ``A + 1``. If it is
set, the read takes its word in a later cycle ``g``, and the status in cycle
``g`` decides the outcome. When the status is still set in ``g``, the read
returns the word that the frozen history holds (zero when its map bit is
clear). When an unfreeze has cleared it by ``g``, the read completes with
PSLVERR and returns no data. Cycle ``g`` and the cycle of ``pready`` are given
in the following table.

.. table:: History reads of a frozen history

   ========  ==============================================  ===============  ==========================
   History   Cycle ``g`` in which the word is taken          ``pready``       PSLVERR when ``A`` is
   ========  ==============================================  ===============  ==========================
   Raw       First cycle after ``A`` that lies in            ``g + 3``        ``T(n-1) + BEATS + 1`` to
             ``T(m) + 2`` to ``T(m) + BEATS + 1`` of a                         ``T(n) + 1``
             crossing ``m``, or ``A + 11`` if that is
             earlier
   Spy       ``A + 2``                                       ``A + 5``        ``T(n) + 13`` or
                                                                              ``T(n) + 14``
   ========  ==============================================  ===============  ==========================

In the last column ``n`` is the crossing with which the unfreeze restarts
recording, so ``STATUS.RAW_FROZEN`` is clear from ``T(n) + 2`` and
``STATUS.SPY_FROZEN`` from ``T(n) + 15``. The column follows from the second
one when no re-lock is near, and a read with an earlier ``A`` returns its
word. A re-lock that starts crossing ``m + 1`` before ``T(m) + BEATS + 1``
ends the raw cycles of crossing ``m`` at ``T(m + 1)``. A freeze or trigger never
changes a read whose status was decided in ``A``. For a read held back by a
request that ``presetn`` cut (section Clocks and resets), the cycle in which it
starts the memory takes the place of ``A``. Without a re-lock the first raw
cycle of the table comes at most ``12 - BEATS`` cycles after ``A``, so
``A + 11`` is taken only when re-locks keep the timer away from those
cycles. A raw read therefore has ``pready`` high at most 14 cycles after its
first access cycle and a spy read 5 cycles after it, within the limit of 16
cycles for every history read.
``RAW_POS`` and ``SPY_POS`` give the ring position and crossing number of the
last crossing recorded, so software can find a crossing in the ring.

Crossings cut by a re-lock
--------------------------

A re-locking strobe in cycle ``t`` (section Resync) cuts the crossings of the
old timing that are still in progress. For a crossing ``n`` that started before
``t``, the input beats from beat ``t - T(n)`` on are missing when ``t`` is
before ``T(n) + BEATS``. The FIR schedule of crossing ``n`` runs from
``T(n) + 5`` to ``T(n) + 15``. A strobe from ``T(n) + 1`` to ``T(n) + 4``
keeps crossing ``n`` from the FIR engines, and a strobe from ``T(n) + 5`` to
``T(n) + 14`` cuts its schedule. The effect on the histories is given in the
following table.

.. table:: Histories at a re-lock

   ==================================  ==================================================
   Case                                Effect
   ==================================  ==================================================
   Raw beats of crossing ``n`` cut     The beats that arrived are recorded. The missing
                                       beats read as zero over APB and in events, as
                                       masked beats do. ``RAW_POS`` never names ``n``.
   Spy schedule of ``n`` cut           ``n`` is not recorded. Its ring position reads as
                                       zero in every word, and ``SPY_POS`` never names it.
   ``n`` kept from the FIR engines     ``n`` is not recorded, and its ring position keeps
                                       the crossing recorded there before.
   ==================================  ==================================================

An event counts a crossing whose raw beats were cut as recorded when a crossing
before it has been recorded whole since the last core reset or unfreeze.
Otherwise the crossing counts as not recorded, its samples are zero and the
event is incomplete. In both cases the event never delivers samples of an
older crossing in place of the missing beats.

A freeze whose crossing ``a + 1`` a re-lock keeps from being recorded whole
does not stop after it. The history goes on to the next crossing that it
records whole, normally the re-locking crossing, stops after it and sets its
frozen status as section Freeze gives for ``a + 1``.

A spy unfreeze whose crossing ``n`` is cut still resumes with ``n``, so
``STATUS.SPY_FROZEN`` is clear from ``T(n) + 15``, but ``n`` is not recorded
and recording goes on with the crossings after it. If ``n`` is kept from the
FIR engines, the spy history resumes with the re-locking crossing instead.

Events
------

Each accepted L1A in crossing ``a`` latches ``LOOKBACK`` (``LB``, 0 to 200) and
``NSAMPLES`` (``N``, 2 to 8) and takes the next event number (16 bits, cleared
by ``rst_n`` and by a resync). The event holds, for every channel, ``N`` raw
samples: samples 0 to 3 of crossing ``a - LB`` and then, when ``N`` is above 4,
samples 0 to ``N - 5`` of crossing ``a - LB + 1``. Each sample is the recorded
value, or zero when its word's map bit is clear or its crossing was not
recorded.

Up to eight events wait in the derandomizer, counted from the accept until the
event's last slot is sent. An accept that finds eight events is dropped. It
increments ``OVERFLOW_COUNT`` and sets ``STATUS.OVERFLOW``, and ``OVERFLOW`` is
set on every lane of the first frame whose ``frame_start`` is at or after
``T(a) + 5``. The counter takes the drop in cycle ``T(a) + 2``, so a clear of
``OVERFLOW_COUNT`` whose access cycle is at or before ``T(a) + 2`` leaves the
drop counted. A dropped accept still takes its event number, so a receiver
sees the gap.

An event is incomplete when one of its crossings was not recorded: before the
first crossing recorded after a core reset or an unfreeze, or after the last
crossing recorded before a freeze. Masked beats do not make an event
incomplete.

Events are copied from the raw history in accept order. Copying never waits on
a frozen history, and a copy reads the words of one crossing only after that
crossing has been recorded. Every event is copied within 48 crossings of its
accept, before its crossings can be overwritten, because ``LB`` is at most 200.

The copy cycles are the cycles that follow a cycle of phase 9, 10 or 0, which
are ``T(m) - 1``, ``T(m)`` and ``T(m) + 1`` of every crossing ``m`` when no
re-lock is near. A copy cycle carries no word when it follows an accepted
resync at the ports, when a raw history read takes it as its cycle
``A + 11`` (section Freeze), or when the raw history writes a beat in it. A
write meets a copy cycle only after a re-locking strobe in cycle ``t`` from
``T(n) + 1`` to ``T(n) + BEATS``, where ``n`` is the last crossing started
before ``t``. The copy cycle ``t + 1`` then carries no word when beat
``t - T(n) - 1`` of ``n`` is written, which is when the history records ``n``
and the beat has an enabled channel. In the small build ``t + 1`` is thus
``T(n) + 2`` or ``T(n) + 3``, and in the large build one of ``T(n) + 2`` to
``T(n) + 9``. Every other copy cycle carries one word of the oldest event not
yet copied, ``BEATS`` words for an event with ``N`` at most 4 and
``2 x BEATS`` otherwise, from the first copy cycle at or after ``T(a) + 2``.
While ``STATUS.RAW_FROZEN`` is clear, an event also waits until a crossing at or
after its last crossing ``x`` has been recorded whole since the last core
reset or unfreeze, which for ``x`` itself is from ``T(x) + BEATS + 2``. An
event counts as copied from cycle ``C + 3``, where ``C`` is the copy cycle of
its last word. A resync at the ports in cycle ``c`` ends every copy in
progress, and the events that it drops before they count as copied then
count as copied one at a time, one per cycle from ``c + 3`` on, except in a
cycle ``C + 3`` of another event.

Event stream
------------

Every event is sent as one header slot and then its data slots, in accept
order. The header slot has the fields of the following table, most significant
first, and zero in its remaining bits.

.. table:: Event header slot

   ========  ========================================
   Bits      Field
   ========  ========================================
   12        Crossing number of the accept
   16        Event number
   8         ``LB``
   4         ``N``
   1         Incomplete
   ========  ========================================

The data slots carry the event's samples in order: channel 0 samples 0 to
``N - 1``, then channel 1, up to the last channel, including masked channels
as zeros. Each slot holds 12 samples (large build) or 14 samples (small
build), the first in the most significant 12 bits. The last slot is padded
with zeros, and so are the 8 spare bits of a small-build slot. An event has
``ceil(N x channels / samples per slot)`` data slots.

In each frame the lanes in filtered or raw-only mode, in lane order, take the
next slots of the stream, as many as the readout has ready. A lane without a
slot carries a zero raw slot with ``RAW_VALID`` clear. ``RAW_FIRST`` marks the
header slot and ``RAW_LAST`` the last data slot of an event. The lane modes are
the set captured for the frame (section Lane modes), so a mode change never
loses or invents a slot. The readout does not advance while no frame is sent.

A slot is ready for a frame when it is ready in cycle ``frame_start - 3``. For
an event that finds the readout idle, the cycles from which its header slot and
its first data slot are ready are exact. An event accepted in crossing ``a``
finds the readout idle when every earlier event has had its last slot in a
frame whose ``frame_start - 3`` is before ``T(a)``, every crossing of the event
is recorded, and no resync, re-locking strobe or core reset comes after
``T(a)`` and before its first data slot is sent. The cycles are found as
follows.

#. The copy cycles are ``T(m) - 1``, ``T(m)`` and ``T(m) + 1`` of every
   crossing ``m``, and the drain cycles are ``T(m) + 4`` to ``T(m) + 11``.
#. Let ``x`` be the last crossing of the event, ``a - LB`` when ``N`` is at
   most 4 and ``a - LB + 1`` otherwise. The copy takes one word in each copy
   cycle, ``BEATS`` words when ``N`` is at most 4 and ``2 x BEATS`` otherwise.
   It starts in the first copy cycle at or after both ``T(a) + 2`` and
   ``T(x) + BEATS + 2``. Let ``C`` be the cycle of its last word.
#. The header slot is ready from cycle ``H = C + 4``.
#. The first data slot is ready from cycle ``D = i + 5``, where ``i`` is the
   first drain cycle at or after ``H`` when ``N`` is at most 4, and the second
   one otherwise.

For example, in the small build an event with ``N`` = 4 and ``LB`` = 1 has
``C = T(a + 1)``, ``H = T(a + 1) + 4`` and ``D = T(a + 1) + 9``, so both slots
are in the frame whose ``frame_start`` is ``T(a + 1) + 12`` when both lanes are
framed. The other data slots, and the slots of an event that does not find the
readout idle, have no ready cycle of their own. They keep the order and content
given above and the copy bound of section Events.

A resync drops every event whose header slot has not been sent. For a resync
at the ports in cycle ``c``, a header slot counts as sent when its frame has
``frame_start`` at or before ``c + 3``, because the slots of that frame are
taken in cycle ``frame_start - 3``. An event whose header slot was sent and
whose last slot was not is in transmission, and it finishes.

Playback
========

Runs
----

The test memory holds 32 crossings of input beats, loaded over APB while
playback is stopped. A playback run replaces the input beats of consecutive
crossings by the beats of the test memory. ``PLAYBACK_CFG.XINGS`` gives the
number of crossings of a run minus one (``P = XINGS + 1``, 1 to 32), and
``PLAYBACK_CFG.LOOP`` makes the run repeat until it is stopped. Both fields are
taken when a run starts, so a later write or a ``presetn`` does not change a
run in progress.

A run that starts with crossing ``s`` plays crossing ``s + i`` from test-memory
crossing ``i`` (once) or ``i mod P`` (loop). A run without loop ends after
crossing ``s + P - 1``. Crossings are counted by the timer, not by their
crossing numbers, so a BCR does not move a run. Every crossing of the timer
counts, including the re-locking crossing after a resync. When a re-lock cuts a
played crossing short, its remaining beats are not played, as for ADC beats.

Beat ``k`` of a played crossing ``n`` is processed exactly as if ``adc_data``
had held it with ``adc_valid`` high in cycle ``T(n) + k``. The ADC data of a
played crossing is ignored. The timer still follows ``adc_strobe``, and input
errors are still detected at the ports, so a missing ``adc_valid`` in a played
crossing is counted but does not change the played beat. Masking, the raw
history, events and the spy history treat played beats like ADC beats. The frame
of a played crossing has ``PLAYBACK`` set in its header.

Start and stop
--------------

A run starts in one of two ways.

* A write of 1 to ``PLAYBACK_CMD.START`` with access cycle ``c`` starts a run
  with the first crossing ``s`` for which ``c`` is at or before ``T(s) - 2``.
  It has no effect when ``STATUS.PLAYBACK`` is set in cycle ``c`` or ``c + 1``.
  ``STATUS.PLAYBACK_ARMED`` is not changed.
* A write of 1 to ``PLAYBACK_CMD.ARM`` sets ``STATUS.PLAYBACK_ARMED``. An
  accepted test pulse in crossing ``t`` while armed starts a run with the
  first crossing ``s`` for which ``T(s)`` is at or after ``T(t) + 3``, and
  clears ``STATUS.PLAYBACK_ARMED``. This is crossing ``t + 1`` unless a re-lock
  starts a crossing one or two cycles after the pulse (section Test memory).
  The pulse finds playback armed when the access cycle of the ``ARM`` write is
  at or before ``T(t)``. It has no effect when ``STATUS.PLAYBACK`` is set in
  cycle ``T(t) + 1``, so a pulse in the first crossing after a run can start
  the next run.

A write with both ``START`` and ``ARM`` set starts a run and arms playback for
a later test pulse. When a ``START`` write with access cycle ``T(t)`` and the
test pulse of crossing ``t`` start a run together, the run starts as for the
test pulse. ``PLAYBACK_CFG`` is taken in the access cycle of the
``START`` write, or in cycle ``T(t)`` for a run started by a test pulse, from
the value the register holds in that cycle. A write to it applies to the run
when its access cycle comes before that cycle.

A write of 1 to ``PLAYBACK_CMD.STOP`` with access cycle ``c`` clears
``STATUS.PLAYBACK_ARMED`` and ends a run, whether it is playing or has been
started and not yet played, so that the first crossing ``e`` for which ``c`` is
at or before ``T(e) - 2`` and every later crossing come from the ADC again. A
``STOP`` with access cycle at or before ``T(t)`` also keeps the test pulse of
crossing ``t`` from starting a run. A write with ``STOP`` set ignores its other
bits. During a run, ``ARM`` arms playback for a test pulse after the run.

``STATUS.PLAYBACK`` is set from cycle ``c + 2`` for a run started by a
``START`` write, or ``T(t) + 2`` for a run started by a test pulse, up to and
including cycle ``T(e)``, where ``e`` is the first crossing after the run that
is not played. This holds for a run that a ``STOP`` ends before it plays.

``rst_n`` ends a run and disarms playback. A ``PLAYBACK_CMD`` write whose
access cycle comes while ``rst_n`` is low completes with PSLVERR and changes
nothing.

Test memory
-----------

Word ``w`` (0 to 11) of beat ``k`` of test-memory crossing ``x`` (0 to 31) is
at ``0x80000 + 0x40*(8x + k) + 4w`` and holds bits ``[32w +: 32]`` of the beat.
In the small build only beats 0 and 1 exist. Words 12 to 15, and beats 2 to 7
in the small build, are unmapped and give PSLVERR. A test-memory access whose
first access cycle sees ``STATUS.PLAYBACK`` set, or comes while ``rst_n`` is
low, completes with PSLVERR in that cycle and changes nothing. An access held
back by an access that ``presetn`` cut follows the rule of section Clocks and
resets. Any other access
has ``pready`` high at most 4 cycles after its first access cycle, and a write
is complete when ``pready`` rises. An access that is not refused reads or
writes its word before the first played beat of a later run is read, so that
run plays every word written by it. A write cut by ``rst_n`` (section Clocks
and resets) leaves its word with its old or its new value. The test memory is
not reset and holds undefined data until written.

A test pulse in the crossing in which a resync re-locks the timer starts its
run with the re-locking crossing ``r`` when ``T(r)`` is at or after
``T(t) + 3``. When the re-locking strobe comes one or two cycles after the
pulse (``T(r)`` is ``T(t) + 1`` or ``T(t) + 2``), crossing ``r`` is taken from
the ADC and the run starts with crossing ``r + 1``. This keeps the first played
read after the last access admitted before ``STATUS.PLAYBACK`` rises, which has
its first access cycle at ``T(t) + 1`` at the latest.

Registers
=========

The APB slave decodes a 20-bit byte address. Every access is 32 bits wide.
A read of a channel register or a coefficient tap completes with ``pready``
high in the second access cycle, after one wait state. Every other register
access completes with ``pready`` high in the first access cycle. Unmapped or
unaligned addresses, writes to read-only registers and out-of-range values
complete with ``pslverr`` high in the first access cycle and change nothing.
Reserved bits read as zero and are ignored on writes. A write takes effect at
the end of its access cycle, and a read returns the value the register holds
in its first access cycle.
The fields that the raw path owns (``STATUS.RAW_FROZEN``, ``STATUS.SPY_FROZEN``,
``EVENT_NUM``, ``RAW_POS`` and ``SPY_POS``) return their value in the setup
cycle of the read, one cycle earlier.

Access types are RW (read and write), RO (read only), W1C (write 1 to clear),
WO (write only, reads as zero) and RC (read, and any write clears the counter).
Counters are 32 bits and stop at the largest value.

Global registers
----------------

The global registers are listed in the following table.

.. table:: Global registers

   ========  ===============  ======  ============  ==========================================
   Offset    Name             Type    Reset         Fields
   ========  ===============  ======  ============  ==========================================
   0x00000   ID               RO      0x42545047    Block identifier
   0x00004   BUILD            RO      build         [7:0] channels, [15:8] engines, [19:16] lanes, [27:20] lane width
   0x00008   LATENCY          RO      33            [7:0] ``LATENCY_CYCLES``
   0x00010   STATUS           mixed   0             See STATUS fields
   0x00014   BANK_SWAP        WO      0             [0] SWAP, write 1 to request a bank swap
   0x00018   XING_NUM         RO      0             [11:0] number of the latest crossing started
   0x00020   ORBIT_LEN        RW      3564          [11:0] orbit length, 0 gives PSLVERR
   0x00024   BCR_OFFSET       RW      0             [11:0] number loaded by a BCR
   0x00030   MASK0            RW      all ones      Channels 0 to 31 (0 to 15), 1 masks the channel
   0x00034   MASK1            RW      0xFFFFFFFF    Channels 32 to 63 (large build only)
   0x00040   LANE_MODE        RW      0             [2l+1:2l] mode of lane l
   0x00044   LANE_CONST0      RW      0             Constant of lane 0
   0x00048   LANE_CONST1      RW      0             Constant of lane 1
   0x0004C   LANE_CONST2      RW      0             Constant of lane 2 (large build only)
   0x00080   MISALIGN_COUNT   RC      0             Misaligned BCRs
   0x00084   INPUT_ERR_COUNT  RC      0             Cycles with an input error
   0x00088   CMD_ERR_COUNT    RC      0             Cycles with a command error
   0x0008C   TMR_ERR_COUNT    RC      0             Scrubs that found a copy mismatch
   0x00090   L1A_COUNT        RC      0             Accepted L1A commands
   0x00094   OVERFLOW_COUNT   RC      0             Dropped accepts
   0x000C0   READOUT_CFG      RW      0x00000800    [7:0] LOOKBACK 0 to 200, [11:8] NSAMPLES 2 to 8
   0x000C4   FREEZE_CFG       RW      0             [0] raw on accept, [1] spy on accept
   0x000C8   FREEZE_CMD       WO      0             [0] trigger raw, [1] trigger spy, [2] unfreeze raw, [3] unfreeze spy
   0x000CC   EVENT_NUM        RO      0             [15:0] number of the next accept
   0x000D0   RAW_POS          RO      0             [7:0] ring position, [27:16] crossing number of the last raw crossing recorded
   0x000D4   SPY_POS          RO      0             [6:0] ring position, [27:16] crossing number of the last spy crossing recorded
   0x000E0   PLAYBACK_CFG     RW      0             [4:0] XINGS, crossings of a run minus 1, [8] LOOP
   0x000E4   PLAYBACK_CMD     WO      0             [0] ARM, [1] START, [2] STOP
   ========  ===============  ======  ============  ==========================================

The STATUS fields are listed in the following table. The counters and the W1C
flags are cleared by ``rst_n``.

.. table:: STATUS fields

   =====  ==================  ======  ==============================================
   Bit    Name                Type    Meaning
   =====  ==================  ======  ==============================================
   0      LOCKED              RO      The crossing timer is locked
   1      RESYNC_PENDING      RO      A resync waits for the next strobe
   2      BANK                RO      Active coefficient bank
   3      SWAP_PENDING        RO      A bank swap is requested
   8      MISALIGNED          W1C     A BCR came at an unexpected count
   9      INPUT_ERROR         W1C     An input error was seen
   10     CMD_ERROR           W1C     A command error was seen
   11     OVERFLOW            W1C     An accept was dropped
   16     RAW_FROZEN          RO      The raw history is frozen
   17     SPY_FROZEN          RO      The spy history is frozen
   18     PLAYBACK            RO      A playback run is in progress (section Playback)
   19     PLAYBACK_ARMED      RO      A test pulse will start a playback run
   =====  ==================  ======  ==============================================

``STATUS.LOCKED`` is set from cycle ``T(l) + 2``, where ``l`` is the crossing
whose strobe locks the timer, and is clear from the cycle after a cycle with
``rst_n`` low. ``XING_NUM`` holds the number of crossing ``n`` from cycle
``T(n) + 2`` up to and including cycle ``T(n + 1) + 1``, and 0 from the cycle
after a cycle with ``rst_n`` low until the locking crossing sets its number.
For a re-locking crossing ``T(r)`` is the cycle of its strobe.
``STATUS.BANK`` is the active bank of section Coefficient banks, so it changes
in cycle ``T(n) + 5`` for a swap that applies to crossing ``n``, and is 0 from
cycle ``c + 1`` after ``presetn`` is low in cycle ``c``. A read returns each of
these fields as it is in the access cycle of the read.

Channel registers
-----------------

Each channel ``c`` has one configuration register at ``0x01000 + 4c`` with the
fields of the following table. All are 0 after ``presetn``.

.. table:: CH_CFG fields

   =======  ============  ==============================================
   Bits     Name          Meaning
   =======  ============  ==============================================
   11:0     PEDESTAL      Subtracted from every kept sample
   12       PHASE_SEL     0 keeps samples 0 and 2, 1 keeps samples 1 and 3
   18:16    DELAY         Delay in crossings, 0 to 7
   23:20    SCALE         Right shift of the clipped FIR output, 0 to 15
   =======  ============  ==============================================

Tap ``k`` of bank ``b`` of channel ``c`` is at ``0x02000 + 0x800*b + 0x20*c +
4k``, bits [9:0], signed, and reads back zero-extended. It is 0 after
``presetn``.

Memories
--------

The memories reached over APB are listed in the following table. They are not
reset.

.. table:: Memory windows

   ===================  =======================================  ==========================================
   Memory               Address                                  Data
   ===================  =======================================  ==========================================
   Calibration LUT      ``0x40000 + 0x1000*c + 4w``              Entries ``4w`` to ``4w + 3`` of channel ``c``
   Test memory          ``0x80000 + 0x40*(8x + k) + 4w``         Word ``w`` (0 to 11) of beat ``k`` of crossing ``x`` (0 to 31), see Playback
   Raw history          ``0xA0000 + 0x40*(8p + k) + 4w``         Word ``w`` of beat ``k`` at ring position ``p`` (0 to 255)
   Spy history          ``0xC0000 + 8*(64p + c) + 4h``           ``h`` = 0: [31:16] output 2n+1, [15:0] output 2n; ``h`` = 1: [7:0] energy
   ===================  =======================================  ==========================================

Word ``w`` (0 to 255) of the calibration LUT of channel ``c`` is at
``0x40000 + 0x1000*c + 4w``. Bits [8i+7:8i] hold entry ``4w + i`` (``i`` = 0
to 3). A write sets all four entries of the word, and a read returns all four.
An address in a channel's window at or above ``0x40000 + 0x1000*c + 0x400`` is
unmapped and completes with PSLVERR.

A calibration LUT access has ``pready`` high at most ``LUT_ACCESS_MAX`` = 16
cycles after its first access cycle, because it waits for an idle cycle of its
bank. A write is performed before ``pready`` rises. It applies to the energy
of channel ``c`` in crossing ``n`` when its ``pready`` is high in cycle
``T(n) + 13 + s`` or earlier, where ``s`` is the schedule cycle of the
channel's job ``2c + 1``, and that energy takes the old value of the entry when
``pready`` comes later. A LUT access while ``rst_n`` is low completes with
PSLVERR.

Word ``w`` of a beat holds bits ``[32w +: 32]`` of the 384-bit beat.

Words 12 to 15 of a raw-history beat are unmapped, and so are raw beats 2 to 7
and spy channels 16 to 63 in the small build. An unmapped address in a memory
window completes with PSLVERR in its first access cycle, whatever the frozen
status of its history.

Configuration timing
--------------------

Every configuration field is taken at one point per crossing, given in the
following table. ``k`` is the channel's beat and ``s`` the schedule cycle of
the channel's job ``2c + 1``. A write applies when its access cycle is at or
before the cycle given.

.. table:: When configuration applies to crossing n

   ==========================================  ==================================
   Field                                       Last access cycle that applies
   ==========================================  ==================================
   MASK, PEDESTAL, PHASE_SEL, DELAY            ``T(n) + k``
   Coefficients (job in schedule cycle s)      ``T(n) + 4 + s``
   SCALE                                       ``T(n) + 10 + s``
   Calibration LUT (cycle with ``pready``)     ``T(n) + 13 + s``
   BANK_SWAP                                   ``T(n) + 3``
   LANE_MODE, LANE_CONST                       ``frame_start - 4``
   ORBIT_LEN, BCR_OFFSET                       ``T(n) - 1``
   PLAYBACK_CMD (START, STOP)                  ``T(n) - 2``
   PLAYBACK_CMD (ARM, for a test pulse)        ``T(t)``
   READOUT_CFG, FREEZE_CFG (accept in ``n``)   ``T(n)``
   PLAYBACK_CFG                                START access cycle - 2, or ``T(t) - 1``
   ==========================================  ==================================

Configuration protection
------------------------

Every configuration field is held in three copies and read through a majority
voter. Every 1,024 cycles all copies are rewritten with the voted value. A
scrub that finds any copy different from the voted value increments
``TMR_ERR_COUNT``. The copies are kept apart through synthesis and layout. The
testbench reaches copy ``i`` as ``g_copy[i].u_copy.value_q`` in each instance of
``btp_tmr_reg``.

Requests that meet
==================

Where two requests can meet on one resource, the outcome is given in the
following table.

.. table:: Concurrent requests

   ==============================================  ==================================================
   Case                                            Outcome
   ==============================================  ==================================================
   APB LUT access and chain read, one bank         The chain read keeps its cycle, the APB access waits
   APB LUT write and chain read, one entry         New value if ``pready`` is at or before ``T(n) + 13 + s``, else old
   Coefficient write to the active bank            Applies from the next job of that channel
   Two bank-swap requests before the boundary      One swap
   Command error and resync in one cycle           Both ignored, error counted
   Scrub and APB write to one register             The write wins, the copies take the written value
   Resync and strobe in one cycle                  Resync is pending, the strobe is the old timing's
   W1C or RC clear and a new event in one cycle    The event wins (flag set, counter 1)
   Freeze trigger while frozen                     No effect
   Unfreeze while events wait to be copied         Unfreeze held until they are copied
   START or test pulse during a playback run       No effect
   START write and test pulse, same crossing       One run, and ARMED cleared, started as for the pulse if the write's access cycle is ``T(t)``
   STOP and START or ARM in one write              STOP wins, playback stopped and disarmed
   ARM write and test pulse                        The pulse starts a run if the write's access cycle is at or before ``T(t)``
   STOP write and test pulse                       No run if the write's access cycle is at or before ``T(t)``, else the run ends before it plays
   Test-memory access and the start of a run       An access that is not refused reads or writes its word before the first played beat is read
   ==============================================  ==================================================
