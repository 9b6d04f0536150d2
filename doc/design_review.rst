Design review
=============

The architecture plan was reviewed before design work by reviewers who had no part in it
and saw only the requirements and the plan. A second review of the plan followed later. A
third review took the later changes to lost runs, streaming flags, age-out and calibration
from the specification alone, with no look at the RTL or the testbench. Each finding below
gives the failing case, its severity, the fix now in the design and the test or run that
covers it. Every test named passes in ``make regress`` unless the row says otherwise, and
those that ``dv/lists/regress.txt`` does not leave out of ``make test`` pass there too. A
finding whose covering test is not yet in the suite says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 26 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Latency 16, window 40. A paired channel holds the watermark at its open leading
       edge. When the trailing edge comes, the watermark jumps while in-window hits are
       still in the merge and fine-time pipeline, so the engine reaches the ring head without
       them and the event leaves empty and unflagged. A 16-channel burst through the merge
       does the same.
     - silent data loss
     - The watermark travels in-band with the hits, and only the value past the ring's
       write port drives the index, age-out and matching.
     - ``derand_dr1`` (unit); ``top_dr1_short_latency`` (top level); ``top_calib_dr1`` (the
       same with calibrated tables in use, so the lookup holds the merge)
   * - DR-2
     - Glitch width 8 bins. A leading edge held by the glitch filter, or delayed eight cycles
       by the macro, lands below a watermark computed from now minus a fixed capture
       latency, out of order and missing from its event.
     - data loss, unsorted ring
     - Each channel contributes the smallest of its open leading edge, its oldest queued key
       and now - CAPTURE_BOUND, which covers the macro delay, the largest glitch width and
       the pipeline. The glitch width register is bounded to 64 bins.
     - ``capture_group`` (largest glitch width with delay 8) and its delivery-bound assertion
   * - DR-3
     - A 0.5 ns glitch sets taps 10 to 19 of a low channel. Counting taps at the old level
       reports one edge and flips the tracked level, so every later edge on the channel
       decodes with inverted polarity.
     - persistent data corruption
     - The end level comes from a majority vote on the last three taps. A snapshot that
       ends at its start level but is not uniform holds two edges, found by pair encoders
       on each side.
     - ``capture_group`` (in-period pulses and gaps with bubbles); ``top_dr3_short_pulses``
   * - DR-4
     - A paired channel holds the watermark at tick 1000 with no trigger pending. At now =
       1080, age-out targets a bucket whose index entry is not yet written, so the tail loads
       a stale address and the ring reads as full.
     - spurious loss, corrupt tail
     - The age-out bound is also limited by the ring watermark.
     - ``l1_dr4_orphan_hold``; ``top_dr4_orphan_hold`` (top level, latency 16, orphan
       timeout 1,023, no trigger for 2,523 ticks after each open leading edge)
   * - DR-5
     - Streaming with 1,000-tick frames at latency 16. A frame requested at its start is
       duplicated across a begin-of-spill inside it, and one requested at its end has lost
       most hits to age-out.
     - duplication or routine loss
     - Frames are requested at their end, the open frame's start holds age-out back, and
       begin-of-spill ends the open frame as a flagged short frame.
     - ``top_stream_tiling_short``, ``top_stream_tiling_short_long_frames``,
       ``top_stream_tiling_long``, ``top_stream_tiling_long_long_frames`` (latency 16 and
       15,926, frames of 128 and 1,991 ticks, rollovers and about 20 begin-of-spill messages
       inside frames, every hit in exactly one frame);
       ``time_base`` and ``trigger_unit`` (unit level)
   * - DR-6
     - The serializer holds ready low for 64 µs at latency 7,963. A queued request is never
       reached, so it never expires. Its window start wraps past half the counter range and
       it is later served with hits from 105 µs later, unflagged.
     - data corruption
     - Every request carries its arrival time, and a sweep sets a sticky expired bit long
       before the counter range turns. Expired requests are skipped, status writes never
       wait, and age-out never holds data older than now - EXPIRY_TICKS.
     - ``match_expiry``, ``trigger_unit`` (expiry across a rollover); ``top_long_stall``
   * - DR-7
     - With the trigger FIFO full, a run of lost triggers of spill 7 is pending when
       begin-of-spill 8 arrives, and the run record has no spill number. A number jump
       inside a run relabels the triggers after it.
     - misnumbered events
     - The run record latches spill number and event type and closes at begin-of-spill and
       at any number jump. Closed runs wait in order in a run queue.
     - ``trigger_unit`` (overflow burst across begin-of-spill and a number jump); ``top_trigger_overflow``
   * - DR-8
     - An upset flips bit 0 of group 3's read position in the trigger FIFO, so group 3 skips
       a request and every later event carries group 3's hits from the next trigger, with a
       good CRC and no flag.
     - silent data corruption
     - Every pointer and counter that sequences events or addresses a ring or FIFO is
       triplicated. Status entries carry a tag that counts the requests each engine has
       taken in trigger FIFO order, and the builder flags a status whose tag differs from its
       own count. An upset of two copies of one read position at once is not flagged.
     - ``trigger_unit`` (upset of an engine's read position), ``match_upset``, ``event_builder`` (status mismatch); ``top_upset_tmr``
   * - DR-9
     - Streaming at 2 MHz per channel with 64-tick frames needs 37.3 output cycles per
       32-cycle frame, so the rings overflow at the rated rate.
     - flagged loss at rated load
     - Fragment ends and group errors move to status entries, so an empty group costs no
       cycle, and the shortest frame is 128 ticks.
     - ``top_stream_rated`` and ``top_stream_rated_backpressure``: all 128 channels at
       2 MHz with 128-tick frames over 2,051 frames, 0.847 output words per core cycle, no
       hit lost, no busy, no flag. The builder spends one cycle per event before the trailer,
       so a frame takes 56.6 of its 64 cycles.
   * - DR-10
     - With 2^16 random-phase hits and bin widths off by up to 32%, about half the channels
       exceed 0.1 bin of residual INL from counting statistics alone.
     - target at the statistical floor
     - No design change beats counting statistics at this number of hits. The target
       stands, and the report gives measured worst and median channels and the design's
       own rounding error separately.
     - ``top_calib_target``, a known issue: with 2^16 edges per channel on 16 channels, the
       residual INL is 0.1805 bin on the worst channel and 0.106 bin on the median one, and 9
       channels exceed 0.1 bin. The design's own rounding accounts for at most 0.031 bin;
       its histograms and centers equal the reference model's.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 26 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR-1
     - At 2 MHz triggers and a 3.2 µs window the trigger FIFO fills and a lost run opens. A
       run closed only at begin-of-spill or a number jump, so every later trigger of the
       spill joined it although the FIFO drained.
     - loss of a whole spill
     - A run also closes as soon as the FIFO has room for its entry and no earlier run
       waits. Later triggers enter the FIFO behind it.
     - ``trigger_unit`` (2 MHz triggers into a slow builder); ``top_lost_run_close``
   * - SR-2
     - One domain's reset alone clears its crossing flops at an arbitrary moment, so the
       other domain, not in reset, samples a changing value and can go metastable or take a
       torn coarse count.
     - state corruption
     - The reset control first blocks the crossing signals in the receiving domain, then
       asserts the internal reset from a flop on the resetting domain's clock.
     - ``reset_ctrl``, ``reset_ctrl_s2``, ``unit_top_resets``; ``top_reset_core``, ``top_reset_fast``
   * - SR-3
     - Synthesis can merge the three copies of a triplicated register, since they have the
       same inputs, and every planned check would still pass.
     - upsets uncorrected
     - The copies carry keep attributes, synthesis is told to preserve them, and the
       synthesized netlist is checked for three copies.
     - ``make synth`` counts the copies of every triplicated register in the synthesized netlist and fails on a merged one. ``make gate-check`` counts the copies in the routed netlist of every unit and forces an upset into each copy of every triplicated register there, each corrected and flagged.
   * - SR-4
     - The coarse counters were outside the triplicated set. An upset in bit 12 stamps every
       later hit 4,096 ticks wrong until a reset.
     - persistent data corruption
     - The time base's coarse, now and spill counters are triplicated and voted, and each
       group's copy of the coarse count is reloaded every cycle from the voted count.
     - ``time_base`` (upset of one copy of each counter); ``top_upset_coarse``
   * - SR-5
     - An uncorrectable status entry leaves the builder without a fragment length, so a
       group's hits shift into the wrong events from then on.
     - silent data corruption
     - Every fragment word carries the tag of its request, the low bits of a count of
       requests that each matching engine and the builder keep in trigger FIFO order, so the
       tags stay in step across event-number jumps. The builder finds fragment ends from them,
       discards stale hits and flags only the affected event.
     - ``event_builder`` (corrupt status entry with stale hits); ``top_status_error`` (double-bit errors injected into status FIFO entries under traffic at the top level); ``top_number_jumps`` (jumps of event numbers under traffic)

Third review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 26 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CR-1
     - A stalled output lets 65,536 consecutive triggers of one spill become lost. Nothing
       limited the triggers of a run or said when a full run closes, and the 2^17 wrap of
       the builder's fill count was given in events alone, so a model could not tell when
       events of unreadable runs go missing.
     - specification gap
     - Lost triggers states that a run holds at most 65,535 triggers and that the next
       trigger opens a new run. The ``ecc_error`` text gives the events left by a row of
       unreadable requests, and shows that one or two full runs leave all of theirs and
       three consecutive full runs leave 131,072 fewer.
     - ``trigger_unit`` (a run of 65,535 lost triggers closes and the next opens a run);
       ``event_builder_wrap`` (rows of one, two and three unreadable full runs, and of two
       full runs with a run of 4 or 5, each before readable requests, and three full runs
       drained before any request follows)
   * - CR-2
     - Streaming with ``FRAME_LENGTH`` 1,991 and ``LATENCY`` 16, and a begin-of-spill at
       T = 1,000 opens frame 0 over [1,000, 2,991). At C = 1,200 no request is pending, so
       the age-out bound as written reached 1,168 and the buckets of ticks 960 to 1,151 could
       be freed before the frame was read.
     - specification gap (most hits of every frame lost under a literal reading)
     - Hit retention names the start of the open frame as one of the pending starts from
       the begin-of-spill that opens it until the frame ends. The framer already held
       age-out there (finding DR-5).
     - ``top_stream_tiling_*`` (every hit in exactly one frame at latency 16);
       ``rbt_stream_framer_fv`` (the open frame holds age-out, by induction)
   * - CR-3
     - ``LATENCY`` goes from 1,000 to 16 at a begin-of-spill at A and back to 1,000 at a
       second begin-of-spill at A + 40, and a trigger at A + 50 opens a window at A - 950.
       The bound as written reached A + 8 and the request should have been flagged
       ``incomplete``, while the block keeps the larger latency for 32 core edges after a
       decrease and sends the event complete.
     - specification ambiguity
     - Hit retention states that after a decrease the bound keeps the earlier, larger latency
       until the active latency has stood unchanged for 32 core edges.
     - ``l1_latency_steps``, ``l1_latency_steps_2``, ``trigger_unit_latency``
   * - CR-4
     - Latency 16, window 1,991, trigger at ``C`` = 300, so the window is [284, 2,275). A
       fast-domain reset comes at ``C`` = 310 and ``C`` restarts at 0. An engine took the
       requests queued behind the aborted one as stale only until it saw no request at its
       head, which the trigger FIFO's refill after each pop already shows. The next queued
       request was then read in full once the new count passed 2,275, with hits keyed after
       the reset and no flag. The trigger FIFO also exported the old starts to age-out, and
       an engine kept its hold on the aborted request.
     - silent data corruption
     - The trigger FIFO marks, for each engine, every entry pushed up to the end of the
       fast-domain block as stale. An engine reads no hit for a stale request and sends it
       with the ``incomplete`` flag, as it does for a request taken during the flush. Stale
       entries are left out of the export to age-out, and the flush drops the engine's own
       hold.
     - ``match_restart``, ``match_restart_2`` (fail on the previous design with 231 hits
       keyed after the reset sent in one event); ``top_reset_fast_cr4`` (the failing case at
       the top level, with requests queued behind it); ``top_reset_fast_cr4_expiry`` (requests that
       expired behind a held output before the reset leave as Expiry describes)
   * - CR-5
     - A begin-of-spill is taken at core edge n (T = 1,000), a shadow write of ``MODE`` meets
       its copy, and ``CTRL.APPLY`` follows at edge n+3. The register block saw the open
       spill only from edge n+4, so the APPLY changed the mode inside the spill, and the
       first frame could be read as starting at the next begin-of-spill, at 1,000 or at
       1,006. Streaming to triggered and a ``FRAME_LENGTH`` change had the same gap.
     - undefined output in a spill
     - The register block refuses APPLY from the second core edge after a begin-of-spill,
       following the begin-of-spill pulse until the spill state arrives. An APPLY at the
       edge of the copy has the copy's effect. ``MODE`` and ``FRAME_LENGTH`` never change
       inside a spill, and Requests that meet gives the edges.
     - ``regs``, ``regs_s2`` (APPLY 1 to 4 edges after a begin-of-spill, both mode
       directions and a ``FRAME_LENGTH`` change; without the fix the APPLY at 2 and 3 edges
       is taken)
   * - CR-6
     - Group 0, channel 3, entries 5 and 20 each have one flipped bit. A paired hit reads
       entry 5, then entry 20 while the write-back of entry 5 waits, so entry 20 is not
       written back. If the channel stays quiet, a second upset makes it a double-bit error,
       and its next read counts 1 + 1 + 2 corrections. The unit held one write-back, so the
       same happened when the trailing edge of one hit and the leading edge of the next found
       two errors, and there the port was always busy at the second error.
     - data corruption after a second upset
     - Each group holds two write-backs and writes each when its bank port is free, ahead of
       window accesses. An entry already held is not held twice. An error found by a
       ``CALIB_DATA`` read is written back only into an empty queue.
     - ``calib_writeback_pair`` (fails on the former design in the trail-then-lead rounds);
       ``calib_writeback``, ``calib_writeback_2``
   * - CR-7
     - The last hit keyed before a swapping begin-of-spill at ``T`` finds a single-bit error in
       the active bank, and its write-back waits. Once the swap takes effect, the bin-center
       engine or a retried ``CALIB_DATA`` write stores a new value in the same entry, and the
       write-back lands after it and restores the old value.
     - silent data corruption
     - None needed. The design already cancelled a waiting write-back when the engine or the
       window wrote its entry in the same cycle, and the write-back cannot wait past such a
       write. The new queue keeps that rule for both held write-backs and now writes ahead of
       window accesses, so a window write of the entry comes after the write-back.
     - ``calib_writeback_swap``, which reads the entry back after a window write whose first
       try starts zero to five cycles behind the lookup. It passes on the former design and
       fails when the cancel is removed. The engine's write of the entry is not run.
   * - CR-8
     - The fold text promised that copies at least 276 ticks apart never fold, from a wait of
       at most 1,100 ticks. An open leading edge kept for a 1,023-tick orphan timeout, with 30
       hits of other channels queued behind it, holds the stream past ``T`` + 1,140, so five
       copies 276 ticks apart fold.
     - documentation error
     - The interface specification gives the wait as at least 32 ticks, longer behind an open
       leading edge and a queued backlog, and drops the promise. Every fold is counted and
       flagged, as before.
     - ``calib_fold`` (folds counted and flagged); ``top_calib_fold_long``, the long wait at
       the top level: five copies 276 ticks apart behind a leading edge on channel 0 that
       stays open for the 1,023-tick orphan timeout with 75 hits queued behind it. Group 0
       alone folds, ``CALIB_FOLDS`` goes up by one, ``calib_fold`` is set, and hits of group 0
       keyed between the fourth and fifth copy keep the third copy's ``CALIB_ENABLE``.
   * - CR-9
     - Every channel done, begin-of-spill messages at ``T`` and ``T`` + 4. The specification
       did not say whether ``CALIB_DONE`` clears at the first message or when the swap takes
       effect. In the second case the group swaps back, hits keyed after ``T`` + 4 use the old
       tables and ``CALIB_SWAPS`` goes up by 2.
     - documentation gap
     - The design clears ``CALIB_DONE`` at the edge that takes the swapping begin-of-spill and
       takes no swap while one is in progress, so the second message keeps the banks. The
       interface specification now states this.
     - ``calib_swap_twice`` (messages two core cycles apart, ``CALIB_DONE`` clear in the next
       cycle, one swap); ``top_calib_swap_twice`` and ``top_calib_swap_twice_3`` (every
       channel of group 0 histogrammed to ``CALIB_DONE``, messages one and three core cycles
       apart, ``CALIB_SWAPS`` up by one, ``CALIB_DONE`` clear, and hits keyed before the first
       message on the old tables, those from it on on the new ones)
   * - CR-10
     - A begin-of-spill switches from streaming to triggered after short frame 412, and the
       first trigger request of the new spill is read with a double-bit error. Its
       replacement event 413 took the frame bit from the unreadable entry. Separately, a
       begin-of-spill cuts frame 412 while the run queue is full, and the counters of the
       dropped frame were not specified.
     - header bit from a corrupt entry, specification gap
     - The builder takes the frame bit of the event before, as it does the type, spill
       number and request flags, so 413 leaves as a lost frame with the ``short_frame``
       flag. A dropped frame counts in ``FRAMES``, in ``SHORT_FRAMES`` when cut short, and in
       ``DROPPED_EVENTS``, not in ``LOST_TRIGGERS``, as the specification now states.
     - ``event_builder`` (an unreadable request after a short frame and after a trigger,
       which fails without the fix); ``trigger_unit`` (frames cut at a full run queue)
   * - CR-11
     - A frame cut by a fast-domain reset counts the messages checked before the core saw
       the reset, which it does within a few cycles. A model could not tell which messages
       count for that frame or which triggers carry ``time_invalid``.
     - specification gap
     - Resets states that the core sees the reset at the second or third core edge after
       ``rst_fast_ni`` falls. Messages taken at the first edge count for the frame and those
       from the third do not. Triggers from the fourth edge carry ``time_invalid``, and
       those up to the second do not.
     - ``reset_ctrl``, ``reset_ctrl_s2`` (the core edge at which the fast block rises, both
       cases reached); ``top_reset_fast_edges`` and ``top_reset_fast_edges_stream`` (triggers,
       end-of-spill and begin-of-spill messages at each of those edges)

Review of the time-walk correction plan
---------------------------------------

The plan's section on time-walk correction was reviewed from the specification alone before
the unit was built. DR-13 concerns the packed hit format and is covered with it below. The
rows WR-1 to WR-4 were found while the unit was designed and wired into the group.

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 26 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-11
     - Rated load, walk on, ``WALK_SHIFT`` 9. A hit keyed 64 ticks after the start of window
       A with a ToT of 3,000 fine would be corrected by 2,885 fine into A, but its table entry
       has a double-bit error. Passed on uncorrected, it misses A and lands in the next window
       B, and neither event is flagged.
     - silent misplacement
     - The walk unit drops the hit, counts it in ``ECC_UNCORRECTABLE`` and ``CHAN_LOSSES``
       and puts a loss mark at its raw key in its place. The loss mask of every window spans
       ``[start, end + 8)``, so each window that could hold the hit carries the flag.
     - ``walk_ecc_double`` (unit); ``top_walk_dr11``
   * - DR-12
     - Group 0 swaps walk banks at a begin-of-spill while a leading edge at ``T - 20`` waits for
       its trailing edge at ``T + 300``. Software loads the now inactive bank at once, and the
       hit, keyed before ``T``, later reads the new entries with good check bits and is
       corrected wrongly without a flag.
     - silent data corruption
     - Each group swaps when its own hit stream passes ``T``. Until then the swap is pending,
       and every ``WALK_DATA`` write to the group raises ``pslverr`` and changes nothing.
       Write-backs go to the bank that was read.
     - ``walk_swap``, ``walk_swap_pending`` (unit); ``top_walk_dr12`` (writes refused with nothing
       changed until the swap takes effect, the open hit on the old bank, short hits at
       ``T`` ± 6 split exactly by key)
   * - DR-14
     - Triggered spill, then a streaming spill with 128-tick frames. A hit keyed at ``T + 3``
       is corrected by 7 ticks to ``T - 4``. Frame 0 starts at ``T`` and no window of the
       spill before reaches ``T - 4``, so the hit is in no frame and no loss is flagged.
     - silent data loss
     - A hit keyed at or after a begin-of-spill's ``T`` is never corrected to before ``T``.
     - ``walk_floor``, ``walk_fold`` (unit); ``top_walk_dr14`` (triggered to streaming and
       streaming to streaming, corrections up to 4,095); ``top_walk_enable_bos`` (hits keyed
       at ``T`` with the largest correction land exactly at ``T``);
       ``top_review_more_fold_clamp`` (five begin-of-spill messages within 28 ticks, the
       fourth 12 ticks after the third, so it folds; hits keyed in its first 8 ticks keep the
       full 4,095 and land before its ``T``, and those after the other four are clamped, in
       triggered spills, in streaming spills and with the mode changed to streaming at the
       folded copy)
   * - DR-15
     - At 32 M hits/s the 8 ticks past a window end hold 0.41 hits, not the plan's 0.3, and a
       stop on corrected time would also read hits keyed up to 16 ticks past the end.
     - minor, budget
     - The engine stops at the first hit whose raw key is at or after the window end plus 8
       ticks, which is exact and reads about 0.4 hits more per request.
     - ``match_walk_reads`` (unit, read count per request with corrections of 0 and 4,095);
       ``top_walk_edges*`` (a raw key at end + 7 corrected to one fine unit before the end is
       sent, and one corrected to the end is not)
   * - WR-1
     - Calibration sends one hit per cycle without a stall, so a walk table write-back or a
       ``WALK_DATA`` access, which takes the bank's port for a cycle, would have to drop a hit.
     - data loss
     - Calibration gained a hold input. The walk unit lowers its ready while fewer than five
       of the eight places of its input queue are free, which covers the hits that
       calibration has already taken.
     - ``calib_hold``, ``walk_backpressure`` (unit); ``top_walk_rated``
   * - WR-2
     - Five configuration copies arrive while four wait in a group, so the newest waiting
       copy folds and takes effect at the fifth copy's ``T``. If the folded copy was a
       begin-of-spill, its hits keyed within 8 ticks of its ``T`` could be corrected to before
       it, into no frame of a streaming spill.
     - flagged loss in a corner
     - The walk unit folds exactly as calibration does, and a folded begin-of-spill sets no
       clamp of its own, as doc/interface.rst (Time-walk correction) states. The fold is
       counted in ``CALIB_FOLDS`` and sets ``calib_fold``, so the loss is flagged, and you
       check ``calib_fold`` as for calibration.
     - ``walk_fold``, ``walk_fold_full`` (unit, folded copies as the hits bring them,
       begin-of-spill messages among them), the proof ``rbt_calib_table_fv``
       (``WalkSelectionOfKey``), because calibration selects the walk state of each hit with
       its own, and ``top_review_more_fold_clamp`` (a folded begin-of-spill in every group with
       ``CALIB_FOLDS`` and ``calib_fold`` checked; the hits keyed in its first 8 ticks are sent
       in triggered windows and in the frame of the spill before it, and when the folded copy
       changes the mode to streaming, they are in no frame and in no event, as the model
       predicts)
   * - WR-3
     - The wider wait and loss mask span of ``[start, end + 8)`` change the loss flags of
       events with walk correction off, so a reference model that widened them only for
       walk-enabled channels would disagree with the design.
     - test escape
     - The reference model applies the wider span to every event, walk on or off, as the
       specification states.
     - every top-level test through the reference model
   * - WR-4
     - The plan budgets one RAM macro per walk bank. 512 entries of 28 bits are past the
       flip-flop limit of the RAM wrapper, and the platform has no 512 × 28 macro, so each
       bank takes four 512 × 8 macros of the same total area.
     - budget
     - Four macros per bank, the area of one 256 × 64 macro. Packing two entries into a wider
       word would meet the count but needs a read-modify-write on every ``WALK_DATA`` write.
     - ``make pnr`` (layout row of ``rbt_walk``)

Review of the packed hit format
-------------------------------

DR-13 came from the review of the time-walk correction plan, which read the section on the
packed hit format as well. PR-1 and PR-2 were found while the packer was built.

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 26 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-13
     - ``PACK_TOT_BITS`` is 12 in spill n and 16 in spill n + 1. An event of spill n still
       pending at the begin-of-spill is packed with 16, while a decoder that takes spill n's
       value reads 12, so the records misalign into wrong hits under a good CRC.
     - undecodable data
     - Every request carries ``PACK`` and ``PACK_TOT_BITS`` from its creation, and header
       word 1 holds the packed bit and the width used, so every event decodes from its own
       words.
     - ``trigger_unit``, ``event_builder_pack`` (unit); ``top_pack_dr13`` (width and ``PACK``
       changed at begin-of-spill messages with the sink held), ``top_pack_dr13_stream`` (regress, the
       same across mode changes); ``top_review_more_lost_apply`` (``PACK``, ``PACK_TOT_BITS``
       and the window changed by ``CTRL.APPLY`` outside a spill while a lost run is open, so
       every event of the run keeps the settings of its first trigger)
   * - PR-1
     - An upset in the packer's fill count or in its per-event width would shift every later
       record of the event. The CRC is computed over the words as sent, so the event would
       leave with a good CRC and decode into wrong hits.
     - silent data corruption
     - The fill count, the per-event settings and the packer's stage valid bits are
       triplicated like the builder's sequencing state.
     - ``event_builder_pack`` (one upset of the packer state); ``make gate-check``
   * - PR-2
     - The growth of a request by the six packing bits takes the trigger FIFO's stored word
       from 184 to 190 bits, past the four 32 × 46 macros that held it exactly.
     - budget
     - A fifth macro of 61.8 µm² holds the rest. Keeping the six bits in flip-flops beside the
       RAM would need their own protection.
     - ``make pnr`` (layout row of ``rbt_trigger_unit``)
