Corundumite-CT verification
===========================

The block is checked against one transaction-level reference model, written in Python with NumPy
from the interface specification alone. The model turns a case description into the stimulus and the
expected output of the top-level testbench, which drives one build of the block and compares all it
sends. Expected frames, register responses and spy words come from a model and not from the design.

Top-level testbench
-------------------

``tb_top`` in ``dv/tb`` is module-based SystemVerilog without classes. Verilator builds it with
``--binary --timing --assert --x-assign unique --x-initial unique`` from ``rtl/large.f``, or from
``rtl/small.f`` with ``CCT_SMALL`` defined, and the sizes and L of the build come from ``cct_pkg``.
Flops start from random values (``+verilator+rand+reset+2``) under the make variable ``SEED``
(default 1), and CI runs seed 1 only.

======================  ============================================================================
file                    contents
======================  ============================================================================
``tb_top.sv``           clock, DUT, stimulus reader, reset driver, counter deposits, reset checks,
                        end of test and watchdog
``tb_lane_bfm.sv``      lane frames from the ``S``, ``T`` and ``K`` records, CRC-32 and the lane
                        schedule
``tb_axil_master.sv``   ``W`` and ``R`` accesses with channel order and ``READY`` stalls, acceptance
                        and response checks
``tb_axil_monitor.sv``  AXI4-Lite protocol of the register port, from the port signals alone
``tb_stream_sink.sv``   ``TREADY`` from the ``B`` records, stream protocol and ``TLAST``
``tb_scoreboard.sv``    expected frames, beat comparison, exact timing, event sequence, stall
                        watchdog and ``MEASURE`` lines
``tb_spy_sink.sv``      spy ``TREADY`` from the ``Y`` records, the lane words of each spy slot,
                        packet comparison and the spy stream protocol
``tb_pkg.sv``           line parsing, CRC step, register names, header and cluster decoding
======================  ============================================================================

Cycle n is the n-th rising edge of ``clk``. The drivers present the values of cycle n just after
edge n-1 and the monitors sample at edge n. Checks skip edge 0, where the outputs may still show the
random initial state. The reset-time assertions of the RTL likewise start at the second edge of a
reset, because a synchronized reset that starts low gives the flops no edge, and Verilator leaves
them at their random values until the first clock edge.

Processes of the testbench that wait on an edge write whole variables with non-blocking
assignments, never parts of a vector in a loop. Where Verilator keeps such a loop rolled (above 64
passes, or under ``--unroll-count 1``), every pass shares one set of delayed-assignment temporaries
and only the last write lands. The lane model once drove only its last lane in a build with
``--unroll-count 1``.

A counter deposit forces the whole counter variable of the RTL (``seq_q`` of the ingest or
``count_q`` of the register block) and releases it at once, so that the variable keeps the value
until its unit next assigns it. A variable of an ``always_ff`` must not be assigned by any other
process, and slang rejects the plain hierarchical write. The Verilator build warns of a second
writer (``MULTIDRIVEN``) on both variables, and that writer is the force.

Stimulus
~~~~~~~~

``stim.txt`` holds one record per line, sorted by the cycle in which each record is first needed.
That is the record's cycle, except for an access, which is filed under the first cycle in which
one of its channels is presented. The testbench loads the file 160 cycles ahead of the drivers.

=================================  ================================================================
record                             meaning
=================================  ================================================================
``N ne lanes``                     build sizes, which must match the binary
``S cycle bcid``                   a slot's header cycle and crossing ID, followed by 72 lines
                                   ``T phi towers`` and at most one ``K lane skew mode arg`` per
                                   lane
``W cycle addr data strb resp``    write acting at ``cycle``, with the expected response and
                                   optional ``lead``, ``stall`` and ``early``
``R cycle addr data resp``         read acting at ``cycle``, with ``data`` as a value,
                                   ``value/mask`` or ``x`` and optional ``stall`` and ``early``
``B cycle length``                 ``out_tready_i`` low
``Y cycle length``                 ``spy_tready_i`` low
``X cycle length``                 ``rst_n`` low
``D cycle name value``             start value of a live counter before the first lock (wrap tests)
``E cycle``                        end of the test
=================================  ================================================================

The lane BFM builds each 74-word frame with its CRC-32 (checked against ``0xCBF43926`` for
``123456789`` at start). Header bits ``[63:16]``, trailer bits ``[63:32]`` and idle cycles are
random, and idle cycles carry stray start strobes without valid. The lane modes are 0 correct, 1 CRC
XOR ``arg`` (hex), 2 one word dropped (data and strobe kept, valid low), 3 crossing ID XOR ``arg``
(hex), 4 lane number ``arg``, 5 silent, 6 an extra header, 7 a gap before word ``arg``, 8 a start
strobe on frame word ``arg`` (1 to 73), 9 a stray valid word without a start strobe ``arg`` cycles
from the slot's header cycle, which repeats the lane's header word, and 10 the frame without its
start strobe. Two frame words or strobes on one lane in one cycle stop the
test.

The line's cycle is the act cycle of the access. Its later channel is accepted in the cycle before,
and the response is due in the cycle after. A positive ``lead`` presents ``AWVALID`` that many
cycles before ``WVALID`` and a negative one ``WVALID`` first, any number of cycles apart.
``stall`` holds ``BREADY`` or ``RREADY`` low that many cycles after the response rises. An access
on one side can therefore act at the earliest three cycles plus the stall after the one before.
``early`` presents the access, or the earlier channel of a split write, that many cycles before it
is accepted, while the previous response waits, and it must then be taken in the cycle after that
response is taken. The readies open in the second cycle after the internal reset. An access taken
then may also be raised in the last cycle of the internal reset, as an AXI master may once it has
seen ``rst_n`` high, or in the cycle after it, and it must then wait for the readies. Two write
responses are special:

* ``p`` pairs the write with the ``STATUS`` read of its cycle and expects ``SLVERR`` exactly when
  that read shows COMMIT_PENDING set.
* ``c`` marks a write cut by a reset, and no response is expected. With a lead only its earlier
  channel is presented, and the reset starts after that channel is taken and no later than the
  line's cycle. The next write may then come as soon as the readies open after that reset, even
  before the line's cycle, and it fails if the cut write is still open when it is due. Without
  a lead the write is accepted whole in the cycle before the line's cycle, and ``rst_n`` falls
  in the line's cycle, so the write never acts.

A read whose response is ``c`` is cut in the same way as a write without a lead. It is accepted
in the cycle before the line's cycle, ``rst_n`` falls in the line's cycle, and its data is ``x``.

``rst_n`` falls at time 0, before the first edge, for the asynchronous reset to act, and a response
still waiting for its ``READY`` in reset is withdrawn. ``expect.txt`` starts with ``L latency`` and
gives each frame as ``F t0 exact [cut]`` and its 40 beats, ``cut`` being the beats sent before a
reset cuts the frame. In ``spy.txt`` an input packet gives the cycle of each lane's accepted header,
and the sink compares what the BFM drove from there, random bits included. An output packet gives
the 81 words of the model's frame.

Checks
~~~~~~

A failed check prints one message and ``TEST FAILED`` and ends the run with ``$fatal``.
``TEST PASSED`` is printed only at the ``E`` cycle.

================  ==================================================================================
check             fails when
================  ==================================================================================
AXI acceptance    a ready is low in the cycle its channel is due or high earlier while a response
                  waits, a write is not accepted in the cycle before its act cycle, a write that a
                  reset cuts sees the wrong ready levels or is still open at its cycle, or a read
                  that a reset cuts is still open at its cycle
AXI response      a response does not rise in the cycle after the act cycle, drops or changes
                  before its ``READY``, differs in ``BRESP``, ``RRESP`` or the compared ``RDATA``
                  bits, or comes without an access
AXI protocol      ``AWREADY`` or ``WREADY`` is high with ``BVALID``, or ``ARREADY`` with
                  ``RVALID``, a ready rises in a cycle in which no valid changed but ``BREADY``
                  or ``RREADY`` did and no response was taken in the cycle before, an idle ready
                  is low, a channel taken alone sees its own ready high or the other one low
                  before the write is accepted, a ready is high from the cycle after its channel
                  is accepted to the cycle its response is taken, a response does not rise
                  exactly two cycles after acceptance, drops or changes before its ``READY``,
                  comes without an access or is neither ``OKAY`` nor ``SLVERR``, or the master
                  withdraws or changes a channel before its ``READY``
reset             an AXI ready or valid, ``out_tvalid_o`` or ``spy_tvalid_o`` is high at an edge
                  that samples ``rst_n`` low or at the two edges after it, or an AXI ready at the
                  edge after those
stream            a beat offered without ``TREADY`` changes or disappears, ``TLAST`` is not on
                  beat 39 only, or ``TVALID`` is low with ``TREADY`` high after a frame's first
                  beat was offered and before its ``TLAST`` beat is taken (a reset ends the frame)
frame content     a beat differs or arrives after the last expected frame, or a reset cuts a frame
                  after another number of beats
exact timing      beat k of an exact frame is not taken at T0 + L + k, or the stimulus holds
                  ``TREADY`` low during an exact frame
event sequence    the event number does not advance by one, or by at least two with header bit 43,
                  or a header repeats
spy               a word differs, the first word is more than four cycles after the command, a
                  packet has a gap or a misplaced ``TLAST``, a word changes without ``TREADY``, a
                  packet is unexpected or wrongly cut, or ``spy_tvalid_o`` is high in the internal
                  reset or the cycle after it
end of test       a frame has not arrived by ``E``, a frame is incomplete or an access is unanswered
watchdogs         no beat for 900 cycles with ``TREADY`` high while a frame is due, or the run goes
                  1,000 cycles past ``E``
files             a line cannot be read, records are out of order, ``E`` is missing, a lane schedule
                  overlaps, ``N`` or ``L`` disagrees with the build, or ``spy.txt`` is missing or
                  short
================  ==================================================================================

The AXI protocol check is made by ``tb_axil_monitor``, which sees only the register port and
``rst_n`` and derives the internal reset itself. It therefore applies to every transfer of every
case, whatever the stimulus planned. Its rules are those of the interface specification
(Registers, AXI4-Lite rules and Reset), and the hold of a presented channel is the AXI4 rule for
the master. A passing run prints the monitor's counts of joint and split writes, held responses,
channels taken in the cycle after a response was taken, and accesses that a reset withdrew or
dropped before their response.

A frame is exact when the output FIFO is empty at its release and ``TREADY`` is high for its 40
beats from T0 + L. Any other frame waits behind another frame or a stall and its time depends on the
stream, which is why it is checked for content and order only. A mismatch names the frame, its line
in ``expect.txt``, its T0 and the beat, and decodes the objects that differ.

A passing run prints ``MEASURE`` lines with the frame counts, the latency range of exact and of
order-only frames against L, and the spacing of exact frames of consecutive events. With
``+min_frames=n`` the run needs n frames. With ``+min_exact=n`` it needs n exact frames, all at L,
and first beats of consecutive events 90 cycles apart.

Reference model
---------------

The model has two layers. The event layer takes one event's raw towers, lane-failure mask and
settings and returns the clusters, jets, sums and header flags bit-exactly. The timing layer runs
cycle by cycle from the stimulus records and decides what the event layer is given and what each
register access, spy command and frame release does.

The event layer lives in ``event.py`` (calibration to frame), ``jets.py`` and ``sums.py``, and the
timing layer in ``block.py``, ``link.py``, ``spy.py`` and ``registers.py``, with the constants in
``build.py`` and the file formats in ``stimulus.py``. ``cases.py`` holds the case builders with
those of the ``*_cases.py`` files and the images of ``events.py``, ``jet_events.py`` and
``jet_layouts.py``. The builders that plan resyncs lay out their slot runs and find the takeover
with ``slots.py``. ``check.py`` and ``jet_check.py`` hold the independent checks, and
``selftest.py`` with ``far_selftest.py`` and ``meeting_selftest.py`` the self-test.

``python3 -m dv.model.expect <stim.txt> <expect.txt>`` computes the expectations of a stimulus
written by hand and reports the accesses that disagree. ``far_study`` counts the far runs and labels
per row of a case, ``far_variants`` counts the events whose frame changes under test bugs in a copy
of the far stage, and ``queue_study`` measures convergence under other queue rules (``QueueVariant``
in ``event.py``), which only the study uses. ``make study-far`` and ``make study-queue`` run the
two studies behind the figures of the architecture notes. ``python3 -m dv.model.limit_search rows``
and ``halves`` derive again the candidate rows and the shared centroid patterns of the limit cases.

Open behaviour
~~~~~~~~~~~~~~

Where the specification leaves a detail open, or the model does not follow a rule to the cycle, the
cases stay clear of it. The timing layer refuses such a stimulus and names the act cycle, which
fails the expansion. An example is a spy command or reset that may meet the end of a readout.

* ``STATUS`` is unchecked in the two cycles after the verdict of the first lock.
* A shadow write or ``CTRL.COMMIT`` while the pending bit may be clearing is allowed only as a ``p``
  write, whose channels may come together or any number of cycles apart. The model takes paired
  writes from the clearing cycle on as accepted and earlier ones as refused. A read or commit of
  a register whose value then depends on the clearing cycle is refused, so the cases write such a
  register again once the bit is surely clear, and the data of a paired write that changes a
  register is never compared. A paired ``COMMIT`` is repeated on each free cycle of the write side
  until the last commit is surely clear, the first of the chain that finds the bit clear counts as
  the commit, no T0 may fall inside the chain, and ``STATUS`` is masked over the chain.
* A read beside a write of another address that changes it returns the value before the write.
* A bit defined only after a window is read masked: ``SPY_STATUS.TRIGGERED`` and ``SPY_EVENT``
  before ``T0+2``, ``OUT_DROPPED`` up to ``T0+L+4``, ``READ_SEL`` outside a readout, ``PHASE``
  before the first lock, ``LOCKED``, ``PHASE`` and ``RESYNC_ACTIVE`` from a resync command to two
  cycles after its takeover (``RESYNC_ACTIVE`` must be set from the third cycle of the search to the
  new verdict), and ``COMMIT_PENDING`` while it may be clearing.
* The first spy word may come one to four cycles after its command.
* A deposit after the first lock, an access presented or acting during reset (other than one
  raised in its last cycle and held until the readies open, or a ``c`` access), a frame left in
  the output FIFO at ``E`` and a spy readout whose last word may come after ``E`` are refused as
  well. The readout is refused for either buffer and under spy backpressure, and the refusal names
  its command cycle.

Independent checks
------------------

The expansion checks all events of a case with checks of its own, and a failure fails the case. The
SciPy labelling and dilation share no code with the sweeps and queue of the model, and
``jet_check.py`` none with its jet finder, while the four extra sweeps of the fixed-point test reuse
the sweep function of the model. An event that the model reports converged is checked with
``scipy.ndimage``:

* The mask is labelled with an 8-connected structure, components touching across the seam (rows 71
  and 0, eta within one) are merged, and each component's final label must be its highest seed
  label.
* ``grey_dilation`` of the seed labels, confined to the mask and wrapping in phi, is iterated to
  stability and must equal the final labels.
* The final labels must be a fixed point, and four more sweeps (forward from the pass-3 break row
  and from row 0, reverse from the pass-4 break row and from row 71) must change nothing.

On every event a brute-force search over the towers, written apart from the model's seed finder,
compares each neighbour by raster order and must give the model's seed positions, seed-overflow
flag and initial labels (``check_seeds``).

An event reported unconverged must differ from the merged components. On all events labels must only
grow from pass to pass and in the queue and stay inside the mask, and the clusters' full-width E
plus the unclustered ET must equal the total ET. Each centroid must be the correctly rounded value
of its weighted sums with halves rounded up, compared in exact fractions.

Each centroid is also compared with a float split that uses exact shares, against the target of
1/16 tower in eta and in phi. A cluster whose weight sum W is at least 1600 weight units (about
0.05 count) must meet it. A cluster with W below 1600 is exempt, because its floored weights can
then move the centroid by more than the 1/32 tower that the rounding leaves. Exempt clusters are
counted and listed but never fail. The centroid line of ``summary.txt`` gives the number of
clusters checked, the largest error among them in eta and in phi, the number beyond 1/16 tower and
the number exempt. The line below it gives the clusters and the largest error in each band of W:
below 1600, 1600 to 32767 and 32768 (one count) and above.

``jet_check.py`` finds the jets again by brute force. It adds 81 shifted copies of the towers for
the window sums and 17 for the cross sums, compares each centre with its 80 neighbours part by part
(window sum, centre ET, cross sum, row bit), adds the area term ring by ring and ranks with a plain
sort. Window sums, candidate count, the 12 jets with full-width J and sat bits, and HT must agree.
Missing ET is compared with a NumPy float sum of the same subtracted rows with exact cosines and
sines:

* ``met`` within 2 counts of ``min(65535, hypot(Xf, Yf))``
* ``met_angle`` within 1024/72 units of ``atan2(Yf, Xf)`` round the circle, compared only where
  ``hypot(Xf, Yf)`` is at least one count, as the accuracy target of the specification states
  (CORDIC, under Energy sums), and such events are counted as not compared

Misses of the centroid and missing-ET targets, and a convergence below its target, are listed in
``summary.txt``. The long-run targets fail on them (Long runs), while the expansion itself fails on
them only with ``--strict``, or on a centroid miss when its case sets the ``strict_centroids``
option.

When the model loads, it steps the sweep schedule row by row and fails if a pass reads a row in or
before the cycle its predecessor writes it, needs its seam row before it is written, or loses a row
to the next event before reading it. It takes a read-to-write depth of 3 cycles per pass and read
starts 41, 38 and 38 cycles after the first write of the pass before for passes 2 to 4. Their first
rows then leave 44, 41 and 41 cycles after those of the pass before, and each row is read 9 (pass 2)
or 16 (passes 3 and 4) cycles before it is overwritten.

``make test-model`` (``python3 -m dv.model.selftest``) runs hand-worked events and timing scenarios
through all stages of the model and the timing layer. It also checks that a corrupted label, a false
unconverged flag, a reordered jet list, a corrupted window sum and a shifted ``met`` make the checks
fail.

The self-tests, the model's own checks and those of the unit generators are Python ``assert``
statements, which ``python3 -O`` and ``PYTHONOPTIMIZE`` remove. The ``dv.model`` package and every
``gen.py`` with such statements therefore exit with an error when assertions are disabled, so
``make test-model``, the case expansion and the unit tests fail instead of passing unchecked.

Unit testbenches
----------------

Each folder in ``dv/unit`` holds ``files.f`` (paths from the repository root), ``tb_<unit>.sv`` and
its benches, and may hold ``gen.py``, which first writes vectors and expectations into
``build/unit/<unit>/out``. The benches run the large and the small build side by side, except
``sort_out``, which has the large build only. Each generator or bench model is written from the
specification without code of the RTL. The ingest, queue and sums folders carry notes of their own
with the case lists and model choices of their benches.

============  ====================  ================================================================
unit          RTL                   what is checked
============  ====================  ================================================================
``ingest``    ``cct_ingest``,       its outputs cycle by cycle against ``gen.py``, and one lane
              ``cct_ingest_lane``   after reset with stale words in its deskew buffer
``front``     ``cct_csr_spy``,      an in-bench model of registers, commits, counters, calibration
              ``cct_calib``,        and pile-up through resets, strobes, bus order and events, and a
              ``cct_pileup``        spy bench of captures and readouts
``sweep``     ``cct_seed``,         seeds and four chained passes over random, seam, plateau,
              ``cct_sweep``         serpentine, dense, full, saturated and threshold images, and six
                                    single passes
``queue``     ``cct_queue``         readout rows, readout start, flag report, and the engine's pops
                                    and occupancy at the close against a plain loop over the window
``cluster``   ``cct_cluster``       64 cluster slots, totals, far-drop flag and tag per event over
                                    shared seeds, seam, far labels, orphan pools and more than 64
                                    seeds
``jet``       ``cct_jet``           jets and candidate count over seam, edge, plateau, failed-lane,
                                    random and key events. ``gen.py`` stops unless its finder, the
                                    model and ``jet_check.py`` agree
``sums``      ``cct_sums``          HT, ``met``, ``met_angle`` and tag per event with jets early and
                                    late, the model checked against float first
``sort_out``  ``cct_sort_out``      328 events against an in-bench reference, with release at
                                    T0 + L, order, drops, ``TLAST`` and ``TLAST`` low while
                                    ``TVALID`` is low. Stalls of one, two and three cycles at each
                                    beat of a frame released into an empty FIFO, and one-cycle
                                    stalls at each beat of two frames held one slot apart. A frame
                                    released into an empty FIFO must send its beats in the first 40
                                    cycles with ``TREADY`` high from T0 + L, and ``TVALID`` must
                                    never be low with ``TREADY`` high inside a frame
============  ====================  ================================================================

The unit tests build in ``build/coverage/unit/<unit>`` with ``--binary --timing --assert``,
``-Wall -Wno-fatal``, ``--x-assign unique --x-initial unique``, ``--unroll-count 1`` and the
coverage counters, and run with ``+verilator+rand+reset+2 +verilator+seed+$(SEED)``. Warnings do not
stop the build, because ``make lint`` is the warning check. The C++ is compiled at ``-O0``, or at
``TEST_OPT`` (``-O1``) for the units in ``UNIT_OPTIMIZED`` (jet, queue). A unit passes when its run
exits 0, prints ``TEST PASSED`` and leaves its coverage file, and ``make test`` fails on a folder
that ``UNITS`` does not list.

Every failed check of a unit bench, its cycle watchdog included, goes through the ``UNIT_FAIL``
macro of ``dv/unit/unit_check.svh``. It prints ``UNIT CHECK FAILED:`` and the message at the start
of a line and ends the run with ``$fatal``, so a bench stops at its first failed check. Errors in
reading the stimulus, vectors or plusargs stay plain ``$fatal`` calls, because no check has run.
Lines that describe a mismatch before the check fails are plain ``$display`` output and carry no
weight. The mutant runner counts a kill on the tag alone (Mutants).

The unit and top-level builds start side by side and compile the same Verilator runtime files.
Where ccache is installed, ``runtime-test`` first builds a one-line model with their flags, so that
the runtime is compiled once and the builds take it from the cache. The mutant runner does the same
with ``runtime-copy`` before its warm-ups.

``stop_cases.sh`` runs cases that the specification ends with an assertion. The sort and output case
``+sums_missing`` withholds the sums of its fourth event, and the run must stop on the design's
assertion after the T0 + L - 24 bound and before T0 + L. Its frame is not checked.

Top-level cases
---------------

A case is a JSON file in ``dv/tests/cases``::

    {"generator": "seed_rows", "seed": 701, "events": 30, "build": "large", "ci": true,
     "options": {}}

``generator`` names a builder in ``dv/model/cases.py``, ``events`` is the count it is asked for
(some builders fix it), ``build`` is ``large`` or ``small`` and ``options`` are the builder's.
``"ci": true`` puts the case in ``make test-top``, and ``"ci": false`` leaves it to
``make test-release`` or a long-run target. A case file without either value fails
``make test-top``, so that no case is left out of every run. A known issue is marked with
``"known_issue": "<reason>"``. Its simulation may then fail without failing the target, which
reports it as ``KNOWN``, while a failed expansion still fails. Such a case leaves no coverage file,
is reported when it passes so that the entry can go, and is also listed among the known issues of
the sign-off notes. No case carries the field.

``python3 -m dv.model.make_case <case.json> <outdir>`` writes ``stim.txt``, ``expect.txt``,
``spy.txt`` and ``summary.txt``, and reads the stimulus back to compare it with its records. A case
begins with a reset, commits its registers before the lock event, drives one slot every 90 cycles
and ends 60 cycles after the last frame. The expansion fails when a slot's lane failures differ from
those the case was built for, or when the model departs from a builder's plan (seed positions, queue
drops and flag, locks and attempts, resync frames). A case that no longer tests what it names
therefore cannot pass.

Builders place each access at its act cycle, either at a given cycle or in the first cycle that
the access before it on the same side leaves free (three cycles plus its stall). An access whose
first channel would be accepted in an internal reset or in the cycle after it goes to the first
cycle in which the readies are open, as the interface specification allows. The expansion fails
when an access placed at a given cycle would have to move because the response before it still
blocks it, since the move can take it off the edge it was placed on (a reset, a T0, a commit, the
end of a capture). A builder may mark such an access free to move with the reason as an argument,
and ``summary.txt`` then lists the move with its reason. No builder marks one. Two accesses on
one side can never act one cycle apart, so where a case needs both sides of an edge it tests them
in different slots or cases, and the builder says so beside the accesses.

The lists below name all case files by feature. A case whose name starts with ``small_`` runs on the
small build and the others on the large build. These 27 are outside CI: ``showers_20k``,
``latency_20k``, ``small_latency_20k``, ``occupancy_10k``, ``occupancy_holdout_10k``,
``seed_soak``, ``small_seed_soak``, ``tie_soak``, ``small_tie_soak``, ``density_soak``,
``small_density_soak``, ``lane_soak``, ``small_lane_soak``, ``small_axi_soak``,
``small_fifo_soak``, ``calibration_table``, ``small_stall_beats``, ``small_stall_tails``,
``small_lock_retry_crossing``, ``small_lock_retry_same_phase``, ``small_lock_retry_shift_later``,
``small_lock_retry_shift_earlier``, ``small_lock_retry_old_boundary``,
``small_lock_retry_old_next``, ``lock_retry_reset_crossing``, ``reset_edges`` and
``stall_chains``. The other cases are in CI. The first five have targets of their own (Long
runs), and ``make test-release`` runs the other 22 on the builds of ``make tb-build`` for every
release.

The last 11 pass and stay out of CI for its time. The port, reset, stall and lock retry cases
written with them that are in CI took 28 s and 22 s of processor time together in two runs of
``dv/tb/run_top.sh`` on the instrumented builds with two workers, against an allowance of about
30 s.
``small_stall_beats`` repeats at the top level the single stalls of the ``sort_out`` unit bench,
``small_stall_tails`` varies the releases behind a frame that ``small_stall_chains`` makes,
``reset_edges`` and ``stall_chains`` are the large-build twins of cases in CI, and the seven lock retry cases differ from ``small_lock_retry_old_t0`` and
``small_lock_retry_resync_crc`` by one or two cycles of window phase or by the kind of fault.

``calibration_table`` also passes and stays out of CI for its time. It expands 112 events of the
whole detector and took 34 s and 42 s of processor time in two runs of ``dv/tb/run_top.sh`` on the
instrumented large build with two workers. Its small twin, in CI, took 11 s and 14 s.

``long_leads`` and ``small_long_leads`` are in CI. Run alone with ``dv/tb/run_top.sh`` on the
instrumented builds with two workers, expansion included, they took 17 s and 9 s of processor
time on a machine shared with a synthesis run. ``lead_resets``, ``small_lead_resets``,
``lead_pairs`` and ``small_lead_pairs`` are in CI as well. Run in the same way on a machine
shared with two layout runs, they took 6 s and 6 s, 4 s and 5 s, 6 s and 7 s, and 4 s and 5 s
of processor time in two runs.

Physics traffic
~~~~~~~~~~~~~~~

* ``showers_ci`` and ``small_showers`` drive Gaussian showers on a soft pile-up carpet under random
  calibration, and ``occupancy_ci`` 200 events of the high-occupancy set.
* ``showers_20k``, ``latency_20k``, ``occupancy_10k`` and ``occupancy_holdout_10k`` are the long
  runs.
* ``saturation`` drives saturated raw words, calibration overflow, blocks above 65535 and masked
  towers, and ``full_scale`` and ``small_full_scale`` the whole detector at full scale, where total
  ET needs bit 24 in the large build and ``et``, ``iso``, HT and ``met`` clamp.
* ``calibration_limits`` and ``small_calibration_limits`` put gains 0 to 0xFFFF and offsets -32768
  to 32767 on lone towers at segment and clamp edges, beside masked saturated towers.
* ``calibration_table`` and ``small_calibration_table`` light every tower, so that each event uses
  every calibration entry, at the lowest and highest raw value of its segment among others. Every
  entry first holds gain 0xFFFF and offset 32767, which saturate every tower. Five more tables
  follow, one per commit, in which each entry takes in turn gain 0xFFFF or 0 with offset 32767 or
  -32768, and gain 1 with an offset that numbers the entry.
* ``mask_limits`` and ``small_mask_limits`` mask every tower, with every reserved bit of the mask
  words set, over saturated and full-scale images. Two whole rings follow, the top ring (the
  highest valid mask bit) among them, with rows 0 and 71 and the even rows of ring 8, and then no
  mask. Both whole rings carry gain 0xFFFF and offset 32767, so each of their towers saturates in
  calibration before the mask clears it. No masked tower may leave energy, a density or a flag.
  The masked towers of ring 8 are raw saturated and must count in its density as soft towers of
  ET 0 beside the soft towers of its odd rows.
* ``pileup_edges`` and ``small_pileup_edges`` put one ring on each density edge at ``PU_CUT`` 200,
  8191, 1 and 0, with soft sums that the reciprocal cuts by one count and a failed lane.
* ``small_settings_limits`` sets ``JET_THR`` and ``HT_THR`` to 65535 against windows of 65535 and
  more, every threshold to 0, the seed and neighbour thresholds to 8190 and ``PU_CUT`` to 8191.
* ``pileup_ceiling`` and ``small_pileup_ceiling`` set ``PU_CUT`` to 8191 and ``JET_THR`` and
  ``HT_THR`` to 0 under full rings of 8190. Every ring then has a density of 8188, or of 8190 where
  eight towers per ring are saturated, and area terms exceed 2\ :sup:`19`. A window whose sum
  equals its area term has J of 0 and is no jet. Rings lit over half the phi range (density 4094)
  subtract more than their dark towers hold, hard rings of 8191 give no density, and a failed lane
  leaves rings without density beside full ones.
* ``density_soak`` and ``small_density_soak`` draw rings of soft and hard towers round ``PU_CUT``
  16, which puts subtracted towers on the thresholds and on 0.
* ``data_limits`` and ``small_data_limits`` (17 events each) gather limits of the event path in
  directed events, described below.

The limit cases follow saturated, full-scale and lattice events with empty ones two and eight
events later, where the cluster banks and the stored jets and sums of an event number are used
again. On a soft carpet that leaves a density of 11 in each of the first 16 rings, towers sit on
``SEED_THR`` and ``NBR_THR`` after subtraction, one count above each and one below ``SEED_THR``,
and a raw tower of 8191 without the saturation bit is subtracted like any other. One event places
15 clusters whose centroids fall exactly half way between two sixteenths of a tower:

* in eta and in phi, towards lower and higher values, and at full scale
* through a far tower three rows from its seed, and through towers shared by two seeds
* across the seam, down to ``phi16`` 1148 and 1139 from row 0, and from row 71 into row 0

The same event holds a column over rows 30 to 66 whose pool goes to the leading seed 36 rows from
the seed of its label, where the phi difference wraps to -36. A failed lane then carries the only
saturated towers of an event, inside jet windows and beside seeds, and no flag or sat bit may
come from them. Two jets sit exactly five towers from a saturated tower, in eta and across the
seam in phi, with J far below 65535 and the sat bit clear. Two rows of the large build hold eight
jet candidates each, one from eta 0 and one up to eta 39, which fills the per-row candidate list
and leaves four of the 16 candidates beyond the 12 jets. A small-build row cannot hold four
candidates (eta 0, 5, 10 and 15), because the window sums at eta 0 and 10 leave the column at
eta 15 empty, and a candidate there cannot then beat its neighbour at eta 14. The small build
gets two rows of three.

At ``SEED_THR`` 8191 and at ``NBR_THR`` 8191 the whole detector stays unclustered, at 8191,
saturated or as a lattice of 8191 and 8100, so that unclustered ET needs its top bit (bit 24 in
the large build, bit 23 in the small one). Single counts at thresholds of zero close the case,
with a seed of 1 that shares a saturated tower with a share of 0, which gives a cluster of E = 0
with its sat bit. The expansion checks each of these outcomes in the model before it writes the
stimulus, and each row of candidates alone must give its planned centres.

Seeds
~~~~~

* ``seam`` puts showers and mask components across the seam with equal towers on both sides, and
  ``plateaus`` equal-ET rectangles, rows and seeds two towers apart.
* ``seed_overflow`` places 60 to 200 isolated peaks, 64 and 65 included.
* ``seed_rows`` and ``small_seed_rows`` fill whole seed rows, seed both eta edges and every row, and
  put the 65th seed in the row of the 64th.
* ``seed_limit`` and ``small_seed_limit`` give 64 seeds in every event and 65 in every third, with
  seeds finishing late and early.
* ``seed_bursts`` and ``small_seed_bursts`` seed rows in bursts at the end, across the seam and from
  row 0, and ``seed_soak`` and ``small_seed_soak`` draw 2,000 layouts of these three kinds.

The seed-row cases drive the seed FIFO of the properties, which takes up to four seeds of a row a
cycle. A row holds at most one seed in two rings (20 large, 8 small) and consecutive rows one in
four, offset by two. Layouts combine full rows, rows seeded on both eta edges, every row seeded,
bursts at the end, across the seam (rows 68 to 71 and 0 to 3 are read twice) and from row 0, and
trims or fills to 64 or 65 seeds. Seeds take ET 41 to 1,999, all equal in one event of four for the
order to fall to the label, over backgrounds of 16 to 40 counts that cannot be seeds and stay out of
the density. A lost, doubled or reordered seed changes a frame, but the FIFO's depth is not seen.

Seed tie rule at the seam
~~~~~~~~~~~~~~~~~~~~~~~~~

A seed beats its eight neighbours in raster order (Seeds and the mask section of the specification).
An earlier neighbour must be strictly lower and a later one lower or equal. A centre in row 0 may
therefore equal its neighbours in row 71, and a centre in row 71 must beat those in row 0. The cases
``closed_plateaus`` and ``small_closed_plateaus`` (19 events each) run these images in both builds
with the thresholds below the plateau values. The expansion compares each event's seeds with the
planned ones, requires one cluster per seed and no unclustered ET, and checks that a seed set one
tie away (a seed dropped, moved to an equal neighbour or joined by one) gives another frame, so the
scoreboard's frame compare pins the seeds:

* every tower saturated, one seed at row 0 and eta 0
* rings of equal towers at one eta, one seed at row 0 of every ring that no equal ring touches
* a ring with one tower one count higher, a seed on that tower and another at row 0 unless the tower
  is in row 71, 0 or 1
* a ring with one tower one count lower, a seed at row 0 unless that tower is in row 0, and one on
  the tower after it unless that is in row 71 or 0
* a plateau one tower wide over rows 70 to 1, seeds at rows 70 and 0 in one component, whose towers
  the split shares between them
* two full rings, one seed at row 0 of the lower eta when they touch and one each otherwise
* a saturated band over all 72 rows, one seed at row 0 and the band's lowest eta
* the band with its seam rows masked, one seed at the first unmasked row after them

``seam_ties`` and ``small_seam_ties`` (13 events each) run the patterns that behave differently at
the seam, each followed by the same pattern rotated to rows 10 to 12 or rows 20 to 37: a saturated
column over rows 70, 71 and 0, a band over rows 60 to 5, a ring with one dark tower, an equal pair
across the seam, and an equal diagonal pair beside a higher tower. The column also goes beside 63
and 64 other seeds, where the last seeds in raster order get no label and the seed-overflow flag and
counter are set, against 64 seeds with the column away from the seam. Two events carry a marker
tower of ET 30 inside one candidate seed's 9x9 box, so that the frame tells the planned seed from
its equal neighbour. Among the seeds past the 64th, some moves cannot be seen at the ports, and
the self-test lists them.

The seed and sweep unit bench (``make test-unit-sweep``) adds twelve seam images after its random
events (every tower saturated, even rings at eta 0, an inner eta and the last eta, rings with one
tower a count higher or lower at the seam and in the middle, the plateau over rows 70 to 1 and two
saturated bands over every row), each with seed positions worked by hand that its generator checks
against its own model. An assertion at the end of ``cct_seed`` checks every seed against the rule
written from the phi numbers of the three rows rather than from the seam flags of the compare.

Sweeps and queue
~~~~~~~~~~~~~~~~

* ``serpentine`` and ``queue_edges`` drive serpentine masks that exhaust the queue, side-buffer
  overflow and unfinished chains.
* ``convergence`` drives hooks across the seam of every pass, one-column lines over rows 0 to 53
  at eta 20, at eta 0 and on the top ring, each seeded at row 53, side fans of 10 and 17 towers,
  the deadline chain and its one-row-longer twin.
* ``deadline`` and ``small_deadline`` run twelve deadline chains back to back, and both engines
  reach the deadline with the last pop in issue cycle 174 (D - 6). The self-test of
  ``make test-model`` checks that cycle on the chain at eta 2 of the large build.
* ``queue_repeats`` and ``small_queue_repeats`` raise towers twice before they issue and raise
  candidates in the staging buffer or the FIFO, and issue all 80 pops, each image on both engines.
* ``queue_overflow`` and ``small_queue_overflow`` overflow the FIFO with candidate ladders (and in
  the large build the staging and side buffer), each pair followed by a probe event.
* In each of these four cases an event leaves FIFO or side-buffer entries at the deadline on
  towers that the event three later, on the same frame copy, pushes again. The expansion fails if
  no such pair is left.

The overflow ladders stack turn units of two rows, each giving NE - 3 candidates that the label
reaches only in pass 4 and raises only through pops, up to 24 units three rows apart. The expansion
checks each planned event against ``OVERFLOW_PLANS`` in ``cases.py`` (the buffers that drop and the
flag). A push is dropped only behind 256 entries and an event makes at most 80 pops, and no drop
changes a frame. The probe after each ladder pair (the deadline chain, or one, two or four units
from row 0) would change if stale entries were left. These cases show clean drops and empty starts,
not the depths. No image we know of fills the small build's staging.

The repeat images come from ``python3 -m dv.model.queue_cases <family> <situation>``, which steps
the model's queue over numbered images and reads its log of raises, pushes and issues.
``QUEUE_REPEAT_IMAGES`` lists each image with its situations, and the expansion fails if one no
longer shows them. All images end unconverged, and their frames check the cycle-exact queue.

Split, properties and far records
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``split_ties`` and ``small_split_ties`` put equal seeds round a seam tower, E = 0 with W of 0 and
  with W below one count, shape and iso at their clamps, towers at the box edges and a sat bit from
  a far tower.
* ``small_seed_centroid`` and ``small_small_seed_centroid`` hold one event in which a seed takes six
  counts, all from towers shared with larger seeds beside a saturated tower, at a weight of 9.2
  counts. The small build has the same towers 24 rings lower.
* ``centroid_mix`` and ``small_centroid_mix`` put small seeds beside large ones and between two of
  them, seeds of equal ET and dense blocks of shared towers into 200 events each. A small seed
  between two large ones ranks third on most of its towers and weighs a fraction of a count.
* These four set ``strict_centroids``.
* ``ring_centroids`` and ``small_ring_centroids`` wrap clusters round the ring, weighted opposite
  the seed.
* ``sort_keys`` and ``small_sort_keys`` put E and J either side of 2^16, 2^17, 2^18 and 2^22 with
  the larger later in raster order, and 64 lone clusters.
* ``tie_soup`` and ``small_tie_soup`` use towers of a few values, on which seeds, shares, energies
  and jet keys tie, and ``tie_soak`` and ``small_tie_soak`` do so over 300 events.
* ``far_records`` drives combs, strips and ladders with many far runs per row, and ``far_worst`` and
  ``small_far_worst`` as many as the eta width allows, with eight and nine far labels per row.
* ``far_slots`` and ``small_far_slots`` give far labels in set orders, label 0 among them.
* ``far_seam`` and ``small_far_seam`` put far towers across the seam from their seed.
* ``far_banks`` and ``small_far_banks`` send event pairs with the leading seeds swapped.
* ``far_unconverged`` and ``small_far_unconverged`` give unconverged events with far towers,
  touching far labels and a pool that no seed carries.
* ``far_seed_limit`` and ``small_far_seed_limit`` place far towers next to seeds past the 64th.

The far images are columns and combs of 20-count towers, below the seed threshold, with seeds of 60
to 400 counts and no pile-up or calibration. The expansion checks what each image was built to show:
the runs and labels of at least 65 rows, the planned label order in at least 25, a far tower across
the seam from its seed, the unconverged flag, more than 64 seeds with a far tower near an unlabelled
one, and different leading seeds within a pair. No small case drops far towers, because a small row
has 16 rings.

Jets and sums
~~~~~~~~~~~~~

* ``jets_seam_centres`` centres peaked jets on each of rows 68 to 71 and 0 to 4, and
  ``jets_seam_plateaus`` lays plateaus of equal window sums across the seam.
* ``jets_edges`` places jets within five rings of both eta edges, and ``jets_plateaus`` equal lone
  towers, equal rectangles and rings round the phi axis.
* ``jets_saturation`` drives saturated towers eight rows apart, J above 65535 and rows that clamp
  ``met``, and ``jets_many`` 13 to 20 lone towers with ties in J.
* ``jets_links`` and ``small_jet_links`` lose lanes by CRC or silence under jets on lane boundaries.
* ``jets_thresholds`` puts J on both sides of ``JET_THR`` 100 and ``HT_THR`` 120 and clamps HT, and
  ``jets_counter`` reads ``CNT_JETS`` at reset, after a write, over a drop and at snapshots.
* ``jets_key`` and ``small_jets_key`` carry the peak key patterns below at ``JET_THR`` 50.
* ``jet_ties`` and ``small_jet_ties`` rank 16 equal candidates with the seam rows first and last,
  equal 12th and 13th, and rows of seven candidates (three in the small build).
* ``small_jets`` mixes the jet events above.
* ``met_edges`` drives mirrored rows, saturated rows 120 degrees apart and round the circle, and X
  and Y at the CORDIC entry shift, and ``small_met_directions`` both axes, the diagonals, the angle
  wrap from 1023.5 to 0 and a vector below one unit.

The key patterns come from ``jet_layouts.py`` with their centres worked out by hand. They are placed
far enough apart that each planned centre's box sees only its pattern, and the expansion stops
unless the model gives the planned centres and no other candidate:

* a lone tower at each eta and on rows 68 to 71 and 0 to 3 gives its own position
* equal towers up to four apart give the earlier one, and five to eight apart the first centre whose
  window holds both
* single counts beside a hot tower do not move its jet, and a flat 3x3 block gives its first tower
  unless one tower is a count higher
* across the seam the row bit decides, and equal towers in rows 71 and 0 give row 0
* a ring lit evenly, a deposit on each fourth row and a saturated detector give one jet in row 0

Lanes, lock and resync
~~~~~~~~~~~~~~~~~~~~~~

* ``links`` and ``small_links`` drive all lane modes, skews 16, 17 and 40, disabled lanes and the
  error counters.
* ``lock`` fails six attempts and then locks with skewed and disabled lanes. ``lock_corners`` opens
  a window 33 cycles after a discard, decides a verdict on an old T0, writes ``LANE_ENABLE`` at a
  window and arms the spy in a resync.
* ``lock_crossing`` and ``small_lock_crossing`` give crossing IDs that differ in the opening cycle,
  the last window cycle and three cycles in.
* ``lock_discard`` and ``small_lock_discard`` fail attempts on a cut frame, a gap and a bad CRC,
  with a good frame set in the failing cycle (no window) and in the next (lock).
* ``lock_retry`` and ``small_lock_retry`` fail an attempt on a gap and lock on the next frame set,
  whose window opens one cycle earlier in the slot phase, with the last lane 4 cycles late. The
  first slot must have every lane good, and ``LANE_SKEW`` and the lane error counters are read
  through snapshots after the failed attempt and after the first and third slots.
  ``lock_retry_partial`` and ``small_lock_retry_partial`` send the failed attempt on some lanes
  only, ``small_lock_retry_disabled`` disables a lane that still sends, two cycles late, and
  ``small_lock_retry_resync`` and ``small_lock_retry_reset`` fail and lock in the search after a
  resync or a reset of an earlier lock, where the skew of a lane that was 3 cycles late before
  must return to 0. ``small_lock_retry_earlier`` opens the failed window one cycle earlier in the
  phase instead. ``lock_retry_crc`` and ``small_lock_retry_crc`` fail lanes of the first slot by
  CRC, which the mask and counters must show for those lanes only.
* The ``failure`` option fails the attempt by a bad CRC (at the trailer) or by a crossing ID that
  differs on a lane two cycles late, and ``shift`` and ``failed_h`` place the two windows.
  ``small_lock_retry_same_phase`` opens both windows at one phase, ``small_lock_retry_shift_later``
  and ``small_lock_retry_shift_earlier`` two cycles apart, ``small_lock_retry_crossing`` one cycle
  later with the crossing fault and ``small_lock_retry_resync_crc`` one cycle later after a resync
  with the CRC fault and a bad CRC in the first slot. ``lock_retry_reset_crossing`` fails by
  crossing ID after a reset with bad CRCs on two lanes of the first slot. In a resync search
  ``small_lock_retry_old_t0``, ``small_lock_retry_old_boundary`` and
  ``small_lock_retry_old_next`` open the failed window at an old slot's T0, at its T0 - 1 and at
  T0 + 1, so that one of the two windows opens at an old slot boundary or the cycle after it.
* ``late_lock`` and ``small_late_lock`` lock 4 cycles late with the skew-0 lane disabled, then
  resync.
* ``lanes_off`` and ``small_lanes_off`` drive ``LANE_ENABLE`` 0, one enabled lane and slots with no
  lane enabled.
* ``lane_enable_walk`` and ``small_lane_enable_walk`` write ``LANE_ENABLE`` at T0 + 40 of every slot
  with its reserved bits set, through all 16 values in the small build and 32 in the large one,
  each followed by its complement. One lane of each slot has a bad CRC and every lane comes 0 to 16
  cycles late. In every other slot a commit acts just before the write, which then lands while it
  is pending. The lane-failure masks, ``LANE_SKEW`` and the lane error counters must follow the
  enables alone.
* ``small_lane_skew`` reads ``LANE_SKEW`` after failing, disabled and late lanes, and
  ``lane_counters`` and ``small_lane_counters`` snap the counters either side of their step at
  T0 + 90.
* ``small_inner_header`` drives mode 8 strobes in and round the window and on the trailer, and
  ``small_lane_period`` gaps, lanes 16 and 17 cycles late and extra headers at the period edges.
* ``stray_words`` and ``small_stray_words`` put a valid word without a start strobe on every lane
  of every slot, the lock frame included (mode 9), in the last cycle before the window, inside it
  ahead of a late header and after the trailer, and send whole frames without the start strobe
  (mode 10), which fail as a missing header and give the spy zero words. They read ``LANE_SKEW``
  either side of its update, at T0 + 89 (the slot before) and T0 + 92 in even slots and at
  T0 + 87 and T0 + 90 (the new offset) in odd ones.
* ``lane_soak`` and ``small_lane_soak`` draw faults of all modes and skews, with spy captures.
* ``resync`` shifts the phase by 1, 45 and 89 cycles, ``resync_calibrated`` does the same under a
  random calibration, and ``resync_corners`` resyncs in a verdict cycle and resets in an attempt.
* ``small_resync_edges`` and ``small_resync_lead`` accept a resync in a T0 and one or two cycles
  before it.
* ``small_resync_quiet`` and ``small_resync_same_cycle`` resync ten cycles before, or in the cycle
  of, the first header of the new phase.
* ``small_resync_deferred`` resyncs two cycles before a takeover, ``resync_takeover`` and
  ``small_resync_takeover`` one cycle before it, and ``small_resync_before_verdict`` in the cycle
  before a resync verdict, which has no effect.
* ``small_verdict_edges`` decides resync verdicts one cycle either side of an old T0.
* ``small_resync_step``, ``small_resync_commits`` and ``small_resync_tables`` commit ``BCID_STEP``,
  settings and tables to apply at resync slots and at a takeover.
* ``small_resync_flags`` sends flagged events just before resync frames, ``small_resync_dark``
  resyncs with all lanes disabled, and ``small_resync_drops`` drops frames round the first resync
  frame.
* ``small_crossing_orbit`` and ``small_crossing_wrap`` take crossing IDs to and past ``ORBIT_LEN``
  and 12 bits with steps of 0, 1000, 4000 and 4095.
* ``status`` and ``small_status`` read ``STATUS`` through lock, resync and reset.
* ``commit_errors`` and ``small_commit_errors`` apply commits at slots whose lanes fail: a new
  ``BCID_STEP`` where one lane still carries the crossing ID of the old step, new gains and
  ``PU_CUT`` where a lane of those rings has a bad CRC, and the old step with a mask row where one
  lane is silent and another carries a wrong lane number.
* ``lock_quiet`` and ``small_lock_quiet`` send good frame sets 31 quiet cycles after the reset and
  after a header, which open no window, and lock on a set 32 quiet cycles after a start strobe on
  a trailer, which failed the attempt before it. A disabled lane shows a header in the cycle
  before that window and another crossing ID in its first cycle, and is enabled in the cycle
  after it. In the window one lane is 16 cycles late, so the verdict falls in the cycle before
  the first slot's window, and two lanes show headers after their frames, the last in the cycle
  before that window. The spy, armed in the search, captures the first slot. The 31-cycle edge
  is then repeated in a resync search.
* ``lock_soak`` and ``small_lock_soak`` draw lock searches of two to five failing frame sets (cut
  frames, lone headers, bad CRCs, crossing IDs, lane numbers, missing and late lanes, extra and
  inner headers, gaps), each timed at the failing cycle of the set before, one or two cycles
  after it, 30 to 33 quiet cycles after the last header or when the lanes are free. The set that
  locks comes in the cycle after a failure where the quiet count allows. Each lock is followed by
  a resync or a reset, and about half the runs commit a ``BCID_STEP`` and ``ORBIT_LEN`` that wrap.
  The expansion fails unless the model locks on the planned sets only.
* ``first_resync`` and ``small_first_resync`` write ``CTRL.RESYNC`` round the first lock after
  eight resets: in the window's first cycle and in the cycle before the verdict (no effect), in
  the verdict cycle, the cycle after it and the cycle before the first T0 (the first slot is a
  resync frame), and in the first T0 (the slot after it is). Two locks have a lane 16 cycles late,
  so the verdict falls in the cycle before the first T0.
* ``takeover_steps`` and ``small_takeover_steps`` take over one and two periods after the new lock
  event under ``BCID_STEP`` 4000 and ``ORBIT_LEN`` 100, where every prediction wraps, and with a
  step committed at the first resync slot.

Registers, commits and reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``registers`` and ``small_registers`` check the address map, reset values, strobes and reserved
  and read-only bits.
* ``setting_extremes`` and ``small_setting_extremes`` write every setting with all 32 bits set, so
  at the top of its field, then at 0 and then at its reset value with every reserved bit set, and
  read each back. Under the top and the zero settings the crossing ID stays at 4095, which
  ``SPY_MATCH`` written with all bits set matches. Writes of all ones to ``ID``, ``BUILD``,
  ``STATUS``, ``SPY_STATUS``, ``SPY_EVENT``, the last ``LANE_SKEW``, the high words of the last
  ``CNT_LANE_ERR`` and of ``CNT_JETS``, and ``CNT_EVENTS`` change nothing.
* ``settings_flip`` and ``small_settings_flip`` commit in every slot, so that every threshold and
  cut flips between 0 and the top of its field from one event to the next, with a calibration
  entry between identity and saturation and a row between unmasked and masked. Up to seven events
  of the other set are then in flight beside each event. The expansion checks that each event gives
  another cluster list, jet list and total ET under the other set, and the events of the zero set
  another HT and saturation flag.
* ``commits`` commits at each cycle of the slot period with ``SLVERR`` probes.
* ``axi`` presents AW and W up to five cycles apart, ``READY`` stalls up to 40 cycles, held
  accesses, and a write and a read every third cycle.
* ``axi_port`` and ``small_axi_port`` hold write and read responses at once, present early reads,
  writes and split writes in both orders, and drop a write accepted in the cycle before ``rst_n``
  falls. After the lock they act one cycle before, at and after T0 with ``STATUS`` reads,
  ``LANE_ENABLE`` writes and commits, and at T0+89 to T0+91 with snapshots against lane-error
  counts and releases and with ``LANE_SKEW`` reads. The expansion fails if it moves any of these
  accesses or no commit is pinned to its slot boundary.
* ``long_leads`` and ``small_long_leads`` present the two channels of a write 65, 100, 300 and
  1,000 cycles apart in both orders, with reads of the written register and ``STATUS`` all
  through each lead and in its act cycle. The leads cross T0s, among them those that sample two
  ``LANE_ENABLE`` writes acting at T0-1 and T0+2, and the applying T0 and copy of a commit. One W
  waits 100 cycles behind a held response before its lead starts. Shadow writes started while a commit is pending are refused
  when they act before the applying T0 and taken into the shadow set when they act after the
  copy. A ``COMMIT`` whose W comes 300 cycles before its AW applies from the first T0 after its
  act cycle, which the boundary check pins. ``rst_n`` falls 1,000 cycles after an AW taken alone
  before the lock and 300 cycles after a W taken alone in traffic, and the next write, with its
  channels in the other order, must act alone with its own address and data.
* ``lead_resets`` and ``small_lead_resets`` take AW or W alone for a planned lead of 65, 300 or
  1,000 cycles and pull ``rst_n`` low in the next cycle, halfway through the lead or three
  cycles before the planned act cycle. Each order meets each of the three points once, and the
  cut writes go to ``LANE_ENABLE`` (a lane off), ``SEED_THR``, a table entry, ``NBR_THR`` and
  ``CTRL`` (``COMMIT`` and ``RESYNC``). ``STATUS`` and the cut register are read through the
  lead. Every reset falls in traffic, 20 beats into the frame of the second slot after the last
  lock, which it cuts. The first write after each reset is taken as the readies open, long
  before the planned act cycle, with its channels in the other order, and the next one has them
  in the order of the cut write. Reads show the cut register at its reset value and both writes
  in place. The block locks again after every reset, and the first slot of each lock gives a
  whole frame, as do the three slots after the last one.
* ``lead_pairs`` and ``small_lead_pairs`` take the first channel of a shadow write or
  ``COMMIT`` in the cycle after a commit's response, while its pending bit is set, and the
  other 65 to 115 cycles later. The writes act from T0-1 to T0+31 around the commit's applying
  T0, with AW first at T0-1 and every third cycle from T0+1, and with W first at T0, T0+30 and
  every third cycle from T0+2. Each acts beside a ``STATUS`` read, and those in the clearing window are
  ``p`` writes. Two of them head a ``COMMIT`` chain, one in each order, after which ``STATUS``
  shows the bit set again and a shadow write is refused. Every commit flips the seed threshold,
  which the boundary check pins. With seed 1 both builds read the bit clear from T0+18 or
  T0+19 of these commits, so in each order some paired writes were refused and some accepted.
* ``wraps`` wraps the event number and the 64-bit counters (deposits).
* ``held_responses`` and ``small_held_responses`` hold responses with ``BREADY`` or ``RREADY`` low
  while what they report changes: ``SLVERR`` writes and reads, a shadow write refused while a
  commit is pending and held past the clearing with a ``COMMIT`` presented meanwhile, and reads of
  ``STATUS``, a setting, ``LANE_SKEW``, ``SPY_STATUS`` and a counter held across a T0, a write to
  the setting, the skew update, an ``ARM`` and a ``SNAPSHOT``.
* ``counter_edges`` and ``small_counter_edges`` snap counters at a release and send ``COMMIT`` with
  ``SNAPSHOT`` while pending.
* ``small_pending_writes`` drives the writes a pending commit allows and refuses, and
  ``pending_pairs`` and ``small_pending_pairs`` drive ``p`` writes and ``COMMIT`` chains round the
  clearing, every third cycle and in three sweeps one cycle apart.
* ``small_commit_dead_slot`` commits at a slot with all lanes disabled or silent.
* ``ctrl_bits`` and ``small_ctrl_bits`` read ``STATUS`` at each phase of the slot, a third of the
  phases in each of three slots, and write ``CTRL`` reserved bits and combined commands.
* ``read_before_write`` and ``small_read_before_write`` read beside writes that change the value,
  and ``verdict_access`` and ``small_verdict_access`` access in the verdict cycle of a lock.
* ``table_reads`` and ``small_table_reads`` read shadow entries through commits and events, and
  write and read one address in one cycle.
* ``reset_tables`` and ``small_reset_tables`` reset into a spy capture and read all entries right
  after it.
* ``small_axi_soak`` draws accesses and strobes under traffic and commits.
* ``reset`` resets twice in traffic with an access in the first cycle after each.
* ``reset_tail`` and ``small_reset_tail`` raise a write and a read in the last cycle of the
  internal reset, which must wait for the first cycle after it, in two resets before the first lock
  and two in traffic: a setting written and read back, ``READ_IN`` to a spy without buffers, a lane
  disabled and ``ARM``. The second reset in traffic is followed by a header in the first cycle
  after it, which restarts the quiet count.
* ``small_reset_transfer`` and ``small_reset_cut_edges`` cut a frame after 15 or 39 beats with
  another queued, with held responses and a readout.
* ``reset_cut_write`` and ``small_reset_cut_write`` reset after one write channel, with accesses
  right after the reset.
* ``small_reset_pending`` resets while a commit waits and while it is copied.
* ``first_commit`` and ``small_first_commit`` commit a new ``BCID_STEP`` and ``SEED_THR`` round
  the first lock after each of four resets: in the verdict cycle and the cycle after it where the
  verdict falls in the cycle before the first T0, and one and two cycles after a verdict 16 cycles
  before it. Only the commit in the verdict cycle acts at once, and ``STATUS`` reads and a shadow
  write six cycles after each commit show its pending bit.
* ``reset_soak`` and ``small_reset_soak`` end runs of one to nine slots with a reset at a random
  cycle, in a lock attempt, inside lane frames, with frames waiting in or leaving the output FIFO,
  in a spy capture or readout, and after a commit of settings, calibration entries and a mask row.
  Each run first reads reset values of a setting, a table entry, ``LANE_ENABLE``, the spy and a
  counter.
* ``port_meets`` and ``small_port_meets`` write and read in one act cycle one table entry, an entry
  and its neighbour, a mask word, ``SPY_MATCH``, ``LANE_ENABLE`` at a T0 and a setting whose write
  and read were both presented while the responses before them waited. A commit follows a table
  write at the earliest cycle and comes in the cycle before a T0, with the next shadow writes at the
  earliest cycle and after the latest end of the copy. Snapshots act in the cycle of a release that
  meets a lane-error count, with a counter read beside it, three cycles later, and in the cycle
  after another release. A table read is held for 150 cycles across a write to its word, a commit
  and the copy, a split write takes W 64 cycles before AW across a T0, and a setting read and a
  commit response are held for 240 cycles across the commit's T0 and copy.
* ``reset_edges`` and ``small_reset_edges`` reset for one, two and five cycles with a response due
  in the cycle ``rst_n`` falls, a read response held into it, a write accepted whole or by one
  channel before it, and a write and a read accepted together in the cycle before it. They pulse
  ``rst_n`` again after one cycle high, in the cycle after the internal reset and in the cycle the
  readies would open. After each reset a write is raised in the last cycle of the internal reset
  (whole, W first or AW first) and a read in the cycle after it, and reads show what the reset
  restored. One reset in traffic cuts a frame that ``TREADY`` holds, and the last one ends with a
  header in the last cycle of the internal reset.
* ``small_reset_drop`` resets after a drop, after which the next frame has no header bit 43.
* ``reset_mid_frame`` and ``small_reset_mid_frame`` reset while a frame is 20 beats out with the
  next one queued, inside a lane frame and a spy capture, with a write and a read response held.
  The next header set comes in the last cycle of the internal reset and must be ignored.
* ``address_decode`` and ``small_address_decode`` write in traffic every unmapped address one
  address bit away from ``CTRL``, ``LANE_ENABLE``, a setting, ``SPY_CTRL``, ``SPY_MATCH`` or a
  table entry, and the byte offsets 1 to 3 of ``CTRL``, ``SPY_CTRL`` and ``LANE_ENABLE``, with data
  that would act there and an uncommitted change in the shadow set. Writes with no byte strobed
  follow on each kind of register.
* ``counter_wraps`` and ``small_counter_wraps`` start every frame counter and every lane error
  counter at 2\ :sup:`64` - 1 and step each past the wrap (deposits), with a silent slot on every
  lane, flagged and dropped frames and a resync frame.

``commits`` carries ``"boundary_check"``, and so do ``address_decode``, ``axi_port``,
``commit_errors``, ``long_leads``, ``lead_pairs``, ``port_meets``, ``spy_commit``,
``mask_limits``, ``calibration_table``, ``setting_extremes`` and ``settings_flip`` in both
builds. Their expansion evaluates the events either side of each settings change under both
sets and fails unless some change alters a frame both one slot early and one slot late. A swap
at the wrong event then changes a compared frame.

Output FIFO and spy
~~~~~~~~~~~~~~~~~~~

* ``backpressure`` holds ``TREADY`` low to drop one and then three frames, and ``release_held``
  and ``small_release_held`` bring it back 39 and 40 cycles before a release.
* ``small_fifo_edges`` and ``small_fifo_toggle`` release with 39 beats free (dropped) and 41 (kept),
  and toggle ``TREADY`` over four frames.
* ``stream_stalls`` and ``small_stream_stalls`` hold ``TREADY`` low inside frames released into an
  empty FIFO, for one cycle at T0 + L + 0, 1, 2, 3, 5, 20, 38 and 39 and one cycle before the
  release, for two cycles from T0 + L - 1, 0, 1 and 2, for three cycles from T0 + L + 0, 1 and 2,
  and in three separate single cycles in each of two frames. The last stalled frame waits behind
  a long stall so that the release two slots later finds exactly 40 beats free and keeps its
  frame, where one more cycle of drain would drop it.
* ``flag_drops`` and ``small_flag_drops`` drop flagged frames three in a row with snapshots, and
  ``small_fifo_soak`` holds ``TREADY`` low in random bursts of 1 to 250 cycles.
* ``small_stall_beats`` stalls one cycle at each of the 40 beats, one frame a slot, and toggles
  ``TREADY`` over a frame from low and from high.
* ``stall_chains`` and ``small_stall_chains`` queue two frames and stall one cycle round the
  boundary between them, toggle ``TREADY`` and stall for one to three cycles at random across such a
  boundary, and run chains of four frames in which the first frame's last beat leaves in the cycle
  before a release. The fourth release then finds 39, 40 and 41 beats free, and a third release 39
  and 41. With 40 free the second stall also starts in the third release cycle or one beat after it,
  and the cycle before the fourth release carries the second frame's last beat, a stall, or a stall
  that goes on through the release. Snapshots in the cycle of a drop and in the cycle after it read
  ``CNT_DROPPED``.
* ``small_stall_tails`` releases frames that find one to five beats of the frame before still in
  the FIFO, with ``TREADY`` then high, toggling from the release cycle or low in it only.
* ``spy`` and ``small_spy`` capture the next event and a crossing ID with lane faults, read out
  under random ``TREADY``, refuse commands and reset in a readout.
* ``spy_corners`` and ``small_spy_corners`` arm before the lock, read at capture edges, strobe
  ``SPY_MATCH`` and wait for a match that never comes.
* ``small_spy_disarm``, ``small_spy_disarm_t0`` and ``small_spy_rearm`` send ``DISARM`` or a second
  ``ARM`` two cycles after the spy event's T0, one cycle after it and in it.
* ``small_disarm_dropped`` disarms and arms round a dropped spy frame, and ``spy_event_commands``
  and ``small_spy_event_commands`` read ``SPY_EVENT`` round commands.
* ``spy_disarm_bits`` and ``small_spy_disarm_bits`` send ``DISARM`` with each other command bit
  while the spy is armed, triggered, captured and reading, which is refused, and ``DISARM`` with
  reserved bits, which acts.
* ``small_cycle_edges`` writes ``LANE_ENABLE`` and ``ARM`` at a T0 and ``DISARM`` at capture edges.
* ``small_spy_queue`` holds spy frames in the FIFO, after a drop and after a wrap.
* ``small_spy_readout`` sends ``READ_IN`` and ``READ_OUT`` in the cycle in which their capture
  ends, which is refused, and again three cycles later, and commands during a readout.
  ``small_spy_corners`` reads both buffers in the first cycle after their capture ends.
  ``small_spy_step`` matches at a ``BCID_STEP`` change, and ``small_spy_hold`` holds an input
  readout for 3,000 cycles.
* ``small_spy_disarm_wait`` and ``small_spy_disarm_drop`` disarm while the spy frame waits in the
  FIFO, and ``small_spy_disarm_drop`` then drops the next frame.
* ``spy_commit`` and ``small_spy_commit`` arm the spy on the crossing ID that a new
  ``BCID_STEP`` predicts at the slot where its commit applies, then arm it with a commit pending
  and commit again after the spy event's T0, which must leave the spy frame on the set before.
* ``held_capture`` and ``small_held_capture`` hold the spy frame by ``TREADY`` at its release,
  inside it or behind the frame before, and read ``SPY_STATUS``, send ``READ_OUT`` or ``DISARM`` in
  the cycle of its last beat and in the cycle after it, and ``ARM`` in the cycle of that beat.
  The model takes the output capture as ended with the transfer of beat 39, held or not.
* ``spy_soak`` and ``small_spy_soak`` (120 slots) arm the spy at random cycles, half of the times
  on a crossing ID, upset some captures with ``DISARM``, ``ARM`` or refused pairs of command bits,
  and read both buffers round the ends of their captures, over late lanes, bad CRCs, bursts of
  output backpressure and random spy ``TREADY``. Commands stay clear of the cycles in which a
  readout may end and in which ``OUT_DROPPED`` may rise.

The sixteen lock, commit, resync, reset and spy cases above from ``lock_quiet`` on are in CI. Each
took 1.5 to 4.2 s of processor time to expand and 0.5 to 9.1 s to simulate on the builds of
``make tb-build``, one at a time, about 90 s in all. They have not been timed on the instrumented
builds.

Long runs
---------

The long runs use the builds without coverage counters, and their targets are the requirements'
figures.

* ``make test-latency`` runs ``latency_20k``, 20,000 mixed events (20 % empty, 20 % high-occupancy,
  the rest showers) with lane errors in 6 % of the slots (CRC, a drop inside the frame, skew 16) and
  a shadow write and commit every 40 slots. It fails on any check, on fewer than 20,000 exact
  frames, on a latency other than L, and on consecutive events not 90 cycles apart.
  ``make test-latency TOP_LATENCY_CASE=small_latency_20k`` runs the same mix on the small build.
* ``make test-showers`` runs ``showers_20k``, 20,000 shower events under random calibration (use
  case 1), with the same requirements.
* ``make test-convergence`` runs ``occupancy_10k``, 10,000 events on a carpet three times as dense
  as the shower set (3 counts per tower centrally, 9 at the eta edges), with 20 showers and 6 jets.
  It fails on any check, when no frame arrives, and when the convergence figure is missing.

Each target also prints the missing-ET lines and the count of far-drop events from ``summary.txt``,
and ``test-showers`` and ``test-convergence`` print the centroid line and the SciPy check. A target
fails if a line is missing or older than the stimulus, if an event is beyond a missing-ET
tolerance, if the centroid of a cluster that is not exempt is beyond 1/16 tower, if the SciPy
check reports a failure, or if any of these lines compared no event or cluster. The lines are
printed even when the simulation failed.
``test-convergence`` appends the convergence figure and the unconverged events to its
``measure.txt`` and fails while convergence is below the 99.9 % target. The frame headers are
compared with the model, and the figure of the model therefore holds for the design.

A second 10,000-event high-occupancy set (``occupancy_holdout_10k``), with the same options and a
generator seed fixed before its first expansion, runs as ``make test-convergence HOLDOUT=1``.

Requirements coverage
---------------------

We traced each requirement of the project and each statement of the interface specification to
the checks that can fail on it. The table names the requirement by its subject. A case name stands
for the case and its ``small_`` twin where one exists, a target for its long run, and every case
runs the checks of the testbench and the expansion described above.

============================  ======================================================================
requirement                   checked by
============================  ======================================================================
fixed latency L               ``make test-latency`` (20,000 mixed events in each build), and exact
                              timing of every exact frame of every case in both builds
one event per 90 cycles       ``make test-latency`` (spacing of 20,000 exact frames), and the event
                              sequence of every case
convergence                   ``make test-convergence`` on both high-occupancy sets (not met)
ET bit-exact                  frame content of every case, ``make test-unit-jet``
centroids, missing ET         expansion checks of every event, ``make test-showers``,
                              ``make test-convergence``, ``make test-latency``, ``met_edges``,
                              ``small_met_directions``
shower clusters               ``make test-showers``, ``showers_ci``, ``small_showers``
jets at the seam and edges    ``jets_seam_centres``, ``jets_seam_plateaus``, ``jets_edges``,
                              ``jets_key``, ``jet_ties``, ``small_jets``, ``make test-unit-jet``
HT and missing ET             ``jets_thresholds``, ``met_edges``, ``small_met_directions``,
                              ``sort_keys``, ``full_scale``
bad links, masked towers      ``links``, ``jets_links``, ``lane_counters``, ``commit_errors``,
                              ``saturation``, ``calibration_limits``, ``mask_limits``,
                              ``lane_enable_walk``, ``make test-latency``
live recalibration            ``commits``, ``address_decode``, ``commit_errors``, ``spy_commit``,
                              ``calibration_table``, ``mask_limits``, ``settings_flip`` (boundary
                              check),
                              ``table_reads``, ``small_resync_tables``
spy frames                    ``spy``, ``spy_corners``, ``spy_event_commands``, the ``small_spy_``
                              cases, ``held_capture``, ``spy_soak``, ``lane_soak`` (outside CI)
lane words and strobes        BFM noise and idle strobes in every case, ``small_inner_header``,
                              ``stray_words``
lock and resync               ``lock``, ``lock_corners``, ``lock_crossing``, ``lock_discard``,
                              ``lock_retry``, ``late_lock``, ``resync``, ``resync_corners``,
                              ``resync_takeover``, the ``small_resync_`` cases, ``lock_quiet``,
                              ``lock_soak``, ``first_resync``, ``takeover_steps``
lane checks, ``LANE_SKEW``    ``links``, ``lanes_off``, ``small_lane_skew``, ``lane_counters``,
                              ``stray_words``, ``small_lane_period``, ``lock_retry``,
                              ``lane_enable_walk``
crossing IDs                  every frame header, ``small_crossing_orbit``, ``small_crossing_wrap``,
                              ``small_resync_step``, ``setting_extremes``, ``takeover_steps``,
                              ``lock_soak``
commit and shadow set         ``commits``, ``pending_pairs``, ``small_pending_writes``,
                              ``verdict_access``, ``table_reads``, ``counter_edges``,
                              ``lead_pairs``, ``first_commit``
register map and strobes      ``registers``, ``address_decode``, ``ctrl_bits``,
                              ``read_before_write``, ``setting_extremes``
counters and snapshot         ``counter_edges``, ``counter_wraps``, ``wraps``, ``lane_counters``,
                              ``jets_counter``, ``flag_drops``
``STATUS``                    ``status``, ``ctrl_bits``, ``verdict_access``
AXI4-Lite rules               the AXI monitor in every case, ``axi``, ``axi_port``,
                              ``held_responses``, ``read_before_write``, ``port_meets``,
                              ``long_leads``, ``lead_resets``, ``lead_pairs``
reset of the block            reset check in every case, ``reset``, ``reset_mid_frame``,
                              ``reset_cut_write``, ``reset_tail``, ``small_reset_transfer``,
                              ``reset_tables``, ``small_reset_pending``, ``small_reset_drop``,
                              ``reset_edges``, ``long_leads``, ``lead_resets``,
                              ``reset_soak``
output stream and FIFO        stream sink and scoreboard in every case, ``backpressure``,
                              ``release_held``, ``small_fifo_edges``, ``flag_drops``,
                              ``stream_stalls``, ``stall_chains``
spy commands and readout      ``spy``, ``spy_disarm_bits``, ``small_spy_readout``,
                              ``small_spy_disarm``, ``small_cycle_edges``, ``small_spy_queue``,
                              ``held_capture``, ``spy_soak``
calibration and pile-up       ``calibration_limits``, ``calibration_table``, ``mask_limits``,
                              ``pileup_edges``, ``pileup_ceiling``, ``small_settings_limits``,
                              ``density_soak`` (outside CI)
seeds                         seed check of every event, ``seed_overflow``, ``seed_rows``,
                              ``seed_limit``, ``closed_plateaus``, ``seam_ties``, sweep unit bench
sweeps and queue              ``convergence``, ``deadline``, ``queue_repeats``, ``queue_overflow``,
                              ``serpentine``, sweep and queue unit benches, ``formal-queue_engine``
split, far records, clusters  ``split_ties``, ``ring_centroids``, the ``far_`` cases,
                              ``sort_keys``, ``tie_soup``, ``data_limits``,
                              ``small_seed_centroid``, ``centroid_mix``, cluster unit bench
jets and sums                 ``jets_`` cases, ``jet_ties``, ``met_edges``, jet and sums unit
                              benches
SciPy and invariants          expansion checks of every event and of the long runs, each pass of
                              the sweep unit bench against the model
proofs                        ``make formal``
corner cases                  ``seam``, ``plateaus``, ``closed_plateaus``, ``serpentine``,
                              ``seed_overflow``, ``saturation``
============================  ======================================================================

These have no check, or none in CI, for the reasons given:

* The small build has no 20,000-event shower run, since use case 1 names no build. Its clusters
  are compared on ``small_showers`` and the other small cases.
* ``STATUS`` in the two cycles after the first verdict and round a resync, and the first spy word
  within its four cycles, are left open by the specification and masked.

Coverage
--------

``make coverage`` merges the coverage files of the unit tests and the CI top-level cases, which run
on instrumented builds with assertions on and leave one file per passing run in
``build/coverage/data/seed<seed>``. A test runs again only where its file is missing or older than
its sources, and the top-level files count only with a stamp written after all CI cases passed.
``dv/coverage/report.py`` prints the report and lists the missed points in
``build/coverage/uncovered.txt``.

* A line point is a block of statements, and each arm of an ``if`` or ``case`` is a point.
* A branch point is one side of a ``?:``. Toggle coverage is off.
* A cover point is a cover statement (``cover property``, ``cover sequence`` or an immediate
  ``cover``), hit when it holds at an edge outside reset.

A point counts as hit when any instance hit it in any test, and only files in ``rtl/`` count. Cover
points count by file and line, because Verilator names every unlabelled cover of a file ``cover``
and their counts would otherwise be pooled. The report finds every cover statement in the RTL
outside comments and strings. The target fails below 90 % of lines or of branches in total
(``COV_MIN``), on a cover statement without a label, on a cover point not hit or missing from the
data, on a cover point of the data without a statement in the source or with another name, on an
instantiated file with ``always`` blocks and no points, and on a missing or unreadable build, run
or file. The release of a frame without its sums is not counted, because the sort and output stop
case leaves no data.

Exclusions in ``dv/coverage/exclusions.txt`` give kind, files, pattern and reason, and one that
removes no point fails the target. They remove the ```ifndef SYNTHESIS`` blocks of ``rtl/*.sv``
(assertion and cover code, not synthesized) and the functions that run only at elaboration to set
parameters or constant tables: ``crc_state_taps`` and ``crc_data_taps`` in ``cct_ingest_lane``,
``recip_values`` in ``cct_pileup`` (the lookup stays counted), ``layer_level`` and ``layer_span`` in
``cct_sort_out_bitonic``, and ``ring_position``, ``read_lag``, ``read_start`` and
``overwrite_margin`` in ``cct_sweep``. ``ring_step`` runs in each cycle and stays counted.

============================  ================================================================
cover point                   holds when
============================  ================================================================
``cover_seam_cluster``        a queue readout label of row 71 is also found beside it in row 0
``cover_plateau_seed``        a seed equals a later neighbour (``cct_seed``)
``cover_seam_tie_seed``       a seed in row 0 equals a neighbour in row 71 (``cct_seed``)
``cover_seam_tie_loss``       a row-71 maximum is stopped only by an equal tower in row 0
                              (``cct_seed``)
``cover_budget_exhausted``    the queue reports an unconverged event
``cover_seed_overflow``       the seed finder reports more than 64 seeds
``cover_saturated_tower``     a calibrated row carries a saturated tower
``cover_lane_failure``        the ingest reports a failed lane
``cover_frame_dropped``       the output drops a frame for want of room
``cover_spy_backpressure``    ``spy_tvalid_o`` is high while ``spy_tready_i`` is low
``cover_commit_at_boundary``  a pending commit is applied at T0
============================  ================================================================

The cover points sit in ``cct_top``, except the three of ``cct_seed``.

Proofs
------

``make formal`` runs all ``.sby`` files in ``dv/formal`` with SymbiYosys (``formal-<proof>`` for
one), reading the RTL through ``read_slang`` with ``SYNTHESIS`` defined. Each harness drives its
unit, states the environment as assumptions and checks the properties, with helper invariants, as
immediate assertions. The proofs are unbounded and must each close by k-induction at the depth given
below. A failed, undecided or timed-out proof (240 s wall clock, 600 s for ``queue_copies_large``)
or one that does not build fails the target. So does a pass whose SymbiYosys result file lists no
assertion, because a design without one is proved trivially.

The order harnesses share ``cct_row_order``, which joins ``cct_row_source`` (events at free start
cycles at least a slot apart, rows in consecutive cycles, free data) to ``cct_order_ref`` (the
stream the unit must give) and gives the phi of each row, halo rows included. The ingest harness
uses ``cct_order_ref`` alone, with its T0 pulses as first rows. Each harness asserts the valid bit
in each cycle and ``first`` and ``last`` on each valid row. The tag is checked whole on each
valid row, except by the sweep and ingest harnesses, which check it on the first row of an event. No property reads data,
and the proofs hold for any towers and labels. They run at eta 4 on Yices.

==================================  =====  =========================================================
proof                               depth  properties
==================================  =====  =========================================================
``ingest``                          5      T0s at least a slot apart and numbered since reset, the
                                           72 rows of each T0 once from T0 + 17 (one lane)
``calib``                           5      each row three cycles after it entered
``pileup``                          5      the 88-row replay of each event once, 77 cycles after its
                                           first row
``seed``                            5      the 72 label rows and 72 delay-line rows once, from 11
                                           cycles after the first replay row, and the seeds of
                                           every row by the raster-order rule (4 eta, free towers)
``sweep_pass1`` to ``sweep_pass4``  5      the 72 rows once, the first 44, 41, 41 and 3 cycles after
                                           the first input row
``split_delay``                     5      readout rows one cycle after the final labels, one event
                                           pulse per event, banks in turn with bank 1 first
``jet``                             20     one jet list per event, 102 cycles after its first replay
                                           row
``sums``                            26     one result per event in order, three cycles after its
                                           jets, HT with the missing ET of its own event
==================================  =====  =========================================================

==================  =====  =========================================================================
proof               depth  properties
==================  =====  =========================================================================
``queue_engine``    12     at most 80 pops per event, no issue after window cycle D - 6, no frame
                           write after D - 4, the window closed at D - 1, and nothing held outside
                           it
``queue_copies``    4      engines and the three copies taken in turn, none still held, the readout
                           reading closed copies only, and the final labels leaving at window cycle
                           D in order with their own event number
``sort_out``        4      each frame released at T0 + L - 1 in order, pushed whole with 40 beats
                           free and dropped whole otherwise, ``TLAST`` on beat 39, not pushed into a
                           full FIFO, on the stream at T0 + L when the FIFO is empty, and ``TVALID``
                           high in every cycle in which the FIFO holds a beat
==================  =====  =========================================================================

``queue_engine`` and ``queue_copies`` run at eta 4 with a 32-entry FIFO, and as ``_small`` and
``_large`` at eta 16 and 40 with the 256-entry FIFO, all on Yices. ``sort_out`` runs on the small
build (L = 630) on Bitwuzla, because Yices did not close that induction in time, and its cluster
beats are a Yosys cut point on the frame RAM's read data, because they do not steer the release.

The three ``queue_copies`` proofs cut their model down to the cone of the checks before ``prep``.
No property reads the labels, but Yosys keeps a multi-bit register or mux whole while any of its
bits is read, which kept the frame copies and the engines' label logic in the model.
``splitcells`` cuts such cells into the slices that are read, and ``opt_clean`` then removes every
bit that no assertion or assumption depends on. The removed logic cannot reach a check, so each
proof is unchanged. A fault planted in a copy of the harness (the reference copy counter starting
at 1 after reset) fails ``queue_copies_large`` on the same assertion with and without the cut. The
same step gave no gain on ``sums``, ``jet``, ``sort_out`` and the three ``queue_engine`` proofs,
which keep their scripts. The cells are those of the model that the solvers read, and the times are
those of ``make formal-<proof>`` alone on a shared machine.

======================  ============  ===========  ===============  ==============
proof                   cells before  cells after  wall time (s)    processor
                                                   before, after    time (s)
                                                                    before, after
======================  ============  ===========  ===============  ==============
``queue_copies``        11,969        516          11, 6            13, 5
``queue_copies_small``  26,701        552          29, 14           38, 15
``queue_copies_large``  56,241        624          66, 34           93, 38
======================  ============  ===========  ===============  ==============

Before the cut, ``queue_copies_large`` spent about 50 s building its model in Yosys (the read and
``prep`` of about 143,000 cells, then the model passes of SymbiYosys) and about 20 s in its two
solver processes. With it, the read, ``proc`` and ``splitcells`` of the whole netlist take about
30 s and everything after them about 4 s.

Each property also exists as concurrent SVA in its unit, run by the unit test and by
``make test-top``. The ingest's SVA take each T0's number as the previous plus one, because the wrap
tests deposit a start value, and the sums' SVA drop the offset, because the unit test drives jets
before their missing ET. ``cct_top`` follows the first row of each event at eleven boundaries and
requires consecutive event numbers and first rows at least a slot apart. The clusters are checked
for order only, because the properties take a data-dependent time. These are not proved:

* the queue's labels, candidates and pushes against the cycle rules (the unit test compares them)
* the beat order through the output FIFO's RAM (simulation compares the beats)
* the finalize order of ``cct_props`` and the path in which HT waits for a late missing ET, which
  assertions check in simulation
* the ingest's lock search, deskew and CRC, which the proof leaves free
* reset under traffic, and the order proofs at eta 16 and 40

Mutants
-------

``dv/mutants/mutants.tsv`` lists deliberate test bugs with id, unit, class, file, line, old and new
text, the test that must catch the row and an optional waiver. ``dv/mutants/draw.sh`` draws rows
with ``shuf`` seeded by ``SEED`` from the units' RTL outside the assertion sections. A line
qualifies when it holds an operator of a fixed list. It is a control line when it names control
state (valid, count, pointer, pending and the like) and a data line otherwise, and its first
operator is swapped for its partner (``==`` and ``!=``, ``&&`` and ``||``, ``>=`` and ``>``, ``+``
and ``-``, ``1'b1`` and ``1'b0``, ``&`` and ``|``). ``PER_CLASS`` rows of each class are drawn,
``FILL=1`` draws one row on each unit file without one and ``SINCE=<revision>`` draws only from
lines changed since then. Each draw is committed before any of its rows runs, ids are not reused,
and the table's history lines record the draws. A row on a file without a bench names the bench that
instantiates it.

``make mutants`` runs ``dv/mutants/run.sh`` in CI:

* Each test named by a selected row must pass on the unchanged tree. A unit test keeps its coverage
  data file only after a full pass, its stop cases included, so a pass is that file beside a log
  with ``TEST PASSED``. A pass newer than the RTL, the bench and the Makefile is reused, so in CI
  the runs of ``make test`` serve. The rows of a unit whose test fails are not run.
* For each unit an unchanged copy is built as the faulted copies are (``unit-bin-<unit>``, ``-O0``,
  one job) and run, and kills in that unit count only if it passes and prints no kill mark.
* Each row is applied to a copy of the tree, never to the product, and the named bench runs until
  it ends, which its first failed check does at once.
* A run is a kill only if it ends with a nonzero status and its log holds a kill mark. There are
  two: a line that starts with ``UNIT CHECK FAILED:``, which the benches print for a failed check
  or their cycle watchdog (Unit testbenches), and Verilator's
  ``%Error: rtl/<file>:<line>: Verilog $stop`` after a failed assertion or ``$fatal`` in the RTL.
  No other line counts, whatever words it holds, and the runner stops before any row if a file of
  ``rtl/`` or ``dv/unit`` other than ``unit_check.svh`` holds the tag.
* A build error, a plain ``$fatal`` of a bench (stimulus it could not read), any other nonzero end
  without a mark and a wall-clock time-out (``MUTANT_TIMEOUT``, 900 s) are errors. A run stopped by
  Verilator's ``DIDNOTCONVERGE`` before any check is a survivor.
* The target fails on a survivor without a waiver, an error, more than two waived rows, or fewer
  results than rows selected (``IDS`` selects rows).

``make mutants IDS=32 JOBS=2`` on an empty build tree runs the jet baseline, the jet warm-up and one
copy in 136 s of wall time and 131 s of processor time.

A row whose test is ``eqy`` is closed by ``dv/mutants/eqy/<id>-*.eqy``, which read the tree as gold
and the faulted copy as gate with hierarchy kept. Each proof must pass within ``MUTANT_EQY_TIMEOUT``
(300 s) and ``MUTANT_EQY_MEMORY`` (2 GB), otherwise the row survives. Row 69 widens the queue
engine's FIFO drop test to equality when a pop leaves in the same cycle, where the fallback write
count equals the push count, and is proved on the engine with its submodules as black boxes. Row 74
changes how ``cct_div`` sizes a numerator as wide as the quotient, which no instance is, and is
proved on one divider of each kind (the split's divider and the phi, eta and shape dividers of the
final properties). Both are proved in both builds.

The row 74 proofs read ``cct_div`` alone under ``dv/mutants/eqy/divider_top.sv``, not the cluster.
Before each proof ``dv/mutants/eqy/config.py`` elaborates ``dv/unit/cluster/cluster_wrap.sv`` of
each tree in slang with ``divider_probe.sv`` bound to every divider, and passes the widths that the
probe prints for the instance named in the template to that side's read. The payload struct becomes
a vector of the same width, because the divider only delays it. The module, its outputs, the
partitioning and the ``sat`` strategy (temporal induction of depth 2) are those of a read through
the cluster, which took about 24 s for each side of each proof. A look-up that does not find the instance leaves the row a
survivor. Row 69 already reads only the engine, its package and its two submodules.

After ``memory_map`` each array of ``cct_div`` is a flop per stage and a mux tree for each read. The
tree of an array of 12 words has 16 leaves, and the four past the last word have no driver, so the
eta, phi and shape proofs (12 stages) warned of 2,824 to 6,240 undriven wire bits on each side. The
split's divider (8 stages) and the row 69 engine had none. eqy turns an undriven net into x. It
takes an x in gold as don't-care and gives an x in gate a free value in every cycle (eqy
documentation, Equivalence and X-Propagation), so an x that reached a compared net in gold would
loosen the proof. None did, because every read of these arrays has a constant index. Every select of
the trees is a constant, and once eqy had folded constants the only x left in the miter of each
proof were its own comparisons with x. Each template now folds constants with ``opt_expr -keepdc``
right after ``memory_map``, which removes the dead leaves without taking them as don't-care, and the
gold read ends with ``check -assert``, so that an undriven net left in gold stops the proof and the
row survives. The folding also takes the last word of ``den_q`` and ``remainder_q``, which no stage
reads, out of the compared nets.

``make mutants-eqy-check`` plants the faults of ``dv/mutants/eqy/planted.tsv`` in copies of the
tree, runs the proofs named in each row and fails unless every proof ends as the row expects. It is
not part of CI. The eta, phi and shape proofs are those of the large build, whose dividers have the
same widths as the small build's.

===================  ===================================================  ===============  =========
fault                change                                               proofs           expected
===================  ===================================================  ===============  =========
``quo_early``        quotient taken from the second-last stage            eta, phi, shape  fail
``den_stage``        each stage takes the divisor of stage ``stage/2``    eta, phi, shape  fail
``payload_first``    each stage takes the payload of stage 0              eta, phi, shape  fail
``remainder_skip``   each stage stores the remainder it was given         eta, phi, shape  fail
``quo_beyond``       quotient read from word 15 while stage 0 is idle     eta, phi, shape  fail
``quo_beyond_gold``  the same change in gold instead of gate              eta              gold read
                                                                                           stops
``remainder_long``   remainder array of 16 words, which is equivalent     eta, phi, shape  pass
``fifo_room``        row 69's engine drops a push only beyond the room    69, both builds  fail
                     plus two
===================  ===================================================  ===============  =========

All 21 proofs ended as expected in ``make JOBS=2 mutants-eqy-check``, which took 215 s of wall
time and 351 s of processor time. Note that the Yosys read takes an index past the end of an array
of 2\ :sup:`n` words as a word of the array, where SystemVerilog reads x. ``quo_beyond`` therefore
runs on the 12-stage dividers only, because on the split's divider word 15 is word 7 and the fault
proves equivalent.

We measured the two rows with ``taskset -c 0,1 make JOBS=2 mutants IDS="69 74"`` on a shared
machine, so wall times vary with its load. The processor time is the sum of eqy's own figure over a
row's proofs, and it leaves out the slang look-ups, which take about a second for each proof.

===  ======  =============  ==================
row  proofs  wall time (s)  processor time (s)
===  ======  =============  ==================
69   2       120            77
74   8       125            88
===  ======  =============  ==================

The whole target took 126 s of wall time and 181 s of processor time (user and system), with its
baseline tests already passed. An earlier run without the folding after ``memory_map`` took 198 and
261 s, with 162 and 197 s of wall time and 108 and 130 s of processor time for rows 69 and 74. Row
69 has no array to fold, so its difference is the load of the machine. With the cluster read for
each side the target took 331 and 470 s, with 203 and 330 s of wall time and 122 and 333 s of
processor time for the two rows.

A waiver states why no test can catch the row. Row 4 is equivalent, because mirrored box offsets add
the same columns. Row 26 leaves a combinational sum unassigned. Verilator cannot settle the model
and ``make elab`` rejects the latch. ``make mutants-relocate`` moves a row whose text stands on
another line and removes a row whose text is gone, with a history line for each.

Gate-level checks
-----------------

``make gate`` runs synthesized netlists with the ASAP7 RVT cell models from
``$FLOW_HOME/platforms/asap7/verilog/stdcell``. A netlist started from X must leave reset with all
control outputs known, and the small-build netlist must pass a top-level case. The models have zero
delay, and these runs check function and reset, not timing.

====================  ====================================  ========================================
target                netlist                               what runs
====================  ====================================  ========================================
``gate-flops``        none                                  a flop chain on both sets of flop models
``gate-self``         ``synth-unit`` netlist of             reset check with reset withheld, which
                      ``cct_ingest``                        must see X
``gate-units``        ``synth-unit`` netlists of            reset check for ``GATE_CYCLES`` (200)
                      ``GATE_UNITS``
``gate-small-units``  each kept small-build unit alone      reset check, also of the units inside
                      (``GATE_PARTS``)                      ``cct_queue``
``gate-top-unit``     one of those (``GATE_UNIT``) in the   ``GATE_CASE`` (``small_registers``)
                      RTL top
``gate-top-units``    each of ``GATE_TOP_PARTS`` in the     ``GATE_CASE``
                      RTL top
``gate-small``        whole small build (``GATE_NETLIST``)  reset check for ``GATE_TOP_CYCLES``
                                                            (700)
``gate-top``          whole small build                     ``GATE_CASE``
====================  ====================================  ========================================

``make gate`` runs all parts but ``gate-top-unit``, each even after an earlier one failed, and fails
if any fails. It does not start the whole synthesis, and a missing or stale netlist fails
``gate-small`` and ``gate-top``, which run under ``GATE_MEM_GB`` (20) GB per process.

``dv/gate/reset_check.py`` runs a netlist in ``dv/gate/gate_reset_tb.v`` in Icarus on the platform's
models, with flops and macro words starting at X. ``rst_n`` falls 0.5 ns after the start, stays low
for 8 rising edges of a 2.5 ns clock and rises at a falling edge, and inputs are held at 0 except
the ready inputs, which ``dv/gate/units.txt`` holds high. From the first rising edge after the
release, the control outputs listed there are sampled at each falling edge, and one X or Z bit
fails. An output written ``name@valid`` is checked only while its valid is 1, which we use for flags
and tag fields without reset. ``TLAST`` and the AXI responses are checked in each cycle. Inputs are
idle in ``gate-small-units``, which makes that check weaker than the one on the whole netlist.

The ``fakeregfile`` macros use our model ``dv/gate/gate_regfile.v``, one wrapper per size from the
Liberty pin list, because the platform's model does not compile in Icarus and would OR write data
into the old word. A write with ``wen_in`` stores the bits under ``wmask_in``, a read with
``ren_in`` returns the old word and without it holds, everything starts at X, and X on an enable or
address makes the words or the read data X. This is the read behaviour of ``cct_ram_1r1w``, on which
the tiling relies. A real macro must hold its read data the same way.

The Verilator runs read our edge-triggered flop models in ``dv/gate/gate_flops.v`` in place of the
platform's, because there a platform flop can take the value that another flop produced on the same
edge. Set wins in ``DFFASRHQNx1``, and ``gate-flops`` must pass on both sets of models. Latches,
scan flops and clock gates have no model.

``gate-top`` builds ``tb_top`` with ``-DCCT_SMALL -DCCT_GATE`` from ``cct_pkg``, the netlist and the
models, and ``CCT_GATE`` turns a ``D`` record into a failure because the netlist has no such
registers. ``gate-top-unit`` puts one unit's netlist into the RTL top through a stand-in from
``dv/gate/unit_shim.py``, which leaves out the sweeps because all four passes would get one pass's
netlist. Both verilate one process per kept unit (``GATE_HIER=1``, ``GATE_BLOCK_JOBS`` side by
side). Verilator 5.052 flattens a block whose module name is escaped, and the netlist modules are
read under a plain name, each non-word character replaced by an underscore, and the build stops if
two names collide or the modules differ from the netlist's ``parts.txt``.

Running
-------

The checks run from the ``Makefile`` at the repository root, which includes ``dv/tb/top.mk``, and
writes under ``build/``. CI runs ``.ci/run``, which installs its Debian and PyPI packages, stops if
a tool is missing and runs ``make -k`` on ``lint``, ``elab``, ``test``, ``formal``, ``coverage`` and
``mutants`` in that order with as many jobs as there are cores.

====================  ==============================================================================
target                runs, and passes when
====================  ==============================================================================
``lint``              ``check-tables`` (``rtl/cct_sums_trig.sv`` against ``rtl/gen/trig_table.py``),
                      then Verilator ``--lint-only -Wall`` with ``dv/lint/verilator.vlt`` and slang
                      ``-Werror`` on both builds, and slang ``-Werror`` on the top-level testbench
                      of each build. The table must match and no tool may warn
``elab``              Yosys ``read_slang``, ``proc``, ``flatten`` and ``check -nolatches -assert``
                      on both builds. No latch, loop, undriven used net or multiply driven net
``test``              ``test-top``, ``test-startup`` and all unit tests
``test-model``        the model's self-test
``test-top``          ``test-model``, then the cases with ``"ci": true`` on the instrumented builds,
                      which must pass and leave their coverage files. At least one case must be
                      marked
``test-startup``      ``STARTUP_CASES`` (``registers``, ``small_registers``) on the instrumented
                      builds from each start-up seed of ``STARTUP_SEEDS`` (3), which must pass
``test-latency``      ``latency_20k`` (Long runs)
``test-showers``      ``showers_20k`` (Long runs)
``test-convergence``  ``occupancy_10k``, ``occupancy_holdout_10k`` with ``HOLDOUT=1``, or
                      ``TOP_CONVERGENCE_CASE`` (Long runs)
``test-release``      every case with ``"ci": false`` except the five long runs, on the builds of
                      ``tb-build``
``coverage``          the merge and report of Coverage
``formal-<proof>``    one proof, and ``formal`` all of them
``mutants``           the mutant runner, ``mutants-relocate`` the table's relocation and
                      ``mutants-eqy-check`` the planted faults of the proofs (not in CI)
``gate``              the gate-level checks, each part also on its own
``synth-unit``        Yosys and OpenSTA on one unit at ``PERIOD`` (2500 ps), slow corner, RAMs as
                      flops, failing on a missing report section or negative setup slack. ``synth``
                      maps both whole builds with RAM macros
``pnr-unit``          the stock OpenROAD flow on one unit with ``syn/pnr/config.mk`` and
                      ``syn/pnr/constraints.sdc``. ``syn/pnr/summary.py`` exits 1 on an unrouted
                      net, a DRC violation, a latch or negative slack at either corner, and 2 on a
                      missing or unparsed report. ``pnr`` runs ``PNR_UNITS`` (not in CI)
``format-check``      ``verible-verilog-format --verify`` on ``rtl`` and ``dv``, which must change
                      nothing (not in CI)
``tb-build``          the top-level binaries without coverage counters, and ``unit-bin-<unit>`` a
                      unit binary as the mutants build it
``study-queue``       ``queue_study`` with every queue variant on ``occupancy_10k``, printed into
                      ``build/study/queue.txt`` (not in CI)
``study-far``         ``far_study`` on ``occupancy_10k``, ``showers_20k``, ``latency_20k`` and
                      ``far_worst``, printed into ``build/study/far.txt`` (not in CI)
====================  ==============================================================================

A top-level target expands its cases into ``build/cases/<case>`` and runs them on ``JOBS`` workers,
the largest first. A case passes only if the run exits 0 and prints ``TEST PASSED``, and a failed
expansion, a missing file or binary, or a run longer than ``TB_TIMEOUT`` (4 h) fails it. Logs and
``measure.txt`` go to ``<dir>/logs/<target>``. ``TB_DIR`` and ``TB_CASES`` move the binaries and
expanded cases so that two runs can share a checkout. Cases outside CI, or any other set, run with
the runner on the builds of ``make tb-build``::

    dv/tb/run_top.sh <target> <case> [<case> ...]
