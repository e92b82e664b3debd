Corundumite-CT verification
===========================

Reference model
---------------

The block has one transaction-level reference model, written in Python with NumPy from the
interface specification alone. It turns a case description into the stimulus and expectation
files that the testbench reads. Every expected frame, register response and read value comes from
the model, never from the design.

The model has two layers. The event layer takes one event's raw towers, its lane-failure mask and
its settings, and returns the clusters, sums and header flags bit-exactly. The timing layer runs
cycle by cycle from the stimulus records and decides what the event layer is given: which lane
words make up each slot, which settings and tables apply, which crossing ID is predicted, when
frames are released and whether they are dropped, and what every register access returns.

.. list-table:: Model files (``dv/model``)
   :header-rows: 1

   * - file
     - contents
   * - ``event.py``
     - calibration, failed-lane zeroing, pile-up density and subtraction, mask and seeds, the
       four sweeps, the queue stepped over its 90 window cycles, split, far records and pools,
       cluster properties, sorting and the 40-beat frame
   * - ``link.py``
     - lane frames with their CRC, the ``K`` lane modes and the per-lane word timeline
   * - ``block.py``
     - lock search and verdict, slot timer, lane checks, crossing-ID prediction, resync and
       takeover, commits, counters and snapshots, ``LANE_SKEW``, ``STATUS``, output FIFO and reset
   * - ``registers.py``
     - address map, shadow and active sets, byte strobes and reserved bits
   * - ``stimulus.py``
     - records, and the writers and readers of ``stim.txt`` and ``expect.txt``
   * - ``events.py``, ``cases.py``
     - event images and the case builders
   * - ``check.py``
     - independent clustering check, invariants and float centroids
   * - ``make_case.py``, ``expect.py``, ``selftest.py``
     - command-line entry points

Cases
~~~~~

A case is a JSON file in ``dv/tests/cases`` that names a generator, a seed, the number of events,
the build and the generator's options. It is expanded from the repository root by::

    python3 -m dv.model.make_case dv/tests/cases/<case>.json <outdir>

which writes ``stim.txt``, ``expect.txt`` and ``summary.txt`` into ``<outdir>`` (we use
``build/model/<case>``). The stimulus is written, read back and compared with the records in
memory before the command ends. Every case begins with a reset, writes and commits the registers
it needs before the lock event, and then drives one slot every 90 cycles. The stimulus ends 60
cycles after the last frame of the last driven slot, so the slots that follow it, which fail every
lane, release no frame before the end.

Every case except ``showers_20k`` and ``occupancy_10k`` carries ``"ci": true`` and runs in CI.
Together the CI cases hold about 3,300 events and 323,000 simulated cycles, of which
``showers_ci`` takes 182,000.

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
     - a commit at every cycle of the slot period with shadow writes, ``SLVERR`` probes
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
   * - ``small_showers``, ``small_links``, ``small_registers``
     - small
     - 150, 40, 8
     - the small build

Open behaviour
~~~~~~~~~~~~~~

Where the specification leaves a detail open, the cases stay clear of it. The timing layer refuses
a stimulus whose result would depend on such a detail and names the cycle. Examples are a snapshot
or a read that races a lane-error count, a shadow write while the pending bit may be clearing, a
lock window whose opening depends on when the quiet count restarts, and a release that finds 39
beats free while a beat leaves. ``STATUS`` is read unchecked (``x``) before the first lock and
during a resync, because ``PHASE`` is not defined there.

Independent check
~~~~~~~~~~~~~~~~~

Every event that the model reports converged is checked with ``scipy.ndimage``:

* the mask is labelled with an 8-connected structure, and components that touch across the seam
  (row 71 and row 0, eta within one) are merged, so the final label of every component must be
  the highest seed label in it;
* ``grey_dilation`` of the seed labels, confined to the mask and wrapping in phi, is iterated to
  stability and must equal the final labels;
* the final labels must be a fixed point, and one more forward and one more reverse sweep must
  change nothing.

On every event, converged or not, labels must only grow from pass to pass and in the queue, must
stay inside the mask, and the clusters' full-width E plus the unclustered ET must equal the total
ET. Each centroid must be the correctly rounded value of its own integer sums. It is also compared
with a float model of the same split, with exact shares in place of the floored ones. The target
for that comparison is 1/16 tower.

``python3 -m dv.model.selftest`` runs hand-worked events and timing scenarios against the model.
These cover CRC, calibration, the reciprocal density, the asymmetric seed rule across the seam,
the 65th seed, pass-by-pass labels and pop cycles of a serpentine, the side buffer, two-way
splits, far records and drops, frame packing, lock timing, commit boundaries, a resync shift of
45, a dropped frame and an access right after reset. It also checks that a corrupted label makes
the independent check fail.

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
     - 97.34 %
     - 99.9 %, not met
     - 98 of 289,562, largest 0.131 tower
   * - ``showers_20k`` (``make test-latency``)
     - 20,000
     - 100 %
     - 99.9 %, met
     - 1 of 52,942, largest 0.063 tower

In the high-occupancy set the pop budget is never reached (under one pop per event on average).
In a sample of 600 events from the same generator, 7 of the 21 unconverged events ended with
correct labels and entries still in the FIFO. Most of the others kept wrong labels within 12 rows
of the phi seam. Pass 4 presents row 0 last (window cycle 71), so a label that still has to cross
the seam from row 0 into rows 71 and 70 has about 13 cycles of issue left.

The centroid outliers listed in the summaries are low-energy clusters (E of 100 to 356 counts)
with shared towers, where the floored shares move the centroid by up to 2.1/16 tower against the
exact split. The scipy check found no disagreement in either case.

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
     - clock, DUT, stimulus reader, reset driver, reset checks, end of test and watchdog
   * - ``tb_lane_bfm.sv``
     - lane frames from the ``S``, ``T`` and ``K`` records, CRC-32 and the lane schedule
   * - ``tb_axil_master.sv``
     - ``W`` and ``R`` accesses, acceptance and response checks
   * - ``tb_stream_sink.sv``
     - ``TREADY`` from the ``B`` records, stream protocol and ``TLAST``
   * - ``tb_scoreboard.sv``
     - expected frames, beat comparison, exact timing, event sequence, stall watchdog and
       measurements
   * - ``tb_spy_sink.sv``
     - random spy ``TREADY`` and the check that the spy stays quiet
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
* Writes present ``AWVALID`` and ``WVALID`` together. ``BREADY`` and ``RREADY`` are always high.
  Address and data lines carry random values while their valid is low.
* ``out_tready_i`` is low over the ``B`` ranges and high otherwise. ``spy_tready_i`` is random.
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
     - ``AWREADY`` and ``WREADY`` (``ARREADY`` for a read) are not both high in the presented cycle
   * - AXI response
     - ``BVALID`` or ``RVALID`` is not high exactly one cycle after acceptance, ``BRESP``,
       ``RRESP`` or ``RDATA`` differs (``RDATA`` is skipped for ``x``), or a response comes
       without an access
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
   * - spy
     - ``spy_tvalid_o`` or ``spy_tlast_o`` is high or ``spy_tdata_o`` is not zero
   * - watchdogs
     - no beat for 900 cycles with ``TREADY`` high while a frame is due, or the simulation runs
       1,000 cycles past ``E``
   * - files
     - a line cannot be read, records are out of order, ``E`` is missing, a lane schedule
       overlaps, or ``N`` or ``L`` disagrees with the build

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
and case and then these fields.

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - ``frames``, ``exact_frames``, ``order_only_frames``, ``slots``
     - frames received, split by kind, and ``S`` records driven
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

Each target builds both Verilator models once (``build/tb/large``, ``build/tb/small``), expands
its cases with the model into ``build/cases/<case>`` and runs each case on the build named in its
JSON file. A case passes only if the simulation exits with 0 and prints ``TEST PASSED``. A failed
expansion, a missing file or model, or a run longer than ``TB_TIMEOUT`` (default 4 h) counts as a
failure. Logs go to ``build/tb/logs/<target>/<case>.log`` and the ``MEASURE`` lines of the passing
cases to ``build/tb/logs/<target>/measure.txt``.

.. list-table::
   :header-rows: 1

   * - target
     - cases
     - further requirement
   * - ``make test-top``
     - every case with ``"ci": true``
     - at least one such case
   * - ``make test-latency``
     - ``showers_20k``
     - at least 20,000 exact frames, each at exactly L, and first beats of consecutive events
       exactly 90 cycles apart
   * - ``make test-convergence``
     - ``occupancy_10k``
     - at least one frame

Results
~~~~~~~

Both long targets were run on the release RTL with seed 1 and passed.

.. list-table::
   :header-rows: 1

   * - make target
     - frames
     - latency
     - spacing
   * - ``make test-latency``
     - 20,000, every one bit-exact
     - 630 on every frame, variation 0
     - 90 cycles between every pair
   * - ``make test-convergence``
     - 10,000, every one bit-exact, unconverged flags included
     - 630 on every frame, variation 0
     - 90 cycles between every pair
   * - ``make test-top``
     - 3,370 in 20 cases, every one bit-exact
     - 630 on every exact frame, variation 0
     - 90 cycles within each run of slots

Build flow
----------

Every check runs from the ``Makefile`` at the repository root, and every output goes under
``build/``. CI runs ``.ci/run``, which installs its Debian and PyPI packages, stops if Verilator,
slang, Yosys or Verible is missing, and then runs ``make -j2 lint elab test`` with an empty
``HOME``.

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
``python3 dv/unit/<unit>/gen.py build/unit/<unit>/out``. The simulation is built with
``verilator --binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique``
and run with ``+verilator+rand+reset+2 +verilator+seed+1 +outdir=build/unit/<unit>/out``.
Verilator warnings do not stop the build, so ``make lint`` is the warning check.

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

Mutants
-------

The table ``dv/mutants/mutants.tsv`` lists deliberate test bugs. Each row is a one-line fault in a
unit's RTL, with the old and new text and the test that must catch it. ``dv/mutants/draw.sh``
drew the 30 lines once with ``shuf`` over the units' RTL outside the assertion sections, 15 of them
on lines that name control state, and took each fault from a fixed list of operators.
``make mutants`` (``dv/mutants/run.sh``) applies every row to a copy of the tree, never to the
product, and runs its test. A fault counts as caught only when the test reports a check, an
assertion or the watchdog, or when the elaboration check reports a problem. A build error does
not count.

We ran the table on the release RTL. Of the 30 rows, 26 are caught by the named unit test. Row 26
(an empty loop that leaves a queue sum unassigned) is caught by ``make elab``, which finds the
latch, and the unit test stops on a simulation that does not settle. Row 13 first survived and is
now caught by a new check that a sweep's row markers come only with a valid row. Rows 4 and 22
survive and are waived as equivalent, each with its reason in the table. The run takes about
20 minutes on this machine with four jobs, so it is not part of CI yet.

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

Test plan for later units
-------------------------

These cases wait for the units that they test.

* Jets centred on every phi within four rows of the seam, and a plateau across the seam, against
  the model.
* Two saturated towers eight rows apart (phi 20 and 28 at eta 20). Both jets must be found at the
  towers' own positions, with their sat bits set.
* Missing-ET magnitude within 2 LSB and angle within one table step of a NumPy float computation.
* Spy capture of the next event and of a given crossing ID, readout under random backpressure,
  and an arm refused while a readout is in progress.
