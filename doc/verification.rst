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
  stability, ``WLAST``, every write inside the ring or a base buffer).
- An APB4 bus-functional model, and a host model that drains the ring with
  random delays.
- A scoreboard compares every record the host takes, in order, with the
  model's records, and every counter at the end of the frame.
- Every test has a cycle watchdog, runs with assertions on and a fixed
  seed, and ends with a pass and fail count.

The same testbench runs in the simulator and in Verilator, which also
gives line and branch coverage.

Model checks
------------

- Every scale image of the C model lies within one LSB of SciPy's
  double-precision correlation with the same coefficients.
- The double model is the accuracy reference for keypoints and
  descriptors (97% of its keypoints within 1/8 sample and 2 degrees, at
  most 3% extra, 99% of descriptor bytes within one).

Test plan
---------

Tests that exist are listed by their name in the test list. Tests marked
"planned" belong to units that are not in the build yet.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - filter bank unit test
     - every sample of every scale exactly against an integer reference
       and within one LSB of SciPy, over random, flat, impulse and
       full-range images, random kernels and the identity kernel, random
       bubbles and freezes, narrow last stripes
   * - single-octave frames
     - 64x64 to 1024x256, 8-bit and 10-bit, several stripe widths, random
       latency and backpressure, every record and counter
   * - stripe widths
     - the same scene at every legal stripe width gives the same record
       set and the same order within each stripe
   * - several candidates in one clock
     - a maximum and a minimum side by side on one row, against the model
   * - registers
     - reset values, unmapped addresses, byte strobes, staged against live,
       W1C with set winning, each configuration check code, held start and
       overrun, read index range
   * - reset in traffic
     - reset in the middle of a frame, then an APB access in the first
       clock after reset and a clean frame
   * - front throughput
     - pixels per clock of the filter bank over a 1024x256 pass, at least
       1.9
   * - planned: refiner unit test
     - random and directed snapshots exactly against the model, zero and
       near-singular Hessians, relocation in each axis and out of the
       level range, unstable fits, values on each side of the contrast
       and edge limits
   * - planned: orientation and descriptor tests
     - plateau and flat histograms, gradients on a bin boundary, a flat
       frame with every gradient zero, descriptors exactly against the
       model
   * - planned: selection
     - tile cap, budget against the model, a strong keypoint late in a busy
       tile with the budget on, a dense scene across a short last tile row
       at a stripe turnaround
   * - planned: octaves
     - four octaves on 64x64, an odd last octave (1920x1080 scaled), the
       decimated base in memory against the model
   * - planned: ring and stop
     - ring wrap and 4 KB crossings, four orientation peaks with the ring
       one record from full, a ring that shrinks, a held start with a new
       ring, abort and SLVERR/DECERR in the middle of a record and of a
       pass, abort with a held start
   * - planned: throughput
     - clocks per keypoint on a keypoint-bound 1024x256 pass, clocks per
       record on a budget-bound scene

Cover points
------------

- Every configuration check code refuses a start.
- A record split at a 4 KB boundary, and the ring wrapping.
- A clock with two or more candidates, and the candidate queue raising the
  freeze.
- A stripe narrower than the stripe width.
- The fetcher underrunning (a bubble in the stream) and the freeze held for
  several clocks.
- ``DRAIN_WAIT`` set, a held start, a start overrun.
