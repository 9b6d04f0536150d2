Test plan
=========

Every feature of the specification is checked at the top level against the
transaction-level reference model (``dv/top/rbt_ref_model_pkg.sv`` and its calibration,
capture, register and streaming parts). The top-level testbench drives the 128 tap-latch
macros with Poisson pulses of random width, injected bin-width errors and jitter, the
timing receiver, an APB host and a serializer that applies backpressure, from a random
initial state of the core. Its checker compares every event word with the model and counts
every hit that is lost, duplicated or placed in the wrong event. The hardest units also
have testbenches of their own, and the invariants are proved at small sizes with
SymbiYosys (``make formal``), each proof property also running as a concurrent assertion
in simulation.

The constrained-random runs (``top_random_*``) draw a new configuration for each of up to
six spills, within the ranges of the register map: triggered or streaming mode, latency,
window, frame length, hit limit, orphan timeout, resync offset, busy thresholds, interrupt
mask, rate gate, calibration enable, and each channel's enable, edge mode, dead time and
glitch width. They also draw the pulse rates, widths, gaps and bubbles, the macro delay,
trigger rates, bursts up to the trigger FIFO's depth and clusters of overlapping windows,
malformed messages, number jumps and resync errors, the serializer's backpressure, and how
the configuration becomes active: by ``CTRL.APPLY`` after an end-of-spill, at a
begin-of-spill after one, or at a begin-of-spill inside the open spill. Some spills clear
the counters and ``STICKY`` after their APPLY. The model decides every event, flag,
counter, sticky bit and the interrupt, and at the end the counters are compared with the
stimulus since the last clear. The short runs end within half a turn of the coarse count
(52.7 µs), and the long ones run past its rollover.

Tests are listed in ``dv/lists/``, where each line gives the test's name, file list, top
module, seed, the module started from a random state and its plusargs. ``make test`` runs
them in the simulator and ``make coverage`` runs them again in Verilator, where the cover
points below are counted. A test or cover point that does not pass is listed in
``dv/known_issues.list`` with its reason.

``make test`` runs the CI form of the suite. The tests that ``dv/lists/regress.txt`` marks
with ``-`` are left out of it, and the others listed there run with the shorter stimulus
that the file gives. Each line of the file says what the long form adds. ``make regress``
runs every test at full length. Every row below that names a test keeps at least one of
them in ``make test``, and a test marked (regress) runs only in ``make regress``.

Features
--------

.. list-table::
   :header-rows: 1
   :widths: 28 44 28

   * - Feature
     - Tests and proofs
     - Cover points
   * - Thermometer decode with bubbles, edge detection, last-bin repair
     - ``capture_group``; ``top_dr3_short_pulses`` (regress), ``top_capture_last_bin``
       (regress), every top-level scenario through the macro model
     - ``LevelRepaired``, ``QueueHoldsThird``, ``CountCarried``
   * - Glitch filter and dead time (2 to 63 ticks)
     - ``capture_group``; ``top_corner_*`` (dead time 2 and 63 in each edge mode)
     - ``QueueHoldsThird``
   * - Coarse stamp and macro delay of one to eight cycles
     - ``capture_group``; ``top_smoke``, ``top_rollover``
     - ``CountCarried``
   * - Time base: spill-relative count, begin-of-spill reset, resync check
     - ``time_base``; ``top_rollover``, ``top_bos_config``, ``top_timing_errors`` (regress),
       ``top_upset_coarse`` (regress)
     - ``FrameCutByBos``, ``FrameEndsAtBos``, ``FramePlacedAfterBlock``
   * - Edge modes (leading, trailing, paired) and time-over-threshold
     - ``derand_*``; ``top_corner_*`` (each mode at each latency and window corner),
       ``top_smoke``, ``top_config_edge_trailing_*``, ``top_config_edge_leading_*`` and
       ``top_config_edge_orphan_*`` (enable and mode changed between a pulse's edges, 200 ticks
       either side of the copy: TRAILING to disabled, LEADING and PAIRED, LEADING to TRAILING
       and to PAIRED, and an orphaned PAIRED pulse to TRAILING, each hit and
       ``UNPAIRED_TRAILING`` and ``ORPHANS`` by the mode of the rising edge), ``derand_reconfig``
       and ``derand_reconfig_2`` (the same changes and random ones at the pair slice)
     - ``TwoHitsOneCycle``, ``TrailingAfterModeChange``
   * - Orphan timeout
     - ``derand_*``; ``top_orphan``, ``top_dr4_orphan_hold``
     - ``OrphanAtTimer``
   * - Fine time of both edges and the ToT clamp
     - ``derand_fine_time``, ``derand_fine_time_2``, ``calib_negative_tot``;
       ``top_review_calib_negative_tot`` (regress)
     - ``NegativeTotClamped``
   * - Sixteen-way time-ordered merge with in-band watermark
     - ``derand_random*``, ``derand_burst``, ``derand_dr1``; ``top_dr1_short_latency``,
       ``top_target_rated``
     - ``MergeAtFullRate``, ``OutputHeld``, ``QueueOverflow``, ``MarkWaitsForRoom``,
       ``LongLossRun``, ``TwoLossesOneCycle``
   * - Calibration histograms stopped at 2^12 to 2^20 edges
     - ``calib_basic*``, ``calib_limits_*``, ``calib_stale``; ``top_calib_code_density``
       (regress), ``top_calib_target``, ``top_review_calib_stale`` (regress)
     - ``HistogramComplete``, ``EdgeSkipped``, ``QueueDropsStale``
   * - Bin centers from a cumulative sum and a shift
     - ``calib_*``; ``top_calib_target``, ``top_calib_resolution``
     - ``CenterClamped``, ``EngineRestarted``
   * - Double-buffered correction tables, swap at begin-of-spill, lookup of both edges
     - ``calib_*``, ``calib_swap_twice``; ``rbt_calib_table_fv``, ``calib_swap_props``;
       ``top_calib_rated`` (regress), ``top_calib_dr1`` (regress), ``top_calib_window``,
       ``top_calib_swap_twice`` (regress), ``top_calib_swap_twice_3`` (regress)
     - ``SwapTaken``, ``HitUsesPendingState``, ``LookupWaits``
   * - Folded configuration copies, counted and flagged
     - ``calib_fold``; ``top_review_calib_folds`` (regress), ``top_calib_fold_long``
     - ``ChangesFolded``
   * - Table write-back within eight core cycles, two held at once
     - ``calib_writeback``, ``calib_writeback_2``, ``calib_writeback_pair``,
       ``calib_writeback_swap``, ``calib_ecc_carry``, ``calib_ecc_saturate``;
       ``top_review_calib_ecc_rated`` (regress), ``top_review_calib_ecc`` (regress, 3.9
       times the rated load)
     - ``WriteBackDone``, ``WriteBackWaits``, ``TwoWriteBacksHeld``, ``EccCarried``
   * - Level-1 ring of 2,048 hits with SECDED and overflow marking
     - ``l1_buffer*``, ``l1_loss_span``; ``top_ring_overflow``, ``top_rings_full``,
       ``top_rings_overfill``, ``top_ecc_single`` (regress), ``top_ecc_double_ring``
     - ``HitEntersRing``, ``RingFullDrop``, ``WriteWaitsRead``, ``LossSpanCrossesBucket``
   * - Age-out that never frees a hit a pending request can reach, across latency changes
     - ``l1_buffer*``, ``l1_dr4_orphan_hold``, ``l1_index_error_ageout``,
       ``l1_latency_steps*``, ``trigger_unit_latency*``; ``rbt_l1_ageout_fv``,
       ``l1_latency_steps_props``; ``top_review_ageout`` (regress),
       ``top_config_edge_ageout_apply`` and ``top_config_edge_ageout_bos`` (``LATENCY`` raised
       by 1,000 at the core edge whose ``C - latency - 16`` starts a bucket and at edges up to
       two cycles either side, by ``CTRL.APPLY`` and by a begin-of-spill one edge earlier, and a
       trigger 20 core cycles later that must be incomplete and hold every hit from the first
       bucket the bound had not passed), and every top-level scenario through the checker
     - ``ApplyDropped``, ``PushedOutOfOrder``
   * - Ring start after a reset: a window that starts before key 0 of the restarted count, or
       before ``C`` at the core edge at which a core reset ends, is incomplete and keeps the
       hits still held, one that starts there is complete, and no edge keyed before that
       ``C`` is taken after a core reset, also with a channel enabled by a write presented
       during the reset and copied at the first edges after it
     - ``derand_restart*``, ``derand_reset_warm``, ``l1_start_key``, ``match_ring_start``;
       ``rbt_l1_ageout_fv`` (task ``prove_start``), ``rbt_l1_match_fv`` (task ``bmc_start``);
       ``top_reset_start_fast*``, ``top_reset_start_walk`` (walk-corrected hits keyed just
       after the restart), ``top_reset_core_start_*`` (core reset alone, spill open and
       closed, and both pins together), ``top_reset_core_ring_start``
     - ``RestartFromFloor``, ``StartMidBucket``, ``EdgeBeforeFloor``
   * - Requests taken before a fast-domain reset end at the reset
     - ``match_restart``, ``match_restart_2``, ``match_reset_expiry``; ``top_reset_fast``
       , ``top_reset_fast_cr4``, ``top_reset_fast_cr4_expiry`` (regress)
     - ``StaleEntryShown``
   * - Trigger FIFO, window arithmetic modulo the counter, expiry sweep
     - ``trigger_unit*``, ``match_*``; ``rbt_trigger_fifo_fv``; ``top_rollover``,
       ``top_long_stall`` (regress)
     - ``FifoFull``, ``EntryExpired``, ``ReadWaitsForWrite``
   * - Lost-trigger runs that keep every event numbered
     - ``trigger_unit*``, ``event_builder*``; ``top_trigger_overflow``,
       ``top_lost_run_close`` (regress), ``top_lost_run_error`` (regress),
       ``top_review_lost_run_tail`` (regress), ``top_review_more_lost_apply``,
       ``top_trigger_stall_*`` (a full FIFO with changing types, flags, spill numbers,
       begin-of-spill messages and number jumps), ``trigger_unit_stall`` (the same at the
       trigger unit, up to and past the bound of run breaks)
     - ``RunJoined``, ``RunJoinedAcrossType``, ``RunDropped``, ``UnreadableRunDrained``
   * - Matching with overlap duplication and bounded time per request
     - ``match_*``, ``match_hold_gap``, ``l1_index_port``; ``rbt_l1_match_fv``;
       ``top_overlap``, ``top_target_rated``
     - ``ReadsAtBound``
   * - Time-walk correction of PAIRED hits from a 32-segment table per channel, ``WALK_SHIFT``
       4 to 14, the walk bit of the hit word, the clamp at a begin-of-spill
     - ``walk_arith``, ``walk_arith_shift4``, ``walk_arith_shift14``, ``walk_shifts``,
       ``walk_floor``, ``walk_random*``, ``walk_model``, ``unit_top_smoke``; ``top_walk_rated``,
       ``top_walk_edges_l16_w1``, ``top_walk_edges_l15926_w1991``, ``top_walk_edges_l16_w1991``
       (regress), ``top_walk_edges_l15926_w1`` (regress), ``top_walk_enable_bos``,
       ``top_walk_spread``
     - ``SegmentPastLast``, ``CorrectionClampedLow``, ``CorrectionClampedHigh``, ``FloorUsed``,
       ``CorrectionAtFloor``
   * - Walk tables: two banks with SECDED, loading over ``WALK_ADDR`` and ``WALK_DATA``, the swap
       at a begin-of-spill split by key, writes refused while a swap waits, write-back,
       double-bit drop, the hold of calibration
     - ``walk_swap``, ``walk_swap_pending``, ``walk_fold``, ``walk_fold_full``, ``walk_ecc``,
       ``walk_ecc_double``, ``walk_window_ecc``, ``walk_backpressure``, ``calib_hold``,
       ``regs``; ``top_walk_dr11``, ``top_walk_dr12``, ``top_walk_ecc_single``,
       ``top_review_more_fold_clamp``,
       ``top_counters_walk``
     - ``SwapTaken``, ``SwapPending``, ``SwapWaitsForStream``, ``WindowWriteRefused``,
       ``HitDropped``, ``WriteBackDone``, ``QueueBacksUp``, ``BeatInSkid``, ``LookupStalled``,
       ``LookupWaits``, ``CalibrationFolded``
   * - Matching and frames on corrected time, the stop at window end + 8 ticks by raw key and the
       loss mask over ``[start, end + 8)``
     - ``match_walk_reads``, ``match_walk_off``, ``l1_buffer*``; ``rbt_l1_match_fv`` (REACH 2),
       ``match_walk_reads_props``; ``top_walk_edges*``, ``top_walk_dr14``, every top-level
       scenario through the checker
     - ``SkipCorrectedOut``, ``SentFromPastEnd``, ``ReachHitSent``, ``FragmentStepsBack``,
       ``ReadsBehindStop``, ``LossPastEndFlagged``
   * - Event builder: group order, header, trailer, word count, flags, hit limit, CRC-32
     - ``event_builder``, ``prim_crc32``; every top-level scenario, ``top_corner_*_mix``
       (hit limit), ``top_status_error`` (regress), ``top_number_jumps`` (regress)
     - ``EmptyGroupsSkipped``, ``HitDiscarded``, ``UnreadableRequest``,
       ``UnreadableRunFilled``
   * - Packed hit format: records of every kind and shape, windows of 1 to 1,991 ticks,
       ``PACK_TOT_BITS`` 8 to 18 with ToT at each edge of the short field, flush of the
       partial word, word count and CRC over the words as sent, hit limit in hits
     - ``event_builder_pack``, ``event_builder_pack_2``, ``rbt_packer_fv``, ``regs``,
       ``trigger_unit``; ``top_pack_windows_w1``, ``top_pack_windows_w62`` (regress),
       ``top_pack_windows_w1991``, ``top_pack_tot_bits``, ``top_pack_boundary``,
       ``top_pack_hit_limit``, ``top_pack_walk``, ``top_pack_backpressure``, and every packed
       event of every top-level scenario, which the reference model decodes from its own words
     - ``RecordLeading``, ``RecordTrailing``, ``RecordOrphan``, ``RecordPairedShort``,
       ``RecordPairedFull``, ``RecordCrossesWord``, ``RecordEndsWord``, ``PartialFlushed``,
       ``PackedEventWithoutHits``, ``PackedHitDiscarded``
   * - Packing of every kind of event by its own request: frames and short frames, lost
       runs, unreadable requests, truncated and expired events, a core reset while packing
     - ``event_builder_pack``; ``top_pack_stream``, ``top_pack_errors``,
       ``top_pack_unreadable``, ``top_pack_reset_core``, ``top_pack_dr13``,
       ``top_pack_dr13_stream`` (regress), ``top_review_more_lost_apply``
     - ``PackedUnreadableRequest``, ``StalledWithRecord``
   * - Streaming frames that tile time, short frames at spill boundaries
     - ``trigger_unit*``, ``time_base``; ``rbt_stream_framer_fv``, ``framer_props``,
       ``time_base_props``; ``top_stream_*``, ``top_review_stream_flags`` (regress)
     - ``MarksBackToBack``, ``FifoOlderThanFrame``, ``FrameCutByBos``,
       ``ShortFrameOpensRun``
   * - Readout FIFO, AXI4-Stream, busy with hysteresis
     - ``prim_fifo``; ``top_long_stall`` (regress), ``top_stream_rated_backpressure``
       (regress), ``top_trigger_overflow``, ``top_busy_hysteresis``
     - ``AxisStall``, ``AxisEventEnds``, ``BusyRaised``, ``BankConflict``
   * - APB4 registers, shadow configuration applied at begin-of-spill and by APPLY
     - ``regs``, ``regs_s2``; ``top_regs_*``, ``top_bos_config``,
       ``top_review_trigger_apb_wait`` (regress), ``top_config_edge_*_bos`` and
       ``top_config_edge_*_apply`` (channel changes between a pulse's edges and a latency
       increase, each by a begin-of-spill and by ``CTRL.APPLY`` outside a spill)
     - ``ApbError``, ``ApbBackToBack``, ``ApplyRefused``, ``ApplyRefusedOpening``,
       ``WriteMeetsCopy``,
       ``PartialWrite``, ``RefusedWrite``, ``IrqRaised``
   * - APB access timing: one wait state on a direct access, the group's wait states and one
       more on ``CALIB_DATA`` and ``WALK_DATA``, ``pslverr`` only with ``pready``, ``pready``
       low outside the access phase
     - ``regs``; every top-level scenario, whose APB host and checker compare the wait states
       of every access
     -
   * - ``CTRL.APPLY`` at the edge of a trigger: a trigger taken from three edges before to three
       edges after the APPLY gets the old or the new window, hit limit and ``PACK``, and an
       APPLY taken around a begin-of-spill and an end-of-spill is carried out or refused at
       the edges the specification gives
     - ``top_apply_edge_window``, ``top_apply_edge_hit_limit``, ``top_apply_edge_pack``,
       ``top_apply_boundary``
     -
   * - Counters and per-channel rate and loss monitors, and their clear by
       ``CTRL.CLEAR_COUNTERS``
     - ``regs``, ``regs_s2``, ``regs_x`` (clears around pulses, saturation, refused writes and
       the rate gate, with ``CHAN_LOSSES`` held to either reading of a clear),
       ``regs_clear_strict`` (``CHAN_LOSSES`` held to the counters' rule, a known issue);
       ``top_regs_counters``, ``top_regs_chan_hits`` (regress), ``top_regs_chan_losses``
       (regress), ``top_counters_walk`` (walk table errors against ``ECC_CORRECTED``,
       ``ECC_UNCORRECTABLE``, ``CHAN_LOSSES`` and ``CHAN_HITS``, one lookup and one window
       read at a time, through a clear and under rated traffic)
     - ``GateEnds``
   * - Triplicated control state and SECDED on RAMs and FIFOs
     - ``prim_tmr_reg``, ``prim_secded``, ``calib_window_tmr``; ``top_upset_tmr``,
       ``top_upset_tmr_window`` (regress), ``top_upset_tmr_window_regs`` (regress),
       ``top_upset_tmr_reference`` (regress), ``top_upset_tmr_apply`` (regress),
       ``top_upset_tmr_trigger`` (regress), ``top_upset_tmr_gate`` (regress),
       ``top_upset_tmr_status_regs`` (regress), ``top_upset_tmr_export`` (regress),
       ``top_upset_coarse`` (regress), ``top_ecc_single`` (regress),
       ``top_ecc_double_ring``, ``top_frag_error`` (regress), ``top_status_error``
       (regress); ``make gate-check``
     - ``EccCarried``
   * - Reset of each clock domain alone, in traffic, and an access in the first cycle after
     - ``reset_ctrl*``, ``unit_top_resets``; ``top_reset_core``,
       ``top_reset_fast``, ``top_regs_reset_core``,
       ``top_regs_reset_fast``, ``top_walk_reset_core``, ``top_walk_reset_fast``, ``top_stream_reset_core`` (regress),
       ``top_stream_reset_fast`` (regress), ``top_calib_resets`` (regress),
       ``top_reset_fast_first_hits`` (regress), ``trigger_unit_x`` and ``regs_x`` (unit
       tests from X), ``capture_reset_wait`` and ``derand_capture_loss*`` (edges lost at a
       full hand-off queue after a fast reset), ``top_reset_capture_loss`` (the same at the
       ports), ``top_reset_core_cut`` (an event stalled on the output and cut by a core
       reset), ``top_reset_fast_block_end*`` and ``trigger_unit_restart*`` (a trigger on every
       core edge as the core stops blocking the fast domain), the group boundary checks of
       every top-level test and ``reset_ctrl`` (each domain's receivers blocked before the
       other domain's reset asserts, and each group's count and latency of the same edge)
     - ``FastAlone``, ``CoreAlone``, ``FastResetAlone``, ``PushRefused``, ``LossCarried``,
       ``EdgesHeldForCore``, ``LossFromCapture``, ``CaptureLossQueued``
   * - Snapshots around a fast-domain reset: a snapshot brought while the reset is applied or
       in the period before the count advances is not taken, and the edges of periods before
       the advance (keyed at C = 0, or below it after a reset of 2 to 5 periods) are dropped,
       beside pulses from the first advanced period, pulses open across the reset and random
       traffic, over eight resets of 2 to 14 periods. A pulse within the dead time of a dropped
       pulse must be accepted as the first pulse after the reset
     - ``capture_fast_reset``, ``capture_group``, ``capture_stale_dead_time``,
       ``capture_early_snapshot``; ``top_reset_fast_edges``
     -
   * - Core edges at which a fast-domain reset starts to count: a resync-failing trigger at
       each edge 0 to 5 after the pin falls, at four pin phases, an end-of-spill at each
       edge 0 to 4 in streaming mode, and a begin-of-spill at each edge from 2 before to 17
       after the coarse advance
     - ``top_reset_fast_edges``, ``top_reset_fast_edges_stream`` (regress)
     -

Counter checks
--------------

The model checks every counter, ``CHAN_LOSSES`` and ``CHAN_HITS`` word that a test reads,
against bounds it computes from the stimulus since the last clear. A count that the
specification fixes is checked to one value once it has settled, and the bounds are wider
only while increments may still be on their way, around a clear, or where the
specification leaves the timing free. The checker's report gives, for the ECC counters,
``CHAN_LOSSES`` and ``CHAN_HITS``, the number of reads checked, those fixed to one value and
those bounded from below only.

.. list-table::
   :header-rows: 1

   * - Counter
     - Check by the model
     - Why not tighter
   * - ``TRIGGERS``, ``MALFORMED``, ``NUMBER_JUMPS``, ``IGNORED_TRIGGERS``
     - exact, from the messages taken
     - increments of the last 8 core cycles may not show yet
   * - ``RESYNC_ERRORS``
     - exact, from the resync outcomes
     - unchecked until the next clear once a resync outcome is left open
   * - ``FRAMES``, ``SHORT_FRAMES``
     - exact, from the frames the model cuts
     - frame requests cross from the time base, so 32 core cycles of increments may not show
   * - ``GLITCHES``, ``DEAD_TIME_DROPS``, ``UNPAIRED_TRAILING``, ``ORPHANS``
     - exact, plus the pulses still undecided
     - unchecked until the next clear after a channel change under traffic, whose decode the
       model leaves open
   * - ``DECODE_REPAIRS``
     - exact, less the repairs that a reset may block
     - none
   * - ``CALIB_SWAPS``, ``CALIB_FOLDS``, ``WALK_SWAPS``
     - exact, from the swaps and folds the models decide
     - bounded where a fold or a pending swap is left open; ``CALIB_SWAPS`` and
       ``WALK_SWAPS`` are unchecked while a group's swap is undecided
   * - ``LOST_TRIGGERS``, ``DROPPED_EVENTS``, ``EXPIRED``, ``TRUNCATED``
     - from below, by the events that have left
     - the model decides these when the event leaves, and the design counts earlier
   * - ``EVENTS``
     - from the events that have left up to the triggers and frames since the reset
     - as above
   * - ``QUEUE_LOSSES``, ``RING_LOSSES``
     - from above, by every hit that no event has shown and the largest count of each capture
       hand-off loss, over all channels
     - the model has no account of queue and ring occupancy
   * - ``ECC_CORRECTED``
     - walk tables: for each entry with one bit in error, one count for its first read and one
       for each read that may come before its write-back, at most two in lookups; a read
       after the write-back counts nothing
     - the time of a lookup after its hit's trailing edge is not fixed, so two lookups less
       than about 2,100 ticks apart give a bound of one to two; bounded from below only after
       any other upset the testbench makes, whose reads the model does not follow
   * - ``ECC_UNCORRECTABLE``
     - walk tables: exact, one count for each hit that a double-bit entry drops and for each
       window read of it
     - a lookup within 2,048 ticks before the upset may or may not find it; bounded from below
       only after any other upset
   * - ``STATUS_ERRORS``, ``TMR_DISAGREE``, ``CALIB_SKIPS``
     - unchecked by the model
     - the scenarios that make status FIFO errors, upsets of triplicated registers and skipped
       histogram edges check these against their own stimulus
   * - ``CHAN_LOSSES[c]``
     - from below by the channel's walk drops, from above by those, every hit of the channel
       that no event has shown, the largest count of each capture hand-off loss, and two more
       for each hit near a change whose decode the model leaves open
     - as for ``QUEUE_LOSSES``; a channel without hits reads exactly its walk drops
   * - ``CHAN_HITS[c]``
     - 0 before the first whole gate after a core reset; for a gate of up to 65,536 core
       cycles, from below by the hits sent in events that surely entered the level-1 stage in
       the last whole gate, from above by those not surely dropped that may have entered in it
     - the time at which a hit enters the level-1 stage is not fixed, and hits lost at a queue
       or ring are not modeled; unchecked for a longer gate, whose hits the model does not keep

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Corner case
     - Top-level test
   * - A window straddling the coarse-counter rollover
     - ``top_rollover`` (several rollovers); ``top_stream_tiling_*`` for frames
   * - Back-to-back triggers sharing hits
     - ``top_overlap``
   * - Trigger FIFO overflow in a burst
     - ``top_trigger_overflow`` (across a begin-of-spill and a number jump, with a full run
       queue); ``top_lost_run_close`` (regress)
   * - Trigger FIFO full while the triggers' fields change: 36 triggers one or two core
       cycles apart fill the FIFO, then 24 more alternate their event type every one or two
       triggers, with up to four lost runs opened behind the first by begin-of-spill
       messages, number jumps, ``resync_error`` changes and spill-number changes, and five to
       eight in the over-bound form. Within the bound every trigger leaves once in order with
       its own number, each lost one with its own spill number and flags and the type of its
       run's first trigger. From the fifth opening on every trigger of the stall is dropped.
       ``LOST_TRIGGERS``, ``DROPPED_EVENTS``, ``NUMBER_JUMPS`` and ``RESYNC_ERRORS`` are exact
     - ``top_trigger_stall_types``, ``top_trigger_stall_flags``, ``top_trigger_stall_bos``,
       ``top_trigger_stall_jumps``, ``top_trigger_stall_mixed``, ``top_trigger_stall_over``
   * - A fast reset held 10 to 90 ticks, then a trigger on each core edge from the pin's rise
       or from the coarse advance for 20 edges or more, across the edge at which the core stops
       blocking the fast domain. Each leaves ``time_invalid`` with no hits and not expired,
       and ``EXPIRED`` does not move
     - ``top_reset_fast_block_end``, ``top_reset_fast_block_end_2``
   * - Buffer overflow in the middle of a window
     - ``top_ring_overflow``
   * - All eight rings overfilled together at the longest latency: every channel at 4.5 MHz
       until the rings hold about 1,750 hits, then at 9 MHz for 7 µs, quiet for 14 µs and at
       2 MHz for 12 µs. Overlapping windows of 1,000 ticks are placed over every span in which
       a ring was nearly full, and sparser ones over the 2 MHz traffic. Every hit missing from
       a window must carry its group's loss bit and be missing from every other window that
       holds it, ``RING_LOSSES`` and ``QUEUE_LOSSES`` together and each channel's
       ``CHAN_LOSSES`` must equal the hits lost in the windows, every loss bit needs a lost hit
       of its group near the window, and every window after the last loss must be exact. The
       count is exact only when no key outside the windows arrived at a ring that could have
       been full, which the test proves from the model's hits and the age-out bound
     - ``top_rings_overfill``
   * - A channel quiet for more than half a turn of the coarse count between two hits
     - ``top_random_quiet_channel``, ``top_random_long_*``
   * - A leading edge whose trailing edge never comes
     - ``top_orphan``; ``top_dr4_orphan_hold`` (latency 16, no trigger pending)
   * - Edges lost at a full capture hand-off queue after a fast-domain reset: one channel
       each in paired, leading and trailing mode pulsed every 2 ticks from the first
       advanced cycle (20, 14 and 32 pulses) beside 2 MHz traffic and a directed pulse on a
       quiet channel of each group, over three resets at different release phases and
       snapshot delays and once without a reset. The loss mask of every window that touches
       the loss span, the hits outside it, and ``QUEUE_LOSSES`` and ``CHAN_LOSSES`` (once
       per run, once per hit lost at a derandomizer queue) are checked against the model's
       hand-off queue
     - ``top_reset_capture_loss``, ``top_reset_capture_loss_2`` (regress, a second seed)
   * - Double-bit errors in every word of a group's ring before a trigger reads the window
       (each group once) and while it reads it (four groups)
     - ``top_ecc_double_ring`` (each corrupted hit dropped and its event flagged
       ``ecc_error``, every other hit sent once, ``ECC_UNCORRECTABLE`` equal to the hits
       dropped)
   * - ``busy_o`` across the high and low thresholds of the readout FIFO and of the trigger
       FIFO under a stalled output, and triggers lost while it is high
     - ``top_busy_hysteresis`` (readout FIFO filled three words at a time and drained a word
       at a time, trigger FIFO filled until triggers are lost and drained an event at a time)
   * - Begin-of-spill with events pending
     - ``top_bos_config``; ``top_stream_mode_change`` (regress) in streaming mode
   * - Every corner of latency (16 and 15,926 ticks), window (1 and 1,991 ticks), edge
       mode and dead time
     - ``top_corner_l16_w1_*``, ``top_corner_l16_w1991_*``, ``top_corner_l15926_w1_*``,
       ``top_corner_l15926_w1991_*``, ``top_corner_short`` (regress),
       ``top_corner_short_wide`` (regress), ``top_corner_long`` (regress),
       ``top_corner_long_wide`` (regress)

Targets and invariants
----------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Target or invariant
     - Test or proof
   * - No hit lost or duplicated at 2 MHz per channel, 1 MHz triggers, 100 ns window and
       12.8 µs latency over 2,000 events, and the same at the longest latency of 25.6 µs
     - ``top_target_rated``, ``top_target_rated_longest``
   * - First event word within 1 µs of its window closing at rated load
     - ``top_target_rated``, ``top_target_rated_longest``
   * - Level-1 ring fill at rated load and the longest latency
     - ``top_target_rated_longest`` (reports the highest fill of each group's ring)
   * - All eight rings near their depth at once with no hit lost: every channel at 4.8 MHz,
       the longest latency and 1 MHz triggers over 60 events, every hit of the windows exact,
       no loss counted and each ring's highest fill at 1,800 hits or more
     - ``top_rings_full`` (reports the highest fill of each group's ring)
   * - Every hit lost at a full ring counted and flagged while all eight rings overflow, and
       exact events once the load drops
     - ``top_rings_overfill`` (see Corner cases)
   * - No hang and every loss flagged at every corner of the parameter range
     - ``top_corner_*``, with the cycle watchdog of every scenario
   * - Residual INL under 0.1 bin after 2^16 hits
     - ``top_calib_target``
   * - Code-density DNL and INL, quantization resolution
     - ``top_calib_code_density`` (regress), ``top_calib_resolution``
   * - Every hit inside a window appears exactly once in that event
     - the checker of every top-level scenario; ``rbt_l1_match_fv``,
       ``match_overlap_props``
   * - Events leave in trigger order with consecutive numbers
     - the checker of every top-level scenario; ``rbt_trigger_fifo_fv``
   * - Age-out never frees a hit that a pending trigger could match
     - ``rbt_l1_ageout_fv``, ``l1_buffer_props``, ``l1_dr4_props``,
       ``l1_latency_steps_props``, ``top_review_ageout`` (regress)
   * - Streaming frames tile time with no gap and no overlap
     - ``top_stream_tiling_*``; ``rbt_stream_framer_fv``, ``framer_props``
   * - No hit lost or duplicated at rated load with walk correction in every channel over
       2,000 events, and the first word within 1 µs
     - ``top_walk_rated``
   * - No hit lost or duplicated at rated load with packed events over 2,000 events, and the
       words per event as sent and as they would be unpacked (measured and reported)
     - ``top_pack_rated``
   * - Spread of leading-edge times against the true pulse times before and after walk
       correction over the pulse model's amplitude spectrum (measured and reported, no target)
     - ``top_walk_spread``

Design-review findings
----------------------

Each finding of doc/design_review.rst names its tests there. They are, in short:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Finding
     - Tests
   * - DR-1
     - ``derand_dr1``, ``top_dr1_short_latency``, ``top_calib_dr1`` (regress)
   * - DR-2
     - ``capture_group``
   * - DR-3
     - ``capture_group``, ``top_dr3_short_pulses`` (regress)
   * - DR-4
     - ``l1_dr4_orphan_hold``, ``l1_dr4_props``; ``top_dr4_orphan_hold`` (latency 16, orphan
       timeout 1,023, no trigger for 2,523 ticks after leading edges that never fall or fall
       after the timeout, with and without a window over them)
   * - DR-5
     - ``top_stream_tiling_*``, ``time_base``, ``trigger_unit``
   * - DR-6
     - ``match_expiry``, ``trigger_unit``, ``top_long_stall`` (regress)
   * - DR-7
     - ``trigger_unit``, ``top_trigger_overflow``
   * - DR-8
     - ``trigger_unit``, ``match_upset``, ``event_builder``, ``top_upset_tmr``
   * - DR-9
     - ``top_stream_rated``, ``top_stream_rated_backpressure`` (regress)
   * - DR-10
     - ``top_calib_target``
   * - SR-1
     - ``trigger_unit``, ``top_lost_run_close`` (regress)
   * - SR-2
     - ``reset_ctrl``, ``reset_ctrl_s2``, ``unit_top_resets``, ``top_reset_core``,
       ``top_reset_fast``
   * - SR-3
     - ``make synth`` (copies counted), ``make gate-check`` (upsets in netlists)
   * - SR-4
     - ``time_base``, ``top_upset_coarse`` (regress)
   * - SR-5
     - ``event_builder``, ``top_status_error`` (regress), ``top_number_jumps`` (regress)
   * - CR-1
     - ``trigger_unit``, ``event_builder_wrap``
   * - CR-2
     - ``top_stream_tiling_*``, ``rbt_stream_framer_fv``
   * - CR-3
     - ``l1_latency_steps``, ``l1_latency_steps_2``, ``trigger_unit_latency``
   * - CR-4
     - ``match_restart``, ``match_restart_2``; ``top_reset_fast_cr4`` (latency 16, window
       1,991, the finding's trigger at C = 300 and reset at C = 310 with two requests queued
       behind it, a window read in full and held on the output, and windows partly elapsed);
       ``top_reset_fast_cr4_expiry`` (regress, requests expired behind a held output)
   * - CR-5
     - ``regs``, ``regs_s2``
   * - CR-6
     - ``calib_writeback_pair``
   * - CR-7
     - ``calib_writeback_swap``
   * - CR-8
     - ``calib_fold``; ``top_calib_fold_long`` (five copies 276 ticks apart behind a leading
       edge open for the 1,023-tick orphan timeout with 75 hits queued behind it)
   * - CR-9
     - ``calib_swap_twice``; ``top_calib_swap_twice`` (regress), ``top_calib_swap_twice_3``
       (regress, every channel of group 0 histogrammed, then two begin-of-spill messages one
       or three core cycles apart with hits before, between and after them)
   * - CR-10
     - ``event_builder``, ``trigger_unit``
   * - CR-11
     - ``reset_ctrl``, ``reset_ctrl_s2``, ``top_reset_fast_edges``,
       ``top_reset_fast_edges_stream`` (regress)
   * - DR-11
     - ``walk_ecc_double``, ``top_walk_dr11``
   * - DR-12
     - ``walk_swap``, ``walk_swap_pending``, ``top_walk_dr12``
   * - DR-13
     - ``trigger_unit``, ``event_builder_pack``; ``top_pack_dr13``, ``top_pack_dr13_stream``
       (regress), ``top_review_more_lost_apply`` (lost runs that span an APPLY outside a spill)
   * - DR-14
     - ``walk_floor``, ``walk_fold``, ``top_walk_dr14``, ``top_walk_enable_bos``,
       ``top_review_more_fold_clamp`` (the fourth of five begin-of-spill copies folds)
   * - DR-15
     - ``match_walk_reads``, ``match_walk_reads_props``; ``rbt_l1_match_fv`` (stop rule);
       ``top_walk_edges*``
   * - WR-1
     - ``calib_hold``, ``walk_backpressure``, ``top_walk_rated``
   * - WR-2
     - ``walk_fold``, ``walk_fold_full``, ``top_review_more_fold_clamp``
   * - WR-3
     - every top-level scenario through the reference model
   * - WR-4
     - ``make pnr`` (``rbt_walk``)
