Design review
=============

Each row below is a fault or a broken rule shown with a concrete case, with its fix in the design or
the specification and the test or run that covers it. Rows 1 to 15 come from two independent reviews
of the design proposal before design work, made from the requirements and the proposal alone. The
convergence redesign (overlapped sweeps, two queue engines, the exact unconverged flag and weighted
centroids) was reviewed the same way twice more. Rows 16 to 19 come from the review of its first
proposal, and rows 20 to 29 from the review of the architecture notes that describe it. Row 30 is a
fault of jet placement with a peak test on window sums alone. Three later changes (the jet peak key,
far towers merged by label, and a queued bit against duplicate queue pushes) were reviewed as a
proposal, which gave rows 31, 35 and 41 to 43, and the notes of the jet key and of the far towers
were then reviewed on their own, which gave rows 32 to 34 and 36 to 40. Rows 44 to 46 are RTL faults
found by top-level cases written from the specification. Rows 47 to 49 come from a review of the RTL
against the coding rules. Rows 50 to 52 come from a review of the seed tie rule by raster order
across the phi seam, made from the requirements and the architecture notes alone. Row 53 comes from
a review of the output FIFO against the stream rule of the interface specification. Rows 54 to 58
are RTL faults and sign-off gaps found in a review of the RTL and its checks. Rows 59 to 64 come
from a review of the staged register port and the 15-bit centroid weights, made from the
requirements and the architecture notes alone. Row 65 is a gap in the stream rule of the interface
specification.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - 1
     - A shower centred at phi 70 came out as two jets because a 4-row replay halo hid the equal
       window sums at centres 68 to 71 from the test at centre 0.
     - high
     - Pile-up replays 88 rows (64 to 71, 0 to 71, 0 to 7), with rows 0 to 7 copied aside during the
       main replay. The clustering path starts at row 71.
     - The replay order across back-to-back events in the front-end unit test (``make
       test-unit-front``). Jet unit test (``make test-unit-jet``), both builds against a NumPy
       implementation of the jet rules: showers centred on every phi from 68 to 4, single towers
       whose equal window sums form plateaus across the seam, and back-to-back events with no idle
       cycle between replays. The top-level cases ``jets_seam_centres`` and ``jets_seam_plateaus``
       (``make test-top``) compare the whole frame with the model.
   * - 2
     - With lane 0 down during lock, lane 1 supplied the first header and T0 came 4 cycles late, so
       lane 0 failed for good on its return. One spurious start strobe after the quiet gap did the
       same to every lane.
     - high
     - Lock only on an event in which every enabled lane shows one header within 17 cycles with the
       same crossing ID, its own lane number and a good CRC, with retry. Lock state and phase are
       readable.
     - Ingest unit test (``make test-unit-ingest``), with T0 checked on every event: lock with a
       lane disabled, a lone header and start strobes without valid words before the traffic
       (``spurious_start``), and reset released in the middle of an event's headers
       (``reset_mid_header``). In ``disabled_first_lane`` the only lane at skew 0 is disabled for
       the lock, so T0 comes 4 cycles late. Enabled again, the lane fails on every event until a
       resync brings T0 back to its header. The top-level ``late_lock`` and ``small_late_lock``
       cases (``make test-top``) do the same in both builds and check L on every frame. The
       ``lock`` and ``lock_corners`` cases check L after locks with a lane disabled and after a
       lane enabled in the cycle its window opens. ``resync_corners`` and ``reset_tables`` put a
       header in the first cycle after a reset, ``reset_mid_frame`` puts a header set in the last
       cycle of the internal reset, and each checks L on the frames after the next lock.
   * - 3
     - A serpentine mask was reported converged with a raise still in the pop pipeline, and late
       pushes landed in the next event's FIFO.
     - high
     - Issue stops six cycles before the deadline so every push lands inside the window, and queue
       state belongs to one event on one engine. The flag is the fixed-point test on the final
       labels (row 16).
     - Queue unit test (``make test-unit-queue``) with walks whose last raising pop issues in each
       of the last four issue cycles, converged and not, and parallel walks that converge with
       exactly 80 pops or need an 81st, each with its pop count and the entries left at the close.
       The assertion in ``cct_queue`` that compares every flag with a fixed-point check of the
       whole frame copy runs in the unit test and in every top-level case. Every top-level case
       expansion runs four single extra sweeps, forward and reverse from two start rows each, over
       each event that the model reports converged, and fails if any of them changes a label
       (verification notes, Independent checks). The ``serpentine`` case (``make test-top``) takes
       serpentine masks through both checks.
   * - 4
     - A candidate in row 70 raised a row-71 tower whose neighbourhood needs row 0, written last,
       and the head waited about 65 cycles.
     - high
     - Pushes into pass 4's break row made before its last row is written go to a side buffer served
       from cycle 72.
     - The queue unit test (``make test-unit-queue``) with the ``break_snake`` cases (snakes across
       rows 29 to 31), ``side_full`` and ``last_over_first``, each checked for its pop count and the
       entries left at the close, and the convergence run on the high-occupancy set (``make
       test-convergence``).
   * - 5
     - A resync with a 50-cycle phase shift put two events 50 cycles apart, so they met in the first
       sweep and shared the queue.
     - high
     - The old timer runs until the verdict. The new one takes over at its first T0 at least 90
       cycles after the last old T0, and the slots between give empty resync frames.
     - Ingest unit test, resync with phase shifts of 1, 45 and 89 cycles, and the top-level
       ``resync`` case (``make test-top``), which resyncs under shower traffic with the same three
       shifts and compares every frame before, between and after them with the model.
   * - 6
     - Single copies of the seed table and pool accumulators let event n+1 overwrite seed positions
       and pools that event n still needed.
     - high
     - Seed positions, ET and box sums are taken from the final-label readout. Far towers can
       need their seed's phi before the seed's row is read out, so the delay line carries a seed
       phi table for each of the five events it holds, and it is copied into a bank by event
       parity at the event's first final-label row. The pools, seed phi, leading seeds and seed
       records of the split and properties are all banked by event parity.
     - Cluster unit test (``make test-unit-cluster``), back-to-back dense events with different
       seeds under the same labels. ``far_banks`` and ``small_far_banks`` (``make test-top``) run
       pairs of back-to-back events with the same columns whose leading seeds swap, and the
       expansion fails if a pair keeps its leading seeds.
   * - 7
     - A commit at T0 of event n+1 changed the table while row 71 of event n was still in
       calibration.
     - medium
     - Calibration copies the shadow tables when the first row of the committed event reaches it,
       using the bank bit in the event tag.
     - Front-end unit test, copy on the bank change, and the top-level ``commits`` case with a
       commit at every cycle of the slot period (``make test-top``).
   * - 8
     - Equal-ET seeds sharing a tower could not apply "ties to the lower label" with only a seed
       flag, and the seam reversed the order.
     - medium
     - The delay line carries every seed's own label and ranking is by (ET, own label).
     - Cluster unit test (``make test-unit-cluster``), equal-ET seed pairs sharing towers in row
       30 and across the seam in rows 71 and 1. ``split_ties`` and ``small_split_ties`` (``make
       test-top``) put four equal seeds round a tower across the seam and four seeds whose higher
       two are equal round a tower away from it, against the model.
   * - 9
     - Two parity copies of the queue frame left under ten cycles between the end of event n's
       readout and event n+2's first write.
     - medium
     - Superseded by three copies (rows 16 and 22). Reads of a copy run in window cycles 179 to 258
       and event n+3 writes it at 270, 11 cycles later. An elaboration check in the queue holds the
       margin.
     - Elaboration check in the queue, the back-to-back events of the queue unit test, and the
       20,000 events at full rate of ``make test-latency`` (outside CI).
   * - 10
     - A saturated tower made 81 window sums equal at full scale, so the tie rule moved the jet four
       towers and deleted a neighbouring jet.
     - high
     - Window sums stay at full width for the local-maximum test and the area subtraction.
       Saturation applies only to the reported ET and its flag.
     - Jet unit test (``make test-unit-jet``): saturated towers at phi 20 and 28 give both jets on
       their own towers with the sat bit set and J above 65535, in both builds, and a band of
       saturated rows gives full-scale window sums of 663,471. The top-level case
       ``jets_saturation`` (``make test-top``) compares the whole frame with the model.
   * - 11
     - A commit described both as a copy and as a bank switch gave different tables after a partial
       update.
     - high
     - A commit copies shadow to active and the shadow keeps its contents, so a partial update
       changes only what was written.
     - Front-end unit test, and the top-level ``commits`` case, in which every commit changes one
       gain and one mask row on top of the earlier ones (``make test-top``).
   * - 12
     - In an unconverged event, far towers could carry a label no seed carries, so their ET reached
       no cluster and was not unclustered either.
     - high
     - A pool whose label no seed carries goes to the seed with that own label.
     - Cluster unit test, orphan pool, with the ET balance assertion.
   * - 13
     - A readout with two halo rows computed shares at the seam without all competing seeds, so a
       30-count tower gave 50 counts.
     - high
     - The readout is rows 68 to 71, 0 to 71 and 0 to 3 (80 rows), and shares are computed for rows
       70 to 1 with full context.
     - Cluster unit test (``make test-unit-cluster``), clusters wrapping the seam and seeds in rows
       0 to 2 and 69 to 71, in which seeds in row 69 share towers of rows 70 and 71 with seeds in
       rows 70 and 0 of their component. Seeds in rows 68 and 0 share a tower of row 70 only in the
       small build.
   * - 14
     - A commit made before the first lock never completed, since no T0 ever came.
     - medium
     - A commit takes effect at once while the ingest has never locked since reset.
     - Front-end unit test, commit before lock, and every top-level case, which write and commit
       their settings before the first lock (``make test-top``).
   * - 15
     - Isolation sums for seeds near the seam missed up to 22 of 56 annulus towers.
     - medium
     - Box sums are taken from the 80-row readout, which holds rows r-4 to r+4 for every seed.
     - Cluster unit test, seeds in rows 0 to 2 and 69 to 71 with deposits across the seam.
   * - 16
     - A 150-cycle queue window with one queue engine: event n pops until cycle 144 while event
       n+1's candidates arrive from cycle 91, so they enter event n's FIFO or use event n's issue
       cycles, and event n+1's labels depend on event n's work. Two frame copies also fail past a
       100-cycle window.
     - high
     - Two queue engines alternating by event parity, each with its own FIFO, side buffer, staging,
       pop pipeline and forwarding, three frame copies by event modulo three, and a deadline of at
       most 180 cycles.
     - Queue unit test (``make test-unit-queue``), eight deadline events back to back on both
       engines, the ``deadline`` top-level case (``make test-top``), the elaboration check on the
       frame lifetimes, and the ``queue_copies`` proof (``make formal``).
   * - 17
     - Moving the break alone only moves the problem, and breaks inside the detector can slow events
       that converge with every break at the seam (a one-column mask line with its only seed at one
       end).
     - high
     - The overlap pays for a longer deadline, and the break rows are chosen from the model's
       figures at equal deadlines with unconverged towers histogrammed by distance from each break.
     - The ``convergence`` top-level case (one-column lines at eta 0, 20 and 39, components across
       every seam) and the convergence run (``make test-convergence``).
   * - 18
     - Fractional shares in the centroid numerator divided by the integer cluster ET: seeds of ET 99
       and 100 two towers apart with thirteen towers of ET 1 give 11.84 against 11.00 in float.
     - high
     - The fractional weight sum is accumulated beside the moments and is the divider's denominator,
       zero case included. Integer ET stays for ET, shape and the balance.
     - The centroid comparison with the float split, with 0 beyond 1/16 tower of the 289,561 and
       289,146 clusters of the two high-occupancy sets and of 52,942 shower clusters, outside the
       exempt class of weight below 1600 units (``make test-convergence``, ``make test-convergence
       HOLDOUT=1``, ``make test-showers``), and the cluster unit test (``make test-unit-cluster``)
       with the 99 and 100 seed pair.
   * - 19
     - The first overlapped schedule read each pass's start row and wrap row in or before the cycle
       in which they are written, so the break row read the previous event's data.
     - medium
     - A row is readable from the cycle after its write, the wrap row is captured from the
       predecessor's write port, and the reference model asserts that no row is read before it is
       written.
     - The model's schedule check, which derives every pass's read and write cycles from the break
       rows and read starts and stops the model from loading if a row is read in or before the
       cycle in which it is written, so it holds for every case. ``make test-model`` shows that it
       rejects the read start of pass 2, 3 or 4 one cycle earlier. The ``convergence`` case (``make
       test-top``) has components straddling each pass's seam, and the sweep frame buffers assert
       in the sweep unit test (``make test-unit-sweep``) and in every top-level case that no row is
       read back before it is written.
   * - 20
     - The pass offsets 37, 55 and 37 were compared with 76, which includes the pass's read-to-write
       delay. Taken as first-row-out offsets, passes 2 and 4 read rows 35 and 36 two cycles before
       they are written and use the previous event's rows.
     - high
     - Offsets are counted from read to read and include the sweep's own read-to-write delay. Each
       buffered pass computes at elaboration, from its own break row and the next pass's, the
       earliest read start at which every row of its frame buffer is read at least one cycle after
       it is written.
     - Sweep unit test with back-to-back events (``make test-unit-sweep``), the read start computed
       at elaboration from the break rows, and the unread-row assertions of every frame buffer.
   * - 21
     - With pass 3 starting 55 cycles after pass 2 and the write direction alternating per event,
       event n reads rows 35 and 71 of buffer 2 in the cycles in which event n+1 writes them.
     - high
     - Every pass keeps one write order, the offsets leave margin before the next event's write, and
       the elaboration check requires each read strictly before the overwrite.
     - Sweep unit test with back-to-back events and gaps, the elaboration check on the overwrite
       margin, and the assertion that a write never overtakes a pending readback.
   * - 22
     - The memory table still listed two queue-frame copies, which the new lifetime of about 260
       cycles cannot support.
     - low
     - Three copies (architecture notes, Memories).
     - Elaboration check of the copy reuse in the queue, and an assertion that no event takes a copy
       whose previous holder is still being read out.
   * - 23
     - Copies picked by event number modulo three fail at the 16-bit wrap of the event number (65535
       and 0 both select copy 0), and crossing IDs step by 9.
     - medium
     - A dedicated modulo-3 counter advanced once per event picks the copy.
     - Queue unit test (``make test-unit-queue``), whose event number starts at 0xfffa and wraps,
       and an assertion that consecutive events take consecutive copies.
   * - 24
     - An engine's next event opens in the cycle after the deadline, so an entry left in the FIFO
       could be popped into the next event's frame.
     - medium
     - The engine flushes its FIFO, side buffer and staging when its window closes, one cycle before
       its next event can open, and its pop pipeline is empty by then. An assertion checks that the
       engine is idle when the next event opens.
     - Queue unit test, deadline events that end with entries left followed by events with full
       FIFOs on the same engine, and the occupancy check at every close.
   * - 25
     - All margins assume events exactly 90 cycles apart. A resync that brought an event in after 81
       cycles would break the frame buffers and the copy reuse.
     - medium
     - No change. The slot timer and the resync takeover never start two slots closer than 90 cycles
       (Event timing and lock in the specification). Larger gaps only add margin. An assertion at
       the queue input holds the rule.
     - The ``resync`` and ``resync_corners`` top-level cases, the spacing assertion at the queue
       input and the event-order assertions in the top level.
   * - 26
     - Jets and sums are ready near T0+300 but leave at T0+L, so they must be held over four or five
       later events, and the memory table had no store for them.
     - medium
     - The sort and output unit keeps jets and sums per event number modulo 8, as it does for the
       flags.
     - Every top-level case compares the jets and sums of every frame against the model, and the
       output unit asserts that they arrive before T0+L-24.
   * - 27
     - A deadline held in a register and changed between events would make two readouts overlap.
     - low
     - No change. The deadline is a package constant.
     - Not applicable.
   * - 28
     - The example of the one-column line was wrong for a pass-4 break at 35 or 36, which converge
       it in pass 4 without pops.
     - low
     - The example and the break rows are taken from the model's figures.
     - The ``convergence`` case (``make test-top``) runs the one-column line at eta 0, 20 and 39
       against the model, which converges each of them in pass 4 without a pop. ``make
       test-model`` asserts this for the line at eta 20.
   * - 29
     - A row loop with six registered prefix levels cannot keep one row per cycle, since each row
       needs the previous row's output.
     - medium
     - No change. The loop carries labels as thermometer codes and closes dilate, merge and the
       six-level segmented scan in one cycle.
     - Sweep unit test at one row per cycle (``make test-unit-sweep``), and the whole-design
       synthesis at 2.5 ns, in which the four passes meet the period with +1,793 to +1,805 ps in
       the small build and +1,720 to +1,763 ps in the large build (``make synth-small``, ``make
       synth-large``, sign-off notes, Synthesis).
   * - 30
     - A lone tower gives 81 equal window sums, so a test on window sums alone put its jet four
       rows and four rings before the tower, and no centre within four rings of the upper eta edge
       could ever win.
     - high
     - The peak test compares a key of window sum, centre tower, cross sum and row bit (Jets in the
       specification). A lone tower's jet is centred on the tower at every eta and across the seam.
     - ``jets_key`` and ``small_jets_key`` (``make test-top``): a lone tower at every eta of each
       build away from the seam, and at both eta edges in each of rows 68 to 71 and 0 to 3. The
       key events of ``make test-unit-jet`` against the brute-force finder.
   * - 31
     - A key of window sum then centre tower leaves 36 tied centres with empty centre towers for
       40 counts at eta 10 and 30 at eta 15 in one row, and the tie rule picked a centre four rows
       away.
     - medium
     - The cross sum of the centre's row and column inside the window decides between such
       centres, so two deposits up to eight towers apart in one row or column resolve to it.
     - The 40 and 30 pair in the middle and at both eta edges, and equal pairs 1 to 8 apart in
       eta, phi and diagonally, in ``jets_key`` and ``small_jets_key``, and the same in ``make
       test-unit-jet``.
   * - 32
     - With the cross sum ahead of the centre tower, 1000 counts at (10, 8) and one count at
       (14, 12) gave the empty centre (10, 12) the key (1001, 1001, 0) over the hot tower's
       (1001, 1000, 1000), so the jet moved four rings off its energy. Two towers of 50 diagonally
       next to each other put the jet on an empty tower.
     - medium
     - The centre tower comes before the cross sum in the key.
     - The hot tower with a single count at four placements and the diagonal pair of 50 in
       ``jets_key`` and ``small_jets_key``, and the same kinds in ``make test-unit-jet``.
   * - 33
     - A pattern that repeats around phi (every tower saturated, a ring lit evenly at 500, 1000
       counts on every fourth row) gave no jet and HT = 0, because every centre with the highest
       key has an equal key within four rows above it.
     - medium
     - A row bit set on centre rows 0 to 3 is the last part of the key. It is constant along a
       row, so the separable maxima keep their structure. The seed rule, which had the same
       property, orders equal towers by raster position across the seam instead (architecture
       notes, Seed tie rule).
     - The three patterns in ``jets_key`` and ``small_jets_key`` and the repeating-phi key events
       of ``make test-unit-jet``.
   * - 34
     - The specification's lone-tower example gave the interior counts of equal sums (81 and 17)
       as holding at the eta edges too, where they are 45 and 13.
     - low
     - The example is worded for a tower away from the edges and gives the edge counts.
     - The lone towers at every eta in ``jets_key`` and ``small_jets_key``.
   * - 35
     - Nine far runs in every row give 648 records per event. Drained at five per cycle during the
       readout, about 360 reach the pools and the rest need some 58 more cycles, past the time at
       which the clusters must be valid. One drain shared by both event parities falls further
       behind on every such event.
     - medium
     - No record buffer and no drain. Each row's far towers are merged by final label into eight
       label slots that reach the pools at the rate of the rows, with the pools, seed phi banks and
       leading seeds banked by event parity. An elaboration check holds the pools, the seed records
       and the finalize against the output frame and against two event slots.
     - ``far_worst`` and ``small_far_worst`` (back-to-back events with every row at the most far
       runs the eta width allows, with alternating and with distinct labels), ``far_banks`` and
       ``small_far_banks`` (back-to-back events on both banks whose leading seeds change), all in
       ``make test-top``. The far-drop counts of the long runs are 0 in each 10,000-event
       high-occupancy set, in the 20,000 shower events and in the 20,000 mixed events of each build
       (``make test-convergence``, ``make test-convergence HOLDOUT=1``, ``make test-showers``,
       ``make test-latency`` and ``make test-latency TOP_LATENCY_CASE=small_latency_20k``, sign-off
       notes, Measured results).
   * - 36
     - Far towers of a component whose seed is read out after them (a mask line at eta 20, rows 0
       to 60, seed at row 60) need the seed's phi from seed time, five events back, and the notes
       named no table that supplies eight such lookups per row.
     - medium
     - The seed phi table of the delay line and two seed phi banks in flops with one 64:1 read per
       slot are named in the memory table. An assertion holds that no bank is reloaded while a row
       of its parity is in the far stage.
     - ``make test-unit-cluster`` (far towers read out before their seeds, on alternating banks)
       and ``far_banks`` and ``small_far_banks``.
   * - 37
     - A prefix count saturating at 8 made the ninth label match slot 7 too (labels 1, 2, 4, 8, 16,
       32, 3, 5, 6 gave slot 7 the OR of 5 and 6), and empty slots without a valid bit matched far
       towers of label 0.
     - low
     - The count saturates at nine and every slot has a valid bit. Assertions hold that a far tower
       matches at most one slot and that slot ET plus dropped ET equals far ET in each row.
     - ``make test-unit-cluster`` (label orders with label 0 and nine or more labels) and
       ``far_slots`` and ``small_far_slots``. The test bug "slots without valid bits" in a copy of
       the model's far stage changes frames of ``far_worst`` and ``far_slots`` in both builds
       (``python3 -m dv.model.far_variants``, which has no make target and is not in CI).
       Mutant rows 91 (the count saturating at eight) and 92 (no valid bit in the member
       compare) apply both faults to the RTL, and ``make test-unit-cluster`` catches each of them
       by the assertion that a far tower matches at most one slot (``IDS="91 92" make mutants``).
   * - 38
     - The cost of eight slots was scaled from the third record of the earlier design and left out
       the first-of-label triangle, the member compares and the wider pool select.
     - low
     - The notes give the measured figures of ``make synth-unit UNIT=cct_props``.
     - ``make synth-unit UNIT=cct_props SYNTH_FILES=rtl/cct_div.sv``.
   * - 39
     - Event n's pool bank is reused by event n+2 with only schedule margin between them, the
       elaboration check covered the far path only, and no document said which pulse clears a bank.
     - low
     - A bank is cleared or loaded by the next event of its parity, the cycle after that event's
       first final-label row. The elaboration check covers the pools and the seed records, and
       assertions hold each of their cycles.
     - The elaboration check in ``cct_props``, its run-time assertions in every unit and top-level
       run, and ``far_banks`` and ``small_far_banks``.
   * - 40
     - With more than 64 seeds the pool rule did not say that only labelled seeds lead a component,
       so the pool could go to a 65th seed that gives no cluster and the ET balance would fail.
     - low
     - Only labelled seeds rank for a pool, and a component with none gives its far ET to
       unclustered ET.
     - ``far_seed_limit`` and ``small_far_seed_limit`` (stronger unlabelled seeds in components led
       by a labelled seed).
   * - 41
     - A queued bit per tower against duplicate pushes: a pop in flight that carries the bit of a
       tower whose entry issues meanwhile writes the bit back, so the tower is never pushed again
       and the event ends unconverged where pops done one after another converge.
     - high
     - No queued bit is built. In the study of the queue model a queued bit suppresses 2 pushes in
       the 10,000 events (19,301 pops) of the high-occupancy set, and the queued bit, a drop of
       entries known to be useless without a frame read, and serving higher labels first each
       leave the same 13 events unconverged (Queue pushes in the architecture notes).
     - The study is ``make study-queue`` (outside CI). The pops of the failing case, without
       the bit, run in ``queue_repeats`` and ``small_queue_repeats`` (``make test-top``): in seven
       of their images a tower's own entry issues while the pop that raised it is in flight, and
       the expansion fails if an image no longer does so.
   * - 42
     - With a queued bit, entries left at an event's deadline leave their bits set in the frame
       copy that the event three later reuses, so its candidates there are never pushed.
     - high
     - No queued bit is built (row 41), and an engine flushes its entries when its window closes
       (row 24).
     - Events that leave entries at the deadline and whose third successor, on the same frame
       copy, pushes at those towers occur in ``queue_repeats``, ``queue_overflow``,
       ``serpentine``, ``small_queue_repeats`` and ``small_queue_overflow`` (``make test-top``).
       The expansion of the four queue cases fails if such a pair is lost.
   * - 43
     - With a queued bit, a push dropped for lack of room has already set the bit, so a later raise
       of that tower is never pushed.
     - medium
     - No queued bit is built (row 41).
     - The random masks and several boundary cases of the queue unit test (``make
       test-unit-queue``) raise towers whose earlier push a full FIFO dropped, in both builds, and
       two random masks of the large build raise towers whose push a full side buffer dropped. The
       generator stops if its list loses either kind. The overflow cases of ``make test-top`` raise
       no dropped tower again.
   * - 44
     - A resync accepted in the cycle before an old T0 left that slot a normal slot with every lane
       failed instead of a resync frame, and a header in the cycle of the write did not open the
       new window. The command reaches the ingest through a register, so the ingest acted a cycle
       after the write.
     - medium
     - The ingest takes a request that arrives while it is locked with no takeover pending as if in
       the cycle of the write. A T0 in the arrival cycle is a resync slot, and a header of the write
       cycle can open the window. A request held for a takeover keeps its timing.
     - ``small_resync_edges`` and ``small_resync_same_cycle``, and ``resync_shift_0`` of the ingest
       unit test (``make test-unit-ingest``), which puts the pulse in a T0.
   * - 45
     - A ``DISARM`` at the spy event's T0 or one cycle after it, or a second ``ARM`` one cycle after
       it, left ``SPY_EVENT`` at the previous spy event. The event register was written only with
       the capture trigger, which any command blocked.
     - low
     - ``SPY_EVENT`` is written from the arm state and the match settings before the T0 cycle,
       whatever command follows. A command at T0 or one cycle later still stops the capture.
     - ``small_spy_disarm``, ``small_spy_disarm_t0`` and ``small_spy_rearm``, and the same three
       commands in the spy scenarios of the front-end unit test (``make test-unit-front``).
   * - 46
     - In ``small_fifo_edges`` the spy event's frame waited in the output FIFO behind the last beat
       of another frame, and the next frame was dropped there. The spy took that drop for the
       drop of its own frame. It set OUT_DROPPED, cleared ARMED and TRIGGERED, and did not capture
       the frame when it left. The spy watched the release reports until the first beat of its
       frame instead of up to its event's report.
     - medium
     - A flag marks the spy event's release report as outstanding and clears when the report
       comes, so a later report no longer reaches the drop check. Output capture in the Spy
       section of the interface specification states that only the drop of the spy event's
       frame sets OUT_DROPPED.
     - ``small_fifo_edges``, ``small_spy_queue``, ``small_spy_disarm_drop`` and
       ``small_disarm_dropped``, and a spy scenario of the front-end unit test (``make
       test-unit-front``) that stalls the stream over the release of the spy event's frame and
       drops the next frame.
   * - 47
     - The valid bit of each deskew entry was kept in the deskew array, which has no reset, and it
       gates the lane's word. A header accepted within 16 cycles of reset would pass a stale word
       (after a reset in the middle of a frame) or an unknown one (after power-on). The ingest
       accepts no header that soon because a lock takes longer, so only the rule on reset of
       control state was broken.
     - low
     - The valid bits are a register of one bit per entry with asynchronous reset to zero. The data
       array keeps no reset.
     - The lane check of the ingest unit test (``make test-unit-ingest``) accepts a header at the
       longest delay in the first cycle after power-on and after a reset in the middle of a frame,
       and requires zero words until the frame's own. The old RTL fails it with seeds 1 to 4. The
       gate reset check cannot show the fault, because it keeps the lanes idle and checks only
       control outputs.
   * - 48
     - The bank clear of the output unit compared the bank's sequence number, which has no reset,
       before the bank had ever been loaded. Its only effect was to clear bits that were already
       clear, but a four-state gate-level simulation of a release before the first clusters could
       carry an unknown value into ``bank_loaded_q`` and ``bank_ready_q``.
     - low
     - The clear on release also requires ``bank_loaded_q`` of the released bank, so the sequence
       number is read only after a load.
     - No test can show the old behaviour. Verilator is two-state, and a release of an unloaded
       bank fails an assertion of the unit, so neither the output unit test (``make
       test-unit-sort_out``) nor the top-level cases make one. The gate reset check holds every
       input at zero, which makes no release. The output unit test, the unit's proof
       (``sort_out`` in ``make formal``) and ``small_registers`` (``make test-top``) pass with the
       change.
   * - 49
     - A master that held ``AWVALID`` and ``WVALID`` through reset made the register block's
       write decode fire in every reset cycle, so a calibration or mask address pulsed the
       table write enable and a ``CTRL`` or ``SPY_CTRL`` write pulsed the command enables. A held
       ``ARVALID`` pulsed the table read enable in the same way. The ready outputs were low, so no
       transfer was accepted, and every receiver was held in the same reset, so no state changed.
       The rule that nothing is accepted in reset was broken only inside the block.
     - low
     - The ready terms of the three channels include the reset, and every fire term is taken from
       them, so no write, read, table or command enable fires in reset. An assertion at the end of
       the block checks all of these enables in every reset cycle.
     - The front-end unit test (``make test-unit-front``) holds ``AWVALID``, ``WVALID`` and
       ``ARVALID`` for six reset cycles, on a calibration entry, ``CTRL`` with all three commands,
       ``SPY_CTRL`` with ARM, a mask word and ``SEED_THR`` in turn, and fails on any of these
       enables in reset. The table write and read still presented at the release must be accepted
       in the first cycle after reset. The read returns the identity entry, a later read returns
       the new word, and the other words, ``STATUS``, ``SPY_STATUS`` and the counter snapshots
       keep their reset values with no resync command. The old RTL fails the test in the first
       held reset cycle. ``small_registers``, ``small_counter_edges``, ``small_lane_counters``,
       ``small_reset_cut_edges``, ``small_reset_pending``, ``small_reset_tables``,
       ``small_reset_transfer`` and ``small_status`` pass with the change (``dv/tb/run_top.sh`` on
       the small build of ``make tb-build``).
   * - 50
     - A saturated column over rows 70, 71 and 0 gives seeds at rows 70 and 0 under the raster
       order, two rows apart, so the split shares all three towers and one shower gives two clusters
       of about half its ET. A band over rows 60 to 5 gives seeds at rows 0 and 60, and a ring with
       one dark tower at row 36 gives seeds at rows 0 and 37, where each pattern rotated away from
       the seam gives one. With 63 seeds elsewhere the extra seed leaves the last seed in raster
       order without a label.
     - medium
     - None in the RTL. No local rule gives one seed both to a closed ring and to a plateau that
       only crosses the seam, and the closed ring lost its whole event. The cost and a
       component-level remedy (flag a row-0 seed that passes only on an equal row-71 neighbour, and
       drop it in the split and the properties where its component holds a higher label) are in the
       architecture notes, "Seed tie rule", and in the sign-off notes, "Known issues".
     - ``seam_ties`` and ``small_seam_ties`` (``make test-top``) run each pattern at the seam and
       rotated away from it, with the planned seeds pinned by the frame (a seed set one tie away
       gives another frame, apart from moves among seeds past the 64th), and the column beside 63
       and 64 other seeds with the seed-overflow flag and counter.
   * - 51
     - An equal diagonal pair at (71, e) and (0, e+1) beside a higher tower at (1, e+2) gives no
       seed for the pair, and an equal pair at (71, e) and (0, e) moves its seed to row 0, so the
       sharing window, shape and isolation move by one row. Rotated to rows 10 to 12 the first
       pattern gives two seeds and the second its seed at the upper row. Seeds are not invariant
       under a rotation in phi.
     - low
     - The specification ("Seeds and the mask") states that seeds are not invariant under a
       rotation in phi where equal ET meets across the seam, and the architecture notes list the
       cases.
     - ``seam_ties`` and ``small_seam_ties`` (``make test-top``), each pattern at the seam and at
       rows 10 to 12.
   * - 52
     - The figures of the architecture notes (convergence, the queue study and the far-label
       counts) came from model runs under the rule by relative position, and the list of design
       decisions did not name the seed rule.
     - low
     - The seed rule is one of the decisions in the architecture notes. ``make test-convergence``
       runs on the new rule on the set that chose the break rows and on a second set, and the
       sign-off notes give both (Measured results). The queue study and the far-record study ran
       again under the new rule, and the architecture notes give their figures (a few pops and rows
       moved, no conclusion).
     - ``make test-convergence`` and ``make test-convergence HOLDOUT=1``, ``make study-queue`` and
       ``make study-far``.
   * - 53
     - A frame released into an empty output FIFO with ``TREADY`` low in one cycle s (s from T0 + L
       to the offer of beat 38) showed ``TVALID`` low in cycle s + 2 with ``TREADY`` high, and the
       rest of the frame came one cycle late. The beat pushed in cycle s went into the RAM although
       the skid register was empty, and its read reached the output register only for s + 3. The
       beats held at a later release were one more than the stream of the specification leaves, so
       a frame could be dropped that the specification sends.
     - medium
     - A push skips the RAM whenever the RAM holds nothing older and the output or skid register
       has room after the cycle's pop and read data, and it lands in the skid register behind an
       entry. ``TVALID`` is then high in every cycle in which the FIFO holds a beat, so the beats
       held at a release are those the specified stream leaves.
     - ``make test-unit-sort_out``: stalls of one, two and three cycles at each beat of a frame
       released into an empty FIFO and one-cycle stalls at each beat of two held frames, with a
       check that ``TVALID`` is never low with ``TREADY`` high inside a frame and exact beat cycles.
       The FIFO's assertions, and ``make formal-sort_out``, which proves ``TVALID`` high whenever
       the FIFO holds a beat.
   * - 54
     - A lock attempt fails at cycle 107 (lane 1 drops ``lane_valid_i`` inside its frame), and the
       next attempt locks with its headers at 156 and lane 9 at 160. The failed attempt's window
       opened one cycle later in the slot phase than the locking one, so the slot-check timer
       loaded the old timer's next value and ran one cycle behind. The first slot after the lock
       failed every lane (mask 0x3FF, no clusters or jets), counted a lane error on each and read
       ``LANE_SKEW[9]`` as 3 instead of 4.
     - high
     - The slot-check timer also takes the new timer when a window opens in the cycle after a slot
       boundary, whatever that boundary loaded. A failed window one cycle earlier was already
       right, and the takeover and the deskew have no such race. Two assertions check that a
       normal slot's period starts at T0-1 and that no window opens while a takeover is due.
     - ``lock_retry``, ``lock_retry_partial``, ``lock_retry_crc`` and the nine ``small_lock_retry``
       cases of CI (``make test-top``), among them a disabled lane, after a resync, after a reset
       and one cycle earlier. The seven lock retry cases outside CI (``make test-release``) move
       the failed window by one or two cycles of phase or change its fault. The ``lock_fail``
       cases of ``make test-unit-ingest``.
   * - 55
     - A write response waits and the master raises ``bready``. ``awready`` and ``wready`` rose in
       the same cycle, and ``arready`` likewise with ``rready``, a combinational path from input
       to output that the AXI protocol forbids.
     - medium
     - The port has a register stage. The readies are taken from flops, an access acts in the
       cycle after it is accepted and its response comes one cycle later (interface
       specification, AXI4-Lite rules).
     - ``axi_port`` and ``small_axi_port`` (``make test-top``) with the monitor's checks that no
       ready is high while a response of its side is valid or rises with ``bready`` or ``rready``
       alone. The bready check of ``make test-unit-front`` and the assertions of the register
       block.
   * - 56
     - The register write ran from the AXI pins through the address decode into the calibration
       and mask shadow tables, with each bit of write data on about 700 flops in the large build.
       ``make synth`` gave the pins no input delay and still missed by 263 ps there.
     - medium
     - The write leaves the register stage, so ``tbl_wr_*`` and every register write start at a
       flop. The unit timing now uses the port delays of the layout SDC at both corners.
     - ``make sta-ports`` on ``cct_csr_spy`` and ``cct_calib`` in both builds (sign-off notes,
       Port timing), and ``make synth-large``, which now meets 2.5 ns with +1,206 ps in
       ``cct_csr_spy`` (sign-off notes, Synthesis).
   * - 57
     - Recovery and removal of the synchronized reset were false-pathed in the whole-design timing,
       and the synchronizer and its tree were in no layout, so nothing timed the release at any
       flop.
     - medium
     - The unit timing checks recovery and removal from ``rst_ni`` with the 500 ps and 125 ps port
       budget and an ideal tree at both corners. The layout report gives them their own rows, and
       the whole-design timing checks them from the synchronizer's last stage with the same
       budget.
     - ``make sta-ports`` on seven units in both builds, and ``make synth-small`` and
       ``make synth-large``, with +69.0 ps of removal and +1,951.9 ps of recovery at the slow
       corner in both builds (sign-off notes, Synthesis).
   * - 58
     - A seed of ET 96 beside seeds of 8191, 2474, 121 and 71 got E = 6 and ``phi16`` 34 against a
       float centroid of 35.31 sixteenths, 0.082 tower off, because every floored second-rank
       weight lost up to 1/16 count with four fraction bits.
     - medium
     - The weights carry 15 fraction bits. The split's divider takes two radix-4 steps per stage and
       keeps its eight stages. Clusters with a weight sum below 1600 units (about 0.05 count) are
       the only ones without a bound (interface specification, Cluster properties).
     - ``small_seed_centroid``, ``small_small_seed_centroid``, ``centroid_mix`` and
       ``small_centroid_mix`` (``make test-top``) with a strict float check, and the float check
       of ``make test-unit-cluster``. The split and the gather and far parts of the properties
       route on this RTL (``make pnr-unit``, sign-off notes, Layout).
   * - 59
     - The gate copy of the synchronized reset and the synchronizer's last stage both sampled the
       first stage. After a metastable release the readies could open one cycle before the
       register block left reset, and a write taken then got no response.
     - medium
     - The copy is removed. A flop cleared by the ordinary reset opens the readies at the first edge
       after the release, so they are high from the second cycle after the internal reset ends.
     - ``axi_port`` and ``small_axi_port`` (``make test-top``), ``registers`` and
       ``small_registers`` also from start-up seed 3 (``make test-startup``, part of ``make
       test``), and the monitor's check of the readies in the first cycles after a reset.
   * - 60
     - The exempt class of the centroid target was every cluster below one count of weight, but such
       a cluster holds no whole tower and no pool, so its centroid lies in its seed's 5x5 window and
       the weights move it by less than 50/W tower.
     - medium
     - The class is narrowed to weight sums below 1600 units, with both bounds in the specification.
     - The strict centroid cases of row 58, which print the count and largest error per weight
       band.
   * - 61
     - A table read's response is held for 20 cycles while a write to the same word acts. If the
       table's read flop followed the address, ``rdata`` would change before the response was
       taken.
     - low
     - No change. The table word is loaded only in the read's act cycle and holds until the next
       read, and the architecture notes now say so.
     - The register block's assertion that a held read response does not change, which runs in
       every top-level case. ``port_meets`` and ``small_port_meets`` (``make test-top``) hold a
       table read for 150 cycles while its word is written, committed and copied.
   * - 62
     - The notes did not give the outcome where a write and a read, a commit and a T0, or a snapshot
       and a counter update meet around the new act cycle.
     - low
     - The interface specification places every such rule at the act cycle, and the architecture
       notes name it.
     - ``axi_port`` and ``small_axi_port``, which place accesses one cycle before, at and after a T0,
       a commit and a snapshot at T0+89 to T0+91.
   * - 63
     - Table writes issued at full rate after a commit could join it before the copy at the next
       event.
     - low
     - No change. Shadow writes and commits are refused while ``COMMIT_PENDING`` is set, and the
       architecture notes now say so.
     - ``commit_errors``, ``pending_pairs`` and ``small_pending_pairs`` (``make test-top``).
   * - 64
     - An access accepted in the cycle before ``rst_n`` falls has not acted yet, and the notes did not
       say what becomes of it.
     - low
     - It is dropped with no effect and no response, as a response not yet taken is withdrawn
       (interface specification, Reset).
     - ``axi_port`` and ``small_axi_port``, with a write accepted just before a reset, and
       ``small_reset_edges`` (``make test-top``), with a write and a read accepted together just
       before one.
   * - 65
     - The Output frame paragraph let the stream idle for one cycle between two frames while
       ``TREADY`` is high, and the Backpressure paragraph counts as held every beat not yet
       transferred at a release. A stream that took that idle cycle between two queued frames
       would hold one beat more at the next release than one that did not, so the specification
       left open whether a release that finds 39 or 40 free beats keeps its frame.
     - low
     - The interface specification now says that ``TVALID`` is high in every cycle in which the
       output FIFO holds a beat, so a queued frame follows the one before it with no idle cycle.
       This is what the FIFO and the model already did.
     - ``make formal-sort_out``, which proves ``TVALID`` high whenever the FIFO holds a beat, and
       ``small_stall_chains`` (``make test-top``), whose releases find 39, 40 and 41 free beats
       behind queued frames.
