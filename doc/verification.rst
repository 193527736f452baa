Verification plan
=================

We check the engine at the top level against a bit-exact C model of the
algorithm specification, called from the testbench over DPI-C, and check
the model in turn against a double-precision NumPy model and SciPy's
ndimage filters. The filter bank has a testbench of its own, and the
refiner and descriptor unit will get theirs when they are built. The model
and the tests are written from the specification alone. Where a test and
the RTL disagree, the specification decides which is fixed.

Environment
-----------

- The AXI4 subordinate model is backed by a sparse memory in C that the
  model reads too. It adds random latency and backpressure on every channel
  from a fixed seed and can answer a chosen burst with SLVERR or DECERR.
- A protocol checker with concurrent assertions watches the AXI ports
  (burst length and size, 4 KB boundaries, outstanding reads, handshake
  stability, ``WLAST``). It places every write by its address in the ring,
  the staging range or a base buffer and requires the whole burst to lie in
  that region. It takes the pass and the phase from the traffic itself: a
  stripe read of the input or of base buffer o opens pass o, and a staging
  read shows that the merge has begun. Base writes must go to the buffer of
  octave o + 1 and staging writes must come before the merge. A ring write
  must find no staging or base write of its pass still waiting for a
  response, a new pass must find no write at all waiting, and stripe reads
  and staging reads must never be outstanding together.
- An APB4 bus-functional model, and a host model that drains the ring with
  random delays.
- Every test lends the engine a staging buffer of 16,384 records, placed
  away from the input, the base buffers and the ring, and starting 96
  bytes before a 4 KB boundary so that record 0 is split.
- A scoreboard compares every record the host takes, in order, with the
  model's records, and every counter at the end of the frame. The counter
  identities with ``CNT_DROP_STAGE`` and ``CNT_DROP_KP_STOP`` are checked
  at the end of every frame, stopped or not. The model can
  also list each detector candidate as a record of its own, with flag bit 0
  set, for checks of the front alone. For a host that takes no record
  during a frame, it applies the ring rule to the counters, so the
  ring-full drops of a small ring are predicted too.
- Every test has a cycle watchdog, runs with assertions on and a seed
  (see below), and ends with a pass and fail count.
- The testbenches release ``i_rst_n`` at the last reset edge, and
  ``disable iff`` reads its current value, so that edge starts an attempt
  on the values from before the reset. An assertion of the RTL or of a
  checker therefore also samples ``i_rst_n`` in its antecedent when its
  check reaches a later clock or a signal that is off in reset. Without it
  a reset of one clock fires the assertion although the design is right.

The same testbench runs in the simulator and in Verilator, which also
gives line and branch coverage.

Seeds
-----

A top-level test takes one seed, ``TOP_SEED`` (1 unless given). It seeds
three streams of the testbench's own generator: the memory model's latency,
backpressure and response gaps, the host's pauses and batches along with
the choices that a stop test makes (the record or burst that it hits, the
clocks before an abort), and the APB fill of ``PPROT`` and of the write data
of reads. It also seeds the engine's start state. The simulator starts
every flop below ``skr_sift`` at a random value drawn from it, except in the
tests of ``TOP_FOUR_STATE``, which start from unknown values, and Verilator
randomizes every variable from it (``+verilator+seed``).

No top-level test is fully deterministic. The tests with steady traffic
(``meet_done_w1c``, ``meet_ring_rd``) still take their host pauses, APB
fill and start state from the seed, so every test of the list runs on
every seed.

- The checks run every top-level test on seed 1 in Verilator
  (``test-top-verilator``) and all but the longest in the simulator
  (``test-top``). The tests of ``TOP_VERILATOR_ONLY``, those whose
  simulator run took 58 s or more, run in Verilator alone there, and the
  README lists each with its time. Coverage is read from these runs.
- ``make regress SEEDS=N`` runs the whole list on seeds 1 to N in both
  simulators (``REGRESS_TESTS`` narrows the list). Each run leaves
  ``build/top/regress/sim/TEST.SEED.result`` or
  ``build/top/regress/verilator/TEST.SEED.result`` with its log beside it.
  The target prints every failed run with its test and seed, then
  ``regress on seeds 1 to N: P passed, F failed``, and fails unless every
  run passed. A run that left no result counts as failed. It is not part
  of the checks.

Seed 2 ran in the checks of release 1.0 and took 132 CPU-minutes of both
simulators, which pushed the checks past CI's time on two cores. From
release 1.1 it runs in ``make regress`` alone.

For planning a regress, the list of 82 tests on seed 1 at two jobs, with
the machine's load average near 30 on eight cores, took 2,083 s of
simulator runs (25.4 s a test, 91 s at most) in 1,043 s of wall time
(``test-top``), and 3,325 s of Verilator runs (40.5 s a test, 220 s at
most) in 2,505 s of wall time with its three builds
(``test-top-verilator``). A seed of both simulators is then about 5,400 s
of runs, so six to ten seeds take 9 to 15 hours on one job and about 1.1
to 1.9 hours on eight under such a load.

The regress of release 1.0 ran seeds 3 to 6 of the whole list in both
simulators (``make regress SEED_FIRST=3 SEEDS=6``): 656 runs, 656 passed,
in 88 minutes at six jobs on a machine that other runs held as well. It
ran on the release RTL before the ``VERSION`` constant was set, the one
line in which the two differ. Seeds 1 and 2 are those of the checks, which
ran on the release RTL itself (``.ci/run``), so every top-level test
passed on seeds 1 to 6 in both simulators. An earlier regress over seeds 1 to 4 had failed every test
that starts from a random state on some seeds, because the RAM wrapper's
assertions fired in the first clock of reset while enables came from
unreset pipeline flops. Those assertions now start after reset.

Model checks
------------

- Every scale image of the C model lies within one LSB of SciPy's
  double-precision correlation with the same coefficients.
- The double model is the accuracy reference for keypoints and
  descriptors (97% of its keypoints within 1/8 sample and 2 degrees, at
  most 3% extra, 99% of descriptor bytes within one). ``make accuracy``
  prints the figures of each scene and checks the targets on two pools,
  every scene and every scene but the dense ones (``dense_*``). The dense
  1024x256 scene holds most of the keypoints and would hide a miss on the
  others, so the run fails when either pool misses a target.
- ``make accuracy-misses`` lists every keypoint of the double model that
  the bit-exact model misses, with the step where the two part: a tie or
  a changed order among the integer DoG samples, the refiner's outcome
  beside that of a real-arithmetic fit on the model's own DoG, a position
  off by more than 1/8 sample, a record in place at another angle, or no
  record where the model refined one (tile cap or no orientation peak).
  It is a listing for diagnosis and checks nothing.

Test plan
---------

Tests that exist are named by their make target or by their name in the
top-level list of ``dv/dv.mk``. Tests marked "planned" wait for parts that
are not in the build yet.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``test-filter``
     - every sample of every scale exactly against an integer reference and
       the C model and within one LSB of SciPy, over random, flat, impulse
       and full-range images, random kernels and the identity kernel,
       random bubbles and freezes, narrow last stripes
   * - ``test-detect``
     - candidate snapshots in order against an independent reference, up to
       four candidates in one pair, same-level pairs, a full queue, bubbles
       and freezes, and a proof that no candidate leaves capture unwritten
   * - ``test-fetch``
     - the FIFO and RAM wrappers, stripe reads of all three formats with
       edge replication, 4 KB crossings and errors, the ring writer's full,
       split, error and rewind rules, and the base writer
   * - ``test-seq``
     - pass and stripe sequencing, the stop path order (stop, flush,
       rewind, done), held starts, overruns and cancellation, over 2,000
       random frames
   * - ``test-recip``, ``test-refine``
     - the reciprocal and every refiner outcome and field exactly against
       the model, zero and near-singular Hessians, relocation in each axis,
       a run of back-to-back relocations, unstable fits, both sides of the
       contrast and edge limits
   * - ``test-arith``
     - both CORDIC modes and the reciprocal square root exactly against the
       model over their whole input ranges
   * - ``test-window``
     - every bilinear sample against the specification's formula, clamped
       and repeated points, odd-height stripes, the retention freeze and
       read throughput with writes streaming
   * - ``test-select``
     - kept keypoints in order and both drop counts of the budget and
       cap-only builds of the selector core against a reference of the
       selection rule, with
       ties, dense tiles, stalls and a flush in mid-stream. The selector
       control and the keypoint queue run beside them, each against a
       reference of its own rules in every clock (rows done, stripe end,
       release, tile cap, reserve), and each is flushed in mid-traffic and
       must then be in its reset state. A keypoint queue flush within a
       tile row is followed by a dense tile row at the same stored row,
       which a surviving tile count would cut short. The candidate rows
       run beside them too, against a reference of the candidates held
       from detection to result (stripe base, reserve, oldest candidate,
       idle), with both lists filling and flushes in mid-traffic. The
       selector unit around these parts runs only in the top-level tests
   * - ``test-orient``, ``test-desc``
     - orientation jobs and whole records exactly against the model, with
       plateaus, flat frames, border keypoints, rotated lattices and every
       kind of stall
   * - ``test-orient`` on ``valley_96x96``
     - keypoints whose every vote lies exactly midway between two bin
       centres (45 or 225 degrees), one of them with a peak on each side
       of the valley. The testbench's own histogram checks that every vote
       of these keypoints is split in half
   * - ``frame_*``
     - 64x64 to 1024x256, 8-bit and 10-bit, stripe widths 64 to 512 with
       narrow last stripes, calm to harsh bus traffic, a ring that wraps and
       one that fills, two octaves with the base buffer checked, the build
       without the descriptor, every record and counter against the model
   * - ``frame_flat_64x64``
     - a flat frame, where every gradient is zero and no record comes out
   * - ``frame_blobs_128x72_octaves4_s64``, ``_s128``,
       ``frame_blobs_128x88_octaves4``, ``frame_pyramid_384x216_s64``,
       ``_s256``
     - four octaves whose last octave has an odd height: 16x9, where no
       candidate fits the border rule, 16x11 with a keypoint in its only
       candidate row, and 48x27 with ten keypoints, the lowest at row 21
   * - ``frame_pyramid_208x216_s64``, ``_s128``
     - four octaves of ``pyramid_384x216`` cropped to 208 columns. Octave 3
       is 26 columns wide, so its rows carry 69 pixel pairs and the filter
       bank ends each of them with a write-back in its side register. No
       other octave of the frame has an odd count, and ``+ODD_PAIRS=3``
       checks that from the frame's geometry
   * - ``frame_checker_64x64_octaves4_s64``, ``_s512``
     - the smallest frame with four octaves, whose last octave is 8x8
   * - ``frame_checker10_128x64_octaves2``, ``_octaves4``
     - the full-range 10-bit checkerboard over two and four octaves
   * - ``frame_dense_1024x88_s512``, ``_s128``
     - dense keypoints past the tile cap across the short last tile row of
       every stripe (24 rows in octave 0, 12 in octave 1) and on into the
       next stripe
   * - ``peaks_ring_full_checker``, ``peaks_ring_full_blobs``
     - a keypoint with four orientation peaks whose first record takes the
       last free slot of the ring. The ring is sized from the model's
       records and the host takes nothing during the frame, so exactly the
       records before the keypoint and its first peak are kept, and every
       later record is counted in ``CNT_DROP_RING_FULL``
   * - ``budget_off_dense_128x64``, ``budget_off_dense_1024x88``
     - the build with ``BUDGET_EN`` 0 and ``BUDGET`` 4, where the tile cap
       applies. The model first shows that the selector would keep other
       records. Verilator runs these in a build of their own
   * - ``frame_dense_budget4``, ``frame_dense1024_budget4``,
       ``frame_mixed_budget4_octaves2``
     - the budget selector on dense tiles and over two octaves, against the
       model
   * - ``frame_border_w64`` to ``frame_border_w512``
     - a 640x64 scene with blobs across every 64-column boundary at each
       legal stripe width, against the model's single order
   * - ``frame_widths``
     - the same scene at all eight widths in one run, each frame in a ring
       of its own, every ring compared byte for byte with the first,
       including the free slot
   * - ``frame_merge_*``
     - merged frames of several stripes: 8-bit 1024x256 at 192 (narrow last
       stripe) and 256x256 with two octaves, 10-bit 1024x256 with two
       octaves and 128x128, under harsh and random traffic, and the build
       without the descriptor (``frame_merge_header``)
   * - ``stage_full_s128``, ``stage_full_s512``
     - a staging capacity one record short of pass 0, which is dropped
       whole while pass 1 is merged (``STAGE_FULL``, ``CNT_DROP_STAGE``),
       then a capacity equal to pass 0 with nothing dropped, at two stripe
       widths
   * - ``ring_full_merge``
     - a ring of 64 and a slow host against 766 records. The records taken
       follow the model's order, and with the ring-full drops they make up
       the model's count. A drop counted while ``STATUS.MERGE`` is set is
       required
   * - ``merge_stop_*``
     - SLVERR and DECERR on a staging write, a staging read and a ring
       write, in pass 0 or pass 1, an abort in the staging phase and in
       the merge phase of each pass, and an abort after ring-full drops
       with no host. Each checks the flags, the visible records against
       the bounds the stop allows, the counters of the passes that ran
       whole against the model, both identities, and a clean frame after
       it
   * - ``stage_overlap``, ``stage_overlap_header``
     - every overlap of the staging range with the ring, a base buffer in
       use or the input (8-bit and 10-bit sizes) refused with its code.
       Ranges that only touch, an unused base buffer and a capacity clamped
       to 16,384 run frames. The second test uses 16-byte records
   * - ``frame_adjacent_128x64_s64``, ``_s128``
     - a maximum and a minimum in one clock, against the model
   * - ``regs``
     - reset values, the error response of every address against the
       model's map, byte lanes of every writable register, read-only writes
       (the counters up to ``CNT_MERGE_CYCLES`` and every frame-end copy),
       W1C, every configuration check code 1 to 16, the read index range,
       ``BUILD`` version 1.2, and the copies of the first frame against
       its counters
   * - ``staged``
     - staged registers during a frame, held start and overrun, a new ring
       waiting with ``DRAIN_WAIT``, an abort of a waiting start
   * - ``copies_held_ring_full``
     - a frame of ``dense_128x64`` into a ring of 6 that the host does not
       read (75 record jobs, 70 dropped for a full ring) with a second
       ``START`` held while it runs. When ``o_irq`` rises every frame-end
       copy is read and compared with the model's counters of that frame,
       and again while the held frame runs. The held frame (``BUDGET`` 4,
       every record dropped) is then compared the same way, its copies also
       with its live counters, and a refused start and an abort while idle
       must leave both unchanged
   * - ``reset``
     - reset in mid-traffic, an APB read in the first clock after reset, a
       clean frame after it
   * - ``reset_keypoint_1``, ``reset_keypoint_4``
     - resets of one and of four clocks while orientation and descriptor
       jobs read the window memory, once during the fetch and once after
       the last input read. The points are taken from a first, undisturbed
       run of the frame that reads ``CNT_KP_CYCLES`` and
       ``CNT_FRONT_CYCLES`` every 32 clocks. A point lies in an interval in
       which the keypoint count rose by every clock, and for the second
       point the front count stood still. Each reset is followed by another
       frame (another scene, two octaves), whose first register write
       comes in the first clock after the reset and whose ``START`` follows
       its last register write. Its records and counters are checked
       against the model, and its AR and AW handshakes, every counter and
       the clock of ``DONE`` must equal those of its first run, which
       followed the first reset of the test. The run up to each reset is
       compared with the undisturbed run in the same way. Every run of
       either frame follows a reset and the same frames as its first run,
       and the memory is reseeded at a fixed clock of each run, so the
       traffic repeats. The second test runs under harsh traffic with
       other scenes
   * - ``stop_*``
     - abort, abort with a held start, SLVERR, DECERR and a wrong ID on
       reads and writes, an error on the second burst of a split record,
       an abort with a full candidate queue, each followed by a clean frame
   * - ``ring_shrink``, ``ring_shrink_wait``
     - a ring that shrinks below the indices of the last frame, begun at
       once after a drain and held with ``DRAIN_WAIT`` without one
   * - ``abort_mid_record``
     - an abort between the two bursts of a record split at 4 KB, whose
       second burst must still go out
   * - ``meet_frame_begin``
     - a ``CONTRAST`` write in the clock a frame begins, two clocks and one
       clock before and one clock after. A staged write and the ``START``
       right behind it fix the begin by the settle rule. The records show
       which value the frame used (the new one only for the write two
       clocks before),
       ``CONTRAST`` reads back the new value, and the frame after the
       write in the begin clock uses the new value
   * - ``meet_done_w1c``, ``meet_ring_rd``
     - a W1C of ``DONE`` in the clock it is set (the bit stays set), and a
       read-index write that frees a slot of a full ring in the clock of
       the staging read that the refused record had in a larger ring. The
       merge takes the ring slot in the clock after it picks the record,
       which cannot be timed from the ports, so the second test only shows
       that the decision is not taken at or after the staging read
   * - ``ring_rd_visible``
     - read-index writes in the clock ``RING_WR`` advances: one that frees
       the record made visible in that clock is ignored and flagged, and
       one that frees every record before it is taken
   * - ``make perf``, ``make accuracy``
     - the measured targets below, and c_m,
       ``CNT_MERGE_CYCLES`` / (``CNT_RECORD_JOBS`` - ``CNT_DROP_STAGE``), on
       a 1024x256 pass of four stripes with memory latency from 32 to 96
       clocks (64 on average)
   * - ``make formal``
     - the proofs listed under "Formal proofs"

Measured targets
----------------

Each figure is printed on a line that names it, and its make target fails
when the run fails or the figure misses its target. Every frame is checked
against the model as in the tests above.

.. list-table::
   :header-rows: 1

   * - figure
     - measurement
     - target
     - make target
   * - filter bank throughput
     - 2 ``CNT_FRONT_PAIRS`` / ``CNT_FRONT_CYCLES`` on ``cloud_1024x256``,
       one octave, stripe width 512
     - at least 1.9 pixels a clock
     - ``perf-front``
   * - clocks per keypoint c_kp
     - ``CNT_KP_CYCLES`` / ``CNT_RECORD_JOBS`` on ``dense_1024x256``, one
       octave, stripe width 512, ``CONTRAST`` 655
     - at most 160
     - ``perf-kp``
   * - clocks per record with the budget on
     - ``CNT_KP_CYCLES`` / ``CNT_RECORDS`` on ``dense_1024x256`` with
       ``budget4.set``, one octave, stripe width 512
     - at most 160
     - ``perf-budget``
   * - clocks per merged record c_m
     - ``CNT_MERGE_CYCLES`` / (``CNT_RECORD_JOBS`` - ``CNT_DROP_STAGE``) on
       a 1024x256 pass of four stripes, read latency 32 to 96 clocks (64 on
       average)
     - none of its own (the plan aims at 11), so ``perf-merge`` fails only
       when it cannot measure
     - ``perf-merge``
   * - accuracy of the RTL's records
     - the records the host takes in a frame of every scene at
       ``standard.set``, against the double model
     - as for the model checks
     - ``accuracy-rtl``

``CNT_KP_CYCLES`` counts the clocks in which the orientation or the
descriptor unit holds a job, waits for the window memory included. Each
orientation peak is a keypoint of its own, so the cost is taken per record.
On a pass where the keypoint queue never runs dry, these clocks are the
time the keypoint path needs, and the front streams alongside as far as the
queue lets it. ``perf-kp`` therefore fails unless the keypoint path is busy
in at least 90% of the frame's clocks before its merge phase, in which it
has no work. On a sparse pass the same ratio
counts each keypoint's whole latency and overstates the cost, which is why
the budget-bound figure is an upper bound. The dense scene gives about 1.6
records a keypoint, and the peaks of one keypoint share its orientation
work, so a scene of single-peak keypoints would cost more per record. Both
runs therefore also print the cost per keypoint before orientation splits
it, and the frame's clocks per record.

For ``accuracy-rtl`` the testbench writes each record the host takes to
``build/top/accuracy/SCENE.hex``, one line of 32-bit words in hexadecimal a
record, and ``dv/model/py/accuracy.py --dumps`` scores these files as it
scores the model's records.

Cover points
------------

- Every configuration check code except 10 refuses a start (code 10 is a
  guard that no start from the ports can fail).
- A record split at a 4 KB boundary, and the ring wrapping.
- A clock with two or more candidates, and the candidate queue raising the
  freeze.
- A stripe narrower than the stripe width.
- The fetcher underrunning (a bubble in the stream) and the freeze held for
  several clocks.
- ``DRAIN_WAIT`` set, a held start, a start overrun.
- A pass that overflows staging (``c_stage_overflow``).
- A ring-full drop during a merge (``c_ring_full_in_merge``).
- A stop in the staging phase and a stop in the merge phase
  (``c_stop_in_staging``, ``c_stop_in_merge``).

Coverage
--------

``make coverage`` merges the coverage files of every Verilator run that
``make test`` makes, top-level and unit, and fails when lines or branches of
the RTL in ``rtl/`` fall below 90% or a cover point was never hit. A point
counts as reached when any instance reached it in any run.

- A line is a source line that Verilator gives to a statement block or to an
  arm of a branch.
- A branch is an arm of an ``if`` (the implicit ``else`` included), a
  ``case`` item or an arm of a ``?:`` that Verilator instruments.
- The cover points above are ``cover property`` statements. Those of the
  merge sit in the testbench module, and the rest in ``dv/coverage``, bound
  into the sequencer, the ring writer, the capture control, the fetcher and
  the freeze in the top-level Verilator builds and in the unit builds that
  hold these modules. A bubble is a clock without
  a pair after a pair that did not end its stripe, while neither freeze nor
  stop holds the stream, and the freeze counts as held from its fourth clock
  in a row. Code 10 has no point, because the index rules keep both
  indices below the ring size and no start from the ports can fail that
  check. One more point (``c_every_code_listed``) stays unhit while a
  configuration check code after the last listed one has no point.
- An exclusion is a row of ``dv/coverage/exclusions.tsv`` with a file
  pattern, a line range, the kind (``line``, ``branch`` or ``all``) and its
  reason. A row that matches no point fails the target, so it must leave
  the table.

The target lists the figures per unit and in total, the cover point counts
and the files with the most points never reached, and writes every such
line and branch to ``build/coverage/uncovered.txt``.

Mutation testing
----------------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy
of the tree and runs the row's test on that copy. A row is killed when the
test fails, and a testbench's cycle watchdog counts as a failure. A copy
that does not build, a run past ``MUTANT_TIMEOUT`` (900 s) and a test that
fails on the unchanged tree are never kills, and each of them fails the
target. Every test first runs on the unchanged tree as its baseline,
unless ``make test`` passed it in the same make.

``dv/mutants/draw.py`` (``make mutants-draw``) draws the lines with shuf,
sorted into control and data lines, and gives each line one fault from the
fixed operator list of ``dv/mutants/mutate.py``. ``DRAW_FILES`` narrows a
draw to single sources and ``DRAW_TESTS`` names the test of a unit or a
file. The table only grows, and a row leaves it only when its line is gone
or it no longer builds. A row's line is found by its text, near its
recorded line number, so edits elsewhere in a file do not move it.

The table holds 46 rows, 22 in control logic and 24 in the data path:

- 28 rows over the fetcher, filter bank, detector, refiner, orientation and
  descriptor units, window memory and sequencer. They come from the first
  draw of 30, from which three rows left with their line or file, and one
  row drawn to replace them. Row 13 left when the sequencer's rewind
  output was registered and its line was gone.
- 8 rows over the record merge.
- 10 rows, 5 control and 5 data, over exactly the selector
  (``rtl/select`` and ``skr_select_ctrl.sv``), the keypoint path module,
  the keypoint queue, the candidate rows, the row retention and the
  arithmetic units (both CORDIC modes, the reciprocal square root, the
  pipelined multiplier and the refiner's reciprocal).

Rows 2 and 10 are waived as equivalent, with their reasons in
``dv/mutants/waivers.tsv``, which allows at most two waivers. Each of the
ten rows of the last draw was run against its test and killed, and the
other 37 were not run again with them.

Row 41 makes the candidate rows idle when either of their two lists is
empty. The engine reads that flag only in an AND with the detector's and
the refiner's own idle flags, which cover the same candidates, so the
top-level tests are not expected to see the fault. With the fault
applied, all 78 tests of ``test-top`` passed in the simulator. Its test is
therefore ``test-select``, whose candidate rows bench checks the flag in
every clock.

Formal proofs
-------------

``make formal`` runs SymbiYosys on small instances of the units where a
fault hides best from simulation: the order and ownership of queued words,
bursts and records, the ring rules, the merge's pick order and the progress
of both, the staging and base writers' bursts, the window memory's bank
rule and the keypoint queue's tile cap and bound. It prints one line per
proof with its result, method, depth and time, and fails when a proof
fails, stays undecided, runs out of time (``FORMAL_TIMEOUT``, 600 s) or
does not start. Cover tasks run with the proofs and must reach every
``cover`` of their property module, which shows that the properties are
not met vacuously. The target is part of the checks of every change.

Each proof has a wrapper in ``dv/formal`` (``fv_*``) that drives the unit's
inputs freely within its rules of use, and a property module
(``skr_*_props``) that holds every property twice: as an immediate
assertion, the form that Yosys reads, and as a concurrent assertion for
simulation. ``dv/formal/props_bind.sv`` binds the property modules into
every instance of their units, and ``dv/formal/props.f`` lists them. The
top-level tests and the unit tests that hold a bound unit (fetch, merge,
window, orientation, descriptor, refiner and selector) compile that list,
in the simulator and in Verilator alike, so a property that fails in any
of them fails the test. The write arbiter, ring writer, staging writer and
base writer proofs take their reset and the subordinate's rules from one
environment, ``fv_axi_wr_env.sv``: a response comes only for a burst whose
address and last beat were taken, and the ring writer's beats go only to a
burst whose address was taken. The capture proof of the detector has no
property module, because its two properties are the capture control's own
assertions (``a_no_lost_candidate``) and the candidate queue's overflow
assertion, which every detector and top-level test runs.

We check order by following one item that the solver chooses freely (a
pushed word, a granted burst, a record, a staged record) together with the
number of items ahead of it. Because the choice is free, the proof covers
every item. In simulation the choice is tied high, so each item is followed
as soon as the previous one has left.

.. list-table::
   :header-rows: 1

   * - unit
     - properties
     - method, size
   * - ``skr_fifo``
     - occupancy, ``o_full`` and ``o_empty`` exact, a flush that empties the
       FIFO over a push and a pop, and a chosen word that comes out once, in
       order and unchanged unless a flush drops it
     - PDR, unbounded, with flops at depths 3 and 4 and the RAM store at
       depths 4 and 5, two free data bits
   * - ``skr_skid``
     - valid, ready and data equal to those of a two-entry queue, so every
       beat comes out once, in order and unchanged, and the ready falls only
       while both entries are full
     - PDR, unbounded, two free data bits
   * - ``skr_axi_wr_core`` (the arbiter inside its port slices)
     - AW in grant order and sent once, W beats of a burst only from its
       owner, after its grant, unmixed and as many as its length, each B to
       the owner of the oldest burst without one, the error flags, no writer
       passed over twice, and a request that waits only while AW is busy or
       a burst limit is reached
     - k-induction, depth 3, with 4 bursts awaiting a response and bursts
       of 1 to 16 beats
   * - ``skr_ring_writer_core`` (the ring writer inside its port registers)
     - the slot rule and the ring-full drop, at most size - 1 records held,
       a visible index that never passes the issued one and moves only when
       the next record's responses were all OKAY and no earlier record
       failed, every burst inside the ring at its slot and split only at
       4 KB, a taken record on AW in the next clock, and beats that pass
       from the copy buffer to W unchanged, each burst as long as its AW.
       Progress: a taken record's first burst is accepted in the first
       clock after the take in which AW is ready, so within one clock
       while AW stays ready (``a_aw_progress``)
     - k-induction, depth 6, with rings of 2 to 6 records at any base, 4
       bursts awaiting a response, both record sizes
   * - ``skr_freeze``
     - every copy equals the OR of the requests ``FREEZE_LAT`` clocks
       earlier
     - PDR, unbounded, with 3 requests and 4 copies
   * - ``skr_merge_heads`` and ``skr_merge_tree``, picking as
       ``skr_merge`` does
     - picks sorted by row, then segment, then staging order, every staged
       record picked exactly once with its own row and segment, and no pick
       of an empty segment. Progress: in every 6 clocks in a row in which
       the merge holds a staged record not yet picked, is merging, has read
       room and is neither stopped nor overflowed, it picks at least once
       (``a_pick_progress``). The 6 clocks are the pick, two clocks of head
       refresh and the three stages of the min tree, and a cover reaches a
       pick on the sixth, so the bound is exact
     - k-induction, depth 4, with up to 6 records in 3 segments a pass
   * - ``skr_capture_ctrl``
     - no candidate leaves capture unwritten, and the queue never overflows
     - PDR, unbounded
   * - ``skr_stage_write``, burst shape
     - every burst at most 16 beats and never across 4 KB, its W beats as
       many as its AW length with ``WLAST`` on the last, also when W runs
       ahead of AW
     - PDR, unbounded, staging capacities of 1 to 6 records at any 16-byte
       aligned base, both record sizes
   * - ``skr_stage_write``, range and order
     - every burst inside ``STAGE_BASE`` to ``STAGE_BASE`` + capacity R, the
       first of a pass at ``STAGE_BASE`` and each later one where the last
       ended, until a stop
     - k-induction, depth 4, the same sizes, with the burst shape assumed
   * - ``skr_base_writer``
     - the same burst shape, and every burst inside the row segment of its
       row: segments at base + x0 and one pitch apart in row order, each
       xe - x0 bytes long, its bursts contiguous from its start
     - k-induction, depth 3, with a row buffer of 2 and a beat buffer of 16,
       stripes of up to 64 rows and 512 columns, any 16-byte aligned base
       and pitch
   * - ``skr_window``, bank arbitration
     - a read that goes enables exactly the banks of its mask, no bank is
       read and written in one clock, and a write waits only behind a read
       that wants its bank
     - PDR, unbounded, at full size (16 banks, write queues of 3)
   * - ``skr_window_read``
     - pixels of a read that fall in one bank want the same word, and that
       word is the one the bank is given
     - bounded, depth 7 from reset, at full size. Every value that the
       address pipeline samples (request, frame size, newest row pair, x0)
       is free in every clock, so each bank-stage state that a later clock
       can hold is already reached within this depth
   * - ``skr_kp_queue``, tile cap
     - every keypoint is queued or dropped, never both, and with the budget
       off the first 16 keypoints of a tile go on and every later one is
       dropped and counted
     - k-induction, depth 2, with the cap of 16 and a queue of 4
   * - ``skr_kp_queue``, bound
     - never more than 3 x columns x cap keypoints held in the push
       register, the FIFO and the output register together, and a push
       never finds the queue full
     - k-induction, depth 2, with a cap of 1, stripes of 2 tile columns and
       64 rows, an 8-bit row counter and a queue of 8 (bound 6)

The proofs assume the following rules of use. Each is checked elsewhere, as
named.

- A FIFO is never pushed when full or popped when empty (the FIFO's own
  assertions).
- A writer holds AW and W until they are taken and gives each burst as many
  beats as its length (the ring writer's proof, and the protocol checker of
  the top-level tests for the base and staging writers).
- The write arbiter offers W only to a burst whose address it has taken
  (its own proof), and a response comes only after a burst's last beat.
- The ring changes only when a frame begins with a new ring. The clear
  lasts one clock, comes while the ring writer is idle and without a slot
  request or an offered record, and clears the read index (the sequencer's
  and the register file's tests).
- The host moves the read index forward and never past ``RING_WR``. The
  register file ignores any other write (``a_rd_index_held`` of
  ``skr_regs``, and the top-level test ``ring_rd_visible``).
- A stop lasts until its rewind, which comes while the ring writer is idle
  (the sequencer's test and the ring writer's own assertion).
- The copy buffer offers a record only for a taken slot (the merge's unit
  test).
- Staging comes before the merge and numbers the records of a pass from 0,
  and the staged rows of one segment never decrease (``a_rows_in_order``
  in simulation).
- The staging range is 16-byte aligned, holds at least one record, changes
  only at a pass start with the staging writer idle, and the record count of
  a pass never wraps (the configuration check and the writer's own
  ``a_count_wrap``).
- The base writer sees each stripe open with a preroll row, x0 and xe fixed
  within the stripe (x0 16-byte aligned, at most 512 columns), rows
  announced in increasing order, and a row start only once the stripe's
  address sum has settled, which the 15 preroll rows allow. The freeze keeps
  its buffers from overflowing (the writer's own ``a_beat_room``,
  ``a_row_room`` and ``a_row_sum_ready``). After a stop the next sample
  opens a stripe with the writer idle.
- A window read keeps its four points within 5 pixels of each other on each
  axis and within 4,096 pixels of the octave origin, which the orientation
  and descriptor lattices meet, and frames are at least 8 pixels on a side.
- For the queue bound, each stripe's first row is a multiple of 32 on the
  counter and lies past every row of the stripe before it, keypoints come in
  order of their counter row (the refiner's order, ``a_tile_order``), the
  budget is off, and every keypoint that enters the queue lies in the tile
  row of the oldest one queued or in one of the two after it
  (``a_kp_span`` in simulation). That gives the bound of 384 at full size.
  The cap changes only across a flush.

In the proofs the RAM wrappers are replaced by small models with the same
read timing (``fv_ram_1r1w.sv``, ``fv_ram_sp.sv``), and the key store keeps
8 words, which the proof's record limit stays below. The write arbiter,
ring writer and merge proofs close by induction only with invariants that
tie the unit's registers to the property model, in ``fv_axi_wr_arb.sv``,
``fv_ring_writer.sv`` and ``fv_merge_pick.sv``. They must follow the unit
when it changes.
The same holds for the staging writer, base writer and keypoint queue
proofs (``fv_stage_write.sv``, ``fv_base_writer.sv``, ``fv_kp_queue.sv``),
whose invariants tie the row buffer, burst registers, length queue and the
queued entries to the property models. Both writers have one property
module, ``skr_wr_burst_props``, whose ``WRITER`` parameter adds the row
segments of the base writer or the record order of the staging writer to
the burst shape. For the shape it keeps the lengths of the bursts one
channel has finished ahead of the other. The staging proof removes the order
checks (``a_stage_*``) from its shape task and assumes the shape checks
(``a_burst_*``) in its order task. The window proofs
replace the RAM wrapper by ``fv_ram_sp_free.sv``, whose read data is free in
every clock, because the bank rule does not depend on the data. The
plan derives the queue bound from queued keypoints lying within 44
consecutive counter rows. That does not hold near the top of a stripe, where
the reserve of a keypoint in the first 34 rows is clamped to the stripe's
first row: bound into ``frame_dense_1024x88_s128`` and ``_s512``, a check of
the 44 rows failed, with spans of up to 49 rows in the first. The queued
keypoints still touch at most three tile rows there, because the window then
holds only rows 0 to 79 of the stripe, so the proof and ``a_kp_span`` take
the three tile rows as the rule. The
window read proof is bounded because induction over the six-stage address
pipeline, by k-induction with an invariant on every stage or by PDR, did not
finish within five minutes.

The write arbiter's proof closes by k-induction at depth 3 rather than
by PDR. PDR shares its time among the properties by the clock, so its run
time followed the load of the machine (440 s on a loaded one). The merge's
pick proof closes at depth 4, where its base case at depth 8 had run for
over seven minutes. The FIFO, freeze and capture proofs keep PDR, which
closes each of them within a minute.

Gate level
----------

``make gate`` runs the netlists of ``make synth`` in the simulator, with the
platform's behavioural cell models (their timing left out, so every cell has
zero delay) and our own models of the RAM macros from ``rtl/macros``. The
engine's netlist is synthesized with ``DESC_EN`` and ``BUDGET_EN`` set, and
the matcher's at 64 x 8. Each top is renamed and placed in a shell that
carries the block's name, ports and parameters
(``dv/gate/skr_sift_netlist_wrap.sv``, ``dv/gate/skr_match_netlist_wrap.sv``),
so the testbenches instantiate it as they do the RTL, and the shell refuses
any other build. Every flop of a netlist starts unknown, and nothing is
initialized.

The assertions inside the RTL and the cover points that the Verilator builds
bind into it do not exist in a netlist, so they are left out of these runs.
The checks at the ports remain: the scoreboards, the AXI protocol checkers
and the counter checks of the top-level testbenches, and the reset
testbenches below.

``make gate`` runs three targets for each block, ``gate-top``,
``gate-xreset`` and ``gate-xreset-planted`` for the engine and
``gate-match-top``, ``gate-match-xreset`` and ``gate-match-xreset-planted``
for the matcher. Each of them fails when the block's netlist
(``build/syn/top/skr_sift.v``, ``build/syn/match/skr_match.v``) is missing
or was synthesized from RTL other than the work tree's (synthesis keeps a
copy of the sources it read, and ``gate-current`` and
``gate-match-current`` compare it), so ``make synth`` comes first.

- ``gate-top`` runs the top-level tests named in ``GATE_TESTS`` (``regs``
  and ``frame_checker_64x64`` unless set) against the C model, as
  ``test-top`` runs them on the same seed but always from unknown flops.
  ``gate-match-top`` does the same with the matcher's tests in
  ``GATE_MATCH_TESTS`` (``regs`` and ``sets_edges`` unless set). Tests that
  need another build (``TOP_PARAMS``, or the matcher's 8 x 2 tests) are
  refused. Each run prints the clocks it simulated, and a run that takes
  longer than ``GATE_TIMEOUT`` (3,600 s) is ended and fails.
- ``gate-xreset`` runs ``dv/gate/tb_skr_xreset.sv`` on the engine, and
  ``gate-match-xreset`` runs the same testbench on the matcher, with
  ``SKR_XRESET_MATCH`` defined, as both blocks have the same ports. Each holds reset for 8 clocks, releases
  it and checks the control outputs at every falling edge, from the first
  rising edge in reset to 256 clocks after the release. An output that is
  unknown or floating fails, and so does a value other than those in the
  table below, which both interface specifications give. Every input is
  known. The APB is idle apart from a read of ``ID`` whose access phase
  falls in the first clock after the release, where it must complete with
  the block's ID value and ``o_pslverr`` low. The AXI subordinate is idle
  with its ready outputs low, so a valid that is held keeps the value it
  starts with.
- ``gate-xreset-planted`` checks the reset testbench itself. It copies the
  netlist into the build folder with the reset of one control flop removed
  (``GATE_PLANT_FLOP``, the write arbiter's ``awvalid_r`` unless set) and
  passes only when ``gate-xreset`` fails on the copy with that flop's output
  (``GATE_PLANT_OUTPUT``) unknown. ``gate-match-xreset-planted`` does the
  same for the matcher with the read engine's ``arvalid_r``, which drives
  ``o_axi_arvalid`` (``GATE_MATCH_PLANT_FLOP``, ``GATE_MATCH_PLANT_OUTPUT``).
  ``dv/gate/plant_reset_fault.py`` computes that flop's next state with the
  reset held inactive. Each reset input of a gate that feeds only that flop
  is tied to its inactive value, and a gate that carries the reset to other
  flops as well is copied for that flop alone, with the copy's reset inputs
  tied. The matcher's valid flops take their reset through such a shared
  gate, where it is joined with a clear.
- ``gate-xreset-rtl`` and ``gate-match-xreset-rtl`` run the reset
  testbenches on the RTL. They are not part of ``make gate``.

.. list-table::
   :header-rows: 1

   * - output
     - in reset
     - after the release
   * - ``o_axi_arvalid``, ``o_axi_awvalid``, ``o_axi_wvalid``
     - 0
     - 0, since no frame or job is started
   * - ``o_axi_rready``, ``o_axi_bready``
     - 0
     - 1
   * - ``o_pready``
     - 0
     - 1
   * - ``o_pslverr``
     - known
     - known
   * - ``o_irq``
     - 0
     - 0

Descriptor matcher
------------------

The matcher is checked at the top level against a bit-exact C model of a
job (``dv/match/model``), written from its interface specification and
called from the testbench over DPI-C. The model reads queries and map from
the same sparse memory as the AXI4 subordinate model, so a test can place
a job anywhere. It gives every result, the counters of a complete job, the
plan of write bursts, the code of a refused start and the outcome of each
error. A NumPy brute force (``match_brute.py``) computes the same results
on its own and ``make check-match-model`` compares both byte for byte on
every test set, in the 64 x 8, 8 x 2 and 2 x 1 builds, and on 20,000
random start configurations.

- The testbench (``dv/match/tb``) shares the engine's memory model, APB
  master, random numbers, log and AXI protocol rules, which live in files
  of their own (``skr_tb_base_pkg``, the APB master and AXI rule includes).
  The memory model can fail only the n-th burst that touches an address
  range, so an error can be placed in a chosen pass. It can also raise
  AWREADY only in a clock in which WVALID is high.
- Its AXI checker places every read in the query span or the map and every
  write in the result region, checks that no WVALID comes before the
  AWVALID of its burst (W may lead the AW handshake), eight reads at most
  in flight, no burst across 4 KB and the fixed fields, and requires every
  result to be written exactly once, in the burst plan of the model.
- Every result in memory, every counter and every ``STATUS`` field is
  compared at the end of each job. ``CNT_BUSY_CLOCKS`` and
  ``CNT_RUN_CLOCKS`` are only bounded, because the specification does not
  fix them to the clock.
- A stop or reset point in load, run, drain or write comes from the port
  events of an undisturbed run of the same job under the same memory seed.
  The test fails if the two runs part before that point.
- ``reset_busy_1`` (64 x 8 build, one clock of reset) and
  ``reset_busy_4_s`` (8 x 2 build, four clocks, harsh traffic) reset a job
  at its run and drain points, and after each reset program a job of
  several passes from the first clock after it, with its ``START`` right
  behind its last register write. That job is checked as in every test,
  and its AR and AW handshakes, its counters and its end must equal those
  of its first run, which followed the first reset of the test. The run up
  to each reset must repeat the undisturbed run. Every run of either job
  follows a reset and the same jobs as its first run, and the memory is
  reseeded at a fixed clock of each run.
- ``aw_waits_for_w`` and ``aw_waits_for_w_stop`` run a job of 100
  queries against 40 entries behind the memory whose AWREADY waits for
  WVALID, with every other channel ready at once. The first must complete
  with outcome 0. The second writes STOP four clocks after the first
  AWVALID rises and must end with outcome 1, with every burst whose
  AWVALID rose before the STOP written. A deadlock fails either test at
  the cycle watchdog, whose report gives the state of AWVALID and WVALID.
- Tests are listed in ``dv/match/match.mk`` with their plusargs. Names that
  end in ``_s`` run in the 8 x 2 build. Most tests start from random flop
  values, the rest from unknown ones. ``make regress-match`` runs the list
  and the longer jobs on more seeds.

The read engine, query loader, map buffer, results out and PE array have
unit benches in ``dv/unit/match``, each against expected values computed in
the bench from the rules. The PE array's bench is written from the port
list and rules of the design notes alone, with a reference of its own, and
checks every drained result against exact distances and the tie rule, with
bubbles, full-rate runs at U = 1, drain pauses and flushes.

The mutant table holds 30 rows over the matcher (rows 50 to 79, 15 in
control and 15 in the data path), drawn with ``DRAW_TESTS`` naming the unit
bench of each unit and the top-level list (``test-match``) for the register
file, start checks, sequencer and top. Two rows survived their first run:
row 61 (the sequencer's map halt on a stop), which no port shows because a
stopped run is flushed anyway, is caught by an assertion that every stop
raises all three unit stops, and row 71 (the carry of the result address
past bit 23) by a results-out job whose results cross a 16 MB boundary.
Row 55 made the PE array's bench run into the mutant timeout with
assertion errors in every clock, so the bench now ends a run once its
failures pass its report limit.
