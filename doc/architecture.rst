Architecture notes
==================

The block is a fixed schedule. Nothing in the event path stalls, and no unit is busy with one
event for more than 90 cycles, so one event per 90 cycles is sustained indefinitely.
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

The cycles below are counted from the T0 of each event, and both builds give the same ones. An
assertion in ``cct_top`` checks the first cycle of the ingest, calibrated, replay, seed, pass and
final-label streams and of the jets and sums against this table in every top-level run
(``make test-top``). The last rows, the sweeps' first writes, the queue window, the flag report
and the cycle of the clusters at the top level were read in simulation of nine CI cases with a
probe that is not kept in the repository, and no target reproduces them. The clusters finish
after a number of cycles that depends on the data, and L is checked on every output frame.

.. list-table::
   :header-rows: 1

   * - step
     - cycles from T0
   * - aligned rows out of the ingest
     - 17 to 88
   * - calibrated rows
     - 20 to 91
   * - replay (88 rows)
     - 97 to 184
   * - seed label rows
     - 108 to 179
   * - first row written by sweep passes 1, 2, 3 and 4
     - 110, 154, 195 and 236 (44, 41 and 41 apart)
   * - first row of the pass streams out of sweeps 1, 2, 3 and 4
     - 152, 193, 234 and 237
   * - first pass-4 row at the queue input
     - 237
   * - queue window, cycles 0 to D-1 (D = 180)
     - 238 to 417
   * - final-label readout
     - 80 rows, 181 to 260 cycles after the first pass-4 row at the queue input (418 to 497)
   * - unconverged flag report
     - 499
   * - jets valid
     - 199 (15 cycles after the last replay row, which is at 184)
   * - sums valid
     - 202
   * - clusters ready
     - 558 in every event run at the top level, at most 606. The unit test
       (``make test-unit-cluster``) takes 140 to 149 cycles from the first readout row, which
       would be 558 to 567.
   * - first output beat
     - 630 (L)

Sweeps 1 to 3 send their rows on from the frame buffer in the next pass's order, so their
streams start ``ReadStart`` + 1 cycles after their first write. Sweep 4 sends its rows on
through one register. The queue registers its input, so window cycle 0 is the cycle after the
first pass-4 row reaches it.

Seed tie rule
-------------

A seed beats its eight neighbours in one total order of towers, which puts higher ET first and,
between equal ETs, the tower earlier in raster order (row 0 first, eta ascending within a row). A
neighbour earlier in raster order must therefore be strictly lower and a later one lower or equal.
Away from the seam this is the rule by relative position (the row above and the left neighbour
strictly lower, the right neighbour and the row below lower or equal).

At the seam we keep raster order rather than relative position. For a centre in row 0 the three
neighbours in row 71 are later, so they may be equal. For a centre in row 71 the three neighbours
in row 0 are earlier, so they must be strictly lower. The rule by relative position has no first
tower on a ring. Under it, a plateau that closes round phi (every tower saturated, an eta ring
lit evenly, a band over all 72 rows) gives every tower an equal neighbour above it, no seed and
no cluster, and its whole ET goes to the unclustered sum. Under a total order the earliest tower of
a plateau that is a local maximum is beaten by none of its neighbours, so every such plateau has
at least one seed.

No local rule can give one seed both to a closed ring and to a plateau that only crosses the
seam, because the two look alike at rows 71 and 0. A plateau of three or more rows over the seam
therefore gives a second seed in row 0 besides its first row before the seam. The cases below
were worked through the rule, and each behaves differently from the same pattern rotated away
from the seam:

* A saturated column over rows 70, 71 and 0 gives seeds at rows 70 and 0. They are two rows
  apart, so all three towers are shared half and half, and one shower gives two clusters of about
  half its ET.
* A band over rows 60 to 5 gives seeds at rows 0 and 60, twelve rows apart. Rows 60 to 62 go to
  the row-60 seed, and rows 63 to 69 are far towers of the leading seed (row 0, the lower label).
* A ring lit evenly with one masked tower at row 36 gives seeds at rows 0 and 37.
* An equal pair across the seam gives its seed in row 0 instead of row 71, so the sharing window,
  shape and isolation of the cluster move by one row. An equal diagonal pair at (71, e) and
  (0, e+1) beside a higher tower at (1, e+2) gives no seed for the pair, where the same pattern in
  rows 10 to 12 gives one.
* The extra seed takes a label, so with 64 seeds already present it pushes the last seed in
  raster order past the label limit.

We accept these because they need equal ET on three rows at the seam, which in practice means
saturation there, while the closed ring lost a whole event. A component-level remedy would add
a flag to each row-0 seed that passes only on an equal row-71 neighbour, and drop a flagged seed
in the split and the properties whenever its component holds a higher label. It changes the
split, the properties and the specification, and is not built.

The seam flags are decoded from the input phi one cycle ahead, so the compare stage only chooses
between a strict and a loose compare on the six seam compares of each tower. The rule costs about
2,100 of the unit's 24,679 cells and leaves +1,269 ps of setup slack (``make synth-unit
UNIT=cct_seed``). The jet test keeps its tie rule by relative position, because its row bit
already decides between equal keys round the ring (see "Jet peak key").

Jets and sums
-------------

The jet finder reads the unsubtracted towers of the 88-row replay, one row per cycle, and needs no
frame of its own. The halo rows carry the phi seam, so every stage simply works on a stream of
rows.

* Each row is summed over nine towers along eta, as three sums of three.
* The column sums run over nine line buffers. The row sums and the single towers of the last nine
  rows sit in one ``cct_ram_1r1w``. The window sum of a column and the nine-row sum of single
  towers at each eta are kept as running sums that add the new row and subtract the row that
  leaves, so one RAM read per cycle is enough. They restart at replay index 0, so nothing of one
  event reaches the next.
* The local-maximum test is separable on the full-width key (see "Jet peak key"). Along eta each
  centre is compared with the maximum of the four centres on each side. Across rows, the maximum
  over the nine centres of a row is paired with the previous row and then with the pair two rows
  back, which gives the maximum of four rows. A centre is compared with the four rows above when
  it arrives and with the four rows below four rows later.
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

Jet peak key
~~~~~~~~~~~~

On window sums alone a lone tower gives 81 equal sums, so the tie rule puts its jet four rows and
four rings before the tower, and no centre within four rings of the upper eta edge can win. The
test therefore compares a four-part key: the window sum, then the centre tower, then the cross
sum of the centre's row and column inside the window (centre counted once), then a row bit that
is set in rows 0 to 3. A narrow jet resolves to its core, and the tie rule decides only between
centres whose four parts are all equal.

* The centre tower comes before the cross sum. With the cross sum first, a single count four
  rings from a hot tower (1000 at phi 10, eta 8 and 1 at phi 14, eta 12) gives the empty centre
  at (10, 12) a higher key than the hot tower, and the jet moves four rings off its energy.
* The cross sum settles centres with equal window sums and empty centre towers. Two deposits in
  one row five rings apart (40 at eta 10 and 30 at eta 15) give 36 such centres. The cross sum
  takes the jet to that row, and two deposits up to eight towers apart in one row or column
  resolve to that row or column.
* The row bit breaks patterns that repeat around phi. In a ring lit evenly, a fully saturated
  detector or a deposit on every fourth row, every centre with the highest key has an equal key
  within four rows above it, so without the bit none passes the strict test, and the event has no
  jet and HT = 0.
  The bit is constant along a row, so the row and column maxima are unchanged by it.

The key is one 52-bit number (20 + 13 + 18 + 1 bits), so the separable maxima keep their
structure and only widen.

* The cross sum is the column part plus the centre row's nine-tower sum minus the centre tower.
  The column part is the nine-row running sum of single towers per eta, beside the window sums,
  fed from the same line buffer, which holds 30 bits per eta (17 for the window sums alone).
* The centre row is four rows behind the newest one. Its nine-tower sum without the centre and
  its centre tower wait in a four-row delay of flops, so the cross sum is ready in the same
  cycle as the window sum and the latency does not change.
* The row and column maxima, the centre rows they are compared with and the four held rows of
  the test are 52 bits per centre instead of 20. Jet ET, the area term, the top 12 and the jet
  rate counter use the window sum alone.

The cost is mostly flops. In ``make synth-unit UNIT=cct_jet`` (large build, the line buffer
mapped to flops) the unit is 356,979 cells, 61,156 flops and 50,478 um\ :sup:`2` of cell area,
against 181,472 cells, 29,383 flops and 25,694 um\ :sup:`2` on window sums alone. By count of
bits, about 19,000 of the added flops are the wider pipeline rows of the test, 4,800 the
centre-row delay and 4,700 the wider line buffer. The worst slack at 2.5 ns is +895 ps against
+938 ps. With macros, the tiling rule of ``cct_ram_1r1w`` puts the line buffer of the large build
on 27 ``fakeregfile`` tiles instead of 15, still fewer than the 79 of the seed row FIFO.

Sweep schedule and queue deadline
---------------------------------

The first release broke all four passes between rows 71 and 0 and gave the queue a 90-cycle
window from the first pass-4 row. Pass 4 then delivers row 0 last, so work that has to cross the
seam gets about 13 issue cycles, which is three steps of a pop chain. In
``make test-convergence`` that schedule left 2.66 % of the high-occupancy events unconverged
although no event reached the pop budget. No target builds the first release, so this figure is
not reproduced. Moving the break alone does not help, because whatever row pass 4 delivers last
has the same problem. We therefore give the queue a deadline of up to 180 cycles after the first
pass-4 row and pay for it by starting every pass before its predecessor has finished.

Overlapped passes
~~~~~~~~~~~~~~~~~

* Pass p starts at its break row ``b_p`` and runs once round the ring in its own direction. Its
  seam lies between ``b_p`` and the row it reaches last. Pass 1 has ``b_1 = 0`` and streams
  directly behind the seed unit.
* A row that pass p writes in cycle t can be read by pass p+1 from cycle t+1. Pass p+1 starts
  once its first row and its seam row are readable, and every later row must have been written
  before the cycle in which it is read. The seam row is captured from pass p's write port as it
  goes by, so the frame buffer keeps one read port.
* Each stage has a single frame buffer, and rows are stored at their phi. Event n+1's pass p
  writes its first row 90 cycles after event n's, so event n's pass p+1 must have read each row
  before it is overwritten.
* Both rules are checked at elaboration on the schedule constants, and the reference model
  asserts that no row is read before it is written.
* A buffered pass starts its readback for the next pass ``ReadStart`` cycles after it writes its
  first row. The sweep computes ``ReadStart`` at elaboration as the earliest start at which every
  row is read at least one cycle after its write and the next pass's seam row is written before
  the first read, and it fails elaboration if the next event would overwrite a row before it is
  read.
* With the break rows 0, 30, 66 and 30, ``ReadStart`` is 41, 38 and 38, and the first rows of
  passes 2, 3 and 4 leave 44, 41 and 41 cycles after the first row of their predecessor, against
  75 for a pass that waits for its predecessor to finish. That saves 99 cycles. Every row is read
  9 (pass 2) or 16 (passes 3 and 4) cycles before the next event overwrites it, so no stage needs
  a second frame buffer.
* The break rows were chosen in the reference model at equal queue deadlines, on the 10,000-event
  high-occupancy set of ``make test-convergence`` with generator seed 202. There 0, 30, 66, 30
  converges 99.87 % at D = 180, as ``make test-convergence`` measures on this RTL, and the sets
  that reached 99.88 % to 99.90 % need a second frame buffer behind pass 1 and 3 to 15 more
  cycles of latency. The second 10,000-event set of ``make test-convergence`` took no part in the
  choice.
* At D = 180 every unconverged event of that set has used all 80 pops (``make study-queue``), so
  the pop budget is the limit. A budget of 90 would give 99.92 %, but the pop budget is 80
  (interface specification, Queue), and the target of 99.9 % is missed by three events in
  10,000.
* Breaks inside the detector can slow some events. A one-column mask line at eta 20 over rows 0
  to 53 with its seed at row 53 converges in pass 4 with these breaks, but needs 104 to 152 queue
  cycles with some of the other sets measured.
* The figures of the other break sets, of a pop budget of 90 and of the line above come from runs
  of the reference model made while the break rows were chosen. No target reproduces them, and
  they were taken with the tie rule by relative position at the seam. That rule and the present
  one differ only where a tower and its neighbour across rows 71 and 0 have equal ET.

Two queue engines
~~~~~~~~~~~~~~~~~

* Events alternate between two queue engines (``cct_queue_engine``). Each engine has its own
  FIFO, side buffer, candidate staging, pop pipeline and forwarding, so the labels of one event
  never depend on the work of another. Candidates are found once, on the pass-4 rows, and are
  handed to the engine of the event that is being presented.
* An engine opens on the first pass-4 row of its event and closes after window cycle D-1. Issue
  stops at D-6, so the last frame write comes at D-4 and the last push at D-3. The close flushes
  the FIFO, the side buffer and the staging, and the pop pipeline is empty by then. With
  D = 180 the engine's next event opens in the cycle after the close, and an assertion checks
  that the engine is idle in that cycle.
* D and the pass-4 break row are package constants (``QueueDeadline`` and ``BreakRow4``) that
  the queue takes as parameters. No register changes them, so the readout does not move.
* The engine toggles and the frame copy steps through 0, 1 and 2 on every first pass-4 row,
  from separate counters. The event number is not used for the copy because 2\ :sup:`16`
  is not a multiple of three. Assertions check that consecutive events take consecutive copies
  and the other engine, that no event takes a copy or an engine that an earlier event still
  holds, and that events reach the queue at least 90 cycles apart. Larger gaps only add margin.
* The side buffer follows pass 4's break. An entry whose 3x3 neighbourhood includes the row that
  pass 4 writes last waits there until that row is written, and the FIFO head keeps moving.
* The readout of an event starts in its last window cycle. Its 80 rows leave the queue 181 to
  260 cycles after the first pass-4 row reached the queue input, and the flag report follows at
  262. Reads of the copy run in window cycles 179 to 258, and event n+3 first writes the copy
  in window cycle 270, which leaves 11 idle cycles. An elaboration check on the constants holds
  this margin and the engine reuse (D at most two slots).

Queue frame in flops
~~~~~~~~~~~~~~~~~~~~

Every cycle a pop reads the nine towers of a 3x3 neighbourhood, one per bank, compares them
with its own label and writes the raised towers back two cycles after its issue, while the next
pop reads an overlapping neighbourhood and takes the pending writes through the forwarding path.
On top of that the pass-4 row writes a whole row and the readout reads one. This needs nine
independent read and write ports per copy with a read in the same cycle as the address. The
platform's SRAM macros have one or two ports and a registered read, and a bank holds only 24
words, so the frame is kept in flops.

Three copies hold 3 x 72 x 40 x 8 = 69,120 flops in the large build and 27,648 in the small
build. The whole large queue stage maps to 83,329 flops in ``make synth-unit UNIT=cct_queue``,
with the FIFOs, side buffers and staging of both engines.

Exact unconverged flag
~~~~~~~~~~~~~~~~~~~~~~

An event is unconverged exactly when a mask tower of its final labels has a mask neighbour
(8-connected, phi wrapping) with a higher label, or with a label where it has none. The
final-label readout (rows 68 to 71, 0 to 71, 0 to 3) presents every pair of adjacent rows, so
the flag is computed on it. Each row is compared along eta and with the row read before it, and
the report leaves for ``cct_sort_out`` two cycles after the last row, keyed by the event number
modulo 8, long ahead of the frame's release at T0+L. An event whose queue still holds entries but
whose labels are final counts as converged.

Pop chain
~~~~~~~~~

A pop's pushes land at the end of the third cycle after its issue. In the model, pushes landing
one or two cycles after the issue give the same convergence at D = 180, because the pop budget
and not the chain length limits the events that do not finish. The model has no switch for
this, so no target reproduces the run. No bypass from the raise to the issue stage is built.

Queue pushes
~~~~~~~~~~~~

Every unconverged event of the high-occupancy set issues all 80 pops. We measured in the model
where those pops go and what three changes to the pushes would give. The figures cover all
10,000 events of the set under the seed tie rule of these notes, and ``make study-queue`` prints
them, one variant of ``queue_study`` after another, into ``build/study/queue.txt``. The
unchanged queue (variant ``fifo``) gives the 13 unconverged events of ``make test-convergence``,
so the study runs the same events as the top-level run.

.. list-table:: Pops that raised nothing, unchanged queue
   :header-rows: 1

   * - events
     - pops
     - raised nothing
     - tower already waiting when pushed
     - candidate whose neighbours an earlier pop had raised
     - tower popped earlier in the event
     - other
   * - the 13 unconverged
     - 1,040
     - 190
     - 0
     - 13
     - 11
     - 166
   * - all 10,000
     - 19,301
     - 8,622
     - 1
     - 2,023
     - 57
     - 6,542

"Other" is a tower pushed by a pop whose remaining neighbours were already at or above its new
label by the time it was popped. The 13 events have 9 to 28 empty pops each.

.. list-table:: Convergence by variant, each measured alone
   :header-rows: 1

   * - variant
     - converged
     - unconverged events
   * - unchanged queue
     - 99.87 %
     - the 13 of the convergence run
   * - queued bit per tower, a pushed or waiting tower is not pushed again
     - 99.87 %
     - the same 13, 2 pushes suppressed in the whole set
   * - the same, with a suppressed push not counted among the eight of the cycle
     - 99.87 %
     - the same 13
   * - queued bit in the form the frame could carry (``staged``, below)
     - 99.87 %
     - the same 13, 2 pushes suppressed in the whole set and none in the 13
   * - no push of a tower whose whole neighbourhood the raising pop has read
     - 99.87 %
     - the same 13, 76 pushes skipped in the whole set and none in the 13
   * - queued bit and the skip above
     - 99.87 %
     - the same 13
   * - highest current label first among the ready FIFO entries
     - 99.87 %
     - the same 13
   * - queued bit and highest label first
     - 99.87 %
     - the same 13, 8 pushes suppressed
   * - a pop that raises nothing takes its issue cycle but no budget
     - 99.94 %
     - 4176, 4353, 5546, 5679, 7574 and 9792
   * - an entry that would raise nothing leaves without a pop, any number per cycle
     - 99.94 %
     - the same 6

In the ``staged`` variant a row's candidates set their bits when the row enters the staging
buffer, a pop acts after the updates at the end of its issue cycle, and a dropped push clears
the bits of its whole row. These rules avoid eight tower write ports per engine on every frame
copy.

What the figures show:

* Duplicate pushes are not where the pops go. One empty pop of the whole set was a tower that
  was already waiting, and none of the 13 events has one. Most empty pops are towers raised by
  one pop whose other neighbours were already at the label.
* An entry that can no longer raise anything is known without a frame read only when the
  raising pop has read the entry's whole neighbourhood, which happens for a tower at an eta edge
  raised from its own row. Skipping those pushes changes no event.
* Serving the highest label first changes no event, alone or with the queued bit.
* The two variants that reach 99.94 % both need to know, before the pop, that an entry raises
  nothing. That is a frame read ahead of issue, a second read of the nine banks with forwarding
  from the pops in flight. Letting such a pop go free of the budget instead changes what the 80
  pops of the specification count.

We therefore build none of the measured changes. The queued bit would cost 8,640 flops in the
three frame copies of the large build, a second row port and forwarding rules of its own, and
it changes no event of the set. The look-ahead read is not built. The queue stays as specified,
and convergence on this set is 99.87 % against the target of 99.9 %.

Centroids and far records
~~~~~~~~~~~~~~~~~~~~~~~~~

Floored integer shares moved low-energy shared clusters by up to 0.131 tower in
``make test-convergence`` on the first release, which no target builds any more. The
centroid moments therefore weight each shared tower by its share with 15 fraction bits, and the
divider's denominator is the matching fractional weight sum, zero case included. Cluster ET, the
shape and the ET balance keep the integer shares. Dividing fractional moments by the integer ET
would be wrong by most of a tower in shared clusters.

At 15 fraction bits the floored weights move a centroid by less than 1/32 tower whenever its
weight sum is at least 1600 units, which leaves the other 1/32 of the target to the rounding to
sixteenths. The bound is ``25 * 39 / W`` tower from one count of weight on, and ``50 / W`` below
it, where the cluster holds only shares of its seed's 5x5 window. A cluster below 1600 units
rests on a few thousandths of a count, and its centroid has no such bound (interface
specification, Cluster properties).

The weights cost the back end the following:

* The split's column dividers find the second weight ``w_b`` with a 27-bit quotient, because
  ``w_b`` is at most half of ``32768 ET_t``. Each step takes two quotient bits and compares the
  partial remainder with one, two and three times the seed sum side by side. A first stage forms
  the triple, and seven stages of two steps follow, so the divider keeps its eight stages and
  share row 0 stays 16 cycles after the first readout row. The split checks that depth against
  the cluster unit's offset at elaboration.
* The integer share is ``w_b`` shifted right by 15, so it is exactly the share of the Split
  section, and each share travels with its 28-bit weight.
* The gather sums the weights and the weighted eta and phi offsets of each seed's 5x5 window
  beside the integer share sum. The per-label store entry carries the 33-bit weight sum and two
  35-bit moments.
* The pools keep integer sums. The finalize shifts every pool term left by 15 as it adds it to
  the seed's sums.
* The centroid dividers take ``2W`` (41 bits) as denominator and numerators of 51 bits (eta) and
  53 bits (phi, offset by ``2304 W`` so that it is never negative). They keep one quotient bit
  per stage, and the finalize keeps its latency of 35 cycles. The shape divider still divides by
  the integer ET.
* A cluster can have ``E = 0`` and ``W > 0`` when it only receives fractions of a count. Its
  centroid comes from the weights and its shape is 0. With ``W = 0`` the centroid is the seed.

Far-tower energy
----------------

Far towers reach their pools merged by label, eight labels per row, at the rate of the rows.
Rows of dense events hold up to nine runs of far towers, so three run records per row would drop
far-tower energy into unclustered ET in 8,028 of the 10,000 high-occupancy events and 2,367 of
the 20,000 mixed events (``make study-far``).

Figures
~~~~~~~

The reference model splits every event of the generated sets and counts the run records
(maximal runs of far towers with one final label in a row), and the same records merged by label
within each row. ``make study-far`` runs ``far_study`` on the sets and prints the figures below into
``build/study/far.txt``.

.. list-table::
   :header-rows: 1

   * - figure (large build)
     - high occupancy, 10,000 events
     - showers, 20,000 events
     - mixed latency set, 20,000 events
   * - run records per row, maximum and 99.99th percentile
     - 9 and 7
     - 3 and 1
     - 8 and 6
   * - run records per event, maximum and 99.99th percentile
     - 137 and 134
     - 9 and 7
     - 121 and 118
   * - distinct far labels per row, maximum and 99.99th percentile
     - 5 and 4
     - 2 and 1
     - 5 and 3
   * - records per event merged by label in each row, maximum and 99.99th percentile
     - 97 and 94
     - 7 (maximum)
     - 85 and 85

Of the 720,000 high-occupancy rows, 19,744 hold four runs, 4,859 five, 896 six, 159 seven, 18
eight and one nine, and no row holds more than five far labels. The showers hold at most two
labels in a row, so eight label slots per row leave a margin of three over the worst row of the
sets.

The eta width allows far more. A converged event has at most 20 runs in a row of the large build
(8 in the small build), because touching mask towers carry one label, and an unconverged event up
to 40 (16). Constructed images reach 20 runs with 20 distinct labels in 67 rows (1,340
records), or with two labels alternating in 65 rows (1,358 records), and are the ``far_worst``
cases of the top-level tests. On the large ``far_worst`` case ``make study-far`` gives at most
1,358 records per event, and 1,340 when they are merged by label in each row.

Candidates
~~~~~~~~~~

* **Run records into a buffer, drained into the pools.** The front end must still cut a row into as
  many records as the row has runs (at least nine, with margin twelve), and a buffer of up to 137
  records per event, written with a row's records in one cycle and read at several per cycle, sits
  behind it in each event parity. The drain itself is not the difficulty on these sets, because a
  drain of four records per cycle ends 3 cycles after the last row on the worst event
  (``make study-far``). The difficulty is the width of the front end and of the buffer's write
  port, which grow with the runs of the worst row, and the worst case of the eta width (1,358
  records) is beyond any buffer.
* **Records merged by label before they are buffered.** A row then carries at most its distinct
  far labels, five on these sets, and 97 records per event. With eight label slots per row the
  whole row's records reach the pools in the row's pipeline slot, so the buffer shrinks to the
  stage registers and the drain keeps pace with the rows. We build this candidate without a
  separate buffer.

Label slots
~~~~~~~~~~~

``cct_props_far`` takes one share row per cycle and passes it through five stages.

1. Slots. A far tower is the first of its label when no far tower below it in eta carries the
   same final label (a 40-tower triangle of 6-bit compares). A prefix count of the first towers,
   four bits wide and saturating at nine, numbers the labels, so the first towers of the ninth and
   later labels all count nine and match no slot. Slot k (0 to 7) takes the label of the one first
   tower whose count is k+1, and a valid bit, which is clear when the row has k labels or fewer.
2. Group sums. Each far tower belongs to the valid slot that holds its label, and a far tower whose
   label has no valid slot is dropped. An empty slot matches nothing, so far towers of label 0 are
   not taken by empty slots. ET and ``ET * eta`` of each slot are summed in five groups of eight
   towers, and each slot looks up its seed's phi.
3. Row sums and phi differences, with the dropped and unlabelled ET of the row.
4. Phi moments, one multiplier per slot.
5. Pools. The eight slots of a row hold distinct labels, so each of the 64 pool entries takes at
   most one record per row, chosen by a one-hot select, and keeps its one adder. Records of one
   label need no merge.

Assertions check in every run that the valid slots of a row hold distinct labels and fill from
slot 0, that each far tower matches at most one slot, and that the slot ETs of a row plus its
dropped ET equal its far ET.

Eight slots are three above the largest row of the sets. By distinct far labels the 720,000
high-occupancy rows hold 334,023 one, 102,857 two, 9,281 three, 235 four and 2 five
(``make study-far``), so each further label is rarer than the one before by a growing factor
(3.2, 11.1, 39.5 and 117.5). If the factor keeps growing, a row with six labels is expected well
under once in these rows and one with nine far less often. This is an extrapolation from the two
five-label rows and the 235 four-label rows, not a measurement.
The small build's rows are 16 towers wide, so its converged events can never hold more than eight
far labels in a row.

Beyond the bound
~~~~~~~~~~~~~~~~

A row with more than eight far labels keeps the first eight in eta order, and the towers of the
others are dropped, summed into the event's unclustered ET and flagged (far-drop flag and
``CNT_FAR_DROP``), as the Split section of the interface specification gives it. Nothing else
is dropped. Runs and records per event do not count and no timing enters the rule, so the model
reproduces a dropping event bit for bit. In the ``far_worst`` images the two-label rows lose nothing
(two slots each), and the 20-label rows keep their first eight labels and drop twelve.

The drain's end
~~~~~~~~~~~~~~~

The pool write of a row is the drain, and it ends with the rows. Share row 71 (readout index 75)
reaches the properties 91 cycles after the event's first final-label row, its records are in the
pools four cycles later, and the pools are reported complete at +96 in every event, whatever its
far towers.

The finalize starts in the cycle after both the pools and the seed records of the event are in.
The seed records of row 71 are in 13 cycles after share row 71 when the seed row FIFO has no
backlog. The FIFO takes one cycle per row and ``ceil(n/4)`` for a row of n seeds, so it can fall
behind the rows by at most the sum of ``ceil(n/4) - 1`` over the rows, which is below
``64 / 4`` = 16 for the 64 labelled seeds. The seed records are therefore in by +104 + 15 = +119
at the latest. The finalize takes 35 cycles from its start, so the clusters are valid by +155 at
the latest. In the unit test (``make test-unit-cluster``), whose last rows hold up to 64 seeds,
the clusters come 140 to 149 cycles after the first readout row, so the seed records are in at
+104 to +113.

Two limits hold this:

* The cluster deadline ``L - 24`` (T0+606 at L = 630) less the latest first readout row the
  cluster unit allows (T0+428) gives a budget of 178 cycles, 23 more than +155.
* Event n's banks (pools, seed phi, leading seeds, sums and tag) are cleared or loaded by the event
  pulse of event n+2, the cycle after its first final-label row at the cluster unit, which is at
  least 2 x 90 cycles after event n's. Every read of event n's banks by the far stage and the
  finalize comes before its clusters are valid at +155, so before +181.

An elaboration check in ``cct_props`` holds ``max(PoolsDone, SeedsDoneMax) + 1 + FinalLatency``
(``max(16 + 75 + 5, 16 + 75 + 13 + 15) + 1 + 35``) against the budget and against two slots, with
the constants kept beside it. Assertions check the constants against the unit's actual timing in
every run: share row 0 at ``ShareOffset`` (16) after the first readout row, pools complete
``FarLatency`` (5) after the last share row, seed records in between 13 and 13 + 15 cycles after
it, and clusters valid ``FinalLatency`` (35) after the start. The existing assertion that no event
pulse arrives while two events are in flight holds each bank from its event's pulse until its
clusters are valid, and another checks that no event pulse replaces the seed phi or pool bank of
a parity while a row of that parity is in the far stage, so every seed phi lookup reads the entry
of its event. The seed records, not the pools, decide when the finalize starts.

One event's rows occupy the far stage for 72 consecutive cycles, and the next event's first row
comes at least 90 cycles after its predecessor's, so the rows of two events never meet in the
stage, and one set of pool adders serves both banks. No record buffer, drain or pool write port
per parity is needed.

The seed phi of a far label comes from the delay line's seed phi table. Its row is usually read out
after the label's far towers, because the final label is the component's highest own label, so
the table is written from the delay-line rows at seed time, kept for the five events the delay line
holds, and read once at the event's first final-label row into the seed phi bank of the event's
parity. The eight slots each read that bank through a 64:1 multiplexer in stage 2.

Cost
~~~~

Against three run records per row, the eight slots cost five more sets of group sums, seed-phi
lookups and multipliers, the slot triangle of 780 label compares, 320 member compares and
eight-way instead of three-way pool selects over 64 entries, and they need no merge. When the
slots were added, ``make synth-unit UNIT=cct_props SYNTH_FILES=rtl/cct_div.sv`` (large build, RAMs
as flops) measured 1,199,410 cells against 1,113,924 (+7.7 %), 196,042 flops against 194,693 and
172,781 against 163,024 um\ :sup:`2` (+6.0 %). The worst slack at 2.5 ns was +522.4 ps against
+419.8 ps, on the far stage's bank select, where the pool stage's parity bit, buffered out to the
bank multiplexers of the 2 x 64 pool entries, arrived after 1,958 ps. The slot stage sits where a
run count would, and the member compares go ahead of the group sums, so the stage stays five
cycles long.

Decisions
---------

Six choices shape the design. Each makes it simpler or closes a fault found in review.

* The readout of the final labels covers rows 68 to 71, 0 to 71 and 0 to 3. Shares at the seam
  then see every competing seed, and the 3x3, 5x5 and 9x9 box sums for the shape and isolation
  are taken from this readout. Only the row of each seed (the seed phi table) and the seed
  records are kept from seed time, because the sharing and the box sums need nothing else.
* A row's far towers are merged by label and up to eight labels per row are accumulated as the
  row passes ("Far-tower energy"). Towers of a further label are dropped and flagged. The result
  then depends only on the event's labels and never on a queue's or a drain's timing.
* A commit copies the shadow tables into the active ones in one cycle when the committed event's
  first row reaches calibration. Both banks are flops because every tower reads its ring's table
  every cycle, so the copy costs nothing and the shadow always starts from the active contents.
* Seeds follow one total order of towers, by ET and then raster position, with the cut at the
  seam between rows 71 and 0 ("Seed tie rule"), so a plateau that closes round phi still gives a
  seed.
* The queue is specified cycle by cycle (interface specification, Queue), so the reference model
  reproduces unconverged events bit for bit.
* The sweeps overlap and the queue runs on two engines with a 180-cycle deadline, as described
  under "Sweep schedule and queue deadline", because a 90-cycle window cannot finish the work
  that crosses the last pass's seam.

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
     - one ``cct_ram_1r1w`` frame each, rows at their phi
   * - queue frame
     - 72 label rows
     - nine flop banks by (eta mod 3, phi mod 3), three copies by a modulo-3 event counter
   * - queue FIFO, side buffer and staging
     - 256 and 16 tower addresses and 8 candidate rows, per engine
     - flops
   * - delay line
     - subtracted ET and own label per tower
     - circular ``cct_ram_1r1w`` over several events
   * - seed phi table
     - row (phi) of every own label, 64 x 7 bits per event, written from the delay-line rows as
       they pass and stored after row 71
     - ``cct_ram_1r1w`` of five events in the delay line (``u_seed_phi``), read at the event's
       first final-label row
   * - seed phi banks
     - the seed phi table of two events by parity, loaded by the event pulse and read by the eight
       far-label slots and the four finalize lanes
     - flops (2 x 448 bits), one 64:1 read mux of 7 bits per slot and lane
   * - seed row FIFO
     - up to 32 rows that hold a seed or close the event
     - ``cct_ram_1r1w``, 32 deep
   * - seed store
     - seed records of two events by own label
     - four ``cct_ram_1r1w`` banks by the low bits of the label
   * - calibration tables and mask
     - shadow and active sets
     - flops
   * - jet line buffers
     - row sums over nine towers and single towers of the last nine replay rows
     - one ``cct_ram_1r1w``, 9 x 1200 (9 x 480 in the small build)
   * - jet centre rows
     - nine-tower sum without the centre and the centre tower of four rows
     - flops
   * - jet pipeline rows
     - keys and test bits of four centre rows, two pair-maximum rows, one row maximum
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

In synthesis every ``cct_ram_1r1w`` over 4,096 bits is tiled onto ``fakeregfile`` macros. The
mapper takes the pins of the tiles for one small load, so an array more than eight tiles wide
drives its enables and addresses through a buffer tree of one root and one leaf per eight tiles
(``cct_ram_fanout``). The seed row FIFO of the properties stage is the widest array, with 79 tiles
in the large build by its row width, and without the tree its write and read enables took about
2 ns before placement. That figure is from a synthesis of the RTL before the tree and is not reproduced by a
target.

Register port
-------------

The AXI4-Lite port of the register block (``cct_csr_spy_regs``) has one register stage in front of
everything it drives. A channel handshake loads the address, or the data and strobes, into the
stage, together with the decoded register selection, and the access acts from the stage in the
next cycle. We stage the port for two reasons.

* A write reaches the calibration and mask shadow tables, the settings, the snapshot and the
  commands, and in the large build each bit of write data fans out to some 700 flops. Decoded
  straight from the pins, that fan-out shares the cycle with the master's output delay and does
  not fit the period. From the stage it starts at a flop, and the table write and read ports of
  ``cct_calib`` are driven from flops.
* AXI allows no combinational path from an input to an output of an interface. The readies are
  therefore taken from flops only. A ready is low from the cycle after its channel is accepted up
  to the cycle in which the response is taken, so a write or a read occupies its side of the port
  for at least three cycles.

Some consequences of the stage:

* A write and a read accepted in the same cycle both act in the next cycle, so the read returns
  the value before the write.
* ``cct_calib`` loads the table word of a read only in the read's act cycle and holds it until
  the next table read, which cannot come before the response is taken. ``rdata`` therefore stays
  stable while a response waits. The word passes one multiplexer to ``rdata``, starting at the
  table's read flop.
* Shadow writes and commits are refused while COMMIT_PENDING is set, decided from the state of
  the act cycle.
* An access accepted but not yet acted when ``rst_n`` falls is dropped with no response, because
  the stage valid bits take the asynchronous reset.

Spy
---

The spy only listens. It takes the lane ports and the output stream at the top level, so the event
path carries no spy logic and its timing cannot change when a capture or a readout runs. The unit
is split into the register block (``cct_csr_spy_regs``), the capture (``cct_csr_spy_capture``) and
the readout (``cct_csr_spy_readout``), with the buffers in ``cct_csr_spy``.

* The ingest gives one pulse per lane in the port cycle of the header it accepts for a slot. The
  capture delays the lane ports by two cycles, so a header accepted at T0-1 arrives with the
  trigger decision, which is made one cycle after the T0 pulse from the registered tag. Each lane
  then writes its 74 words into a separate buffer, so all lanes can write in the same cycle.
* A lane without an accepted header writes nothing. Its bit in the header mask stays clear and the
  readout sends zeros for it, so stale words of an earlier capture never leave the block.
* The output frame is recognised on the output stream by the event number in its header beat. A
  frame dropped by the output FIFO never reaches the stream, so the capture counts T0 pulses
  against frame reports, which come one per T0 and in order, to find the spy event's report and
  its dropped bit. Event numbers are not used for this.
* The readout issues one buffer read per cycle into a four-word FIFO while the FIFO and the read in
  flight leave room. A stalled stream then never loses a word, and a running one gets a word in
  every cycle.
* Arming, reading and capturing never meet on one buffer, because a buffer is readable only once
  its capture has ended and an arm is refused while a readout runs.

Reset
-----

``rst_n`` is released through a two-flop synchronizer (``cct_rst_sync``), and every unit takes the
synchronized reset as the asynchronous reset of its flops and nowhere else. Before layout the
synchronized reset is one unbuffered net of tens of thousands of loads, so a gate with the reset
as a logic input would take the slew of that net.

The register block holds ``awready``, ``wready`` and ``arready`` low in reset without such a gate.
Its readies are a function of flops only, and one of them (``open_q``) is cleared by the reset and
set at the first edge after the release. The readies are therefore low in reset and in the first
cycle after it, and an access presented in that cycle is accepted in the next.

Every flop must leave reset in the same cycle, so the release must meet removal at its own edge
and recovery at the next edge at every flop. If ``open_q`` left reset a cycle before ``wr_act_q``,
a write accepted in the first cycle it allows would neither act nor get a response. No layout contains the synchronizer and the whole tree, so we time the release
against a model of the tree:

* From the clock edge at the synchronizer's last stage to each reset pin, the tree takes at most
  500 ps and at least 125 ps, which is the port budget of the layout SDC (20 % and 5 % of the
  period).
* Every pin of the tree has a 320 ps transition, the library's maximum transition, to which
  layout repairs the tree.
* Clocks are ideal, and the asynchronous ``rst_n`` itself is not timed, because only the
  synchronizer samples it.

The whole-design timing puts the budget on the clock-to-output arc of the synchronizer's last
stage, and ``make sta-ports`` puts it on the input delay of a unit's ``rst_ni`` with the net inside
the unit ideal. A unit layout times its own buffered tree from ``rst_ni`` with the same port budget.
The ideal clocks leave out the skew between the synchronizer and the flops, which the removal
margin must cover. Whether the tree of the whole design fits in 500 ps is not known until the top
level is laid out.
