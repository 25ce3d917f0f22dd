===============================================
Bariloche-TPG Verification Plan
===============================================

.. sectnum::

Environment
===========

The block is verified at the top level, in both builds, by one module-based
SystemVerilog testbench (``btp_tb``). Bus-functional models drive the ADC
beats, the timing commands and APB. A lane monitor decodes every frame, checks
its CRC, PRBS-31 sequence and latency, and an event monitor rebuilds the raw
event stream. A transaction-level reference model, written from the interface
specification, predicts every frame, energy, raw event and register read. The
FIR engines and the readout manager also have testbenches of their own, in
which SciPy ``lfilter`` and a readout model inside the testbench give the
expected values.

Every test runs with the bound checkers of ``rtl/btp_sva.f`` and with random
initial state (``--x-initial unique``, ``+verilator+rand+reset+2``) on a fixed
seed. A test passes only when the model, the monitors, the bus-functional
models and the assertions report no error.

Features and tests
==================

Every feature and rule of the interface specification is listed in the
following table, by its section title, with the tests that exercise it, its
cover points (section Cover points) and the design review findings it closes
(by number in the design review). A test named in the table runs in both
builds. The lane monitor and the reference model check every frame of every
test, so the latency, frame layout and CRC rows hold for the whole suite.

.. list-table:: Features, tests and cover points
   :header-rows: 1
   :widths: 24 30 28 10

   * - Specification section and rule
     - Tests
     - Cover points
     - Review
   * - Input beats, timer lock
     - ``smoke``, ``resets``, every test
     -
     -
   * - Input errors: the four kinds, one count per cycle
     - ``errors``, ``beat_gaps``
     -
     -
   * - Input errors: a missing beat is processed as zeros, in the energies
       and in the raw history
     - ``beat_gaps``
     -
     -
   * - Timing commands, command errors, phase-0 rule
     - ``errors``, ``bcr``, ``resync_phases``
     -
     -
   * - Timing commands before the lock are ignored and not counted
     - ``lock_numbers``
     -
     -
   * - Resync beside the frame of a header slot: an accepted resync in each
       phase 0 to 10, once in the frame that carries the header slot of an
       event, which must finish, and once in the 11 cycles before that frame,
       where the event and a later waiting one must be dropped, except for a
       resync up to three cycles before the frame, whose header slot counts
       as sent and whose event must finish
     - ``resync_header``
     - ``cov_resync_before_frame``, ``cov_resync_in_transmission``
     -
   * - Resync beside a take during a transmission: a long event in
       transmission (``N`` 8 in the large build and 6 in the small build, so
       that its last frame has a free lane) with two short events behind it,
       every lane framed and more slots ready than lanes. An accepted resync from two cycles
       before to two cycles after the take of a frame inside the long event,
       and of the frame that carries its last slots and the header slot of
       the second event. The long event must finish, the second event must
       finish exactly when its header slot was taken at or before the
       resync, the third is dropped and an event accepted after the resync
       must be sent whole
     - ``resync_take``
     -
     -
   * - Crossing counter, BCR offset, orbit wrap, misalignment
     - ``bcr``, ``lock_numbers``
     - ``cov_misaligned_bcr``
     - 6
   * - Crossing counter: a BCR with the locking strobe, numbers above
       ``ORBIT_LEN`` - 1 running to 4095 and wrapping to 0
     - ``lock_numbers``
     -
     -
   * - Resync, aligned and after strobe drift
     - ``resync``, ``resync_phases``, ``raw_resync``, ``raw_resync_shift``
     - ``cg_resync_phase``
     - 4, 11
   * - Sample conditioning: pedestal, phase select, delay
     - ``numpy``, ``pulses``, ``masks``, ``random``, ``config_timing``
     -
     -
   * - Sample conditioning at the ends of the range: raw 0 below a pedestal
       of 4095, raw 4094 with a pedestal of 0
     - ``extremes``
     -
     -
   * - FIR filter and engine schedule
     - ``fir_unit``, ``numpy``, ``consecutive``, ``extremes``
     -
     - 7
   * - Coefficient banks, swap at the crossing boundary
     - ``bank_swap``, ``consecutive``, ``numpy``, ``bank_rules``
     - ``cg_swap_phase``
     - 8
   * - Coefficient banks: ``presetn`` low from ``T(n) + k`` for every ``k``
       of a crossing, for one and for three cycles, with bank 0 and bank 1
       active before, alone, after a swap request that it drops and before
       a swap request that applies to crossing ``n``. ``BANK`` is checked in
       the headers of crossings ``n - 1``, ``n`` and ``n + 1`` on every lane
     - ``presetn_bank``
     - ``cov_apb_reset_bank_last``, ``cov_apb_reset_bank_next``
     -
   * - Coefficient banks: a swap request at ``T(n) + 3`` and one after it,
       ``STATUS.SWAP_PENDING``, the bank and a pending swap kept by
       ``rst_n`` and cleared by ``presetn``
     - ``bank_rules``
     -
     -
   * - Coefficient banks: two swap requests, the first at ``T(n)`` to
       ``T(n) + 3`` and the second from two cycles later to ``T(n) + 7``,
       with bank 0 and bank 1 active before. A second request up to
       ``T(n) + 3`` adds no swap and one from ``T(n) + 4`` on swaps again
       for crossing ``n + 1``. ``BANK`` is checked in the headers of
       crossings ``n - 1`` to ``n + 2`` on every lane
     - ``swap_pair``
     -
     - 57
   * - Peak detection, tie rule
     - ``adjacent``, ``numpy``, ``pulses``, ``smoke``, ``ties``
     - ``cov_adjacent_pulses``
     -
   * - Peak detection: unsaturated plateaus of 2 to 5 outputs, starting on
       either output of a crossing, with either phase selection
     - ``ties``
     -
     -
   * - Energy: clip, scale, calibration LUT
     - ``numpy``, ``random``, ``apb``, ``extremes``
     -
     -
   * - Energy: address saturated at 1023, ``SCALE`` 15, a fired output with
       address 0 reads no entry, outputs below zero clip to energy 0
     - ``extremes``
     -
     -
   * - Saturation override
     - ``flat_top``, ``small_sat``, ``flags``
     - ``cov_flat_top_input``, ``cov_saturated_energy``
     - 12
   * - Warm-up
     - ``masks``, ``flags``, ``resync``
     -
     -
   * - Masking
     - ``masks``, ``raw_masks``, ``power``
     -
     - 9
   * - Latency
     - ``consecutive``, every test
     -
     - 1, 10
   * - Frame layout, header, CRC
     - ``flags``, ``bank_swap``, ``errors``, every test
     -
     -
   * - Lane modes, PRBS-31
     - ``lanes``, ``raw_lanes``
     - ``cg_lane_mode``, ``cov_mode_change_in_flight``
     - 5
   * - Raw history, written-word map
     - ``raw_basic``, ``raw_masks``, ``raw_freeze``, ``raw_map``
     -
     - 3
   * - Raw history read over APB: a skipped beat reads as zero over older
       data, and the map is cleared by an unfreeze and by ``rst_n``
     - ``raw_map``
     -
     -
   * - Spy history
     - ``raw_freeze``, ``extremes``, ``raw_map``
     -
     -
   * - Spy history: outputs saturated to 32767 and -32768, the arithmetic
       shift of a negative output, the map kept by an unfreeze and cleared by
       ``rst_n``
     - ``extremes``, ``raw_map``
     -
     -
   * - Spy history: words of masked channels read as zero. A mask that
       masks enabled channels and enables masked ones in the same spy words
       is written while recording and while frozen, and the crossings around
       each change are read. Unfreezes with the access cycle in phases 0, 1,
       2 and 6 resume with the crossing before (phases 0 and 1) or with
       their own crossing, and the three crossings on each side of the first
       one recorded are read. Every word read is compared with the one value
       of the reference model, and the test fails when a word is left
       unchecked. The bound assertions ``a_spy_capture_from_first`` and
       ``a_spy_capture_to_last`` check in every test that a crossing is
       captured whole unless a re-lock cuts it
     - ``spy_resume``
     - ``cov_spy_mask_swap``, ``cov_spy_read_after_unfreeze``
     -
   * - Spy history: a spy freeze one to four crossings after the lock that
       follows ``rst_n`` of one and of five cycles in traffic, and the
       positions recorded since the lock read back. The energy words are
       checked exactly and the FIR words are left open, as the rules
       without a top-level test below give. The test fails unless reads
       decided in their first access cycle were checked whole
     - ``spy_reset_read``
     -
     - 56
   * - Crossings cut by a re-lock: three re-locks, in old-timing phases 1, 6
       and 3, while both histories record. They cut the spy schedule of a
       crossing after 8, 2 and 10 words, and the raw beats of a crossing
       from beat 1 (phase 1, both builds), beat 6 or beat 3 (large build).
       An event whose first crossing is the raw crossing cut is accepted and
       checked against the model, and both histories are then frozen and
       read around the cuts. Every word of a cut spy position and every
       missing raw beat must read as zero, and every other word is compared
       with the model. ``a_spy_cut_reads_zero``, ``a_spy_pos_whole``,
       ``a_spy_start_crossing`` and ``a_raw_row_starts_clear`` check the
       rule in every test
     - ``spy_resume``
     -
     - 35, 36, 37
   * - Freeze and unfreeze
     - ``raw_freeze``, ``raw_freeze_edges``
     - ``cov_freeze_events_waiting``, ``cov_unfreeze_events_waiting``
     - 2, 14
   * - Freeze: a software trigger at ``T(n) - 2`` to ``T(n) + 1``, and a raw
       unfreeze at ``T(n) - 3`` to ``T(n) + 1`` with ``STATUS.RAW_FROZEN``
       read at ``T(n) + 3`` and crossing ``n`` read back. For each unfreeze
       cycle, three events reach back to crossing ``n`` in turn: accepted in
       ``n`` with ``LB`` 0 and ``N`` 4, and in ``n + 1`` with ``LB`` 1 and 2
       and ``N`` 8. Each must arrive whole, the model must predict every
       slot, and the incomplete bit it predicts must be set when crossing
       ``n`` or ``n - 1`` was not recorded
     - ``raw_freeze_edges``
     -
     -
   * - Freeze: history reads that meet a freeze or an unfreeze. A raw and a
       spy read set up in every cycle from 17 cycles before the status is set
       by a freeze on an accept or by a software trigger, and in every cycle
       from the first after a raw or spy unfreeze write until the status
       clears. The model decides each read by the status in its first access
       cycle and in the cycle it takes its word, and checks its data or
       PSLVERR and the cycle of ``pready``. One APB master carries both the
       command and the read, so a raw unfreeze clears the status at most 11
       cycles after the setup cycle of a read that follows it, a spy unfreeze
       at most 12, and a raw trigger sets it at most ``BEATS`` + 12, and the
       later cycles of the 16-cycle limit are not reached
     - ``raw_read_freeze``
     - ``cov_history_read_near_freeze``, ``cov_history_read_near_unfreeze``
     -
   * - Freeze: raw unfreeze corners. An unfreeze at ``T(n) - 1`` and ``T(n)``
       after one event accepted one to five crossings before ``n`` while
       frozen, which restarts recording with the first crossing that starts
       at or after both the access cycle and the third cycle after the last
       copy cycle of the event. An unfreeze one cycle before, in and after a
       re-locking phase 0, and in and before it with the derandomizer full,
       the lanes in constant mode and an accept dropped there. Because the
       resync drops every waiting event, the re-locking strobe is held back
       with an accept at every phase 0 of the old timing until eight events
       are held and copied, and the test fails unless the unfreeze in that
       phase 0 meets the dropped accept. A freeze and an unfreeze on
       crossings cut by re-locks 1, 4, 7 and 10 cycles late.
       The crossing taken is read from ``STATUS.RAW_FROZEN`` and must be the
       one that the model gives from the copy schedule. The model then checks
       an event over that crossing and the ring reads exactly. A raw read in
       the last raw cycle of a crossing while the next strobe comes 1 to 4
       cycles late after a resync, with its data and ``pready`` cycle checked
       by the model. One re-lock holds such a read at most until ``A + 11``,
       so the take forced in ``A + 11`` is not reached
     - ``raw_freeze_corners``
     - ``cov_unfreeze_at_start_events_held``, ``cov_unfreeze_at_relock``,
       ``cov_unfreeze_at_relock_accept_dropped``
     -
   * - Events: copy cycles beside a re-locking strobe. A resync is taken
       three cycles before an old phase 0 that has no strobe, and the strobe
       comes 1 to ``BEATS`` cycles after that phase 0, or after the next
       one, so that the copy cycle after the strobe meets the write of the
       last beat of the cut crossing. Accepts come in either old phase 0, or
       in both, with ``LB`` 1 to 3 and ``N`` 2, 4, 5 and 8, each reaching
       back to crossings recorded whole. An accept one crossing before the
       strobe has its copy in progress there. Every event is checked slot by
       slot against the model and must arrive whole. A re-locking strobe
       after the accept leaves the events without exact ready cycles, so the
       copy schedule is checked through a raw unfreeze instead. In one round
       of each kind with ``N`` above 4 the accept freezes the raw history,
       which stops after the re-locking crossing, and an unfreeze written
       once the status is set waits for the copy. The crossing with which
       recording restarts is read from ``STATUS.RAW_FROZEN`` and must be the
       one that the model gives, which moves by one crossing when the copy
       cycle after the strobe carries no word
     - ``relock_copy``
     - ``cov_relock_after_accept``, ``cov_relock_late_after_accept``
     -
   * - Events: look-back, sample count, incomplete flag
     - ``raw_basic``, ``raw_masks``, ``readout_unit``
     - ``cg_accept``
     -
   * - Derandomizer full, dropped accepts, overflow
     - ``raw_queue``, ``raw_load``, ``readout_unit``
     - ``cov_accept_full``, ``cov_accept_full_max_lookback``
     -
   * - Derandomizer count at a take: eight events held and an accept at a
       re-locking strobe placed on the take of an old frame. When that take
       carries the last slot of the oldest event the accept must be
       allocated, and when one slot of it is still left the accept must be
       dropped, with ``OVERFLOW`` clear in the frame taken in the cycle of
       the drop and set in the frame of the re-locking crossing
     - ``take_count``
     -
     -
   * - Overflow: ``OVERFLOW_COUNT`` cleared by a write from two cycles
       before to eight cycles after a dropped accept, with every lane in
       constant mode so that the derandomizer stays full. A clear up to
       ``T(a) + 2`` must leave the drop counted and a later one must clear
       it
     - ``overflow_clear``
     -
     - 58
   * - Overflow: ``OVERFLOW_COUNT`` read after three dropped accepts, with
       ``rst_n`` falling in the setup cycle of the read, in its access cycle
       and in the cycle after it, for five cycles, and for one cycle in the
       access cycle. Only the read whose setup cycle has ``rst_n`` low must
       return 0, and the others must return the three drops
     - ``reset_count_read``
     -
     - 75
   * - Event stream and raw slots
     - ``raw_basic``, ``raw_lanes``, ``raw_load``
     - ``cov_mode_change_in_flight``
     - 5
   * - Event stream: ready cycles of the header slot and the first data slot
       of an event that finds the readout idle. One event at a time, for
       every ``N`` from 2 to 8 with ``LB`` 0, 1, 2, 9, 37 and 200, each
       accepted after the last slot of the one before, with every lane
       framed. The test fails unless the model has checked the ready cycles
       of every event
     - ``raw_ready``
     - ``cg_accept``
     - 43
   * - Event stream: copy start of an event with ``LB`` 1 and ``N`` 5 and 8,
       whose last crossing is its accept crossing, after a re-locking strobe
       ``BEATS`` + 1 and ``BEATS`` + 2 cycles after the accept, so that the
       first copy cycle after the strobe is ``T(x) + BEATS + 2`` or the cycle
       after. The accept freezes the raw history and an unfreeze waits for
       the copy. The crossing with which recording restarts must be the one
       that the copy schedule gives, which moves by one crossing when the
       copy starts a copy cycle late
     - ``copy_start``
     -
     -
   * - Event stream: an event accepted with the locking strobe after
       ``rst_n`` of one and of four cycles, and one and two crossings later,
       with ``N`` 2, 4, 5 and 8 and ``LB`` reaching back to the locking
       crossing. No frame is sent before the frame of the locking crossing,
       and the header slot and first data slot must leave in the first frame
       taken at or after their ready cycles. The test fails unless the model
       checks the ready cycles of every such event
     - ``lock_accept``
     -
     - 55
   * - Registers: map, access types, PSLVERR, the wait state of a channel or
       coefficient read and none on any other register access
     - ``apb``, ``errors``, ``status_clear``
     -
     -
   * - Calibration LUT window: four entries per word, the unmapped rest of
       each channel's window, access during core reset
     - ``apb``, ``resets``, ``random``
     -
     -
   * - Configuration timing
     - ``masks``, ``lanes``, ``bank_swap``, ``config_timing``,
       ``lock_numbers``
     - ``cg_swap_phase``
     -
   * - Configuration timing: ``MASK``, ``PEDESTAL``, ``PHASE_SEL``,
       ``DELAY``, ``SCALE`` and a tap of the active bank written one cycle
       before, at and after their last applying cycle, for a channel of the
       first and of the last beat. ``ORBIT_LEN`` and ``BCR_OFFSET`` from
       ``T(n) - 2`` to ``T(n) + 1``
     - ``config_timing``, ``lock_numbers``
     -
     -
   * - Configuration timing: ``MASK0`` and ``MASK1`` written with access
       cycle ``T(n) + j`` for every ``j`` from the first beat of the register
       to one past its last, so that every beat ``k`` sees a write at
       ``T(n) + k`` and at ``T(n) + k + 1``, masking and unmasking one channel
       of each beat while another channel of the beat stays enabled. The
       energies of crossings ``n - 1`` to ``n + 1`` after a mask, and the end
       of the warm-up after an unmask, are checked, and an event and APB reads
       of the frozen raw history cover the samples of crossings ``n`` and
       ``n + 1``
     - ``mask_edges``
     -
     -
   * - Configuration protection (TMR, scrub)
     - ``tmr``, ``tmr_write``
     -
     - 13
   * - Requests that meet: two swap requests before one boundary, a scrub
       and a write to one register, a W1C clear and a new event. A write in
       each cycle of the scrub period is read back. The RC clear of a
       counter is checked only to read 1 when its access cycle is at or
       before the event, because the specification gives no counter latency
     - ``bank_rules``, ``tmr_write``, ``status_clear``
     -
     -
   * - Clocks and resets: each reset alone, in traffic, access after it
     - ``resets``, ``resync_phases``, ``raw_resets``, ``reset_state``
     - ``cov_core_reset_in_traffic``, ``cov_apb_reset_in_traffic``,
       ``cov_apb_reset_in_transfer``, ``cov_access_after_core_reset``,
       ``cov_access_after_apb_reset``
     -
   * - Clocks and resets: flags and counters kept by ``presetn`` and cleared
       by ``rst_n``, LUT and test memory kept by both, the timer unlocked and
       numbered 0, register access and refused memory access while ``rst_n``
       is low, commands ignored in it
     - ``reset_state``
     -
     -
   * - Clocks and resets: ``rst_n`` low for one and for 20 cycles, from each
       cycle between the setup cycle of a transfer and the cycle after its
       ``pready``, for a test-memory read and write, a LUT read and write and
       a read of the frozen raw and spy histories. A transfer with ``rst_n``
       low in its setup cycle must get PSLVERR in its first access cycle, and
       one that ``rst_n`` meets later must get it in the first cycle with
       ``rst_n`` low, where a read returns zero. A word written is read back.
       A test-memory word is unchanged after a write with ``rst_n`` low in its
       first access cycle, a word written with ``rst_n`` low in none of its
       cycles holds the new value, and any other holds the old or the new
       one. After each long reset a transfer has its setup cycle or its first
       access cycle in the first cycle with ``rst_n`` high. Only the second
       completes without PSLVERR, and a history read gets PSLVERR either way,
       because the reset unfroze the history
     - ``reset_window_edge``
     - ``cov_core_reset_in_memory_access``,
       ``cov_core_reset_at_memory_completion``
     -
   * - Clocks and resets: an APB reset of 1 to 3 cycles cuts a test-memory
       write or read, a raw history read or a LUT read from its first access
       cycle to 15 cycles into it, and a transfer to the same memory has its
       setup phase in the first cycle after ``presetn`` rises. Its limit is
       counted from the end of the cut access, and a write cut after its
       first access cycle is seen by the read that follows. A test-memory
       write behind a cut write has its first access cycle 1 to 5 cycles
       before a test pulse sets ``STATUS.PLAYBACK``, and is either refused or
       written
     - ``apb_cut``
     - ``cov_test_access_after_cut_write``,
       ``cov_test_access_after_cut_read``, ``cov_raw_access_after_cut``,
       ``cov_lut_access_after_cut``
     -
   * - Playback: test-pulse start, software start, loop, stop, PSLVERR
       during playback
     - ``playback``
     - ``cov_playback_test_pulse``, ``cov_playback_software``,
       ``cov_playback_stop``, ``cov_playback_apb_error``
     -
   * - Playback: STOP from before a test pulse to the first played crossing,
       with the status read around the run
     - ``playback_edges``
     - ``cov_playback_stop_at_pulse``, ``cov_playback_stop_after_pulse``
     - 18
   * - Playback: ``PLAYBACK_CFG`` written two cycles before and after a START,
       and from ``T(t) - 2`` to ``T(t) + 2`` for a test pulse
     - ``playback_edges``
     - ``cov_playback_cfg_near_start``, ``cov_playback_cfg_near_pulse``
     - 20
   * - Playback: ``rst_n`` low for exactly one cycle at ``T(n)`` + 0, 1, 3,
       7 and 10, while playback is armed and while a loop run plays and is
       armed. No run goes on, a test pulse after the reset starts nothing,
       and a new arm and pulse play again
     - ``playback_rst_pulse``
     - ``cov_core_reset_pulse_armed``, ``cov_core_reset_pulse_playing``
     -
   * - Playback: ``PLAYBACK_CMD`` written while ``rst_n`` is low, and in the
       first cycle after
     - ``playback_edges``
     - ``cov_playback_command_in_reset``
     - 21
   * - Test memory: reads and writes from ``T(t) - 2`` to ``T(t) + 3`` of a
       test pulse followed by a re-locking strobe 1, 2, 5 and 10 cycles later.
       The run starts with the re-locking crossing, or with the next one for
       a strobe 1 or 2 cycles after the pulse, and plays every word written
     - ``playback_edges``
     - ``cov_test_access_relock_pulse``, ``cov_test_write_relock_pulse``
     - 23
   * - Playback: a START whose access cycle is the cycle of a test pulse,
       with a re-locking strobe 2 and 5 cycles after the pulse
     - ``playback_edges``
     -
     -
   * - Freeze: history reads under malformed timing. Both histories are
       frozen by software, and raw and spy reads at random addresses run
       back to back while the input has a strobe in every cycle, strobes at
       random phases, bursts of resyncs with ADC crossings and with random
       strobes, a resync with a strobe at each phase 0 to 10 of the ADC
       timing (alone and with a resync pending), and a resync with a strobe
       in every cycle for six crossings. Every read must have ``pready`` at
       most 16 cycles after its first access cycle, and the model checks its
       data or PSLVERR
     - ``malformed_timing``
     -
     - 50
   * - Freeze: a raw trigger in the crossing ``n`` with which a raw unfreeze
       takes effect, by an accept at ``T(n)`` with freeze on accept and by
       software at ``T(n) + 1``, each after an unfreeze at ``T(n) - 2`` with
       the derandomizer empty. The history must stop after ``n + 1``
     - ``raw_trigger_resume``
     - ``cov_raw_trigger_at_resume``, ``cov_raw_accept_trigger_at_resume``
     - 51
   * - Freeze: a raw and a spy software trigger after ``rst_n`` with the
       ADC held, before the timer locks. The history must record the locking
       crossing only, with the frozen status and ``RAW_POS`` or ``SPY_POS``
       checked
     - ``trigger_unlocked``
     - ``cov_trigger_unlocked``
     - 52
   * - Raw path under random load (section Soak test): accepts down to one
       crossing apart with ``N`` 2 to 8 and ``LB`` up to 200 with the
       derandomizer full, raw and spy freezes and unfreezes by accept and by
       software, history reads at random times and across the freeze and
       unfreeze edges, resyncs in every phase with shifted strobes that
       re-lock, BCR, mask, lane-mode and bank changes, and ``presetn`` and
       ``rst_n`` pulses of one cycle and more, all in traffic. Raw unfreezes
       before the freeze completes and while another waits, raw triggers
       while an unfreeze waits, in the crossing it takes effect with and
       beside the edges of the frozen status, accepts in the access cycle
       of ``READOUT_CFG`` and ``FREEZE_CFG`` writes, and freeze triggers
       before the timer locks
     - ``soak``
     - ``cov_raw_read_at_unfreeze``, ``cov_spy_read_at_unfreeze``,
       ``cov_raw_read_at_freeze``, ``cov_spy_read_at_freeze``,
       ``cov_accept_full_max_lookback``, ``cg_resync_phase``,
       ``cov_resync_before_header_take``,
       ``cov_apb_reset_pulse_in_traffic``,
       ``cov_core_reset_pulse_in_traffic``, ``cov_apb_reset_across_start``,
       ``cov_raw_unfreeze_before_frozen``, ``cov_raw_unfreeze_while_waiting``,
       ``cov_raw_trigger_while_waiting``, ``cov_raw_trigger_at_resume``,
       ``cov_raw_accept_trigger_at_resume``,
       ``cov_raw_trigger_near_frozen_edge``,
       ``cov_accept_at_readout_cfg_write``,
       ``cov_accept_at_freeze_cfg_write``, ``cov_trigger_unlocked``
     -
   * - Target: energies within 1 LSB of the NumPy model of the chain, and
       99 % of shaped pulses above 10 counts in the right crossing, with the
       misses printed
     - ``numpy``, ``pulses``
     -
     -
   * - Target: fewer than one overflow in 1,000 accepts at a mean spacing of
       60 crossings and eight samples, with the frames checked by the model.
       ``make test`` runs 600 accepts and ``make test-raw-load`` 20,000
     - ``raw_load``
     -
     -

The following rules have no top-level test that checks them.

* A counter stops at its largest value. Reaching it takes 2\ :sup:`32`
  events, which no simulation of the suite can send.
* The event number wraps after 65,536 accepts. No test sends that many.
* The calibration LUT is read only on a peak, masked channels do not toggle,
  masked FIR slots get zero operands and the histories are clock-gated while
  frozen. None of these shows at the ports. The gating assertions of section
  Power run, the FIR proofs of section Formal proofs and the macro clock
  check of section Macro clocks cover parts of them.
* The specification does not say what the delay lines and filter windows
  hold after ``rst_n`` empties the pipeline. The reference model therefore
  does not check the FIR outputs of a channel in the spy history until its
  first warm-up has ended after a ``rst_n`` that follows processed
  crossings. The energies of those crossings are checked. With zero samples
  in place of the crossings before the reset, and with the samples held
  before it, the model differed from the design in some of these words.
* The specification does not say whether a LUT write refused for ``rst_n``
  is done, nor whether a test-memory write refused for ``rst_n`` in its setup
  cycle alone is. The reference model and ``reset_window_edge`` accept the
  old or the new value of the word.
* A read of ``OVERFLOW_COUNT`` or ``STATUS.OVERFLOW`` may count a drop from
  the cycle of its accept to four cycles later. The specification has the
  drop show from ``T(a) + 3``, but the reference model decides a drop only
  after such a read has completed. A read of ``STATUS.RESYNC_PENDING`` in the
  three cycles after a resync, or after the strobe that ends it, may return
  either value, where the specification gives the change from two cycles
  after the port event.
* An accept dropped in the last cycles before ``rst_n`` has no frame before
  the reset, and the first frame after the reset may or may not carry its
  ``OVERFLOW``. An accept that a resync meets before its drop is decided, and
  whose header slot never comes, may have been dropped on a full
  derandomizer or by the resync, so ``OVERFLOW_COUNT`` and
  ``STATUS.OVERFLOW`` may or may not count it.
* An accept meets the take of a frame only at a re-locking strobe in cycle
  ``t``, where the take of the frame at ``t + 3`` is the last take of the old
  timing. A take one cycle after an accept, which the derandomizer must still
  count, therefore never occurs, and ``take_count`` checks the take in the
  cycle of the accept only.
* A raw history read takes its word in a copy cycle ``A + 11`` only after
  re-locking strobes in ``A + 9`` and ``A + 10``, which need a resync
  accepted in ``A + 9``. That resync ends every copy in progress, and the
  first accept after it has no word due before ``A + 12``, so no event can
  lose a word to that take. ``malformed_timing`` reaches such takes without
  events.
* In the small build the cycle ``T(x) + BEATS + 2`` is a copy cycle only
  after a re-locking strobe in ``T(x) + 3``, which leaves the event without
  exact ready cycles. ``copy_start`` checks that copy start through a raw
  unfreeze instead. In the large build ``raw_ready`` checks the exact ready
  cycles where the two bounds of the copy start meet, and the events with
  ``LB`` 0 and ``N`` 2 to 4 place the header slot on the take, so that a copy
  started one copy cycle late moves it to the next frame.
* A spy word is written with the ``SCALE`` of its crossing. The reference
  model takes ``SCALE`` for the spy words at the end of the crossing's LUT
  reads rather than at the cycle of section Configuration timing, so a test
  must not read the spy words of a crossing whose ``SCALE`` was written
  during it.

Cover points
============

The cover points are placed in the testbench module ``btp_cover``. They
observe the top-level ports only. To do so ``btp_cover`` keeps its own copy of
the crossing timer, the crossing counter and the few registers it needs,
decoded from the APB transfers, and counts the events in the derandomizer from
the accepts and the ``RAW_LAST`` flags of the frame headers. The cover points
are listed in the following table.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Hit when
   * - ``cg_lane_mode``
     - A frame starts with lane ``l`` in mode ``m``, for every lane and mode
   * - ``cov_mode_change_in_flight``
     - ``LANE_MODE`` is written with a new value while an event is between its
       header slot and its last slot
   * - ``cg_swap_phase``
     - A bank swap is requested with its access cycle in phase ``p``, for
       every phase 0 to 10
   * - ``cov_misaligned_bcr``
     - A BCR is accepted in a crossing whose number without the BCR differs
       from ``BCR_OFFSET``
   * - ``cg_resync_phase``
     - A resync is accepted in timer phase ``p``, for every phase 0 to 10
   * - ``cov_resync_before_frame``
     - A frame starts 1 to 4 cycles after a resync accepted while an event
       waits for its header slot
   * - ``cov_resync_in_transmission``
     - A resync is accepted while an event is in transmission and another
       waits
   * - ``cg_accept``
     - An accept is taken with ``LOOKBACK`` 0 and 200, and with ``NSAMPLES``
       2, 4, 5 and 8
   * - ``cov_accept_full``
     - An accept finds eight events in the derandomizer
   * - ``cov_accept_full_max_lookback``
     - The same, with ``LOOKBACK`` 200
   * - ``cov_freeze_events_waiting``
     - A raw freeze is triggered, by software or on an accept, while events
       are in the derandomizer
   * - ``cov_unfreeze_events_waiting``
     - A raw unfreeze is requested while events are in the derandomizer
   * - ``cov_unfreeze_at_start_events_held``
     - The same, with the access cycle in phase 10 or 0
   * - ``cov_unfreeze_at_relock``
     - A raw unfreeze has its access cycle in a re-locking phase 0 or the
       cycle after
   * - ``cov_unfreeze_at_relock_accept_dropped``
     - The same, with an accept dropped in that phase 0
   * - ``cov_relock_after_accept``
     - A re-locking strobe comes 1 to ``BEATS`` cycles after an accepted L1A
   * - ``cov_relock_late_after_accept``
     - The same, one crossing later, 12 to 11 + ``BEATS`` cycles after the
       accept
   * - ``cov_raw_unfreeze_before_frozen``
     - A raw unfreeze is written after a raw trigger and before the status
       timing of the trigger sets ``STATUS.RAW_FROZEN``
   * - ``cov_raw_unfreeze_while_waiting``
     - A raw unfreeze is written while an earlier one waits for copies
   * - ``cov_raw_trigger_while_waiting``
     - A raw trigger, by software or on an accept, comes while a raw unfreeze
       waits for copies
   * - ``cov_raw_trigger_at_resume``
     - A raw trigger comes in the crossing with which a raw unfreeze written
       with the derandomizer empty takes effect
   * - ``cov_raw_accept_trigger_at_resume``
     - The same, by an accept with freeze on accept in the phase 0 of that
       crossing
   * - ``cov_raw_trigger_near_frozen_edge``
     - A raw trigger comes within 4 cycles before ``STATUS.RAW_FROZEN`` is
       set, or within 6 cycles after a freeze completes or a raw unfreeze
       takes effect
   * - ``cov_accept_at_readout_cfg_write``
     - An accept comes in the access cycle of a ``READOUT_CFG`` write
   * - ``cov_accept_at_freeze_cfg_write``
     - The same, for a ``FREEZE_CFG`` write
   * - ``cov_trigger_unlocked``
     - A freeze trigger is written after ``rst_n`` while the timer is
       unlocked
   * - ``cov_history_read_near_freeze``
     - A history read is set up within 37 cycles after a freeze trigger or an
       accept that freezes
   * - ``cov_history_read_near_unfreeze``
     - A history read is set up within 15 cycles after an unfreeze
   * - ``cov_spy_mask_swap``
     - A ``MASK0`` or ``MASK1`` write masks an enabled channel and enables a
       masked one while the spy history records, taken from the spy triggers
       and unfreezes seen at the ports
   * - ``cov_spy_read_after_unfreeze``
     - A spy history read completes without PSLVERR after a spy unfreeze
       since the last core reset
   * - ``cov_flat_top_input``
     - A beat carries a channel whose four samples are all 4095
   * - ``cov_saturated_energy``
     - A frame header has ``SATURATED`` set
   * - ``cov_adjacent_pulses``
     - One channel has a non-zero energy in two consecutive crossings of
       lane 0 in filtered mode
   * - ``cov_core_reset_in_traffic``
     - ``rst_n`` falls alone while frames are being sent
   * - ``cov_apb_reset_in_traffic``
     - ``presetn`` falls alone while frames are being sent
   * - ``cov_apb_reset_in_transfer``
     - ``presetn`` falls alone during an APB transfer
   * - ``cov_access_after_core_reset``
     - An APB setup phase is in the first cycle after ``rst_n`` rises
   * - ``cov_core_reset_in_memory_access``
     - ``rst_n`` falls while a core-memory transfer is in its access phase
   * - ``cov_core_reset_at_memory_completion``
     - ``rst_n`` falls in the cycle in which a core-memory transfer has
       ``pready`` high
   * - ``cov_access_after_apb_reset``
     - An APB setup phase is in the first cycle after ``presetn`` rises
   * - ``cov_apb_reset_bank_last``
     - ``presetn`` falls in timer phase 4, the last cycle whose reset gives
       the crossing bank 0
   * - ``cov_apb_reset_bank_next``
     - ``presetn`` falls in timer phase 5, whose reset acts from the next
       crossing
   * - ``cov_core_reset_pulse_armed``
     - ``rst_n`` is low for exactly one cycle while ``PLAYBACK_ARMED`` is set,
       as followed from the writes and pulses
   * - ``cov_core_reset_pulse_playing``
     - The same, while the frame headers show ``PLAYBACK``
   * - ``cov_test_access_after_cut_write``
     - ``presetn`` falls in the access phase of a test-memory write, and a
       test-memory transfer has its setup phase in the first cycle after
       ``presetn`` rises
   * - ``cov_test_access_after_cut_read``
     - The same, after a test-memory read
   * - ``cov_raw_access_after_cut``
     - The same, for the raw history
   * - ``cov_lut_access_after_cut``
     - The same, for the calibration LUT
   * - ``cov_playback_test_pulse``
     - A frame header first shows ``PLAYBACK`` after a test pulse
   * - ``cov_playback_software``
     - A frame header first shows ``PLAYBACK`` after a software start
   * - ``cov_playback_stop``
     - A playback stop is written while the headers show ``PLAYBACK``
   * - ``cov_playback_apb_error``
     - An APB transfer completes with PSLVERR while the headers show
       ``PLAYBACK``
   * - ``cov_playback_stop_at_pulse``
     - A STOP is written in the cycle of a test pulse that finds ARM written
   * - ``cov_playback_stop_after_pulse``
     - A STOP is written 1 to 9 cycles after such a test pulse
   * - ``cov_playback_cfg_near_start``
     - ``PLAYBACK_CFG`` is written with its access cycle 1 or 2 cycles from that
       of a START write
   * - ``cov_playback_cfg_near_pulse``
     - ``PLAYBACK_CFG`` is written with its access cycle up to 2 cycles from
       such a test pulse, or in its cycle
   * - ``cov_playback_command_in_reset``
     - A ``PLAYBACK_CMD`` write completes while ``rst_n`` is low
   * - ``cov_test_access_relock_pulse``
     - A test-memory access has its first access cycle in the cycle after such
       a test pulse, and the timer re-locks within 10 cycles of the pulse
   * - ``cov_test_write_relock_pulse``
     - The same, for a write

   * - ``cov_raw_read_at_unfreeze``
     - A raw-history read is in its access phase in the crossing start with
       which a raw unfreeze takes effect. Only an unfreeze written while the
       derandomizer is empty is placed, because the ports do not show when
       the wait for copies ends
   * - ``cov_spy_read_at_unfreeze``
     - A spy-history read is in its access phase in the cycle from which a
       spy unfreeze clears ``STATUS.SPY_FROZEN``
   * - ``cov_raw_read_at_freeze``
     - A raw-history read is in its access phase in the cycle from which a
       raw freeze sets ``STATUS.RAW_FROZEN``
   * - ``cov_spy_read_at_freeze``
     - The same, for the spy history and ``STATUS.SPY_FROZEN``
   * - ``cov_resync_before_header_take``
     - A resync is accepted four cycles before a frame start, in the cycle
       before the framer takes the slots of that frame, while an event whose
       header slot is unsent waits in the derandomizer
   * - ``cov_apb_reset_pulse_in_traffic``
     - ``presetn`` is low for exactly one cycle while frames are being sent
   * - ``cov_core_reset_pulse_in_traffic``
     - The same, for ``rst_n``
   * - ``cov_apb_reset_across_start``
     - ``presetn`` is low in the cycle before a crossing start and in the
       cycle of that start

The freeze and unfreeze cover points follow each history from the triggers
and unfreezes at the ports, with the status timing of the interface
specification, section Freeze. They do not follow re-locks, so a point next to
a re-lock may be placed a few cycles off.

The playback cover points follow ``PLAYBACK_ARMED`` from the writes and the
pulses alone, so a pulse during a run, which the specification refuses, is
also taken as finding playback armed.

Note that "events in the derandomizer" counts an event from its accept until
its last slot is sent, as the specification does. An event that is waiting to
be copied from the raw history is one of them, but the ports do not show when
a copy ends, so the two freeze cover points may also be hit by events that are
already copied.

Code coverage
=============

``make coverage`` builds both builds with Verilator line and user coverage
(``--coverage-line --coverage-user``), runs the whole suite on them, merges
the data files of all tests of a build with ``verilator_coverage`` and reports
the RTL files only, that is every file under ``rtl/`` except the checkers in
``rtl/sva/``. The unit testbenches add their data to the same build.

Lines and branches are counted as follows.

* Verilator places one coverage point on each block of statements, not on
  each line. A line is counted as ``verilator_coverage --write-info`` exports
  it: every source line that a block spans is one line, covered when the
  block ran in any instance. Continuous assignments and declarations carry
  no line point.
* A branch is one arm of a decision: both arms of every ``if`` (an ``if``
  without ``else`` has an empty else arm), every ``else if`` arm, every
  ``case`` item and both arms of every conditional operator. Each arm counts
  once per source location, covered when any instance took it.

The goal is 90 % of the lines and 90 % of the branches in each build. Lines
excluded from the count are listed, each with its reason, in
``dv/coverage_waivers.txt``, and every exclusion removes both its lines and
its branches. Every cover point of ``btp_cover`` must be hit in each build.
A build that misses the goal or a cover point fails ``make coverage``, unless
the miss is in the known-issues list (``dv/tests/known_failures.txt``), in
which case it is printed with its reason.

Results
=======

The figures below were measured by ``make coverage`` on seed 1 in the CI run,
with all 32 top-level tests and both unit testbenches passing in each build.
No line is excluded.

.. table:: Coverage results

   ==============================  =================================  =================================
   Figure                          Large                              Small
   ==============================  =================================  =================================
   RTL lines (goal 90 %)           97.5 % (1,465 of 1,502)            97.5 % (1,473 of 1,510)
   RTL branches (goal 90 %)        99.0 % (588 of 594)                98.8 % (597 of 604)
   Lowest file, lines              ``btp_test_memory`` 78.8 %         ``btp_test_memory`` 78.8 %
   Cover bins hit                  65 of 65                           60 of 60
   ==============================  =================================  =================================

The lines missed in ``btp_test_memory`` were those of its parked write, which
has since been removed. ``make coverage`` has not been run again since, so the
figures of the table are those of the earlier RTL.

Formal proofs
=============

The properties that simulation misses most easily are proved by SymbiYosys on
harnesses in ``dv/formal/``, at the small build's constants, with reset in the
first cycle. Each property is also written as concurrent SVA in the unit's
bound checker, which runs in every simulation. The proofs of ``make formal``
are given in the following table. A proof by k-induction is unbounded, and the
helper invariants it needs are proved in the same task.

.. list-table:: Formal proofs
   :header-rows: 1
   :widths: 10 54 16 20

   * - Unit
     - Property
     - Engine
     - Depth
   * - Readout
     - The copy writes only the oldest allocated record not yet copied, in
       phases 0 to 2, and at most eight records are held.
     - abc pdr
     - Unbounded
   * - Readout
     - The drain reads only copied records, in phases 3 to 10, takes slots
       by the frame rules, and an accept is dropped exactly when eight events
       are held.
     - smtbmc yices
     - k-induction, k = 12
   * - Readout
     - Events leave in accept order, each once, as a header slot and the right
       number of data slots, with first and last flags and header fields that
       match the accept. A resync keeps only the event in transmission.
     - smtbmc yices
     - k-induction, k = 12
   * - Readout
     - Every accepted event is copied within 14 crossings when no resync
       comes.
     - smtbmc yices
     - k-induction, k = 16
   * - Framer
     - No energy-store entry is written between its frame start and the read
       of its beat.
     - smtbmc yices
     - k-induction, k = 36
   * - Framer
     - The slots taken in a frame equal the headers sent with ``RAW_VALID``,
       and the count taken is the smaller of the slots ready and the framed
       lanes.
     - abc pdr
     - Unbounded
   * - FIR array
     - Each enabled channel is served exactly once per half-crossing, and each
       result keeps its tag.
     - abc pdr
     - Unbounded
   * - FIR array
     - An engine slot without an enabled job, that of a masked channel
       included, gets zero operands.
     - abc pdr
     - Unbounded
   * - Control
     - ``pready`` rises only in access cycles, ``pslverr`` only with
       ``pready``, nothing completes while ``presetn`` is low, and a
       memory-backed completion answers its own transfer's request. A
       test-memory access is refused in its first access cycle during a run or
       while ``rst_n`` is low, completes within 4 cycles otherwise, counted as
       in section Clocks and resets of the interface specification, and the
       test memory acknowledges a request 2 cycles after it rises. A memory
       access whose setup cycle has ``rst_n`` low completes with PSLVERR in
       its first access cycle, and one in flight when ``rst_n`` falls
       completes with PSLVERR and zero data in that cycle. A channel or
       coefficient read completes in its second access cycle. Task
       ``apb`` runs a master that starts from idle with a setup phase, task
       ``apb_restart`` one whose setup phase can be the first cycle after
       ``presetn`` rises.
     - abc pdr
     - Unbounded
   * - Control
     - The timer locks on the first strobe and re-locks to phase 0 at the
       first strobe after a resync, from any phase.
     - abc pdr
     - Unbounded
   * - Control
     - APB transfers complete within the limits of their address windows,
       under the assumptions of section Bounded response.
     - abc pdr
     - Unbounded
   * - Readout
     - A frame finds a raw slot ready while a copied event waits (section
       Bounded response).
     - smtbmc yices
     - k-induction, k = 24

Bounded response
----------------

A handshake that can wait forever is a hang, so the APB slave and the readout
carry bounded-response properties. Each is a safety property of the form
"within N cycles", proved unbounded, and each N is the limit that the interface
specification states. The proof tasks are listed in the following table with
their assumptions. A wait is counted in cycles after the first access cycle of
the transfer, as in the specification, and the master of the harness keeps
``presetn`` high through the transfer, because a transfer cut by ``presetn``
is lost.

.. list-table:: Bounded-response proofs
   :header-rows: 1
   :widths: 14 34 12 40

   * - Task
     - Property
     - Bound
     - Assumptions
   * - ``control response``
     - A register or unmapped address completes in its first access cycle
       (``a_register_response``), except a channel or coefficient read.
     - 0 cycles
     - APB master rules only.
   * - ``control response``
     - A channel or coefficient read completes (``a_tile_response``).
     - 1 cycle
     - APB master rules only.
   * - ``control response``
     - A calibration LUT access completes (``a_lut_response``).
     - 16 cycles
     - The LUT acknowledges a request at most 15 cycles after it rises.
   * - ``control response``
     - A raw or spy history read completes (``a_history_response``).
     - 16 cycles
     - Each history acknowledges a request at most 14 cycles after it rises.
   * - ``control response``
     - A test-memory access completes (``a_test_response``).
     - 4 cycles
     - None on the test memory, which answers with its own reply logic
       (``btp_mem_reply``).
   * - ``control response_cut``
     - A transfer whose setup cycle finds a request left by a transfer that
       ``presetn`` cut completes (``a_response_after_cut``).
     - Limit of its window, counted from the second cycle after the last
       cycle of a left request to the same memory when that is later than
       the first access cycle
     - As in ``control response``.
   * - ``control test_memory``
     - A test-memory access completes, against the real test memory,
       playback and crossing timer (``a_test_memory_response``).
     - 4 cycles
     - The timer inputs and commands are free. The words read by a played
       beat are free, because they follow the masks.
   * - ``control test_memory``
     - No access has its RAM cycle beside a played read
       (``a_access_apart_from_reads``).
     - None
     - As above.
   * - ``control test_memory_restart``
     - Both properties of ``control test_memory``, with the master of
       ``apb_restart``, and the response counted as in ``response_cut``.
     - 4 cycles
     - As above.
   * - ``readout supply``
     - A frame takes at least one slot whenever an event still held was
       already copied at the frame before and no resync came since
       (``a_slot_supply``).
     - 1 crossing
     - One frame start per crossing, at phase 8, and every frame with a slot
       ready takes at least one (at least one lane in filtered or raw-only
       mode). No re-lock. Accepts in phase 0 with settings in range. The
       copy is cut and follows the rules that the copy task proves, and the
       helper invariants of the drain task, proved there under weaker
       assumptions, are taken as given.

The cover task ``readout full`` runs in the environment of ``readout supply``
and reaches, in 87 cycles, a frame start at which eight copied events are held
and one was already copied at the frame before. The assumptions of the supply
proof therefore leave the full queue in. The same task reaches the resync
cases of the delayed slot take: a take in the resync cycle while the packer
keeps the event in transmission (``c_resync_with_take``), and a resync in the
cycle after a take, with slots inserted in both cycles
(``c_resync_after_take``) or after a take of the last slot of that event
(``c_resync_after_last``).

The acknowledge times of ``control response`` are the most that
each window's limit leaves a memory once the port has launched its request.
They are assumptions of the proof, not properties of the memories, and no
proof holds the LUT or the histories to them. A transfer behind a cut request
can take up to the sum of the remaining time of that request and its own
limit, which the specification allows in section Clocks and resets.
``control response_cut`` proves that rule. Before the rule was written, the
task held such a transfer to the limit from its first access cycle, which it
meets only when every memory acknowledges within 8 cycles.

``control test_memory_restart`` was added because a test-memory access held
back by a cut request used to launch without a new check. With the master of
``apb_restart`` the task then found an access whose RAM cycle met the first
played read of a run that started while the access waited.

The readout bound follows from three proofs. The copy task bounds the copy at
14 crossings after the accept when no resync comes, the order task shows that
slots leave in accept order, and the supply task shows that from the second
frame after an event is copied every frame takes at least one slot of it or
of an older event. An event has at most 11 slots in the small build (a header
slot and ceil(8 x 16 / 14) = 10 data slots), and at most eight events are
held. An accepted event that no resync drops is therefore sent whole at most
14 + 1 + 8 x 11 = 103 crossings after its accept, and the derandomizer never
holds an event forever, the case of a full queue included. This step is
argued from the three proofs and is not proved as one property. The large
build's bound is not proved.

The harnesses cut the data paths. The readout proofs leave out the history and
the samples, the framer proofs the energy values, and the FIR proofs the
sample windows. The FIR script cuts the window outputs of the feed
(``window_sample`` and ``window_sat``) before ``prep``, because ``prep``
removes the windows of the ``served`` task, which no property reads, and a
cut that selects nothing would pass unnoticed. The script fails unless the
cut selects both wires, and again if a window cell is left after ``prep``.
In the APB harness the memories return zero data, and Yosys removes the RAM
contents of the test memory because no property reads them.
The copy bound of 14 crossings assumes that crossing a + 1 is recorded. The
48-crossing bound of the large build is checked in simulation only.

The bounds are also written as concurrent SVA in the bound checkers:
``a_apb_register_in_time`` (first access cycle), ``a_apb_tile_read_wait``
(second access cycle for a channel or coefficient read),
``a_apb_ready_in_time`` (16 cycles for every transfer) and
``a_test_ready_in_time`` (4 cycles) in ``btp_control_checker``,
and ``a_slot_supply`` in ``btp_readout_checker``, which checks takes one
crossing apart. The two checker bounds of the APB slave are counted as in
``control response_cut``. A request that is high in a cycle with ``presetn``
low is taken as left by a cut transfer until its acknowledge, and a transfer
to that memory counts its bound from the second cycle after the last cycle of
that request when this is later than its first access cycle.

Faults that the checks catch
----------------------------

Each bounded-response property, the macro clock check (section Macro
clocks), the whole-crossing check of the spy history, the raw unfreeze edges,
the checks of crossings cut by a re-lock, the cut check of the FIR proofs and
the directed tests of one-cycle boundaries (``mask_edges``, ``take_count``,
``resync_take`` and ``copy_start``) were shown able to fail. The faults in the
following table are deliberate test bugs, applied by hand to a copy of the
RTL, of the macro model or of the FIR proof script and never to the product,
with the result of the proof task or run on that copy.

.. list-table:: Deliberate test bugs
   :header-rows: 1
   :widths: 18 52 30

   * - Task or run
     - Fault
     - Result
   * - ``control response``
     - ``btp_ctrl_windows``: the LUT port launches in the first access cycle
       (``EARLY_LAUNCH`` 0)
     - ``a_lut_response`` fails
   * - ``control response``
     - ``btp_ctrl_mem_port``: a checked port launches one cycle after its
       check
     - ``a_test_response`` and ``a_history_response`` fail
   * - ``control response``
     - ``btp_ctrl_apb``: only register writes get a response
     - ``a_register_response`` fails
   * - ``control response``
     - ``btp_ctrl_apb``: a channel or coefficient read never gets its
       response
     - ``a_tile_response`` fails
   * - ``control apb``
     - ``btp_ctrl_apb``: a channel or coefficient read completes in its
       first access cycle
     - ``a_tile_read_wait`` fails
   * - ``control apb``
     - ``btp_ctrl_apb``: ``memory_abort`` tied to 0, so a memory transfer
       completes by its window port alone when ``rst_n`` falls
     - ``a_memory_abort`` fails
   * - ``control response_cut``
     - The same ``btp_ctrl_mem_port`` fault
     - ``a_response_after_cut`` fails
   * - ``control test_memory_restart``
     - ``btp_ctrl_mem_port``: a transfer held back by a cut request launches
       without a new check
     - ``a_access_apart_from_reads`` fails
   * - ``readout supply``
     - ``btp_readout``: the drain reads only in phase 3
     - ``a_slot_supply`` fails
   * - ``make test-asap7``, small build, all four tests
     - ``btp_sram_sp``: the clock gate of the macro in column 0 also opens in
       every cycle without a write
     - All four fail, stopped by Verilator at 1,000 reports of a macro clocked
       without ``ce_in``
   * - ``make netlist-x NETLIST_X_BUILD=small``
     - Macro model: the first clock edge of every macro is counted as one
       without ``ce_in``
     - Fails, 21 edges without ``ce_in`` counted
   * - ``make netlist-x NETLIST_X_BUILD=small``
     - Macro model: no count line at the end of the run
     - Fails, 0 of 33 macros counted
   * - ``spy_resume``, small build, seed 1
     - ``btp_spy_history``: capture resumes in the first cycle with
       ``resume_q`` and ``active``, not at schedule cycle 0
     - Fails with 3 reports of ``a_spy_capture_from_first``, 8 spy words
       and 2 ``STATUS.SPY_FROZEN`` reads against the model, and 3 words of
       masked channels read non-zero
   * - ``raw_freeze_edges``, both builds, seed 1
     - ``btp_raw_history``: ``resume_early`` tied to 0, so an unfreeze with no
       event waiting starts recording only at a phase 0 two cycles or more
       after its pulse, as before the early resume was added
     - Fails with 164 errors (small) and 338 (large), for the unfreezes at
       ``T(n) - 1`` and ``T(n)`` of all three event shapes.
       ``STATUS.RAW_FROZEN`` reads 1 at ``T(n) + 3``, crossing ``n`` reads as
       zero over APB, and each event carries zeros for crossing ``n``, with
       the incomplete bit set where the model predicts a complete event. The
       unfreezes at ``T(n) - 3``, ``T(n) - 2`` and ``T(n) + 1`` pass
   * - ``spy_resume``, small build, seed 1
     - ``btp_spy_history``: a cut crossing leaves its map row as it is
       (``map_cut`` out of the row reset), and ``btp_raw_history``: beat 0
       writes only its own map bit
     - Stopped at the limit of 1,000 assertion reports, 882 of
       ``a_raw_row_starts_clear`` and 118 of ``a_spy_cut_reads_zero``. With
       ``+verilator+noassert`` it fails with 59 errors: 38 APB reads of the
       cut spy and raw positions against the model, 19 test checks of words
       that must read as zero (15 spy, 4 raw) and 2 event data slots that
       carry samples of the older crossing
   * - FIR tasks of ``make formal`` (``--units fir``)
     - The cut names a wire that does not exist (``window_samples``)
     - Both tasks end in an error, the cut having selected one wire of two
   * - FIR tasks of ``make formal`` (``--units fir``)
     - The ``cutpoint`` line removed
     - ``isolation`` ends in an error, a window cell being left after
       ``prep``. ``served`` passes, because no property reads the windows
   * - ``mask_edges``, both builds, seed 1
     - ``btp_ingress_front``: a ``MASK0`` or ``MASK1`` write no longer
       reaches the slice enables in its access cycle, so the beat at the
       ports in that cycle still takes the old mask, and beat ``k`` takes a
       write at ``T(n) + k`` in crossing ``n + 1``
     - Fails with 20 errors (small) and 76 (large), the first a report of
       ``a_port_enable`` in cycle 322 (small) and 542 (large). Every
       unmasking case at ``T(n) + k`` for a beat ``k`` of the register fails
       (2 small, 8 large): the probe's ring word of crossing ``n`` holds old
       samples against the model (first in cycle 380 small and 592 large),
       its event carries them, and the test reports "MASK0 unmasking at
       T(n) + 0: 3 event errors". The masking cases and the probe energies
       show no error, because the voted mask clears a masked channel's data
       one cycle after the slice, and only ``a_port_enable`` and
       ``a_slice_holds`` report them
   * - ``take_count``, both builds, seed 1
     - ``btp_event_queue``: the occupancy count takes the release of an
       event one cycle after the take of its last slot, so an accept in the
       cycle of that take still finds the event counted
     - Fails with 10 errors (small) and 11 (large), the first a report of
       ``a_dropped_when_full`` in cycle 806 (small) and 1744 (large). The
       accept at the take of the last slot is dropped with eight events
       held, the model finds ``OVERFLOW`` 1 in the frame of the re-locking
       crossing (frame at 837 small and 1781 large), and the test reports
       that accept as not received whole
   * - ``resync_take``, both builds, seed 1
     - ``btp_slot_buffer``: the offer of a resync cycle is limited to the
       event in transmission one cycle late, so a take in the cycle after a
       resync at the ports can take the header slot of an event that the
       resync drops
     - Fails with 23 errors (small) and 13 (large), the first a report of
       ``a_resync_offers_no_header`` in cycle 1221 (small) and 2863 (large).
       With the resync one cycle before the take of the header slot of E2,
       that header slot is sent: the model finds a header slot that matches
       no waiting accept (frame at 1642 small and 3669 large), and the test
       reports 1 event error for that round. The other rounds add assertion
       reports only
   * - ``copy_start``, both builds, seed 1
     - ``btp_copy_engine``: the planned wait compares the head event's last
       crossing ``x`` with ``last_seq`` of the current cycle rather than of
       the next, so the copy counts ``x`` as recorded whole from
       ``T(x) + BEATS + 3``
     - Fails with 14 errors (small) and 16 (large), the first a report of
       ``a_copy_wait_planned`` in cycle 590 (small) and 1462 (large). With
       the strobe at ``T(x) + BEATS + 1`` the copy starts one copy cycle
       late and recording restarts one crossing later: ``STATUS.RAW_FROZEN``
       reads 1 against the model (cycle 613 small, 1529 large) and the
       frames of that crossing carry ``FROZEN`` 1. The rounds with the strobe
       at ``T(x) + BEATS + 2``, whose first copy cycle after the strobe is
       ``T(x) + BEATS + 3``, add assertion reports only

``control test_memory`` passes since a run starts no earlier than three
cycles after its test pulse. Before that change it failed on the RTL, with a
read admitted just before a test pulse that started a run with a re-locking
crossing and waited for the played beat of its word.

Mutants
=======

The table ``dv/mutants.tsv`` holds 30 one-line RTL faults drawn at random from
the units, half on control lines and half on data lines. They are deliberate
test bugs. ``make mutants`` applies each to a copy of its file, never to the
product, builds the copy like the coverage builds of the test step and runs
the tests of its row, unit testbenches first, in the small build and then in
the large one. A test kills a mutant only when it fails on the copy and passes
on the unmutated RTL. A build error, a time-out or a run without a verdict is
no kill and fails the step. A row with an eqy proof passes when eqy proves the
unit of the copy equivalent to the original in both builds. A survivor must
carry a waiver with its reason, at most two of them, or be in the known-issues
list.

The table is committed before any run. A row leaves it only when its fault
does not build or its line is gone, and a later draw only adds rows. A row
whose statement moves gives the new line or file with the same fault, and the
runner also finds a statement by its text when the text is unique in its file.
No row has left the table since the first draw. Two faults were rewritten with
their statements, with the same operator changed:

* row 7, when the raw history's start condition became
  ``xing_start && (resume_q || resume_early)``, on its top-level ``&&``,
* row 26, which took the closing semicolon of its statement when that moved
  into the global-register OR.

The rows that survived a run, and how each is closed, are listed in the
following table.

.. list-table:: Surviving mutants
   :header-rows: 1
   :widths: 8 42 50

   * - Row
     - Fault
     - Closed by
   * - 13
     - ``btp_peak_energy``: the loop that sets ``row_written_q`` runs once
       more, for schedule cycle 11
     - eqy proof (``dv/eqy/btp_peak_energy.eqy``). The extra iteration
       writes a bit outside ``row_written_q``, which has no effect
   * - 18
     - ``btp_copy_engine``: two crossings copied for ``N`` = 4
     - Killed by ``raw_edge``, whose events with ``N`` = 4 reach past the
       last crossing of a frozen history
   * - 23
     - ``btp_slot_drain``: the drain also reads the unused second word of
       each group for ``N`` = 4
     - Killed by ``raw_ready`` in the small build
   * - 24
     - ``btp_fir_engine``: the adder loop runs once more and writes a pair
       outside ``pair_q``
     - eqy proof (``dv/eqy/btp_fir_engine.eqy``)
   * - 28
     - ``btp_framer``: ``overflow_q`` reset to 1
     - Waived as equivalent. ``overflow_q`` is loaded at every frame start
       taken, and no header is sent before the first one after reset

Mutant 23 delays the first data slot of an event with ``N`` = 4 by one cycle.
``raw_basic`` accepts with ``N`` = 2, 5 and 8 and ``raw_queue`` with ``N`` = 2
and 8, so neither sends an event with ``N`` = 4. ``readout_unit`` checks the
slot contents and order, and that the slots of an event copied a crossing
before a take are ready at that take, which the delayed slot still meets. In
the small build the first data slot of an idle event with ``N`` = 4 is ready
exactly in the cycle in which the framer takes the slots, so one cycle later
it misses the frame of the header slot, and ``raw_ready`` fails for each such
event. In the large build that slot is ready six cycles before the take, so
the ready rule cannot show the delay there.

The eqy proofs give every flop an initial value of zero on both sides
(``setundef -zero -init``). Without one, the sat strategy turns the flops of
the copy into ``$anyinit`` cells whose constraints contradict its undefined
initial state, so its base case has no solution. A deliberate test bug on a
copy of the peak unit, which leaves ``row_written_q`` at zero, then passed
the proof in the small build on the induction step alone, and it fails with
the initial values. The proof of row 24 was run again that way. The LUT RAM
and the result buffer of the peak unit are read as black boxes, the same
cells on both sides.

Row 28 has no proof. eqy compares the partition of ``overflow_q`` with the
signals around it cut, where the reset values differ, and fails there in the
small build. The equivalence needs the frame start that loads the flop before
any header is sent, which is outside that partition. Without the initial
values, eqy passed the whole framer for this row.

The last run of ``make mutants``, on seed 1 with ``raw_ready`` in the suite,
killed 27 of the 30 mutants, proved rows 13 and 24 equivalent in both builds
and passed with row 28 waived. No mutant is in the known-issues list.

Runs
====

The make targets of the verification are listed in the following table.

.. table:: Verification targets

   ===================  ==============================================================
   Target               Work
   ===================  ==============================================================
   ``make test``        Every top-level test and both unit testbenches, both builds
   ``make coverage``    The same suite on the coverage builds, then the report
   ``make ci``          ``lint``, ``elab``, ``test``, ``coverage``, ``formal`` and
                        ``mutants``, each run even if an earlier one failed
   ``make soak``        The soak test over many seeds (``SOAK_SEEDS``), outside CI
   ===================  ==============================================================

In ``make ci`` the suite runs once, on the coverage builds, and gives both the
test results and the coverage data. The coverage builds keep the assertions
and the random initial state, so the checks are those of ``make test``. The
wall time of every step is written to ``build/ci_times.txt``.

``run_test`` starts each top-level test in a ``fork`` of its own, which
Verilator compiles into a C++ function of its own, and a new test is added to
it in the same way. Called directly, every test is inlined into the one
coroutine of the test sequence, a C++ function of over 100,000 lines that GCC
takes tens of minutes to compile at ``-O1``. Verilator's ``no_inline_task`` is
not used because it refuses tasks that use variables of the testbench.

Soak test
---------

The ``soak`` test runs random traffic on the raw path for a number of
crossings (``+soak_xings``, 10,000 by default) and then waits until every
event is out. Every channel starts enabled with noisy input. Three processes
drive the block at once, and the reference model, the monitors and the bound
checkers check every frame, event and APB transfer as in any other test. The
stimulus is given in the following table.

.. list-table:: Soak stimulus
   :header-rows: 1
   :widths: 22 78

   * - Process
     - Stimulus
   * - Commands
     - Accepts in phase 0 at a random spacing of 0 to 150 crossings, about
       half of them back to back, with a burst of 8 to 14 back-to-back
       accepts now and then, also in the access cycle of a ``READOUT_CFG``
       or ``FREEZE_CFG`` write. BCR in phase 0 and, rarely, in another
       phase.
       A resync in a random phase about once in 60 crossings, six in ten
       with the next strobe shifted by -10 to +10 cycles, so that it
       re-locks. Commands are placed on the strobes of the ADC model.
   * - Software
     - Raw and spy history reads at random addresses, some outside the
       mapped words. Register reads of ``STATUS``, ``RAW_POS``,
       ``SPY_POS``, ``EVENT_NUM``, ``OVERFLOW_COUNT`` and
       ``READOUT_CFG``. Raw and spy triggers and unfreezes at any time after
       ``rst_n``, each followed in most cases by a history read placed so
       that its access phase spans the cycle in which the status changes,
       and one raw trigger in four by a raw unfreeze before the freeze has
       set the status. After a raw unfreeze that waits for copies,
       ``STATUS`` is read at ``T(m) + 3`` of every crossing ``m``, or as
       soon after it as the bus allows, until it shows the crossing with
       which the unfreeze took effect, which the model is then given. When
       a re-lock makes crossings too short to tell apart, the model leaves
       the words of the earlier ones unchecked. Meanwhile raw triggers and
       second unfreezes are sent, some in the cycle before or after a
       crossing start.
       ``FREEZE_CFG``,
       ``READOUT_CFG`` (``LB`` 200 in four writes of ten, some values out of
       range), ``MASK`` (some whole beats masked), ``LANE_MODE`` (all four
       modes), ``BANK_SWAP`` and the overflow clears. After ``presetn`` the
       mask, the raw-path registers and four channels are written again.
   * - Resets
     - Every 1,500 to 5,000 cycles, ``presetn`` (one cycle, or 2 to 6
       cycles, half of these from the cycle before a crossing start) or
       ``rst_n`` (one cycle, or 2 to 8 cycles). After half of the ``rst_n``
       pulses a raw, spy or double freeze trigger is queued as ``rst_n``
       rises, so that it mostly comes before the timer locks

The soak test sends no playback, which other tests cover.

A full run of ``make test`` runs the soak test with the seeds 1, 2 and 3 in
each build, under the names ``soak_seed1`` to ``soak_seed3``. ``make soak``
runs it with every seed of ``SOAK_SEEDS`` for ``SOAK_XINGS`` crossings
(20,000 by default) in each build of ``SOAK_BUILDS``, prints a verdict for
every seed and a count of the seeds passed in each build, and fails when one
seed fails, including a seed listed as a known failure. The plusargs of the
test are given in the following table. ``SOAK_PLUSARGS`` passes them to
``make soak`` without the leading plus.

.. table:: Soak plusargs

   ================================  ==================================================
   Plusarg                           Effect
   ================================  ==================================================
   ``+soak_xings=N``                 Crossings of random traffic
   ``+soak_no_unfreeze_reads``       No raw-history read from a raw unfreeze until it
                                     has taken effect
   ``+soak_no_spy_edge_reads``       No spy-history read while a spy freeze or unfreeze
                                     is on its way
   ``+soak_no_resets``               No ``presetn`` or ``rst_n`` pulse
   ``+soak_no_resyncs``              No resync
   ``+soak_no_resume_accepts``       No accept that freezes while a raw unfreeze is
                                     held or written in the accept cycle
   ``+soak_no_unlocked_triggers``    No freeze trigger while the timer is unlocked
   ``+soak_trace``                   One line for each stimulus sent
   ================================  ==================================================

The fixed seeds of ``make test`` always run the full stimulus. At the end the
test prints the count of each stimulus kind, the checks made, and how often it
reached each soak cover point and each resync phase.

Power run
---------

The masked-power figure of ``make power`` comes from the ``power`` test. Its
window is 220 crossings long and contains the following traffic, the same in
every run:

* noisy input with a pulse of 200 to 1,700 counts on every channel once in six
  crossings,
* accepts at exponential spacing with a mean of 60 crossings and eight samples
  each (at least three in the window), delivered whole before the test ends,
* one coefficient-bank swap in crossing 110, with different taps in the two
  banks,
* four reads of ``STATUS``,
* every lane in filtered mode and both histories recording.

The test runs three times on the RTL with the macro models, once with each
channel mask of the following table, selected by ``+power_mask``. The masked
run gives the target ratio (masked over enabled, below 40 %). Its masked
channels are contiguous, so in the large build every masked input beat,
history word and lane field is whole, which is the most favourable pattern for
the clock gating. The scattered run leaves one channel enabled in every group
of four, so no input beat is wholly masked. Its ratio is printed for
information and is not the target.

.. list-table:: Channel masks of the power runs
   :header-rows: 1
   :widths: 16 20 32 32

   * - Run
     - ``+power_mask``
     - Channels masked, large build
     - Channels masked, small build
   * - enabled
     - ``enabled`` (default)
     - none
     - none
   * - masked
     - ``masked``
     - 16 to 63
     - 4 to 15
   * - scattered
     - ``scattered``
     - all but 0, 4, 8 and so on to 60
     - all but 0, 4, 8 and 12

The reference model checks every frame of every run as in any other test.
Each run records every port in every cycle. Icarus replays each recording on
the synthesized netlist, compares every output with the recording in every
cycle after reset, fails when any output differs, and dumps the activity of
the window. The replay uses the platform cell models, except that the flop
output switches 50 ps after the clock edge. A macro behind a clock gate takes
its edge a few delta cycles after the ungated clock, so with zero-delay flops
it would sample a write enable that has already changed. The macro models stop
an Icarus run in which an input switches in the time step of its clock edge.
OpenSTA reads the activity of each run and fails the run when fewer than 95 %
of flop outputs are annotated from it. The list of runs is set once, in
``POWER_RUNS`` of the top-level Makefile, which passes it to the synthesis
Makefile and to the ratio script. The script fails when the list lacks the
enabled or the masked run, and on a missing report, report section or an
unparsed line.

The report adds the power of every register and clock gate, summed over bit
and generate indices, so the rows that still burn with channels masked can be
named.

The clock gating behind the masked figure is checked in every test by the bound
assertions in the following table. The formal proofs take every flop as
clocked in every cycle and fail on a clock-gate latch, so a gated register
must be cut from a proof or left out of its cone. The slot proof of the framer
cuts the lane data registers for that reason.

.. list-table:: Gating assertions
   :header-rows: 1
   :widths: 30 25 45

   * - Assertion
     - Checker
     - Property
   * - ``a_line_read_holds``
     - ``btp_ingress_checker``
     - The read address of a delay line holds through the beats of a masked
       channel
   * - ``a_state_holds``
     - ``btp_peak_checker``
     - The USED flag and warm-up count of a channel hold outside its completion
       and a re-lock
   * - ``a_no_zero_over_zero``, ``a_row_holds``
     - ``btp_framer_checker``
     - An energy-store row is never clocked to write a zero over a zero, and
       holds without a write
   * - ``a_slot_holds``, ``a_slot_valid_with_load``
     - ``btp_framer_checker``
     - The raw slot register of a lane loads only with a slot, and its valid bit
       follows the load
   * - ``a_raw_read_needs_map_bit``
     - ``btp_history_checker``
     - The raw-history RAM is read only for a word whose map bit is set
   * - ``a_spy_nonzero_flag``
     - ``btp_history_checker``
     - The ``nonzero`` flag of a port with ``we`` set equals the OR of its
       ``energy``, ``spy_even`` and ``spy_odd`` on the energy interface
   * - ``a_spy_idle_field_unclocked``, ``a_spy_field_holds``
     - ``btp_history_checker``
     - A port field of the spy data register is clocked only when the field
       coming in (the port's data with ``we`` set, else 0) is non-zero, or
       when the data it holds and the word coming in are both non-zero, and
       holds without a clock
   * - ``a_idle_gates_closed``, ``a_idle_words_hold``
     - ``btp_readout_checker``
     - With no event held and no slot ready, every data clock gate of the drain
       and the packer is closed

The spy gating assertions were shown able to fail with the faults in the
following table. These are deliberate test bugs, each applied by hand to a copy
of the RTL and never to the product, with the result of the tests on that copy
in the small build, seed 1. The other gating assertions have no such record.

.. list-table:: Deliberate test bugs for the gating assertions
   :header-rows: 1
   :widths: 30 40 30

   * - Assertion
     - Fault
     - Result
   * - ``a_spy_idle_field_unclocked``
     - ``btp_spy_history``: the gate of a data field is enabled by
       ``word_load`` and (``we[p]`` or ``field_nonzero_q[p]``), so a port
       with ``we`` set and zero data still clocks its field
     - ``power`` with ``+power_mask=masked``, ``raw_masks`` and ``smoke`` fail on
       ``a_spy_idle_field_unclocked`` in port fields 0 and 1, each stopped at
       the testbench limit of 1,000 assertion reports. ``power`` without masks
       passes
   * - ``a_spy_idle_field_unclocked``
     - ``btp_spy_history``: the gate of a data field is enabled by
       ``word_load`` and (``port_nonzero[p]`` or ``field_nonzero_q[p]``), so
       a field that holds data is cleared in a word of zeros
     - ``smoke``, ``raw_masks`` and ``power`` with ``+power_mask=masked`` fail
       with 78, 319 and 251 reports of ``a_spy_idle_field_unclocked``
   * - ``a_spy_nonzero_flag``
     - ``btp_peak_energy``: ``nonzero`` is registered from the energy alone,
       without the two spy values
     - ``smoke``, ``raw_masks`` and ``spy_resume`` fail with 820, 1,000 and
       1,000 assertion reports (the last two stopped at the limit), of which
       120, 339 and 629 are ``a_spy_nonzero_flag``

Routed power
------------

``make power-routed`` forms the masked-power ratio again from the layouts of
the units. The ``power`` test runs once with each mask of the power run, on
the RTL with the macro models and the bound checkers, and must pass. A
recorder bound into the testbench writes the inputs and outputs of every
instance of each unit laid out in ``PNR_WORK`` at every falling clock edge,
where the block's port recorder samples. For a unit with a layout wrapper,
the wrapper's assigns name the interface field behind each flat port. A
replicated unit is laid out once, and each of its instances (12 FIR engines,
8 ingress lanes and 64 configuration tiles) gets its own recording.

Icarus replays each recording on its unit's routed netlist, with the cell
models and the 50 ps flop output of the power replay. At every falling edge
it drives the recorded inputs, then compares every output bit that the
netlist knows with the recording and fails on any difference. An output bit
that the netlist does not know, because the flop or RAM word behind it has
not been written since the unknown start, is counted and not compared. The
calibration words loaded by backdoor are written into the routed macros, and
a replay of a unit with macros fails when a macro is clocked without
``ce_in``. Each replay dumps the activity of the window. The routed netlists
are not simulated inside the testbench itself, because with every unit laid
out that build would hold the whole large netlist, whose Verilator model has
not been built within the memory of the machines at hand.

OpenSTA reads each instance's activity with its unit's routed netlist, final
SDC and extracted parasitics at the slow corner, and fails the run when fewer
than 95 % of the instance's flop outputs are annotated from it. The block
figure of each mask is the sum of the parts in the following table.

.. list-table:: Parts of the routed power figure
   :header-rows: 1
   :widths: 35 65

   * - Part
     - Figure
   * - Unit with a layout
     - Dynamic power of its routed netlist, with wire parasitics and the
       unit's own clock tree, summed over its instances
   * - Unit without a layout
     - Dynamic power of its instances on the synthesized netlist, from the
       reports of ``make power``, without clock tree or wire parasitics
   * - Glue of ``btp_top``, ``btp_control``, ``btp_ingress`` and
       ``btp_fir_array``
     - The synthesized figure of the parent less the synthesized figures of
       its units
   * - Clock distribution between the units
     - Not counted

The report of ``make power`` gives the synthesized power of every RTL path
three levels deep. Synthesis flattens some units into their parent and
renames their combinational cells, so each such cell goes with the unit
below its module that holds most of the flops, latches and macros that it
drives or is driven by. A cell with a tie or with none stays with the parent,
whose glue thus holds its own gates and the flattened cells that could not be
placed.

``make power-routed`` fails when a layout has only some of its netlist, SPEF
and SDC, when the test or a replay fails, when a report or a section of one
is missing or a line is not parsed, when the instances of a unit differ
between the routed and the synthesized reports, and when fewer than 95 % of
the flop outputs of a routed instance are annotated. A unit with none of the
three files has no layout, and the table marks its figure as synthesized.

The checks were shown able to fail in the cases of the following table. The
two faults are deliberate test bugs, each applied to a copy of the layouts of
the seven units laid out at the time and never to the product.

.. list-table:: Deliberate test bugs for the routed power checks
   :header-rows: 1
   :widths: 45 55

   * - Fault
     - Result
   * - The SPEF of ``btp_status_regs`` removed from its layout
     - Stopped before any run, naming the missing file
   * - In the routed netlist of ``btp_status_regs``, the output buffer of
       ``swap_pending`` replaced by an inverter
     - The replay of ``btp_status_regs`` in the enabled run failed with 5,026
       mismatching cycles of 5,027, and the target failed
   * - The run rule of ``make power-routed`` given the name ``nomask``, which
       is no mask of the power test
     - The test failed on the unknown ``+power_mask`` and the run stopped

Macro clocks
------------

The Liberty model of a RAM macro charges power on every clock edge, so a macro
must be clocked only when its ``ce_in`` is high. Every macro model counts its
clock edges and the edges without ``ce_in``, reports each such edge with
``$error`` and prints both counts at the end of the run. Verilator counts
``$error`` with the assertion failures, so any such edge fails a test of
``make test-asap7``. Icarus only prints ``$error``, so ``make netlist-x`` and
every power replay read the counts from the log and fail unless it holds one
count line for every macro of the netlist, no edge came without ``ce_in`` and
no such error was printed. A netlist started from unknown state clocks some
gated macros to an unknown level in reset, while the chip enable that drives
both the gate and ``ce_in`` is still unknown. The model counts such an edge
apart and prints the count, because the run cannot tell an access from none.
An unknown clock edge with ``ce_in`` low counts as an edge without ``ce_in``.

The wrapper drives ``ce_in`` of a macro with the same access and row select
that enable its clock gate, so a gate opened without an access shows as an
edge without ``ce_in``. While ``ce_in`` was the row select alone, every
wrapper of both builds had one row of macros and ``ce_in`` was high at every
edge. The same planted fault then passed ``smoke`` and ``numpy`` in both
builds.
