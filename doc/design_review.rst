Design review
=============

The plan was reviewed before design work by reviewers who had no part in
it. They worked concrete cases through it step by step, recomputed its
budgets and reported only faults they could show. A second reading of the
plan against the requirements added cases 13 to 17, the review of the
record merge added cases 18 to 22, faults that later tests found in
the specification itself are cases 23 to 25, the layout closure added
cases 26 to 29, and the review of the descriptor matcher's plan added cases
30 to 37. Each row gives the
failing case, its severity, the fix now in the specification (or the reason
for none) and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - 1920x1080 with four octaves gives octave 3 at 240x135. The window
       memory stores 2x2 quads, so row 134 waits for a row 135 that never
       comes and the frame hangs, or reads a stale slot.
     - serious
     - The last row of an odd-height stripe is stored with the missing quad
       row copied from it, which matches the clamp rule. Every stripe's
       first stored row has an even counter value.
     - ``test-window`` (odd-height stripes of octave 3 of 1024x216, the
       copied row completing the stripe), ``frame_blobs_128x88_octaves4``
       (16x11 last octave with a keypoint) and ``frame_pyramid_384x216_s64``,
       ``_s256`` (48x27)
   * - 2
     - 4K octave 2 with w_s = 512. With the stored-row counter running on
       across stripes, 44 rows can cover two tile rows of one stripe and one
       of the next, 736 queued keypoints against 512 entries.
     - serious
     - Tiles are 64 x 32, the tile cap is 16, and each stripe's first row
       takes the next multiple of 32 on the counter. 44 counter values then
       touch at most three tile rows, 384 entries. An assertion checks the
       bound.
     - the queue-bound assertion of ``skr_kp_queue`` in every top-level
       test, ``frame_dense1024_budget4``, ``frame_dense_1024x88_s512`` and
       ``_s128`` (dense keypoints across a short last tile row at every
       stripe turnaround)
   * - 3
     - Budget N = 4 with 32 keypoints per tile. Orientation and descriptor
       work on keypoints that are later discarded cost about 387 clocks
       per written record.
     - serious
     - The budget selects keypoints before orientation. A keypoint waits at
       the head of the queue until its tile is complete, which the 32-row
       tile allows inside the 80-row window.
     - ``frame_dense_budget4``, ``frame_dense1024_budget4``,
       ``frame_mixed_budget4_octaves2`` against the model, ``test-select``,
       and ``perf-budget`` (clocks per record on a budget-bound scene)
   * - 4
     - A 128x64 frame with A at (100, 10) and B at (20, 40). w_s = 64
       writes B then A, w_s = 128 writes A then B, so with one free ring
       slot the two widths keep different records.
     - serious
     - Superseded by the record merge (rows 18 to 22). Records of a pass
       now reach the ring in raster order of their detected rows, so both
       widths write A before B and keep the same record.
     - ``frame_widths`` (one scene at every legal width, the rings
       compared byte for byte), ``frame_border_w64`` to
       ``frame_border_w512`` against the model's single order, and the
       model's own check that records and order agree over widths
   * - 5
     - After smoothing h[8] = h[9] = maximum. No bin is a strict maximum,
       so the keypoint is neither written nor counted. An all-equal
       histogram does the same.
     - serious
     - A peak is h[k] > h[k-1], h[k] >= h[k+1] and at least 0.8 of the
       maximum, so a plateau gives one peak at its first bin and the
       parabola gives its midpoint. No peak at all is a counted drop.
     - ``test-orient`` (plateaus, a flat frame, no-peak drops against the
       model) and the counter identities checked in every top-level frame
       test
   * - 6
     - Every read took a 4 x 4 quad block from all 16 banks while a row
       pair needs 222 write clocks in 4 banks, so reads got 64% of clocks
       and a keypoint took about 202 clocks.
     - serious
     - Quads map to bank (qx + 4 qy) mod 16. Reads enable only the banks
       their footprint needs, and writes wait in per-bank queues for banks
       the read leaves idle.
     - ``test-window`` (0.998 reads a clock with writes streaming) and
       ``perf-kp`` (clocks per record on a keypoint-bound pass while the
       front streams)
   * - 7
     - A ring of 1,024 ends a frame at index 900, then a ring of 256 is
       staged and started. Every record lands outside the new ring.
     - serious
     - Indices are cleared when the ring changes at frame start. A read
       index write at or above the size is ignored and flagged.
     - ``regs`` (read index range), ``staged`` and ``ring_shrink`` (a new
       ring begins from indices of 0) and the testbench check of every
       record address
   * - 8
     - Abort between the two bursts of a record split at 4 KB leaves the
       visible index stuck. SLVERR on record 28 and OKAY on 29 could let
       the host read a failed record.
     - serious
     - A record's bursts are atomic. At the end of a stopped frame the
       issued index returns to the visible index and later records are
       counted as error drops.
     - ``abort_mid_record`` (an abort between the two bursts of a record
       split at 4 KB), ``stop_write``, ``stop_write_split`` (SLVERR on the
       second burst), ``stop_write_decerr``
   * - 9
     - A relocated centre with H = 0 passed a strict ``<`` singularity test
       and reached the reciprocal with a zero input.
     - minor
     - The test is ``<=``, and the reciprocal's output for zero is defined
       and never used.
     - ``test-refine`` (zero Hessian, near-singular at the limit and one
       either side)
   * - 10
     - A DoG row 0, +100, -100, 0 gives a maximum and a minimum in one
       clock. A freeze raised then arrives too late while several snapshots
       leave the window, so candidates are lost depending on timing.
     - serious
     - Extremum flags are computed ahead of capture, so the freeze lands
       before the clock with several candidates reaches capture, which
       writes one snapshot per clock.
     - ``frame_adjacent_128x64_s64`` and ``_s128`` (a maximum and a
       minimum in one clock, against the model) and ``test-detect`` (up to
       four candidates in one pair, same-level pairs)
   * - 11
     - 13,852,800 / 1.97 + 8,000 x 140 = 8,151,878 clocks exceeds 85% of a
       60 fps frame (8,145,833).
     - serious
     - The orientation lattice is 11 x 11 (36 read clocks). The design aims
       at 1.98 pixels per clock and 125 clocks per keypoint, 7,996,364
       clocks.
     - ``make perf`` (``perf-front``, ``perf-kp`` and ``perf-merge``)
   * - 12
     - The even-row staging buffer of the window memory (28 Kbit) was
       missing from the memory budget.
     - minor
     - Added to the memory table.
     - none needed
   * - 13
     - Budget N = 8 and 30 accepted keypoints in one tile, the 14 strongest
       after the first 16. A tile cap applied before the selector drops
       exactly the strongest ones.
     - serious
     - With the budget on, every accepted keypoint of the tile competes and
       the tile cap does not apply. It bounds the queue only with the
       budget off.
     - ``test-select`` (a tile whose strongest keypoints come last) and the
       budget frame tests against the model
   * - 14
     - A held start with a new ring clears both indices as soon as the
       running frame ends, before the host has read that frame's final
       write index.
     - serious
     - A pending start whose ring differs from the current ring waits with
       ``DRAIN_WAIT`` until the read index equals the write index, and only
       then begins and clears both.
     - ``staged`` (a held start with a new ring waits with
       ``DRAIN_WAIT``)
   * - 15
     - A nearest-bin orientation vote turns a one-LSB difference into a
       16-degree error when the heaviest gradients lie midway between two
       bins.
     - serious
     - Each gradient's weight is divided linearly between its two nearest
       bins in the RTL and both models.
     - ``test-orient`` against the model, which splits every vote, with
       the ``valley_96x96`` keypoints whose every vote lies exactly between
       two bins
   * - 16
     - The plan did not say whether an abort or an AXI error cancels a held
       start, so a driver freeing its buffers after an abort could see the
       held frame write into them.
     - serious
     - A stop cancels a pending start and sets ``HELD_CANCELLED``. The
       engine is idle, with nothing pending, when ``DONE`` is raised.
     - ``stop_abort_held``, ``stop_read_decerr`` (a stop with a held
       start)
   * - 17
     - A shrunken ring (8,192 to 4,096 records with a write index of
       5,000) met both the clear-on-change rule and the index range check,
       and the range check refused the start forever.
     - serious
     - A changed ring begins from indices of 0, and the index range check
       applies only when the ring is unchanged.
     - ``ring_shrink`` (8,192 to 4,096 records with both indices at 6,432)
       and ``ring_shrink_wait`` (the same start waiting with ``DRAIN_WAIT``
       until the host drains)

Review of the record merge
--------------------------

Keeping raster order only within a stripe left the ring's contents
dependent on the stripe width, so the plan was changed to stage each pass's
records in memory and merge them into raster order of their rows. A
reviewer who had no part in the change read the requirements and the
amended plan. Row 4 is superseded by it. The rows below continue the
numbering of the table above.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 18
     - A 4K frame with the budget off gives 18,000 records in octave 0
       against a staging capacity of 16,384. Staging fills in stripe 6 at
       w_s = 512 and in stripe 54 at w_s = 64, so a keypoint at
       (3480, 1500) is kept at one width and dropped at the other.
     - serious
     - Overflow is decided for the pass as a whole. Past the capacity no
       record of the pass is merged, every one is counted in
       ``CNT_DROP_STAGE`` and ``ERR_INFO.STAGE_FULL`` is set. The record
       count of a pass does not depend on w_s.
     - ``stage_full_s128`` and ``stage_full_s512`` (pass 0 one record over
       the capacity, pass 1 merged, then a capacity equal to pass 0) and
       the model check at two widths
   * - 19
     - 6,000 records of octave 0 reach a ring of 1,024 within about 66,000
       clocks, far faster than a host drains them, so about 5,000 are
       dropped where the stripe-by-stripe design spread them over the
       pass.
     - serious
     - The specification asks for a ring that holds a pass or a host that
       keeps up, and every drop is counted. The engine still never waits
       for the host.
     - ``ring_full_merge`` (a ring of 64 against 766 records and a slow
       host, the records taken in the model's order and the ring-full
       drops making up the rest)
   * - 20
     - 100 records staged, a ring of 64 and no host reads. 63 are written
       and 17 dropped for a full ring, then an abort counts the 37 not yet
       visible as error drops, 117 in all. Keypoints still queued at the
       abort are counted nowhere.
     - serious
     - Every record or keypoint that will not reach the ring is counted
       once. Ring-full drops are not counted again. Issued records that are
       not visible, staged records not yet picked and records finished
       after the stop are error drops, and keypoints still inside the
       units go to ``CNT_DROP_KP_STOP``.
     - the ``merge_stop_*`` tests (SLVERR and DECERR on a staging write, a
       staging read and a ring write, an abort in each phase, an abort
       after ring-full drops), each checking both identities before a
       clean frame
   * - 21
     - Staged records lie outside the ring, and a staging range placed
       inside the octave 1 base buffer corrupts pass 1 and its records
       while every response is OKAY.
     - serious
     - A start whose staging range overlaps the ring, a base buffer in use
       or the input image is refused (codes 14 to 16).
     - ``stage_overlap`` and ``stage_overlap_header`` (each overlap
       refused, touching ranges accepted), ``regs``, and the protocol
       checker's region check of every write in every top-level test
   * - 22
     - A copy buffer slot held from its read address to its last W beat
       gives c_m of at least (L + 18) / 8. With L = 140 the frame estimate
       is 8,154,364 clocks, over the limit.
     - minor
     - A slot is freed once its data has passed to W, so c_m is about
       max(9, (L + 9) / 8). The budget assumes a mean read latency of 64
       clocks.
     - ``make perf`` (c_m on a 1024x256 pass of four stripes at a mean
       read latency of 64 clocks)

Faults found in the specification by later tests
------------------------------------------------

These cases were found by tests and proofs of the finished engine, but the
plan could have shown them.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 23
     - The ring is full at record 6 and the host writes ``RING_RD`` = 7 in
       the clock record 6 is read from staging, before it is visible. The
       engine took the index, so its count of records held by the host fell
       below the records issued but not yet visible, and the ring writer's
       property that the visible index never passes the issued one
       failed.
     - serious
     - A ``RING_RD`` write may not pass ``RING_WR``, both as they stand
       before the clock of the write. A write outside that range is ignored
       and sets ``ERR_INFO.RD_INDEX``, like an index at or above the ring
       size.
     - ``meet_ring_rd``, ``ring_rd_visible`` (a write in the clock a record
       becomes visible, one clock early and on time), the ring writer's
       bound properties in every top-level test
   * - 24
     - adjacent_128x64, octave 1, level 1: the integer DoG samples at
       (39,10) and (38,11) are both -4789, so the strict extremum test
       refuses both and the double model's keypoint at (39,10) is lost.
       Such ties cost 24 of the 64 keypoints missed on the team's scenes.
     - minor
     - None yet. A tie-break toward the earlier sample in detection order
       keeps one candidate and meets the accuracy targets, but the
       requirements ask for a strict extremum, so the change waits for a
       decision on that requirement. Listed as a known issue.
     - ``make accuracy`` (both pools), ``make accuracy-misses``
   * - 25
     - Dense keypoints in the first rows of a stripe of 1024x88. The plan
       bounds the keypoint queue by queued keypoints lying within 44
       consecutive counter rows, but the reserve of a keypoint in the first
       34 rows of a stripe is clamped to the stripe's first row, and the
       queued keypoints spanned up to 49 rows.
     - minor
     - None needed in the RTL. The queued keypoints still touch at most
       three tile rows, because the window then holds only rows 0 to 79 of
       the stripe, so the bound of 384 entries holds. The verification plan
       and the proof now take the three tile rows as the rule.
     - ``a_kp_span`` bound into every top-level test
       (``frame_dense_1024x88_s128`` and ``_s512`` reach the clamp), and the
       keypoint queue's bound proof

Faults found in the plan by the layout closure
----------------------------------------------

These cases came out of laying out every unit on its own and timing the
synthesized engine as a whole. The plan's port budgets and memory shapes
caused them, and the last one is a case that the plan named but no
top-level test reached.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 26
     - Every unit port was timed as if it faced the registered bus fabric,
       with inputs arriving at 20% of the period and outputs due 20% before
       the next edge. The budgets of a path through several units then
       added up to more than one period, so a path across three units met
       every unit layout and failed in the whole engine. The whole-engine
       check found the refiner's ``tail_r`` through the candidate queue's
       read side to the selector's ``rows_done_r`` at -724.7 ps.
     - serious
     - Unit ports are timed against a virtual clock (``unit_clk``) that
       stands for the neighbouring unit. An output must leave within 25%
       of the period and an input arrives at 35%, so no path from an input
       port to an output port of a unit can pass, and every boundary is
       registered in the RTL. Engine ports keep the fabric budget. A port
       that carries a setting held through a pass may be excepted in
       ``syn/skr_sift.sdc`` with its reason.
     - ``make pnr`` (every unit with the new budgets at WC and BC) and
       ``make synth`` (the whole-engine check)
   * - 27
     - The port budgets kept no share of the period for the wire between
       two units and the skew between their clock pins, and hold at a unit
       port was checked against the same fabric figures, so a boundary
       path that met both unit layouts could still fail setup or hold once
       the units were joined.
     - serious
     - The 10% of the period (174 ps) between an output's 25% and an
       input's 35% is kept for the wire and the skew. Hold is budgeted
       apart from a skew limit of 50 ps between clock pins and a fastest
       clock-to-output of 30 ps at BC, so an input may change 20 ps before
       its own edge and an output no earlier than 20 ps before the
       neighbour's edge. Hold is
       repaired in the receiving unit.
     - ``make pnr`` (every unit with the new budgets at WC and BC) and
       ``make synth`` (the whole-engine check)
   * - 28
     - The 1R1W arrays were mapped to ``fakeregfile_128x64`` and
       ``fakeregfile_64x64``, whose pins the router could not reach. The
       detector, stripe fetcher, selector, keypoint queue and record merge
       ended with 1,245, 117, 1,322, 1,406 and 357 router violations at
       these pins, and full halos, lower utilization and macros in columns
       did not clear them. The refiner's ``fakeregfile_32x46`` arrays
       routed clean.
     - serious
     - Every 1R1W array now maps to ``fakeregfile_32x46``. The keypoint
       queue, the only FIFO whose halves exceed the flop limit, is two
       one-port ``fakeram7_256x256`` halves by pointer parity, with a side
       register for a write that meets a read in its half. The engine
       holds 416 macros instead of 203, and no unit lost throughput.
     - ``make pnr`` (no router violation in any unit) and ``make perf``
   * - 29
     - A row with an odd number of column pairs puts one more access on a
       half of the filter bank's base line buffer than it has clocks, and
       the filter bank parks that write-back in a side register. A legal
       frame reaches it only in octave 3 when the width divided by 16 is
       odd (720 columns give octave 3 90 columns and rows of 101 pairs),
       and only the filter bank's own testbench had such rows.
     - minor
     - Two four-octave top-level tests of ``pyramid_384x216`` cropped to
       208 columns, whose octave 3 is 26 columns wide with rows of 69 pairs
       and holds 9 of the frame's 13 records. Each test checks from the
       frame's geometry that octave 3 alone has odd rows.
     - ``frame_pyramid_208x216_s64`` and ``_s128`` against the model

Review of the descriptor matcher
--------------------------------

The matcher is a block of its own with its own plan. One reviewer with no
part in it read the requirements and that plan and worked jobs, limits,
errors and budgets through it. The clock count of a relocalization
(100,000,000 clocks for 8,000 queries against 100,000 entries), the bytes
read (about 206 MB), the query store layout, the bit widths and the update
interval at one slot row came out as the plan states. Cases 30 to 36 are
that reviewer's, each fixed in the plan before the RTL was written. Case 37
was found while the sequencer was written against the specification.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 30
     - Q = 64, N = 100,000, stop in mid-run. Up to 16 map entries stay in
       the map FIFO and the entry buffers, and a stop in mid-drain leaves
       results in the write buffer. The next job takes the stale entries as
       its entries 0 to 15, and its first burst writes the old job's
       results at its own result base, so it ends done with wrong results.
     - serious
     - After a stop or an error the matcher drains every outstanding R
       beat, completes every started burst and collects every B, then
       flushes every queue, register and valid bit of the datapath before
       ``BUSY`` falls.
     - ``stop_load``, ``stop_run``, ``stop_drain``, ``stop_write`` (and
       ``_s``), the read and write error tests, each followed by a start in
       the first clock after the job ends, against the model
   * - 31
     - Reset of the matcher alone with eight reads outstanding and a write
       burst five beats in. A job started right after reset has its first W
       beats complete the old burst and takes the old job's R beats as its
       own.
     - serious
     - The block has one clock and one reset, so its AXI subordinate is
       reset with it, as for the engine. A host ends a job without reset by
       a stop.
     - ``reset_load``, ``reset_run``, ``reset_drain``, ``reset_write``
       (and ``reset_write_s``), each with an APB access and a start in the
       first clock after reset
   * - 32
     - Four bursts of Q = 64 get OKAY, SLVERR, OKAY, OKAY. A count of
       results written with OKAY reads 48, and software trusts results 16
       to 31, which were never written.
     - serious
     - ``CNT_RESULTS`` is the one count of written results and stops at the
       first burst without OKAY, so results 0 to ``CNT_RESULTS`` - 1 are
       valid in every outcome.
     - ``write_error_first``, ``write_error_middle``,
       ``write_error_last`` (and ``write_error_middle_s``), ``CNT_RESULTS``
       against the model
   * - 33
     - Q = 513: pass 1's map reads fill the map FIFO near the end of run 0,
       and a map burst that waits for room at the head of the arbiter holds
       back pass 1's query loads, which run 1 waits for.
     - minor
     - The arbiter chooses only among requests whose room is reserved, and
       a ready query load goes first.
     - ``sets_pass``, ``multipass_slow`` (and ``_s``) under slow memory
       with the cycle watchdog, and ``test-match-rd``
   * - 34
     - With ``R_BASE`` 0x80 into a 4 KB page, the burst of results 504 to
       519 spans passes 0 and 1, and results 504 to 511 wait in the write
       buffer through run 1. A stop or read error in pass 1 then loses
       them.
     - minor
     - Write bursts end with each pass's drain.
     - ``random_upsets`` (jobs of up to six passes with result bases at
       random 16-byte offsets in a page, each with a read error, a write
       error or a stop in a random pass, ``CNT_RESULTS`` against the
       model) and ``test-match-out`` (bursts closed at a page end and at a
       pass end from a result base that is not page aligned)
   * - 35
     - At U = 1 the map FIFO is written and read every clock, which a FIFO
       in one one-port macro cannot do, so the array is busy at most half
       the time.
     - minor
     - The map FIFO is the common FIFO, two one-port halves by beat parity
       with a side register.
     - ``make perf-match`` (busy fraction at U = 1) and ``test-match-map``
   * - 36
     - A stop ends the job with no interrupt source set, so a driver waiting
       for the interrupt waits forever. A W beat sent before its AW could
       also be left without an address by a stop.
     - minor
     - Every job ends with ``DONE``, stopped or failed included, and the
       status says which. W never leads AW, and a burst is started when its
       ``AWVALID`` rises.
     - ``irq``, the stop tests with the interrupt enabled, and the
       matcher's AXI checker (W never ahead of AW) in every test
   * - 37
     - N = 2 (a sweep of 16 beats) and eight passes. Under the rule that a
       sweep starts once the last sweep's reads are issued, all eight
       sweeps are read at the start while load 1 waits for run 0. A read
       error in sweep 5 stops every later read, so loads 1 to 4 never
       arrive and the passes before the failing one cannot be written.
     - serious
     - Sweep p also waits until load p - 1 is done, so every read of an
       earlier pass comes before the sweep's first read.
     - ``read_error_ahead`` (N = 2 and eight passes, a read error in
       sweep 4) against the model
