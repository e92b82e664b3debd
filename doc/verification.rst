Corundumite-CT verification
===========================

Reference model
---------------

The block has one transaction-level reference model, written in Python with NumPy from the
interface specification alone. It turns a case description into the stimulus and expectation
files that the testbench reads. Every expected frame, register response and read value comes from
the model, never from the design.

The model has two layers. The event layer takes one event's raw towers, its lane-failure mask and
its settings, and returns the clusters, jets, sums and header flags bit-exactly. The timing layer
runs cycle by cycle from the stimulus records and decides what the event layer is given: which lane
words make up each slot, which settings and tables apply, which crossing ID is predicted, when
frames are released and whether they are dropped, and what every register access returns.

.. list-table:: Model files (``dv/model``)
   :header-rows: 1

   * - file
     - contents
   * - ``event.py``
     - calibration, failed-lane zeroing, pile-up density and subtraction, mask and seeds, the
       four sweeps from their break rows and the check of their schedule, the queue stepped over
       its 180 window cycles, the unconverged flag, split, far records and pools, cluster
       properties with weighted centroids, sorting and the 40-beat frame
   * - ``jets.py``
     - window and cross sums from running sums along eta and then phi, the peak key packed into
       one number, the local-maximum test from sliding maxima of the key, area terms,
       threshold, ranking and the jet object
   * - ``sums.py``
     - the cosine and sine tables computed from their formula, row sums, X and Y, and the
       CORDIC
   * - ``link.py``
     - lane frames with their CRC, the ``K`` lane modes and the per-lane word timeline
   * - ``block.py``
     - lock search and verdict, slot timer, lane checks, crossing-ID prediction, resync and
       takeover, commits, counters and snapshots, ``LANE_SKEW``, ``STATUS``, output FIFO and reset
   * - ``spy.py``
     - spy arming, capture of the spy event's lane words and frame, status bits, refused
       commands and the readout packets
   * - ``registers.py``
     - address map, shadow and active sets, byte strobes and reserved bits
   * - ``stimulus.py``
     - records, and the writers and readers of ``stim.txt`` and ``expect.txt``
   * - ``events.py``, ``jet_events.py``, ``jet_layouts.py``, ``cases.py``, ``jet_cases.py``,
       ``far_cases.py``, ``meeting_cases.py``, ``control_cases.py``
     - event images, the patterns of the jet key cases and the case builders
   * - ``check.py``
     - independent clustering check, invariants and float centroids
   * - ``jet_check.py``
     - brute-force jet finder, float missing ET and the accuracy figures
   * - ``make_case.py``, ``expect.py``, ``selftest.py``, ``far_study.py``
     - command-line entry points (``far_study.py`` counts the far runs and labels per row and
       per event of a case, as in the architecture notes under "Far-tower energy")

Cases
~~~~~

A case is a JSON file in ``dv/tests/cases`` that names a generator, a seed, the number of events,
the build and the generator's options. It is expanded from the repository root by::

    python3 -m dv.model.make_case dv/tests/cases/<case>.json <outdir>

which writes ``stim.txt``, ``expect.txt``, ``spy.txt`` and ``summary.txt`` into ``<outdir>``
(we use ``build/model/<case>``). Events are evaluated in ``--workers`` processes, by default the
environment variable ``MODEL_WORKERS`` or else the number of cores up to eight. The make targets
set ``MODEL_WORKERS`` to ``JOBS``. The stimulus is written, read back and compared with the records
in memory before the command ends. Every case begins with a reset, writes and commits the registers
it needs before the lock event, and then drives one slot every 90 cycles. The stimulus ends 60
cycles after the last frame of the last driven slot, so the slots that follow it, which fail every
lane, release no frame before the end.

Every case except ``showers_20k``, ``latency_20k``, ``occupancy_10k``, ``seed_soak``,
``small_seed_soak``, ``tie_soak``, ``small_tie_soak``, ``density_soak``,
``small_density_soak`` and seventeen of the control-path cases below (``small_fifo_toggle``,
``small_lane_period``, ``small_reset_drop``, ``small_resync_dark``, ``small_resync_drops``,
``small_spy_readout``, ``small_spy_step``, ``small_spy_hold``, ``small_spy_disarm_wait``,
``small_spy_disarm_drop``, ``reset_tables``, ``table_reads``, ``flag_drops``,
``small_axi_soak``, ``small_fifo_soak``, ``small_lane_soak`` and ``lane_soak``) carries
``"ci": true`` and runs in CI. The eleven jet and sums cases add
about 72,000 simulated cycles, and the six cases of the control path and the spy (``axi``,
``lock_corners``, ``resync_corners``, ``wraps``, ``spy`` and ``small_spy``) add 31,000 cycles and
take about 20 seconds together, expansion included. The six seed-row cases in CI add 20,500
cycles and take 20 seconds together on two cores (Seed rows, below). The two jet key cases add
4,600 cycles (``jets_key`` ends at cycle 2,241 and ``small_jets_key`` at 2,331). The thirteen
physics-path edge cases from ``sort_keys`` to ``small_tie_soup`` in the table add 25,100 cycles
and 149 frames, and took 44 seconds together one after the other on one core, expansion
included, on the builds without coverage counters. The nine cases of the meeting points, from
``small_read_before_write`` to ``small_crossing_wrap`` in the table, add 23,600 cycles and took
40 CPU seconds together on two cores, expansion included, on the small build without coverage
counters. The four later ones, from ``small_spy_event_commands`` to ``lock_crossing``, add 9,100
cycles and took 17 CPU seconds together one after the other, expansion included, on the builds
of ``make tb-build``. They have not yet run on the instrumented builds of ``make test-top``.

The control-path cases from ``small_reset_tables`` to ``small_resync_tables`` in the table are
kept to the small build where they can be. The ten of them in CI took 54 CPU seconds together
one after the other, expansion included, run by ``dv/tb/run_top.sh`` with one worker on the
instrumented small build of ``make test-top`` and its coverage files, beside two layout runs
that held the load average near 20. In three control-path cases that we timed apart
(``small_spy_queue``, ``small_fifo_toggle``, ``small_reset_tables``) the expansion took about
60 % of the time. The thirteen others would have taken the time well past a minute, so they
stay outside CI with the four random soaks. They are run with the runner directly, on the
builds of ``make tb-build``::

    dv/tb/run_top.sh control small_fifo_toggle small_lane_period small_reset_drop \
      small_resync_dark small_resync_drops small_spy_readout small_spy_step small_spy_hold \
      small_spy_disarm_wait small_spy_disarm_drop reset_tables table_reads flag_drops \
      small_axi_soak small_fifo_soak small_lane_soak lane_soak

A case may carry ``"known_issue"`` with a reason. Its simulation may then fail without failing
the target, which reports it as ``KNOWN``. A failed expansion or a missing model still fails, and
a known-issue case that passes is reported so that the entry can be removed. Every such case is
also listed in the known issues of the README.

``python3 -m dv.model.expect <stim.txt> <expect.txt>`` computes the expectations of a stimulus
written by hand and reports every ``W`` or ``R`` line whose response or data disagrees with the
model.

.. list-table:: Cases
   :header-rows: 1

   * - case
     - build
     - events
     - content
   * - ``showers_ci``
     - large
     - 2,000
     - Gaussian electron and photon showers on a soft pile-up carpet, random calibration
   * - ``showers_20k``
     - large
     - 20,000
     - the same at acceptance size, outside CI
   * - ``latency_20k``
     - large
     - 20,000
     - mixed traffic outside CI: 20 % empty events, 20 % high-occupancy events, showers, lane
       errors in 6 % of the slots (CRC, a drop inside the frame, skew 16), a shadow write and a
       commit every 40 slots, snapshots and register reads
   * - ``occupancy_ci``, ``occupancy_10k``
     - large
     - 200, 10,000
     - the high-occupancy set used for the convergence figure
   * - ``seam``
     - large
     - 100
     - showers and mask components across the phi seam, equal towers on both sides
   * - ``plateaus``
     - large
     - 100
     - equal-ET rectangles, rows and pairs of equal seeds two towers apart
   * - ``serpentine``, ``queue_edges``
     - large
     - 60, 80
     - serpentine masks that exhaust the queue, side-buffer overflow, unfinished chains
   * - ``convergence``
     - large
     - 19
     - columns and hooks across the seam of every pass, the one-column line at eta 20 over rows
       0 to 53 seeded at row 53, side-buffer fans of 10 and 17 towers, the deadline chain and
       the same chain one row longer
   * - ``deadline``, ``small_deadline``
     - large, small
     - 14, 14
     - twelve deadline chains back to back, so both queue engines run to the deadline, every
       third one row longer, then two high-occupancy events
   * - ``queue_repeats``, ``small_queue_repeats``
     - large, small
     - 14, 12
     - towers raised by two pops in a row before they issue, candidates raised before they
       issue, and serpentines that issue all 80 pops, each image once on each engine (Queue
       repeats, below)
   * - ``queue_overflow``, ``small_queue_overflow``
     - large, small
     - 24, 24
     - candidate ladders (below) that overflow the queue FIFO, and in the large build the
       staging and the side buffer, two at a time so that both engines take one, each pair
       followed on the same engines by events that need 73 to 80 pops or the last issue cycle,
       then random ladders and such events in turn
   * - ``seed_overflow``
     - large
     - 60
     - 60 to 200 isolated peaks, 64 and 65 included
   * - ``seed_rows``, ``small_seed_rows``
     - large, small
     - 30, 30
     - full seed rows, seeds on both eta edges, every row seeded, rows of every seed count, the
       65th seed in the row of the 64th (Seed rows, below)
   * - ``seed_limit``, ``small_seed_limit``
     - large, small
     - 24, 24
     - 64 seeds in every event, every third one 65, seeds that finish late and early in turn
   * - ``seed_bursts``, ``small_seed_bursts``
     - large, small
     - 30, 30
     - seeded rows in bursts at the end, across the seam and from row 0
   * - ``seed_soak``, ``small_seed_soak``
     - large, small
     - 2,000, 2,000
     - random seed-row layouts of the three cases above, outside CI
   * - ``saturation``
     - large
     - 80
     - saturated raw words, calibration overflow, full-scale blocks above 65535, masked towers
   * - ``far_records``
     - large
     - 100
     - combs, strips and ladders whose far towers form many runs in a row
   * - ``far_worst``, ``small_far_worst``
     - large, small
     - 12, 12
     - rows with as many far runs as the eta width allows, with a label each or two labels in
       turn, and in the large build eight and nine far labels per row (Far records, below)
   * - ``far_slots``, ``small_far_slots``
     - large, small
     - 10, 6
     - far labels in set orders (1, 2, 4, 8, 16, 32, 3, 5, 6 and others), label 0 among them and
       as the ninth, and label 0 on two rings of a row with six slots empty
   * - ``far_seam``, ``small_far_seam``
     - large, small
     - 10, 10
     - components whose far towers lie across the phi seam from the seed of their label
   * - ``far_banks``, ``small_far_banks``
     - large, small
     - 12, 12
     - pairs of back-to-back events with the same far towers and the leading seed of every
       component swapped
   * - ``far_unconverged``, ``small_far_unconverged``
     - large, small
     - 8, 8
     - unconverged events with far towers, touching far towers of two labels in one row and a
       pool that no seed carries
   * - ``far_seed_limit``, ``small_far_seed_limit``
     - large, small
     - 9, 9
     - 72 to 192 seeds, with far towers next to seeds past the 64th
   * - ``links``
     - large
     - 60
     - every lane mode, skews 16, 17 and 40, disabled lanes, masked towers, error counters
   * - ``commits``
     - large
     - 130
     - a commit at every cycle of the slot period with shadow writes, ``SLVERR`` probes. The
       expansion counts the commits whose frames pin the boundary (below)
   * - ``reset``
     - large
     - 60
     - two resets in traffic, with an access in the first cycle after each
   * - ``resync``
     - large
     - 48
     - resync with phase shifts of 1, 45 and 89 cycles
   * - ``backpressure``
     - large
     - 30
     - ``TREADY`` low long enough to drop one and then three frames
   * - ``registers``
     - large
     - 12
     - address map, reset values, strobes, reserved bits, unmapped and read-only addresses
   * - ``lock``
     - large
     - 16
     - six failed lock attempts, then a lock with skewed lanes and a disabled lane
   * - ``lock_corners``
     - large
     - 18
     - a window opened 33 cycles after a discarded attempt, a resync whose verdict falls on an
       old T0, ``LANE_ENABLE`` written in the cycle a window opens and inside the window, and a
       spy armed during a resync, which passes over the resync slots
   * - ``resync_corners``
     - large
     - 18
     - a resync written in the verdict cycle of a lock and locking again on the header just
       before the takeover, a reset during a resync attempt, a lane header and AXI accesses in
       the first cycle after the internal reset
   * - ``axi``
     - large
     - 20
     - AW and W apart by up to five cycles in either order, ``BREADY`` and ``RREADY`` low for up
       to 40 cycles, accesses held off while a response waits, a write and a read in every cycle,
       commits and a ``LANE_ENABLE`` write completed on a T0
   * - ``wraps``
     - large
     - 12
     - the event number from ``0xFFFD`` and the 64-bit counters from just below ``2^64`` and
       ``2^32`` (testbench deposits), so the frame header, the snapshots and the lane error
       counters wrap or carry
   * - ``spy``, ``small_spy``
     - large, small
     - 110, 100
     - spy capture of the next event and of a crossing ID, every kind of lane fault in the spy
       slot, readouts under random ``TREADY``, a second read, ``ARM`` and ``READ`` refused during
       a readout, a second ``ARM`` during a capture, a spy frame dropped at the output FIFO, a
       reset during a readout
   * - ``small_showers``, ``small_links``, ``small_registers``
     - small
     - 150, 40, 8
     - the small build
   * - ``jets_seam_centres``
     - large
     - 60
     - peaked jets centred on each of the rows 68 to 71 and 0 to 4
   * - ``jets_seam_plateaus``
     - large
     - 80
     - lone towers and flat blocks whose plateaus of equal window sums cross the seam
   * - ``jets_edges``
     - large
     - 80
     - jets within five rings of both eta edges, half of them on an empty background
   * - ``jets_plateaus``
     - large
     - 80
     - equal lone towers (equal J), rectangles of equal towers, rings around the phi axis
   * - ``jets_saturation``
     - large
     - 60
     - two saturated towers eight rows apart (phi 20 and 28), full-scale blocks with J above
       65535, saturated rows that clamp ``met``
   * - ``jets_many``
     - large
     - 50
     - 13 to 20 lone towers 13 towers apart, more candidates than 12 jets, ties in J
   * - ``jets_links``, ``small_jet_links``
     - large, small
     - 45, 36
     - a lane lost by a bad CRC or silence in every third event, under jets on lane boundaries
   * - ``jets_thresholds``
     - large
     - 60
     - ``JET_THR`` 100 and ``HT_THR`` 120, lone towers of J on both sides of both thresholds,
       and 14 saturated jets that clamp HT
   * - ``met_edges``
     - large
     - 40
     - rows mirrored at phi + 36 (X = Y = 0), empty events, single towers, three saturated
       rows 120 degrees apart and saturated rows around the circle, where table rounding shows,
       and three small towers 120 degrees apart, whose X and Y of a few units meet the CORDIC
       entry shift
   * - ``small_jets``
     - small
     - 100
     - a mix of the jet events above in the small build
   * - ``jets_counter``
     - large
     - 24
     - ``CNT_JETS`` at reset, after a write, over a dropped frame and at two snapshots, with 12
       jets per event
   * - ``jets_key``, ``small_jets_key``
     - large, small
     - 15, 16
     - the peak key at ``JET_THR`` 50 (Jets and sums, below): lone towers at every eta and on
       the rows 68 to 71 and 0 to 3, equal pairs 1 to 8 apart, flat and one-count plateaus,
       counts beside a hot tower, saturated towers at the upper eta edge, two showers whose
       windows overlap across the seam, 40 and 30 five rings apart in one row, and patterns
       that repeat around phi
   * - ``small_settings_limits``
     - small
     - 14
     - ``JET_THR`` and ``HT_THR`` at 65535 against windows of 65535, 65536 and more, every
       threshold at 0, seed and neighbour thresholds at 8190, ``PU_CUT`` at 8191 on towers
       spread over the full range
   * - ``small_calibration_limits``, ``calibration_limits``
     - small, large
     - 8, 8
     - gains from 0 to 0xFFFF and offsets from -32768 to 32767 on lone towers at segment and
       clamp edges (32 and 33 at gain 0xFFFF, 4095 and 4096 with 4096 added), masked saturated
       towers, in the large build one masked through ``MASK_HI``
   * - ``small_crossing_orbit``
     - small
     - 12
     - lock on the first header that reset allows, with commits from the first cycle after
       reset, then crossing IDs that reach ``ORBIT_LEN`` exactly, stay above it and sum past
       12 bits, and a step of 0
   * - ``small_spy_corners``, ``spy_corners``
     - small, large
     - 46, 52
     - ``ARM`` before the first lock, ``READ_IN`` at T0+91 and ``READ_OUT`` at T0+L+40,
       ``DISARM`` between the input and the output capture, a second ``ARM`` while the output
       is awaited, ``SPY_MATCH`` bits and strobes, writes to ``SPY_STATUS`` and ``SPY_EVENT``,
       the addresses beside the spy registers, a match three slots on and one that never comes,
       and a spy frame held by ``TREADY``
   * - ``small_resync_commits``
     - small
     - 12
     - commits that apply at the T0 of two resync slots and at the takeover, the lane error
       counters and ``LANE_SKEW`` across the resync slots
   * - ``small_lane_skew``
     - small
     - 12
     - ``LANE_SKEW`` after a skewed lock event, after headers accepted on lanes that fail (CRC,
       crossing ID, lane number, drop, duplicate), on a disabled lane and on a lane 17 cycles
       late, and the lane error counters
   * - ``small_full_scale``, ``full_scale``
     - small, large
     - 5, 5
     - the whole detector at or near full scale (a seed lattice past 64 seeds, every tower raw
       saturated, every tower 8191, alternating rows, half the ring), so that total and
       unclustered ET need bit 24 in the large build and ``et``, ``iso``, HT and ``met`` clamp
   * - ``small_counter_edges``
     - small
     - 14
     - snapshots in the release cycle of a frame and one cycle later, ``COMMIT`` with
       ``SNAPSHOT`` refused while a commit is pending and carried out once it is not
   * - ``small_lanes_off``, ``lanes_off``
     - small, large
     - 16, 16
     - no lock while ``LANE_ENABLE`` is 0, a lock on the one enabled lane while the others
       carry faults, and slots with every lane disabled
   * - ``small_late_lock``
     - small
     - 12
     - a lock with the only lane at skew 0 disabled, so T0 comes 4 cycles late, that lane
       enabled and failing every slot, and a resync that moves T0 back to its header
   * - ``small_lane_counters``
     - small
     - 9
     - snapshots just before and after the lane error counters step at T0+90, with saturated
       towers only on the failing lanes
   * - ``small_resync_edges``, ``small_resync_lead``
     - small
     - 16, 16
     - a resync accepted in a T0 and one accepted in the cycle before a T0 (two cycles before in
       ``small_resync_lead``), a commit in the cycle after the first lock verdict, and after a
       reset a commit three cycles before the verdict
   * - ``small_cycle_edges``
     - small
     - 30
     - ``LANE_ENABLE`` in the cycle before a T0 and in a T0, ``ARM`` in the cycle before a T0,
       ``DISARM`` in the last cycle of the input and the output capture and one cycle after the
       input capture
   * - ``small_status``
     - small
     - 18
     - ``STATUS`` before the first lock, during a lock attempt, locked, during a resync with a
       failed attempt, after the takeover and after a reset in traffic
   * - ``small_resync_quiet``
     - small
     - 14
     - a resync written ten cycles before the first header of the new phase, which opens the
       window because the quiet count runs from the last header, and a spy match on the
       crossing ID of the resync slot
   * - ``small_resync_deferred``, ``small_resync_before_verdict``
     - small
     - 14, 14
     - a resync written two cycles before a takeover, which locks again on the header before
       that T0, and one written in the cycle before the verdict of a resync lock, which has no
       effect
   * - ``small_verdict_edges``
     - small
     - 16
     - resync locks decided one cycle before and one cycle after an old T0, lane faults on a
       frame set that belongs to no slot, and the lane error counters
   * - ``small_resync_step``
     - small
     - 12
     - ``BCID_STEP`` committed to apply at the first resync slot and at a takeover two periods
       after its lock event
   * - ``small_resync_same_cycle``
     - small
     - 14
     - a resync written in the cycle of the first header of the new phase, which opens the
       window in that cycle
   * - ``small_pending_writes``
     - small
     - 8
     - the writes that a pending commit allows (``LANE_ENABLE``, ``SPY_MATCH``, ``SNAPSHOT``,
       ``CTRL`` without byte 0, read-only addresses) and refuses
   * - ``small_commit_dead_slot``
     - small
     - 12
     - commits that apply at a slot with every lane disabled and at one with a silent upstream
   * - ``small_spy_disarm``, ``small_spy_disarm_t0``, ``small_spy_rearm``
     - small
     - 10, 10, 12
     - ``DISARM`` or a second ``ARM`` two cycles after the spy event's T0, then one cycle
       after it or in it
   * - ``small_read_before_write``
     - small
     - 12
     - a counter read beside ``SNAPSHOT``, ``STATUS`` beside ``COMMIT`` and ``RESYNC``, and
       ``SPY_STATUS`` beside ``ARM``, ``READ_IN`` and ``DISARM``, each with a read one cycle
       later
   * - ``small_verdict_access``
     - small
     - 16
     - ``COMMIT`` and ``STATUS`` in the verdict cycle of the first lock, ``STATUS`` and a shadow
       write six and seven cycles later, then after a reset a shadow write and ``STATUS`` in the
       verdict cycle of the new lock
   * - ``small_pending_pairs``
     - small
     - 10
     - before the lock, a shadow write and then a ``COMMIT`` with a ``STATUS`` read in every
       cycle for five cycles after a commit. After the lock, a shadow write and a ``STATUS`` read
       in every cycle from two cycles before a commit's T0 to 32 cycles after it, then a
       ``COMMIT`` chain over the same span of the next commit
   * - ``small_release_held``
     - small
     - 14
     - ``TREADY`` back 39 cycles before a release with 80 beats held, and 40 cycles before one
   * - ``small_reset_transfer``, ``small_reset_cut_edges``
     - small
     - 34, 34
     - a reset after 15 beats (39 in ``small_reset_cut_edges``) of a frame with the next frame
       in the FIFO, a write and a read response held by ``READY`` and an input readout, then
       after the next lock a reset while a frame waits in the FIFO with no beat sent (one beat in
       the second case)
   * - ``small_lock_discard``
     - small
     - 12
     - lock attempts that fail on a frame cut after 40 words, on a gap after 60 words and, in a
       resync search, on a bad CRC. A good frame set starts in the failing cycle of the first,
       where it must open no window, and in the cycle after the others, where it locks
   * - ``small_disarm_dropped``
     - small
     - 22
     - ``DISARM`` after the spy event's frame is dropped, ``ARM`` and ``DISARM`` after it, and
       ``DISARM`` before a drop
   * - ``small_crossing_wrap``
     - small
     - 12
     - ``BCID_STEP`` 4000 at ``ORBIT_LEN`` 100, and steps of 1000 and 4095 at ``ORBIT_LEN`` 0
   * - ``small_spy_event_commands``
     - small
     - 18
     - ``SPY_EVENT`` read in the cycle before, the cycle of and the cycle after ``DISARM`` two
       cycles after the spy event's T0, a second ``ARM`` one cycle after it, ``READ_IN``,
       ``READ_OUT``, ``ARM`` in a T0 that it does not take, ``DISARM`` in the spy event's T0
       and ``ARM`` in the cycle before a T0
   * - ``small_reset_cut_write``
     - small
     - 20
     - resets that catch a write with AW taken alone (``SEED_THR``, ``MASK_LO``, a commit in
       traffic) or W taken alone (``LANE_ENABLE``), each followed in the first cycle after the
       internal reset by a write with W first, AW first or both together and by register reads
   * - ``small_lock_crossing``, ``lock_crossing``
     - small, large
     - 10, 10
     - lock attempts whose crossing IDs differ: one lane apart in the opening cycle, the last
       lane apart in the last window cycle, lane 0 changing its ID three cycles into the window,
       and a lone opening header against the ID of every later one. The next frame set comes 33
       cycles after the last header, so it opens a window only if the attempt before it was
       discarded by then, and not at the cut that ends its frames
   * - ``sort_keys``, ``small_sort_keys``
     - large, small
     - 7, 7
     - clusters and jets whose full-width E and J lie either side of 2^16, 2^17, 2^18 and 2^22
       with the larger one later in raster order, a cluster just past 2^24 (2^23 in the small
       build) after one of 9,000, equal pairs above and below 65535, and exactly 64 lone
       clusters of one ET or of four ETs in turn
   * - ``pileup_edges``, ``small_pileup_edges``
     - large, small
     - 6, 6
     - one ring per density edge at ``PU_CUT`` 200, 8191, 1 and 0: one soft tower, two, three,
       all 72 and none, saturated towers of small raw ET, masked towers, soft sums that the
       reciprocal cuts by one count, calibrations that move whole rings across the cut or
       saturate them, and a failed lane in two events
   * - ``split_ties``, ``small_split_ties``
     - large, small
     - 5, 5
     - four equal seeds round a tower on the seam and four unequal ones elsewhere, clusters with
       E = 0 and W = 0 or 1, shape at 254 and clamped from 256 and 327, iso at 16382 and 16383
       and clamped from 16384, 32768 and 65536, towers either side of the 3x3, 5x5 and 9x9 box
       edges at both eta edges and across the seam, pools of equal seeds, a sat bit from a
       saturated far tower alone, and ``NBR_THR`` 100 above ``SEED_THR`` 40
   * - ``ring_centroids``, ``small_ring_centroids``
     - large, small
     - 4, 4
     - single clusters round the whole phi ring with most of their weight opposite the seed,
       so the phi moment holds large terms of both signs
   * - ``small_met_directions``
     - small
     - 11
     - missing ET on both axes in both directions, on the four diagonals, one CORDIC unit
       beside two of them, on the wrap of the angle from 1023.5 to 0, a vector below one
       CORDIC unit with ``met`` 0 and an angle, and X and Y below the entry shift
   * - ``jet_ties``, ``small_jet_ties``
     - large, small
     - 7, 7
     - 16 candidates of equal J with the seam rows ranked first and last, the 12th and 13th
       equal with the 12th on row 0, and eight rows of seven candidates each (three in the
       small build), equal, offset or falling with phi, once more moved by four rings so that
       the last block of five rings holds a candidate
   * - ``tie_soup``, ``small_tie_soup``
     - large, small
     - 40, 40
     - random towers of a few values (20, 41, 60, 100, 8191 and raw saturated), so that seeds,
       shares, cluster energies and jet keys often tie, with seed overflow and unconverged
       events
   * - ``tie_soak``, ``small_tie_soak``
     - large, small
     - 300, 300
     - the same outside CI
   * - ``density_soak``, ``small_density_soak``
     - large, small
     - 300, 300
     - outside CI, rings of random soft and hard towers around ``PU_CUT`` 16, so that the
       density changes from ring to ring and subtracted towers land on the thresholds and on 0
   * - ``small_reset_tables``, ``reset_tables``
     - small, large
     - 12, 12
     - calibration, mask, settings (``BCID_STEP`` 25 among them), ``LANE_ENABLE``,
       ``SPY_MATCH``, ``LANE_SKEW`` and the counter snapshots away from their reset values,
       then a reset of one cycle that cuts a spy input capture, after which the upstream steps
       the crossing ID by 9. Every table entry is read from the first cycle after the internal
       reset, a calibration entry is written and read in that cycle, ``READ_IN`` is refused and
       ``ARM`` taken, and the events after the new lock run on identity tables apart from the
       two entries committed after the reset
   * - ``small_table_reads``, ``table_reads``
     - small, large
     - 10, 10
     - shadow table entries read in every cycle after a commit before the lock, through the
       copy of two commits into the active tables and through the rows of an event, an entry
       written after a commit before the lock and left uncommitted, and a write and a read of
       one address in one cycle on both tables, a setting, ``LANE_ENABLE`` and ``SPY_MATCH``
   * - ``small_fifo_edges``, ``small_fifo_toggle``
     - small
     - 24, 24
     - a release that finds 39 beats free with ``TREADY`` low (dropped) and one that finds 41
       free (kept), ``TREADY`` low in every other cycle over four frames, and a spy event
       captured in that stretch. In ``small_fifo_edges`` the first spy event's frame waits
       behind the last beat of another frame while the next frame is dropped
   * - ``small_ctrl_bits``
     - small
     - 18
     - ``STATUS`` in every cycle of a slot, ``CTRL`` reserved bits alone and beside
       ``SNAPSHOT``, ``COMMIT``, ``RESYNC`` and ``SNAPSHOT`` in one write refused whole while a
       commit is pending and carried out together once it is not, with the commit applying at
       the first resync slot, and ``RESYNC`` with ``SNAPSHOT`` during the search
   * - ``small_lane_period``
     - small
     - 10
     - gaps before the header, the second word, the last row and the trailer, lanes 16 and 17
       cycles late through a gap, extra headers in the last cycle of the period before the
       window, in the last cycle of the slot's own period, in the next window, right after the
       trailer and ahead of a lane 16 cycles late, ``LANE_SKEW``, the lane error counters, and
       spy captures of the gaps and of a slot whose accepted headers are extra headers or come
       late
   * - ``small_spy_readout``
     - small
     - 14
     - ``SPY_CTRL`` reserved bits alone and beside ``ARM``, ``READ_IN`` in the last cycle of
       the input capture (refused) and one cycle later, ``ARM``, ``DISARM`` and ``READ_OUT``
       during that readout held by spy ``TREADY``, which runs to its end, a second input
       readout after it, and ``READ_OUT`` of a later spy event in the cycle of its last beat
       (refused) and one cycle later
   * - ``small_reset_pending``
     - small
     - 8
     - a reset while a commit waits for its T0, with the slot's header in the first cycle
       after the internal reset, and a reset while a commit is copied into the active tables.
       After each the pending bit reads clear, a shadow write in the first cycle is taken, the
       tables read as identity apart from it, and the events after the last lock run on
       identity tables
   * - ``small_resync_drops``
     - small
     - 27
     - a normal frame dropped just before the first resync frame, which carries header bit 43,
       a resync frame dropped so that the second one carries it, and snapshots of
       ``CNT_DROPPED`` and ``CNT_RESYNC`` in the cycle of a drop and the cycle after
   * - ``small_spy_step``
     - small
     - 21
     - ``SPY_MATCH`` on the crossing ID of the slot at which a commit changes ``BCID_STEP`` and
       ``ORBIT_LEN``, once with the orbit taken off and once landing on 0 at the orbit itself,
       with both buffers read
   * - ``small_spy_queue``
     - small
     - 38
     - spy events whose frames wait in the output FIFO, behind the last beats of the frame
       before, held at the head while the next frame queues behind, and behind two frames
       after the frame before the spy event was dropped (header bit 43 in the spy packet). The
       first is event 0 after the event number wraps from 0xFFFF (testbench deposit)
   * - ``small_flag_drops``, ``flag_drops``
     - small, large
     - 14, 14
     - frames with the seed-overflow and unconverged flags, and in the large build the far-drop
       flag, three of them dropped at the output FIFO in a row and three sent, with snapshots
       of the frame counters in the cycles of the first and the last drop and in the cycle
       after the second
   * - ``small_reset_drop``
     - small
     - 8
     - a frame dropped at the output FIFO and a reset once the FIFO has drained, before any
       later frame is sent, so the first frame after the new lock carries no header bit 43
   * - ``small_resync_dark``
     - small
     - 8
     - a resync while every lane is disabled, so that the old timer sends nine resync frames
       whose crossing IDs wrap at the orbit, then the lanes enabled again and a lock on the
       next frame set, with the takeover in the following slot, ``STATUS`` during the search,
       the counters and a spy armed during the search
   * - ``small_inner_header``
     - small
     - 8
     - start strobes with valid inside the frame (lane mode 8): in the window, on its last
       cycle and the cycle after, on the last row and the trailer, and on a lane 16 cycles late
       whose trailer falls in the last cycle of the period, with ``LANE_SKEW``, the lane error
       counters and a spy capture of the strobed words
   * - ``small_axi_soak``
     - small
     - 24
     - outside CI, random writes and reads on the shadow settings and tables,
       ``LANE_ENABLE`` and ``SPY_MATCH`` under traffic, with AW and W apart in either order,
       ``BREADY`` and ``RREADY`` stalls, accesses held off while a response waits, random
       strobes and a commit about every two slots
   * - ``small_fifo_soak``
     - small
     - 60
     - outside CI, ``TREADY`` low in random bursts of 1 to 250 cycles, so that frames wait,
       are dropped alone or in runs and leave with stalls inside them, with snapshots of the
       frame counters. A release that would find 39 beats free while a beat leaves gets
       ``TREADY`` low in its cycle
   * - ``small_lane_soak``, ``lane_soak``
     - small, large
     - 40, 40
     - outside CI, random lane faults of every mode (8 included) with random skews on about a
       third of the lanes of each slot, drawn again for a lane whose frames or strobes would
       meet, and spy captures of the input of a slot every six slots (eleven in the large
       build)
   * - ``small_resync_flags``
     - small
     - 14
     - events with the seed-overflow, unconverged and saturation flags and lane failures eight
       event numbers before two resync frames and just before them, so that a resync frame
       would show any flag or mask left from an earlier event
   * - ``small_spy_hold``
     - small
     - 50
     - an output readout under spy ``TREADY`` low in every other cycle, and an input readout
       held for 3,000 cycles after its hundredth word, with ``ARM`` and ``READ_OUT`` refused
       during the hold and the spy armed again once the packet is out
   * - ``small_spy_disarm_wait``, ``small_spy_disarm_drop``
     - small
     - 12, 12
     - ``DISARM`` while the spy event's frame waits in the output FIFO behind the last beat of
       the frame before, so the input buffer stays readable and the frame is not captured when
       it leaves. In ``small_spy_disarm_drop`` the next frame is then dropped, which leaves
       ``OUT_DROPPED`` clear
   * - ``small_resync_tables``
     - small
     - 14
     - calibration and mask commits that apply at the T0 of the two resync slots, which carry
       no event, each followed by shadow writes to the same entries once the pending bit is
       clear, so the events after the takeover run on the committed tables

Queue overflow
~~~~~~~~~~~~~~

The overflow cases are built from turn units of two rows. The upper row holds a seed, a
one-tower bridge two rings further on and an upper run from four rings past the seed. The lower
row holds one tower between the seed and the bridge and a wide run from one ring past the
bridge. The seed's label reaches the lower tower in pass 2, the bridge in pass 3 and the wide run
in pass 4, so every tower of the wide run under the upper run is a queue candidate, and the upper
run takes the label only through pops. A unit across all rings gives NE - 3 candidates (37 or 13), and a
ladder stacks up to 24 units three rows apart. ``two_bands`` puts two ladders side by side in
the large build, one row apart, so that two of every three rows are candidate rows.

The expansion checks every planned event against ``OVERFLOW_PLANS`` in ``cases.py``, which lists
the buffers that must drop and the unconverged flag, so a change that stops an overflow fails
the case. The model gives these drops (staging rows, FIFO and side-buffer pushes), and every
ladder ends unconverged after 80 pops.

.. list-table::
   :header-rows: 1

   * - ladder
     - build
     - staging
     - FIFO
     - side buffer
   * - ``ladder`` (units at rows 1 to 70)
     - large, small
     - 3, 0
     - 513, 40
     - 0, 0
   * - ``ladder_up`` (rows 2 to 68, one unit under pass 4's first row)
     - large, small
     - 2, 0
     - 484, 26
     - 20, 0 (12 entries used)
   * - ``ladder_down`` (rows 0 to 69)
     - large, small
     - 3, 0
     - 476, 27
     - 0, 0
   * - ``two_bands``
     - large
     - 9
     - 350
     - 0 (15 entries used)
   * - ``ladder_8``, ``ladder_12``
     - large
     - 0, 0
     - 35, 180
     - 0, 0

The specification makes a FIFO drop invisible in the frame. A push is dropped only behind 256
waiting entries, and an event issues at most 80 pops, so the dropped tower would never have been
popped. The ladders' staging drops come when the FIFO is already full and are invisible for the
same reason. The frames therefore check that the design drops cleanly and keeps nothing for the
next event, not the depths themselves. We expanded the cases with deliberate test bugs in a copy
of the model's queue, never in the model itself, and ran the unchanged RTL against them.

.. list-table:: Deliberate test bugs in a copy of the model
   :header-rows: 1

   * - fault
     - frames that change
     - top-level testbench on the unchanged RTL
   * - a push into a full FIFO overwrites its head
     - every ladder that drops FIFO pushes, both builds
     - mismatch in frame 0 of both cases
   * - a push into a full FIFO empties it (occupancy wraps)
     - the same
     - mismatch in frame 0 of both cases
   * - a full staging drops its oldest row to take the new one
     - none
     - not run
   * - FIFO depth 255 or 257, staging depth 7 or 9, side buffer 17
     - none
     - ``queue_overflow`` passes against each
   * - the FIFO left by a planned ladder is not flushed before the next event on its engine
     - the probe after every planned ladder, both builds
     - not run (the model evaluates events apart)

The buffers start empty for every event, so an overflow must not reach the next event on the
same engine. Each pair of ladders is followed on both engines by one of these probes: the
deadline chain (last raising pop in the last issue cycle), one unit (73 pops in the large build,
25 in the small one), two units (80 pops in the large build, converged with 66 entries left) and
four units (80 pops in the small build, converged with 20 entries left). The probe units start
at row 0, so that stale entries of the ladders that start at rows 1 and 2 find nothing to raise
in them, and ``ladder_down``, which starts at row 0, is followed by the deadline chain. In the
model, the entries left by each planned ladder change the frame of the
probe that follows it on its engine. ``small_queue_overflow`` also follows ``ladder_20``, which
leaves 243 entries in the FIFO without a drop.

The small build's staging is not filled by any image we found. A unit there gives 13 candidates
one row in three, that is 4.3 pushes per cycle against the 8 the queue makes, and the staging
never holds more than one row. To hold eight rows, candidates must arrive faster than the pushes
left over by the pops drain them, for at least eight cycles, which needs long candidate rows in
most consecutive rows. A candidate row needs the row above it to hold both the run that brings
the label in pass 4 and a run with a lower label. When the upper row's own candidates lie in the
run that brings the label, the two rows hold at most 17 candidates between them in 16 rings
(both runs, one gap and one tower at each end), so they cannot both hold nine. We have not
proved that no other image fills the staging.

Queue repeats
~~~~~~~~~~~~~

A tower can be raised again while it already waits in the FIFO, and a candidate can be raised by
a pop before its own entry issues. The pop of such an entry must read the label of the latest
raise, including one still on its way through the forwarding path. The images of
``queue_repeats`` and ``small_queue_repeats`` were found by stepping the model's queue over
numbered images of three families (two or three snakes with their own seeds, random serpentines,
and a side fan beside a snake) and reading its log of raises, pushes and issues::

    python3 -m dv.model.queue_cases <family> <situation> [--eta 16] [--count N]

``QUEUE_REPEAT_IMAGES`` in ``dv/model/queue_cases.py`` lists each image by family and number
with the situations it shows, and the expansion fails if an image no longer shows them. The
self-test ``test_queue_situations`` holds two of the raises.

.. list-table::
   :header-rows: 1

   * - situation
     - large build
     - small build
   * - two pops in a row raise a tower before it issues
     - snakes 0 and 14
     - snakes 21 and 119
   * - a pop raises a candidate still in the staging buffer
     - serpentines 25 and 306, snakes 110
     - serpentines 761 and 822
   * - a pop raises a candidate waiting in the FIFO
     - serpentines 129 and 300
     - serpentine 3633, side fan 192
   * - a tower's own entry issues while a pop that raised it is still in flight
     - serpentines 25, 129, 300 and 306
     - serpentines 761, 822 and 3633
   * - all 80 pops issue
     - serpentines 306, 129 and 300, snakes 110
     - serpentines 761, 822 and 3633, side fan 192

Every image of both cases ends unconverged, so their frames check the cycle-exact queue rather
than the scipy comparison. Each case runs its images (seven in the large build, six in the small
one) and then the same images in reverse order, so that every image runs once on each queue
engine. ``small_deadline`` is ``deadline`` in the
small build. Its chains issue their last pop in cycle 174, the last issue cycle, as in the large
build.

We expanded the cases with a deliberate test bug in a copy of the model's queue, never in the
model itself, in which a pop reads the label that its tower held when the entry was pushed, so
that raises while the entry waits are lost. Against the unchanged RTL, ``queue_repeats`` and
``small_queue_repeats`` both fail at frame 4 (snakes 110 and serpentine 3633), while
``deadline``, ``serpentine``, ``queue_edges`` and ``convergence`` pass with the same copy. Of 600
numbered serpentine and snake images in the large build only snakes 110 changes its frame under
this fault.

Queue study
~~~~~~~~~~~

``dv/model/queue_study.py`` counts, on the high-occupancy set, the pops that raise nothing and
measures the convergence under other queue rules. The rules are options of the model's queue
(``QueueVariant`` in ``dv/model/event.py``) used only by the study. The figures below are from
the whole set of 10,000 events::

    python3 -m dv.model.queue_study --variants fifo,queued,staged,covered,label,bound,raising

In the 13 unconverged events 190 of the 1,040 pops raised nothing. None of them popped a tower
that had been pushed while another entry of it waited, 13 were candidates next to towers that an
earlier pop had raised, 11 popped a tower that an earlier pop of the event had popped, and the
other 166 were towers raised by one pop whose other neighbours already held the label. Over the
whole set 8,623 of 19,304 pops raised nothing, and only one of them was such a repeated push.

.. list-table::
   :header-rows: 1

   * - variant
     - converged
     - unconverged events
   * - ``fifo``, the specified queue
     - 99.87 %
     - the 13 listed under Results
   * - ``queued``, a bit per tower that suppresses the push of a waiting tower
     - 99.87 %
     - the same 13 (2 pushes suppressed in the set)
   * - ``staged``, the same bit set when a candidate row enters the staging buffer
     - 99.87 %
     - the same 13 (2 pushes suppressed)
   * - ``covered``, no push of a tower whose neighbours the raising pop has all read
     - 99.87 %
     - the same 13 (76 pushes left out, none in the 13)
   * - ``label``, the ready FIFO entry with the highest label issues first
     - 99.87 %
     - the same 13
   * - ``raising``, a pop that raises nothing takes its cycle but none of the budget
     - 99.94 %
     - 4176, 4353, 5546, 5679, 7574, 9792
   * - ``bound``, entries that would raise nothing leave without a pop
     - 99.94 %
     - the same six

The last two need a frame read to know that an entry raises nothing, and ``raising`` counts pops
differently from the budget of 80, so neither is a mechanism of the design. The queue therefore
stays as specified.

Seed rows
~~~~~~~~~

The seed cases drive the seed path of the properties, which takes the seeds of each final-label
row from a FIFO, up to four a cycle in eta order. Because a seed beats all eight neighbours, no
two seeds are neighbours. A row therefore holds at most every other ring (20 seeds in the large
build, 8 in the small one), and consecutive rows hold at most every fourth ring each, offset by
two from row to row (10 and 4). We call these full rows and quarter rows. Every layout is a list
of seed rings per row, built from them:

* full rows two rows apart, with any number of seeds up to the row's maximum, taken from the
  start, the end or anywhere in the row
* rows with seeds on eta 0 and NE-1, among them a full row that holds both
* every row seeded, with one seed per row on alternate eta edges (72 seeds) or with full quarter
  rows (720 seeds in the large build, 288 in the small one)
* bursts of consecutive quarter rows, or of full rows two apart, at the end of the event, across
  the seam (rows 68 to 71 and 0 to 3 are read twice in the final-label readout) and from row 0
* layouts trimmed to their first or last 64 or 65 seeds in raster order, or filled up to that
  count with lone seeds at random places

The seeds get random ET from 41 to 1,999 counts, except in every fourth event, where all seeds
of the event share one ET so that the cluster order falls to the own label. The other towers
take three backgrounds in turn: zero (every seed is a cluster of its own), a 3x3 skirt around
each seed (towers between seeds two apart are shared), or the whole image (one component, with
far records and pools). Background towers are 16 to 40 counts, so they are never seeds and never
enter the density, and every seed keeps its ET through the subtraction.

The expansion compares the seeds that the model finds in each event with the layout, position by
position, and fails the case if they differ. The summary's ``seed rows`` line gives what each
case reached. The rows above four seeds and the seeds on the eta edges count labelled seeds, and
the other columns count every seed of an event:

.. list-table::
   :header-rows: 1

   * - case
     - most in a row
     - rows above four
     - every row seeded
     - events with 64, with more
     - on eta 0, on eta NE-1
   * - ``seed_rows``
     - 20
     - 118
     - 8
     - 2, 20
     - 139, 104
   * - ``small_seed_rows``
     - 8
     - 81
     - 7
     - 2, 9
     - 195, 128
   * - ``seed_limit``
     - 20
     - 105
     - 0
     - 16, 8
     - 90, 52
   * - ``small_seed_limit``
     - 8
     - 60
     - 0
     - 16, 8
     - 165, 88
   * - ``seed_bursts``
     - 20
     - 163
     - 0
     - 5, 21
     - 83, 8
   * - ``small_seed_bursts``
     - 8
     - 68
     - 0
     - 5, 12
     - 165, 29
   * - ``seed_soak``
     - 20
     - 9,200
     - 107
     - 502, 1,206
     - 7,517, 4,272
   * - ``small_seed_soak``
     - 8
     - 3,766
     - 114
     - 496, 933
     - 13,423, 6,458

Every case passed on the RTL of that time, every frame bit-exact and at L = 630. The two soak
cases gave 2,000 exact frames each. The CI cases take 4 to 5 seconds each when run alone on two
cores (``taskset -c 2,3``, ``TB_JOBS=2``, instrumented builds with the coverage file, expansion
included), and the six take 18 seconds together with two workers, which is how ``make test-top``
runs them. A whole ``make test-top`` with ``JOBS=2`` on the same two cores, with the six cases
in its set, passed in 247 seconds: 4,593 frames in 48 cases, 4,572 of them exact, every one
bit-exact. ``seed_soak`` took 159 seconds and ``small_seed_soak`` 108 seconds. No make target runs the soak cases. They are run with the runner directly::

    TB_DIR=build/coverage/tb dv/tb/run_top.sh seed-soak seed_soak small_seed_soak

The frames show the clusters and the header, not the FIFO. A lost, doubled or reordered seed
changes them, but how full the FIFO got is not seen, so its depth is not checked. To see which
frames depend on the seed path, we expanded the CI cases with deliberate test bugs in a copy of
the model, never in the model itself, and ran the unchanged RTL against one case of each.

.. list-table:: Deliberate test bugs in a copy of the model
   :header-rows: 1

   * - fault
     - frames that change in ``seed_rows``, ``seed_limit``, ``seed_bursts``
     - the same in the small build
     - top-level testbench on the unchanged RTL
   * - seeds past the fourth of a row are lost
     - 28 of 30, 21 of 24, 29 of 30
     - 20 of 30, 14 of 24, 14 of 30
     - ``seed_rows``, mismatch in frame 0
   * - the seeds of a row are labelled in descending eta
     - 22, 17, 26
     - 17, 13, 17
     - ``small_seed_rows``, mismatch in frame 1
   * - the overflow flag is set only past 65 seeds
     - 1, 8, 0
     - 1, 8, 0
     - ``seed_limit``, mismatch in frame 2
   * - the clusters of the last seeded row are lost
     - every frame
     - every frame
     - ``small_seed_bursts``, mismatch in frame 0

Far records
~~~~~~~~~~~

The far cases drive the far stage of the properties, which merges the far towers of each row by
final label and keeps the first eight labels of the row (Split section of the specification).
Each case is built from ring columns and combs of 20-count towers, which are never seeds, and
seeds of 60 to 400 counts, without pile-up or calibration. A column over the whole ring with a
seed of its own gives a far tower in every row more than two rows from the seed.

* ``far_worst`` puts a column on every other ring (20 in the large build, 8 in the small one),
  so a row holds as many far runs as the eta width allows in a converged event, each of its own
  label. The seeds sit in a band of three rows, so the label numbers do not follow the rings and
  the eight labels kept are not the eight lowest. Two interleaved combs give the same runs with
  two labels in turn. In the large build, eight and nine columns four rings apart sit at the limit
  and one past it. The 20-label and nine-label rows drop labels and set the far-drop flag, and the
  other events keep every far tower.
* ``far_slots`` gives its columns the labels of a set order from ring 0 upwards, with a seed in
  row i for label i and lone seeds for labels without a column: 1, 2, 4, 8, 16, 32, 3, 5, 6 (the
  ninth dropped), the same with 7 as a tenth, label 0 as the ninth, and label 0 first. Another
  image gives label 0 far towers on two rings of every row beside one other label, so six slots
  of those rows are empty. The small build takes two orders of labels 0 to 7 and the label-0
  image.
* ``far_seam`` has columns and bands that reach round the ring, led by a seed on one side of the
  phi seam and labelled by one on the other, so the phi moments of the pools wrap.
* ``far_banks`` sends pairs of events with the same columns, each with two seeds, whose energies
  swap between the two events, so every component's leading seed changes from one event parity to
  the next.
* ``far_unconverged`` takes the deadline chain one row too long, with a row in which far towers
  of labels 0 and 1 touch, and queue ladders that overflow, half of them with far columns added.
* ``far_seed_limit`` seeds columns every three or eight rows, or places 61 lone seeds ahead of
  three columns, so the seeds past the 64th are not candidates and the towers around them are far.
  In the lone-seed images the seeds past the 64th are stronger than the labelled seed of their
  column, so only the leading labelled seed may receive the pools. Its large-build events with a
  column on every other ring also drop labels.

The expansion checks each image for what it is built for and fails the case otherwise: the runs and
labels of at least 65 rows, the planned label order in at least 25 rows, a far tower across the
seam from the seed of its label, the unconverged flag with far towers, more than 64 seeds with a
far tower within two rows of an unlabelled one (and in the lone-seed images an unlabelled seed
stronger than the leading seed of a pool), and different leading seeds in the two events of a pair.
A small-build row has 16 rings, so a converged small-build event never holds more than eight far
labels in a row, and no small case drops far towers.

The twelve far cases and ``far_records`` passed on the RTL with the eight label slots, in both
builds and with every frame bit-exact. They were run by ``dv/tb/run_top.sh`` on the builds of
``make tb-build``, and in CI they run in ``make test-top``. The model study
(``python3 -m dv.model.far_study``) finds at most five far labels in a row on the high-occupancy,
shower and mixed latency sets, so none of their events is expected to drop far towers. On the same
RTL, ``make test-convergence`` reported a far drop in 0 of the 10,000 high-occupancy events (8,028
under the three run records of the first release) and passed with all 10,000 frames bit-exact and
exact in time. Its convergence stayed at 99.87 %, with the same 13 unconverged events.
``make test-showers`` and ``make test-latency`` were not run on this RTL.

To see what the cases can tell apart, ``python3 -m dv.model.far_variants <case.json> ...`` applies
deliberate test bugs to a copy of the model's far stage and counts the events of each case whose
frame changes. These are test bugs in a model copy and not in the design:

.. list-table:: Events whose frame changes under each far-stage test bug
   :header-rows: 1

   * - case (events, large and small)
     - 7 labels
     - 9 labels
     - by label number
     - last 8 kept
     - 3 runs per row
     - pool to own seed
     - phi not wrapped
     - slots without valid bits
     - previous leading seed
   * - ``far_worst`` (12, 12)
     - 9, 6
     - 6, 0
     - 6, 0
     - 6, 0
     - 12, 12
     - 0, 0
     - 12, 12
     - 12, 12
     - 0, 0
   * - ``far_slots`` (10, 6)
     - 8, 4
     - 6, 0
     - 6, 0
     - 6, 0
     - 8, 4
     - 0, 0
     - 10, 6
     - 10, 6
     - 0, 0
   * - ``far_seam`` (10, 10)
     - 0, 0
     - 0, 0
     - 0, 0
     - 0, 0
     - 0, 0
     - 4, 4
     - 10, 10
     - 3, 1
     - 0, 0
   * - ``far_banks`` (12, 12)
     - 0, 0
     - 0, 0
     - 0, 0
     - 0, 0
     - 6, 0
     - 12, 11
     - 12, 12
     - 0, 0
     - 6, 6
   * - ``far_unconverged`` (8, 8)
     - 0, 0
     - 0, 0
     - 0, 0
     - 0, 0
     - 2, 2
     - 4, 4
     - 4, 4
     - 4, 4
     - 0, 1
   * - ``far_seed_limit`` (9, 9)
     - 6, 3
     - 3, 0
     - 3, 0
     - 3, 0
     - 6, 3
     - 6, 6
     - 9, 6
     - 3, 0
     - 4, 3
   * - ``far_records`` (100, large only)
     - 0
     - 0
     - 0
     - 0
     - 61
     - 24
     - 18
     - 71
     - 0

"3 runs per row" is the rule of the first release. "Pool to own seed" sends each pool to the seed
whose own label it carries instead of the leading seed. "Slots without valid bits" numbers the
labels with a count that stops at eight, so slot 7 takes the OR of the eighth and later labels, and
leaves label 0 in the empty slots, so a far tower of label 0 counts once for each empty slot.
"Previous leading seed" ranks the seeds with the energies of the previous event wherever a seed
sits at the same place, as a leading seed taken from the other event parity would. It changes the
second event of every ``far_banks`` pair. The bugs of the label limit cannot show in the small
build, whose rows never hold more than eight far labels.

Open behaviour
~~~~~~~~~~~~~~

Where the specification leaves a detail open, or the model does not follow one of its rules to
the cycle, the cases stay clear of it. The timing layer refuses a stimulus whose result would
depend on such a detail and names the cycle. Examples are a snapshot
or a read that races a lane-error count, a resync written in the cycle in which a held resync
search would start, and a spy command or a reset that may meet the end of a readout. ``STATUS``
is read unchecked (``x``) in the two cycles after the verdict of the first lock.

A shadow write or ``CTRL.COMMIT`` in a cycle where the pending bit may be clearing is accepted
only with a ``STATUS`` read in the same cycle. Its response in ``stim.txt`` is then ``p``, and
the testbench expects ``SLVERR`` exactly when that read returns COMMIT_PENDING set. The bit
clears once, so the model takes every paired shadow write from the clearing cycle on as accepted
and every earlier one as refused. It refuses a later read or commit of the shadow set that
depends on the clearing cycle. A paired ``COMMIT`` must be repeated in every cycle up to the
first one in which the last commit is surely clear. Exactly one of the chain is then accepted,
and the model knows its applying T0 but not its cycle, so ``STATUS`` is masked over the chain.

A read and a write of different addresses accepted in one cycle, where the write changes the
value read (``CTRL.SNAPSHOT`` beside a counter read, ``SPY_CTRL`` beside ``SPY_STATUS`` or
``SPY_EVENT``), get the value before the write, as the specification gives it under AXI4-Lite
rules. A write or read response that still waits for its ``READY`` when ``rst_n`` falls is
withdrawn, and the testbench expects none after the reset.

A register bit that is defined only after a window is read with that bit masked. The stimulus
then carries ``value/mask`` in place of the data, and the testbench compares the masked bits.
This applies to ``SPY_STATUS.TRIGGERED`` and ``SPY_EVENT`` before ``T0+2``, to ``OUT_DROPPED``
up to ``T0+L+4`` and to ``READ_SEL`` outside a readout. In ``STATUS`` it applies to ``PHASE``
before the first lock, to ``LOCKED``, ``PHASE`` and ``RESYNC_ACTIVE`` from a resync command to
two cycles after the takeover that ends it (``RESYNC_ACTIVE`` is compared, and must be set, from
the third cycle after the search starts up to the verdict of the new lock), and to
``COMMIT_PENDING`` while it may be clearing. The first spy word may come one to four
cycles after its command, so the end of a readout is known only within three cycles.

The model follows the specification at these corners, and the cases drive them:

* the quiet count runs on through a discarded attempt, so a header 32 quiet cycles after the
  last one opens a window even one cycle after the discard;
* an old slot whose T0 falls in the verdict cycle is still sent, as a resync frame;
* ``LANE_ENABLE`` completed in a T0 or in the cycle a window opens is seen from the next one;
* ``CTRL.RESYNC`` written between a verdict and the takeover, the verdict cycle included, acts at
  the takeover, whose slot is then a resync frame, and its search starts in the cycle before that
  T0, so the header in that cycle opens the next window;
* ``LANE_SKEW`` takes the first header of a normal slot's period when it lies in the window,
  whatever its contents and for disabled lanes too, and changes at T0+90 (a read at T0+89 is
  refused). The headers of a lock event leave it unchanged;
* the lane error counters step at T0+90, so a snapshot up to T0+88 leaves the slot's failures
  out and one from T0+91 takes them in (the two cycles between are refused);
* a read accepted beside a write to another address returns the state before the write
  (``small_read_before_write``);
* the verdict cycle of the first lock counts as before the lock, so ``STATUS`` reads zero there
  and a commit acts at once (``small_verdict_access``);
* a release that finds 39 beats free drops its frame even when a beat leaves in that cycle
  (``small_release_held``);
* a reset cuts the frame being sent after its last transferred beat, loses the frames behind it,
  withdraws the waiting responses and cuts a spy packet (``small_reset_transfer``,
  ``small_reset_cut_edges``);
* a failed lock attempt is discarded in the cycle of the word that breaks it, so a header in the
  next cycle opens the next window and one in that cycle does not (``small_lock_discard``);
* ``DISARM`` keeps ``OUT_DROPPED`` (``small_disarm_dropped``);
* every crossing-ID prediction keeps its low 12 bits (``small_crossing_wrap``);
* a ``SPY_EVENT`` read in the cycle before, the cycle of or the cycle after a ``SPY_CTRL``
  command returns the spy event alone, which no command changes. An ``ARM`` in a T0 leaves that
  slot, and an ``ARM`` or ``DISARM`` in the spy event's T0 leaves the event in ``SPY_EVENT``
  (``small_spy_event_commands``);
* a reset that comes after one channel of a write has been taken ends the write with no effect,
  and an access presented in the first cycle after the internal reset completes normally, with W
  first, AW first or both together (``small_reset_cut_write``);
* the headers in the cycle that opens a lock window set the crossing ID of the attempt, and the
  attempt fails in the cycle of the first header with another ID, or in the opening cycle when
  its own headers differ (``small_lock_crossing``, ``lock_crossing``). The ports show this cycle
  only as a discard that comes before the quiet count lets the next window open.

Independent check
~~~~~~~~~~~~~~~~~

Every event that the model reports converged is checked with ``scipy.ndimage``:

* the mask is labelled with an 8-connected structure, and components that touch across the seam
  (row 71 and row 0, eta within one) are merged, so the final label of every component must be
  the highest seed label in it;
* ``grey_dilation`` of the seed labels, confined to the mask and wrapping in phi, is iterated to
  stability and must equal the final labels;
* the final labels must be a fixed point, and four more sweeps (forward from the break rows of
  pass 3 and from row 0, reverse from the break row of pass 4 and from row 71) must change
  nothing.

An event that the model reports unconverged must differ from the merged components, so the flag
is checked in both directions.

On every event, converged or not, labels must only grow from pass to pass and in the queue, must
stay inside the mask, and the clusters' full-width E plus the unclustered ET must equal the total
ET. Each centroid must be the correctly rounded value of its own weighted sums. It is also compared
with a float model of the same split, with exact shares in place of the weights. The target for
that comparison is 1/16 tower.

When the model is loaded it steps the sweep schedule row by row and fails if a pass reads a row
in or before the cycle in which its predecessor writes it, if it needs its seam row before that
row is written, or if the next event's write of a row comes before this event's read. The model
takes a read-to-write depth of 3 cycles per pass, and read starts of 41, 38 and 38 cycles after
the first write of the predecessor, for passes 2, 3 and 4. The first rows of passes 2, 3 and 4 then
leave 44, 41 and 41 cycles after their predecessor's, as in the architecture notes, and every row
is read 9 (pass 2) or 16 (passes 3 and 4) cycles before the next event overwrites it. The
selftest holds these figures. Because each read start counts from the predecessor's first write,
the depth moves the write cycles but neither margin, so no verdict of the check and no frame of
any case depends on it.

Jets and sums
~~~~~~~~~~~~~

Every event of every case, whatever its lanes or convergence, is also checked by a second jet
finder in ``jet_check.py``, written without the model's code. It adds the 81 shifted copies of
the unsubtracted towers for the window sums and the 17 of them in the centre's row and column
for the cross sums. It then compares each centre with the 80 shifted copies of the window sum,
the centre ET, the cross sum and the row bit one part after the other, where the model compares
one packed number. It sums the area term ring by ring per centre and ranks the candidates with
a plain sort. The window sums, the candidate count, the 12 jets with their full-width J and sat
bits, and HT must all agree with the model.

Missing ET is compared with a NumPy float computation from the same subtracted row sums with
exact cosines and sines. The target is ``met`` within 2 counts of ``min(65535, hypot(Xf, Yf))``
and ``met_angle`` within 1024/72 units of ``atan2(Yf, Xf)``, taken around the circle. The angle
is not compared where ``hypot(Xf, Yf)`` is below one count, because the specification leaves it
undefined there. Such events are counted and listed as not compared in the case summary, and
their magnitude is still compared. An event beyond either target is listed in the summary. Like
the centroid target, a miss fails the expansion only with ``--strict``, so a missed target shows
in the figures rather than stopping the simulation.

A lone tower gives equal window sums at the centres around it, and only its own centre has a
centre ET, so the jet is on the tower itself, at the eta edges and across the seam as well. A
count or two beside a hot tower raise the cross sum of an empty centre but not its centre ET,
so they cannot move the jet. Two saturated towers at phi 20 and 28 (eta 20) share only the
centres of row 24, all of them empty, and of those only (24, 20) has both towers in its cross.
They give one jet there, with J 16382 and sat set, because each tower's own centre lies in its
box. The tie rule still decides where all four parts are equal. A flat 3x3 block away from the
seam puts its jet on its first tower, and two equal towers five to eight apart put it on the
first centre whose window holds both, since no such centre is a tower.

The row bit decides between centres that tie in the other three parts in rows 0 to 3 and in
other rows. A pattern that repeats around phi (a ring lit evenly, a deposit on every fourth row,
a fully saturated detector) ties on every row, and the bit gives its one jet in row 0. Two equal
towers in rows 71 and 0 give their jet in row 0.

The key cases ``jets_key`` and ``small_jets_key`` are built from the patterns of
``jet_layouts.py``, each with the jet centres worked out by hand from the key:

* A lone tower gives its own position. Every eta of the build is placed in rows 8 to 63, and
  each of the rows 68 to 71 and 0 to 3 at eta 0 and at the upper edge, and in the large build
  at one more eta.
* Two equal towers up to four apart along eta, phi or the diagonal give the earlier tower,
  because both towers' centres hold both and tie. Five to eight apart the centres that hold both
  are empty, and the first of them wins, four towers before the later one.
* 1000 counts at (10, 8) with one count at (14, 12) give the hot tower, and so do 1000 counts
  with one count diagonally next to them or at two more places within four towers. Two towers
  of 50 at (10, 8) and (11, 9) give (10, 8), although the empty corner (10, 9) has both in its
  cross.
* A flat 3x3 block gives its first tower. With one tower one count higher, in the middle or at
  the last corner, that tower wins on its centre ET. Two neighbours one count apart along eta or
  phi give the higher one, in both orders.
* Across the seam the row bit decides: equal towers in rows 71 and 0 give row 0, equal towers in
  rows 70 and 3 give row 0 as the first empty centre of rows 0 to 3, and a flat 3x3 block in
  rows 70 to 0 gives its first tower in row 0.
* A saturated tower at the upper eta edge gives its own position, alone and beside a tower of
  8190, which it beats on the centre ET.
* Two showers falling by 70 per ring from 600, six rows and four rings apart from row 68 and
  five rows and five rings apart from row 70, keep one jet each although their windows share
  rows across the seam. Along one axis alone the window sums of two such showers always peak
  between them.
* Deposits of 40 and 30 five rings apart in one row (eta 10 and 15, 0 and 5, and the upper
  edge in both orders) give the first centre of the row that holds both, one ring past the
  lower eta. These and the towers of 50 need ``JET_THR`` below their sums, so both key cases
  set it to 50.
* A ring lit evenly at 500 on eta 8 gives (0, 8), 1000 counts on eta 8 in every fourth row
  give (0, 8), and a fully saturated detector gives (0, 4) with J 663,471, reported as 65535
  with sat.

The patterns are placed first fit into events of at most 12 jets. Towers of different patterns
are at least nine towers apart, plus the distance from a planned centre to its nearest tower, so
that the box of every planned centre sees its own pattern only. The expansion runs the model on
every event and stops unless it gives exactly the planned centres and no other candidate, so a
case that no longer tests what it names cannot pass. The large case takes 15 events and the
small one 16. The small build fits only two seam towers per event, and the ring and the every
fourth row deposits fill an event of it alone.

``make test-unit-jet`` drives the same kinds of key events (``JET_THR`` 50 in their tags) after
the seam, edge, plateau, saturation, failed-lane and random events of ``gen.py``, 46 checked
events with 303 jets in the large build and 54 with 206 jets in the small one. ``gen.py``
computes the expected jets with a finder of its own, which also compares the key parts in turn,
and stops before the simulation unless the model and ``jet_check.py`` give the same jets and
candidate counts on every event and the key events give their planned centres.

``python3 -m dv.model.selftest`` runs hand-worked events and timing scenarios against the model.
These cover CRC, calibration, the reciprocal density, the asymmetric seed rule across the seam,
the 65th seed, pass-by-pass labels and pop cycles of a serpentine, the one-column line, the
deadline chain and its one-row-longer twin, the side buffer, a dropped side push that leaves
correct labels, schedules that read too early or too late, two-way splits with their weights,
far records and drops, frame packing, lock timing, commit boundaries, a resync shift of 45, a
dropped frame, an access right after reset, a window opened right after a discarded attempt, an
old slot in the verdict cycle, a spy capture with refused reads, counter deposits that wrap and
a write held by a waiting response. They also check that a corrupted label, or an unconverged
flag on correct labels, makes the independent check fail. The jet and sums tests work through a
lone tower (its jet is centred on it at every eta of both builds, on row 36 and on the rows 68
to 3), two deposits in one row and in one column 1 to 8 apart and at both eta edges, neighbours
one count apart, flat and bumped 3x3 blocks, single counts beside a hot tower, the row bit on
repeating patterns and across the seam, the model against the brute-force finder on sparse
events where many centres tie in one or two key parts, a peaked jet across the seam, two
saturated towers eight rows apart, the area term and both thresholds at their edges, the
ranking of 14 candidates with equal J, a failed lane, a full-scale block, the trig tables,
CORDIC vectors on the axes, at 45 degrees, at the angle wrap and below the entry shift, missing
ET of a subtracted event and of mirrored rows, the jet count in the header, sums and jet beats of
a frame, and ``CNT_JETS`` with a dropped frame. They also check that a reordered jet list, a
corrupted window sum and a shifted ``met`` make the checks fail.

Results
~~~~~~~

The figures below come from the expansion of the named case, which is the first step of the make
target shown. The high-occupancy set has a pile-up carpet three times as dense as the shower set
(mean 3 counts per tower centrally, rising to 9 at the eta edges), 20 to 30 electron and photon
showers and six broad jets per event. That gives about 24 % of the towers in the mask and 29 seeds
per event, so the 64-seed limit is never reached.

.. list-table::
   :header-rows: 1

   * - case (make target)
     - events
     - converged
     - target
     - centroids beyond 1/16 tower
   * - ``occupancy_10k`` (``make test-convergence``)
     - 10,000
     - 99.87 %
     - 99.9 %, not met
     - 0 of 289,562, largest 0.034 tower
   * - ``showers_20k`` (``make test-showers``)
     - 20,000
     - 100 %
     - 99.9 %, met
     - 0 of 52,942, largest 0.033 tower

The 13 unconverged high-occupancy events (1330, 2908, 4176, 4353, 4755, 5375, 5546, 5679, 7574,
7599, 8472, 8720 and 9792) have all used the 80 pops before the deadline. After the four passes
each holds 72 to 205 wrongly labelled towers in one or two regions, and without the budget the
queue would need 87 to 143 pops to finish them by the deadline. In event 4353 the region lies in
rows 2 to 22, away from every seam. Averaged over the set, the queue issues 1.9 pops per event.
The scipy check found no disagreement in either case.

For a table swap under traffic, the expansion of ``commits`` re-evaluates the events on both sides
of every settings change. Of its 90 changes, 82 give a different frame for the first new event
under the old set, 82 for the last old event under the new set, and 75 both. A swap applied one
slot early would therefore change a compared frame at 82 of the 90 commits, one slot late at 82,
and ``make test-top`` compares every frame bit-exactly.

Missing ET was compared with the float computation on every event of both long sets. The
brute-force jet finder agreed with the model on every event.

.. list-table::
   :header-rows: 1

   * - case (make target)
     - events
     - ``met``, worst error
     - beyond 2 counts
     - ``met_angle``, worst error
     - beyond 1024/72 units
     - jets compared
   * - ``showers_20k`` (``make test-showers``)
     - 20,000
     - 0.501 counts
     - 0, met
     - 0.585 units
     - 0, met
     - 56,457
   * - ``occupancy_10k`` (``make test-convergence``)
     - 10,000
     - 0.501 counts
     - 0, met
     - 0.582 units
     - 0, met
     - 103,385

No event of either set fell below one count, so every angle was compared. The CI case
``met_edges`` holds the events where the vector is small against large row sums (saturated rows
120 degrees apart or all round the circle). In the ``make test-top`` run its worst errors were
0.466 counts and 0.659 units, with 22 of its 40 events below one count and their angle not
compared.

Top-level testbench
-------------------

The top-level testbench (``tb_top`` in ``dv/tb``) drives one build of the block from a case's
``stim.txt`` and compares everything the block sends with ``expect.txt``. It is module-based
SystemVerilog without classes, built by Verilator (``--binary --timing --assert``) from
``rtl/large.f`` or ``rtl/small.f``. The define ``CCT_SMALL`` selects ``cct_top_small``, and the
sizes and L of the build come from ``cct_pkg``. Every flop starts from a random value
(``--x-assign unique --x-initial unique`` with ``+verilator+rand+reset+2``) under a fixed seed,
the make variable ``SEED`` (default 1). The testbench computes no expected value itself.
Other seeds are not part of CI. With seeds 3 and 4 the assertion "spy word offered during reset"
in ``cct_csr_spy`` used to stop ``registers``, ``small_registers`` and the six seed-row cases at
the first clock edge. The synchronized reset can start low with no falling edge, so in simulation
the spy's flops took their reset values only at that edge, where the assertion sampled them. The
assertion now starts at the second edge in reset, and the eight cases pass with seeds 2 to 7
(``dv/tb/run_top.sh test-top`` with ``TB_SEED``).

.. list-table:: Testbench files (``dv/tb``)
   :header-rows: 1

   * - file
     - contents
   * - ``tb_top.sv``
     - clock, DUT, stimulus reader, reset driver, counter deposits, reset checks, end of test
       and watchdog
   * - ``tb_lane_bfm.sv``
     - lane frames from the ``S``, ``T`` and ``K`` records, CRC-32 and the lane schedule
   * - ``tb_axil_master.sv``
     - ``W`` and ``R`` accesses with their channel order and ``READY`` stalls, acceptance and
       response checks
   * - ``tb_stream_sink.sv``
     - ``TREADY`` from the ``B`` records, stream protocol and ``TLAST``
   * - ``tb_scoreboard.sv``
     - expected frames, beat comparison, exact timing, event sequence, stall watchdog and
       measurements
   * - ``tb_spy_sink.sv``
     - spy ``TREADY`` from the ``Y`` records, the lane words of every spy slot, packet
       comparison and the spy stream protocol
   * - ``tb_pkg.sv``
     - line parsing, CRC step, register names and the decoding of headers and clusters
   * - ``top.mk``, ``run_top.sh``
     - builds, case expansion and the make targets

Cycle n is the n-th rising edge of ``clk``. The drivers assign the values presented at cycle n
just after edge n-1, and the monitors sample at edge n. The stimulus file is read 128 cycles ahead
of the drivers, so a 20,000-event file is never held in memory. Checks skip edge 0, where the
outputs may still show the random initial state.

Stimulus
~~~~~~~~

* The lane BFM builds each lane's 74-word frame and computes the CRC byte by byte with the
  reflected polynomial. At start it checks its CRC step against the check value ``0xCBF43926``
  of the string ``123456789``.
* Header bits ``[63:16]`` and trailer bits ``[63:32]`` carry random values, which enter the CRC.
  Idle lane cycles carry random data and occasional start strobes without valid.
* A slot takes at most one ``K`` line per lane. The arguments of modes 1 and 3 are read as hex and
  the others as decimal.
* A word dropped by mode 2 keeps its data and start strobe but not its valid, and it gives way to
  the frame of another slot. Two frame words or strobes on one lane in one cycle stop the test.
* Mode 8 raises the start strobe on frame word ``arg`` (1 to 73) and keeps its data and valid,
  so the lane carries a header inside its frame.
* A ``W`` line may carry a lead and a stall. A positive lead presents ``AWVALID`` that many
  cycles before ``WVALID``, a negative one ``WVALID`` first. The line's cycle is the cycle of the
  later channel, in which the write takes effect. ``BREADY`` is low for the stall's number of
  cycles after ``BVALID`` rises, and an ``R`` line's stall does the same for ``RREADY``. A third
  number presents the access that many cycles early, while the previous response waits, and the
  access must then be taken in the cycle in which that response is taken. Otherwise the next
  access on a channel is presented after the response. Address and data lines carry random
  values while their valid is low.
* A ``D`` line writes a start value into a live counter of the DUT (the event number, a frame
  counter or a lane error counter) in the cycle before its edge. The hierarchical names are the
  register unit's and the ingest's, and the cases deposit only before the first lock. This is a
  testbench deposit for the wrap tests and no mode of the design.
* ``out_tready_i`` is low over the ``B`` ranges and ``spy_tready_i`` over the ``Y`` ranges, and
  both are high otherwise. The spy cases draw the ``Y`` ranges at random, low about a fifth of the
  time.
* ``rst_n`` is low over the ``X`` ranges. It falls at time 0, so the asynchronous reset acts
  before the first edge as it does in silicon. A response still waiting for its ``READY`` at an
  edge in reset is dropped, and the access expects none.
* A ``W`` line whose response is ``p`` is paired with the ``STATUS`` read of its cycle, and
  expects ``SLVERR`` exactly when that read returns COMMIT_PENDING set.
* A ``W`` line whose response is ``c`` is cut by a reset. It needs a lead, and only its earlier
  channel is presented. A reset must start after that channel is taken and no later than the
  line's cycle, where the other channel would have come. The write expects no response and the
  model gives it no effect.
* An ``F`` line in ``expect.txt`` may carry a third number, the beats of a frame sent before a
  reset cuts it.

Checks
~~~~~~

Any failed check prints one message, then ``TEST FAILED``, and ends the simulation with
``$fatal``. ``TEST PASSED`` is printed only at the ``E`` cycle after every check below has held.

.. list-table::
   :header-rows: 1

   * - check
     - fails when
   * - AXI acceptance
     - ``AWREADY``, ``WREADY`` or ``ARREADY`` is low in the cycle its channel is due to be taken,
       or high earlier while a response waits. While a write that a reset will cut has one
       channel taken, that channel's ready is high or the other one's low, or the write is still
       open at its line's cycle
   * - AXI response
     - ``BVALID`` or ``RVALID`` does not rise exactly one cycle after the access takes effect or
       falls before its ``READY``, the response changes while ``READY`` is low, ``BRESP``,
       ``RRESP`` or the compared ``RDATA`` bits differ, or a response comes without an access
   * - reset
     - ``awready``, ``wready``, ``arready``, ``bvalid``, ``rvalid``, ``out_tvalid_o`` or
       ``spy_tvalid_o`` is high at an edge that samples ``rst_n`` low, or at one of the two edges
       after it
   * - stream protocol
     - a beat offered without ``TREADY`` changes or disappears, or ``TLAST`` is not on beat 39
       only
   * - frame content
     - a beat differs from its expectation, a beat arrives after the last expected frame, or a
       reset cuts a frame after another number of beats than expected
   * - exact timing
     - beat k of an exact frame is not taken at T0 + L + k
   * - event sequence
     - the event number does not advance by one from the previous frame, or advances by less
       than two when header bit 43 is set, or a header repeats
   * - end of test
     - an expected frame has not arrived by ``E``, a frame is incomplete, or an access is
       unanswered
   * - spy packet
     - a word differs from ``spy.txt``, the first word comes later than four cycles after the
       command, a packet has a gap, a word offered without ``TREADY`` changes, ``TLAST`` is not
       on the last word only, a word arrives without an expected packet, or a packet is cut by a
       reset that the model does not expect to cut it
   * - spy reset
     - ``spy_tvalid_o`` is high during the internal reset or in the first cycle after it
   * - watchdogs
     - no beat for 900 cycles with ``TREADY`` high while a frame is due, or the simulation runs
       1,000 cycles past ``E``
   * - files
     - a line cannot be read, records are out of order, ``E`` is missing, a lane schedule
       overlaps, ``N`` or ``L`` disagrees with the build, or ``spy.txt`` is missing or short

The spy sink compares each packet with what was driven. For an input packet, ``spy.txt`` gives
the descriptor and, per lane, the cycle of the header that the model accepts for the spy slot
(or none). The sink records every lane from that cycle for 74 cycles as the lane BFM drives it,
zero where ``lane_valid_i`` is low, so the packet is checked against the traffic including the
random header and trailer bits. For an output packet, ``spy.txt`` gives the 81 words from the
model's frame, which the scoreboard also compares with the frame taken from the output stream.

A ``TREADY`` low during an exact frame is reported as a stimulus error. A reset while a frame is
being sent fails the test unless the model expects it to cut that frame.

A content mismatch names the frame, its line in ``expect.txt``, its T0 and the beat, and decodes
the objects that differ. The report has this form::

    MISMATCH frame 2 (build/cases/<case>/expect.txt line 84, T0 281, exact) beat 5 at cycle 916
      frame header: crossing ID 0x112, event 2, failed lanes 0x000, clusters 2, ...
      expected 80000f2d00000002800000050000000f
      observed 80000f2d00000002900000050000000f
      cluster 6 expected: valid 1 et 15 eta16 0 phi16 320 shape 0 iso 0 sat 0
      cluster 6 observed: valid 1 et 15 eta16 0 phi16 320 shape 0 iso 0 sat 0 reserved 2

Measurements
~~~~~~~~~~~~

At the end of a passing run the scoreboard prints ``MEASURE`` lines that carry the target, build
and case and then these fields. A frame lost or repeated fails the run, so the counts of missing
and repeated frames are printed for the record.

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - ``frames``, ``exact_frames``, ``order_only_frames``, ``slots``
     - frames received, split by kind, and ``S`` records driven
   * - ``expected_frames``, ``frames_missing``, ``frames_repeated``, ``sequence_breaks``
     - frames in ``expect.txt``, those not received, headers that repeat the previous one, and
       event numbers that do not follow the previous frame
   * - ``latency_min``, ``latency_max``, ``latency_variation``, ``latency_spec``
     - first beat minus T0 over the exact frames, and L of the build
   * - ``order_only_latency_min``, ``order_only_latency_max``
     - the same over frames delayed by backpressure
   * - ``cycles_per_frame``
     - cycles between the first and the last frame, divided by the frames between them
   * - ``consecutive_gaps``, ``gap_min``, ``gap_max``
     - spacing of the first beats of exact frames of consecutive events

Running
~~~~~~~

Each target builds both Verilator models once, expands its cases with the model into
``build/cases/<case>`` and runs each case on the build named in its JSON file. ``make test-top``
uses the instrumented builds of the Coverage section (``build/coverage/tb/large`` and
``small``), and the long targets use builds without counters (``build/tb/large`` and
``small``). Cases run side by side on ``JOBS`` workers, the case with the most events first, and
are reported in name order. A case passes only if the simulation exits with 0 and prints
``TEST PASSED``. A failed expansion, a missing file or model, or a run longer than ``TB_TIMEOUT``
(default 4 h) counts as a failure, and so does a ``test-top`` case that leaves no coverage data
file. Logs go to ``<dir>/logs/<target>/<case>.log`` and the ``MEASURE`` lines of the passing
cases to ``<dir>/logs/<target>/measure.txt``, with ``<dir>`` the folder of the binaries. The make
variables ``TB_DIR`` and ``TB_CASES`` move the binaries and logs of the long targets, and the
expanded cases, so that two runs can share a checkout.

.. list-table::
   :header-rows: 1

   * - target
     - cases
     - further requirement
   * - ``make test-model``
     - the model's selftest (``python3 -m dv.model.selftest``), also run first by ``test-top``
     - every hand-worked event and scenario gives its worked result
   * - ``make test-top``
     - every case with ``"ci": true``
     - at least one such case
   * - ``make test-latency``
     - ``latency_20k``
     - at least 20,000 exact frames, each at exactly L, and first beats of consecutive events
       exactly 90 cycles apart
   * - ``make test-showers``
     - ``showers_20k``
     - as for ``test-latency``
   * - ``make test-convergence``
     - ``occupancy_10k``
     - at least one frame

The two long targets then print the missing-ET accuracy lines of the case's ``summary.txt``
(worst error and events beyond the target, for the magnitude and the angle). They fail if the
lines are missing or the summary is older than the stimulus of the same run.

``make test-latency``, ``make test-showers`` and ``make test-convergence`` also print the number
of the case's events with the far-drop flag (``<case>: events with a far drop: N of M``) from the
same summary, with the same age check, and fail if it is missing.

Results
~~~~~~~

The targets below were run with seed 1 on the release RTL. Every frame compared carries the
jets, HT and missing ET, so "bit-exact" includes them.

.. list-table::
   :header-rows: 1

   * - make target
     - frames
     - latency
     - spacing
   * - ``make test-latency``
     - 20,000 of 20,000 expected, every one bit-exact and exact in time, none missing or
       repeated. The traffic held 3,944 empty, 3,973 high-occupancy and 12,083 shower events,
       383 CRC errors, 387 drops inside a frame, 397 lanes at skew 16 and 500 commits
     - 630 on every frame, variation 0
     - 90 cycles between all 19,999 pairs
   * - ``make test-top``
     - 5,662 in the 127 CI cases, in one ``.ci/run`` on the final RTL. 5,605 are bit-exact, 54
       are checked for order only where their cases plan it and 3 are cut by a reset on purpose,
       and the spy packets of the spy cases are checked word by word
     - 630 on every frame, variation 0
     - 90 cycles within each run of slots

``make test-showers`` (``showers_20k``) passed on the release RTL: 20,000 of 20,000 frames,
every one bit-exact and exact in time, none missing or repeated, L = 630 with variation 0 and 90
cycles between all 19,999 pairs. ``make test-convergence`` passed on the release RTL: 10,000
frames, every one bit-exact, L = 630 with variation 0 and 90 cycles between every pair. An
earlier run of it stopped on an event-order assertion that asked the cluster stream for 90 cycles
between events, which the properties do not give. That assertion now checks order only.

Build flow
----------

Every check runs from the ``Makefile`` at the repository root, and every output goes under
``build/``. CI runs ``.ci/run``, which installs its Debian and PyPI packages, stops if a tool it
calls is missing, and then runs ``make lint``, ``elab``, ``test``, ``formal``, ``coverage`` and
``mutants`` in that order, each with as many jobs as the machine has cores, with an empty
``HOME``. It prints the time of each target.

.. list-table:: Make targets
   :header-rows: 1

   * - target
     - what it runs
     - passes when
   * - ``lint``
     - Verilator ``--lint-only -Wall`` with ``dv/lint/verilator.vlt``, then slang with
       ``-Werror``, on ``rtl/large.f`` (top ``cct_top_large``) and ``rtl/small.f`` (top
       ``cct_top_small``)
     - neither tool reports a warning
   * - ``elab``
     - Yosys ``read_slang`` on each whole build, then ``proc``, ``flatten`` and
       ``check -nolatches -assert``
     - there is no latch, logic loop, used net without a driver or net with two drivers
   * - ``test``
     - every unit testbench, and ``test-top`` when ``dv/tb/top.mk`` exists
     - every simulation exits 0 and prints ``TEST PASSED``
   * - ``test-unit-<unit>``
     - the testbench in ``dv/unit/<unit>``
     - as for ``test``
   * - ``format-check``
     - ``verible-verilog-format --verify`` on the SystemVerilog in ``rtl`` and ``dv``
     - no file would change (not part of CI)
   * - ``coverage``
     - the data files of the unit tests and the CI top-level cases, each test run again only if
       its data file is missing or older than its sources, then ``verilator_coverage`` and
       ``dv/coverage/report.py`` (see Coverage below)
     - lines and branches reach 90 % in total and every cover point is hit
   * - ``formal``
     - SymbiYosys on every ``.sby`` file in ``dv/formal``, as many side by side as make has jobs
       (see Formal below)
     - every proof ends in PASS
   * - ``synth-unit UNIT=<module>``
     - Yosys synthesis to the ASAP7 RVT slow-corner cells, then OpenSTA at ``PERIOD`` ps
       (default 2500)
     - every report section is present and the worst setup slack is not negative
   * - ``pnr-unit UNIT=<module>``
     - the stock OpenROAD flow for ASAP7 from ``syn/pnr/config.mk`` and
       ``syn/pnr/constraints.sdc``, then ``syn/pnr/report.tcl`` and ``syn/pnr/summary.py`` (see
       Layout below)
     - every net is routed, the router reports no DRC violation, there is no latch and no
       negative setup or hold slack at either corner (not part of CI)
   * - ``pnr``
     - ``pnr-unit`` on every unit in ``PNR_UNITS``, then one summary
     - as for ``pnr-unit``, on every unit, with every report section present

Lint waivers go into ``dv/lint/verilator.vlt`` or onto the line they waive, and each one gives
its reason.

Unit testbenches
~~~~~~~~~~~~~~~~

A unit testbench lives in ``dv/unit/<unit>`` and is listed in ``UNITS`` in the ``Makefile``.
``make test`` fails on a folder that is not listed. The folder holds ``files.f`` (paths from the
repository root) and ``tb_<unit>.sv``, and may hold ``gen.py``, which is run first as
``python3 dv/unit/<unit>/gen.py build/unit/<unit>/out``. The simulation is built in
``build/coverage/unit/<unit>`` with
``verilator --binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique
--unroll-count 1`` and the coverage counters (Coverage below), and run with ``+verilator+rand+reset+2
+verilator+seed+1 +outdir=build/unit/<unit>/out``. The log goes to ``build/unit/<unit>/run.log``.
Verilator warnings do not stop the build, so ``make lint`` is the warning check. The runs take
seconds, so the per-cycle C++ is compiled at ``-O0``, and at ``-O1`` (``TEST_OPT``) for the jet
and queue units (``UNIT_OPTIMIZED``), whose runs are longer, rather than at Verilator's ``-Os``. ``make unit-bin-<unit>`` builds
the same testbench without counters in ``build/unit/<unit>/obj`` for the mutants.

Procedural loops are left rolled (``--unroll-count 1``), which roughly halves the time of the
unit builds. We ran all eight unit tests both ways. Their logs are the same apart from the
run times, and their data files hold the same line, branch and cover points with the same points
hit, so the coverage report on these files is the same. Only the counts of a few line points
differ, because a loop that Verilator would fold to a constant now runs in every cycle.

.. list-table:: Unit tests with unrolled and rolled loops (two shared cores, ``taskset -c 6,7``)
   :header-rows: 1

   * - make target
     - unrolled
     - rolled
   * - ``make -j1 JOBS=2 test-unit-cluster test-unit-jet test-unit-sums test-unit-sort_out
       test-unit-front``
     - 537 s processor, 402 s wall
     - 286 s processor, 185 s wall
   * - ``make test-unit-sweep``, Verilator's front end (``cvt`` in its build log)
     - 140 s
     - 2 s
   * - ``make -j1 JOBS=2 test-units``
     - not run
     - 422 s processor, 281 s wall

A folder may also hold ``stop_cases.sh``, which runs the same binary again for cases that the
specification ends with an assertion, and passes only if the run stops on that assertion before
any check of the testbench fails. The sort and output unit has one such case (``+sums_missing``).
The sums of its fourth event never arrive, and the specification stops the simulation when sums
come later than T0+L-24. The run must stop on the design's assertion for that event after the
T0+L-24 bound and before T0+L, so no beat of the frame leaves. The frame content in that case is
not specified, and the case does not check it. With that assertion taken out of a copy of the
tree, the case fails at T0+L.

The top-level tests are added by ``dv/tb/top.mk``, which defines ``test-top``.

Unit synthesis
~~~~~~~~~~~~~~

``synth-unit`` reads ``cct_pkg``, the RAM and reset wrappers and ``rtl/<module>*.sv``, with the
module as top and its parameters at their defaults. ``SYNTH_FILES`` adds files (for a wrapper
with other parameters) and ``SYNTH_PARAMS`` overrides top-level parameters (for example
``SYNTH_PARAMS="Depth=64"``). ABC maps to the SIMPLE, INVBUF, AO and OA libraries and buffers
high-fanout nets for a ``BUFx2`` driver and a 3.898 fF load. The clock is on ``clk_i``, every other input except
``rst_ni`` has zero input delay and every output zero output delay, and paths from ``rst_ni`` are
not timed. RAM wrappers are synthesized as flops, so the area of a unit with large memories is
overstated. The reports are in ``build/synth/<module>``.

Layout
~~~~~~

``make pnr-unit UNIT=<module>`` takes one unit through the stock OpenROAD flow for ASAP7 in
``$FLOW_HOME`` (synthesis, floorplan, placement, clock tree, global and detailed routing, and
extraction), and ``make pnr`` does so for every unit in ``PNR_UNITS``, one at a time, and prints
one summary. Every unit uses the same ``syn/pnr/config.mk`` and ``syn/pnr/constraints.sdc``. The
flow reads the RTL through slang with ``CCT_RAM_MACROS`` defined, so the RAM wrappers map onto
the platform's ``fakeregfile`` macros. A unit is built in the small build's
configuration unless ``PNR_PARAMS_<unit>`` in the ``Makefile`` overrides it. ``cct_jet``,
``cct_split``, ``cct_pileup``, ``cct_calib`` and ``cct_csr_spy`` are built at a reduced eta and
lane count, and ``cct_sweep`` is built as pass 2 of the schedule. ``cct_props`` is laid out as its
four parts and ``cct_sort_out`` at 16 clusters beside its sorting network and output FIFO.
``cct_props_far``, ``cct_props_final``, ``cct_sort_out`` and ``cct_sort_out_bitonic`` go at a
reduced label, lane, cluster or input count of their own parameters, whose defaults are those of
the product.

The SDC puts one 2.5 ns clock on ``clk_i``. Every other input and output has a maximum external
delay of 500 ps (20 % of the period) and a minimum of 125 ps, a ``BUFx2`` driver and a 3.898 fF
load. Synthesis and repair work at the slow corner (``WC``), and the fast corner (``BC``) is timed
as well. The core is sized for 40 % utilization with a placement density of 0.60. The macro
halo is 5 um beside the pins and 2 um above and below, so that the macros' clock buffers find
placement rows at the pins.

After the last stage, ``report.tcl`` reads the routed design with its extracted parasitics at both
corners and prints the cell, flop, latch and macro counts, the core area and utilization, the
number of unrouted nets, and the worst setup and hold path of every path group at each corner.
``summary.py`` adds the router's DRC count and the run time and peak memory of every flow stage.
It exits 1 on an open check and 2 when a report, a section or a stage log is missing or has a line
it cannot parse. ``PNR_CORES`` sets the flow's threads (all cores by default).
``PNR_TARGET=<stage>`` stops a run after an earlier stage (``grt``, say) and ``PNR_KEEP=1`` then
continues it, so that the memory of global routing can be checked before the detailed router
starts. The reports are in ``build/pnr/<module>``.

In this release the flow ran on two cores per unit, two units at a time, beside the simulations
of the jet, far-tower and queue work. ``cct_queue_readout`` and ``cct_seed`` were laid out and
pass. ``cct_sums`` now passes the flow's synthesis, because its trig table is generated as one
select per row with the rows OR-ed together and no longer infers a ROM. The other units were
still running or queued when the results were recorded. The results and the reason for every
unit are in the README.

Coverage
--------

``make coverage`` measures line and branch coverage of the RTL under the CI tests and checks the
test plan's cover points. The unit tests and the CI top-level cases of ``make test`` already run
on instrumented builds under ``build/coverage``, with assertions on, and each run that passes
leaves its own data file in ``build/coverage/data/seed<seed>``. A run that fails leaves none, and
neither does a known-issue case, which is left out of the merge. ``make coverage`` reuses these
files and runs a test again only where its file is missing or older than the RTL, the testbench or
the ``Makefile``. The top-level cases are taken as a set. Their stamp ``top.passed`` is written
only after every CI case has passed, and they all run again if the stamp is missing or older than
the builds, the model or a case file. So after ``make test`` the target only merges and reports,
and on a clean checkout it builds and runs every test itself. When ``test`` and ``coverage`` are
goals of the same ``make`` call, coverage waits for the runs of ``test`` instead of starting its
own. The files are merged with ``verilator_coverage -write``, annotated sources go to
``build/coverage/annotated``, and ``dv/coverage/report.py`` prints the report.

We use Verilator's ``--coverage-line`` and ``--coverage-user``. Toggle coverage is off. The
instrumented builds compile the per-cycle code at ``-O1`` (``TEST_OPT``), which for the small
top-level build took about 30 % less time than Verilator's ``-Os`` and ran no slower.

* A line point is a block of statements. Every arm of an ``if``, ``else``, ``case`` item and
  ``default`` is a point of its own, so the line figure also counts the arms of every decision.
* A branch point is one side of a conditional operator (``?:``), as Verilator counts it.
* A cover point is a ``cover property``. It is hit when its expression holds at a clock edge
  outside reset.

A source point counts as hit when any instance hit it in any test, so one module used by several
units or by both builds is counted once. Only files in ``rtl/`` are counted. The testbench, the
model and the unit benches are not RTL and are left out.

The target fails if lines or branches are below 90 % in total, if a cover point in the RTL was
never hit or is missing from the data, if an instantiated file with ``always`` blocks has no
points, or if a build, a run or a data file is missing or cannot be parsed. Files with only
instances and assignments have no points and are listed as such, and a file that no other file
instantiates is listed as outside both builds. The report lists every RTL file
with its line and branch figures, then the totals, the exclusions with the number of points each
one removed, and the cover points with their hit counts. ``build/coverage/uncovered.txt`` lists
the lines of every point that was not hit.

Exclusions
~~~~~~~~~~

Exclusions are kept in ``dv/coverage/exclusions.txt``, one per line, with the kind, the files,
a pattern and the reason, separated by tabs. A ``block`` exclusion removes the lines from a
matching directive to its ``endif`` and a ``line`` exclusion removes the matching lines. An
exclusion that removes no point fails the target, so a stale entry cannot hide in the list.

.. list-table::
   :header-rows: 1

   * - exclusion
     - reason
   * - ```ifndef SYNTHESIS`` blocks in ``rtl/*.sv``
     - assertion and cover code, which is checked in simulation and never synthesized
   * - ``crc_state_taps`` and ``crc_data_taps`` in ``cct_ingest_lane.sv``
     - called only to set the local parameters ``StateTaps`` and ``DataTaps``, so they run at
       elaboration
   * - ``recip_values`` in ``cct_pileup.sv``
     - called only to set the constant table ``Recip`` (the lookup stays counted)
   * - ``layer_level`` and ``layer_span`` in ``cct_sort_out_bitonic.sv``
     - called only to set the local parameters of each generated layer
   * - ``ring_position``, ``read_lag``, ``read_start`` and ``overwrite_margin`` in
       ``cct_sweep.sv``
     - called only to set ``ReadStart`` and for the schedule check at elaboration. ``ring_step``
       stays counted, because the readback calls it every cycle

The four function exclusions are ``line`` patterns that match the header, loop and condition
lines of those functions and nothing else in their files. Verilator gives these lines points
although no simulation ever runs them.

Cover points
~~~~~~~~~~~~

The cover points sit in the assertion sections of ``cct_seed`` and ``cct_top`` and change no
logic.

.. list-table::
   :header-rows: 1

   * - cover point
     - corner case
     - holds when
   * - ``cover_seam_cluster`` (``cct_top``)
     - a cluster wrapping the phi seam
     - a label of the queue readout in row 71 is also found in an adjacent tower of row 0
   * - ``cover_plateau_seed`` (``cct_seed``)
     - equal-ET plateaus
     - a seed is found whose ET equals one of the neighbours that the tie rule compares with
       greater-or-equal
   * - ``cover_budget_exhausted`` (``cct_top``)
     - a serpentine mask that exhausts the budget
     - the queue reports an unconverged event
   * - ``cover_seed_overflow`` (``cct_top``)
     - more than 64 seeds
     - the seed finder reports the seed overflow flag
   * - ``cover_saturated_tower`` (``cct_top``)
     - saturated towers
     - a calibrated row carries a saturated tower
   * - ``cover_lane_failure`` (``cct_top``)
     - a lane failure
     - the ingest reports a failed lane for an event
   * - ``cover_frame_dropped`` (``cct_top``)
     - a dropped output frame
     - the output reports a frame dropped for want of room
   * - ``cover_spy_backpressure`` (``cct_top``)
     - a spy readout under backpressure
     - ``spy_tvalid_o`` is high while ``spy_tready_i`` is low
   * - ``cover_commit_at_boundary`` (``cct_top``)
     - a commit applied at an event boundary
     - a pending commit is applied at T0

Results
~~~~~~~

We ran ``make coverage`` with seed 1 inside ``.ci/run`` on eight cores. All eight unit
testbenches and the 48 CI top-level cases of that time passed on the instrumented builds, and
every cover point was hit. The ``.ci/run`` on the final RTL with 127 CI cases gave 98.8 % of
lines (737 of 746 points) and 98.7 % of branches (995 of 1,008), with every cover point hit. The
table below is from the earlier run, made before the last RTL changes of this release. A point
is Verilator's, so a line figure counts blocks and decision arms rather than source lines.

.. list-table::
   :header-rows: 1

   * - measure
     - requirement
     - measured
   * - lines
     - 90 %
     - 98.9 % (794 of 803 points)
   * - branches
     - 90 %
     - 98.7 % (993 of 1,006 points)
   * - cover points
     - every one hit
     - 9 of 9 hit
   * - excluded
     - a reason for each
     - 240 points in ```ifndef SYNTHESIS`` blocks and 28 points in functions that run only at
       elaboration

.. list-table:: Cover point hits
   :header-rows: 1

   * - cover point
     - hits
   * - ``cover_seam_cluster``
     - 1,596
   * - ``cover_plateau_seed``
     - 876
   * - ``cover_budget_exhausted``
     - 81
   * - ``cover_seed_overflow``
     - 113
   * - ``cover_saturated_tower``
     - 1,046
   * - ``cover_lane_failure``
     - 378
   * - ``cover_frame_dropped``
     - 8
   * - ``cover_spy_backpressure``
     - 2,233
   * - ``cover_commit_at_boundary``
     - 94

Every file reaches 100 % of its lines except ``cct_csr_spy_regs.sv`` (86.2 %). Its misses are the
arms of ``setting_word``. The function is entered 323 times and every index 0 to 6 is written
through ``setting_write``, but Verilator counts none of its arms, which all end in ``return``.
The ``default`` arms of both functions (indices above 6) are not reached. The function runs in
the hardware, so it is not excluded.

The 13 missed branch points are bounds guards at the eta edges inside functions that the logic
calls every cycle (``cct_jet``, ``cct_jet_peak``, ``cct_jet_window``, ``cct_props_gather``,
``cct_seed``), a width test in ``cct_div`` and a tree guard in ``cct_sums`` that are constant for
the built sizes, and the side of ``sums_present`` in ``cct_sort_out`` that releases a frame
without the sums of its event. Only the sort and output stop case reaches that side, and
``make coverage`` does not run it, because Verilator aborts at the assertion and writes no
coverage data. None of them is excluded.

Splitting the generated code matters for the instrumented top-level builds. Without it, one file
of the large build compiled for over 20 minutes on its own.

Mutants
-------

The table ``dv/mutants/mutants.tsv`` lists deliberate test bugs. Each row is a one-line fault in a
unit's RTL, with the old and new text and the test that must catch it. ``dv/mutants/draw.sh``
drew 30 lines once with ``shuf`` over the units' RTL outside the assertion sections, 15 of them
on lines that name control state, and took each fault from a fixed list of operators. A later
draw added 30 rows for the jet finder and the sums (rows 31 to 60). A third draw (``FILL=1``, seed
``corundumite-fill``) added one row on each unit file that had none, 18 rows in all (rows 61 to
78), 9 of them on control lines. The generated trig table had no line that an operator applies
to when these draws were made, and the top level, package, RAM wrappers and reset synchronizer belong to no unit. Each draw
was committed before any of its rows ran. Rows 79 to 84 were drawn later on the lines of the jet
peak key (``SINCE`` and ``PER_CLASS=4``), and rows 85 to 90 on the lines of the far-tower label
slots and the cluster schedule. A row on a file without a testbench of its own names
the unit testbench that instantiates it (``test-unit-front`` for calibration, pile-up and the
register and spy files, ``test-unit-cluster`` for the splitter, the delay line and the divider).

``make mutants`` (``dv/mutants/run.sh``) first checks that the unit tests pass on the unchanged
tree, taking the log of ``make test`` where it is newer than the sources, then applies every row
to a copy of the tree, never to the product, builds only the unit testbench named in the row
(through ccache, at ``-O0``) and runs it until its first failed check.
A failed check, an assertion or the testbench's cycle watchdog counts as a kill.
A build error, an elaboration error or a wall-clock time-out does not, and the target fails on it.
Only Verilator's own settle message (``DIDNOTCONVERGE``) marks a run that stopped before any
check. It prints one line per row and fails on any survivor without a waiver. It runs in CI.

The copies are built differently from ``make test``, so before any copy of a unit counts, the
runner builds the unchanged tree the same way and runs that testbench (the warm-up). If it does
not build or does not pass, every row of the unit is reported as not run and the target fails.
We checked this once by hand with ``MUTANT_TIMEOUT=1 make mutants IDS="45"``. The warm-up of the
sums unit then timed out, and row 45, whose copy was caught within the second, was reported as
not run. The warm-up also fills the compiler cache. The copy's model is compiled in eight groups of files,
and a fault that leaves the generated headers as they were recompiles only the groups that hold
the changed line. Most faults on a loop bound, a local parameter or a width change the root
header and renumber the functions and temporaries of every generated file, so these copies are
compiled in full whatever the grouping.

Leaving the loops rolled in the copies cuts the generated C++ of the cluster testbench from 51 MB
to 29 MB and its build from 154 s to 91 s of processor time (``make unit-bin-cluster JOBS=1
UNIT_OPT=-O0`` on an unchanged copy of the tree, as the runner calls it, one build each on a
shared machine). The test of that build passes with the same log. We measured the change on 15 rows of five units
(``make mutants IDS="85 24 72 12 31 46 60 84 48 45 64 6 63 62 70"`` with ``JOBS=2``, pinned
with ``taskset -c 6,7`` to two cores of a shared machine, compiler cache empty at the start):

.. list-table:: Mutant subset, before and after the rolled loops
   :header-rows: 1

   * - build of the copies
     - processor time
     - wall time
     - rows caught
   * - loops unrolled, warm-up builds only
     - 1,056 s
     - 698 s
     - 15 of 15
   * - loops rolled, warm-up builds and runs
     - 677 s
     - 383 s
     - 15 of 15

Every row was caught by the test named in its row in both runs. In the first run a cluster copy
took 185 to 210 s when compiled in full and 55 s when its groups came from the cache, and in the
second 94 to 98 s and 25 s. A whole ``make mutants`` run with the rolled loops, on the same two
cores, took 3,011 s of processor time and 1,568 s of wall time, and gave 80 rows caught, each by
the test of its row, 2 proved equivalent, 2 waived and no survivor. All eight warm-ups passed.

A row whose test is ``eqy`` is closed by equivalence proofs instead of a test. Its configurations
in ``dv/mutants/eqy`` read the tree as gold and the faulted copy as gate with hierarchy kept, and
every one must end in PASS. A proof that fails, ends undecided or cannot run makes the row a
survivor, never a kill. Each proof runs on one solver process with a limit of 300 s
(``MUTANT_EQY_TIMEOUT``) and a 2 GB address-space cap (``MUTANT_EQY_MEMORY``, in KiB), so that two
rows proved side by side fit a two-core CI machine. Two rows are closed this way, each proved in
both builds:

* Row 69 widens the FIFO drop test of the queue engine to equality when a pop leaves in the same
  cycle. In that case the write count it falls back to equals the number of pushes, so nothing
  changes. The proof takes the whole ``cct_queue_engine`` with its unchanged FIFO and staging
  submodules as black boxes. The mutated net ``fifo_drop`` itself is left unmatched, and its only
  reader, the write count, is compared.
* Row 74 changes how ``cct_div`` sizes its numerator's upper part when the numerator is exactly
  as wide as the quotient, which no instance is. The proof elaborates the cluster unit and
  compares one divider of each kind (the splitter's and the eta, phi and shape dividers of the
  properties). The copies of one kind in a generate loop share their parameters.

As a check of these set-ups, we applied a change that does alter behaviour at the same place to
a copy of the tree (the fallback write count of row 69 with the pop subtracted instead of added,
and the divider's trial compare made strict). The ``69-small`` and ``74-small-split`` proofs then
ended in FAIL. This was run once by hand and is not part of the target.

Run by hand one after another, the two proofs of row 69 took 42 s each with a peak of 0.1 GB, and
the eight of row 74 took 15 to 44 s each (224 s in all) with a peak of 0.7 GB, measured as the
summed resident memory of the eqy process tree.

``make mutants-relocate`` (``dv/mutants/relocate.py``) moves a row whose unchanged text now
stands on another line and takes out a row whose text is gone, recording both in the table's
history note. After the rework of the sweeps, the queue and the properties, 18 rows moved and
eight left the table (rows 1, 2, 5, 18, 19, 22, 23 and 25). Two rows are waived: row 4 as
equivalent, and row 26, whose fault leaves a combinational sum unassigned so that Verilator cannot
settle the model before any check runs and ``make elab`` rejects the latch. Both reasons are in
the table.

In the last ``.ci/run``, on four cores on the final RTL before the loops were left rolled, the 84
rows gave 80 caught, 2 proved equivalent, 2 waived and no survivor. The 4 rows of the ingest unit (7, 10, 20
and 29) were counted as caught there by the lane check's summary line, which named its count of
mismatches even when it was zero and so matched the runner's pattern of a failed check. The line
now names the count as errors, and those 4 rows were run again on their own
(``IDS="7 10 20 29" make mutants``), all 4 caught by a failed check. Mutant rows 91 and 92 put the two far-slot faults of design
review row 37 into the far stage. The run before the last (``make mutants`` with ``JOBS=2`` on two cores of a shared machine) gave 66 caught of
the 70 rows of that time. It took 15 minutes, including a rerun of the sort and output unit test,
and the proofs of rows 69 and 74 took 207 s and 308 s in that run.

Formal
------

``make formal`` runs every proof in ``dv/formal`` with SymbiYosys and prints each result with its
depth. Each proof is a make target of its own (``formal-<proof>``), so that ``make -j2 formal``
runs two proofs side by side, the longest first. The time limits are wall-clock limits, so a
proof run beside another on a loaded machine comes closer to its limit. The target fails if a proof fails, is undecided, times out (240 s per proof, 600 s for
``queue_copies_large``) or does not build. Yosys reads the RTL through ``read_slang`` with
``SYNTHESIS`` defined, so the units' concurrent assertions are left out there. Each proof has a
harness module that drives the unit, states its environment as assumptions and checks the
properties as immediate assertions over registers of its own, such as a window cycle or the age
of every T0 pulse. The properties are also written as concurrent SVA in the assertion section of
the unit (see the table of assertions below), and these run in Verilator in the unit and
top-level tests.

All proofs are unbounded. Each closes by k-induction at the depth given below. Helper
invariants that tie the harness's registers to the unit's state are asserted as well, so they are
proved along with the properties.

One ``make formal`` run on two cores (``taskset -c 4,5``) took 328 s for all eighteen proofs.
``queue_copies_large`` took 129 s of it and peaked at 1.1 GB for Yosys and the two solvers
together. Every other proof took at most 50 s and 0.5 GB, and the eleven order proofs took 78 s
together.

.. list-table:: Results of one run
   :header-rows: 1

   * - proof
     - result
     - time
   * - ``calib``, ``ingest``, ``pileup``, ``seed``, ``split_delay``, ``sweep_pass1`` to
       ``sweep_pass4``
     - PASS
     - 1 s to 4 s each
   * - ``jet``
     - PASS
     - 29 s
   * - ``sums``
     - PASS
     - 35 s
   * - ``queue_engine``, ``queue_engine_small``, ``queue_engine_large``
     - PASS
     - 3 s, 5 s, 14 s
   * - ``queue_copies``, ``queue_copies_small``, ``queue_copies_large``
     - PASS
     - 19 s, 50 s, 129 s
   * - ``sort_out``
     - PASS
     - 15 s

Event order
~~~~~~~~~~~

Every unit that carries the event tag or the event number has an order proof. The harnesses
share two modules:

* ``cct_row_source`` drives the unit's input stream. The cycle in which an event starts is free,
  first rows are at least one slot (90 cycles) apart, and the rows of an event follow in
  consecutive cycles with ``first`` and ``last`` on the right rows. Tower, label and tag values
  are free inputs.
* ``cct_order_ref`` keeps every event in flight with its age and the tag it entered with, and
  gives the stream the unit must produce: the first output row at a fixed offset from the first
  input row, then the rest of the event's rows in consecutive cycles.

Each proof asserts that the unit's valid bit equals the expected one in every cycle and that
``first``, ``last`` and the tag are the expected ones on every valid row, as the table says. An
event lost, duplicated, reordered, delayed or given another event's tag breaks one of these.

The properties read only the valid, ``first`` and ``last`` bits and the tag, so Yosys removes the
frame buffers, tables and data paths from the model, and the proofs hold for any tower and label
data. Offsets are the ones of the block's schedule in the architecture notes. The tag is
compared whole, not only its event number.

.. list-table:: Order proofs
   :header-rows: 1

   * - proof
     - unit and size
     - properties
     - depth, engine
   * - ``ingest``
     - ``cct_ingest`` with one lane (eta 4), lanes, lane enables, resync, settings and commits free
     - T0 pulses at least one slot apart, the event number of every T0 equal to the number of
       T0s since reset, and the 72 aligned rows of every T0 once, from T0+17, with the T0's tag
       on the first row
     - 5, smtbmc with Yices
   * - ``calib``
     - ``cct_calib`` at eta 4, towers, tags and table writes free
     - every row three cycles after it entered, with the event's tag on every row
     - 5, smtbmc with Yices
   * - ``pileup``
     - ``cct_pileup`` at eta 4, towers, tags and lane-failure reports free
     - the 88-row replay of every event once, its first row 77 cycles after the event's first
       calibrated row, with the event's tag on every replay row
     - 5, smtbmc with Yices
   * - ``seed``
     - ``cct_seed`` at eta 4, replay towers and tags free
     - the 72 label rows and the 72 delay-line rows of every event once, from 11 cycles after
       the first replay row, with the event's tag on every label row
     - 5, smtbmc with Yices
   * - ``sweep_pass1`` to ``sweep_pass4``
     - ``cct_sweep`` at eta 4 with the parameters of each pass, labels, seam rows and tags free
     - the 72 rows of every event once, the first row 44, 41, 41 and 3 cycles after the first
       input row, with the event's tag on the first row
     - 5, smtbmc with Yices
   * - ``split_delay``
     - ``cct_split_delay`` at eta 4, labels, tags and delay-line rows free
     - the 80 readout rows one cycle after the final labels, one event pulse per event beside
       its first row with its tag, and events taking the two property banks in turn, bank 1
       first after reset
     - 5, smtbmc with Yices
   * - ``jet``
     - ``cct_jet`` at eta 4, replay towers, tags and the density free
     - one jet list per event, 102 cycles after its first replay row (15 after the last), with
       the event's tag
     - 20, smtbmc with Yices
   * - ``sums``
     - ``cct_sums`` at eta 4, replay towers and jets free, each event's jets given with its tag
       102 cycles after its first replay row as in the block
     - one result per event, in order, three cycles after its jets with their tag, HT joined
       with the missing ET of its own event number, and no HT left waiting for its missing ET
     - 26, smtbmc with Yices

The queue proof ``queue_copies`` below covers the order of the final labels. The sort and output
proof ``sort_out`` covers the release of every frame in T0 order with its event number.

What these proofs leave out:

* ``ingest`` proves the event timer and the aligned-row tag. The lock search, the deskew buffers
  and the CRC are in the model with free lane inputs, but no property depends on what they
  decide, so the proof says nothing about when the ingest locks or which lanes fail. The T0
  spacing holds whatever the lanes do.
* The cluster unit is proved on its delay line only (``split_delay``), which carries the tag and
  the bank parity into the properties. The properties (``cct_props``) finish an event after a
  number of cycles that depends on its data, and the bank that finalizes next is the one whose
  seeds and pools are done. This order is checked in simulation only: the assertion section of
  ``cct_props`` requires clusters once per event pulse, in the order of the pulses and with the
  pulse's tag, and no third event while two are in flight, and ``cct_props_final`` requires that
  two banks are never ready for finalize at once.
* ``sums`` holds for the block's schedule, in which the missing ET of an event is ready before
  its jets. The RTL also accepts jets that come first and then waits, as the sums unit test
  drives it. That path is checked in simulation only.
* Every order proof runs at eta 4. The offsets do not depend on eta except in ``sums``, where
  the row sum tree is one stage deeper at eta 16 and two at eta 40, so the missing ET is ready
  one or two cycles later and still before the jets. Eta 16 and 40 are not proved.

Queue and release
~~~~~~~~~~~~~~~~~

.. list-table:: Queue and release proofs
   :header-rows: 1

   * - proof
     - unit and size
     - properties
     - depth, engine
   * - ``queue_engine``, ``queue_engine_small``, ``queue_engine_large``
     - ``cct_queue_engine`` at eta 4 with a 32-entry FIFO, and at eta 16 and 40 with the
       256-entry FIFO of the two builds, candidate rows and frame words free
     - at most 80 pops per event, no pop after window cycle D-6 and none outside the window, no
       frame write after D-4, the window closes at D-1, and outside its window the engine holds
       nothing (FIFO, side buffer, staging, pop pipeline, pushes, pop count), so it is empty when
       its next event opens
     - 12, smtbmc with Yices
   * - ``queue_copies``, ``queue_copies_small``, ``queue_copies_large``
     - ``cct_queue`` at eta 4 with a 32-entry FIFO, and at eta 16 and 40 with the 256-entry
       FIFO of the two builds, label rows free, events at least one slot apart
     - events alternate engines and take the three frame copies in turn, no event takes a copy
       or an engine that an earlier event still holds, two busy engines never share a copy, each
       window closes at its cycle D-1, the readout reads only a closed copy that no pass-4 row
       writes, and the final labels leave at window cycle D in event order with their own event
       number
     - 4, smtbmc with Yices
   * - ``sort_out``
     - ``cct_sort_out`` of the small build (L = 630), clusters, flags and ready free, cluster
       beats cut away
     - every frame is released exactly at T0+L-1 in T0 order with its event number, is pushed
       whole when 40 beats are free and dropped whole otherwise, carries the marker and the
       dropped bit, ends with ``TLAST`` on beat 39, is never pushed into a full FIFO, and reaches
       the stream at T0+L when the FIFO is empty
     - 4, smtbmc with Bitwuzla

The queue proofs run at eta 4 with a 32-entry FIFO and at the sizes of both builds (eta 16 and
40, 256 entries). No property reads the FIFO contents, so Yosys removes them, and the
256-entry engine proofs take seconds like the small one. Most of the time of
``queue_copies_large`` goes to Yosys reading the eta-40 queue, so that proof has a time limit of
600 s. The cluster beats of the output frame are replaced by free values (a Yosys cut point on
the frame RAM's read data), because they do not steer the release. Yices did not finish the
sort and output induction within 10 minutes, while Bitwuzla closes it in about 15 s.

Every queue and release property has its concurrent SVA in the unit it is proved on. For the
order proofs the SVA check the first row of every event at the proof's offset with the event's
tag, beside the unit's own checks of consecutive rows and markers. They use registered history
(the age of the last marker row and the tag it came with) in place of long ``$past`` delays.
Two of them differ from their proof. The ingest's SVA require every T0's event number to be the
previous one plus one rather than the count since reset, because the wrap tests deposit a start
value before the first lock. The sums' SVA check order without the fixed offset (see the
table).

.. list-table:: Assertions run in simulation
   :header-rows: 1

   * - proof
     - assertion section
     - run by
   * - ``ingest``
     - ``cct_ingest``
     - ``make test-unit-ingest``, ``make test-top``
   * - ``calib``, ``pileup``
     - ``cct_calib``, ``cct_pileup``
     - ``make test-unit-front``, ``make test-top``
   * - ``seed``, ``sweep_pass1`` to ``sweep_pass4``
     - ``cct_seed``, ``cct_sweep``
     - ``make test-unit-sweep``, ``make test-top``
   * - ``split_delay``
     - ``cct_split_delay``
     - ``make test-unit-cluster``, ``make test-top``
   * - none (cluster order, simulation only)
     - ``cct_props``
     - ``make test-unit-cluster``, ``make test-top``
   * - ``jet``
     - ``cct_jet``
     - ``make test-unit-jet``, ``make test-top``
   * - ``sums``
     - ``cct_sums`` (order of the results against the order of the jets, without the fixed
       offset, because the unit test also drives jets that come before their missing ET)
     - ``make test-unit-sums``, ``make test-top``
   * - ``queue_engine``
     - ``cct_queue_engine``
     - ``make test-unit-queue``, ``make test-top``
   * - ``queue_copies``
     - ``cct_queue``
     - ``make test-unit-queue``, ``make test-top``
   * - ``sort_out``
     - ``cct_sort_out``
     - ``make test-unit-sort_out``, ``make test-top``
   * - event order
     - ``cct_top``
     - ``make test-top``

The assertion section of ``cct_top`` follows the first row of every event at eleven boundaries
(ingest to calibration, calibration to pile-up, the replay, the seed labels, the outputs of the
four sweeps, the final labels, the clusters and the T0 pulse to the sort and output unit) and
requires the event number to be the previous one plus one, with first rows at least one slot
apart. The clusters are checked for order only, because the properties finish an event after a
number of cycles that depends on its data (two events' clusters were once 89 cycles apart in the
high-occupancy run).

We ran ``make formal`` (all eighteen proofs pass), ``make lint`` and ``make elab``, which pass,
and with the new assertions the unit tests ``make test-unit-ingest``, ``make test-unit-front``,
``make test-unit-sweep``, ``make test-unit-cluster``, ``make test-unit-jet`` and
``make test-unit-sums``, which all pass. Of the top-level cases we ran small_links on the small
build (``dv/tb/run_top.sh test-top small_links``), which passes with all 40 frames exact, and
the 40 CI cases of that time inside ``make coverage`` (instrumented builds with assertions on),
which pass. ``make test-top`` as a whole was not run with the new assertions then, and the later
runs with 48 and 65 CI cases include them. The assertions sit inside
```ifndef SYNTHESIS``, and every touched file, preprocessed with ``SYNTHESIS`` defined, gives
the same text as before they were added, so the synthesized logic is unchanged.

Planted faults
~~~~~~~~~~~~~~

These are deliberate test bugs. Each was applied to a copy of the tree, never to the product,
and run against its proof and its simulation. We ran the eight order faults, and the first two
queue faults against ``queue_engine_large`` and ``queue_copies_large``, on the current RTL. The
other queue and release results are from the run that added those proofs and were not repeated.

.. list-table::
   :header-rows: 1

   * - unit
     - fault
     - proof
     - simulation
   * - ``cct_queue_engine``
     - the side buffer is not flushed when the window closes
     - ``queue_engine`` undecided (the induction fails on an empty FIFO and side buffer outside
       the window), and ``queue_engine_large`` undecided on the same assertion
     - ``make test-unit-queue`` stops on "queue engine holds work outside its window"
   * - ``cct_queue``
     - the copy counter wraps after copy 1
     - ``queue_copies`` undecided (the induction fails on the copy of the next event), and
       ``queue_copies_large`` undecided on the same assertion
     - ``make test-unit-queue`` stops on "event does not take the next frame copy and the other
       engine"
   * - ``cct_queue``
     - the readout takes the tag of the other engine
     - ``queue_copies`` undecided (the induction fails on the event number of the final
       labels)
     - ``make test-unit-queue`` stops on its own tag check. In ``make test-top`` (small_links)
       ``cct_sort_out`` stops on "clusters of event 0 not sorted by its release". The order
       check of ``cct_top`` does not fire, because every event then carries the number of the
       next one and the numbers stay consecutive.
   * - ``cct_sort_out``
     - the release is due one cycle early (T0+L-2)
     - ``sort_out`` fails with a counterexample at step 2
     - ``make test-top`` (small_links) stops on "frame release not at T0 + L - 1"
   * - ``cct_ingest``
     - the event number steps by two
     - ``ingest`` undecided (the induction fails on the event number against the T0 count)
     - ``make test-unit-ingest`` stops on "T0 with event number 2 after event 0". In an earlier
       run ``make test-top`` (small_links) stopped on the order check of the T0 pulse in
       ``cct_top`` ("stream 10: event 2 follows event 0")
   * - ``cct_calib``
     - the stage-2 tag register loads on the last row instead of the first
     - ``calib`` fails with a counterexample at step 4
     - ``make test-unit-front`` stops on "calibrated event 15255 leaves with another event's
       tag"
   * - ``cct_pileup``
     - the replay tag loads one cycle early, when the ring sums are done
     - ``pileup`` undecided (the induction fails on the replay tag)
     - ``make test-unit-front`` stops on "tag of event 2 changed inside the event"
   * - ``cct_seed``
     - the tag register loads on every replay row instead of the first
     - ``seed`` fails with a counterexample at step 3
     - ``make test-unit-sweep`` stops on "first label row of event 49108 carries another
       event's tag"
   * - ``cct_sweep``
     - the readback starts one cycle late
     - ``sweep_pass1`` undecided (the induction fails on the read schedule against the event's
       age)
     - ``make test-unit-sweep`` stops on "first pass row not 40 cycles after the event's first
       input row" (the classic reverse pass of the bench)
   * - ``cct_split_delay``
     - the bank parity is not toggled on the first readout row
     - ``split_delay`` fails with a counterexample at step 2
     - ``make test-unit-cluster`` stops on "event 0 takes the bank of the previous event"
   * - ``cct_jet``
     - the event context takes the tag input of its own cycle instead of the registered tag
     - ``jet`` undecided (the induction fails on the context tag)
     - ``make test-unit-jet`` stops on its comparison with the reference ("event 0
       (seam_centres_68) failed with 3 mismatches") before any assertion fires
   * - ``cct_sums``
     - the missing ET is stored in the slot of the next event number
     - ``sums`` undecided (the induction fails on the held missing ET after 7 minutes, so
       ``make formal`` ends it at 240 s as a time-out)
     - ``make test-unit-sums`` stops on "missing ET of event 11384 found in place of 65526"

A proof that is undecided fails ``make formal`` like a failed one. The base cases (depth 4 to 26)
are too short to reach most of these faults from reset, so only the induction step finds them.
A first fault tried on ``cct_sums``, HT taking its slot from the stage before, is equivalent at
the block's schedule (no other jets arrive in between), and ``sums`` passed with it.

Not proved
~~~~~~~~~~

* Labels, candidates and pushes of the queue are not proved against the specification's
  cycle-by-cycle rules. The unit test compares them with the reference model.
* The output FIFO is proved to take whole frames and to keep its count, but the order of the
  beats through its RAM is not proved. Simulation checks every beat against the model.
* The finalize order of ``cct_props`` and the waiting path of ``cct_sums`` are checked in
  simulation only, and the ingest's lock search is not proved (see Event order above).
* The proofs cover one reset at the start. Reset under traffic is left to simulation.
* Sizes other than the ones in the tables are not proved.

Gate level
----------

``make gate`` runs synthesized netlists with the ASAP7 cell models, for the two gate-level checks
of a release: a netlist started from X must leave reset with every control output known, and the
small-build netlist must pass one top-level case. The cell models are the RVT Verilog files and
``empty.v`` in ``$FLOW_HOME/platforms/asap7/verilog/stdcell``, read where they lie, except that
the Verilator runs replace the sequential file with our own flop models (below). The models have
zero delays, so these runs check function and reset, not timing.

.. list-table:: Netlists of the gate-level runs
   :header-rows: 1

   * - netlist
     - made by
     - contents
   * - one unit, ``build/synth/<module>/netlist.v``
     - ``make synth-unit``
     - the unit with its default (large-build) parameters, RAMs as flops
   * - one kept unit of the small build, ``build/synth/small_parts/<name>/netlist.v``
     - ``syn/synth_instance.sh``, on demand
     - the instance as placed in ``cct_top_small``, with its parameters, types and
       ``fakeregfile`` macros, and the kept units below it
   * - the whole small build, ``build/synth/small/netlist.v`` (``GATE_NETLIST``)
     - ``make synth-small`` or ``make synth``
     - ``cct_top_small`` with every kept unit as its own module

``syn/synth_instance.sh`` reads the whole small build with ``read_slang --keep-hierarchy``, as
``make synth`` does, keeps the one instance (``GATE_PART_<name>`` in the Makefile gives its module
and path) and maps it with the same commands. A kept unit is mapped on its own in the whole-design
run as well, so these netlists come from the same elaboration and mapping as the modules of the
whole netlist, but they have not been compared with them. Most take 2 to 12 minutes and under
1.2 GB on a loaded machine. The largest, ``cct_props`` (449,142 cells), took 15 minutes and
2.1 GB, against about 40 minutes and 6 GB for the whole build. Timing is not run on them.

.. list-table:: Gate-level targets
   :header-rows: 1

   * - target
     - netlist
     - what runs
   * - ``gate-flops``
     - none
     - shift chains of the flop cells on the platform's models in Icarus and on ours in Verilator
   * - ``gate-self``
     - ``synth-unit`` netlist of ``cct_ingest``
     - the reset check with reset withheld, which must see X
   * - ``gate-units``
     - ``synth-unit`` netlists of the units in ``GATE_UNITS``
     - the reset check of each
   * - ``gate-small-units``
     - every kept unit of the small build, synthesized alone (``GATE_PARTS``)
     - the reset check of each, and of the kept units inside ``cct_queue``
   * - ``gate-top-units``
     - the same netlists, for the units in ``GATE_TOP_PARTS``
     - ``gate-top-unit`` for each
   * - ``gate-top-unit``
     - one of them (``GATE_UNIT``, default ``sums``) inside the RTL top
     - ``small_registers`` (``GATE_CASE``) through ``dv/tb/run_top.sh`` in Verilator
   * - ``gate-small``
     - the whole small build
     - the reset check, for 700 cycles
   * - ``gate-top``
     - the whole small build, each kept unit verilated on its own
     - ``small_registers`` as for ``gate-top-unit``

``make gate`` runs every target but ``gate-top-unit`` on its own, each one even after an earlier
one failed, and fails if any of them fails. The whole-netlist parts stay in ``make gate``,
because the release check is on the whole netlist and the unit runs do not replace it. They
never start the synthesis themselves. When ``build/synth/small/netlist.v`` is missing or older
than any RTL file, ``gate-small`` and ``gate-top`` fail with a message that names
``make synth-small``, and so does ``make gate``. Both run under a limit of ``GATE_MEM_GB`` (20) GB
of address space for each process, so a run too large for the machine stops on its own. The
netlists are read as the flow writes them. The other targets stay
under 2 GB, except the reset checks of the largest unit netlists and the Verilator builds of
``gate-top-unit`` (see Runs below).

Macro models
~~~~~~~~~~~~

The small build holds 103 ``fakeregfile`` macros. The platform's Verilog for them does not
compile in Icarus (an ``end`` without its ``begin`` in the read block), and it would OR the write
data into the old word, so we use our own model, ``dv/gate/gate_regfile.v``, with one wrapper
per macro size taken from the pin list of the Liberty file.

.. list-table:: Register file model
   :header-rows: 1

   * - event
     - behaviour
   * - rising ``wclk`` with ``wen_in`` high
     - the bits of ``wdata_in`` under ``wmask_in`` are written to word ``waddr_in``
   * - rising ``rclk`` with ``ren_in`` high
     - ``rdata_out`` takes word ``raddr_in``, the old contents if that word is being written
   * - rising ``rclk`` with ``ren_in`` low
     - ``rdata_out`` holds
   * - start
     - every word and ``rdata_out`` are X
   * - X on ``wen_in`` or ``waddr_in``
     - every word becomes X
   * - X on ``ren_in`` or ``raddr_in``
     - ``rdata_out`` becomes X

The Liberty files give no function, so the read behaviour is taken from the behavioural array of
``cct_ram_1r1w``, which the RAM wrapper's macro tiling relies on (it keeps the read row in a flop
that only a read enable loads). A real macro must hold its read data in the same way.

Flop models in Verilator
~~~~~~~~~~~~~~~~~~~~~~~~

The platform's flop cells are sequential UDPs fed through the delayed nets of ``$setuphold``.
Verilator 5.052 builds them without a warning, but a flop can then take the output that another
flop has just produced on the same clock edge, so a pipeline loses stages. We found this when
the ``cct_sums`` netlist inside the RTL top failed ``small_registers`` ("jets or sums of event 0
missing at its release"). Built by hand with both ``cct_sums`` netlists in place of the RTL, the
unit testbench ``tb_sums`` failed the same way ("event 0: no sums"), and with plain flop models
it passed on both, so the netlists were right and the simulation was not.

``dv/gate/gate_flops.v`` holds one model per flop cell of the library (``DFFHQN``, ``DFFHQ``,
``DFFLQN`` and ``DFFLQ`` in every drive, and ``DFFASRHQNx1`` with asynchronous set and reset,
set winning), written as edge-triggered ``always`` blocks without initial values. The Verilator
runs read it in place of the platform's sequential file. Latches, scan flops and clock gates have
no model, so a netlist that used one would fail to build. ``gate-flops`` runs
``dv/gate/gate_flops_tb.v``, a five-stage chain through ``DFFHQx4``, ``DFFHQNx1`` and
``DFFASRHQNx1`` with a falling-edge stage, asynchronous reset and set, and a checked value in
every cycle. It must pass in Icarus on the platform's models and in Verilator on ours. Built in
Verilator on the platform's models instead, it fails in 5 of its 6 checked cycles, the first
with the new input already in two stages. The Icarus reset checks keep the platform's models.

Reset from X
~~~~~~~~~~~~

``dv/gate/reset_check.py`` reads the port list of the netlist module, writes the DUT instance,
one register per input and the checks into an include for ``dv/gate/gate_reset_tb.v``, and runs
it in Icarus (``iverilog -g2005``). Every flop and every macro word starts at X, the initial value
of the cell models. ``rst_n`` falls 0.5 ns after the start, before the first edge, stays low for
8 rising edges and is released at a falling edge. Every input is held at 0 except the ready
inputs that ``dv/gate/units.txt`` lists as held high. The clock period is 2.5 ns.

From the first rising edge after the release, the control outputs named in ``dv/gate/units.txt``
are sampled at every falling edge for ``GATE_CYCLES`` cycles (200 for units, 700 for the whole
build, past L). A single X or Z bit fails the check, and the first cycle of each output that
showed one is printed. The list holds the valid, ready, last and AXI handshake and response
outputs, the units' flags and status outputs, and write enables and read addresses where a unit
drives a RAM. An output written as ``name@valid`` is a payload checked only while its valid is 1.
We use this for the flag reports of the units, for ``cluster_count_o``, ``jet_count_o`` and
``event_parity_o``, because they carry fields of an event tag that has no reset. With ``flag_o``
checked in every cycle instead, the ``synth-unit`` netlist of ``cct_seed`` shows X in the three
slot bits from the first cycle after reset, while ``flag_valid_o`` is 0. The ``TLAST`` outputs
and the AXI-Lite responses are checked in every cycle, which is stricter than the protocols ask.
``cct_queue_frame`` has data outputs only and is listed with none.

``gate-self`` shows that the check can fail. It runs the ``cct_ingest`` netlist with reset
withheld and checks from the first edge, and passes only if X is seen.

``gate-small-units`` checks each kept unit of the small build in its own netlist with the macro
models. The ``cct_queue`` netlist holds its engines, frame and readout as kept modules, and each
of them is checked too. Each unit's inputs are held idle, so this is weaker than the whole
netlist, where a unit's inputs come from its neighbours after reset.

Top-level case on the netlist
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``gate-top`` builds ``tb_top`` with ``-DCCT_SMALL -DCCT_GATE`` from ``cct_pkg`` (for the build's
sizes), the whole netlist, the cell, flop and macro models and the testbench files, with the flags
of the RTL build. The netlist's top is ``cct_top_small`` with every port flattened to a vector of
the same width, so the testbench connects to it unchanged. ``CCT_GATE`` turns a counter deposit
(``D`` record) into a test failure, because the netlist has no registers by those names. The RTL
builds do not define it. The case is ``small_registers`` (``GATE_CASE``): 8 events, 41 register
writes and 1,719 cycles, with no deposits. ``dv/tb/run_top.sh`` expands it with the model, and the
scoreboard, the AXI-Lite master and the spy sink check it exactly as on the RTL.

The gate builds run Verilator without ``--build`` and compile its C++ in a second step, with
``make`` on the generated makefile and ``JOBS`` compile jobs. Built in one step, the front end
stays resident through the compile and holds its peak while the compilers run. For ``cct_jet``
inside the RTL top that was 2.7 GB beside three compilers, 5.8 GB in all. ``build.time`` in the
build folder gives the time and peak of each step.

``gate-top-unit`` puts one kept unit's netlist into the RTL top instead. ``dv/gate/unit_shim.py``
writes a stand-in module with the unit's RTL header, so the top instantiates it with its own
parameters, and the stand-in connects every port by name to the netlist module. The testbench,
case and checks are those of ``gate-top``. The sweeps are left out, because the four passes are
one module type with different parameters and the stand-in would give all four the netlist of
one pass. Their netlists are covered by the reset check only.

Hierarchical verilation
~~~~~~~~~~~~~~~~~~~~~~~

``gate-top`` and ``gate-top-unit`` verilate hierarchically (``GATE_HIER=1``, the default).
``dv/gate/hier.vlt`` marks every kept unit of a netlist as a hierarchical block, so Verilator
builds each kept unit into a library in a process of its own, and builds the top against small
wrappers of them. The engines, frame and readout inside ``cct_queue`` are blocks of their own. A
block cannot be reached by a hierarchical name, and under ``CCT_GATE`` the testbench uses none.
``GATE_HIER=0`` builds the design in one process.

.. list-table:: Steps of a hierarchical gate build, one line each in ``build.time``
   :header-rows: 1

   * - step
     - what it reads
     - processes
   * - Verilator plan
     - the whole design, to find the blocks
     - one
   * - Verilator blocks and top
     - each block with the modules of its own unit, then the top with the blocks as wrappers
     - ``GATE_BLOCK_JOBS`` (1) blocks side by side, then the top
   * - C++ compile
     - the C++ of the blocks and of the top
     - ``JOBS`` compile jobs

The kept units have escaped module names (``\cct_sums$cct_top_small.u_top.u_sums``). Verilator
5.052 builds a block of such a name, but the top then flattens the same netlist in place of the
block's wrapper, so the build costs more than a flat one. We found this in the generated top,
which held the netlist's own nets, and in a small test design, whose top used the wrapper once
the module had a plain name. Verilator therefore reads a folder (``build/gate/tb/netlist`` or
``build/gate/mixed/<name>/netlist``) that holds a copy of every netlist module under a plain name,
made from the escaped one by replacing each character other than a letter, digit or underscore
with an underscore (``cct_sums_cct_top_small_u_top_u_sums``). Only the names of the netlist's own
modules change, and the build stops if two of them would get the same name.

The folder is read through ``-y``, one file per module and named after it, so that a block's
process need parse only its own unit. For ``gate-top`` the copies are made from the part
netlists that ``make synth-small`` leaves beside the netlist (``parts/<name>/netlist.v``, one
kept unit each, listed in ``parts.txt``), and the build fails when the two lists differ. For
``gate-top-unit`` they are made from the modules of the unit netlist and the stand-in. The plan
still parses the whole design, while the top reads only its own modules and the wrappers. In the
whole-netlist build, however, Verilator's log gives every block 197 MB of sources or more, about
the size of the whole netlist, and every block process took 9.4 GB or more whatever the size of
its unit. The split therefore bounds each process, but not to the size of its own unit.

Verilator starts the blocks through the make named by ``MAKE`` and keeps the plan run resident,
with its parse of the whole design, until they are done. The Makefile runs the plan with
``MAKE=true``, so that it exits once the plan is written, and then starts the blocks and the top
itself. In a first ``cct_sums`` run the plan stayed resident at 0.36 GB beside the top.
``GATE_MEM_GB`` limits each process on its own, so a ``gate-top`` run needs the larger of the
plan and the blocks side by side, not their sum.

Whole-netlist build
~~~~~~~~~~~~~~~~~~~

The whole small-build netlist of ``make synth-small`` holds 1,523,783 cells in 21 kept units. Both
runs read it as the flow writes it, Icarus in one process and Verilator hierarchically, and both
pass. The ``gate-top`` run took 2 h 25 min of wall time in all.

.. list-table:: Whole small-build netlist
   :header-rows: 1

   * - step
     - time
     - peak memory
     - make target
   * - Icarus compile
     - 836 s
     - 16.0 GB
     - ``make gate-small``
   * - Icarus reset check, 700 cycles
     - 387 s
     - 5.8 GB
     - the same
   * - Verilator plan
     - 257 s
     - 14.0 GB
     - ``make gate-top JOBS=4``
   * - Verilator blocks and top
     - 7,098 s
     - 12.7 GB in the largest process
     - the same
   * - C++ compile, 4 jobs
     - 1,308 s
     - 2.3 GB
     - the same
   * - ``small_registers``, 8 frames exact, L = 630
     - 12 s
     - under 1 GB
     - the same

The blocks ran two at a time at first (``GATE_BLOCK_JOBS=2``). Two of them came to 21 GB together,
so for the rest of the run a watch outside the build stopped any block that started beside
another until that one was done, and the blocks ran one at a time. The build itself was not
changed by this, and ``GATE_BLOCK_JOBS`` is now 1.

An earlier form of both runs wrote every combinational cell as one assignment of its model's gate
primitives. It passed the same reset check with 12.0 GB to compile, but it was our own rewrite of
the netlist's logic, so it was removed once the plain netlist passed. On unit netlists inside the
RTL top a flat build (``make gate-top-unit GATE_UNIT=sums GATE_HIER=0``) and a hierarchical one
give the same result, and the hierarchical build of ``cct_ingest`` took 0.6 GB in its largest
process (``make gate-top-unit GATE_UNIT=ingest JOBS=1 GATE_BLOCK_JOBS=1``).

Runs
~~~~

The per-unit results are in the README, each with its make target. Every unit netlist that fitted
the machine passed its reset check. The small-build netlist of ``cct_sort_out`` first failed it,
because ``out_tlast_o`` came straight from the output data register of ``cct_sort_out_fifo``,
which has no reset, and was X from reset until the first beat while ``out_tvalid_o`` was 0.
``cct_sort_out`` now drives ``out_tlast_o`` as ``out_tvalid_o`` and the FIFO's last bit, one AND
gate in the netlist, so it is 0 whenever no beat is offered and the beats themselves are
unchanged. The unit testbench fails on a ``TLAST`` of anything but 0 while ``TVALID`` is low.
With the old line put back in a copy of the tree, it failed at its first check after reset with
seed 1 (``make test-unit-sort_out``). We expect it to fail with any seed once the first frame
has left, because the register then holds the last beat.

The whole ``synth-unit`` netlist of ``cct_sort_out`` (299,442 cells) now passes the reset check
for 200 cycles (``make gate-units GATE_UNITS=cct_sort_out``), with 3.0 GB for Icarus to compile
it, and it is in ``GATE_UNITS`` with the other ``synth-unit`` netlists. The small-build netlist
of this release's RTL (209,097 cells) passes it too (``make gate-small-units
GATE_PARTS="sort_out queue"``).
``cct_top_small`` lists ``out_tlast_o`` in the same way, and the whole netlist passes the reset
check with it.
Every unit run through ``gate-top-unit`` passed ``small_registers`` with all 8 frames exact.

The whole-netlist runs of this release are in Whole-netlist build above. Earlier releases ran
them with ``GATE_MEM_GB=5``, where both stopped at the limit before any simulation.

Earlier unit runs were limited to 2.5 GB per process, which the largest netlists did not fit.
The runs of this release have no limit of their own. Because layouts share the machine, each
is stopped when the machine's available memory falls under 3 GB, and a stopped run counts as
not passed. These passed, with the peak of the largest process:

* the reset check of the ``synth-unit`` netlist of ``cct_sort_out`` (3.0 GB in Icarus),
* the reset check of the small-build ``cct_queue`` with its 27,648-flop frame (2.8 GB in
  Icarus), and of the engines and readout inside it,
* the reset check of the small-build ``cct_sort_out`` (2.1 GB),
* the reset check of the small-build ``cct_jet`` with the peak key (1.3 GB),
* the reset check of the small-build ``cct_props`` with the far-tower slots (449,384 cells,
  4.6 GB and 13 minutes for Icarus to compile it),
* ``cct_jet`` and ``cct_calib`` inside the RTL top (2.7 GB and 2.5 GB in Verilator's front
  end),
* ``cct_sort_out`` (209,097 cells) inside the RTL top, on the RTL of this release (4.4 GB and
  41 minutes in Verilator's front end, then 1.6 GB and 10 minutes for the C++ with 2 jobs).

Earlier builds for ``cct_sort_out`` inside the RTL top were stopped twice for memory in
Verilator's front end, at 2.1 GB after 4 minutes and at 2.0 GB after 19 s, beside layouts in
detailed routing that held about 17 GB. Sampled every 10 s, the front end that passed held
2.0 GB for its first 31 minutes and rose to its peak of 4.4 GB in the last 10. The first build for
``cct_calib`` was stopped in the same way, at 1.2 GB after 3 minutes, before the second passed.
``cct_queue`` and ``cct_props`` have no result inside the RTL top. After the ``cct_sort_out``
build the layouts left less than 6 GB available for most of the time, and the one longer spell
with more memory went to the reset checks of the new ``cct_queue`` and ``cct_props`` netlists.

The netlists of ``cct_ingest``, ``cct_csr_spy``, ``cct_sort_out``, ``cct_queue`` and
``cct_props`` were made again from this release's RTL. Each ``cct_ingest`` and ``cct_csr_spy``
netlist passes the reset check and ``small_registers`` inside the RTL top, and ``gate-self``
still sees X. The reset check of the new ``cct_queue`` netlist (270,317 cells) passes on its
second run, with 2.8 GB for Icarus to compile it. The first was killed by the kernel for memory
at 2.7 GB after 92 s of compiling, beside layouts that held about 17 GB. The reset check of the
new ``cct_props`` netlist (449,142 cells) did not finish, because the kernel killed Icarus for
memory at 3.2 GB after 487 s of compiling. Its last passing reset check is on the netlist before
its parts gained their layout parameters and default types.
