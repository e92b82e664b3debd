Architecture notes
==================

The block is a fixed schedule. Nothing in the event path stalls, and no unit spends more than 90
cycles of its own time on one event, so one event per 90 cycles is sustained indefinitely.
Data-dependent work (the queue and the far-tower records) runs inside fixed windows, and whatever
does not fit is flagged on the event instead of moving its timing. Every cycle count below is
from the event's T0.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - takes
     - gives
   * - ``cct_ingest``
     - lanes
     - aligned rows from T0+17, lane-failure mask, event tag and T0 pulse
   * - ``cct_calib``
     - aligned rows, tables
     - calibrated rows
   * - ``cct_pileup``
     - calibrated rows, lane-failure mask
     - 88-row replay of subtracted and unsubtracted towers, density per ring
   * - ``cct_seed``
     - replay
     - mask and seed labels, delay-line rows
   * - ``cct_sweep`` (four)
     - label rows in the previous pass's order
     - label rows of this pass
   * - ``cct_queue``
     - pass-4 rows
     - final labels, read out as 80 rows, unconverged flag
   * - ``cct_cluster`` (``cct_split``, ``cct_props``)
     - delay-line rows, final labels
     - 64 cluster objects, total and unclustered ET
   * - ``cct_jet``
     - unsubtracted replay, density per ring
     - the event's 12 jets with the jet count
   * - ``cct_sums``
     - subtracted replay, jets
     - HT, missing ET magnitude and angle
   * - ``cct_sort_out``
     - clusters, jets, sums, flags, T0 pulses
     - the output frame at T0+L
   * - ``cct_csr_spy``
     - AXI4-Lite, lane ports, header accepts, T0 pulses, output stream
     - settings, table writes, status and counters, spy readout stream

Schedule
--------

.. list-table::
   :header-rows: 1

   * - step
     - cycles from T0
   * - aligned rows out of the ingest
     - 17 to 88
   * - calibrated rows
     - 20 to 91
   * - replay (88 rows)
     - from at most 100
   * - seed label rows
     - from at most 112
   * - each sweep
     - at most 76 from first row in to first row out
   * - queue window
     - 90 cycles from the first pass-4 row
   * - final-label readout
     - 80 rows in window cycles 91 to 170
   * - jets valid
     - 199 (15 cycles after the last replay row, which is at 184)
   * - sums valid
     - 202
   * - clusters ready
     - 562 to 587 in the unit test, at most 606
   * - first output beat
     - 630 (L)

Jets and sums
-------------

The jet finder reads the unsubtracted towers of the 88-row replay, one row per cycle, and needs no
frame of its own. The halo rows carry the phi seam, so every stage simply works on a stream of
rows.

* Each row is summed over nine towers along eta, as three sums of three.
* The column sums run over nine line buffers. The row sums of the last nine rows sit in one
  ``cct_ram_1r1w``, and the window sum of a column is kept as a running sum that adds the new row
  and subtracts the row that leaves, so one RAM read per cycle is enough. It restarts at replay
  index 0, so nothing of one event reaches the next.
* The local-maximum test is separable on full-width sums. Along eta each centre is compared with
  the maximum of the four towers on each side. Across rows, the maximum over the nine towers of a
  row is paired with the previous row and then with the pair two rows back, which gives the
  maximum of four rows. A centre is compared with the four rows above when it arrives and with
  the four rows below four rows later.
* The area term is formed once per event from the density vector and loaded with the event's tag
  when its first centre row comes out of the test.
* Two local maxima of one row are at least five towers apart, so each block of five towers holds
  at most one candidate. The up to eight candidates of a row (four in the small build) are ranked
  by a comparison matrix and merged into the running list of 12 in one cycle, by rank, because the
  list and the row are both sorted and listed jets come from earlier rows.

The jets of an event are valid 15 cycles after its last replay row. The next event's first row
arrives at least three cycles after that row, and its first centre row needs 16 more rows, so
the event context is never overwritten while a list is still open. Assertions check this in the
unit.

The sums unit forms HT from the jets and missing ET from the subtracted replay, and joins the two
by event number. The output unit keeps jets and sums by event number modulo 8 until the release.

Decisions
---------

We changed four points of the original plan. Each makes the design simpler or closes a fault
found in review.

* The readout of the final labels covers rows 68 to 71, 0 to 71 and 0 to 3. Shares at the seam
  then see every competing seed, and the 3x3, 5x5 and 9x9 box sums for the shape and isolation
  are taken from this readout. No seed table has to live from seed time to finalize, so the
  per-event seed banks of the plan are gone.
* Far-tower records are limited to two per row, accumulated as the row passes. A record beyond
  that is dropped and flagged. The result then depends only on the event's labels and never on
  a queue's timing.
* A commit copies the shadow tables into the active ones in one cycle when the committed event's
  first row reaches calibration. Both banks are flops because every tower reads its ring's table
  every cycle, so the copy costs nothing and the shadow always starts from the active contents.
* The queue is specified cycle by cycle in the specification, so the reference model reproduces
  unconverged events exactly.

Memories
--------

.. list-table::
   :header-rows: 1

   * - buffer
     - contents
     - organisation
   * - deskew
     - up to 18 words per lane
     - flops
   * - pile-up frame
     - 72 calibrated rows
     - one ``cct_ram_1r1w`` frame and an 8-row copy of rows 0 to 7
   * - sweep buffers (3)
     - 72 label rows
     - one ``cct_ram_1r1w`` frame each, write direction alternating per event
   * - queue frame
     - 72 label rows
     - nine flop banks by (eta mod 3, phi mod 3), two copies by event parity
   * - delay line
     - subtracted ET and own label per tower
     - circular ``cct_ram_1r1w`` over several events
   * - calibration tables and mask
     - shadow and active sets
     - flops
   * - jet line buffers
     - row sums over nine towers of the last nine replay rows
     - one ``cct_ram_1r1w``, 9 x 680 (9 x 272 in the small build)
   * - jet pipeline rows
     - window sums and test bits of four centre rows, two pair-maximum rows, one row maximum
     - flops
   * - missing-ET hold
     - magnitude and angle of up to 8 events waiting for their jets
     - flops
   * - cluster hold
     - one event's 64 cluster objects
     - flops (4,096 bits)
   * - output frame
     - sorted cluster beats of two events
     - ``cct_ram_1r1w``, 64 x 128
   * - jet hold
     - 12 jet objects of each of 8 events, by event number modulo 8
     - ``cct_ram_1r1w``, 8 x 768
   * - sums and jet counts
     - HT, missing ET and jet count of 8 events
     - flops
   * - output FIFO
     - two frames
     - ``cct_ram_1r1w``, 80 x 129, with an output and a skid register
   * - input spy
     - 74 lane words per lane
     - one ``cct_ram_1r1w`` per lane, 74 x 64
   * - output spy
     - one 40-beat frame
     - two ``cct_ram_1r1w``, 40 x 64, for the low and high half of each beat

Spy
---

The spy only listens. It takes the lane ports and the output stream at the top level, so the event
path carries no spy logic and its timing cannot change when a capture or a readout runs. The unit
is split into the register block (``cct_csr_spy_regs``), the capture (``cct_csr_spy_capture``) and
the readout (``cct_csr_spy_readout``), with the buffers in ``cct_csr_spy``.

* The ingest gives one pulse per lane in the port cycle of the header it accepts for a slot. The
  capture delays the lane ports by two cycles, so a header accepted at T0-1 arrives with the
  trigger decision, which is made one cycle after the T0 pulse from the registered tag. Each lane
  then writes its 74 words into its own buffer, so all lanes can write in the same cycle.
* A lane without an accepted header writes nothing. Its bit in the header mask stays clear and the
  readout sends zeros for it, so stale words of an earlier capture never leave the block.
* The output frame is recognised on the output stream by the event number in its header beat. A
  frame dropped by the output FIFO never reaches the stream, so the capture counts T0 pulses
  against frame reports, which come one per T0 and in order, to find the spy event's report and
  its dropped bit. Event numbers are not used for this.
* The readout issues one buffer read per cycle into a four-word FIFO while the FIFO and the read in
  flight leave room. A stalled stream then never loses a word, and a running one gets a word in
  every cycle.
* Arming, reading and capturing never meet on one buffer: a buffer is readable only once its
  capture has ended, and an arm is refused while a readout runs.
