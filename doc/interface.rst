Interface specification
=======================

Sikar-SIFT reads a luma frame from memory over one AXI4 manager port, finds
SIFT keypoints over one to four octaves, and writes one record per keypoint
orientation to a ring in memory. The host programs it over APB4 and is told
of frame completion, errors and ring fill by one level interrupt. Everything
runs on one clock with one synchronous active-low reset.

This document states what is seen at the ports. The arithmetic that produces
the record contents is in the algorithm specification.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``i_clk``
     - in
     - 1
     - clock of the engine and both bus ports
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1
     - APB4 control
   * - ``i_paddr``
     - in
     - 12
     - byte address, bits 1:0 ignored
   * - ``i_pwdata``
     - in
     - 32
     - write data
   * - ``i_pstrb``
     - in
     - 4
     - byte strobes of a write
   * - ``i_pprot``
     - in
     - 3
     - ignored
   * - ``o_prdata``
     - out
     - 32
     - read data
   * - ``o_pready``
     - out
     - 1
     - low in reset, high otherwise
   * - ``o_pslverr``
     - out
     - 1
     - high for an access to an unmapped address
   * - ``o_axi_ar*``
     - out
     - AXI4
     - read address: ``arvalid``, ``arid`` (4), ``araddr`` (40), ``arlen`` (8), ``arsize`` (3), ``arburst`` (2), ``arlock``, ``arcache`` (4), ``arprot`` (3), ``arqos`` (4); ``i_axi_arready``
   * - ``i_axi_r*``
     - in
     - AXI4
     - read data: ``rvalid``, ``rid`` (4), ``rdata`` (128), ``rresp`` (2), ``rlast``; ``o_axi_rready``
   * - ``o_axi_aw*``
     - out
     - AXI4
     - write address, the same fields as read address; ``i_axi_awready``
   * - ``o_axi_w*``
     - out
     - AXI4
     - write data: ``wvalid``, ``wdata`` (128), ``wstrb`` (16), ``wlast``; ``i_axi_wready``
   * - ``i_axi_b*``
     - in
     - AXI4
     - write response: ``bvalid``, ``bid`` (4), ``bresp`` (2); ``o_axi_bready``
   * - ``o_irq``
     - out
     - 1
     - level interrupt, high while any enabled status bit is set

Build parameters of ``skr_sift``:

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``DESC_EN``
     - 1
     - 1 builds the descriptor unit and writes 144-byte records. 0 writes
       16-byte records (header only) that still carry orientation.
   * - ``BUDGET_EN``
     - 1
     - 1 builds the budget selector. 0 leaves it out, and every keypoint
       within the tile cap is kept whatever the ``BUDGET`` register holds.

Reset
-----

``i_rst_n`` low on a rising edge of ``i_clk`` resets every register of the
engine to the reset value given below, ends any frame, discards any pending
start and clears both ring indices, every counter and every frame-end copy. While reset is held,
``o_pready`` is low, ``o_axi_arvalid``, ``o_axi_awvalid``, ``o_axi_wvalid``,
``o_axi_rready`` and ``o_axi_bready`` are low and ``o_irq`` is low, so
neither port accepts a transfer. Bursts that were in flight when reset was
asserted are abandoned, so the AXI subordinate must be reset with the engine
(the block has one clock and one reset).

In the first clock after reset is released ``o_pready`` is high. An APB
access phase in that clock completes and sees the reset values. The engine
issues no AXI request until a start is accepted.

APB4 access
-----------

Every access completes in its first access phase (``o_pready`` is high
whenever the engine is out of reset). Reads of write-only or reserved bits
return 0. A write honours ``i_pstrb`` byte by byte for every writable
register. A write to a read-only register is ignored without an error.
``o_pslverr`` is raised, a read returns 0 and a write is ignored for an
address outside the map below.

Register map
------------

Access types: RO read-only, RW read-write, W1C write one to clear, WO write
only (reads 0). Staged registers are written into a staging copy at any time
and captured into the working copy when a frame begins, so a write during a
frame affects only the next one. Live registers act at once.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - kind
     - reset
     - fields
   * - 0x000
     - ``ID``
     - RO
     - live
     - 0x534B5231
     - identification
   * - 0x004
     - ``BUILD``
     - RO
     - live
     - build
     - bit 0 ``DESC_EN``, bit 1 ``BUDGET_EN``, bits 15:12 major version
       (1), bits 11:8 minor version (2)
   * - 0x008
     - ``CTRL``
     - WO
     - live
     - 0
     - bit 0 ``START``, bit 1 ``ABORT``
   * - 0x00C
     - ``STATUS``
     - RO
     - live
     - 0
     - bit 0 ``BUSY``, bit 1 ``HELD``, bit 2 ``DRAIN_WAIT``, bit 3
       ``MERGE``, bits 5:4 ``OCTAVE``, bits 23:16 ``CFG_CODE`` of the last
       refused start (see the STATUS table)
   * - 0x010
     - ``INT_ENABLE``
     - RW
     - live
     - 0
     - bit 0 ``DONE``, bit 1 ``ERROR``, bit 2 ``WATERMARK``
   * - 0x014
     - ``INT_STATUS``
     - W1C
     - live
     - 0
     - the same bits as ``INT_ENABLE``
   * - 0x018
     - ``ERR_INFO``
     - W1C
     - live
     - 0
     - bit 0 ``CFG``, bit 1 ``AXI_READ``, bit 2 ``AXI_WRITE``, bit 3
       ``START_OVERRUN``, bit 4 ``RD_INDEX``, bit 5 ``ABORTED``, bit 6
       ``HELD_CANCELLED``, bit 7 ``STAGE_FULL``
   * - 0x020
     - ``RING_RD``
     - RW
     - live
     - 0
     - bits 15:0 read index, owned by the host
   * - 0x024
     - ``RING_WR``
     - RO
     - live
     - 0
     - bits 15:0 visible write index, owned by the engine
   * - 0x028
     - ``RING_WATERMARK``
     - RW
     - live
     - 0xFFFF
     - bits 15:0 fill level above which ``WATERMARK`` is raised
   * - 0x040
     - ``IN_ADDR_LO``
     - RW
     - staged
     - 0
     - input image address bits 31:0
   * - 0x044
     - ``IN_ADDR_HI``
     - RW
     - staged
     - 0
     - bits 7:0 input image address bits 39:32
   * - 0x048
     - ``IN_PITCH``
     - RW
     - staged
     - 0
     - bits 23:0 input row pitch in bytes
   * - 0x04C
     - ``FRAME_SIZE``
     - RW
     - staged
     - 0
     - bits 11:0 width, bits 27:16 height, in pixels
   * - 0x050
     - ``FORMAT``
     - RW
     - staged
     - 0
     - bit 0: 0 for 8-bit, 1 for 10-bit input. Bits 31:1 are stored and
       read back, and a nonzero value refuses the start (code 3).
   * - 0x054
     - ``OCTAVES``
     - RW
     - staged
     - 0
     - bits 2:0 number of octaves, 1 to 4
   * - 0x058
     - ``STRIPE_W``
     - RW
     - staged
     - 0
     - bits 9:0 stripe width in octave pixels
   * - 0x05C
     - ``CONTRAST``
     - RW
     - staged
     - 0
     - bits 15:0 contrast threshold T_c in DoG LSBs
   * - 0x060
     - ``EDGE_RATIO``
     - RW
     - staged
     - 0
     - bits 7:0 edge ratio r, unsigned Q4.4
   * - 0x064
     - ``BUDGET``
     - RW
     - staged
     - 0
     - bits 3:0 keypoints kept per tile, 0 turns the selector off
   * - 0x068
     - ``RING_BASE_LO``
     - RW
     - staged
     - 0
     - ring base address bits 31:0
   * - 0x06C
     - ``RING_BASE_HI``
     - RW
     - staged
     - 0
     - bits 7:0 ring base address bits 39:32
   * - 0x070
     - ``RING_SIZE``
     - RW
     - staged
     - 0
     - bits 15:0 ring size in records
   * - 0x074
     - ``STAGE_BASE_LO``
     - RW
     - staged
     - 0
     - staging buffer address bits 31:0
   * - 0x078
     - ``STAGE_BASE_HI``
     - RW
     - staged
     - 0
     - bits 7:0 staging buffer address bits 39:32
   * - 0x07C
     - ``STAGE_SIZE``
     - RW
     - staged
     - 0
     - bits 15:0 staging buffer size in records
   * - 0x080 + 16 (o - 1)
     - ``BASEo_ADDR_LO``
     - RW
     - staged
     - 0
     - base buffer of octave o (1 to 3), address bits 31:0
   * - 0x084 + 16 (o - 1)
     - ``BASEo_ADDR_HI``
     - RW
     - staged
     - 0
     - bits 7:0 address bits 39:32
   * - 0x088 + 16 (o - 1)
     - ``BASEo_PITCH``
     - RW
     - staged
     - 0
     - bits 23:0 row pitch in bytes
   * - 0x100 to 0x150
     - counters
     - RO
     - live
     - 0
     - see the counter table
   * - 0x180 to 0x1D0
     - frame-end copies
     - RO
     - live
     - 0
     - ``LAST_CNT_<name>`` at the offset of ``CNT_<name>`` plus 0x80, see
       the counter table
   * - 0x400 + 0x200 b + 0x40 s + 4 t
     - ``COEF[b][s][t]``
     - RW
     - staged
     - 0
     - coefficient t (0 to 15) of scale s (0 to 5) in bank b (0 for octave
       0, 1 for octaves 1 to 3). Bits 16:0 for t = 0, bits 15:0 otherwise.

Writing 1 to ``CTRL.START`` requests a frame. Writing 1 to ``CTRL.ABORT``
stops the running frame and cancels a pending start. A write with both bits
set acts as an abort alone. ``RING_RD`` and ``RING_WATERMARK`` are 16 bits
wide and the upper bits of the register read 0.

The fields of ``STATUS`` are:

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``BUSY``
     - 1 while a frame runs
   * - ``HELD``
     - 1 while the pending start is one that was written while a frame ran.
       It stays set until that start is decided (it begins or is refused) or
       is cancelled.
   * - ``DRAIN_WAIT``
     - 1 while a pending start waits for the ring (see "Frame sequencing")
       and the engine is idle
   * - ``MERGE``
     - 1 while the running pass is in its merge phase
   * - ``OCTAVE``
     - the octave of the running pass, and while ``BUSY`` is 0 that of the
       last pass (0 after reset)
   * - ``CFG_CODE``
     - the code of the last refused start (0 after reset)

Counters
~~~~~~~~

Every counter is 32 bits, cleared when a frame begins, counts during the
frame, holds its value after the frame ends and saturates at 2^32 - 1.

Each counter also has a frame-end copy, ``LAST_CNT_<name>``, at its own
offset plus 0x80 (0x180 to 0x1D0). When a frame ends, every copy takes the
final value of its counter. The copies read those values from the clock in
which ``INT_STATUS.DONE`` first reads 1, and keep them until the next frame
ends or a reset clears them. A held start begins in the clock ``DONE`` is
set and clears the counters, so a host that runs frames back to back reads
the finished frame's counts from the copies. A refused start and an abort
while no frame runs change neither the counters nor the copies.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - counts
   * - 0x100
     - ``CNT_CANDIDATES``
     - extrema that passed the detector's tests
   * - 0x104
     - ``CNT_ACCEPTED``
     - candidates accepted by the refiner
   * - 0x108
     - ``CNT_REJ_CONTRAST``
     - rejected for contrast at the refined point
   * - 0x10C
     - ``CNT_REJ_EDGE``
     - rejected by the edge test
   * - 0x110
     - ``CNT_REJ_SINGULAR``
     - rejected for a near-singular Hessian
   * - 0x114
     - ``CNT_REJ_UNSTABLE``
     - rejected because the relocated level left 1 to 3 or the second fit
       still moved
   * - 0x118
     - ``CNT_DROP_TILE_CAP``
     - accepted keypoints dropped by the tile cap
   * - 0x11C
     - ``CNT_DROP_BUDGET``
     - accepted keypoints not kept by the budget selector
   * - 0x120
     - ``CNT_DROP_NO_PEAK``
     - keypoints whose orientation histogram has no peak
   * - 0x124
     - ``CNT_DROP_RING_FULL``
     - records dropped because the ring was full
   * - 0x128
     - ``CNT_DROP_ERROR``
     - records lost to an AXI error or an abort (see the stop path)
   * - 0x12C
     - ``CNT_ORIENTED``
     - keypoints that produced at least one orientation
   * - 0x130
     - ``CNT_RECORD_JOBS``
     - records finished by the descriptor unit (or the header formatter),
       each of which is then staged
   * - 0x134
     - ``CNT_RECORDS``
     - records made visible (every write response OKAY)
   * - 0x138
     - ``CNT_CYCLES``
     - clocks in which ``BUSY`` reads 1. A read during a frame leaves out
       the clock of the read and the one before it.
   * - 0x13C
     - ``CNT_FRONT_PAIRS``
     - pixel pairs taken by the filter bank, (w + 112)(H_o + 30) / 2 for
       each stripe of width w in octave o of height H_o, its two 56-pixel
       halos and 30 preroll rows included
   * - 0x140
     - ``CNT_FRONT_CYCLES``
     - clocks from the first to the last pair of each pass, added over
       passes
   * - 0x144
     - ``CNT_KP_CYCLES``
     - clocks in which the orientation or descriptor unit holds a job
   * - 0x148
     - ``CNT_DROP_STAGE``
     - records of passes whose records exceeded the staging capacity
   * - 0x14C
     - ``CNT_DROP_KP_STOP``
     - accepted keypoints abandoned by an AXI error or an abort before
       their first orientation job or any other drop
   * - 0x150
     - ``CNT_MERGE_CYCLES``
     - clocks spent in merge phases, added over passes

For a frame that ends without an AXI error or an abort the counters obey::

    CNT_CANDIDATES  = CNT_ACCEPTED + CNT_REJ_CONTRAST + CNT_REJ_EDGE
                    + CNT_REJ_SINGULAR + CNT_REJ_UNSTABLE

and for every frame, stopped or not::

    CNT_ACCEPTED    = CNT_ORIENTED + CNT_DROP_TILE_CAP + CNT_DROP_BUDGET
                    + CNT_DROP_NO_PEAK + CNT_DROP_KP_STOP
    CNT_RECORD_JOBS = CNT_RECORDS + CNT_DROP_RING_FULL + CNT_DROP_STAGE
                    + CNT_DROP_ERROR

``CNT_DROP_KP_STOP`` is 0 for a frame that was not stopped. The filter bank
throughput of a frame is 2 ``CNT_FRONT_PAIRS`` / ``CNT_FRONT_CYCLES`` pixels
per clock. For a frame that was not stopped the merge takes
``CNT_MERGE_CYCLES`` / (``CNT_RECORD_JOBS`` - ``CNT_DROP_STAGE``) clocks per
record.

Interrupt
~~~~~~~~~

``o_irq`` is the OR of ``INT_STATUS & INT_ENABLE``. The sources are:

- ``DONE``: set in the clock after the engine becomes idle at the end of a
  frame, whether it ended normally, on an AXI error or by abort. Every
  counter of the frame is final by then, and so is its frame-end copy,
  which a held start that begins then leaves in place. The engine issues no further AXI
  request after the frame ends unless a new frame begins. A held start that
  begins at that moment does so in the clock in which ``DONE`` is set.
- ``ERROR``: set in the clock any of ``ERR_INFO.CFG``, ``AXI_READ``,
  ``AXI_WRITE``, ``START_OVERRUN``, ``RD_INDEX`` or ``STAGE_FULL`` is set.
- ``WATERMARK``: set when the ring fill, (``RING_WR`` - ``RING_RD``) mod
  ``RING_SIZE``, exceeds ``RING_WATERMARK``. In each clock the fill of the
  clock before is compared with the watermark of the clock, and the bit
  reads 1 from the next clock. It therefore first reads 1 two clocks after
  the indices first read a fill above the watermark, and one clock after a
  lowered ``RING_WATERMARK`` first reads below the fill.

With the clock of the cause as clock 0, these bits first read 1 in the
clock given:

.. list-table::
   :header-rows: 1

   * - cause (clock 0)
     - bits
     - first read 1
   * - ``RING_RD`` write that is ignored (access phase)
     - ``RD_INDEX``, ``ERROR``
     - 1
   * - decision of a refused start
     - ``CFG``, ``CFG_CODE``, ``ERROR``
     - 2
   * - ``START`` written while a start is pending (access phase)
     - ``START_OVERRUN``, ``ERROR``
     - 3
   * - abort (access phase)
     - ``ABORTED`` while a frame runs, ``HELD_CANCELLED`` when a start is
       pending
     - 3
   * - error response on R (handshake)
     - ``AXI_READ``, ``ERROR``
     - 3
   * - error response on B (handshake)
     - ``AXI_WRITE``, ``ERROR``
     - 4

Frame sequencing
----------------

A start written while the engine is idle and no start is pending becomes the
pending start. It is decided in the first clock in which the engine is
idle, the ring rule below allows it and no staged register was written in
the last 5 clocks, and the frame begins in the next clock. A start written
to an idle engine with settled registers is decided in the clock after its
access phase, so ``BUSY`` reads 1 two clocks after that access. The overlap
checks (codes 14 to 16) use address ranges that the register file derives
from the staged registers over those clocks. When a frame begins,
the staged registers are copied to the working copy and checked. A failed
check refuses the start: ``ERR_INFO.CFG`` and ``INT_STATUS.ERROR`` are set,
``STATUS.CFG_CODE`` names the first failed check in the order of the table,
no AXI request is issued, no counter, working register, ring or index
changes and ``DONE`` is not raised. A passed check sets ``BUSY`` and runs
the passes. The counters, and for a new ring both indices, are cleared at
the end of the frame's first clock (the first in which ``BUSY`` reads 1), so
they still read their old values in that clock.

.. list-table::
   :header-rows: 1

   * - code
     - check (the frame is refused when it fails)
   * - 1
     - width is a multiple of 16 in 64 to 3840
   * - 2
     - height is a multiple of 8 in 64 to 2160
   * - 3
     - ``FORMAT`` bits 31:1 are 0
   * - 4
     - octaves in 1 to 4
   * - 5
     - stripe width is a multiple of 64 in 64 to 512
   * - 6
     - input address and pitch are multiples of 16, and the pitch is at
       least the row size (width or 2 width bytes)
   * - 7
     - for every octave o in 1 to octaves - 1, ``BASEo`` address and pitch
       are multiples of 16 and the pitch is at least 2 (width >> o) bytes
   * - 8
     - ring base is a multiple of 16
   * - 9
     - ring size is at least 2
   * - 10
     - when the ring base and size equal those of the current ring, both
       indices are below the ring size
       (a guard, since the index rules keep them there)
   * - 11
     - every kernel of bank 0 sums to 65,536 (c0 + 2 (c1 + ... + c15))
   * - 12
     - with more than one octave, every kernel of bank 1 sums to 65,536
   * - 13
     - the staging base is a multiple of 16 and the staging size is at
       least 1
   * - 14
     - the staging range does not overlap the ring
   * - 15
     - the staging range does not overlap the base buffer of any octave o
       in 1 to octaves - 1
   * - 16
     - the staging range does not overlap the input image

The ranges of the overlap checks are byte ranges [start, end), computed
without wrapping, with R the record size (144, or 16 in the build without
the descriptor) and W_o = W >> o, H_o = H >> o:

- staging: ``STAGE_BASE`` to ``STAGE_BASE`` + C R, where the staging
  capacity C is min(``STAGE_SIZE``, 16384);
- ring: ``RING_BASE`` to ``RING_BASE`` + ``RING_SIZE`` R;
- base buffer o: ``BASEo_ADDR`` to ``BASEo_ADDR`` + (H_o - 1)
  ``BASEo_PITCH`` + 2 W_o;
- input image: ``IN_ADDR`` to ``IN_ADDR`` + (H - 1) ``IN_PITCH`` + W (8-bit)
  or 2 W (10-bit).

Two ranges overlap when each starts before the other ends.

A start written while a frame runs becomes the pending start and sets
``HELD``. It begins when the running frame ends. A start written while a
start is already pending is ignored and sets ``ERR_INFO.START_OVERRUN``.

The ring of a frame is its base and size. The current ring is that of the
last frame that began (after reset, base 0 and size 0). A pending start
whose staged ring differs from the current ring waits, with ``DRAIN_WAIT``
set, until ``RING_RD`` equals ``RING_WR``, so the host keeps the previous
frame's write index until it has taken every record. The ring rule allows
the start from the clock after the first clock in which ``RING_RD`` equals
``RING_WR``, so a start held by it alone is decided in that clock. The
frame then clears both indices to 0 as above, and the index check (code 10)
is skipped. A pending start with the current ring begins with the indices
as they are.

A frame runs one pass per octave, octave 0 first. Each pass has two
phases.

- In the staging phase the pass reads the input image (o = 0) or the base
  buffer of octave o stripe by stripe, writes the base buffer of octave
  o + 1 when o is below octaves - 1, and writes every record it finishes to
  the staging buffer. No record of the pass is written to the ring in this
  phase.
- The merge phase begins when the last stripe has ended and every write of
  the staging phase has received its response. It copies the staged
  records to the ring in the order given under "Record order", and
  ``STATUS.MERGE`` is set while it runs. It ends once every staged record
  of the pass has been picked and every write has received its response,
  and ``CNT_MERGE_CYCLES`` counts its clocks. A pass whose records exceeded
  the staging capacity has an empty merge phase. The ring write address of
  a record always follows the last R beat of its staging read.

Pass o + 1 begins only after the merge of pass o has ended and every write
of pass o has received its response. The frame ends when the last pass has
merged its last record and received every response.

Abort and AXI errors
--------------------

An abort, or an SLVERR or DECERR response on R or B, starts the stop path.
With the clock of the abort's access phase, or of the R or B handshake of
the error response, as clock 0, the stop reaches the units in clock 2 after
an abort or a read error and in clock 3 after a write error. Bursts that
the units issued before then still pass the registers on their way to the
ports, so a new burst can still appear there. Its ``ARVALID`` or ``AWVALID``
is first high no later than the clock in the table below, that clock
included:

.. list-table::
   :header-rows: 1

   * - cause
     - last clock of a new ``ARVALID``
     - last clock of a new ``AWVALID``
   * - abort, error response on R
     - 2
     - 4
   * - error response on B
     - 3
     - 5

A write burst that waits in the write arbiter behind an earlier burst, for
``AWREADY`` or for room among the bursts awaiting a response, raises
``AWVALID`` later still. No other new burst follows, except the remaining
bursts of a record whose first burst was already issued (the bursts of one
record are atomic, in the staging buffer as in the ring). The merge picks no
record after the stop.
It sends every W beat of every issued write burst, accepts every R beat and
B response still owed, and then ends the frame and raises ``DONE``. The stop
also cancels a pending start and sets ``ERR_INFO.HELD_CANCELLED`` when there
was one, so the engine is idle, with nothing pending, when ``DONE`` is
raised. An abort sets ``ERR_INFO.ABORTED``, an error response on R sets
``AXI_READ`` and one on B sets ``AXI_WRITE``. An abort while no frame runs
cancels a pending start, if any, and sets ``HELD_CANCELLED`` when it does.
It never sets ``ABORTED`` and raises no interrupt. The counters of a
stopped frame hold what was counted up to the stop, and the end of the
stop path adds every record and keypoint that will not reach the ring, each
exactly once:

- records issued to the ring (their ring slot taken) and not made visible,
  records staged in the stopped pass and not yet picked, and records that
  reach the staging writer after the stop, are added to
  ``CNT_DROP_ERROR``, unless the pass has already exceeded the staging
  capacity before the stop, in which case they are counted in
  ``CNT_DROP_STAGE`` as every record of that pass is. Records that reach the
  staging writer after the stop do not count towards the capacity;
- records already counted in ``CNT_DROP_RING_FULL`` or ``CNT_DROP_STAGE``
  are not counted again;
- accepted keypoints still inside the engine (keypoint queue, selector,
  orientation unit) that have not yet given their first orientation job are
  added to ``CNT_DROP_KP_STOP`` before ``DONE`` is raised. Orientation jobs
  of a keypoint after its first that have not become records are not
  counted, since the keypoint is already counted in ``CNT_ORIENTED``.

The candidate identity above need not hold for a stopped frame, and the
other two hold for every frame.

At the end of a stopped frame the issued ring index is set back to the
visible index ``RING_WR``. The records that had been issued but not made
visible, and the records that reached the ring writer after the stop, are
counted in ``CNT_DROP_ERROR``. No record is made visible unless every one of
its write responses was OKAY. A record whose response was not OKAY stops the
visible index there, so later records of that frame are never made visible
even when their responses were OKAY.

Memory formats
--------------

Input image
~~~~~~~~~~~

Row y of the input starts at ``IN_ADDR`` + y ``IN_PITCH``. An 8-bit pixel x
is the byte at offset x, and enters the octave-0 base as the value shifted
left by 8. A 10-bit pixel x is the little-endian 16-bit word at offset 2x.
Bits 9:0 are the value, which enters shifted left by 6, and bits 15:10 are
ignored.

Octave base buffers
~~~~~~~~~~~~~~~~~~~

The base of octave o (1 to 3) is (width >> o) by (height >> o) pixels of 16
bits, little-endian. Pixel (x, y) is at ``BASEo_ADDR`` + y ``BASEo_PITCH``
+ 2x. It equals the scale-3 image (G3) of octave o - 1 at (2x, 2y). The engine writes only the pixel bytes of each row, with
``WSTRB`` masking the rest of a beat, and reads the buffer in the next pass.

Records
~~~~~~~

A record is 144 bytes, a 16-byte header followed by a 128-byte descriptor.
The build without the descriptor writes 16-byte records (the header alone)
and every size below that counts records uses that size instead. Multi-byte
fields are little-endian.

.. list-table::
   :header-rows: 1

   * - bytes
     - field
     - format
   * - 0 to 2
     - ``x``
     - unsigned Q12.12, in octave-0 pixels
   * - 3 to 5
     - ``y``
     - unsigned Q12.12, in octave-0 pixels
   * - 6 to 7
     - ``scale``
     - unsigned Q3.13, the refined interval s of the octave
   * - 8 to 9
     - ``angle``
     - unsigned, units of 2 pi / 65536
   * - 10 to 12
     - ``response``
     - signed Q18.6, in DoG LSBs
   * - 13
     - ``octave``, ``level``
     - bits 1:0 octave, bits 3:2 final integer level (1 to 3), bits 7:4
       zero
   * - 14
     - ``peak``
     - index of the orientation peak within the keypoint, 0 first
   * - 15
     - ``flags``
     - bit 1 ``MINIMUM``, bit 2 ``RELOCATED``, bit 3 ``NO_DESC``, bits 0
       and 7:4 zero
   * - 16 to 143
     - descriptor
     - 128 bytes, element (4 row + column) 8 + bin of the 4 x 4 x 8
       histogram

A keypoint at octave position (x_o, y_o) has frame position x = x_o 2^o and
y = y_o 2^o, because octave pixel i lies on frame pixel i 2^o. The
scale in frame pixels is 1.6 2^(s/3) 2^o. ``MINIMUM`` marks a keypoint
whose detected DoG sample is negative. ``RELOCATED`` marks one whose fit
moved once. ``NO_DESC`` is set in every record of the build without the
descriptor.

Ring
~~~~

The ring holds ``RING_SIZE`` records from ``RING_BASE``. Record i is written
at ``RING_BASE`` + 144 i. A record is written as one burst, or as two where
it crosses a 4 KB boundary. The engine owns the issued index and the visible
write index ``RING_WR``. The host owns ``RING_RD``.

- The merge takes a ring slot for a record in the clock after it picks the
  record, before the record is read from staging. A slot is taken when
  (issued + 1) mod ``RING_SIZE`` differs from ``RING_RD``, and the issued
  index then advances, so the ring holds at most ``RING_SIZE`` - 1 records.
  Otherwise the record is dropped, counted in ``CNT_DROP_RING_FULL`` and
  never read from staging. The engine never waits for the host.
- ``RING_WR`` advances by one, modulo the size, when every write response
  of the next record was OKAY. It reads the advanced value from the second
  clock after the B handshake of the record's last response.
- A host write of ``RING_RD`` must name a record that the host holds: going
  forward from ``RING_RD``, the new value must not pass ``RING_WR``. Both
  are taken as they stand before the clock of the write, so a record made
  visible in that same clock is not yet held. A write outside that range,
  or at or above the working ring size, is ignored and sets
  ``ERR_INFO.RD_INDEX``. Before the first frame after reset the working ring
  size is 0, so every write, 0 included, is ignored and sets
  ``ERR_INFO.RD_INDEX``.
- The ring fill is (``RING_WR`` - ``RING_RD``) mod ``RING_SIZE``. The host
  takes records from ``RING_RD`` up to ``RING_WR`` and then writes the new
  read index.

No write of the engine lands outside the ring, the staging range and the
base buffers of the octaves in use. Every ring write lies in the ring,
every staging write in the staging range and every base write in the base
buffer of its pass.

The merge can deliver a pass's records far faster than a host drains them
(about one record every 11 clocks). A record holds its slot from the clock
after its pick until it is made visible, and in between it waits in the
staging-read queue, the copy buffer, the beat queue and the writes awaiting
a response. With slow writes up to 33 records (37 in the build without the
descriptor) can hold slots without being visible to the host. A ring with
fewer free slots than that can drop records however fast the host is, and
a ring smaller than a pass also drops records whenever the host falls
behind. Dropped records are counted in ``CNT_DROP_RING_FULL``. We recommend
a ring that holds the largest pass, which the budget bounds at N records a
tile times the orientation peaks of each keypoint. A keypoint can have more
than four peaks (regular polygons, blob clusters), and at most 18.

Staging buffer
~~~~~~~~~~~~~~

The staging buffer is scratch memory that the host lends the engine for the
frame, like the base buffers. Its range is given under "Frame sequencing".
Record i of a pass (counted from 0 in the order the record unit finishes
them) is written at ``STAGE_BASE`` + R i, in the record format above, as
one burst or two where it crosses a 4 KB boundary. Every pass starts again
at record 0, so the buffer holds one pass at a time. The host should not
read it: what it holds during and after a frame is not specified, and
records reach the host only through the ring.

When the records of a pass exceed the capacity C, the pass has overflowed:
no further staging write of that pass is issued, no record of the pass is
merged, every record of the pass (those staged before and those finished
after) is counted in ``CNT_DROP_STAGE``, and ``ERR_INFO.STAGE_FULL`` and
``INT_STATUS.ERROR`` are set. The frame goes on, and later passes stage
from record 0 again. The number of records of a pass does not depend on the
stripe width, so neither does this outcome.

Record order
~~~~~~~~~~~~

Octaves are written in order. Within a pass, records follow the detected
row, then the detected column, then the detected level, then the
orientation peak in ascending bin order. Detected positions are those of
the candidate, before any relocation. The records of a frame and their
order are the same for every legal stripe width, so the ring receives the
same bytes for every width, apart from drops for a full ring, a full
staging buffer or a stop, which depend on the host's timing, the staging
size and the moment of the stop.

Stripes and tiles
~~~~~~~~~~~~~~~~~

The stripe width w_s is the same in every octave. Stripe j of octave o
covers octave columns j w_s to min((j + 1) w_s, width >> o) - 1. A tile is
64 columns by 32 rows of octave pixels from the octave origin, so no tile
spans two stripes.

Keypoint selection
~~~~~~~~~~~~~~~~~~

With the budget off (``BUDGET`` = 0, or the build without the selector), the
first 16 accepted keypoints of each tile in detection order are kept and
later ones are counted in ``CNT_DROP_TILE_CAP``. With the budget N on, every
accepted keypoint of a tile competes, the N with the largest absolute
response are kept (the earlier in detection order wins a tie) and the others
are counted in ``CNT_DROP_BUDGET``. The tile cap does not apply then. Kept
keypoints keep their detection order.

AXI4 use
--------

- Reads use ``ARID`` 0, INCR bursts of 16-byte beats (``ARSIZE`` 4) of at
  most 16 beats, never crossing a 4 KB boundary, with at most eight bursts
  outstanding. Stripe reads and staging reads never overlap in time. ``o_axi_rready`` is high whenever the engine is out of reset.
- Writes to the base buffers, the staging buffer and the ring use ``AWID``
  0 with the same burst rules. Write data follows the
  order of the write addresses, and a W beat may precede its address.
  ``o_axi_bready`` is high whenever the engine is out of reset. Record beats
  have every strobe set.
- Every request has ``AxLOCK`` 0, ``AxCACHE`` 0b0011, ``AxPROT`` 0 and
  ``AxQOS`` 0.
- A response of OKAY or EXOKAY is a success. SLVERR and DECERR start the stop
  path. An R or B with an ID other than 0 is treated as an error response.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - host write of ``RING_RD`` in the clock a record is issued
     - the issue decision uses the read index before the write
   * - start while a frame runs
     - held, and begins in the clock after the running frame ends, unless
       the ring rule or the settle rule of "Frame sequencing" holds it
       longer
   * - start while a start is pending
     - ignored, ``START_OVERRUN`` and ``ERROR`` set
   * - start and abort in one write
     - acts as an abort alone
   * - register write in the clock a frame begins or the clock before
     - a staged register keeps its new value for the next frame and the
       beginning frame captures the old one
   * - W1C of an ``INT_STATUS`` or ``ERR_INFO`` bit whose access phase is in
       the clock before the bit first reads 1
     - the bit stays set. A W1C in a later clock clears it.
   * - host write of ``RING_RD`` in the clock a frame begins with a new ring
     - the clear wins and ``RING_RD`` is 0. The write is still checked
       against the indices and the ring size before the clear, and sets
       ``ERR_INFO.RD_INDEX`` when it lies outside them.
   * - abort whose access phase is in the last clock in which ``BUSY`` reads
       1
     - acts as an abort while no frame runs: the frame ends normally without
       ``ABORTED``, and a held start is cancelled with ``HELD_CANCELLED``
   * - abort whose access phase is in the clock a pending start is decided
     - the frame begins and stops at once, with ``DONE`` and ``ABORTED``
   * - abort whose access phase is in the clock before a pending start is
       decided
     - the start is cancelled with ``HELD_CANCELLED`` and no ``DONE``
   * - abort during a burst
     - the burst completes, and the frame ends after every response
   * - AXI error during a pass
     - the stop path, with the frame's records so far kept
   * - abort and error response in one clock
     - both flags set, one stop
   * - reset during a burst
     - the burst is abandoned with the subordinate, which is reset too
   * - host write of ``RING_RD`` in the clock the merge takes a ring slot
     - the slot decision uses the read index before the write
   * - host write of ``RING_RD`` in the clock ``RING_WR`` advances
     - the write is checked against ``RING_WR`` before the advance, so a
       value that frees the record made visible in that clock is ignored
       and sets ``ERR_INFO.RD_INDEX``
   * - abort reaching the merge in the clock it picks a record
     - the stop wins, the record is not read from staging and is counted
       once in ``CNT_DROP_ERROR``
   * - abort in the clock after a pick, when the merge takes the ring slot
     - the slot is not taken, the record is not read from staging and is
       counted once in ``CNT_DROP_ERROR``
   * - SLVERR or DECERR on a staging read
     - the stop path, with ``AXI_READ`` set; the record being read is not
       written to the ring and is counted in ``CNT_DROP_ERROR``
   * - the pass's last record is the one that exceeds the staging capacity
     - the pass has overflowed, with every record of the pass counted in
       ``CNT_DROP_STAGE`` and an empty merge phase
   * - staged register write in the 5 clocks before a pending start could
       be decided
     - the start waits until 5 clocks have passed without such a write
