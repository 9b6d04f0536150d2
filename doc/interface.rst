Rabat-TDC interface specification
==================================

Rabat-TDC is the digital core of a 128-channel TDC. It takes edge snapshots from one
tap-latch macro per channel, turns them into hits with 50 ps bins and time-over-threshold,
keeps them in eight level-1 rings of 2,048 hits, and for every trigger sends the hits that
fall into the trigger's window as one event on a 64-bit AXI4-Stream. Control and status are
on an APB4 slave. This document gives everything that can be seen at the ports and
registers. You can write a reference model and tests from it alone.

The channels come in eight groups of sixteen. Channel ``c`` is slice ``c mod 16`` of group
``c / 16``.

Clocks and time
---------------

============== ============= ========== ==================================================
Clock          Frequency     Period     Logic
============== ============= ========== ==================================================
``clk_fast_i`` 622.08 MHz    1.6075 ns  capture, fine decode, coarse counter
``clk_core_i`` 311.04 MHz    3.2150 ns  everything else, APB4 and AXI4-Stream included
============== ============= ========== ==================================================

Both clocks come from one PLL and are edge-aligned, with ``clk_core_i`` at half the fast
rate. Every rising edge of ``clk_core_i`` is also a rising edge of ``clk_fast_i``.

One tick is one fast period. One bin is 1/32 tick (50.2 ps). Fine time is given in 1/16 bin,
so one tick is 512 fine units. Latency, window, dead time and orphan timeout are programmed
in ticks, the glitch width in bins.

The coarse count ``C`` is a 16-bit tick counter that advances by one every fast cycle and
rolls over every 65,536 ticks (105.4 µs). It restarts at zero after a fast-domain reset and is
never reset by begin-of-spill. During each fast period ``coarse_tag_o`` shows ``C[3:0]`` of
that period. A testbench can therefore rebuild ``C`` (up to a constant multiple of 16, which
no output depends on) by following ``coarse_tag_o``. All time comparisons are modulo 2^16:
time ``a`` is before time ``b`` when ``(b - a) mod 2^16`` lies in 1 to 32,767.

The trigger time of a timing message is the ``C`` of the fast period that begins at the
``clk_core_i`` edge at which ``timing_valid_i`` is sampled high. Spill time is a 32-bit tick
count that is zero at the trigger time of a begin-of-spill message and then advances with
``C``. A message sampled ``n`` core cycles after a begin-of-spill message therefore has spill
time ``2n``.

Ports
-----

====================== ========= ====== ===================================================
Port                   Width     Domain Meaning
====================== ========= ====== ===================================================
``clk_fast_i``         1                fast clock
``rst_fast_ni``        1         fast   asynchronous reset of the fast domain, active low
``clk_core_i``         1                core clock
``rst_core_ni``        1         core   asynchronous reset of the core domain, active low
``tap_valid_i``        128       fast   one snapshot from a channel's macro
``tap_snapshot_i``     128 x 32  fast   thermometer taps, tap 0 earliest in the period
``tap_cycle_i``        128 x 4   fast   ``C[3:0]`` of the capture period
``coarse_tag_o``       4         fast   ``C[3:0]`` of the current period, to the macros
``timing_valid_i``     1         core   one timing message
``timing_msg_i``       64        core   the message
``busy_o``             1         core   throttle to the trigger system
``m_axis_tdata_o``     64        core   event data
``m_axis_tvalid_o``    1         core   AXI4-Stream valid
``m_axis_tready_i``    1         core   AXI4-Stream ready
``m_axis_tlast_o``     1         core   last word of an event
``psel_i``             1         core   APB4 select
``penable_i``          1         core   APB4 enable
``pwrite_i``           1         core   APB4 write
``paddr_i``            12        core   APB4 byte address
``pwdata_i``           32        core   APB4 write data
``pstrb_i``            4         core   APB4 write strobes
``pprot_i``            3         core   APB4 protection, ignored
``prdata_o``           32        core   APB4 read data
``pready_o``           1         core   APB4 ready
``pslverr_o``          1         core   APB4 error
``irq_o``              1         core   level interrupt from masked sticky status
====================== ========= ====== ===================================================

The packed arrays are indexed by channel: ``tap_snapshot_i[c]`` is channel ``c``'s snapshot,
and bit ``i`` of it is tap ``i``.

Tap-latch macro protocol
------------------------

Each channel's macro samples its discriminator input at 32 taps spread over every fast
period, tap 0 earliest. For every fast period in which its input changed, the macro raises
``tap_valid_i`` for exactly one fast cycle, one to eight fast cycles after that period, with
the 32 taps of that period and ``tap_cycle_i`` equal to the ``coarse_tag_o`` value shown
during that period. The delay can differ from snapshot to snapshot, but snapshots of one
channel arrive in period order. A snapshot can contain bubbles, isolated taps that disagree
with their neighbours, and can contain two transitions when a pulse or a gap is shorter than
one period.

Capture rebuilds the full ``C`` of the capture period from ``tap_cycle_i``. The position of
a transition is in bins, 0 to 31, and the raw edge time is ``C * 32 + position`` bins.

Each channel keeps a tracked level ``L`` and a doubt bit ``D``, both zero after a
fast-domain reset. A snapshot is decoded as follows.

1. If ``D`` is 1 and taps 0 and 1 both differ from ``L``, the snapshot is a repair. It
   begins with an edge at position 0 leading away from ``L`` (rising when ``L`` is 0), and
   ``L`` flips before rules 2 to 5 are applied. After a repair, rules 2 to 5 add at most
   one edge: when rule 4 finds two edges, neither is kept.
2. The end level ``E`` is the majority of taps 29, 30 and 31.
3. If ``E`` differs from ``L``, the snapshot holds one edge. Its position is the number of
   taps, among all 32, that equal ``L``. The edge is rising when ``E`` is 1, falling when
   ``E`` is 0. ``L`` becomes ``E``.
4. If ``E`` equals ``L``, let ``first`` be the lowest ``i`` in 0 to 30 for which taps ``i``
   and ``i + 1`` both differ from ``L``, and ``last`` the highest ``j`` in 1 to 31 for which
   taps ``j - 1`` and ``j`` both differ from ``L``. If such a pair exists, the snapshot holds
   two edges: the first at position ``first``, leading away from ``L`` (rising when ``L`` is
   0), and the second at position ``last + 1``, leading back to ``L``. ``L`` is unchanged.
5. If ``E`` equals ``L`` and no such pair exists, but tap 31 differs from ``L``, the input
   changed in the last bin of the period: the snapshot holds one edge at position 31,
   leading away from ``L``, and ``L`` flips. Otherwise the snapshot holds only bubbles and
   yields no more edges.
6. ``D`` becomes 1 when taps 30 and 31 differ, and 0 otherwise.

``L`` and ``D`` are those left by the channel's previous snapshot, and the edges of one
snapshot are given in time order.

The first edge of a channel after a fast-domain reset is therefore always rising. Snapshots
of a disabled channel update ``L`` and ``D`` and yield no edge.

A change seen by tap 31 alone cannot be told from a bubble on tap 31. Rules 3 and 4 take it
as a bubble and rule 5 as an edge, and the doubt bit lets the channel's next snapshot, whose
first taps show the true level, correct ``L`` at once (rule 1). This sets the decode's limit
on short pulses. Every pulse and every gap of 32 bins (one fast period) or more is resolved.
A shorter pulse or gap with both edges in one period is resolved when it covers at least two
taps and ends at position 30 or earlier. When it ends at position 31, that ending edge is
taken for a bubble and is missing from the snapshot, and the channel's next snapshot repairs
the level with an edge at its own position 0 instead. A bubble on tap 31 that rule 5 takes
for an edge is undone the same way. Every repair, on enabled and disabled channels alike, is
counted in ``DECODE_REPAIRS`` and sets the sticky bit ``decode_repair``. A pulse or gap that
covers a single tap reads as a bubble and yields no edge.

Pulses, glitch filter and dead time
-----------------------------------

A pulse is a rising edge and the channel's next falling edge. The filters act on whole
pulses, in this order.

* Enable is taken at the rising edge. A pulse that starts while the channel is disabled
  (``enable`` 0 or mode ``OFF``) is dropped whole and not counted. The falling edge of an
  accepted pulse is always delivered.
* Glitch filter. With a glitch width ``G`` of 1 to 64 bins, a pulse whose width (falling
  time minus rising time, in bins) is less than ``G`` is dropped whole and counted as a
  glitch. ``G`` = 0 turns the filter off.
* Dead time. Let ``t_a`` be the coarse stamp of the rising edge of the channel's last
  accepted pulse. A pulse whose rising edge has coarse stamp ``t`` with
  ``(t - t_a) mod 2^16`` less than the dead time (2 to 63 ticks) is dropped whole and counted
  as a dead-time drop, and ``t_a`` is kept. Otherwise the pulse is accepted and ``t_a``
  becomes ``t``. The first pulse after a fast-domain reset is accepted, and so is every
  pulse that starts 128 ticks or more after ``t_a`` in elapsed time, also when the coarse
  count has rolled over since.

A change of enable, mode, dead time or glitch width applies to edges keyed after ``T``, the
trigger time of the begin-of-spill that copies it or the ``C`` at which ``CTRL.APPLY`` is
taken. An edge keyed at ``T`` or up to 32 ticks before it may take the old or the new value
of each field.

Edge modes and hits
-------------------

Every channel has an edge mode. The sort key of a hit is the raw time ``{C, position}`` of
its key edge.

=========== ============================================================================
Mode        Hits
=========== ============================================================================
LEADING     every accepted rising edge gives a hit of kind LEADING, keyed on that edge,
            ToT 0. Falling edges are ignored.
TRAILING    every accepted falling edge gives a hit of kind TRAILING, keyed on that edge,
            ToT 0. Rising edges are ignored.
PAIRED      a rising edge at coarse ``t_l`` waits for the channel's next falling edge at
            ``t_t``. If ``(t_t - t_l) mod 2^16`` is at most the orphan timeout, one hit of
            kind PAIRED, keyed on the rising edge, with ToT. Otherwise the rising edge leaves
            as a hit of kind ORPHAN with ToT 0, and that falling edge is dropped and
            counted as an unpaired trailing edge.
OFF         no hits.
=========== ============================================================================

A pulse's hit follows the enable and mode in force at its rising edge, so a change never
splits a pulse. The orphan timeout is 1 to 1,023 ticks. Fine time without calibration is
``position * 16 + 8``, and with calibration it comes from the correction table (see
Calibration). ToT is ``(t_t * 512 + fine_t) - (t_l * 512 + fine_l)`` in fine units.

Timing messages
---------------

A message is one 64-bit word on ``timing_msg_i``, taken when ``timing_valid_i`` is high at a
core edge. Messages can come on consecutive core cycles.

=========== ======= ==================================================================
Bits        Field   Meaning
=========== ======= ==================================================================
63:61       kind    one-hot: bit 61 trigger, bit 62 begin-of-spill, bit 63 end-of-spill
60:56       type    event type
55:32       number  event number
31:16       spill   spill number
15:0        ref     reference tick: low 16 bits of the count of 38.88 MHz reference
                    periods since begin-of-spill when the message was sent
=========== ======= ==================================================================

A kind that is not exactly one bit is malformed. It is counted (``MALFORMED``), sets the
sticky bit ``malformed`` and is otherwise ignored, the resync check included.

Begin-of-spill opens a spill, sets spill time to zero, copies the shadow configuration to
the active one, and restarts the event-number check. End-of-spill closes the spill. A
begin-of-spill while a spill is open starts a new spill. Spill state affects configuration
apply (see Registers) and nothing else: triggers outside a spill are handled as usual.

Event-number check. The first trigger after a core reset or a begin-of-spill sets the
expected number to its own number plus one. Every later trigger is compared with the
expected number. A difference sets the ``number_jump`` flag on that event, counts
(``NUMBER_JUMPS``) and sets the sticky bit. The expected number then becomes that trigger's
number plus one, modulo 2^24.

Resync check. Once a begin-of-spill has been received since the last reset of either
domain, every well-formed message, the begin-of-spill itself included, is checked:
``ref`` must equal ``(spill_time[19:4] - RESYNC_OFFSET) mod 2^16``, with ``spill_time`` the
message's spill time (zero for a begin-of-spill). A failure counts (``RESYNC_ERRORS``) and
sets the sticky bit. Every trigger that arrives after a failing message carries the
``resync_error`` flag, until a message passes the check; the failing trigger itself is not
flagged.

Triggered operation
-------------------

A trigger at trigger time ``T`` opens the window ``[T - latency, T - latency + window)`` in
coarse ticks, modulo 2^16, with the latency and window of the active configuration when the
trigger is taken. A hit belongs to the window when ``(C_hit - start) mod 2^16 < window``.
``C_hit`` is the coarse part of the hit's time: the coarse stamp ``C_key`` of its key edge,
or for a hit corrected for walk the coarse part of its corrected time (see Time-walk
correction). Windows can overlap, and a hit in several windows appears in each of those
events.

Events leave in trigger order. An event holds the hits of its window from groups 0 to 7 in
group order, within a group in increasing key order, and hits with equal keys in increasing
channel order. Key order is the order of raw keys, so the hits of one group that are corrected
for walk can leave out of the order of their times, by less than 8 ticks. The per-event hit
limit (``HIT_LIMIT``, 0 to 2,047) keeps the first hits in that order and discards the rest;
the event is then flagged ``truncated``.

The window closes at the later of the trigger's arrival and the moment ``C`` passes the
window end. The first word of the event leaves within 1 µs of the window closing at the
rated load (2 MHz per channel, 1 MHz triggers, 100 ns window, 12.8 µs latency), unless the
serializer holds ``m_axis_tready_i`` low.

Lost triggers. The trigger FIFO holds 32 requests. A trigger that finds it full is not
dropped: it becomes part of a lost run, and every trigger of a lost run leaves as an event
with the ``lost`` flag and no hits, in its place in trigger order, with its own number. A
run records the first event number, a count, the spill number and the request flags, and the
event type and packing settings of its first trigger, which every event of the run carries.
Lost events carry spill time 0, window length 0 and a loss mask of 0, and no data flag apart
from ``ecc_error`` as Output format states and the error flags of an upset (see Errors). A
trigger joins the newest open run when its number is the next one, its spill number and its
request flags (``time_invalid``, ``resync_error``, ``no_spill``) match, and the run has not
closed, whatever its type; otherwise a new run opens. A run holds at most 65,535 triggers. A
run closes at a begin-of-spill, at a number jump, when a trigger would be its 65,536th (that
trigger opens the next run), and as soon as the FIFO has room for the run's entry with no
earlier run waiting. Later triggers then enter the FIFO behind it as usual.

Closed runs wait in a queue of four and enter the FIFO in order. The open run is not one of
them, so five runs can wait for the FIFO at once. A trigger that must open a run while the
queue holds four is dropped: it is counted (``DROPPED_EVENTS``), sets the sticky bit
``event_dropped``, and produces no event. Every later trigger that cannot join the open run
is dropped in the same way until a waiting run has entered the FIFO. This is the only way an
event can go missing. While the FIFO takes none of the runs, a stall therefore keeps every
event as long as at most four runs open behind the first. Each begin-of-spill, number jump,
change of spill number, change of request flags and full run opens one. In streaming
operation a lost short frame opens one of its own as well (see Streaming operation), so a
begin-of-spill that cuts a frame opens two.

A lost run whose FIFO entry is read with a double-bit error still leaves one event for each
of its triggers, numbered on from the event before it (see ``ecc_error`` under Output
format). Only the first of them waits for the entry to be read. The others follow without
waiting for a later trigger: when no later request has entered the trigger FIFO, the
trailer of each is sent within 8 core cycles after the trailer of the event before it, as
long as ``m_axis_tready_i`` stays high.

Expiry. A request whose window start has fallen more than 24,576 ticks (39.5 µs) behind
``C`` before its hits are read is expired: it leaves with the ``expired`` flag and with no
hits, or with the hits read before it expired. This happens only while the output stalls
or the FIFO is backed up, and it keeps every later event correct however long the stall
lasts.

Hit retention. Each group keeps its hits in a ring and frees them a bucket at a time, bucket
``b`` holding the key times ``64b`` to ``64b + 63`` modulo 2^16 (see Loss mask). At every
core edge the group's age-out bound is

``B = max(min(C - latency - 16, S_1, ..., S_n), C - 24,648)``

with ``C`` and the latency of that edge and ``S_1`` to ``S_n`` the window starts of the
requests pending in the group at that edge, taken in the time order above. An ``S_i`` more
than 24,648 ticks behind ``C`` is taken as ``C - 24,648``, also when its request has waited
longer than a turn of the counter (65,536 ticks). The latency of an edge is the active
``LATENCY``, except that after a decrease the bound keeps the earlier, larger value until the
active latency has stood unchanged for 32 core edges, to cover triggers still on their way to
the trigger FIFO. In streaming mode the start of the open
frame is one of the ``S_i`` from the begin-of-spill that opens it until the frame ends, so a
frame keeps every hit of its span whatever ``LATENCY`` holds. A request is
pending in a group from its trigger's arrival until the group has read its window. It is
still pending while ``C`` has not passed its window end plus 8 ticks (see Time-walk
correction), and while an earlier request is
pending in the group, because a group reads requests in trigger order. Lost triggers and
triggers taken while time is invalid read no hits and are never pending. A fast-domain reset
ends every pending request at once. Such a request reads no hit keyed after the reset, its
window start no longer counts in ``B``, and it leaves as Resets describes. A group frees a
bucket only when ``B`` has passed it at some earlier core edge, and it never takes a freed
bucket back. After a reset a group's ring starts at the earliest key it can still take, a few
core cycles after the reset ends, and every earlier key counts as freed, because hits keyed
there were dropped with the reset. After a fast-domain reset that key is 0, where the
restarted count begins. After a core-domain reset alone it is ``C`` at the core edge at which
the reset ends, two core cycles before ``busy_o`` falls (see Resets). When resets of both
domains overlap, it is 0 if the fast domain is still blocked at that core edge and ``C`` at
that edge otherwise. No hit is lost between the two, because the core reset disables every
channel.

``B`` is kept per group. A group that has read a request's window no longer counts its start,
even while other groups are still reading it, so a group with no hits near a window frees it
as soon as ``C`` has passed the window end and the latency allows.

A request whose trigger arrives at ``T`` is therefore complete in a group unless its window
starts before the ring's start after the last reset, or in an earlier bucket than ``B``
reached at some core edge before ``T``. Every request
pending in the group holds the ring, including those queued behind the one being read, so a
request that was held when its trigger arrived keeps every hit of its window whatever the
latency does later. Only a latency increase, or a reset, makes a window start behind
``B``. A trigger taken up to the new latency minus the old one minus 16 ticks after an
increase can open a window that reaches into buckets already freed, unless a pending
request still holds them. Such a request, and one whose window starts before the ring's
start, leaves with the ``incomplete`` flag and the hits that were still held.

In a reference model you can take as pending at ``t`` every request taken by ``t``, and
after the last fast-domain reset, whose window end plus 8 ticks, or that of an earlier
request, lies after ``t``. That is never more than a group holds, so the model may allow an
``incomplete`` flag that the block never sets, but it never asks for a hit that the block
has freed.

Streaming operation
-------------------

With ``MODE`` set to streaming in the active configuration, the block sends every hit in
consecutive time frames instead of trigger windows. Frames tile coarse time from each
begin-of-spill. With ``T`` the trigger time of the begin-of-spill and ``L`` the active
``FRAME_LENGTH`` (128 to 1,991 ticks), frame ``k`` of the spill covers
``[T + kL, T + (k + 1)L)`` modulo 2^16 and has frame number ``k`` (24 bits, wrapping). A hit
belongs to a frame as it would to a window with the frame's start and length, so every hit
whose time ``C_hit`` lies inside a spill's frames appears in exactly one frame. Because a hit
keyed at or after a begin-of-spill is never corrected to before it (see Time-walk correction),
every hit keyed from a begin-of-spill on falls into that spill's frames. Frames leave in
order, each as one event, once ``C`` has passed the frame end. The hit limit, the expiry rule
and every data flag apply to frames as they do to triggered events.

A frame ends early, and leaves with the ``short_frame`` request flag and its shortened
length, in three cases:

* A begin-of-spill at trigger time ``T'`` ends the open frame at ``T'``, and frame 0 of the
  new spill starts there. A frame that would have length 0 is not sent.
* An end-of-spill at trigger time ``T_e`` ends the open frame at ``T_e``. No frame is open
  until the next begin-of-spill, so hits between an end-of-spill and the next begin-of-spill
  are in no frame and are not sent.
* A fast-domain reset ends the open frame at once. It leaves with the ``short_frame`` and
  ``time_invalid`` flags, window length 0 and no hits.

A begin-of-spill taken while the core still holds the fast domain in reset does not make
time valid. In streaming mode it opens the spill's frames all the same, and each leaves with
the ``time_invalid`` flag and no hits. Where these frames start and end is free.

The mode, like the rest of the configuration, changes at begin-of-spill, or by
``CTRL.APPLY`` while no spill is open, in which case the first frame starts at the next
begin-of-spill. When a begin-of-spill changes the mode from streaming to triggered, the open
frame ends there as a short frame. When it changes the mode from triggered to streaming,
frame 0 starts at that begin-of-spill. Events and lost runs already queued leave before the
first frame, because requests of both kinds share the trigger FIFO in arrival order.

``MODE`` and ``FRAME_LENGTH`` never change inside a spill, because ``CTRL.APPLY`` is refused
from the second core edge after a begin-of-spill (see Requests that meet). Frame 0 of a
streaming spill therefore starts at its begin-of-spill, and every frame of the spill has the
length that the begin-of-spill made active, except for frames cut short and the frames of a
spill opened while the fast domain is held in reset, as above. A triggered spill sends no
frame.

In streaming mode a trigger message produces no event. It is counted in ``TRIGGERS`` and
``IGNORED_TRIGGERS`` and still takes part in the event-number and resync checks. A frame
that finds the trigger FIFO full joins a lost run exactly as a trigger does (see Lost
triggers), numbered with its frame number, and leaves as an empty frame with the ``lost``
flag. A lost short frame never joins a run. It opens a run of its own, which no later frame
joins, so it leaves as an empty frame with both the ``lost`` and the ``short_frame`` flag. Like
any frame that opens a run, it is dropped when the run queue is full. A dropped frame still
counts in ``FRAMES``, and in ``SHORT_FRAMES`` when it was cut short, and it counts in
``DROPPED_EVENTS`` instead of ``LOST_TRIGGERS``. A frame that a begin-of-spill cuts while the
trigger FIFO and the run queue are full therefore adds one to each of ``FRAMES``,
``SHORT_FRAMES`` and ``DROPPED_EVENTS``. ``LATENCY`` and
``WINDOW`` have no effect on frames. A frame carries the hit limit, ``PACK`` and
``PACK_TOT_BITS`` that its begin-of-spill made active.

A frame carries ``resync_error`` exactly when a trigger whose trigger time is the frame's
end would: when the last message checked with a trigger time before the frame end failed.
A frame can end between two core edges. A message taken at the core edge one tick before
the end then counts for that frame, and a message whose trigger time is the frame end,
such as the begin-of-spill or end-of-spill that cuts a short frame, counts only for later
frames. A frame ended by a fast-domain reset counts the messages checked before the core
saw the reset (see Resets for the core edges at which it does).

A frame's header word 0 carries frame flag 1, event type 0, the frame number, the spill
number of the begin-of-spill message that opened the spill, and the frame's length in
ticks (0 if lost). Header word 1 carries the request flags and the spill time of the frame
start (0 if lost). Hit words carry their time relative to the frame start.

Calibration
-----------

Calibration replaces the uncalibrated fine value ``position * 16 + 8`` with a per-channel
correction table built from a code-density histogram. Each group holds a histogram of 32
bins per channel and two banks of correction tables (32 entries of 9 bits per channel). One
bank of each group is active and is used by the lookup, the other is inactive and is written
by the bin-center engine or over APB.

Histogram. Writing a channel's bit in ``CALIB_START`` clears its histogram, takes the
current ``CALIB_HITS`` value ``N`` (12 to 20), sets the channel's ``CALIB_RUNNING`` bit and
clears its ``CALIB_DONE`` and ``CALIB_SKIPPED`` bits. Let ``T_s`` be the ``C`` of the fast
period that begins at the core edge at which the write is taken. From then on the histogram
counts the raw position of every edge that a hit of the channel carries, in order of the
hits' keys, for hits whose key is not before ``T_s``: the key edge of LEADING, TRAILING and
ORPHAN hits, and the leading then the trailing edge of PAIRED hits. Hits lost in the group
derandomizer carry no edge. Counting stops when the channel's total reaches exactly 2^N
edges.

The histogram can take one edge every other core cycle per group. A burst that exceeds this
is absorbed by a queue that holds the edges of 16 hits, and an edge that finds that queue full is skipped whatever
its position: it is counted in ``CALIB_SKIPS`` and sets the channel's ``CALIB_SKIPPED`` bit.
No edge is skipped at 2 MHz per channel. Writing ``CALIB_ABORT`` stops a channel's histogram
or center computation and clears ``CALIB_RUNNING``. A ``CALIB_START`` of a running channel
restarts it.

Bin centers. When the total reaches 2^N the engine computes, for each bin ``i``,
``center_i = floor(((2 * S_i + n_i) * 256 + 2^(N-1)) / 2^N)``, clamped to 511, where ``n_i``
is the count of bin ``i`` and ``S_i`` the sum of the counts of bins 0 to ``i - 1``. This is
the bin center in 1/16 bin, rounded half up. The engine writes the 32 centers into the
channel's entries of the inactive bank, then clears ``CALIB_RUNNING``, sets ``CALIB_DONE``
and sets the sticky bit ``calib_done``. The histogram keeps its counts until the next start.
Only the engine sets ``calib_done``. Loading entry 31 over APB sets ``CALIB_DONE`` only.

Bank swap. At every begin-of-spill, each group checks its inactive bank. The bank swaps when at
least one channel of the group has its ``CALIB_DONE`` bit set and every channel of the group
that is enabled (``CHAN_CFG.enable`` of the configuration in force before the begin-of-spill)
has it set. Otherwise the group keeps its banks. A swap is counted in ``CALIB_SWAPS``. After a
swap, a channel uses the new active bank if its ``CALIB_DONE`` bit was set at the swap, and the
uncalibrated value otherwise. Every ``CALIB_DONE`` bit of the group is cleared because the new
inactive bank holds the old tables. For a swapping begin-of-spill message taken at core edge
``n``, the bits are cleared at edge ``n + 2``, so a ``CALIB_DONE`` read whose setup phase
begins at edge ``n + 2`` or later shows them clear. A later begin-of-spill therefore keeps the
banks until a channel is done again, and one that comes while the swap is still in progress
always keeps them.

The swap applies to hits by key, so it splits them exactly: with ``T`` the trigger time of
the begin-of-spill, a hit whose key is before ``T`` uses the tables in force before the
swap, and a hit whose key is at or after ``T`` uses the new ones. The active value of
``CALIB_ENABLE`` changes in the same way, at begin-of-spill or at ``CTRL.APPLY`` with ``T``
the ``C`` at which the command is taken. Both edges of a hit use the same table.

Each copy of the configuration, at begin-of-spill or by ``CTRL.APPLY``, waits in its group
until the group's hit stream passes its ``T``. This takes at least 32 ticks. It takes longer
while an open leading edge holds the stream, for up to the orphan timeout, and while hits
keyed before ``T`` are still queued in the group, because each of them takes one or two core
cycles through the lookup, more while a table error is written back. A group holds up to
four waiting copies. Because begin-of-spill messages can come on consecutive core cycles, a
fifth copy can arrive while four wait. It is then folded into the newest waiting copy: that copy takes effect at the
fifth copy's ``T`` instead of its own, together with the fifth, so hits keyed between the two
use the configuration in force before the folded copy, its bank swap included. Every fold is
counted in ``CALIB_FOLDS``, once per group, and sets the sticky bit ``calib_fold``. The fifth
of five copies within 32 ticks therefore always folds. Copies further apart can fold as well
when the stream is held, for example five copies 276 ticks apart behind a leading edge that
stays open for a 1,023-tick orphan timeout with 30 hits queued behind it. Check
``calib_fold`` after copies that come close together. A fast-domain reset applies every
waiting copy at once.

Lookup. The fine value of an edge is the entry of its position in its channel's active table
when ``CALIB_ENABLE`` is set and the channel's active table is valid, and
``position * 16 + 8`` otherwise. A table is valid once it has been written and swapped in; a
core reset makes every table invalid. ToT is computed from the two fine values as in Edge
modes and hits, and calibrated fine values are nondecreasing in position, so it never goes
negative. A ToT that would be negative, which only a decreasing table loaded over APB or an
edge with a double-bit table error can cause, is sent as 0.

APB window. ``CALIB_ADDR`` selects a histogram bin or a table entry: bin, channel, bank and
whether the histogram (1) or the table (0) is meant; the bank field is ignored for the
histogram. Every access to ``CALIB_DATA`` reads or writes the selected word and then increments
``CALIB_ADDR`` by one over bin and channel together (bin 31 of channel ``c`` is followed by bin
0 of channel ``c + 1``, channel 127 by channel 0; bank and histogram are kept). A
``CALIB_DATA`` access has wait states until the group has answered and one more (see APB access
timing), at most 17. If no answer comes within 32 core cycles, which can happen only after an
upset, the access ends with ``pslverr``, and ``CALIB_ADDR`` is then incremented after a read
but not after a write. A read returns the table entry in bits 8:0, or the bin count in bits
20:0. A bin that has counted no edge since its channel's last ``CALIB_START``, or since a
core reset, reads 0 and counts no error. An entry of a table that is neither valid nor
complete may read any value. A write of a table entry into the inactive bank stores bits
8:0. A write of entry 31 of a channel also sets the channel's ``CALIB_DONE`` bit, so software loads a channel by writing its
32 entries in order. The write raises ``pslverr`` and changes nothing, ``CALIB_ADDR`` included,
when it targets a histogram, the active bank, or a group whose swap has not yet taken effect
for every hit (between a begin-of-spill that swaps and the moment the group's hit stream passes
``T``).

Protection. Histograms and tables are RAMs with SECDED. A single-bit error is corrected and
counted (``ECC_CORRECTED``), and a corrected table entry is written back. The write-back of
an entry that a lookup found in error takes place within eight core cycles of that lookup.
This holds for every entry found, also when one paired hit, or the trailing edge of one hit
and the leading edge of the next, finds two entries in error, because each group holds two
write-backs. To make room for them, the lookup holds the group's hit stream for one or two
cycles per entry in error, and no hit is lost or reordered. Lookups that read the entry
before its write-back correct and count it again, so an entry with one bit in error counts
at most three times in lookups. An entry that a ``CALIB_DATA`` read finds in error is
written back only when no other write-back waits, and is otherwise corrected and counted
again at its next read.

A double-bit error in a table entry is counted (``ECC_UNCORRECTABLE``), and that edge gets
the uncalibrated value. A double-bit error in a histogram bin is counted, stops the channel's
histogram without ``CALIB_DONE`` and sets ``CALIB_SKIPPED``, also when a ``CALIB_DATA`` read
finds it while the channel is running. A ``CALIB_DATA`` read counts a table error only where
the channel's table in that bank is valid or complete. Calibration reports at most one
corrected and one uncorrectable error per group per cycle and carries up to seven more, so a
sustained error rate above that is undercounted. Bank selects, table valid bits, the control
state of histograms and engine, and the state of a ``CALIB_DATA`` access in the register
block and in each group are triplicated.

Resets. A core reset clears every histogram run, ``CALIB_RUNNING``, ``CALIB_DONE``,
``CALIB_SKIPPED``, the bank selects and the table valid bits, so fine values are uncalibrated
until new tables are swapped in. A fast-domain reset stops every histogram run in progress,
as ``CALIB_ABORT`` does, because the coarse count it compares keys with restarts. It leaves
the tables, the bank selects and the ``CALIB_DONE`` bits as they are.

Time-walk correction
--------------------

A leading-edge discriminator fires later on a small pulse than on a large one, and the delay
falls as the pulse's ToT grows. Walk correction subtracts a per-channel function of the
measured ToT from the time of every PAIRED hit of a channel whose ``CHAN_CFG.walk`` bit is
set. The function is piecewise linear in 32 segments and is held in a table per channel.
LEADING, TRAILING and ORPHAN hits, and the hits of a channel without the walk bit or without
a valid table, keep their time. ToT is always sent as measured.

Correction. Let ``k`` be the active ``WALK_SHIFT`` (4 to 14) and ``tot`` the hit's ToT in fine
units, as sent in the hit word. The segment is ``s = tot >> k`` and the position in it
``f = tot mod 2^k``. A ToT beyond the last segment (``s`` of 32 or more) uses ``s = 31`` and
``f = 2^k - 1``. Entry ``s`` of the channel's table holds an offset (0 to 4,095) and a
slope (-512 to 511), which is the change of the correction over the whole segment. Both are
in fine units. The correction is

``W = min(max(offset + floor(slope * f / 2^k), 0), 4095)``

with the quotient rounded toward minus infinity, and the hit's time becomes

``t = (C_key * 512 + fine - W) mod 2^25``

where ``fine`` is the calibrated fine time of the key edge. The coarse part of the hit's time,
``C_hit``, is ``t >> 9``, and its fine part is ``t mod 512``. For example, with ``k`` = 9, a
ToT of 3,000 and entry 5 holding offset 2,900 and slope -40, ``f`` is 440 and ``W`` is
2,900 - 35 = 2,865, so a key edge at ``C_key`` = 1,000 with fine 100 gives ``C_hit`` = 994
and fine 307. A correction is always less than WALK_REACH = 8 ticks (4,096 fine units), so
``C_hit`` lies in ``C_key - 8`` to ``C_key``. A hit whose time was computed this way carries
the walk bit of its hit word, also when ``W`` is 0. For every other hit, ``t`` is
``C_key * 512 + fine`` and the walk bit is 0.

Begin-of-spill clamp. A hit keyed at or after the trigger time ``T_b`` of a begin-of-spill is
never corrected to before ``T_b``. For a hit whose ``C_key`` lies in ``[T_b, T_b + 8)``, with
``T_b`` the last begin-of-spill at or before its key, the correction is
``min(W, ((C_key - T_b) mod 2^16) * 512 + fine)``, so its time is ``T_b * 512`` or later.
Later hits cannot reach back to ``T_b``. The hits of a new spill therefore stay in it.
``CTRL.APPLY`` sets no clamp, and a begin-of-spill whose copy folds (see Calibration) sets no
clamp of its own.

Configuration. The walk bits of ``CHAN_CFG`` and ``WALK_SHIFT`` are shadow configuration.
Their active values change by key, exactly as ``CALIB_ENABLE`` does: a hit keyed before the
``T`` of a copy uses the values in force before it, and a hit keyed at or after ``T`` the new
ones. A bank swap takes effect with the copy of its begin-of-spill. A copy that folds for
calibration folds for walk correction in the same way and is counted once, in ``CALIB_FOLDS``.

Tables. Each group holds two banks of walk tables, 32 entries of 22 bits for each of its 16
channels. The active bank is used by the correction, and you load the inactive bank over APB.
``WALK_LOADED`` shows the channels whose entry 31 has been written into the inactive bank
since the group's last swap, and only these channels have a valid table once the bank is
swapped in.

Bank swap. Writing bit ``g`` of ``WALK_SWAP`` requests a swap of group ``g``, which
``WALK_STATUS`` shows. At the next begin-of-spill, every group with a request swaps its banks,
its request is cleared and the swap is counted in ``WALK_SWAPS``. A group whose previous swap
is still pending keeps its banks and its request until a later begin-of-spill. After the swap,
a channel uses the new active bank if its ``WALK_LOADED`` bit was set at the swap, and is not
corrected otherwise. Every ``WALK_LOADED`` bit of the group is cleared because the new inactive
bank holds the old tables, at edge ``n + 2`` for a swapping begin-of-spill message taken at
core edge ``n``. To keep a channel's correction across a swap, load its table again before the
swap.

The swap applies by key at the begin-of-spill's trigger time ``T``: a hit keyed before ``T``
uses the old bank and a hit keyed at or after ``T`` the new one. Each group swaps when its own
hit stream passes ``T``, which takes as long as calibration's copy (see Calibration) plus a few
core cycles, because hits keyed before ``T`` can still be on their way. Until then the swap is
pending for the group. For a begin-of-spill message taken at core edge ``n``, ``WALK_STATUS``
shows it, together with the new active bank, in a read whose setup phase begins at edge ``n +
2`` or later. From the request until the swap has taken effect, every ``WALK_DATA`` write to
the group is refused, so a bank is never rewritten while hits still read it. Load the tables
before you request the swap, and read ``WALK_STATUS`` before you load the next ones.

APB window. ``WALK_ADDR`` selects a table entry by segment, channel and bank. Every
``WALK_DATA`` access reads or writes the selected entry and then increments ``WALK_ADDR`` by
one over segment and channel together (segment 31 of channel ``c`` is followed by segment 0 of
channel ``c + 1``, channel 127 by channel 0, and the bank is kept). The access has wait states
until the group has answered and one more (see APB access timing), at most 17. If no answer
comes within 32 core cycles, which can happen only after an upset, the access ends with
``pslverr``, and ``WALK_ADDR`` is then incremented after a read but not after a write. A read
returns the offset in bits 11:0 and the slope, in two's complement, in bits 21:12. A write of
the inactive bank stores bits 21:0, and a write of entry 31 also sets the channel's
``WALK_LOADED`` bit, so you load a channel by writing its 32 entries in order. The write raises
``pslverr`` and changes nothing, ``WALK_ADDR`` included, when it targets the active bank, a
group whose swap is requested or pending, or an entry whose write-back still waits (see
Protection).

Matching on corrected time. The ring keeps the raw key and the correction of each hit, in
raw-key order, and the bucket index, age-out, loss marks, the watermark and the histograms all
work on the raw key. A hit is matched on ``C_hit`` (see Triggered operation). Because
``C_hit`` is never more than 8 ticks before ``C_key``, a group reads a window once its hit
stream has passed the window end plus 8 ticks, and it stops at the first hit whose raw key is
at or after the window end plus 8 ticks. The loss mask bit of a group covers the buckets of
``[start, end + 8)``. These rules hold whether or not any channel has the walk bit set.
Frames are matched in the same way, so they tile corrected time and every hit falls into
exactly one frame.

Protection. The tables are RAMs with SECDED. Only a hit that carries the walk bit looks up
its table entry, so an error in an entry that no such hit uses is found only by a
``WALK_DATA`` read. A single-bit error found by a lookup or by a ``WALK_DATA`` read is
corrected and counted (``ECC_CORRECTED``), and the corrected entry is written back to the
bank it was read from within eight core cycles of that read, also when that bank has become
inactive in the meantime. A write-back takes the bank's port for one core cycle ahead of the
lookups, which hold the group's hit stream for that cycle, so no hit is lost or reordered.
A lookup or ``WALK_DATA`` read that reads the entry before its write-back corrects and counts
it again. How many reads fall before the write-back depends on the timing of the hit stream,
which is not fixed, so only a bound is given: an entry with one bit in error that lookups
find counts once or twice in lookups, and once more for each ``WALK_DATA`` read that finds it
before it is written back. Every read after the write-back finds the entry correct and
counts nothing.

A double-bit error found by a lookup leaves the hit's true time unknown within 8 ticks. The
hit is dropped and counted in ``ECC_UNCORRECTABLE`` and in its channel's ``CHAN_LOSSES``, and
a loss mark takes its place at its raw key. The dropped hit does not count in ``CHAN_HITS``.
Every window that could hold the hit covers that key's bucket in its loss mask span, so each
of these events carries the group's loss mask bit. A ``WALK_DATA`` read that finds a
double-bit error counts it and returns the data bits as stored. Such an entry is never
written back, so every hit that looks it up and every ``WALK_DATA`` read of it counts once
in ``ECC_UNCORRECTABLE`` until the entry is written. A ``WALK_DATA`` read counts an
error only where the channel's table in that bank is valid or loaded. The walk correction
reports at most one corrected and one uncorrectable error per group per cycle and carries up
to seven more. Bank selects, valid and loaded bits, swap requests, pending swaps and the state
of a ``WALK_DATA`` access are triplicated. A swap is pending while the settled bank differs
from the active one. Calibration sends the settled bank with every beat of the hit stream,
and it is held in triplicated registers at every stage up to the walk tables, so a single
upset can neither end a pending swap early nor let a ``WALK_DATA`` write reach a bank that
hits still read. The walk selection that each hit carries (its walk bit, bank, shift and
begin-of-spill clamp) is held in one copy, as the hit's own fields are, so an upset of it
changes the correction of that hit only and is not flagged (see Upsets).

Resets. A core reset clears the swap requests, the pending swaps, the ``WALK_LOADED`` bits,
the bank selects and the valid bits, and returns ``WALK_SHIFT`` and the walk bits of
``CHAN_CFG`` to their reset values, so no hit is corrected until a table has been loaded and
swapped in. A fast-domain reset applies every waiting copy at once, which ends a pending swap,
and ends the clamp of the last begin-of-spill. It leaves the tables, the bank selects, the
requests and the ``WALK_LOADED`` bits as they are.

Output format
-------------

Every event is a sequence of 64-bit words: two header words, the hit words, and a trailer.
Bits 63:60 of every word hold a tag. An event whose request was made with ``PACK`` set
carries its hits as packed words instead of hit words (see Packed hit format).

Header word 0 (tag ``0xA``):

======= ============ ===========================================================
Bits    Field        Meaning
======= ============ ===========================================================
63:60   tag          ``0xA``
59      frame        0 for a triggered event, 1 for a frame (see ``ecc_error`` for unreadable requests)
58:54   type         event type of the trigger (0 for a frame, see Lost triggers for a lost event)
53:30   number       event number of the trigger, or frame number
29:14   spill        spill number of the trigger message
13:11   reserved     0
10:0    window       window or frame length in ticks (0 if lost)
======= ============ ===========================================================

Header word 1 (tag ``0xB``):

======= ============ ===========================================================
Bits    Field        Meaning
======= ============ ===========================================================
63:60   tag          ``0xB``
59:52   flags        request flags, below
51      packed       1 when the hits leave as packed words
50:46   ToT bits     ``PACK_TOT_BITS`` of a packed event, 0 when not packed
45:32   reserved     0
31:0    spill time   spill time of the trigger or frame start, in ticks (0 if lost)
======= ============ ===========================================================

Request flags (header word 1, bits 59:52, bit 0 at 52): 0 ``lost``, 1 ``number_jump``,
2 ``time_invalid``, 3 ``resync_error``, 4 ``no_spill`` (no begin-of-spill since the core
reset), 5 ``short_frame`` (a frame ended early, also when it is lost, see Streaming
operation), 6 and 7 reserved (0).

Hit word (tag ``0x0``):

======= ============ ===========================================================
Bits    Field        Meaning
======= ============ ===========================================================
63:60   tag          ``0x0``
59:53   channel      channel number, 0 to 127
52:51   kind         0 LEADING, 1 TRAILING, 2 PAIRED, 3 ORPHAN
50      walk         1 when the time is corrected for walk
49:39   reserved     0
38:28   time ticks   ``(C_hit - window start) mod 2^16``, 0 to window - 1
27:19   time fine    fine part of the hit's time, 1/16 bin
18:0    ToT          time-over-threshold in 1/16 bin (PAIRED only, else 0)
======= ============ ===========================================================

Bits 38:19 together are the hit's time relative to the window start in fine units.

Trailer (tag ``0xE``):

======= ============ ===========================================================
Bits    Field        Meaning
======= ============ ===========================================================
63:60   tag          ``0xE``
59:48   word count   words of the event, both headers and the trailer included
47:40   loss mask    bit ``g``: a hit of group ``g`` near the window was lost
39:32   flags        data flags, below
31:0    CRC          CRC-32 of the event
======= ============ ===========================================================

Data flags (trailer bits 39:32, bit 0 at 32): 0 ``truncated``, 1 ``incomplete``,
2 ``expired``, 3 ``ecc_error``, 4 ``status_mismatch``, 5 ``fragment_error``, 6 and 7
reserved (0).

The CRC is the IEEE CRC-32 (polynomial 0x04C11DB7, reflected input and output, initial value
0xFFFFFFFF, final XOR 0xFFFFFFFF, the same as zlib's ``crc32``) over every word of the
event in order, header word 0 first, with the trailer's CRC field taken as zero. Each word
enters as eight bytes, least significant byte first.

Loss mask. The level-1 buffer marks losses per bucket of 64 ticks, bucket ``b`` holding the
key times ``64b`` to ``64b + 63``, by raw key. A hit is lost when its channel's queue is full
in the group derandomizer, when its edges are lost at a full capture hand-off queue (see
Resets), when the ring is full, or when its walk table entry has a double-bit error. Bit ``g``
of the loss mask is set when a hit of group ``g`` keyed in ``[start, end + 8)`` was lost, with
``end`` the window end, and it can also be set by a loss elsewhere in the buckets that this
range touches. The 8 ticks cover hits keyed after
the window end whose corrected time lies inside it (see Time-walk correction). The hits of a
group whose loss bit is clear are complete. Each channel's derandomizer queue holds 8 entries,
hits and loss marks together, and takes one write per core cycle, a hit or a loss mark.
While a loss mark waits for that write, a hit of the channel is lost as well, also when the
queue has room, so a channel with a hit in every core cycle loses its hits until a cycle
without one. Each such hit counts as a queue loss.

Data flags in detail:

* ``truncated``: the window held more hits than the hit limit.
* ``incomplete``: the window starts before the ring's start in some group after a reset, or
  in an earlier bucket than the age-out bound of some group reached before the trigger
  arrived (see Hit retention), which follows a latency increase or a reset, or the request
  was pending across a fast-domain reset. The flag is set when this
  holds in any group, also in one that holds no hit of the window. Hits may be missing; every
  hit present is correct.
* ``expired``: see Expiry above. Hits may be missing; every hit present is correct.
* ``ecc_error``: an uncorrectable RAM error touched this event, either a hit of the window
  or the request itself. A hit whose ring entry had a double-bit error is dropped. A hit
  dropped for a double-bit walk table error sets the loss mask bit instead. None of
  the fields of a request read with a double-bit error is used. Let ``P`` be the number of
  the event sent before it and ``n`` the number of triggers or frames that the request
  stands for (1 for a single trigger or frame, the run's count for a lost run). The request
  leaves as the ``n`` events ``P + 1`` to ``P + n`` (modulo 2^24), each with no hits, the
  ``lost`` flag, window length and spill time 0, and the frame bit, type, spill number and
  request flags ``time_invalid``, ``resync_error``, ``no_spill`` and ``short_frame`` of
  event ``P``. When ``P`` was a frame, for example short frame 412 sent before a
  begin-of-spill that switched to triggered operation, an unreadable first trigger of the
  new spill therefore leaves as event 413 with frame bit 1, type 0, the old spill number
  and the ``lost`` and ``short_frame`` flags. All of them
  carry ``ecc_error``, and all but the first carry no other data flag. They all leave
  before the next request, whatever its number, and without waiting for it (see Lost
  triggers). When several requests in a row are read with double-bit errors, their events
  are numbered on in the same way as one row from ``P + 1``. The events owed after the first
  of each request are counted modulo 2^17, so a row of ``r`` requests that stand for ``E``
  events together leaves ``r + ((E - r) mod 131,072)`` events. A run stands for at most
  65,535 events and owes at most 65,534, so one or two unreadable requests in a row owe at
  most 131,068 and leave every one of their events, in order and with consecutive numbers.
  Events go missing only from a row of three or more. Three consecutive unreadable full runs
  owe 196,602 and leave 131,072 events fewer, and two full runs followed by an unreadable run
  of 5 triggers or more already leave 131,072 fewer. If no event has left since the core reset, the request leaves as a
  single event with its header fields as read, so its number, type and spill number may be
  wrong, and the other events it stands for are missing.
* ``status_mismatch`` and ``fragment_error``: internal bookkeeping between the matching
  engines and the event builder disagreed (an upset or an uncorrectable error). Hits of the
  affected group may be missing from this event; other events are unaffected.

Packed hit format
-----------------

Packing is lossless compression of the hit words. With ``PACK`` set in the configuration that
a request is made with, each hit of its event becomes a record of 19 to 51 bits, and the
records are packed into words of tag ``0x1`` that hold 60 payload bits each. Every field of
the hit word can be rebuilt exactly from the record and the event's headers. Headers and
trailer keep their format. The trailer's word count and CRC cover the words as sent, and the
hit limit still counts hits. An event whose request was made with ``PACK`` clear is sent
exactly as without packing.

The time field of a record is ``W = 9 + b`` bits wide, where ``b`` is the number of bits of
``window - 1`` (0 for a one-tick window) and the window is the length in header word 0. A
100-tick window has ``b = 7`` and ``W = 16``, a 62-tick window ``W = 15``. ``P`` is the
``PACK_TOT_BITS`` value in header word 1. Record bits, bit 0 first:

========================= ============ ==========================================================
Bits                      Field        Meaning
========================= ============ ==========================================================
0                         start        1
7:1                       channel      channel number
9:8                       kind         as in the hit word
9 + W : 10                time         time ticks x 512 + time fine, as in the hit word
10 + W                    walk         walk mark (PAIRED only)
11 + W                    ToT select   0: short ToT of ``P`` bits, 1: full ToT of 19 bits
                                       (PAIRED only)
11 + W + S : 12 + W       ToT          ``S = P`` or 19 (PAIRED only)
========================= ============ ==========================================================

A LEADING, TRAILING or ORPHAN record ends after the time, and its hit word has walk and ToT
0. A PAIRED record takes the short field exactly when its ToT is below ``2^P``. Records follow
each other without gaps in the event's hit order. Record bit ``i`` of the event's stream is
payload bit ``i mod 60`` of its packed word ``i / 60``, so a record can cross into the next
word. The bits after the last record are 0 up to the end of its word, and an event without
hits has no packed word. The largest record is 51 bits, so packing never takes more words than
hit words. At rated load (62-tick window, ``PACK_TOT_BITS`` 12) a PAIRED record is 39 bits.

To decode an event, take ``W`` from header word 0 and ``P`` from header word 1 and join the
payloads of its packed words into one bit stream, bit 0 first. Read a record wherever the next
bit is 1. Read its channel, kind and time, and for a PAIRED record its walk mark, selector and
ToT. Stop at a 0 bit or at the end of the stream.

Example. A 62-tick window (``W = 15``) with ``PACK_TOT_BITS`` 12 holds two hits. The first is
channel 5, PAIRED, time ticks 3, time fine 100, no walk mark, ToT 2,500, and its record is
the 39 bits ``0x4E2019920B`` (start 1, channel 5 in bits 7:1, kind 2 in bits 9:8, time 1,636
in bits 24:10, walk and selector 0, ToT in bits 38:27). The second is channel 70, LEADING,
time ticks 61, time fine 511, and its record is the 25 bits ``0x1EFFC8D``, which start at
stream bit 39. The event leaves as header word 0, header word 1 with bit 51 set and 12 in
bits 50:46, the packed words ``0x17FE46CE2019920B`` and ``0x100000000000000F``, and the
trailer with word count 5. A decoder reading the second word finds the record's last four
bits in payload bits 3:0 and a 0 at bit 4, where it stops.

Every kind of event follows its request. Triggered events, frames, short frames, truncated
and expired events are packed when their request was, and the header bits then show it also
when no hit is left. A lost run carries the settings of its first trigger. The events of a
request read with a double-bit error take the packing bits of event ``P`` like its frame bit
(see ``ecc_error``), or the bits as read when no event has left since the core reset, and
carry no hits.

AXI4-Stream
-----------

``m_axis_tvalid_o`` and ``m_axis_tdata_o`` are held until ``m_axis_tready_i`` is high.
``m_axis_tlast_o`` is high on the trailer of each event. The sink can hold ready low for
any time. While it does, the readout FIFO (256 words), the matching engines' fragment
FIFOs and the trigger FIFO fill, ``busy_o`` rises, further triggers become lost runs, and
requests expire, each flagged. No data is corrupted by a stall.

``busy_o`` is asserted when the trigger FIFO's fill, any fragment FIFO's fill or the readout
FIFO's fill rises above its high threshold, and released when every fill is at or below its
low threshold (registers ``BUSY_TRIGGER``, ``BUSY_FRAGMENT``, ``BUSY_READOUT``). It follows the
fills within three core cycles. When a trigger brings the trigger FIFO's fill above its high
threshold, ``busy_o`` rises by the fifth core edge after the edge that takes the trigger. The
readout FIFO's fill counts the words written into it that the sink has not yet taken, the
word shown on ``m_axis_tdata_o`` included. ``busy_o`` is also high during a core reset and
for two cycles after it.

Registers
---------

APB4, 32-bit data, byte addresses, every register 32 bits wide and word aligned. Every
transfer has wait states (see APB access timing). ``pprot_i`` is ignored. A write honours
``pstrb_i``: a byte lane whose strobe is low keeps its value, and the checks below apply to
the merged value. ``pslverr_o`` is raised, and nothing changes, on an unmapped address, on an
address that is not word aligned, on a write to a read-only register, on a write of a value
outside the range given below, and on a ``CTRL.APPLY`` while a spill is open, from the second
core edge after its begin-of-spill (see Requests that meet). Reserved bits read as 0 and
ignore writes. A range applies to its field, and the check ignores reserved bits as well.

APB access timing
~~~~~~~~~~~~~~~~~

``prdata_o``, ``pslverr_o`` and ``pready_o`` are driven from flops. A direct access (any
address other than ``CALIB_DATA`` and ``WALK_DATA``) has exactly one wait state, so its access
phase lasts two core cycles. In the first cycle the address is decoded and the access is
checked, and a write that is not refused takes effect at the core edge that ends that cycle.
The access is taken at that edge, and every "taken at core edge ``n``" in Requests that meet
counts from it. The response is loaded at the same edge and shown in the second cycle, at
whose end the transfer completes. A read returns the value the register held in the cycle of
the setup phase.

The refusal of ``CTRL.APPLY`` is decided in the first access-phase cycle from the spill state
at that cycle, so an APPLY is carried out or refused at the edge at which it is taken. The
other errors are decided from the address, strobes and data of the setup phase.

A ``CALIB_DATA`` or ``WALK_DATA`` access keeps the wait states that the group needs and has one
more, in which its answer is shown from the same flops. ``pready_o`` is low outside the
access phase and during a core reset, and ``pslverr_o`` is high only together with
``pready_o``. The host must hold ``paddr_i``, ``pwrite_i``, ``pwdata_i`` and ``pstrb_i``
stable through the wait states.

Configuration has a shadow copy, which software writes, and an active copy, which the
units use. The shadow is copied to the active copy at every begin-of-spill, or at once by
``CTRL.APPLY`` while no spill is open. A trigger carries the window, hit limit, ``PACK`` and
``PACK_TOT_BITS`` in force when it is taken, so events pending at a begin-of-spill finish
unchanged. The active copy
of each configuration register reads at its address plus 0x100.

=========== ================== ====== ============== ==========================================
Address     Name               Access Reset          Fields
=========== ================== ====== ============== ==========================================
0x000       ID                 RO     0x52544443     identifier
0x004       VERSION            RO     0x00010000     version
0x008       CTRL               W1     0              0 APPLY, 1 CLEAR_COUNTERS; reads 0
0x00C       STATUS             RO     see below      0 spill_open, 1 time_valid, 2 busy,
                                                     3 shadow_pending, 4 irq, 5 streaming
0x010       STICKY             W1C    0              sticky error bits, below
0x014       IRQ_MASK           RW     0              one enable per sticky bit
0x018       RATE_GATE          RW     311,040        rate gate in core cycles (1 ms), >= 1
0x020       LATENCY            RW     7,963          13:0 latency in ticks, 16 to 15,926
0x024       WINDOW             RW     62             10:0 window in ticks, 1 to 1,991
0x028       HIT_LIMIT          RW     2,047          10:0 hits per event, 0 to 2,047
0x02C       ORPHAN_TIMEOUT     RW     249            9:0 ticks, 1 to 1,023
0x030       RESYNC_OFFSET      RW     0              15:0 reference ticks
0x034       BUSY_TRIGGER       RW     24 / 8         25:16 high, 9:0 low; low <= high <= 32
0x038       BUSY_FRAGMENT      RW     48 / 16        25:16 high, 9:0 low; low <= high <= 64
0x03C       BUSY_READOUT       RW     192 / 64       25:16 high, 9:0 low; low <= high <= 256
0x040       MODE               RW     0              0 streaming (1) or triggered (0)
0x044       FRAME_LENGTH       RW     128            10:0 frame length in ticks, 128 to 1,991
0x048       CALIB_ENABLE       RW     0              0 use the correction tables
0x04C       CALIB_HITS         RW     16             4:0 N, 2^N edges per histogram, 12 to 20
0x050+4k    CALIB_START[k]     W1     0              bit i starts channel 32k + i; reads 0
0x060+4k    CALIB_ABORT[k]     W1     0              bit i aborts channel 32k + i; reads 0
0x070+4k    CALIB_RUNNING[k]   RO     0              bit i: channel 32k + i is running
0x080+4k    CALIB_DONE[k]      RO     0              bit i: channel 32k + i complete in the
                                                     inactive bank
0x090+4k    CALIB_SKIPPED[k]   RO     0              bit i: channel 32k + i skipped an edge
0x0A0       CALIB_BANK         RO     0              7:0 active bank, 15:8 swap in progress,
                                                     23:16 active tables valid, per group
0x0A4       CALIB_ADDR         RW     0              4:0 bin, 11:5 channel, 12 bank,
                                                     13 histogram
0x0A8       CALIB_DATA         RW                    window word, see Calibration
0x0AC       WALK_SHIFT         RW     9              3:0 segment shift k, 4 to 14
0x0B0       WALK_SWAP          W1     0              bit g requests a swap of group g;
                                                     reads 0
0x0B4       WALK_STATUS        RO     0              7:0 swap requested, 15:8 swap pending,
                                                     23:16 active bank, 31:24 active tables
                                                     valid, per group
0x0B8       WALK_ADDR          RW     0              4:0 segment, 11:5 channel, 12 bank
0x0BC       WALK_DATA          RW                    window word, see Time-walk correction
0x0C0+4k    WALK_LOADED[k]     RO     0              bit i: channel 32k + i loaded in the
                                                     inactive bank
0x0D0       PACK               RW     0              0 send hits as packed words
0x0D4       PACK_TOT_BITS      RW     12             4:0 short ToT field in bits, 8 to 18
0x120-0x148 ACTIVE copies      RO                    active values of 0x020 to 0x048
0x1AC       WALK_SHIFT active  RO                    active value of WALK_SHIFT
0x1D0-0x1D4 PACK active        RO                    active values of PACK and PACK_TOT_BITS
0x200+4n    counter n          RO     0              32-bit, saturating, below
0x400+4c    CHAN_CFG[c]        RW     0x00000014     0 enable, 2:1 mode, 8:3 dead time,
                                                     15:9 glitch width, 16 walk
0x600+4c    CHAN_HITS[c]       RO     0              hits of channel c in the last full gate
0x800+4c    CHAN_LOSSES[c]     RO     0              hits of channel c lost, saturating
0xA00+4c    CHAN_CFG active    RO                    active value of CHAN_CFG[c]
=========== ================== ====== ============== ==========================================

``CHAN_CFG`` fields: ``enable`` (reset 0); ``mode`` 0 LEADING, 1 TRAILING, 2 PAIRED (reset),
3 OFF; ``dead time`` 2 to 63 ticks (reset 2); ``glitch width`` 0 to 64 bins (reset 0);
``walk`` (reset 0) turns on walk correction of the channel's PAIRED hits.
``MODE``, ``FRAME_LENGTH``, ``CALIB_ENABLE``, ``WALK_SHIFT``, ``PACK`` and ``PACK_TOT_BITS``
are shadow configuration like ``LATENCY``. ``CALIB_HITS`` takes effect at the next ``CALIB_START``. Bit ``g`` of
``CALIB_BANK``'s 23:16 field is set while group ``g`` has an active bank holding at least one
valid table, and bit ``g`` of ``WALK_STATUS``'s 31:24 field likewise for its walk tables.
``CTRL.CLEAR_COUNTERS`` clears the counters and ``CHAN_LOSSES``. A write of ``RATE_GATE``
restarts the gate. ``shadow_pending`` is set by any write of shadow configuration and cleared when the shadow is
copied to the active set. ``time_valid`` is low after a reset of either domain until the
next begin-of-spill.

Counters (index ``n``; counters are cleared by ``CTRL.CLEAR_COUNTERS``):

=== ===================== ====================================================================
n   Name                  Counts
=== ===================== ====================================================================
0   TRIGGERS              well-formed trigger messages
1   MALFORMED             messages with a malformed kind
2   NUMBER_JUMPS          triggers flagged ``number_jump``
3   RESYNC_ERRORS         messages that failed the resync check
4   LOST_TRIGGERS         triggers and frames that became part of a lost run
5   DROPPED_EVENTS        triggers and frames dropped because the run queue was full
6   EXPIRED               requests that expired
7   GLITCHES              pulses dropped by the glitch filter
8   DEAD_TIME_DROPS       pulses dropped by dead time
9   UNPAIRED_TRAILING     falling edges dropped in paired mode
10  ORPHANS               orphan hits
11  QUEUE_LOSSES          hits lost at a full derandomizer or capture hand-off queue
12  RING_LOSSES           hits lost at a full ring
13  ECC_CORRECTED         single-bit errors corrected in any RAM
14  ECC_UNCORRECTABLE     double-bit errors detected in any RAM
15  TMR_DISAGREE          cycles in which any triplicated register disagreed
16  EVENTS                events completed by the event builder
17  TRUNCATED             events flagged ``truncated``
18  STATUS_ERRORS         events flagged ``status_mismatch`` or ``fragment_error``
19  FRAMES                frames ended, short, lost and dropped frames included
20  SHORT_FRAMES          frames cut short, dropped ones included
21  IGNORED_TRIGGERS      trigger messages taken in streaming mode
22  CALIB_SKIPS           edges skipped by a histogram
23  CALIB_SWAPS           bank swaps, one per group that swaps
24  DECODE_REPAIRS        snapshots that repaired the tracked level (rule 1 of the decode)
25  CALIB_FOLDS           calibration configuration copies folded, one per group that folds
26  WALK_SWAPS            walk bank swaps, one per group that swaps
=== ===================== ====================================================================

Sticky bits (``STICKY`` and ``IRQ_MASK``): 0 ``malformed``, 1 ``number_jump``,
2 ``resync_error``, 3 ``trigger_lost``, 4 ``event_dropped``, 5 ``hit_lost``,
6 ``ecc_corrected``, 7 ``ecc_uncorrectable``, 8 ``tmr_disagree``, 9 ``expired``,
10 ``truncated``, 11 ``time_invalid``, 12 ``status_error``, 13 ``calib_done``,
14 ``decode_repair``, 15 ``calib_fold``. Each is set by the event that increments the counter
of the same name (``hit_lost`` by queue and ring losses and walk table drops,
``time_invalid`` by a fast-domain reset, ``calib_done`` when a channel's centers are
written). ``irq_o`` is high while any sticky bit is set whose mask bit is set, one core cycle
after the sticky bit. A fast-domain reset sets ``time_invalid`` in every core cycle outside
a core reset in which the core blocks the fast domain (see Resets). A clear in such a cycle
has no effect, and a power-up that releases both resets together leaves the bit set.

The glitch, dead-time and repair counters take at most one count per channel per core cycle
and carry up to seven more, so a sustained storm of more than one dropped pulse or repair per
channel per core cycle is undercounted. A run of edges lost at a capture hand-off queue counts
as one loss in ``QUEUE_LOSSES`` and ``CHAN_LOSSES``, or as the number of the channel's hits
in the core cycle that reports it if that is more (see Resets). ``ECC_CORRECTED`` counts every
read that finds a single-bit error before the entry is written back, so the count of one
error in a calibration or walk table is bounded rather than fixed (see Protection under
Calibration and Time-walk correction). All other counters are exact.

Per-channel monitors. ``CHAN_HITS[c]`` holds the number of hits of channel ``c`` that entered
the level-1 buffer stage during the last complete gate of ``RATE_GATE`` core cycles.
``CHAN_LOSSES[c]`` counts the channel's hits lost at a full queue or a full ring, or dropped
for a double-bit walk table error.

Requests that meet
------------------

* A sticky bit set by hardware in the cycle in which software clears it stays set.
* ``CTRL.CLEAR_COUNTERS`` taken at core edge ``n`` clears every counter at that edge and
  also drops the increments still on their way, so an increment that would have shown in a
  counter at edge ``n + 1`` or ``n + 2`` is lost, and one that shows at ``n + 3`` or later
  counts.
* A begin-of-spill message taken at core edge ``n`` copies the shadow configuration to the
  active one at edge ``n + 1``. A shadow write taken at that same edge takes effect at the
  next copy, because the copy uses the shadow value before the write, and
  ``shadow_pending`` stays set. A write taken at an earlier edge is in the copy.
* ``CTRL.APPLY`` and a begin-of-spill message taken at core edge ``n``: an APPLY taken at
  edge ``n`` or earlier is carried out before the spill opens, one taken at edge ``n + 1``
  is carried out together with the begin-of-spill's copy and has the same effect, and one
  taken at edge ``n + 2`` or later is refused with ``pslverr`` while the spill is open. A
  shadow write that meets the copy at ``n + 1`` therefore stays pending until the next
  begin-of-spill.
* ``CTRL.APPLY`` and an end-of-spill message taken at core edge ``n``: an APPLY taken at
  edges ``n + 1`` to ``n + 3`` is still refused, and one taken at ``n + 4`` or later is
  carried out.
* A trigger and a begin-of-spill never meet, because a message has one kind. A trigger on
  the core cycle right after a begin-of-spill uses the new active configuration.
* ``CTRL.APPLY`` taken at core edge ``n``, the edge that ends the first cycle of its access
  phase, and a trigger: the APPLY is carried out at edge ``n``, so a trigger taken at edge
  ``n`` or later gets the new active configuration (latency, window, hit limit, ``PACK`` and
  ``PACK_TOT_BITS``), and one taken at edge ``n - 1`` or earlier gets the old one. The
  completion of the access one edge later makes no difference. A refused APPLY changes
  nothing, so every trigger keeps the configuration in force.
* A change of ``PACK`` or ``PACK_TOT_BITS`` at a begin-of-spill with events pending: each event
  is packed with the settings of its own request, which header word 1 shows, so events made
  before the copy leave with the old settings and later ones with the new, in order, however
  long the output is held.
* A trigger taken just before a latency decrease reaches the trigger FIFO after the
  decrease is active. Its window is kept all the same, because it is pending from its
  arrival (see Hit retention).
* A trigger taken after a latency increase can open a window that starts before windows
  already queued. Every queued window holds the ring, not only the oldest request's.
* A trigger that arrives in the cycle in which a FIFO entry is freed may enter or become
  lost; either way it leaves as an event with its own number, flagged if lost. The order is
  free.
* Hits on several channels with the same key leave in channel order.
* A ring write and a matching read in the same cycle: the write goes first and the read
  waits one cycle. Two matching engines never share a ring.
* A frame end and a trigger never meet in one request, because triggers make no request in
  streaming mode. A frame whose end is the trigger time of a begin-of-spill or end-of-spill is a whole
  frame, and that message ends no frame. A frame that ends one tick later is cut one tick
  short.
* The bin-center engine and an APB write of the same table entry: the engine's write goes
  first and the APB access waits, so the APB value remains. Software must not load a channel
  that is running.
* A channel whose last center falls in the cycle of a begin-of-spill is not part of that
  swap. If the group keeps its banks, the center is written and the channel's ``CALIB_DONE``
  bit stays set for the next swap. If the group swaps, nothing is written in that cycle, and
  the computation restarts from bin 0 into the new inactive bank once the swap has taken
  effect for every hit. Any other center computation in progress when a swap takes effect
  restarts in the same way.
* ``CALIB_START`` in the cycle of a begin-of-spill: the start is taken first, so the
  channel's ``CALIB_DONE`` bit is clear for that swap.
* The write-back of a corrected table entry and another use of the same bank: a lookup
  under way and the bin-center engine go first, then the write-back, then a ``CALIB_DATA``
  access. The write-back holds new lookups until it is done. A write of the same entry by
  the engine or over ``CALIB_DATA`` that comes before the write-back, or in its cycle, cancels
  it, so the newer value stays. This covers an entry that the last lookup before a swap found
  in error and that is written in the first cycles after the swap takes effect.
* Two begin-of-spill messages close together with every channel done: the first swaps and
  clears ``CALIB_DONE`` at once, so the second keeps the banks and hits keyed after it use
  the new tables. ``CALIB_SWAPS`` goes up by one.
* A ``WALK_DATA`` write and a bank swap never meet, because writes to a group are refused
  from its ``WALK_SWAP`` request until the swap has taken effect. A write that ends before the
  request goes into the bank that becomes active.
* A ``WALK_SWAP`` write taken at the core edge of a begin-of-spill message requests a swap at
  a later begin-of-spill, because the begin-of-spill takes the requests from before the write,
  as it takes the shadow configuration. A request set at an earlier edge is taken. A
  ``WALK_SWAP`` write to a group whose request is set changes nothing.
* Walk lookups, write-backs and a ``WALK_DATA`` access of the same bank: the write-backs go
  first, then the lookups, and the access holds new lookups for one core cycle. No hit is lost
  or reordered, and the access has at most 17 wait states.
* The write-back of a corrected walk entry and a ``WALK_DATA`` write of the same entry: the
  write is refused while the write-back waits, and you can repeat it. This can happen to an
  entry that one of the last lookups before a swap found in error, in the first cycles after
  the swap takes effect.
* A walk bank swap and the lookups never meet, because the swap applies by key at ``T``.
  A begin-of-spill that comes while a group's swap is still pending keeps that group's banks,
  and a request made in between waits for a later begin-of-spill.

Errors
------

.. list-table::
   :header-rows: 1

   * - Case
     - Event flag
     - Counter
     - Sticky bit
   * - malformed message kind
     - none
     - MALFORMED
     - malformed
   * - event-number jump
     - ``number_jump``
     - NUMBER_JUMPS
     - number_jump
   * - resync check failed
     - ``resync_error`` on later triggers
     - RESYNC_ERRORS
     - resync_error
   * - trigger FIFO full
     - ``lost``
     - LOST_TRIGGERS
     - trigger_lost
   * - run queue full
     - event missing
     - DROPPED_EVENTS
     - event_dropped
   * - glitch
     - none
     - GLITCHES
     - none
   * - dead time
     - none
     - DEAD_TIME_DROPS
     - none
   * - unpaired trailing edge
     - none
     - UNPAIRED_TRAILING
     - none
   * - level repaired after a doubtful tap 31
     - none (edge at position 0 of the next snapshot)
     - DECODE_REPAIRS
     - decode_repair
   * - orphan
     - hit kind ORPHAN
     - ORPHANS
     - none
   * - derandomizer queue full
     - loss mask bit
     - QUEUE_LOSSES
     - hit_lost
   * - ring full
     - loss mask bit
     - RING_LOSSES
     - hit_lost
   * - single-bit RAM error
     - none (corrected)
     - ECC_CORRECTED
     - ecc_corrected
   * - double-bit ring error
     - ``ecc_error``
     - ECC_UNCORRECTABLE
     - ecc_uncorrectable
   * - double-bit trigger FIFO error
     - ``ecc_error`` and ``lost``, one event for each trigger or frame of the entry (see
       Lost triggers)
     - ECC_UNCORRECTABLE
     - ecc_uncorrectable
   * - double-bit status FIFO error
     - ``fragment_error``
     - ECC_UNCORRECTABLE
     - ecc_uncorrectable
   * - double-bit readout FIFO error
     - none (word sent as read)
     - ECC_UNCORRECTABLE
     - ecc_uncorrectable
   * - triplicated register upset
     - none (corrected)
     - TMR_DISAGREE
     - tmr_disagree
   * - request expired
     - ``expired``
     - EXPIRED
     - expired
   * - hit limit reached
     - ``truncated``
     - TRUNCATED
     - truncated
   * - window starts behind the age-out bound reached before the trigger arrived
     - ``incomplete``
     - none
     - none
   * - internal bookkeeping error
     - ``status_mismatch`` or ``fragment_error``
     - STATUS_ERRORS
     - status_error
   * - fast-domain reset
     - ``time_invalid`` until begin-of-spill
     - none
     - time_invalid
   * - trigger in streaming mode
     - no event
     - IGNORED_TRIGGERS
     - none
   * - frame ended early
     - ``short_frame``, lost or not
     - SHORT_FRAMES
     - none
   * - histogram queue full
     - none (edge not counted)
     - CALIB_SKIPS
     - none
   * - double-bit calibration table error
     - none (uncalibrated value)
     - ECC_UNCORRECTABLE
     - ecc_uncorrectable
   * - double-bit histogram error
     - none (histogram stopped)
     - ECC_UNCORRECTABLE
     - ecc_uncorrectable
   * - double-bit walk table error
     - loss mask bit (hit dropped)
     - ECC_UNCORRECTABLE and CHAN_LOSSES
     - ecc_uncorrectable and hit_lost
   * - calibration configuration copy folded
     - none (hits keyed between the two copies use the older configuration)
     - CALIB_FOLDS
     - calib_fold

Upsets. Configuration, state machines, the pointers and counts that sequence events or
address a ring or FIFO, the time counters, each channel's decode state and dead-time
reference, and the sweeps' marks are triplicated and voted at every clock edge, so a single
upset in one of them is corrected at the next edge and counted in ``TMR_DISAGREE``. RAMs, the
fragment and status FIFOs and the readout FIFO carry SECDED. Two upsets of one triplicated
register between two clock edges are outside this protection. So are upsets of registers
held in one copy: pipeline and data registers, the trigger FIFO's head registers and the
request fields held outside its RAM, and the values of the counters. Such an upset can change
a hit, a request or a count without a flag. The walk selection carried with a hit belongs to
its data. An upset of it can give that hit a wrong correction or none, or read its entry from
the other bank, but it cannot change another hit, a pending swap or the contents of a table.

Resets
------

Each domain has its own asynchronous active-low reset. Assertion reaches the logic within
a few cycles of its own clock, after the other domain has stopped taking signals from it,
and release is synchronous, a few cycles after the pin rises. Both clocks must run during a
reset. No port accepts a transfer while the logic behind it is in reset: ``pready_o`` and
``m_axis_tvalid_o`` are low during a core reset, ``timing_valid_i`` is ignored during a core
reset, and ``tap_valid_i`` is ignored during a fast reset.

A core reset ends at a core edge. The core domain takes APB transfers and timing messages
from the next core edge on, and ``busy_o`` falls at the edge after that, two core cycles after
the reset ends. Because ``pready_o`` is low outside the access phase, it does not show the end
of a reset. You see it by ``busy_o`` instead, and you hold timing messages until then. From
then on a timing message is taken at every core edge, also in the wait states of an APB
access. An APB access that is presented during a core reset waits with ``pready_o`` low. A
direct access is then taken at the first core edge after the reset ends and completes at the
next, and a ``CALIB_DATA`` or ``WALK_DATA`` access asks its group at the edge at which the
reset ends and has its usual wait states. Likewise the fast domain takes snapshots again
from the first fast cycle in which ``coarse_tag_o`` advances after a fast reset; ``C`` is 0 in
the period before that advance. A snapshot brought during a fast reset or keyed before the
first advance of the count is not taken and changes no state of its channel (edges, counts,
tracked level, doubt bit or dead time). The core domain stops blocking the fast domain a few core
cycles after that advance, at most 16. A begin-of-spill taken before then does not make time
valid, and a trigger taken before then leaves flagged ``time_invalid``.

Core-domain reset alone. Configuration returns to its reset values, and every queue and ring
is emptied: pending requests, hits and events are dropped, and an event in progress on
AXI4-Stream is cut off without ``tlast``. A sink must discard a partial event when the next
word is header word 0. Capture keeps decoding, so tracked levels stay correct, but it
delivers nothing until the reset ends. A pulse that spans a core reset gives no hit after
the reset, and whether its falling edge counts in ``UNPAIRED_TRAILING`` is free. No edge
keyed before ``C`` at the core edge at which the reset ends is taken, also when a
configuration copied within 32 ticks after that edge enables its channel. The first
APB access and the first timing message that the core domain takes after the reset are
handled normally. The mode returns to triggered, and calibration and walk correction state
are cleared as their sections describe. Time is invalid from a core reset until the next
begin-of-spill, so ``STATUS.time_valid`` reads 0 and triggers leave with the ``time_invalid``
and ``no_spill`` flags and no hits. The reset does not set the sticky bit ``time_invalid``,
and spill time is free until that begin-of-spill.

Fast-domain reset alone. The coarse counter and the tracked levels restart at zero, and
``coarse_tag_o`` shows 0 during the reset. The core marks time as invalid and sets the
sticky bit ``time_invalid``. The rings are emptied, and the reset ends every request taken
before it. A request whose window was read in full before the reset, or that expired before
it, leaves unchanged, the expired one as Expiry describes. Every other one leaves with the
``incomplete`` flag and with the hits read before the reset, which are usually none. It never
holds a hit keyed after the reset, even when its window end lies ahead of the restarted
count. The reset sets no ``expired`` flag and adds nothing to ``EXPIRED``. Every trigger taken
while time is invalid leaves as an event with the ``time_invalid`` flag and no hits. Time
becomes valid at the next begin-of-spill. In streaming mode the open frame ends as Streaming
operation describes and no frame starts before the next begin-of-spill. Histograms in
progress stop.

Capture keeps the edges of each channel in a hand-off queue of 16 edges until the core takes
hits again. The edges of a snapshot that ``tap_valid_i`` brings in fast cycle ``n`` are in
the queue from cycle ``n + 9`` on, unless the queue held 13 or more edges in cycle ``n + 7``,
in which case they are all refused. A rising edge that the glitch filter holds is queued when
the filter releases it, and an edge that a filter drops is never queued. After a fast-domain
reset alone, the core first takes edges at the core edge that begins the cycle with ``C`` =
25, or with ``C`` = 26 when that cycle does not begin at a core edge. This is 8 core cycles
after it stops blocking the fast domain. At that core edge and at every one after it, the
core takes the two oldest edges that the queue held in the cycle before, or the only one. In
normal operation the core takes two edges per channel every core cycle, which is the highest
edge rate, so only this wait can fill a queue. A channel pulsed every 2 ticks at the shortest
dead time from the first advanced cycle on can fill it, and it loses the edges that are
refused. The loss is flagged as a derandomizer queue loss is, with a loss mark whose
span covers every lost edge. The core learns of the loss with the channel's last edge
delivered before it, and the hits of the channel in the core cycle that delivers that edge are
lost with it. An open leading edge at that point is dropped as well and gives no hit. The span
starts at the earliest of the first such hit, the open leading edge and the last delivered
edge, and it ends 32 ticks (the capture bound) after the last delivered edge's tick, since
every lost edge was queued behind that edge. Every event whose loss mask span (see Loss mask)
touches a bucket of the span gets the loss mask bit of the group, and ``QUEUE_LOSSES`` and ``CHAN_LOSSES`` count the
loss. A falling edge that follows the loss before any rising edge is taken in the mode in
force at the loss, so in paired mode it is dropped without counting in ``UNPAIRED_TRAILING``.

The core sees a fast-domain reset at the second or third core edge after ``rst_fast_ni``
falls, depending on where the pin edge lies between the clock edges. A begin-of-spill or
end-of-spill message taken at the first core edge after the pin falls, or earlier, acts
before the core sees the reset and counts for the frame that the reset ends. One taken at
the third core edge or later does not, and for one taken at the second the order is free. A
trigger taken at the second core edge after the pin falls, or earlier, is not flagged ``time_invalid`` by this
reset, one taken at the fourth or later is, and for one taken at the third the order is free.
The resync reference of a trigger is checked exactly when the trigger is not flagged
``time_invalid``. A failed check of a trigger taken at the second core edge or earlier
therefore counts in ``RESYNC_ERRORS`` for the frame that the reset ends, one taken at the
fourth or later does not, and at the third the order is free.
