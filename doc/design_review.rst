Design review
=============

The plan was reviewed twice before design work, by reviewers who had no part in it and worked
from the requirements and the plan alone. Each row below is a fault they showed with a concrete
case, the fix now in the design or the specification, and the test or run that covers it. A row
whose covering test does not exist yet says so.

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
     - Pile-up replays 88 rows (64 to 71, 0 to 71, 0 to 7), with rows 0 to 7 copied aside during
       the main replay. The clustering path starts at row 71.
     - The replay order across back-to-back events in the front-end unit test
       (``make test-unit-front``). Jet unit test (``make test-unit-jet``), both builds against a
       NumPy implementation of the jet rules: showers centred on every phi from 68 to 4, single
       towers whose equal window sums form plateaus across the seam, and back-to-back events
       with no idle cycle between replays. The top-level cases ``jets_seam_centres`` and
       ``jets_seam_plateaus`` (``make test-top``) compare the whole frame with the model.
   * - 2
     - With lane 0 down during lock, lane 1 supplied the first header and T0 came 4 cycles late,
       so lane 0 failed for good on its return. One spurious start strobe after the quiet gap did
       the same to every lane.
     - high
     - Lock only on an event in which every enabled lane shows one header within 17 cycles with
       the same crossing ID, its own lane number and a good CRC, with retry. Lock state and
       phase are readable.
     - Ingest unit test (``make test-unit-ingest``): lock with a lane disabled, spurious start
       strobe, reset released in the middle of an event's headers, T0 checked in each.
   * - 3
     - A serpentine mask was reported converged with a raise still in the pop pipeline, and late
       pushes landed in the next event's FIFO.
     - high
     - Issue stops at cycle 84 so every push lands by cycle 89. The event is unconverged if the
       FIFO, side buffer or staging is not empty or a push was dropped. Queue state belongs to
       one event.
     - Queue unit test (``make test-unit-queue``) with serpentine masks ending at every pipeline
       phase, and the fixed-point assertion on every converged event.
   * - 4
     - A candidate in row 70 raised a row-71 tower whose neighbourhood needs row 0, written
       last, and the head waited about 65 cycles.
     - high
     - Row-71 pushes made before row 0 is written go to a side buffer served from cycle 72.
     - Queue unit test seam cases, and the convergence run on the high-occupancy set
       (``make test-convergence``).
   * - 5
     - A resync with a 50-cycle phase shift put two events 50 cycles apart, so they met in the
       first sweep and shared the queue.
     - high
     - The old timer runs until the verdict. The new one takes over at its first T0 at least 90
       cycles after the last old T0, and the slots between give empty resync frames.
     - Ingest unit test, resync with phase shifts of 1, 45 and 89 cycles.
   * - 6
     - Single copies of the seed table and pool accumulators let event n+1 overwrite seed
       positions and pools that event n still needed.
     - high
     - The seed table is no longer kept from seed time. Seed positions, ET and box sums are taken
       from the final-label readout, and all per-event state of the split and properties is
       banked by event parity.
     - Cluster unit test (``make test-unit-cluster``), back-to-back dense events with different
       seeds under the same labels.
   * - 7
     - A commit at T0 of event n+1 changed the table while row 71 of event n was still in
       calibration.
     - medium
     - Calibration copies the shadow tables when the first row of the committed event reaches
       it, using the bank bit in the event tag.
     - Front-end unit test, copy on the bank change, and the top-level ``commits`` case with a
       commit at every cycle of the slot period (``make test-top``).
   * - 8
     - Equal-ET seeds sharing a tower could not apply "ties to the lower label" with only a seed
       flag, and the seam reversed the order.
     - medium
     - The delay line carries every seed's own label and ranking is by (ET, own label).
     - Cluster unit test, equal-ET pairs on and across the seam.
   * - 9
     - Two parity copies of the queue frame left under ten cycles between the end of event n's
       readout and event n+2's first write.
     - medium
     - The readout runs in window cycles 91 to 170, and its reads of a copy end 11 cycles before
       event n+2 writes it. An elaboration check in the queue holds the margin.
     - Elaboration check in the queue, and the full-rate runs.
   * - 10
     - A saturated tower made 81 window sums equal at full scale, so the tie rule moved the jet
       four towers and deleted a neighbouring jet.
     - high
     - Window sums stay at full width for the local-maximum test and the area subtraction.
       Saturation applies only to the reported ET and its flag.
     - Jet unit test (``make test-unit-jet``): saturated towers at phi 20 and 28 give both jets
       on their own towers with the sat bit set and J above 65535, in both builds, and a band of
       saturated rows gives full-scale window sums of 663,471. The top-level case
       ``jets_saturation`` (``make test-top``) compares the whole frame with the model.
   * - 11
     - A commit described both as a copy and as a bank switch gave different tables after a
       partial update.
     - high
     - A commit copies shadow to active and the shadow keeps its contents, so a partial update
       changes only what was written.
     - Front-end unit test, and the top-level ``commits`` case, in which every commit changes one
       gain and one mask row on top of the earlier ones (``make test-top``).
   * - 12
     - In an unconverged event, far towers could carry a label no seed carries, so their ET
       reached no cluster and was not unclustered either.
     - high
     - A pool whose label no seed carries goes to the seed with that own label.
     - Cluster unit test, orphan pool, with the ET balance assertion.
   * - 13
     - A readout with two halo rows computed shares at the seam without all competing seeds, so
       a 30-count tower gave 50 counts.
     - high
     - The readout is rows 68 to 71, 0 to 71 and 0 to 3 (80 rows), and shares are computed for
       rows 70 to 1 with full context.
     - Cluster unit test, seeds at rows 68 and 0 sharing a tower at row 70.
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
