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
     - window sums from running sums along eta and then phi, the local-maximum test from
       sliding maxima, area terms, threshold, ranking and the jet object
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
   * - ``events.py``, ``jet_events.py``, ``cases.py``, ``jet_cases.py``
     - event images and the case builders
   * - ``check.py``
     - independent clustering check, invariants and float centroids
   * - ``jet_check.py``
     - brute-force jet finder, float missing ET and the accuracy figures
   * - ``make_case.py``, ``expect.py``, ``selftest.py``
     - command-line entry points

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

Every case except ``showers_20k``, ``latency_20k``, ``occupancy_10k`` and ``jets_counter``
carries ``"ci": true`` and runs in CI. The eleven jet and sums cases add about 72,000 simulated
cycles, and the six cases of the control path and the spy (``axi``, ``lock_corners``,
``resync_corners``, ``wraps``, ``spy`` and ``small_spy``) add 31,000 cycles and take about 20
seconds together, expansion included.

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
   * - ``deadline``
     - large
     - 14
     - twelve deadline chains back to back, so both queue engines run to the deadline, every
       third one row longer, then two high-occupancy events
   * - ``seed_overflow``
     - large
     - 60
     - 60 to 200 isolated peaks, 64 and 65 included
   * - ``saturation``
     - large
     - 80
     - saturated raw words, calibration overflow, full-scale blocks above 65535, masked towers
   * - ``far_records``
     - large
     - 100
     - combs, strips and ladders that give far records and far drops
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
       jets per event. Not in CI until the register unit has ``CNT_JETS``

Open behaviour
~~~~~~~~~~~~~~

Where the specification leaves a detail open, the cases stay clear of it. The timing layer refuses
a stimulus whose result would depend on such a detail and names the cycle. Examples are a snapshot
or a read that races a lane-error count, a shadow write while the pending bit may be clearing, a
lock window that may open before a failed attempt with a bad frame is discarded, a release that
finds 39 beats free while a beat leaves, a resync written in the cycle in which a held resync
search would start, and a spy command or a reset that may meet the end of a readout. ``STATUS``
is read unchecked (``x``) before the first lock and during a resync, because ``PHASE`` is not
defined there.

A register bit that is defined only after a window is read with that bit masked. The stimulus
then carries ``value/mask`` in place of the data, and the testbench compares the masked bits.
This applies to ``SPY_STATUS.TRIGGERED`` and ``SPY_EVENT`` before ``T0+2``, to ``OUT_DROPPED``
up to ``T0+L+4`` and to ``READ_SEL`` outside a readout. The first spy word may come one to four
cycles after its command, so the end of a readout is known only within three cycles.

The model follows the specification at these corners, and the cases drive them:

* the quiet count runs on through a discarded attempt, so a header 32 quiet cycles after the
  last one opens a window even one cycle after the discard;
* an old slot whose T0 falls in the verdict cycle is still sent, as a resync frame;
* ``LANE_ENABLE`` completed in a T0 or in the cycle a window opens is seen from the next one;
* ``CTRL.RESYNC`` written between a verdict and the takeover, the verdict cycle included, acts at
  the takeover, whose slot is then a resync frame, and its search starts in the cycle before that
  T0, so the header in that cycle opens the next window.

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
takes a read-to-write depth of 4 cycles per pass, and read starts of 41, 38 and 38 cycles after
the first write of the predecessor, for passes 2, 3 and 4.

Jets and sums
~~~~~~~~~~~~~

Every event of every case, whatever its lanes or convergence, is also checked by a second jet
finder in ``jet_check.py``, written without the model's code. It adds the 81 shifted copies of
the unsubtracted towers for the window sums, compares each centre with the 80 shifted copies of
the window sums for the tie rule, sums the area term ring by ring per centre and ranks the
candidates with a plain sort. The window sums, the candidate count, the 12 jets with their
full-width J and sat bits, and HT must all agree with the model.

Missing ET is compared with a NumPy float computation from the same subtracted row sums with
exact cosines and sines. The target is ``met`` within 2 counts of ``min(65535, hypot(Xf, Yf))``
and ``met_angle`` within 1024/72 units of ``atan2(Yf, Xf)``, taken around the circle. The angle
is not compared where ``hypot(Xf, Yf)`` is below one count, because the specification leaves it
undefined there. Such events are counted and listed as not compared in the case summary, and
their magnitude is still compared. An event beyond either target is listed in the summary. Like
the centroid target, a miss fails the expansion only with ``--strict``, so a missed target shows
in the figures rather than stopping the simulation.

The window sums only fall towards an eta edge, because a window that reaches past the edge holds
a subset of the towers of the window one ring further in. A centre within four rings of the
lower edge therefore wins only when the towers beyond its window are zero (the tie rule then
takes the lower eta), and a centre within four rings of the upper edge never wins. The edge cases
use an empty background in half of their events so that jets at eta 0 to 3 occur.

Because equal window sums go to the earliest centre, a lone tower's jet is placed at the first
centre of its 9x9 plateau of equal sums, four rows and four rings before the tower (eta clipped
at 0). Two saturated towers at phi 20 and 28 (eta 20)
give a jet at (24, 16) with J 16382, where both towers are in the window, and one at (16, 16)
with J 8191, both with sat set. The plateau of the tower at phi 28 alone loses to row 24, so
neither jet is at a tower's own position. This follows the Jets section of the specification,
and the selftest and ``jets_saturation`` expect it.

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
lone tower (its jet sits at the first centre of its plateau of 81 equal sums), plateaus across
the seam and at both eta edges, a peaked jet across the seam, two saturated towers eight rows
apart, the area term and both thresholds at their edges, the ranking of 14 candidates with equal
J, a failed lane, a full-scale block, the trig tables, CORDIC vectors on the axes, at 45 degrees,
at the angle wrap and below the entry shift, missing ET of a subtracted event and of mirrored
rows, the jet count in the header, sums and jet beats of a frame, and ``CNT_JETS`` with a dropped
frame. They also check that a reordered jet list, a corrupted window sum and a shifted ``met``
make the checks fail.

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
     - 56,701
   * - ``occupancy_10k`` (``make test-convergence``)
     - 10,000
     - 0.501 counts
     - 0, met
     - 0.582 units
     - 0, met
     - 103,463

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
  before the first edge as it does in silicon.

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
       or high earlier while a response waits
   * - AXI response
     - ``BVALID`` or ``RVALID`` does not rise exactly one cycle after the access takes effect or
       falls before its ``READY``, the response changes while ``READY`` is low, ``BRESP``,
       ``RRESP`` or the compared ``RDATA`` bits differ, or a response comes without an access
   * - reset
     - ``awready``, ``wready``, ``arready``, ``out_tvalid_o`` or ``spy_tvalid_o`` is high at an edge
       that samples ``rst_n`` low, or at one of the two edges after it
   * - stream protocol
     - a beat offered without ``TREADY`` changes or disappears, or ``TLAST`` is not on beat 39
       only
   * - frame content
     - a beat differs from its expectation, or a beat arrives after the last expected frame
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
being sent also fails the test, so cases must keep resets clear of the output.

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
     - 4,377 in 40 cases (4,356 exact), every one bit-exact, and the spy packets of ``spy``,
       ``small_spy`` and ``lock_corners``
     - 630 on every exact frame, variation 0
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
   * - ``synth-unit UNIT=<module>``
     - Yosys synthesis to the ASAP7 RVT slow-corner cells, then OpenSTA at ``PERIOD`` ps
       (default 2500)
     - every report section is present and the worst setup slack is not negative

Lint waivers go into ``dv/lint/verilator.vlt`` or onto the line they waive, and each one gives
its reason.

Unit testbenches
~~~~~~~~~~~~~~~~

A unit testbench lives in ``dv/unit/<unit>`` and is listed in ``UNITS`` in the ``Makefile``.
``make test`` fails on a folder that is not listed. The folder holds ``files.f`` (paths from the
repository root) and ``tb_<unit>.sv``, and may hold ``gen.py``, which is run first as
``python3 dv/unit/<unit>/gen.py build/unit/<unit>/out``. The simulation is built in
``build/coverage/unit/<unit>`` with
``verilator --binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique``
and the coverage counters (Coverage below), and run with ``+verilator+rand+reset+2
+verilator+seed+1 +outdir=build/unit/<unit>/out``. The log goes to ``build/unit/<unit>/run.log``.
Verilator warnings do not stop the build, so ``make lint`` is the warning check. The runs take
seconds, so the generated C++ is compiled at ``-O1`` (``TEST_OPT``) rather than Verilator's
``-Os``, and the start-up code is left unoptimized as usual. ``make unit-bin-<unit>`` builds
the same testbench without counters in ``build/unit/<unit>/obj`` for the mutants.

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
instantiates is listed as outside both builds (``cct_ram_1p.sv``). The report lists every RTL file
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

We ran ``make coverage`` with seed 1 on the RTL of this branch. All eight unit testbenches and
all 37 CI top-level cases passed on the instrumented builds, and every cover point was hit. A
point is Verilator's, so a line figure counts blocks and decision arms rather than source lines.

.. list-table::
   :header-rows: 1

   * - measure
     - requirement
     - measured
   * - lines
     - 90 %
     - 97.3 % (767 of 788 points)
   * - branches
     - 90 %
     - 98.3 % (971 of 988 points)
   * - cover points
     - every one hit
     - 9 of 9 hit
   * - excluded
     - a reason for each
     - 131 points in ```ifndef SYNTHESIS`` blocks

.. list-table:: Cover point hits
   :header-rows: 1

   * - cover point
     - hits
   * - ``cover_seam_cluster``
     - 1,462
   * - ``cover_plateau_seed``
     - 875
   * - ``cover_budget_exhausted``
     - 94
   * - ``cover_seed_overflow``
     - 35
   * - ``cover_saturated_tower``
     - 1,046
   * - ``cover_lane_failure``
     - 312
   * - ``cover_frame_dropped``
     - 7
   * - ``cover_spy_backpressure``
     - 2,233
   * - ``cover_commit_at_boundary``
     - 94

Every file reaches 100 % of its lines except these. Most of the misses are measurement limits
rather than untested logic, and we left them counted as misses.

.. list-table::
   :header-rows: 1

   * - file
     - lines
     - branches
     - what is missed
   * - ``cct_sort_out_bitonic.sv``
     - 50.0 %
     - 71.4 %
     - the layer geometry functions, which give local parameters and run only at elaboration
   * - ``cct_ingest_lane.sv``
     - 80.0 %
     - 100 %
     - the loops of the CRC tap functions, which give local parameters and run only at
       elaboration
   * - ``cct_csr_spy_regs.sv``
     - 86.2 %
     - 100 %
     - the arms of ``setting_word``. The function is entered 323 times and every index 0 to 6
       is written through ``setting_write``, but Verilator counts none of its arms, which all
       end in ``return``. The ``default`` arms of both functions (indices above 6) are not
       reached
   * - ``cct_pileup.sv``
     - 93.5 %
     - 100 %
     - the loop of the reciprocal table, which runs only at elaboration

The 17 missed branch points are mostly bounds guards at the eta edges inside functions
(``cct_jet``, ``cct_jet_peak``, ``cct_jet_window``, ``cct_props_gather``, ``cct_seed``), a
width test in ``cct_div`` and a tree guard in ``cct_sums`` that are constant for the built
sizes, and the side of ``sums_present`` in ``cct_sort_out`` that releases a frame without the
sums of its event, which no test reaches.

Splitting the generated code matters for the instrumented top-level builds. Without it, one file
of the large build compiled for over 20 minutes on its own.

Mutants
-------

The table ``dv/mutants/mutants.tsv`` lists deliberate test bugs. Each row is a one-line fault in a
unit's RTL, with the old and new text and the test that must catch it. ``dv/mutants/draw.sh``
drew 30 lines once with ``shuf`` over the units' RTL outside the assertion sections, 15 of them
on lines that name control state, and took each fault from a fixed list of operators. A later
draw added 30 rows for the jet finder and the sums (rows 31 to 60). Each table was committed
before any of its rows ran.

``make mutants`` (``dv/mutants/run.sh``) first checks that the unit tests pass on the unchanged
tree, taking the log of ``make test`` where it is newer than the sources, then applies every row
to a copy of the tree, never to the product, builds only the unit testbench named in the row
(through ccache, at a lower C++ optimization level) and runs it until its first failed check. The
copy's model is compiled in eight groups of files, so ccache recompiles only the groups that hold
the changed line. A failed check, an assertion or the testbench's cycle watchdog counts as a kill.
A build error, an elaboration error or a wall-clock time-out does not, and the target fails on it.
It prints one line per row and fails on any survivor without a waiver. It runs in CI.

``make mutants-relocate`` (``dv/mutants/relocate.py``) moves a row whose unchanged text now
stands on another line and takes out a row whose text is gone, recording both in the table's
history note. After the rework of the sweeps, the queue and the properties, 18 rows moved and
eight left the table (rows 1, 2, 5, 18, 19, 22, 23 and 25), so it holds 52 rows. Two are waived:
row 4 as equivalent, and row 26, whose fault leaves a combinational sum unassigned so that
Verilator cannot settle the model before any check runs and ``make elab`` rejects the latch. Both
reasons are in the table. In the last CI run (``.ci/run`` on a clean clone) the 52 rows gave 49
caught, 2 waived and no survivor, and row 27 was reported as not run. The runner had started
reading the row's log before the simulation created it, so it missed the failed check that the
log holds. The target failed on that row.

Formal
------

``make formal`` runs every proof in ``dv/formal`` with SymbiYosys and prints each result with its
depth. The target fails if a proof fails, is undecided, times out (240 s per proof) or does not
build. Yosys reads the RTL through ``read_slang`` with ``SYNTHESIS`` defined, so the units'
concurrent assertions are left out there. Each proof has a harness module that drives the unit,
states its environment as assumptions and checks the properties as immediate assertions over
registers of its own, such as a window cycle or the age of every T0 pulse. Every property is
also written as concurrent SVA in the assertion section of the unit, and these run in Verilator
in the unit and top-level tests.

All three proofs are unbounded. Each closes by k-induction at the depth given below. Helper
invariants that tie the harness's registers to the unit's state are asserted as well, so they are
proved along with the properties. The three proofs take about 30 s on two cores.

.. list-table:: Proofs
   :header-rows: 1

   * - proof
     - unit and size
     - properties
     - depth, engine
   * - ``queue_engine``
     - ``cct_queue_engine`` at eta 4 with a 32-entry FIFO, candidate rows and frame words free
     - at most 80 pops per event, no pop after window cycle D-6 and none outside the window, no
       frame write after D-4, the window closes at D-1, and outside its window the engine holds
       nothing (FIFO, side buffer, staging, pop pipeline, pushes, pop count), so it is empty when
       its next event opens
     - 12, smtbmc with Yices
   * - ``queue_copies``
     - ``cct_queue`` at eta 4 with a 32-entry FIFO, label rows free, events at least one slot
       apart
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

The queue proofs run at eta 4 with a 32-entry FIFO to keep the models small. Eta and the FIFO
depth change only how many pushes are made and dropped, and the harnesses leave both free, but
the shipped sizes are not proved. The cluster beats of the output frame are
replaced by free values (a Yosys cut point on the frame RAM's read data), because they do not
steer the release. Yices did not finish the sort and output induction within 10 minutes, while
Bitwuzla closes it in about 15 s.

Event order across the stages is checked in simulation. The assertion section of
``cct_top`` follows the first row of every event at eleven boundaries: ingest to calibration,
calibration to pile-up, the replay, the seed labels, the outputs of the four sweeps, the final
labels, the clusters and the T0 pulse to the sort and output unit. At each one the event number
must be the previous one plus one, and first rows must be at least one slot (90 cycles) apart.
The clusters are checked for order only, because the properties finish an event after a number
of cycles that depends on its data (two events' clusters were once 89 cycles apart in the
high-occupancy run).
Of these boundaries only the queue's output is also proved, in ``queue_copies``.

Every formal property has its concurrent SVA in the unit it is proved on.

.. list-table:: Assertions run in simulation
   :header-rows: 1

   * - proof
     - assertion section
     - run by
   * - ``queue_engine``
     - ``cct_queue_engine``
     - ``make test-unit-queue``, ``make test-top``
   * - ``queue_copies``
     - ``cct_queue``
     - ``make test-unit-queue``, ``make test-top``
   * - ``sort_out``
     - ``cct_sort_out``
     - ``make test-top`` (the sort and output unit test does not build on this branch)
   * - event order
     - ``cct_top``
     - ``make test-top``

We ran ``make formal`` (all three proofs pass), ``make test-unit-queue`` (passes with the new
assertions) and the small top-level cases small_links, small_registers and small_showers. The
first two pass. small_showers stops on a centroid one sixteenth of a tower off in frame 121,
without any assertion, and fails the same way on the tree before these assertions were added.
The large top-level cases were not run with the new assertions.

Planted faults
~~~~~~~~~~~~~~

These are deliberate test bugs. Each was applied to a copy of the tree, never to the product,
and run against its proof and its simulation.

.. list-table::
   :header-rows: 1

   * - unit
     - fault
     - proof
     - simulation
   * - ``cct_queue_engine``
     - the side buffer is not flushed when the window closes
     - ``queue_engine`` undecided (the induction fails on an empty FIFO and side buffer outside
       the window)
     - ``make test-unit-queue`` stops on "queue engine holds work outside its window"
   * - ``cct_queue``
     - the copy counter wraps after copy 1
     - ``queue_copies`` undecided (the induction fails on the copy of the next event)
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
     - none
     - ``make test-top`` (small_links) stops on the order check of the T0 pulse in ``cct_top``
       ("stream 10: event 2 follows event 0")

A proof that is undecided fails ``make formal`` like a failed one. The base cases of depth 4 and
12 are too short to reach these faults from reset, so only the induction step finds them.

Not proved
~~~~~~~~~~

* Labels, candidates and pushes of the queue are not proved against the specification's
  cycle-by-cycle rules. The unit test compares them with the reference model.
* The output FIFO is proved to take whole frames and to keep its count, but the order of the
  beats through its RAM is not proved. Simulation checks every beat against the model.
* Event order is not proved across the units in front of the queue (ingest to sweep 4), and the
  sweeps, the pile-up and the cluster unit have no proof. Their RAM frames make a whole-unit
  proof large, and no harness was written for them.
* The proofs cover one reset at the start. Reset under traffic is left to simulation.
* Sizes other than the ones in the table are not proved.
