Design notes
============

These notes fix the units of the RTL and the signals between them. Types
and constants come from ``skr_pkg`` (``rtl/pkg/skr_pkg.sv``). Every unit
runs on ``i_clk`` with the synchronous active-low reset ``i_rst_n``.
Every AXI burst takes its length from the package function ``burst_beats``:
the beats left, at most 16, cut at the next 4 KB boundary. The fetch issue,
the base, ring and staging writers and the staging reader share it.

Units and folders
-----------------

.. list-table::
   :header-rows: 1

   * - folder
     - modules
   * - ``rtl/pkg``
     - ``skr_pkg``
   * - ``rtl/common``
     - ``skr_fifo``, ``skr_skid`` (two-entry register slice), ``skr_ram_sp``,
       ``skr_ram_1r1w``
   * - ``rtl/macros``
     - simulation models of the ASAP7 fakeram and fakeregfile macros used
       by the RAM wrappers (never synthesized)
   * - ``rtl/fetch``
     - ``skr_fetch`` (stripe reads), ``skr_ring_writer`` (around
       ``skr_ring_writer_core``), ``skr_base_writer``, ``skr_axi_wr_arb``
       (around ``skr_axi_wr_core``)
   * - ``rtl/filter``
     - ``skr_filter_bank`` and its submodules
   * - ``rtl/detect``
     - ``skr_detect`` (DoG rows, extremum window, snapshots),
       ``skr_cand_queue``
   * - ``rtl/refine``
     - ``skr_refine``, ``skr_recip`` and the generated constant tables
   * - ``rtl/arith``
     - ``skr_cordic_vector``, ``skr_cordic_rotate``, ``skr_rsqrt``
   * - ``rtl/select``
     - ``skr_select`` (selector unit: candidate rows, control, waiting
       results, core and output register), ``skr_select_core`` (tile cap and
       budget)
   * - ``rtl/window``
     - ``skr_window`` (window memory)
   * - ``rtl/orient``
     - ``skr_orient``
   * - ``rtl/desc``
     - ``skr_desc``
   * - ``rtl/seq``
     - ``skr_seq`` (passes and stripes), ``skr_regs`` (APB4 register file
       and counters), ``skr_cfg_ranges`` (byte ranges for the start
       checks), ``skr_freeze``, ``skr_cand_rows`` (stripe bases and
       rows of queued candidates, inside ``skr_select``), ``skr_kp_queue``,
       ``skr_select_ctrl`` (inside ``skr_select``),
       ``skr_row_retain`` (the window's retention row), ``skr_kp_record``
       (header-only records), ``skr_kp_count`` (accepted keypoints inside
       the keypoint path)
   * - ``rtl/kppath``
     - ``skr_kp_path`` (candidate queue head to records)
   * - ``rtl/merge``
     - ``skr_merge`` (record merge), ``skr_stage_write`` (staging writes),
       ``skr_merge_heads`` (segment table and key store),
       ``skr_merge_tree`` (min tree), ``skr_merge_read`` (staging reads and
       copy buffer)
   * - ``rtl/top``
     - ``skr_sift``

File lists name paths relative to the list's own folder. Each unit folder
has its own list (``rtl/fetch/fetch.f`` and so on). ``rtl/skr_sift.f`` lists
every synthesizable source of the top in compilation order, and
``rtl/macros/macros.f`` lists the macro models for simulation.

Front pipeline and the freeze
-----------------------------

The fetcher, filter bank and detector form the front. Each stage holds
every register while ``i_freeze`` is high and advances otherwise. A stream
is a payload with a valid bit. On every clock in which ``i_freeze`` is low,
the consumer takes the payload when valid is high, and the producer presents
its next payload (or a bubble with valid low). A fetcher that has no data
presents bubbles, so an underrun never needs the freeze.

A unit that needs the front to stop raises its ``o_freeze_req`` from a flop.
``skr_freeze`` ORs the requests into one register and fans it out through a
second register to every stage, so a request high in clock t holds every
stage from clock t + ``FREEZE_LAT`` (2) on, and a request that falls in
clock t releases the stages from clock t + 2 on. A requester must therefore
absorb two more advances after it raises the request. Writes that a frozen
stage would make into a memory or a queue are qualified by ``!i_freeze``.

Stripe command, fetcher to filter bank
--------------------------------------

The sequencer gives the fetcher one ``stripe_cmd_t`` per stripe
(valid/ready). The fetcher reads rows -15 to H_o + 14 and columns x0 - 56 to
x0 + w + 55 of the octave image, replicating the nearest edge pixel outside
it, and delivers each row as (w + 112) / 2 ``pix_pair_t`` in column order.
``sol``/``eol`` mark the first and last pair of a row, ``sos``/``eos`` the
first and last pair of a stripe, ``row`` and ``col`` the octave position of
lane 0, and ``x0``/``xe`` the interior [x0, xe) of the stripe. Stripes of a
pass follow each other with no gap in the stream.

``skr_fetch`` ports besides clock and reset: ``i_cmd_valid``,
``o_cmd_ready``, ``i_cmd``; ``i_stop`` (issue no new read);
``o_idle`` (no command in progress, no read outstanding, buffer empty);
``o_rd_error`` (pulse for an R beat with an error response or a wrong ID);
the AR and R signals (``o_axi_arvalid``, ``i_axi_arready``,
``o_axi_araddr``, ``o_axi_arlen``, ``i_axi_rvalid``, ``o_axi_rready``,
``i_axi_rid``, ``i_axi_rdata``, ``i_axi_rresp``, ``i_axi_rlast``);
``i_freeze``, ``o_pix_valid``, ``o_pix``. The constant AR fields are driven
at the top. ``o_cmd_ready`` comes from registered state alone, and a command
offered in a clock in which ``i_stop`` is high is not taken.

Filter bank to detector
-----------------------

``skr_filter_bank`` takes ``i_freeze``, ``i_kernels`` (the bank of the
running pass, static during a pass), ``i_pix_valid`` and ``i_pix``, and
gives ``o_g_valid``, ``o_g`` (``gauss_pair_t``) and ``o_idle`` (no valid
sample in its pipeline). It emits rows 0 to H_o - 1, each as the pairs of
columns x0 - 40 to xe + 39 (lane 0 at an even column), carrying the
markers and the interior of the stripe. Output row y leaves when input row
y + 15 arrives.

``skr_detect`` takes ``i_freeze``, ``i_frame_w`` and ``i_frame_h`` (the
octave size, static during a pass), ``i_octave``, ``i_contrast``,
``i_g_valid`` and ``i_g``. It gives ``o_freeze_req``, ``o_cand_pulse`` (one
clock per detected candidate, in the clock after its write to the queue),
``o_idle``, and the candidate queue head ``o_cand_valid``, ``o_cand``
(``cand_t``) with ``i_cand_ready``. The candidate queue holds 64 snapshots
and raises the freeze while fewer than 8 entries are free. Candidates enter
it in the order of the algorithm specification.

The head and its valid bit leave from registers. The RAM output behind the
head holds the next entry, so a candidate can pass every clock, and the
queue's count covers both. The queue registers ``i_cand_ready`` before it
uses it, so a candidate passes in each clock in which ``o_cand_valid`` is
high and ``i_cand_ready`` was high in the clock before. The refiner's ready
also comes from a register, so no path runs from an input of one unit to an
output of the other. ``skr_kp_path`` keeps the same ready one clock late for the
selector unit, whose candidate rows count the candidates that pass. A candidate written in clock t is at the head from
clock t + 3 on.

The extremum flags of a column pair are known three shifts before the pair
reaches capture, which is FREEZE_LAT + 1. The detector raises the freeze
when two or more candidates could sit at capture by the time it lands.
Capture and the queue keep running while the front is frozen, and write
one snapshot per clock from the window, which holds still. At most four
candidates can share a pair, because extrema of one kind exclude each other
in neighbouring lanes and levels, but capture takes six.

Records and the ring writer
---------------------------

The ring writer owns the ring's issued and visible indices. The merge asks
it for a slot from a register in the clock after each pick
(``i_slot_req``). The writer decides in that clock: the slot is taken when
the issued index plus one, modulo the size, differs from the live
``i_rd_index`` and no stop is raised, and the issued index then advances.
The answer leaves from a register one clock later, as an ``o_slot_grant``
pulse for a taken slot or an ``o_drop_full`` pulse for a full ring. A
request refused for a stop gives neither pulse, and the merge then counts
the record as never picked.

Records of granted slots come later, in slot order, from the merge's copy
buffer. ``i_rec_valid`` says that a whole record waits in the beat queue.
The writer reports each take on ``o_rec_take`` one clock after it takes
the record, which is safe because the next take comes at least three
clocks later. The beats follow on ``i_beat_valid``,
``o_beat_ready`` and ``i_beat_data``. The writer keeps the address of the
oldest slot not yet written ready in a register, so a taken record has its
first burst on AW in the next clock. A stop therefore never finds a taken
record without its first burst, and records stay atomic. Beats enter a
register slice on their way to W once the arbiter has taken their burst's
address, so the next record's address can go out while the last one's
beats still flow.

The other ring rules are unchanged. The visible index advances when the last
response of the next record arrives and every response of that record was
OKAY, and a failed record holds it for the rest of the frame.
``i_stop_rewind`` sets the issued index and the write position back to the
visible index, and ``o_drop_error_count`` with ``o_drop_error_valid`` then
gives the slots that were taken and never made visible. ``i_ring_clear``
clears every index when a frame begins with a new ring. ``o_idle`` is high
when no burst waits for AW, W or B. ``DESC_EN`` selects 144-byte or 16-byte
records.

``skr_axi_wr_arb`` merges the bursts of the base writer and of a record
writer onto AW and W with one AWID. It keeps the owner of every issued
burst in a FIFO and routes each B response to it, so B responses return in
issue order. A burst's W beats follow its AW. Every writer port is
registered. The AW of each writer enters a ``skr_skid`` slice, whose ready
comes from a flop. W beats pass the arbiter on to one slice in front of the
bus, so a writer's W ready comes from the burst order and that slice's
ready, and ``o_axi_w*`` leave from its registers. The B response reaches
its writer one clock after the handshake on the bus. The slices add a
clock of latency on AW and W and none of throughput.

Every unit port of the record writers and of the arbiter therefore comes
from a flop, or from flops through a gate or two, and no path runs from an
input port to an output port. The cores (``skr_ring_writer_core``,
``skr_axi_wr_core``) hold the logic of the rules and are what the formal
proofs check.

Record merge
------------

A pass stages its records in memory as they finish and copies them to the
ring in row order once its last stripe has ended. ``skr_merge`` holds both
halves.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - description
   * - ``i_stage_base``, ``i_stage_size``
     - in
     - working staging base and size
   * - ``i_pass_start``, ``i_merge_start``
     - in
     - pulses from the sequencer at the start of each phase
   * - ``o_merge_busy``
     - out
     - the merge phase has records to pick or copy
   * - ``i_stop``, ``i_stop_rewind``
     - in
     - stop level and the rewind pulse at the end of a stopped frame
   * - ``o_idle``
     - out
     - no staging write or read waits for its response or data
   * - ``i_rec_valid``, ``o_rec_ready``, ``i_rec``, ``i_rec_row``,
       ``i_rec_first_row``
     - in, out
     - records from the keypoint path, with the detected octave row and the
       first stored row of the stripe
   * - ``o_slot_req``, ``i_slot_grant``
     - out, in
     - ring slot asked for in the clock after each pick, and its grant one
       clock later
   * - ``o_copy_valid``, ``i_copy_take``, ``o_beat_*``
     - out
     - records of granted slots to the ring writer
   * - ``o_aw_*``, ``o_w_*``, ``i_b_*``, ``o_wr_error``
     - out, in
     - staging writes
   * - ``o_ar_*``, ``i_r_*``, ``o_rd_error``
     - out, in
     - staging reads
   * - ``o_record_job``, ``o_drop_stage``, ``o_stage_full``,
       ``o_drop_error_count``, ``o_drop_error_valid``
     - out
     - counter events and the staging full flag

Staging phase
~~~~~~~~~~~~~

``skr_stage_write`` numbers the records of a pass from 0 as it takes them.
Record i goes to ``STAGE_BASE`` + R i in one burst, or in two where it
crosses 4 KB. The writer holds one record at a time, which is plenty, since
a record takes about a hundred clocks of keypoint work.

The key store holds the row of every staged record, three rows to a 36-bit
word, so record i sits in word i / 3 at lane i mod 3. The writer counts the
word and lane of the next record alongside its index, and the segment table
keeps positions in the same form, so no index is ever divided by three. The
one-port macros have no write mask, so a word is only written whole. The
first two rows of a word wait in a fill register, and the third row writes
all three in the clock it is staged. The merge start writes the last word
if it is partly filled. No record is staged after that clock, and the tree
is flushed by the start, so no pick reads the store in it.

A record opens a new segment when the first stored row of its stripe
changes. It also opens one when its row is below the previous record's,
because the stored-row count wraps at 2^16 and two stripes could then share
a first row. Two stripes that end up in one segment still merge correctly,
since that segment's rows do not fall. A segment records the key positions
of its head and of its last record, and the row of its head. A stripe
without records has no segment, and a pass has at most 60 stripes against
64 entries.

The writer compares each record with the capacity min(``STAGE_SIZE``,
16384). The record that goes past it marks the pass as overflowed, sends
``o_stage_full`` and counts itself and every staged record in
``o_drop_stage``. Every later record of the pass is taken and counted there
one by one without a write. Records that arrive during a stop are taken and
never staged, and they never make a pass overflow.

Merge phase and the pick loop
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``skr_merge_tree`` finds the segment whose head has the lowest key {row,
segment} over 64 leaves, two comparator levels a clock, so the winner is
registered after three clocks. An empty head loses to every full one and its
row is never compared. Between equal rows the left leaf wins, which is the
lower segment and so the earlier stripe. Records within a segment keep their
order because a segment is walked from its first record up.

A pick happens when the winner was found on heads that hold every earlier
pick, the read queue has room and no stop is raised. The loop takes six
clocks from one pick to the next.

.. list-table::
   :header-rows: 1

   * - clock
     - step
   * - 0
     - pick, tree tokens cleared
   * - 1
     - ring slot asked for, and the segment's head and last position are
       read from the table
   * - 2
     - the ring writer's answer arrives and a granted record's staging index
       is queued, the head moves to the next lane, or to lane 0 of the next
       word, and the key store reads the word that holds it
   * - 3
     - the row is taken from its lane, and it and the valid bit are written
       back
   * - 4 to 6
     - the three tree stages see the new heads, and the next pick is in
       clock 6

A token follows the heads through the tree stages, so a result counts only
when every stage has seen the heads after the last pick. The loop never
waits for memory, and at six clocks it stays below the nine W beats that a
record needs. A pick whose slot is refused counts a ring-full drop and moves
the segment on without a staging read.

Staging reads and the copy buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Picks with a slot queue their staging index (eight entries), which is three
times the head's word plus its lane. ``skr_merge_read`` takes the head of
the queue when one of the eight copy-buffer slots is free, forms its
address in three clocks and reads it as one burst or two, with at
most eight bursts in flight. A record whose first burst has not gone out
when the stop arrives is never read, while the second burst of a split
record goes out whatever the stop.

All reads use one ARID, so bursts return in order, and records take their
slots in that order. Beats therefore land in the copy buffer (72 beats of
128 bits behind ``skr_ram_1r1w``) at consecutive addresses, and leave it
in the same order as soon as they land and the beat queue has room. The
beat queue holds 20 beats in flops, one record on W and the next, and its
head leaves through a two-beat register slice, because the queue's read
multiplexer is too slow to drive the port. A slot is
freed with its last beat, and the record is offered to the ring writer once
all its beats are in the queue. A record whose read returned an error is
never offered, because the error raises the stop first.

Holding a slot only from the read address to the last beat's arrival keeps
the cost near (L + 9) / 8 clocks a record at a read latency of L. The unit
testbench measures 10.07 clocks a record at 64 clocks from address to first
beat (``make perf-merge-unit``).

Phases and ports
~~~~~~~~~~~~~~~~

The sequencer runs a merge phase after the staging phase of every pass,
once the last stripe has ended and every unit and bus writer has been idle
for four clocks. ``o_merge`` is high in the phase, and ``o_merge_phase``
stays high from the clock after the merge start until the next pass or the
end of the frame, stop path included. The next pass, or the end of the frame, follows
when the merge is no longer busy and every write has its response.

Staging writes and ring writes never overlap in time, because the merge
phase begins after every staging response and the next staging phase after
every ring response. The top therefore lets them share the arbiter's
record port, chosen by ``o_merge_phase``, and routes B responses the same
way. Stripe reads and staging reads share AR and R in the same manner.

Stop
~~~~

A stop holds every new pick and every new first burst. Records that reach
the staging writer afterwards are counted as jobs and never staged. At the
rewind pulse the merge gives the records of the stopped pass that were never
picked (those after the stop included), unless the pass had overflowed and
counted them already. The ring writer gives the slots taken and never made
visible, so each record is counted once. The rewind also clears the read
queue and the copy buffer, so no record of the stopped frame reaches a later
one.

Keypoint path
-------------

The refiner hands its results to the selector, which passes the kept
keypoints (``keypoint_t``) to the keypoint queue and from there, in
detection order, to the orientation unit. The
orientation unit hands one ``ori_job_t`` per peak, in ascending bin order,
to the descriptor unit, which builds the record. In the build without the
descriptor the orientation job goes straight to the header-only formatter ``skr_kp_record``.

``skr_kp_path`` holds these units with the candidate stripe bases, the
selector and its control, the keypoint queue, the window memory and the row
retention, so the top only connects the front, the keypoint path and the
writers. It takes the engine reset and the sequencer's flush (see "Stops and
the flush"). Its ports besides clock, reset and flush are listed below.

.. list-table::
   :header-rows: 1

   * - ports
     - use
   * - ``i_frame_w``, ``i_frame_h``, ``i_contrast``, ``i_edge_ratio``,
       ``i_budget``
     - settings of the pass, static while the path is busy
   * - ``i_freeze``, ``i_g_valid``, ``i_g``, ``o_freeze_req``
     - Gaussian stream into the window memory, and its freeze request
   * - ``i_cand_pulse``
     - one clock per detected candidate
   * - ``i_cand_valid``, ``o_cand_ready``, ``i_cand``
     - candidate queue head
   * - ``o_rec_valid``, ``i_rec_ready``, ``o_rec``
     - record stream, in job order
   * - ``o_rec_y_det``, ``o_rec_first_row``
     - detected octave row of the record's keypoint and the first stored
       row B of its stripe, valid with ``o_rec_valid``
   * - ``o_refined``, ``o_refine_outcome``
     - one clock per refiner result, with its outcome
   * - ``o_drop_tile_cap``, ``o_drop_budget``, ``o_drop_no_peak``,
       ``o_oriented``
     - counter events, one clock each
   * - ``o_busy``, ``o_idle``
     - work in the orientation or record unit, and every unit idle

The record units carry neither the detected row nor B. Both are pushed into
an eight-entry FIFO when an orientation job is taken and popped with its
record, which works because records leave in job order.

The window memory serves the lattice reads of both units through one port
per requester with valid/ready requests (``win_req_t``: the first stored
row B of the keypoint's stripe, the level and four lattice points in Q.16
octave pixels) and valid responses (``win_rsp_t``:
four 18-bit samples L as the algorithm specification defines them, with
the clamp to the octave applied in the window memory). The four points of
a request are the 2x2 group (i, j), (i + 1, j), (i, j + 1), (i + 1, j + 1)
in that order. Responses return in request order and cannot be refused, so
a requester issues only reads it has room for. The port serves descriptor
requests first and orientation requests second. Each ready comes from a
flop. A request that cannot enter the read pipeline in the clock it is
taken, because the bank stage waits or the other port goes first, waits in
a two-entry queue of its port, and a request that meets an empty queue goes
straight on, so a port that is not held takes a request every clock.

In the build without the descriptor, ``skr_kp_record`` registers each
header and takes a job while its skid register is empty. A job taken while
the record stalls waits there, so the job ready does not follow
``i_rec_ready`` in the same clock.

Refiner and shared arithmetic
-----------------------------

``skr_refine`` takes the candidate queue head (``i_cand_valid``,
``i_cand``, ``o_cand_ready``) and returns one ``refine_res_t`` per candidate
in candidate order (``o_res_valid``, ``i_res_ready``, ``o_res``), with
``o_idle``. A result carries the outcome (0 accepted, 1 contrast, 2 edge, 3
singular, 4 unstable), the detected level and a ``keypoint_t``, whose fields
are defined for the first three outcomes. One fit enters its 28-stage
pipeline a clock. The move and the level range test of a finished fit are
registered before the relocation is decided, so a relocated candidate's
second fit enters two clocks after its first fit leaves, and no candidate
is accepted in that clock. Up to 64 candidates can be inside, and later
results wait behind a relocated one. ``i_contrast`` and ``i_edge_ratio``
must hold while a candidate is inside.

``o_cand_ready`` is a register decided a clock ahead. A ready in clock t
accepts the candidate that is valid in clock t + 1, and ``skr_kp_path``
registers the ready as the queue does to count the candidates taken. The
refiner gives no ready for the clock of a second fit, and it counts the two
readies still open against its 64 slots. A snapshot is written to the
store a clock after acceptance from a register, so the candidate port
reaches only flops and the stencil of the first fit. The store holds the
117 samples of the box that a stencil can read. A fit reads at most two
axes off its centre, which moves by at most one sample, so the eight
corners of the box are never read and are not stored.

``skr_recip`` (13 clocks), ``skr_rsqrt`` (17 clocks) and the CORDIC pair
``skr_cordic_vector`` and ``skr_cordic_rotate`` (15 clocks, ``LANES``
lanes with one valid) take one operation a clock with a fixed latency. Their
types and latencies are in ``skr_arith_pkg`` and ``skr_refine_pkg``. The
orientation unit has a reciprocal of its own, so the build has two, where
the plan shares one between the refiner and the orientation unit.

``skr_orient`` reads its 11 x 11 lattice as 36 groups of four points on a
12 x 12 grid (the last point of each axis is read and not used), runs each
returning group's four cells through four CORDIC lanes, votes into four
36-bin histograms and merges them once a keypoint. A keypoint starts only
when at most one other keypoint lies between its first read and its peak
search, which keeps the responses that cannot be refused safe under any
output stall. It emits one job per peak and pulses ``o_drop_no_peak`` for a
keypoint without one.

``skr_desc`` reads its 17 x 17 lattice as 81 groups of four points, nine
a row. The last group of each row and column reads one of its own points
again in place of point 17, and that sample is unused. Each returning
group's four cells pass through four CORDIC lanes into ``skr_desc_hist``,
which votes them into four lane histograms of 128 bins. A cell reaches its
lane histogram ten clocks after it enters:

.. list-table::
   :header-rows: 1

   * - stages
     - work
   * - 1
     - cell position and Gaussian weight W
   * - 2 to 4
     - vote V = (M W) >> 16
   * - 5 and 6
     - angle spread V f_a
   * - 7
     - row weights
   * - 8
     - column weights
   * - 9
     - split between angle bins and sort by sub-bank
   * - 10
     - lane histograms

The vote takes three clocks. Each byte of W has a multiplier of its own,
with two 21 x 4 slices, and stage 4 adds the two byte products. A 21 x 8
slice in one clock missed 575 MHz by the layout estimate of synthesis.
A row of the histogram is drained once the last group row that votes into
it is binned. Its four lanes are added over three clocks and written to
the normalizer as one merged row, and the normalizer clamps, renormalizes
and rounds the 128 bins to bytes. The header of each job waits from intake
in an eight-entry FIFO and leaves with its descriptor. With the window
answering in two clocks, the unit testbench measures 81 clocks a job at the
read port and at least 301 clocks from a job to its record.

``skr_select_core`` takes accepted keypoints in detection order and decides
before the keypoint queue, so the queue holds kept keypoints only. With the
budget off it keeps the first 16 of each tile and releases them four clocks
later. With the budget N on it keeps at most N keypoints a tile for up to
three tile rows in flight, evicting the weakest kept one when a new one
beats it, and releases a tile row, one keypoint a clock in detection order
through a comparator tree over the eight tile heads, once ``i_rows_done``
covers the row's last octave row or ``i_stripe_end`` ends the stripe or
pass. ``i_rows_done`` covers the keypoints taken up to the same clock and
must come to cover every row whose keypoints are all taken without waiting
for a later keypoint. A stripe end is given at the end of every stripe and
pass. ``BUDGET`` must hold while the selector is busy. While it is not idle,
the core gives on ``o_oldest_row`` the tile row of the oldest keypoint
it holds, searched from its output queue back to its first stage.

``skr_window`` stores G1, G2 and G3 of the running octave as 2x2 quads, one
192-bit word a quad holding all three levels, in 16 one-port banks. Its
stored-row counter is 16 bits wide, wraps, and is compared by signed 16-bit
difference. Row y of a stripe is stored at counter value B + y, where B is
the smallest multiple of 32 at or above the first unused value (0 after
reset), and ``o_first_row`` gives B from the stripe's first pair on. An
odd-height stripe also uses B + H_o for the copy of its last row.
``o_newest_row`` is the odd row of the newest row pair whose quads are all
in the banks, and a requester may read rows up to it. A requester marks
each keypoint with B when it is detected and gives B in every request,
because rows of two or three stripes can sit in the window together. The
orientation and descriptor units take B on ``i_first_row``, which must hold
while they have keypoints inside. The orientation unit registers it when a
keypoint's reads start and the descriptor unit with each request, so B
never passes from the input to a request port in the same clock.
Storing the pair that holds row n
overwrites rows n - 80 and n - 79, so ``o_freeze_req`` is raised from a
flop whenever one of the next four pairs the front can still deliver would
overwrite a row at or after ``i_oldest_row``. The window memory registers
``i_oldest_row`` at its port, which keeps a row one clock longer. Its
``o_idle`` comes from a flop and rises one clock after the last work
leaves. A response leaves 11 clocks
after its request, plus a clock for each clock that the request waits in
its port's queue or at the bank stage, and responses keep request order.
A read held at the bank stage still reads the
banks it wanted and drops the data, which keeps the hold off the RAM
address and enable paths.

The refiner, reciprocal, arithmetic units, the orientation unit, the
descriptor unit, the window memory and the selector have testbenches of
their own as well as the top-level tests.

Inside the selector unit, ``skr_cand_rows`` records the stripe's first stored
row B at each candidate and carries it through the candidate queue and the
refiner, and the keypoint queue stores it with each keypoint. The
orientation unit, the descriptor and the selector core each hold keypoints
of one stripe at a time, so a keypoint of the next stripe waits until the
unit is empty, which stalls only at stripe ends.

``skr_select`` is the selector unit. It holds ``skr_cand_rows``,
``skr_select_ctrl``, a two-entry queue of waiting results, the core
``skr_select_core`` and an output register:

- Every refiner result is taken while the waiting queue has room, so
  ``o_res_ready`` comes from its count. Accepted keypoints wait there with
  B, and other outcomes end there.
- The control lets the head of the waiting queue into the core when it
  belongs to the stripe inside, or to the next stripe once the core is idle.
- The control gives the core ``i_rows_done`` (the stored rows minus 8, or
  the whole stripe once its last row is stored, never past a waiting
  keypoint or the oldest unresolved candidate) and one stripe end a stripe.
  The stored row and the row of the candidate queue head are registered
  first, so the completed rows depend on registers only and trail the
  stored rows by one more clock.
- The core caps each tile with the budget off and keeps N a tile with the
  budget N. The keypoint queue's own cap is off in the engine.
- Kept keypoints leave through an output register with B, one clock after
  the core.

The keypoint queue registers a kept keypoint for a clock before its FIFO
and moves the FIFO head into an output register once ``o_newest_row`` is at
or above B + min(y + 34, H - 1). A keypoint of another stripe moves only
while the orientation unit is idle and the register is empty. A keypoint
therefore reaches the FIFO one clock after its push and is released one
clock after its row arrives, and the tile-cap drop pulse comes one clock
after the push. Each entry carries its reserve row.

``skr_row_retain`` gives the window's ``i_oldest_row`` from the oldest
unfinished item (a job in the descriptor or formatter, the orientation
unit's head, the keypoint queue, and the selector's reserve, which covers
the output register, the core, the waiting queue and the candidate in the
refiner or at the queue head) as B + max(y - 34, 0), or the newest stored
row less 48 when nothing is pending, and never below the newest row less
79, the lowest still stored. It registers every input before it compares,
so the retention row trails the units by two clocks and the selector's part
by three. Each stage is seen at least as late as the stage after it, so an
item is never out of view while it moves on, and the row only stays lower
for longer. The record unit's jobs are counted from the registered take
and record pulses, and the stripe base of the jobs is taken with the job
itself.

Joining modules and their timing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every unit port is timed against the neighbouring unit, so logic between
two units belongs to one of them or starts and ends at registers. We chose
per module as follows.

.. list-table::
   :header-rows: 1

   * - module
     - choice
   * - ``skr_select_ctrl``
     - inside ``skr_select``, timed by the selector's layout
   * - ``skr_cand_rows``
     - inside ``skr_select``, timed by the selector's layout
   * - ``skr_row_retain``
     - inputs registered before any logic, outputs from registers. The job
       take loads the stripe base of the jobs directly, and the job allow
       is registered and trails the jobs by two clocks.
   * - ``skr_kp_path``
     - wires between the units, with the exceptions below

The allow matters only for the first job of a stripe, which the orientation
unit gives many clocks after it took its keypoint. The assertion
``a_allow_current`` checks it against the jobs of its own clock. Three
kinds of gates remain in ``skr_kp_path``:

- the job handshake between the orientation unit and the record unit, each
  direction through one AND gate with the registered allow;
- the counter events and idle flags to the top (``o_refined``,
  ``o_oriented``, ``o_drop_tile_cap``, ``o_busy``, ``o_idle``);
- the record-row FIFO, which is pushed by the job take and popped by the
  record take.

The front freeze has three requesters: the detector, the base writer and
the window memory.

Sequencer and registers
-----------------------

``skr_regs`` decodes APB4, holds the staged and live registers and the
counters, and captures the staged set into ``frame_cfg_t`` on the sequencer's
``begin`` pulse. ``skr_seq`` owns the pending start, the ring rule, the
configuration checks, the passes and the stripes, the stop path and the
end of frame. The staging phase of a pass ends when the fetcher, filter
bank, detector, candidate queue, refiner, selector, keypoint queue, window
memory, orientation unit, descriptor or header formatter, base writer,
staging writer and ring writer are all idle, and the merge phase follows
(see "Record merge"). After a stop the sequencer waits for the bus units
alone, flushes the front and keypoint units for one clock (see "Stops and
the flush"), waits for every unit to be idle, and only then sends the
rewind pulse to the ring writer and the merge, so records that reach the
staging writer during the stop are counted.

Every output of both units toward another unit comes from a flop, so their
ports meet the unit budget of ``syn/skr_sift.sdc`` without exceptions. The
register file sends ``start`` and ``abort`` in the clock after the access
phase to ``CTRL``, and registers every counter increment once before its
adder. The sequencer registers the result of the configuration check in
every clock and decides a start on it, from the pending start or from
``i_start`` of the same clock, so a start written to an idle engine sets
``BUSY`` as early as before. The decision shows a clock later:

.. list-table::
   :header-rows: 1

   * - state
     - what happens
   * - ``S_IDLE``
     - a start is decided (an abort in that clock cancels it)
   * - ``S_BEGIN``
     - ``o_begin``, and ``o_ring_clear`` for a new ring. The register file
       captures the working copy at the end of this clock. A refused start
       stays in ``S_IDLE`` and raises ``o_refuse`` with ``o_cfg_code`` in
       the same clock instead.
   * - ``S_LOAD``
     - ``o_pass_start``. The pass settings and the first stripe command are
       loaded from the working copy, at the start of every pass.
   * - ``S_STRIPES``
     - ``o_cmd_valid`` from a flop. The next command is formed in the clock
       its predecessor is taken, so one command can be taken every clock.

``o_err_set``, ``o_stop``, ``o_stop_rewind``, ``o_merge_start``, ``o_done``
and ``o_front_cycles_inc`` leave a clock after the event that sets them. The
stop therefore reaches the units in the clock after its request, and a unit
can still take a command or issue a burst in the clock of the request.
``o_done`` rises in the first idle clock, together with the last counter
increments of the frame, so ``INT_STATUS.DONE`` and the counters become
final at the same edge. The settle count of a pass starts again in every
state, and the clock of ``o_merge_start`` never counts as quiet, because the
merge reads busy only from the clock after its start.

The frame-end copies of the counters sit in ``skr_counters`` next to the
counters. They load on ``o_done`` from the counters' next values, the
counts plus the registered increments, because the last increments of the
frame are still in flight in that clock. The copies therefore read final
values from the edge that sets ``INT_STATUS.DONE``. A held start decided in
the first idle clock sends its begin pulse one clock later, which clears
the counters but never reaches the copies. Nothing else loads them, so a
refused start or an abort while idle leaves them as they are.

- The copies are read through the counters' own select. Address bit 7 is
  the top bit of the six-bit counter select, so the copies add 21 inputs to
  the same multiplexer instead of a second one in series.
- ``a_last_final`` checks that the copies equal the counters in the clock
  after ``o_done``, ``a_counts_final`` that no counter moves in that clock,
  and ``a_last_kept`` that the copies change only after ``o_done``.

The overlap checks (codes 14 to 16) compare byte ranges whose ends need
products such as (H_o - 1) times a pitch and 41-bit sums, which do not fit
the clock in front of the check. ``skr_cfg_ranges`` inside the register file
derives them from the staged registers in three pipelined clocks:

- the row count times each half of the pitch, row bytes minus pitch, and the
  staging capacity min(``STAGE_SIZE``, 16384);
- the span of each image, and the staging and ring sizes in bytes;
- each end as its start plus its size, 41 bits wide so that no range wraps.

The check compares these registered ends with the staged starts and does no
arithmetic of its own. An APB write to a staged address, coefficients
included, lands in the staged copy one clock after its access phase. The
register file drops ``settled`` in the clock in which the write lands and
for ``CFG_SETTLE_CLOCKS`` clocks after, whatever the strobes, and the
sequencer decides a start only while ``settled`` is high. The ends are
ready one clock before it rises, which the registered check needs, and no
staged write can land between the decision and the capture at the begin
pulse. APB leaves a clock without an access phase after every access, and
the address decode takes the held address of a landing write in that
clock. We leave the pipeline without a reset. Cleared settings fail the width check whatever the
ends hold, and any write flushes the pipeline, so ``settled`` can be high
from the first clock after reset.

Stops and the flush
-------------------

A stop can leave work anywhere from the filter bank to the record unit, and
the front does not drain by itself, because the fetcher issues no read
after the stop and the rest of a row never comes. We clear that work with a
designed synchronous flush rather than a reset. Every unit of the front and
keypoint path takes ``i_flush``: the filter bank, the detector with its
candidate queue, and inside ``skr_kp_path`` the candidate stripe bases, the
refiner, the selector and its control, the keypoint queue, the window
memory, the orientation unit, the row retention, the descriptor or header
formatter and the record-row FIFO. Their arithmetic pipelines, the
reciprocals and ``skr_fifo`` take it as well. The fetcher empties itself
once its reads are in. The writers, the record merge and the freeze register
do not take the sequencer's flush. The merge empties its read queue and beat queue at its
start and at the rewind, through the flush input of ``skr_fifo``, so their
assertions stay on the engine reset.

In the clock in which ``i_flush`` is high a unit sets every register that
its reset clears back to the reset value:

- the valid bit of every pipeline stage, the arithmetic pipelines included;
- queue and FIFO pointers, occupancy counts, result slots and credits;
- state machines, row and pair counters and the selector's row slots, with
  the window memory's stored-row counter back at 0;
- histogram and descriptor accumulators, freeze requests, and the trackers
  that the assertions keep.

Data registers and RAM contents stay as they are, and so do the pass
settings that are copied every clock. The flush wins over the freeze and
over any handshake of the same clock, so a payload taken by a flushed unit
in that clock is lost. Counter events of that clock are still counted.

The sequencer raises ``o_flush`` from a flop for exactly one clock (state
``S_FLUSH``), once the fetcher, base writer, record merge and ring writer
have been idle for four clocks in a row after the stop. Before it the
following must hold:

- no read is outstanding and the fetcher's buffer is empty, so no pixel
  pair enters the filter bank after the flush;
- every flushed unit sees the same clock, so no transfer between two of them
  is left half done;
- the base writer has no write left, since it is not flushed.

After the flush the sequencer waits until every unit has been idle for four
clocks, then rewinds the ring writer and the merge and ends the frame. The
freeze falls two clocks after the flushed requests. A record that the
staging writer takes in the flush clock is counted at the rewind like every
other record that reaches it after the stop. The next frame then starts
from the same unit state as after reset.

Accepted keypoints that have not yet left the keypoint path are counted by
``skr_kp_count`` in the top. The count rises with every accepted refiner
result and falls with each first orientation job, tile-cap drop, budget
drop and keypoint without a peak. The count, with the events of the flush
clock, goes to ``CNT_DROP_KP_STOP`` from a flop in the clock after the
flush, and the count clears.
The assertion ``a_keypoints_counted`` sums the counter events of each frame
and checks at its end, for stopped and unstopped frames alike::

    CNT_ACCEPTED = CNT_ORIENTED + CNT_DROP_TILE_CAP + CNT_DROP_BUDGET
                 + CNT_DROP_NO_PEAK + CNT_DROP_KP_STOP

Each unit testbench gives the flush in mid-traffic, checks that the unit
is idle with empty queues in the next clock, and then checks the next
traffic against its model. The selector control and the keypoint queue
are flushed in mid-traffic in the selector's testbench, and so are the
candidate rows. The selector unit itself, the row retention and the header
formatter have no testbench of their own, so only the top-level tests run
them and only the top-level stop tests flush them.

RAM wrappers
------------

``skr_ram_sp #(DEPTH, WIDTH)`` is one-port: ``i_en``, ``i_we``, ``i_addr``,
``i_wdata``, ``o_rdata``. ``skr_ram_1r1w #(DEPTH, WIDTH)`` has ``i_rd_en``,
``i_rd_addr``, ``o_rd_data``, ``i_wr_en``, ``i_wr_addr``, ``i_wr_data``.
Both take ``i_clk`` and ``i_rst_n``. Read data appears in the clock after
the read and holds until the next read, also across writes. A read and a
write of one address in one clock are not allowed (an assertion checks it).
Contents are not reset. An array of more than 4,096 bits maps to ASAP7
macros (one-port fakeram for ``skr_ram_sp``, 1R1W ``fakeregfile_32x46``
for ``skr_ram_1r1w``), tiled in depth and width. Smaller arrays are flops.

Where a tiling has several rows of macros, the row of the last read is kept
one-hot in a register that reset clears. The output is the OR of the rows
it enables, so it is zero from reset until the first read, and an address
past the last row enables no macro.

The shapes and the choice between them live in ``skr_ram_pkg``. For every
platform shape of the wrapper's kind we tile the array and take the
footprint of the tiling as its LEF outlines grown by the 2 um placement
halo on each side. Of the tilings within 30% of the smallest footprint,
the one with the fewest macros wins, and the smaller footprint breaks a
tie. The halo charges every macro for the space it keeps clear, which
favours a few large macros over many small ones.

The two-port wrapper offers only ``fakeregfile_32x46``. The router left
hundreds of violations at the pins of ``fakeregfile_128x64`` and
``fakeregfile_64x64`` in the detector, stripe fetcher, selector, keypoint
queue and record merge, with full halos, lower utilization and macros in
columns alike. With ``fakeregfile_32x46`` alone these units route clean.
The six two-port arrays that moved to it take 1.3 times the macro area and
four times the macros of their former tilings.

The base line buffer of the filter bank is split into two one-port halves
by column-pair parity. The word of a pair is read one clock before it is
written back, while the next pair is read from the other half. A row with
an odd number of pairs ends in the half where the next row starts, so
that one write-back goes to a side register, which stands in for the RAM
word until the pair is written back in a later row.

These are the macros of the build with the descriptor and the budget, as
the synthesis of each unit reports them. Areas are the Liberty areas of the
macros.

.. list-table::
   :header-rows: 1

   * - unit
     - memory
     - words x bits
     - macro
     - count
     - area (um2)
   * - filter
     - base line buffer, two halves
     - 2 x 156 x 960
     - fakeram7_256x256
     - 8
     - 22,015
   * - detect
     - DoG line buffer
     - 256 x 680
     - fakeregfile_32x46
     - 120
     - 9,890
   * - detect
     - candidate queue
     - 64 x 2,153
     - fakeregfile_32x46
     - 94
     - 7,747
   * - refine
     - snapshots
     - 32 x 1,989
     - fakeregfile_32x46
     - 44
     - 3,626
   * - refine
     - results
     - 64 x 216
     - fakeregfile_32x46
     - 10
     - 824
   * - select
     - keypoint store
     - 384 x 211
     - fakeregfile_32x46
     - 60
     - 4,945
   * - seq
     - keypoint queue, two halves
     - 2 x 256 x 243
     - fakeram7_256x256
     - 2
     - 5,504
   * - window
     - banks
     - 16 x 760 x 192
     - fakeram7_256x256
     - 48
     - 132,090
   * - window
     - write staging
     - 296 x 96
     - fakeram_256x128
     - 2
     - 2,752
   * - fetch
     - read buffer
     - 128 x 128
     - fakeregfile_32x46
     - 12
     - 989
   * - fetch
     - base writer beats
     - 32 x 144
     - fakeregfile_32x46
     - 4
     - 330
   * - merge
     - key store
     - 5,462 x 36
     - fakeram7_2048x39
     - 3
     - 10,062
   * - merge
     - copy buffer
     - 72 x 128
     - fakeregfile_32x46
     - 9
     - 742
   * - all
     -
     -
     -
     - 416
     - 201,516

The snapshot store leaves out the box's corners, so every column of its
tiling is read and synthesis keeps each macro of the RTL. The window banks use 192 of the 256 bits of each word, which is why their
tiling has a third more area than one of 64-bit macros in exchange for a
third of the macros. The key store packs three 12-bit rows into each
36-bit word. With one row a word its only tiling within the margin would be
64 macros of 512 x 8, while the packed store takes three fakeram7_2048x39.
The staging writer fills the words in order and writes each one whole (see
"Record merge"), so the missing write mask costs no read-modify-write.

These arrays behind the wrappers and ``skr_fifo`` stay in flops. FIFOs
under 1 kbit are left out.

.. list-table::
   :header-rows: 1

   * - unit
     - memory
     - words x bits
   * - desc
     - histogram, norm and clamp stores
     - 32 x 124, 64 x 64, 64 x 56
   * - desc
     - header FIFO
     - 8 x 128
   * - select
     - candidate rows
     - 64 x 44, 64 x 16
   * - detect
     - edge pairs
     - 2 x 680
   * - window
     - write queues
     - 16 x 3 x 203
   * - merge
     - output FIFO
     - 20 x 128

``skr_fifo #(DEPTH, WIDTH)`` is a first-word-fall-through FIFO with
``i_push``, ``i_data``, ``o_full``, ``i_pop``, ``o_data``, ``o_empty`` and
``o_count``. Pushing when full and popping when empty are assertion
failures.

A FIFO of up to 4,096 bits is held in flops. A larger one keeps its entries
in RAM behind a two-entry head queue, which is refilled a clock ahead of the
pops, so ``o_empty`` is high only when the FIFO holds nothing. Where each
half of the store would exceed 4,096 bits, the store is two ``skr_ram_sp``
halves by pointer parity, with an even number of slots so that reads and
writes both alternate between the halves. A write into the half being read
in that clock is held for one clock in a side register and written back in
the next clock, when that half is free. Timing at the ports is the same as
with a two-port store. The keypoint queue is the only FIFO built this way.

Timing between units
--------------------

Every unit is laid out and timed on its own, so we give each unit port a
share of the 575 MHz period (1,739 ps) and time the unit against it. A path
from a flop of one unit to a flop of another then meets the clock once both
units meet their shares. The shares are set in ``syn/skr_sift.sdc``:

- A unit output must leave within 25% of the period after the clock edge,
  clock-to-output included.
- A unit input arrives at 35% of the period and may use the remaining 65%,
  less setup.
- The other 10% (174 ps) is kept for the wire between the two units and the
  skew between their clock pins.

A path from an input port of a unit to one of its output ports would need
both shares at once, so no such path may exist. A failing boundary path is
mended in the RTL by registering the boundary, for example with a ready
decided a clock ahead from registered state, a skid or output register on
a queue head, or an output taken straight from a flop.

The clock pins of two neighbouring units may differ by at most 50 ps. This
limit is what hold between units rests on, because the fastest
clock-to-output of an ASAP7 flop at the BC corner is only 30 ps. An input
may therefore change 20 ps before its own clock edge, and an output must not
change earlier than 20 ps before the neighbour's edge. Hold is repaired
inside the receiving unit.

The ports of the engine (``i_axi_*``, ``o_axi_*``, the APB4 ports and
``o_irq``) face a registered bus fabric instead, which keeps 20% of the
period on its side. They are timed against ``clk`` itself. The record
merge's R channel inputs (``i_r_id``, ``i_r_data``, ``i_r_resp`` and
``i_r_last``) are wired straight from the engine's pins at the top, so they
are timed as engine inputs too.

The top gates ARREADY and RVALID into the fetcher (``i_axi_arready``,
``i_axi_rvalid``) and into the merge (``i_ar_ready``, ``i_r_valid``) with the
sequencer's registered merge phase. Each of these inputs is timed for setup
as a unit input and for hold as an engine input, which is the tighter bound
of its two sources.

The reset ``i_rst_n`` leaves the fabric within the engine budget, and the
top's buffer tree from the engine pin to the fifteen units may take another
15% of the period. Its net is unbuffered until placement, so synthesis and
the layout stages before clock tree synthesis leave it untimed. Every unit
layout times it from clock tree synthesis on, and the table of layout
figures gives its worst setup and hold slack at both corners.

.. list-table::
   :header-rows: 1

   * - ports
     - clock
     - max delay (ps)
     - min delay (ps)
   * - unit inputs
     - ``unit_clk``
     - 608.65 (35%)
     - -20
   * - unit outputs
     - ``unit_clk``
     - 1,304.25 (75%)
     - 20
   * - engine inputs
     - ``clk``
     - 347.8 (20%)
     - 20
   * - engine outputs
     - ``clk``
     - 347.8 (20%)
     - 0
   * - gated inputs
     - ``unit_clk`` (max), ``clk`` (min)
     - 608.65 (35%)
     - 20
   * - reset
     - ``clk``
     - 608.65 (35%)
     - 20

Both clocks have 40 ps of uncertainty. ``unit_clk`` is a virtual clock that
stands for the neighbouring unit on the same clock tree. Until clock tree
synthesis every clock is ideal. After it, an ideal ``unit_clk`` would leave
every input to be padded for hold by the whole tree latency, so the
neighbour's flops are taken to have this unit's own insertion delay, the
largest for setup and the least for hold. ``syn/port_latency.tcl`` measures
both over the clock pins of the flops (the largest comes from WC, the
least from BC) and then sets the port delays as follows. RAM macros are
left out, because a unit output leaves from a flop and a macro's clock pin
can sit far earlier on the tree than any flop (38.7 ps against about 90 ps
in the fetcher), which would pad every input for hold by the difference.

- Each unit input is timed from the clock pin of the latest flop for setup.
  For hold it is timed from the earliest clock pin that captures it, but
  never from one earlier than the earliest flop. Both are given as
  reference pins, so every corner uses its own arrival at the pin. A gated
  input keeps its engine min delay against ``clk``.
- ``unit_clk`` gets the largest insertion as its source latency, which
  captures the outputs' setup checks there.
- Every unit output's min delay is raised by the spread between the largest
  and the least insertion, so the outputs' hold checks capture at the least.

One source latency serves both corners, so at BC an output's setup check
also captures at the WC insertion, which is looser than the neighbour's
own BC insertion.

The insertion after clock tree synthesis comes from estimated wires, and
after routing it was up to 45 ps lower in the filter bank. The timing repair
of the router stage still uses the first measurement. Before the final
figures are taken, ``syn/final_figures.tcl`` measures the insertion again on
the extracted wires and sets the port delays again in the same way. Both
measurements are kept among the layout reports (``4_port_latency.rpt`` and
``6_port_latency.rpt``), and the table of layout figures shows the second.

The skew limit holds between the neighbour's flop and the pin that
captures the input, so the hold check of an input starts from that pin.
Timing every input from the unit's earliest flop, as the release did, added
the skew inside the unit's own tree to the 50 ps limit (up to 25 ps in the
refiner). An input captured only by macros clocked ahead of every flop is
still timed from the earliest flop, because the neighbour's outputs leave
from flops.

When every input was timed for hold from the earliest clock pin, a tree
that clocked macros well ahead of the flops added that difference to the
hold padding of every input. The record merge's clock tree is therefore built
with a skew limit of 60 ps over its flops and macros. Without the limit its
copy buffer macros were clocked about 250 ps ahead of the flops, and the hold
repair stopped at its buffer limit with hold missed by 125 ps at BC.

Hold repair
~~~~~~~~~~~

The router's timing repair pads with buffers every path that would miss
hold at BC by less than the repair margin (10 ps, more in the units that
``syn/config.mk`` names). ``make pnr-hold-BLOCK`` runs
``syn/hold_causes.tcl`` on a routed unit. It charges every hold buffer to
the endpoints it pads and splits what each endpoint missed without them
into the skew from launch to capture, the library's hold, the uncertainty,
the input's min delay and the delay of the path. The table of layout
figures gives the count of every unit.

Three things set most of the padding:

- Every hold check carries the 40 ps uncertainty of the clock on top of the
  library's hold (about 13 ps for a flop at BC, up to 30 ps at slow data
  slews).
  A flop that feeds the next one through a wire alone (33 ps from clock to
  output at BC, plus the wire) therefore misses hold by a few ps and takes
  one or two buffers, although the two clock pins are within 1 ps. Delay
  lines of tags and operands along a pipeline are made of such pairs.
- A unit input may change 20 ps before its capture edge, and the path from
  the port to the first flop is a wire of about 20 ps. Each input bit
  therefore needs about 60 ps of padding (20 ps, the 40 ps uncertainty and
  the library's hold, less the wire).
- The macro library asks for 50 ps of hold, and 50 ps of setup, on every
  input pin of every ASAP7 fake macro (``fakeregfile_32x46``,
  ``fakeram7_256x256``, ``fakeram_256x128``, ``fakeram7_2048x39``), whatever
  the slews. With the uncertainty, a macro input needs its data to change
  no earlier than about 90 ps after its clock edge. Where a macro is
  written from a flop of its own unit, the tree clocks the macro 38 to
  50 ps ahead of the flops and the flop's clock to output covers most of
  the rest.
  Where a macro is written straight from an engine input, nothing covers
  it, because an engine input is timed from the clock at its root and the
  macro's whole insertion (58 ps at BC in the fetcher) adds to its hold.

The refiner and the fetcher take the most buffers for their size. These
are their figures on the RTL of release 1.1, from the hold cause report of
a layout before and of one after inputs were timed from their capture pins.
Endpoints and misses are those of the second.

.. list-table::
   :header-rows: 1

   * - unit
     - paths
     - endpoints
     - buffers before
     - buffers after
     - missed without buffers (ps)
   * - refiner
     - flop to flop
     - 9,694
     - 16,201
     - 16,329
     - 4.7
   * - refiner
     - unit input to flop
     - 2,519
     - 12,757
     - 11,207
     - 58.7 (69.5 before)
   * - refiner
     - flop to macro
     - 2,242
     - 2,131
     - 2,416
     - -7.7
   * - refiner
     - all
     -
     - 31,095
     - 29,966
     -
   * - fetcher
     - engine input to macro
     - 641
     - 1,413
     - 1,415
     - 103.2
   * - fetcher
     - flop to flop
     - 857
     - 800
     - 802
     - -5.4
   * - fetcher
     - unit input to flop
     - 233
     - 708
     - 664
     - 55.4
   * - fetcher
     - all
     -
     - 2,996
     - 2,956
     -

In the refiner, the snapshot register takes 10,154 buffers (2,092 bits,
each missing 63.8 ps) and the delay lines of the fit's tags and operands
(``tag_delay_r``, ``u_fit.solve_delay_r``) take 8,253. The snapshot store
behind the register takes 2,161, since its write data leave flops that the
tree clocks 38 ps after the macros. Before the change the snapshot inputs
were timed from a flop 10 ps ahead of their own on average, and the refiner
missed hold at BC by 1.2 ps (``i_cand`` into ``snap_r``), 24.6 ps after that
flop. In the fetcher, the R data written straight into the read buffer
macros take 1,410 buffers (103.9 ps each: 58 ps of insertion, 58 ps of
hold and the uncertainty, less the 20 ps min delay and the wire), and the
stripe command register 622. The fetcher's tree spans only 6 ps at BC, so
the change of reference leaves it as it was.

A register in front of the fetcher's read buffer would not help, because
its flops sit 107 ps into the tree against the macros' 58 ps.

Over the fourteen units laid out for release 1.1 (all but the descriptor),
197,305 hold buffers were left in the routed designs. Paths from flop to
flop take 73% of them, unit inputs 22%, macro inputs 4% and engine inputs
1%. Most flop-to-flop paths meet hold without a buffer but not the repair
margin, so a raised margin raises the count of the whole unit. The filter
bank, whose repair aims at 30 ps, took 65,652 buffers, against 21,993 at
10 ps, where its pixel inputs missed hold after routing.

A port that carries a setting held static through a pass (frame
parameters, kernels, thresholds captured at frame start) may be excepted
with a false path from the port. These exceptions are listed one per line,
each with its reason, in the section "STATIC SETTINGS" at the end of
``syn/skr_sift.sdc``. No other timing exception is allowed.
