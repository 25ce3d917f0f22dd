===============================================
Bariloche-TPG Design Review
===============================================

.. sectnum::

Findings
========

The plan was reviewed before design work by working concrete cases through it:
operations that meet on one state, full queues, errors and resets in
mid-operation, and the budgets. Each finding below was fixed in the plan and the
specification unless the fix column gives the reason for none. The last column
names the test or run that covers the finding, or says that it is not yet run.
Test names are those of ``make test``.

The findings of the first review are given in the following table.

.. list-table:: First review
   :header-rows: 1
   :widths: 4 40 10 28 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - With a double-buffered energy store, crossing n+2 rewrote a channel's
       entry before the frame of crossing n had read it, so frames carried the
       energies of two crossings later.
     - Critical
     - The store is a ring of three crossing slots and the latency is 33
       cycles. A bound assertion checks that no slot is rewritten before its
       frame has read it.
     - ``consecutive`` in both builds, with the framer checker bound
   * - 2
     - With freeze on accept, the history clock was gated, so the copy could
       not read the frozen event. At a look-back of 0 the copy waited for a
       crossing that was never recorded, and every later event stalled.
     - Critical
     - Freezing stops writes only, after crossing a + 1. The copy keeps its
       read phases and never waits on a frozen history.
     - ``raw_freeze``, with the history read back over APB
   * - 3
     - Beats whose channels were all masked were never written, so events
       and history reads returned stale or undefined samples with no flag.
     - Serious
     - A written-word map, cleared by core reset and unfreeze. Unwritten words
       read as zero, and the incomplete flag marks crossings not recorded.
     - ``raw_masks``
   * - 4
     - A resync with a shifted strobe re-locked the timer inside a frame,
       cutting the frame or mixing two crossings in the static schedules.
     - Serious
     - A strobe at phase 0 changes nothing. A shifted strobe lets the frame in
       progress finish, the lanes idle until the new timing, and the trigger
       path re-enters warm-up. The readout does not advance without frames.
     - ``resync`` and ``raw_resync``
   * - 5
     - A lane-mode change between the readout's and the framer's sampling
       points lost a raw slot or sent a slot with no data.
     - Serious
     - The lane modes are captured once per frame, and that set decides both
       the frame content and the slots taken.
     - ``lanes``, ``raw_lanes`` and the framer checker, which asserts that
       the slots taken equal the slots sent in every frame
   * - 6
     - With a non-zero BCR offset, a correct BCR was flagged as misaligned in
       every orbit, and a BCR that came early by the offset was missed.
     - Moderate
     - Misalignment is flagged when the number the crossing would have had
       without the BCR differs from the offset.
     - ``bcr``
   * - 7
     - In the small build the two jobs of channels 1, 4, 7, 10 and 13 fall in
       different schedule cycles, and the window of output 2n-1 starts at a
       sample the current window no longer holds.
     - Serious
     - The peak unit holds the first result until the second arrives. Every
       FIR result carries the saturation flag of its own window.
     - ``small_sat`` and ``fir_unit`` in the small build
   * - 8
     - After a bank swap, the first crossing's peak decision compares outputs
       of both banks, and a pulse fired twice with bank B = 2 x bank A.
     - Moderate
     - The behaviour is specified, the reference model computes every output
       with the bank of its own crossing, and the header carries the bank.
     - ``bank_swap``
   * - 9
     - About 38,000 flops were clocked every cycle whatever the mask, which
       made the 40 % power ratio unreachable.
     - Serious
     - Every storage array is clock-gated by its write enable, and the
       configuration is held once. Each field is consumed at one point per
       crossing.
     - Not measured. ``make power`` annotated only the port pins of the
       netlist from the RTL activity and stops on that. The storage gating is
       in place but its effect is unmeasured.
   * - 10
     - Latency measured from each channel's own beat differed by channel and
       by build.
     - Moderate
     - Latency is defined per crossing, from its last input beat to frame beat
       0, and is 33 cycles in both builds.
     - ``consecutive`` and every test through the lane monitor, both builds

The second review worked four further cases through the plan. They are given
in the following table.

.. list-table:: Second review
   :header-rows: 1
   :widths: 4 40 10 28 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 11
     - A timer out of phase counted every strobe as an error and ignored the
       resync, which also arrived out of phase, so the block could never
       re-lock without a core reset.
     - Serious
     - A resync alone is accepted in every phase and re-locks to the next
       strobe. The other commands keep the phase-0 rule.
     - ``resync`` with the resync sent at the drifted phase
   * - 12
     - With undershooting taps, a saturated flat top fired a second output
       whose window still held the saturated samples, and the override forced
       it to 255.
     - Serious
     - Each channel keeps a bit that lets one run of saturated windows force
       only its first firing output with a non-zero address.
     - ``flat_top``
   * - 13
     - Synthesis can merge the three identical configuration copies into one
       flop, which leaves the voter as a wire.
     - Serious
     - The first synthesis showed the merge (MASK0 kept 32 of its 96 flops).
       Each copy is now a module of its own with ``keep_hierarchy``.
     - ``make synth`` flop count of MASK0, and ``make netlist-test
       NETLIST_BUILD=small`` (one mask copy and one coefficient copy flipped
       in the synthesized small netlist, voted out, scrubbed and counted). The
       large netlist has not run it.
   * - 14
     - An unfreeze cleared the written-word map while accepted events still
       waited to be copied, so they were delivered as zeros.
     - Serious
     - The unfreeze is held pending, with the map kept, until every event
       accepted before it has been copied.
     - ``raw_freeze``, with an accept and an immediate unfreeze

A third review worked the power figures of the RTL and the playback rules of
the specification. It found the cases of the following table.

.. list-table:: Third review
   :header-rows: 1
   :widths: 4 40 10 28 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 15
     - The input register loaded every bit of every valid beat, so the slices
       of masked channels followed the ADC data and the logic fed from them
       toggled.
     - Serious
     - Each channel slice has its own clock gate and loads only for an enabled
       channel. The timer and the mask give next-cycle values for the port
       side.
     - ``power`` with noise on the masked channels, and the held-slice
       assertions of the ingress checker
   * - 16
     - The spy history wrote eleven words per crossing, also when every
       channel of a word was masked, and each write cost a macro access.
     - Moderate
     - A word of zeros is not written. A map with one bit per word makes such
       a word read as zero.
     - ``raw_freeze`` and the spy assertions of the history checker
   * - 17
     - Every tile of a RAM shared one gated clock, so each LUT access clocked
       all sixteen tiles of its bank.
     - Serious
     - Each macro has its own clock gate, enabled by the access and the row
       select.
     - ``make test-asap7``, ``make netlist-x`` and the power replay, whose
       macro models count every clock edge without ``ce_in``. ``ce_in``
       follows the access and the row select, as the gate enable does
   * - 18
     - A STOP written in the cycles after a test pulse, before the run played,
       found no run in progress, so the whole run played.
     - Serious
     - A STOP also ends a run that has started and not yet played. A STOP at
       or before the pulse cycle keeps the pulse from starting a run.
     - ``playback_edges`` (a STOP in every cycle from ``T(t) - 3`` to
       ``T(t) + 10``, with the status read around the run)
   * - 19
     - A test pulse in the first crossing after a run, and a START meeting a
       pulse, had no stated outcome.
     - Moderate
     - The rules are given by the status bit in the cycle after the request,
       and the table of requests that meet has both cases.
     - ``playback`` (a test pulse and a START in the first crossing after a
       run)
   * - 20
     - The capture point of the run length was not stated, so a write to
       ``PLAYBACK_CFG`` near a start had two readings.
     - Moderate
     - The length and loop bit are taken in the START access cycle, or in the
       cycle of the test pulse.
     - ``playback_edges`` (``PLAYBACK_CFG`` two cycles from a START, and from
       ``T(t) - 2`` to ``T(t) + 2`` for a test pulse). It fails on a write in
       cycle ``T(t)``, which the run does not take (see the known issues).
   * - 21
     - A ``PLAYBACK_CMD`` write during a core reset was accepted while the
       logic behind it was in reset.
     - Serious
     - The write completes with PSLVERR and changes nothing.
     - ``playback_edges`` (writes in the first, a middle and the last cycle
       of a core reset), and the control checker
       (``a_play_command_in_reset``)
   * - 22
     - A test-memory access in flight when ``rst_n`` fell, and a refused
       access, had no stated completion.
     - Moderate
     - A refused access completes with PSLVERR in its first access cycle, and
       an access cut by the reset in the first reset cycle.
     - ``playback`` (accesses during a run), ``playback_resets``, and the
       control checker for an access cut by the reset
   * - 23
     - A test pulse in the crossing of a re-lock could start a run with the
       re-locking crossing, so a test-memory access admitted in the cycle after
       the pulse could meet the first played read.
     - Moderate
     - A test pulse starts its run with the first crossing that begins at
       least three cycles after the pulse, so a re-lock one or two cycles
       after it leaves the re-locking crossing to the ADC. Every access
       admitted before ``STATUS.PLAYBACK`` rises has its RAM cycle before the
       first played read, and the parked write is gone.
     - ``playback_edges`` (reads and writes from ``T(t) - 2`` to
       ``T(t) + 3``, re-lock 1, 2, 5 and 10 cycles after the pulse), and the
       ingress checker for the handshake rules.
   * - 24
     - A re-lock that cut a played crossing short left the fate of its
       remaining beats unstated.
     - Moderate
     - Its remaining beats are not played, as for ADC beats.
     - ``playback`` (a run through a re-lock)

A fourth review read the RTL against the layout runs and the bounds of the
specification. It found the cases of the following table.

.. list-table:: Fourth review
   :header-rows: 1
   :widths: 4 40 10 28 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 25
     - The channel configuration was one register file of about 245,000
       cells, read back through an APB slave with about 11,700 ports, so
       neither could be laid out.
     - Serious
     - One configuration tile per channel holds that channel's triplicated
       fields and coefficient banks, decodes its own writes and returns its
       own read word. Control ORs the tile words.
     - ``apb``, ``tmr`` (upsets in two tiles and in ``MASK0``),
       ``bank_swap``, ``errors``, ``resets``, ``make formal``, and the
       control checker's tile assertions
   * - 26
     - The calibration lookup sat on 128 macros of 512 x 8 in the large
       build, and detailed placement failed twice with cells trapped
       between them.
     - Serious
     - Four entries share a 32-bit word, so each bank is one 2048-word RAM
       (one ``fakeram7_2048x39``). The APB window holds four entries per
       word, so a write needs no read.
     - ``numpy`` in ``make test-asap7``, ``apb`` (word window and unmapped
       words), and the peak checker (``a_chain_word``,
       ``a_entry_of_word``). The peak layout has not been rerun.
   * - 27
     - One clock gate per row drove 7 to 10 history macros spread over the
       die, and hold failed in clock-tree synthesis.
     - Serious
     - Each macro has its own gate, enabled by the access and the row
       select, and the history-specific clock-tree settings are removed.
     - ``make test-asap7``. The history layout has not been rerun.
   * - 28
     - The 240-bit any-nonzero OR of a spy word fed a clock-gate enable,
       with +19.6 ps of setup slack after global route.
     - Moderate
     - The data register's gate enable comes from registers, and the OR
       feeds only the write and skip flops.
     - ``raw_freeze`` and the spy assertions of the history checker
   * - 29
     - The model and the checkers ``a_apb_ready_in_time`` and
       ``a_test_ready_in_time`` applied the limit of a memory access from the
       first access cycle to a transfer behind a request cut by
       ``presetn``, and no test reached the case.
     - Moderate
     - Model and checkers count the limit as the specification does.
     - ``apb_cut`` (a reset in the middle of a test-memory write and read, a
       raw-history read and a LUT read, each followed at once by an access to
       the same memory)
   * - 30
     - ``pready``, ``pslverr`` and ``prdata`` pass through gating by
       ``presetn`` and ``rst_n``, a path from input pins to output pins.
     - Moderate
     - Not fixed. With synchronous resets a registered ``pready`` cannot fall
       in the cycle in which ``presetn`` falls, and a refusal by ``rst_n``
       must then be decided in the setup cycle, which lets a write whose
       access cycle meets the reset complete without PSLVERR and without
       effect. A wait state on the core-memory and playback windows would
       avoid both.
     - Listed in the known issues

A review of the power work found the cases of the following table, and the
fix of row 31 was checked for the case of row 32.

.. list-table:: Review of the power work
   :header-rows: 1
   :widths: 4 40 10 28 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 31
     - With the OR out of the gate enable (row 28), the spy data register
       loaded in every cycle of recording, so with 48 channels masked it
       clocked zero words in every cycle.
     - Moderate
     - One gate per port field. The peak unit registers a non-zero flag of
       each port beside its data, and a field loads only for non-zero data
       or to clear old data when the word is written.
     - ``a_spy_idle_field_unclocked`` and ``a_spy_nonzero_flag``, with the
       deliberate test bugs of the test plan, and ``make power``
   * - 32
     - A field whose port fell idle, for example when its channel is masked
       while recording, would keep its old data and write it into the next
       word that another port writes.
     - Serious
     - The field keeps a flag of held data, which forces one clearing load
       in the next written word.
     - ``a_spy_word_written``, ``spy_resume`` (mask changes while recording
       and around unfreezes)
   * - 33
     - The power run masked only whole beats and history words, the most
       favourable pattern, so no figure showed partly masked words.
     - Minor
     - ``make power`` adds a run with one channel in four enabled, reported
       for information.
     - ``make power`` (known issues give its figure)
   * - 34
     - Every RAM wrapper has one row of macros, and ``ce_in`` was the row
       select, so it was high at every edge and a clock gate opened without
       an access could not be caught.
     - Moderate
     - ``ce_in`` follows the access and the row select, as the gate enable
       does, and ``make netlist-x`` and the power replay fail on any edge
       without ``ce_in`` or a missing count.
     - ``make test-asap7``, ``make netlist-x`` and ``make power``, with the
       deliberate test bugs of the test plan

Reading the history RTL against the re-lock rule of the specification found
the cases of the following table.

.. list-table:: Review of the histories at a re-lock
   :header-rows: 1
   :widths: 4 40 10 28 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 35
     - A re-lock 5 to 14 cycles after ``T(c)`` cut the FIR schedule of
       crossing ``c``, and the spy history kept the words of ``c`` captured
       before the cut at its ring position, beside the words of the crossing
       recorded there before. ``a_spy_capture_to_last`` waived the cycle of
       the re-lock.
     - Serious
     - The map row of a cut crossing is cleared in the cycle after its last
       word, so the position reads as zero. A freeze that waits for a cut
       crossing stops after the next crossing recorded whole, as the
       specification now states.
     - ``spy_resume`` (three re-locks), ``a_spy_capture_to_last`` without
       the waiver, ``a_spy_cut_reads_zero`` and ``a_spy_pos_whole``
   * - 36
     - A re-lock that cut the raw beats of a crossing left the map bits of
       the missing beats from the crossing recorded 256 crossings earlier,
       so an event that covered the cut crossing delivered samples of that
       older crossing as its own.
     - Serious
     - Beat 0 of a crossing clears the other map bits of its row, so the
       missing beats read as zero.
     - ``spy_resume`` (an event over a cut crossing in both builds) and
       ``a_raw_row_starts_clear``
   * - 37
     - A re-locking strobe 12 or 13 cycles after ``T(n)`` starts the
       crossing after ``n + 1`` before schedule cycle 0 of ``n`` reaches the
       spy history, which took the ring position from the crossing in the
       input register less one. The words of ``n`` went to the position of
       ``n + 1``. The new test found it in the large build.
     - Moderate
     - The position lag is one crossing more when schedule cycle 0 arrives
       in phase 0 or 1.
     - ``spy_resume`` (re-lock in old-timing phase 1), ``a_spy_start_crossing``

A review of the timing of the RAM macros and of the peak unit against the
layout attempts found the cases of the following table.

.. list-table:: Review of the macro timing
   :header-rows: 1
   :widths: 4 40 10 28 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 38
     - Hold into macro pins behind a late gated clock. In layout the clock of
       a macro, behind its own x4 gate, arrives 100 to 150 ps after the clock
       of the flops that launch its inputs, against a macro hold time of
       50 ps and a flop clock-to-output of 47.7 ps. ``make synth`` showed
       -22.3 ps of hold at the fast corner into the ``wd_in`` pin of a
       ``fakeram7_2048x39``, and the hold repair of the history layout into
       thousands of ``wd_in`` and ``addr_in`` pins stalled.
     - Serious
     - Every macro input passes a lockup latch that is transparent while its
       clock is low, clocked by an x1 logic gate on the access enable of the
       macro gate. The pins hold until the falling edge after the macro
       edge, wherever the macro gate is placed.
     - ``make synth`` (hold at the fast corner into the macro pins) and
       ``make test-asap7``. ``make pnr`` of history is not yet run on it
   * - 39
     - The peak layout estimated -6.1 ps of setup slack after global route.
       Before placement the worst setup path of the unit ran from the result
       tags of ``fir_if`` through the read of the peak buffer and the peak
       decision into the enable of the decision value gate.
     - Moderate
     - The buffer row of the next completion and its rise test are read one
       cycle ahead from the next-cycle tags of ``fir_if`` and registered. The
       latency and the configuration timing do not change.
     - ``make -C syn synth-unit-peak`` (before placement), ``numpy``,
       ``flat_top``, ``masks``, ``small_sat``, ``consecutive`` and ``smoke``.
       No layout of peak is run on it yet

A randomized soak test of the raw path, and the reading of the specification
that its failures led to, found the cases of the following table.

.. list-table:: Review of the soak-test faults
   :header-rows: 1
   :widths: 4 40 10 28 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 40
     - A raw-history read launched while frozen waited for a write phase
       without a beat write. When the unfreeze took effect first, the beats
       of the new crossing took every write phase, so the read never got
       ``pready`` and the bus hung until ``presetn`` (small build, seed 1,
       ``a_raw_ack_bound`` and ``a_apb_ready_in_time``). A spy read could wait
       behind the spy writes in the same way.
     - Critical
     - The specification decides such a read by the frozen status in the
       cycle in which the word is taken, and gives that cycle. A history that
       has restarted recording refuses a waiting read with an ``error`` line
       on ``btp_mem_if``, and the read completes with PSLVERR. The control
       checker checks that data comes only from a frozen history and a
       refusal only from a recording one.
     - ``raw_read_freeze`` and ``soak`` in both builds, the two bound
       checkers
   * - 41
     - An event whose header slot the framer took in the cycle after an
       accepted resync was still sent, because the readout sees the resync
       one cycle after the ports and counted the take of that cycle as sent
       (small build, resync in phase 8).
     - Serious
     - In the cycle of a resync the slot buffer offers only the slots of the
       event in transmission. The specification now gives the cycle that
       decides whether a header slot was sent (``frame_start`` at or before
       ``c + 3``), as the model already applied it.
     - ``resync_header`` in both builds, ``a_resync_offers_no_header``
   * - 42
     - ``rst_n`` low for one cycle while playback was armed or running failed
       ``a_armed_falls``, ``a_running_falls`` and ``a_played_per_xing`` in the
       next cycle. The RTL ends the run and disarms as specified, but the
       three rules looked one cycle back into the reset.
     - Minor
     - The three rules skip the cycle after a core reset, and
       ``a_reset_clears_run`` checks in that cycle that the run, the arming
       and the played bit are clear.
     - ``playback_rst_pulse`` in both builds
   * - 43
     - Mutant 23 made the drain read the unused second word of each group for
       ``N`` = 4, so some data slots left one frame later with the same content
       and order. The specification left slot readiness free, so no test
       could kill it.
     - Moderate
     - The specification gives the exact cycles from which the header slot
       and the first data slot of an event that finds the readout idle are
       ready. The mutant delays the first data slot by one cycle, past the
       frame of the header in the small build.
     - The model checks both ready cycles in every test, and ``raw_ready``
       checks them for one event at a time with every ``N`` in both builds.
       ``make mutants`` kills mutant 23 with ``raw_ready`` in the small build
   * - 44
     - With ``presetn`` low from ``T(n) + 4`` the frame of crossing ``n``
       carried ``BANK`` 0 where the model expected the bank held before the
       reset. The specification did not give the cycle in which ``presetn``
       takes the bank, and the design and the model had each chosen one.
     - Moderate
     - The specification gives it. Crossing ``n`` takes the bank active in
       ``T(n) + 5``, and ``presetn`` low in cycle ``c`` makes bank 0 active
       from ``c + 1``, as the RTL already did. The model follows.
     - ``presetn_bank`` (``presetn`` swept across the bank capture) and
       ``soak`` in both builds

   * - 45
     - A re-locking strobe at exactly ``T(n) + BEATS``, when crossing n has
       all its beats, was handled as if it cut n. The raw history took the
       crossing number of ``RAW_POS`` in the cycle of the last write, when the
       timer already showed the re-locking crossing, so ``RAW_POS`` named that
       crossing at the position of n. A freeze stopping after n decided the
       stop in the cycle in which beat 0 of the re-locking crossing was
       captured, so that beat was written into the frozen history
       (``a_no_raw_write_frozen``).
     - Serious
     - The crossing number is registered with each beat and taken from there
       when the crossing is recorded. A beat is not captured in the cycle of
       the stop.
     - ``soak``, small seed 9 with ``+soak_no_unfreeze_reads``, and large
       seeds 3 to 6 with ``+soak_no_unfreeze_reads +soak_no_spy_edge_reads``
   * - 46
     - ``a_spy_start_crossing`` failed when two re-locks came between the FIR
       start of a schedule and its arrival in the spy history. The spy history
       derived the sequence number of the schedule from the current sequence
       and the phase, which holds for one re-lock only, so words of a cut
       crossing could go to another ring position.
     - Moderate
     - The sequence number is taken at the FIR start and carried in two
       slots, with the slot index delayed beside the schedule.
     - ``soak``, not reproduced on small seeds 1 to 12
   * - 47
     - ``a_spy_capture_to_last`` failed when two re-locks came 2 to 9 cycles
       apart, with no port differing from the model. The timer gives a single
       ``timing.relock`` pulse for two re-locks less than a crossing apart,
       which is all the warm-up needs, and the checker required that pulse in
       the cycle of every cut.
     - Minor
     - The checker was wrong. It now requires a re-locking phase jump exactly
       9 cycles before the cut, which is the specified cut and a stricter
       check than the pulse.
     - ``soak``, small seed 5 with ``+soak_no_unfreeze_reads``
   * - 48
     - A strobe in the cycle of an accepted resync, while an earlier resync
       was pending, did not re-lock the timer. The re-lock came only with the
       next strobe, so the frame of a crossing before the first re-locking
       crossing was still sent.
     - Serious
     - The strobe re-checks the pending resync, and the new resync stays
       pending for the next strobe, as the model applies it. The
       specification (section Resync) now states both. The control checker
       checks the re-lock also with a new resync in the same cycle.
     - ``soak``, not reproduced on small seeds 1 to 12, and the ``relock``
       task of ``make formal``, whose reference timer follows the rule

The layout attempts of the FIR feed found the case of the following table.

.. list-table:: Review of the FIR feed layout
   :header-rows: 1
   :widths: 4 40 10 28 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 49
     - The FIR feed takes both coefficient banks of every channel, 12,738
       pins in the large build. On a die sized for its pins (360 um) its
       cells covered 5 % of the core, and global placement did not converge
       in two attempts.
     - Moderate
     - The feed is laid out at the small build's size (16 channels, 3,384
       pins on a 90 um die), which the requirements allow for a unit past
       40,000 cells. The large feed keeps its synthesized figures in the
       routed power table.
     - ``make pnr PNR_UNIT=fir_feed`` (small build)

The raw-path verification and the soak test with history reads at re-locks
found the cases of the following table.

.. list-table:: Review of the raw-path bounds
   :header-rows: 1
   :widths: 4 40 10 28 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 50
     - A raw-history read took its word only in a write phase. A resync with a
       strobe in every cycle keeps the timer at phase 0, so such a read never
       got ``pready`` while the input lasted (78 cycles seen in the small
       build), and a strobe one cycle late after a resync made a read wait 11
       cycles for its grant (``a_raw_ack_bound``, small soak seeds 1, 4 and 6
       with ``+soak_no_unfreeze_reads``).
     - Serious
     - A read that has found no write phase takes cycle ``A + 11``, and the
       readout gives up that copy cycle (``hist.copy_hold``). The
       specification gives the new take rule and a raw ``pready`` at most 14
       cycles after the first access cycle. ``a_raw_ack_bound`` checks the
       design's bound and ``a_raw_hold_without_copy`` that the forced read
       never meets a copy read.
     - ``soak`` small seeds 1, 4 and 6 with ``+soak_no_unfreeze_reads``,
       ``raw_freeze_corners`` for reads held by a re-lock until ``A + 11``,
       ``make formal`` (readout and control), and ``malformed_timing``,
       which reaches the forced take (3 reads in the small build and 4 in
       the large build, longest ``pready`` 14 cycles after ``A``)
   * - 51
     - A raw read that an unfreeze refused was refused in the first cycle
       after ``frozen_q`` fell. A re-lock in the cycle after the restart made
       that cycle a copy phase, so ``pready`` came one cycle before the cycle
       that the specification gives (large soak seed 1).
     - Moderate
     - A waiting read is refused only in a write phase or its forced cycle,
       the cycles in which it could take its word.
     - ``soak`` large seed 1, and small seeds 26 and 66 with 15,000
       crossings, where no raw read differs from the model any more
   * - 52
     - The restart crossing of a raw unfreeze at ``T(n) - 1`` or ``T(n)``
       depended on two one-cycle races: the early resume used a count
       registered one cycle before the wait check, and a dropped accept in
       the access cycle held the request like a kept one. The specification
       named no exact outcome for an unfreeze that waits, and
       ``raw_freeze_corners`` accepted any restart within 10 crossings.
     - Moderate
     - The request waits for the count of events allocated up to its access
       cycle, and a crossing ``n`` restarts recording when the copies had
       reached that count in ``T(n)``. The specification defines the copy
       cycles and the cycle from which an event counts as copied, the model
       follows the copy schedule, and the test checks the restart crossing
       exactly.
     - ``raw_freeze_corners`` in both builds
   * - 53
     - An accept with freeze on accept, or a software trigger, in the crossing
       with which a raw unfreeze takes effect did not freeze the raw history,
       because ``frozen_q`` falls one cycle after ``start_now``.
     - Moderate
     - A trigger in the cycle of ``start_now`` acts.
     - ``raw_trigger_resume`` and ``soak`` in both builds
   * - 54
     - A software trigger while the timer was unlocked after ``rst_n``
       stopped both histories after the second crossing, because the trigger
       took the sequence number of the locking crossing.
     - Minor
     - A trigger before lock stops the history after the crossing whose
       sequence number ``current_seq`` gives, the locking crossing.
     - ``trigger_unlocked`` and ``soak`` in both builds

The fixed soak seeds of the final tree (section Soak test of the test plan)
failed in the cases of the following table. In each of them the RTL followed
the specification and the reference model or its reading of the
specification was wrong.

.. list-table:: Review of the fixed soak seeds
   :header-rows: 1
   :widths: 4 40 10 28 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 55
     - The header slot and first data slot of the event accepted with the
       locking strobe after a one-cycle ``rst_n`` left in the frame of the
       locking crossing, whose slots are taken 16 cycles after the header
       slot's ready cycle (small build, seed 1). The model required each
       slot in a frame taken within 11 cycles of its ready cycle, which
       assumes a frame in every crossing, while no frame is sent between a
       core reset and the frame of the locking crossing.
     - Minor
     - The model checks that each slot leaves in the first frame taken at or
       after its ready cycle, from the frames actually sent.
     - ``lock_accept`` in both builds
   * - 56
     - Spy-history reads of the scaled FIR outputs of crossings in the
       warm-up after a ``rst_n`` that followed traffic returned other values
       than the model (small seed 3, large seeds 2 and 3). The model leaves
       these words open for reads decided by the status over the whole
       read, and lost that exception when reads decided in their first access
       cycle took their word from the ring.
     - Minor
     - Both read paths leave the FIR words of a channel open until its first
       warm-up after such a reset ends, and check its energy words exactly.
     - ``spy_reset_read`` in both builds
   * - 57
     - Frames carried ``BANK`` 0 where the model expected 1 after a swap
       request at ``T(n) + 4`` that followed one for crossing ``n`` (large
       seeds 2 and 3). The model took the second request as made while the
       first was pending and dropped it, and the RTL applied it to crossing
       ``n + 1``.
     - Moderate
     - The specification (section Coefficient banks) now states that a
       request drops only when it applies to the same crossing as a pending
       one, so a request at ``T(n) + 4`` applies to crossing ``n + 1``. The
       model follows, as the RTL already did.
     - ``swap_pair`` in both builds
   * - 58
     - ``OVERFLOW_COUNT`` read 2 where the model allowed 0 or 1, after a
       clear whose access cycle was one cycle after a dropped accept (large
       seed 3 with ``+soak_no_unfreeze_reads +soak_no_spy_edge_reads``). The
       specification gave no cycle in which a drop increments the counter,
       and the model discarded at a clear every drop of an earlier accept.
     - Minor
     - The specification (section Events) now gives ``T(a) + 2`` as the
       cycle in which the counter takes a drop, as the RTL does, so a clear
       up to that cycle leaves the drop counted. The model follows.
     - ``overflow_clear`` in both builds

The layout work and the 200-seed soak runs of the current tree found the cases
of the following table.

.. list-table:: Review of the layout and the wide soak runs
   :header-rows: 1
   :widths: 4 40 10 28 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 59
     - The framer and the FIR feed left thousands of detailed-routing
       violations, mostly end-of-line keep-outs on M2, with global route far
       from congested. Mapped to the cells under them, they sat on the wide
       AND-OR cells (``AO221x1`` on 84 % of its instances, ``AO222x2`` 36 %,
       ``AO32x1`` 24 %) against 1 to 4 % on the other cells.
     - Serious
     - The wide AND-OR cells and ``XOR2x1`` are kept out of synthesis and
       repair in the units that had not routed.
     - ``make pnr PNR_UNIT=framer`` (no violation after the fourth pass),
       ``make -C syn drc-places-framer``
   * - 60
     - Clock-tree synthesis of history puts the clock gates into a sparse
       macro tree and balances the other trees against the latest gated
       tree with delay-buffer chains. The raw-history write-data register,
       one gate for the whole beat beside every macro column, set that
       latency, and 680 endpoints had negative hold slack before repair in
       the small build (worst -217.7 ps).
     - Serious
     - Partly fixed. One write-data gate per channel of the beat took the
       count to 304 and the worst slack to -76.9 ps. The balancing itself
       is not changed.
     - Clock-tree synthesis of the small build's history, outside ``make``.
       No history layout was completed
   * - 61
     - Accepts that the model had left undecided behind dropped ones were
       never settled, so the end of a soak run counted them as waiting
       (7 small and 10 large seeds). The design sent no header for any of
       them, as the rule that a resync drops every event whose header slot
       has not been sent requires, and later accepts were delivered.
     - Minor
     - The model settles undecided accepts past those already dropped.
     - ``soak`` small seed 24 (8,000 crossings) and the other seeds of the
       class
   * - 62
     - After a raw unfreeze, the model did not count the restart crossing as
       recorded when the unfreeze settled after the crossing's last beat, so
       it held the copy of a later event and the unfreeze after it one
       crossing too long (``STATUS.RAW_FROZEN`` read 0 where the model had
       1, 6 small seeds).
     - Minor
     - The model keeps its recording entries in cycle order and marks the
       crossing recorded once the unfreeze settles.
     - ``soak`` small seed 92 (8,000 crossings)
   * - 63
     - A ``FREEZE_CMD`` write whose access cycle is the one cycle of a
       ``rst_n`` pulse still freezes the history, where the specification
       (section Freeze) gives it no effect (7 small and 3 large seeds).
     - Minor
     - The APB slave drops a ``FREEZE_CMD`` write whose access cycle has
       ``rst_n`` low, as it already dropped a ``PLAYBACK_CMD`` write.
     - ``soak`` small seeds 26, 59, 113, 150, 154 and 162 (8,000 crossings)
       and large seeds 76 and 182 (3,000 crossings), which pass with the fix
   * - 64
     - A ``STATUS`` read set up in a cycle with ``rst_n`` low returns the
       frozen flags set, where the model has them clear. The specification
       gave no cycle from which ``rst_n`` clears them.
     - Minor
     - The specification (section STATUS fields) now clears them from the
       cycle after the first cycle of ``rst_n`` low, which the RTL does. The
       model follows, and takes ``EVENT_NUM``, ``RAW_POS`` and ``SPY_POS``
       exactly in the setup cycle of a read.
     - ``soak`` small seed 149 (8,000 crossings) and large seed 33 (3,000
       crossings)
   * - 65
     - A bank-swap request in the cycle of a resync applies to a crossing
       that the re-lock keeps from the FIR engines in the design, while the
       model moves it to the re-locking crossing. The specification did
       not say whether such a crossing takes a swap.
     - Minor
     - The specification (section Coefficient banks) now gives the RTL's
       rule, and the model follows it. Crossing ``n`` keeps its swap when
       the re-locking strobe comes in ``T(n) + 4``, and an earlier strobe
       moves the swap to the re-locking crossing.
     - ``soak`` small seed 175 (8,000 crossings) and large seed 109
       (10,000 crossings)
   * - 66
     - The soak test raises "access queued too late" after a re-lock by an
       early strobe while it settles an unfreeze (large seeds 170 and 188 at
       3,000 crossings). The design and the model are not involved.
     - Minor
     - Not fixed. The call that raises it was not traced.
     - ``soak``
   * - 67
     - In large soak seed 14 (3,000 crossings) the model took as dropped an
       accept that it had left undecided, because its event was overdue, and
       the design then sent that event's header slot (event 25, frame at
       cycle 25,839). The rule that settles an overdue accept assumes that
       every kept event leaves within the copy bound.
     - Minor
     - Not fixed. The cycle in which the model went wrong was not traced.
     - ``soak`` large seed 14

A review of the raw-copy schedule at a re-lock, the APB response at a core
reset and the sign-off of the unit layouts found the cases of the following
table.

.. list-table:: Review of the re-lock copy, the reset response and the unit sign-off
   :header-rows: 1
   :widths: 4 40 10 28 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 68
     - A re-locking strobe from ``T(n) + 1`` to ``T(n) + BEATS`` brings a
       copy cycle while the last beat of crossing ``n`` is still to be
       written. The RAM port gave the write priority, but the copy engine
       took the RAM output as its word, so the event left complete with
       samples of no recorded crossing.
     - Major
     - Every raw-history write holds the copy engine off its cycle, as a
       forced history read does, and the word moves to the next copy cycle.
       The specification (section Events) gives the copy cycle that carries
       no word.
     - ``relock_copy`` in both builds, ``a_raw_copy_not_with_write``
   * - 69
     - A memory-window transfer whose ``pready`` falls in the first cycle of
       ``rst_n`` low completes without PSLVERR, because the port's abort
       acts only while its request is open and the registered response was
       gated by ``rst_n`` for ``PLAYBACK_CMD`` alone.
     - Major
     - The APB slave keeps a busy flag for every core-memory transfer and
       completes it with PSLVERR and zero data in the first cycle of
       ``rst_n`` low, whatever its completion cycle. The refusal glue of
       ``btp_control`` moved into the slave.
     - ``reset_window_edge`` in both builds, the abort assertions of each
       window in the control checker, ``make formal`` task ``apb``
   * - 70
     - Every port of every layout unit had 450 ps of input and output delay,
       which assumes registered unit boundaries. The register read of a
       channel or coefficient ran from ``paddr`` through the APB slave, the
       64 tiles and back into ``prdata_q`` in one cycle, and each leg passed
       its own layout. The reference pin of the port delays was the first
       register listed, which may sit behind a clock gate.
     - Major
     - Each unit port has an arrival budget, and ``make -C syn
       budget-check`` shows that every connection of the block leaves
       150 ps of wire. The tile read select is registered, so these reads
       complete in the second access cycle (specification, section
       Registers). The port delays are taken from a first-level sink of the
       clock tree.
     - ``make -C syn budget-check``, ``make pnr``, ``apb``,
       ``a_apb_tile_read_wait``
   * - 71
     - The false path from ``rst_n`` and ``presetn`` before placement also
       hid their arcs to ``prdata``, ``pready`` and ``pslverr``.
     - Minor
     - The exception covers the reset fanout into registers and clock-gate
       enables only, and the reset-to-output slack is reported and judged.
     - ``make synth``, ``make -C syn synth-unit-ctrl_apb``
   * - 72
     - The power ratio and the slack of ``make synth`` were printed but never
       failed the target.
     - Minor
     - ``make power``, ``make power-routed``, ``make synth`` and
       ``synth-unit`` exit non-zero on a ratio at or above 40 % or on
       negative or missing slack.
     - ``make synth BTP_BUILD=small``, ``synth-unit`` runs
   * - 73
     - The layout wrappers of history, readout, peak, the ingress front and
       the memory windows left out ports that their units use (the copy
       hold, the event allocation and the memory error flags). Those layouts
       dropped the logic behind an output or took an input as constant.
     - Major
     - The wrappers carry every port, and ``budget-check`` fails on a unit
       port that is used and missing from its wrapper.
     - ``make -C syn budget-check``
   * - 74
     - The budgets estimated that chains through several units overran
       the cycle: the timer's resync through the readout's ready count and
       the framer's take count back into the readout (488 ps short at a
       flop), the readout's copy read request into the history (165 ps
       short at a clock gate), the raw beat enable through the ingress
       lanes into the history (58 ps) and the MASK write through the global
       registers into the lane's slice gate (226 ps).
     - Major
     - Each chain is cut without moving a cycle at the ports. The timer's
       broadcast outputs leave flops loaded from its look-ahead. The
       readout registers the slot take and shifts the slots out one cycle
       later, and a resync keeps the event in transmission from the queue
       registers. The history sends its recording bounds one cycle early,
       and the copy engine compares the next word with them and registers
       the request and the address. The ingress front forms the next-cycle
       mask from the voted mask and the APB slave's MASK write strobes, and
       the raw beat flag from the beat index and the mask. The budgets then
       estimate no chain over the cycle.
     - ``make test`` (``mask_edges``, ``take_count``, ``resync_take``,
       ``copy_start`` and the raw tests), ``make formal``, ``make -C syn
       budgets``

The three small soak seeds that failed after the fixes above (8,000
crossings) were traced to the model, as given in the following table.

.. list-table:: Review of the remaining small soak seeds
   :header-rows: 1
   :widths: 4 40 10 28 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 75
     - An ``OVERFLOW_COUNT`` read whose access cycle is the first cycle of
       ``rst_n`` low returns the count held before the reset (3 and 14),
       where the model expected 0. The specification (section STATUS
       fields) clears the counters from the cycle after ``rst_n`` is low,
       and a read returns the value held in its access cycle (section
       Registers), so the design is right. The model cleared its overflow
       count before it checked the read of that cycle.
     - Minor
     - The model takes a read that completes in the first cycle of
       ``rst_n`` low against the count from before the reset, as it
       already did for the other counters.
     - ``reset_count_read`` in both builds, ``soak`` small seeds 160 and
       193
   * - 76
     - After two resyncs, a header slot sent before the second one was
       matched to an accept that the first resync had dropped (crossing
       156 in place of 160, frame at cycle 55,448). A resync drops every
       event whose header slot is not in a frame with ``frame_start`` at or
       before three cycles after it (section Event stream), and the design
       did so. The model stamped the accepts that it had left undecided
       with the second resync again, and then took their header slots as
       still due.
     - Minor
     - An accept keeps the cycle of the first resync that met it.
     - ``soak`` small seed 168. No directed test reaches it, because the
       accept must still be undecided in the model at the second resync


The port budgets were then drawn again, and the review of that work found the
faults of the following table.

.. list-table:: Review of the port budgets
   :header-rows: 1
   :widths: 4 40 10 28 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 77
     - Every broadcast output of the crossing timer (lock, phase, slot,
       re-lock, swap boundary, accepts, resync and frame start) passed
       through ``rst_n``, a block input that arrives 450 ps after the edge,
       so the timer's phase had a budget of 900 ps where its registers need
       about 400 ps, and each chain of row 74 started that much later.
     - Major
     - ``rst_n`` left the broadcast terms. The units whose state outlives
       a core reset (the bank register, the swap request and the
       ``STATUS`` read of both) gate the swap with ``rst_n`` themselves,
       and every other consumer is reset in the same cycle. The chains of
       row 74 moved 300 to 500 ps earlier.
     - ``make test`` and ``make formal`` unchanged, ``make -C syn
       budgets``, the timer's layout
   * - 78
     - The budget table gave each output its own estimate and each
       receiver the rest of the cycle, so the FIR feed missed its budget by
       206.8 ps on ``job_coef`` while the engine that takes it met its own
       with 126.2 ps to spare.
     - Minor
     - Each output takes its estimate plus half of the slack to its latest
       receiving flop, and every path through a unit carries 60 ps for its
       port buffers. The routed check times every unit against the current
       table.
     - ``make -C syn budgets``, ``make pnr``
   * - 79
     - A clock-gate enable was budgeted as a flop input, but a gate takes
       its clock at the root of its own tree, about 110 ps ahead of the
       reference register, and needs 66 ps of setup. The ingress lane's
       slice gate missed by 32.8 ps from ``port_enable``.
     - Minor
     - Clock-gate enables are a class of their own in the boundary delays,
       with 200 ps of setup in the budgets.
     - ``make -C syn budgets``, the ingress lane's layout
   * - 80
     - The FIR feed missed its layout budget by 34.5 ps from
       ``timing_bank`` to ``job_coef``, because the bank held for the
       crossing selected between the coefficients of both banks of every
       channel ahead of the wide channel select. The bank cannot be taken
       from a register of the feed, because a swap shows in the very cycle
       of the schedule start.
     - Minor
     - Each engine's select carries the coefficients of both banks of one
       channel, and the bank selects last. The checker asserts that every
       valid job carries its channel's coefficients in the bank held for the
       crossing.
     - ``make test`` (``fir_unit``, ``bank_swap``, ``bank_rules``,
       ``swap_pair``), the FIR feed's layout
   * - 81
     - The history's layout missed setup by 179.9 ps from ``hist_read_req``
       into a raw-history macro gate. Row 79 allows a gate 200 ps for its
       early clock and its setup, but the history's gates take their clock up
       to 198 ps (macro gates) and 335 ps (logic gates) ahead of the
       reference register after clock-tree synthesis, 307 ps after routing,
       and the x4 gate needs 110 ps of setup at the slow corner.
     - Major
     - Not fixed. A larger allowance moves the budget of every port that
       reaches a clock gate and of the outputs that drive those ports, so
       every such unit needs a new layout. Listed in the known issues.
     - The history's layout, not yet run with a larger allowance
