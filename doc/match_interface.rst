Descriptor matcher interface specification
==========================================

The descriptor matcher (``skr_match``) finds, for every query descriptor of
a job, the two nearest descriptors of a map in memory and writes one 16-byte
result per query. A relocalization matches the 128-byte descriptors of one
frame's keypoints (up to 8,000) against a map of 100,000 entries. The host
programs a job over APB4, the matcher reads queries and map over one AXI4
manager port and writes the results over the same port, and one level
interrupt reports the end of every job. Everything runs on one clock with
one synchronous active-low reset.

The matcher is a block of its own. It shares the SIFT engine's port style,
AXI4 rules and register conventions, and it reads the descriptors of the
engine's records in place.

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
     - clock of the matcher and both bus ports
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
     - read address: ``arvalid``, ``arid`` (4), ``araddr`` (40), ``arlen``
       (8), ``arsize`` (3), ``arburst`` (2), ``arlock``, ``arcache`` (4),
       ``arprot`` (3), ``arqos`` (4); ``i_axi_arready``
   * - ``i_axi_r*``
     - in
     - AXI4
     - read data: ``rvalid``, ``rid`` (4), ``rdata`` (128), ``rresp`` (2),
       ``rlast``; ``o_axi_rready``
   * - ``o_axi_aw*``
     - out
     - AXI4
     - write address, the same fields as read address; ``i_axi_awready``
   * - ``o_axi_w*``
     - out
     - AXI4
     - write data: ``wvalid``, ``wdata`` (128), ``wstrb`` (16), ``wlast``;
       ``i_axi_wready``
   * - ``i_axi_b*``
     - in
     - AXI4
     - write response: ``bvalid``, ``bid`` (4), ``bresp`` (2);
       ``o_axi_bready``
   * - ``o_irq``
     - out
     - 1
     - level interrupt, high while any enabled status bit is set

Build parameters of ``skr_match``:

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``NUM_PE``
     - 64
     - processing elements P, a power of two from 2 to 64
   * - ``NUM_SLOTS``
     - 8
     - query slots S of each PE, from 1 to 8

A pass holds up to P x S queries. Results do not depend on P, S or memory
timing. The shipped build is 64 x 8. An 8 x 2 build is tested as well.

What a job computes
-------------------

A descriptor is 128 unsigned bytes. The distance between a query q and a
map entry m is the exact squared Euclidean distance

    d(q, m) = sum over k = 0..127 of (q[k] - m[k])^2,

an integer from 0 to 8,323,200 (23 bits). Byte k of a descriptor is the byte
at its address plus k.

For every query the matcher visits the map entries in index order, 0 to
N - 1, and keeps a best pair (i1, d1) and a second pair (i2, d2). Both start
empty, and an empty pair compares as larger than every distance. For each
entry m with distance d:

- if d < d1, the best pair moves to second and (m, d) becomes the best pair,
- otherwise, if d < d2, (m, d) becomes the second pair.

Of equal distances the lower index therefore wins both places. Because
N >= 2, both pairs are filled at the end, d1 <= d2, and i1 differs from i2.

The ratio test passes when

    d1 x 65,536 < R x d2,

with R the ``RATIO`` register (the square of Lowe's ratio in Q0.16, so 0.8
gives 41,943). It is evaluated exactly in 39 bits. Equal distances therefore
never pass, and R = 0 never passes.

Register map
------------

Every access completes in its first access phase (``o_pready`` is high
whenever the matcher is out of reset). Reads of write-only or reserved bits
return 0. A write honours ``i_pstrb`` byte by byte for every writable
register. A write to a read-only register is ignored without an error.
``o_pslverr`` is raised, a read returns 0 and a write is ignored for an
address outside the map below.

Access types are RO read-only, RW read-write, W1C write one to clear and WO
write only (reads 0). Job registers are staged. A write goes into a staging
copy at any time, and an accepted start captures the staging copy into the
working copy that the job uses, so a write during a job affects only the
next one. Live registers act at once.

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
     - 0x534B4D31
     - identification
   * - 0x004
     - ``BUILD``
     - RO
     - live
     - build
     - bits 15:12 major version (0), bits 11:8 minor version (1), bits 23:16
       ``NUM_PE``, bits 31:24 ``NUM_SLOTS``
   * - 0x008
     - ``CTRL``
     - WO
     - live
     - 0
     - bit 0 ``START``, bit 1 ``STOP``
   * - 0x00C
     - ``STATUS``
     - RO
     - live
     - 0
     - bit 0 ``BUSY``, bit 1 ``DONE``, bits 3:2 ``OUTCOME`` of the last job,
       bits 11:8 ``CFG_CODE`` of the last refused start
   * - 0x010
     - ``INT_ENABLE``
     - RW
     - live
     - 0
     - bit 0 ``DONE``, bit 1 ``ERROR``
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
       ``START_BUSY``
   * - 0x040
     - ``Q_BASE_LO``
     - RW
     - staged
     - 0
     - query base address bits 31:0
   * - 0x044
     - ``Q_BASE_HI``
     - RW
     - staged
     - 0
     - bits 7:0 query base address bits 39:32
   * - 0x048
     - ``Q_STRIDE``
     - RW
     - staged
     - 0
     - bits 15:0 bytes from one query to the next
   * - 0x04C
     - ``Q_COUNT``
     - RW
     - staged
     - 0
     - bits 15:0 number of queries Q
   * - 0x050
     - ``M_BASE_LO``
     - RW
     - staged
     - 0
     - map base address bits 31:0
   * - 0x054
     - ``M_BASE_HI``
     - RW
     - staged
     - 0
     - bits 7:0 map base address bits 39:32
   * - 0x058
     - ``M_COUNT``
     - RW
     - staged
     - 0
     - bits 16:0 number of map entries N
   * - 0x05C
     - ``R_BASE_LO``
     - RW
     - staged
     - 0
     - result base address bits 31:0
   * - 0x060
     - ``R_BASE_HI``
     - RW
     - staged
     - 0
     - bits 7:0 result base address bits 39:32
   * - 0x064
     - ``RATIO``
     - RW
     - staged
     - 0
     - bits 15:0 R, the squared ratio in Q0.16
   * - 0x100 to 0x114
     - counters
     - RO
     - live
     - 0
     - see the counter table

Bits above a field's width are not stored and read 0. ``OUTCOME`` is 0 for
a job that completed, 1 for a job stopped by the host, 2 for a job ended by
a read error and 3 for a job ended by a write error. It keeps the last
job's value while the next job runs. ``DONE`` is set in the clock a job
ends and cleared in the clock the next start is accepted.

Counters
~~~~~~~~

Every counter is 32 bits, cleared in the clock a start is accepted, and
holds its value after the job ends. A refused start leaves them as they
were.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - counts
   * - 0x100
     - ``CNT_RESULTS``
     - results written, in query order. It counts the results of each write
       burst that returned OKAY and stops at the first burst that did not, so
       results 0 to ``CNT_RESULTS`` - 1 are valid in memory in every outcome.
   * - 0x104
     - ``CNT_PASSED``
     - results counted in ``CNT_RESULTS`` whose ``PASS`` flag is set
   * - 0x108
     - ``CNT_PASSES``
     - passes all of whose results are counted in ``CNT_RESULTS``
   * - 0x10C
     - ``CNT_BUSY_CLOCKS``
     - clocks in which ``STATUS.BUSY`` reads 1 after the start is accepted,
       6 fewer than all the clocks in which it reads 1, because the check
       before the acceptance is not counted
   * - 0x110
     - ``CNT_RUN_CLOCKS``
     - clocks in which a pass is in its run phase (see "Passes")
   * - 0x114
     - ``CNT_ARRAY_BEATS``
     - clocks in which a map beat is broadcast to the PE array

For a job that completes, ``CNT_RESULTS`` = Q, ``CNT_PASSES`` is the number
of passes and ``CNT_ARRAY_BEATS`` = 8 x N x (sum over passes of U). The busy
fraction of the array over the runs is ``CNT_ARRAY_BEATS`` /
``CNT_RUN_CLOCKS``.

Interrupt
~~~~~~~~~

``o_irq`` is high while ``INT_STATUS & INT_ENABLE`` is not zero.
``INT_STATUS.DONE`` is set in the clock every job ends, whatever its
outcome. ``INT_STATUS.ERROR`` is set in the clock a job ends with a read or
write error, and in the clock a start is refused. A W1C write of a bit in
the clock its source sets it leaves the bit set, and the same holds for
``ERR_INFO``.

Memory formats
--------------

Queries
~~~~~~~

Query j (0 to Q - 1) is 128 bytes at ``Q_BASE`` + j x ``Q_STRIDE``. The
query span is the byte range [``Q_BASE``, ``Q_BASE`` + (Q - 1) x
``Q_STRIDE`` + 128), gaps between queries included. With ``Q_BASE`` at
byte 16 of the first record and ``Q_STRIDE`` = 144, the matcher reads the
descriptors of the SIFT engine's records in place. A ring span that wraps
is matched as two jobs.

Map
~~~

Entry m (0 to N - 1) is 128 bytes at ``M_BASE`` + 128 m, packed. An entry
may straddle a 4 KB boundary. The map is the byte range [``M_BASE``,
``M_BASE`` + 128 N). Queries and map may overlap, because both are only
read.

Results
~~~~~~~

Result j is one 16-byte beat at ``R_BASE`` + 16 j. Byte 0 is the low byte
of the beat, and multi-byte fields are little-endian.

.. list-table::
   :header-rows: 1

   * - bytes
     - field
     - contents
   * - 0 to 1
     - ``QUERY``
     - j, the query's index within the job
   * - 2 to 4
     - ``BEST_INDEX``
     - i1 in bits 16:0, bits 23:17 zero
   * - 5 to 7
     - ``SECOND_INDEX``
     - i2 in bits 16:0, bits 23:17 zero
   * - 8 to 10
     - ``BEST_DIST``
     - d1 in bits 22:0, bit 23 zero
   * - 11 to 13
     - ``SECOND_DIST``
     - d2 in bits 22:0, bit 23 zero
   * - 14
     - ``FLAGS``
     - bit 0 ``PASS`` (the ratio test passed), bits 7:1 zero
   * - 15
     - reserved
     - zero

Jobs
----

Start
~~~~~

Writing 1 to ``CTRL.START`` while ``STATUS.BUSY`` is 0 captures the staged
job registers and starts a job. ``STATUS.BUSY`` reads 1 from the next clock.
The start is first checked, and a start that fails a check is refused
before any AXI request. A refused start clears ``BUSY`` within
``CHECK_CLOCKS_MAX`` (8) clocks of the ``START`` access. From the first
clock in which ``BUSY`` reads 0, ``STATUS.CFG_CODE`` holds the lowest
failing code and ``ERR_INFO.CFG`` and ``INT_STATUS.ERROR`` read 1. It
raises no ``DONE`` and leaves the counters and ``OUTCOME`` as they were. An accepted start clears ``DONE`` and every
counter. A start while ``BUSY`` is 1 is ignored and sets
``ERR_INFO.START_BUSY``.

.. list-table::
   :header-rows: 1

   * - code
     - name
     - refused when
   * - 1
     - ``QUERY_COUNT``
     - Q = 0
   * - 2
     - ``MAP_COUNT``
     - N < 2
   * - 3
     - ``QUERY_ALIGN``
     - ``Q_BASE`` is not a multiple of 16
   * - 4
     - ``STRIDE``
     - ``Q_STRIDE`` is not a multiple of 16, or is below 128
   * - 5
     - ``MAP_ALIGN``
     - ``M_BASE`` is not a multiple of 16
   * - 6
     - ``RESULT_ALIGN``
     - ``R_BASE`` is not a multiple of 16
   * - 7
     - ``QUERY_RANGE``
     - the query span ends past 2^40
   * - 8
     - ``MAP_RANGE``
     - the map ends past 2^40
   * - 9
     - ``RESULT_RANGE``
     - the result region [``R_BASE``, ``R_BASE`` + 16 Q) ends past 2^40
   * - 10
     - ``RESULT_QUERIES``
     - the result region and the query span share a byte
   * - 11
     - ``RESULT_MAP``
     - the result region and the map share a byte

A range that ends exactly at 2^40 is legal. Codes 10 and 11 compare the
exact ranges above, so a result region inside the gap between two queries
is refused as well.

Passes
~~~~~~

A job runs in passes of up to P x S queries, in query order, the last pass
shorter. Pass p holds queries p x P x S onward. Query j of a pass (counted
from the pass's first query) sits in PE j mod P and slot j div P, so a pass
of Q_p queries uses U = ceil(Q_p / P) slot rows. Each pass has three phases:

- Load: the pass's queries are read into the query store.
- Run: the whole map is streamed once through the PE array. The run phase
  lasts from the clock in which the pass's first map beat is broadcast to
  the clock its last map beat is broadcast. The first beat goes out once
  the pass's load is complete, the previous pass's slot rows are in the
  drain chain and the first map entry is in the entry buffer. A clock in
  the run phase without a beat is a bubble, caused by the map reads.
- Drain: the pass's results leave the array in query order, pass the ratio
  test and are written.

The load of pass p + 1 overlaps the drain of pass p, and the map reads of
pass p + 1 may begin before the run of pass p ends. The order of the
matcher's read requests is otherwise free within the AXI4 rules below, and
every query byte and map byte is read once per pass.

Result writes
~~~~~~~~~~~~~

Results are written in query order. Each write burst starts at the first
result not yet written and holds the longest run of results that stays
within 16 beats, within one 4 KB page and within one pass. Every result
beat has all strobes set. A burst's address is issued only once all of its
beats are ready, and no ``WVALID`` comes before the ``AWVALID`` of its
burst, so every started burst completes without waiting on the array. A
burst's W beats do not wait for its AW handshake: its first ``WVALID`` may
rise in the clock its ``AWVALID`` rises or later, before or after
``AWREADY``, and W follows the order of AW. The last results of a pass therefore go out
as soon as they are drained, in a burst of their own.

End of a job
~~~~~~~~~~~~

A job ends when every result is written and every write response has
arrived (outcome 0), or after a stop or an AXI error has been handled.
In the clock it ends, ``BUSY`` falls, ``DONE`` and ``INT_STATUS.DONE`` are
set and ``OUTCOME`` is written. Every job that was accepted ends this way.
A start in the first clock after a job ends is accepted and begins from
nothing of the last job.

Stop
~~~~

Writing 1 to ``CTRL.STOP`` while ``BUSY`` is 1 stops the job. A write with
both ``START`` and ``STOP`` set acts as a stop alone, and a stop while
``BUSY`` is 0 is ignored. After a stop the matcher issues no new AR or AW
request, accepts and discards every outstanding R beat, completes every
write burst whose ``AWVALID`` has risen and collects every B response.
Results not yet in a started burst are dropped. It then clears every queue,
register and valid bit of its datapath, and the job ends with outcome 1. A
stop while a start is being checked ends the job in the same way, with no
AXI request. ``CNT_RESULTS`` tells which results were written.

AXI errors
~~~~~~~~~~

A response other than OKAY or EXOKAY, or an R or B with an ID other than 0,
is an error. ``ERR_INFO.AXI_READ`` or ``ERR_INFO.AXI_WRITE`` is set for
every such response while ``BUSY`` is 1.

- A read error abandons the pass of the failing burst and every later pass.
  The matcher issues no new AR request and discards every R beat from the
  failing beat on. Passes before the failing one still run, drain and are
  written. The job then ends with outcome 2, so ``CNT_RESULTS`` is the
  number of queries of the passes before the failing one (unless a write
  also fails).
- A write error ends the job. It is handled as a stop, and the job ends
  with outcome 3. ``CNT_RESULTS`` stops at the first result of the failing
  burst.

The outcome is that of the first of stop, read error and write error. Later
ones only set their ``ERR_INFO`` bits.

Reset
-----

``i_rst_n`` low on a rising edge of ``i_clk`` resets every register of the
matcher to the reset value given above, ends any job and clears every
counter. While reset is held, ``o_pready`` is low, ``o_axi_arvalid``,
``o_axi_awvalid``, ``o_axi_wvalid``, ``o_axi_rready`` and ``o_axi_bready``
are low and ``o_irq`` is low, so neither port accepts a transfer. The
matcher has one clock and one reset, so its AXI subordinate must be reset
with it: bursts in flight are abandoned on both sides. A host ends a job
without a reset by a stop.

In the first clock after reset is released ``o_pready`` is high. An APB
access phase in that clock completes and sees the reset values, and a
``START`` written then is taken and checked like any other. The matcher
issues no AXI request until a start is accepted.

AXI4 use
--------

- Reads use ``ARID`` 0, INCR bursts of 16-byte beats (``ARSIZE`` 4) of at
  most 16 beats, never crossing a 4 KB boundary, with at most eight bursts
  outstanding. Every read lies inside the query span or the map of the
  running job. ``o_axi_rready`` is high whenever the matcher is out of
  reset.
- Writes use ``AWID`` 0 with the same burst rules, and lie inside the
  result region of the running job. No ``WVALID`` comes before the
  ``AWVALID`` of its burst. ``o_axi_bready`` is
  high whenever the matcher is out of reset.
- Every request has ``AxLOCK`` 0, ``AxCACHE`` 0b0011, ``AxPROT`` 0 and
  ``AxQOS`` 0.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - start while a job runs or a start is being checked
     - ignored, ``ERR_INFO.START_BUSY`` set
   * - start in the clock a job ends
     - ``BUSY`` is still 1 in that clock's access phase, so the start is
       ignored and ``START_BUSY`` set
   * - start in the first clock after a job ends
     - accepted
   * - start and stop in one write
     - acts as a stop alone
   * - staged register write during a job
     - kept for the next start, the running job is unchanged
   * - W1C of an ``INT_STATUS`` or ``ERR_INFO`` bit in the clock its source
       sets it
     - the bit stays set
   * - counter read in the clock the counter changes
     - returns the value before the change
   * - stop in the clock a job ends
     - ignored, the job ends with its own outcome
   * - stop and an error response in one clock
     - the job ends with outcome 1 or with the error's outcome, and the
       error's ``ERR_INFO`` bit is set in both cases
   * - stop during a write burst
     - the burst completes, and the job ends after every response
   * - reset during a burst
     - the burst is abandoned with the subordinate, which is reset too
