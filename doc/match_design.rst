Descriptor matcher design notes
===============================

The matcher streams the whole map through an array of P processing
elements (PEs) once per pass, while each PE holds S queries in its share of
the query store. Every PE compares one 16-byte beat of a map entry with the
same beat of one of its queries in every clock, so the array compares
16 x P bytes per clock and runs in lockstep. These notes give the units, the
signals between them, the memories and the timing rules. What is seen at
the ports is in the matcher interface specification, and the types named
here are in ``rtl/match/skr_match_pkg.sv``.

.. code-block:: text

     AXI4 read                                                   AXI4 write
        |                                                            ^
  +-----v------+  query beats  +-------------+  store writes         |
  | read       |-------------->| query       |--------+              |
  | engine     |               | loader      |        |              |
  +-----+------+               +-------------+        v              |
        | map beats  +-----------+ broadcast  +-----------------+     |
        +----------->| map       |----------->| PE array        |     |
        <- credits --| buffer    |            | tree, store,    |     |
                     +-----------+            | PEs, drain chain|     |
                                              +--------+--------+     |
                                                       | drained      |
                                                +------v------+       |
                                                | results out |-------+
                                                +-------------+
        sequencer, register file and start checks: control of all units

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - modules
     - job
   * - read engine
     - ``skr_match_rd``
     - AR bursts of query loads and map sweeps, 4 KB split, eight in
       flight, room reserved per burst, R routing by an in-order tag queue,
       read error capture
   * - query loader
     - ``skr_match_qload``
     - query beats to 256-bit store words through the pairing register
   * - map buffer and schedule
     - ``skr_match_map``
     - map FIFO, entry double buffer, entry, slot and beat counters,
       broadcast root
   * - PE array
     - ``skr_match_array``, ``skr_match_group``, ``skr_match_pe``
     - broadcast tree, query store macros, lanes, accumulators, 2-NN state,
       drain chain
   * - results out
     - ``skr_match_out``
     - ratio test, result format, write buffer, AW and W bursts, B
       tracking, result counting, write error capture
   * - sequencer and registers
     - ``skr_match_seq``, ``skr_match_regs``, ``skr_match_check``
     - APB4 register file, staging and working copies, start checks,
       passes, stop and errors, flush, counters, interrupt

``skr_match`` joins them and holds no logic of its own. The common FIFO,
RAM wrapper and register slice of ``rtl/common`` serve every unit.

Settings and passes
-------------------

An accepted start copies the staged registers into the working copy
(``job_t``), which every unit reads as static settings until the job ends.
The sequencer describes each pass by a ``pass_t`` (index, first query,
Q_p, U and a last-pass flag). P is a power of two, so the PE and slot of a
query are bit fields of its index in the pass and U = ceil(Q_p / P) is a
shift. Pass boundaries are found by adding P x S, never by dividing.

The sequencer keeps three pass pointers, one each for loads, map sweeps and
runs. A pass moves through them in order:

- Load p is issued at the start of the job for p = 0, and otherwise once run
  p - 1 has broadcast its last beat.
- Sweep p (its map reads) is issued at the start of the job for p = 0, and
  otherwise once every AR of sweep p - 1 has been issued and load p - 1 is
  done. Every read of an earlier pass then precedes the sweep's first AR, so
  a read error in sweep p never discards a beat that an earlier pass needs.
- Run p starts once load p is done and the array has copied every slot row
  of pass p - 1 into its drain chain.
- Pass p is written once results out has counted an OKAY response for the
  burst that holds its last result.

Flush
-----

Every unit has an ``i_flush`` input. The sequencer raises it for one clock
at the end of every job, after every outstanding R beat and B response has
arrived and no AXI request is pending. A flush clears every queue, register
and valid bit of the datapath (map FIFO, entry buffers, tag queue, pairing
register, broadcast tree, accumulators, drain chain, write buffer, burst
and response queues) and every pass pointer, so the next job starts from
nothing of the last one. The query store and the 2-NN state are not
cleared, because a load always writes a slot before a run reads it and the
first entry of a run writes each slot's state afresh. The register file is
not flushed. The flush wins over any handshake of its clock, so a drained
result, a store write or a broadcast beat taken by a flushed unit in that
clock is lost.

Signals between units
---------------------

Every output named here comes from a flop. A ready or a credit goes the
opposite way and also comes from a flop, so no path runs through a unit
from one port to another. A pulse is high for exactly one clock.

Register file (``skr_match_regs``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - type
     - meaning
   * - APB4 ports, ``o_irq``
     - 
     - 
     - as at the top
   * - ``o_job``
     - out
     - ``job_t``
     - working copy, loaded in the clock a start is accepted
   * - ``o_job_start``
     - out
     - pulse
     - the start passed every check, the sequencer begins the job
   * - ``o_stop``
     - out
     - pulse
     - host stop while the sequencer runs a job
   * - ``i_job_done``
     - in
     - pulse
     - the job has ended and the flush is done
   * - ``i_job_outcome``
     - in
     - ``outcome_e``
     - outcome of that job, with ``i_job_done``
   * - ``i_err_read``, ``i_err_write``
     - in
     - pulse
     - an error response was seen, for ``ERR_INFO``
   * - ``i_cnt_results``, ``i_cnt_passed``
     - in
     - 5 bits
     - results and passing results to add, from results out
   * - ``i_cnt_pass``
     - in
     - 1
     - one more pass written, from results out
   * - ``i_cnt_run``, ``i_cnt_beat``
     - in
     - 1
     - a run clock and a broadcast beat, from the map buffer

The register file owns ``BUSY``. A stop while a start is being checked is
handled in the register file: if the checks pass, the job ends at once with
outcome 1 and ``o_job_start`` is never raised. Every other stop goes to the
sequencer as ``o_stop``.

Start checks (``skr_match_check``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A pipeline inside the register file. It takes the staged copy in the clock
of the ``START`` access and returns the lowest failing ``cfg_code_e``
(``CFG_OK`` when none fails) a fixed number of clocks later, within
``CHECK_CLOCKS_MAX``. Range ends are 41-bit sums, and (Q - 1) x
``Q_STRIDE`` is a 16 x 16 multiply with its own pipeline stage.

Sequencer (``skr_match_seq``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - type
     - meaning
   * - ``i_job``, ``i_job_start``, ``i_stop``
     - in
     - 
     - from the register file
   * - ``o_job_done``, ``o_job_outcome``
     - out
     - pulse, ``outcome_e``
     - to the register file, in the clock after the flush
   * - ``o_flush``
     - out
     - pulse
     - to every datapath unit
   * - ``o_load_start``, ``o_load_pass``
     - out
     - pulse, ``pass_t``
     - to the read engine and the query loader; the pass holds until the
       next load start
   * - ``i_load_done``
     - in
     - level
     - from the query loader
   * - ``o_sweep_start``, ``o_sweep_pass``
     - out
     - pulse, ``pass_index_t``
     - to the read engine
   * - ``i_sweep_issued``
     - in
     - pulse
     - from the read engine, the last AR of the sweep has been issued
   * - ``o_run_start``, ``o_run_pass``
     - out
     - pulse, ``pass_t``
     - to the map buffer; the pass holds until the next run start
   * - ``i_run_done``
     - in
     - pulse
     - from the map buffer, the run's last beat was broadcast
   * - ``i_drain_taken``
     - in
     - pulse
     - from the array, every slot row of a pass is in the drain chain
   * - ``i_cnt_pass``
     - in
     - 1
     - from results out, one more pass written
   * - ``i_rd_error``, ``i_rd_error_pass``
     - in
     - level, ``pass_index_t``
     - from the read engine, held until the flush
   * - ``i_wr_error``
     - in
     - level
     - from results out, held until the flush
   * - ``i_rd_idle``, ``i_out_idle``
     - in
     - level
     - no read burst outstanding and no AR pending; no started write burst
       unfinished, no B outstanding and no AW pending
   * - ``o_rd_stop``
     - out
     - level
     - the read engine issues no new AR and discards R beats
   * - ``o_map_halt``
     - out
     - level
     - the map buffer broadcasts nothing more
   * - ``o_out_stop``
     - out
     - level
     - results out issues no new AW

On a stop or a write error the sequencer raises ``o_rd_stop``,
``o_map_halt`` and ``o_out_stop``, waits for ``i_rd_idle`` and
``i_out_idle``, flushes and ends the job. On a read error of pass k it
starts no load, sweep or run of pass k or later, halts the map buffer if
run k has begun, lets every earlier pass run, drain and be written, waits
for the idle flags, flushes and ends the job. A stop or write error during
that wait takes the stop path.

Read engine (``skr_match_rd``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - type
     - meaning
   * - AXI AR and R ports
     - 
     - 
     - as at the top
   * - ``i_job``, ``i_flush``
     - in
     - 
     - 
   * - ``i_load_start``, ``i_load_pass``
     - in
     - pulse, ``pass_t``
     - read queries first_query to first_query + Q_p - 1
   * - ``i_sweep_start``, ``i_sweep_pass``
     - in
     - pulse, ``pass_index_t``
     - read map entries 0 to N - 1 once, tagged with the pass
   * - ``o_sweep_issued``
     - out
     - pulse
     - the sweep's last AR has been issued
   * - ``o_qbeat_valid``, ``o_qbeat_data``
     - out
     - 1, ``beat_t``
     - next query beat, in query and beat order; the loader takes every one
   * - ``o_mbeat_valid``, ``o_mbeat_data``
     - out
     - 1, ``beat_t``
     - next map beat, pushed into the map FIFO, which has room reserved
   * - ``i_map_pop``
     - in
     - 1
     - one map FIFO entry freed, a credit of one beat
   * - ``i_rd_stop``
     - in
     - level
     - 
   * - ``o_rd_error``, ``o_rd_error_pass``
     - out
     - level, ``pass_index_t``
     - first error response and the pass of its burst
   * - ``o_err_read``
     - out
     - pulse
     - an error response, for ``ERR_INFO``
   * - ``o_rd_idle``
     - out
     - level
     - 

The engine starts with ``MAP_FIFO_BEATS`` credits. A map burst is issued
only when the credits cover all its beats, and it takes them at issue. A
query burst needs no credit, because the loader takes a beat in every clock.
The arbiter chooses only among bursts that can issue, with a query burst
first. Each burst enters the tag queue (destination, beats, pass), and R
beats are routed by its head. After an error or ``i_rd_stop`` no new AR is
issued and every R beat is accepted and dropped. An AR whose ``ARVALID`` has
risen is held until it is accepted.

Query loader (``skr_match_qload``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - type
     - meaning
   * - ``i_flush``, ``i_load_start``, ``i_load_pass``
     - in
     - 
     - 
   * - ``i_qbeat_valid``, ``i_qbeat_data``
     - in
     - 1, ``beat_t``
     - 
   * - ``o_store_wr``
     - out
     - ``store_wr_t``
     - one store word
   * - ``o_load_done``
     - out
     - level
     - every word of the pass has been sent, cleared by the next load start

Beat b of query j of the pass goes to word (j div P) x 8 + b of pair
(j mod P) div 2. An even query's eight beats wait in the pairing register
and are written with the odd query's beats, because the macros have no write
mask. When Q_p is odd the last query is written with a zero partner.

Map buffer and schedule (``skr_match_map``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - type
     - meaning
   * - ``i_job``, ``i_flush``
     - in
     - 
     - 
   * - ``i_mbeat_valid``, ``i_mbeat_data``
     - in
     - 1, ``beat_t``
     - 
   * - ``o_map_pop``
     - out
     - 1
     - credit to the read engine
   * - ``i_run_start``, ``i_run_pass``
     - in
     - pulse, ``pass_t``
     - 
   * - ``i_map_halt``
     - in
     - level
     - 
   * - ``o_bcast``
     - out
     - ``bcast_t``
     - broadcast root
   * - ``o_run_done``
     - out
     - pulse
     - with the clock after the last beat's broadcast
   * - ``o_cnt_run``, ``o_cnt_beat``
     - out
     - 1
     - counter events

The map FIFO is the common FIFO with 128 beats. At U = 1 it is written and
read in one clock, which its two one-port halves by beat parity with a side
register allow. Entries fill one entry buffer while the other is broadcast
for 8 x U clocks in the order slot, beat. A run pops exactly 8 x N beats.

PE array (``skr_match_array``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - type
     - meaning
   * - ``i_flush``
     - in
     - 
     - 
   * - ``i_bcast``
     - in
     - ``bcast_t``
     - 
   * - ``i_store_wr``
     - in
     - ``store_wr_t``
     - 
   * - ``o_drain_valid``, ``o_drain``
     - out
     - 1, ``drain_t``
     - next result in query order
   * - ``i_drain_ready``
     - in
     - 1
     - 
   * - ``o_drain_taken``
     - out
     - pulse
     - every slot row of the pass is in the chain

Parameters ``NUM_PE`` and ``NUM_SLOTS``. The broadcast and the store writes
pass through the same tree of registers, with one register per group of
eight PEs, so every PE sees both with the same latency and a store write
never meets a read of the same macro. Each PE addresses its store word
(slot x 8 + beat) from the broadcast it receives and delays the map beat to
meet the read data, so alignment is local. Neighbouring PEs share one
``skr_ram_sp`` of ``NUM_SLOTS`` x 8 words of 256 bits (a fakeram7_64x256 in
the shipped build).

A PE has 16 lanes, each taking the absolute difference of one byte and squaring it. An
adder tree sums the squares into 20 bits and an accumulator sums the eight
beats of a slot into the 23-bit distance. After beat 7 the PE updates the
2-NN state of that slot by the rule of the interface specification, with a
fresh state on the first entry. At U = 1 the same slot is updated every 8
clocks, so the update is either done within 8 clocks or bypassed.

After the last beat of a pass has been applied, slot row s is copied in one
clock into a chain of one register per PE, with a valid bit only for PEs
whose query exists (s x P + PE < Q_p). The chain shifts out toward PE 0, so
results leave in query order. It pauses on ``i_drain_ready``, and a small
queue at its end absorbs the clocks that a pause takes to reach every
group. The next row is copied when the chain has room, and
``o_drain_taken`` follows the copy of row U - 1.

Results out (``skr_match_out``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - type
     - meaning
   * - AXI AW, W and B ports
     - 
     - 
     - as at the top
   * - ``i_job``, ``i_flush``
     - in
     - 
     - 
   * - ``i_drain_valid``, ``i_drain``
     - in
     - 1, ``drain_t``
     - 
   * - ``o_drain_ready``
     - out
     - 1
     - 
   * - ``i_out_stop``
     - in
     - level
     - 
   * - ``o_wr_error``
     - out
     - level
     - first error response
   * - ``o_err_write``
     - out
     - pulse
     - an error response, for ``ERR_INFO``
   * - ``o_cnt_results``, ``o_cnt_passed``, ``o_cnt_pass``
     - out
     - 5 bits, 5 bits, 1
     - counts of a burst that returned OKAY, none after the first failure
   * - ``o_out_idle``
     - out
     - level
     - 

Results are numbered in the order they arrive from the array, from 0 at
the start of the job. The ratio test d1 x 65,536 < R x d2 is a 16 x 23
multiply with its own pipeline stage. Formatted results wait in a write
buffer of ``WRITE_BUFFER_BEATS`` beats until their burst is complete under
the rule of the interface specification (16 beats, the end of a 4 KB page,
or the last result of a pass). Then AW is issued. The burst's W beats are
released from the buffer when its AW is granted, and a register slice puts
the first of them on the port a clock or more after its ``AWVALID``. They
do not wait for ``AWREADY``, because a memory may hold ``AWREADY`` until it
sees ``WVALID``. Bursts are granted one at a time in buffer order, which
keeps W in the order of AW. A queue holds each started burst's result and
pass counts until its B response. After a stop or a failed response no
burst is granted, and every burst already granted sends its W beats and
collects its B.

Memories
--------

.. list-table::
   :header-rows: 1

   * - memory
     - size in the 64 x 8 build
     - kind
   * - query store, 32 x fakeram7_64x256, one-port
     - 512 Kbit
     - macros behind ``skr_ram_sp``
   * - map FIFO, 128 x 128 bits
     - 16 Kbit
     - two one-port halves in ``skr_fifo``
   * - 2-NN state, 512 x 80 bits
     - 41 Kbit
     - flops
   * - pairing register, 8 x 128 bits
     - 1 Kbit
     - flops
   * - entry double buffer, 2 x 1,024 bits
     - 2 Kbit
     - flops
   * - drain chain, 64 x 80 bits
     - 5 Kbit
     - flops
   * - write buffer, 32 x 128 bits
     - 4 Kbit
     - flops

In the 8 x 2 build each pair store is 16 words of 256 bits, at the
wrapper's limit of 4,096 bits, so it is made of flops.

Timing between units
--------------------

Units are laid out one at a time, as in the SIFT engine, so their port
budgets add up to one period. An output leaves its unit within 25% of the
period after the clock, an input may use 65% less setup, and 10% is kept
for the wire and the skew between the units. Every port has its own minimum
delay for hold. Outputs come from flops and readies and credits are decided
a clock ahead, so no path runs through a unit from port to port. The job
settings and the pass descriptors hold still while they are read, and may
be excepted with that reason. The broadcast and the drain chain are the
long nets of the array, so both are registered at each group of PEs. The
matcher's own AXI4, APB4 and interrupt ports keep the fabric's budget of a
fifth of the period on the far side.
