# Energy sums unit test

The testbench runs the large and the small build of `cct_sums` side by side, each against a
vector file from `gen.py`. The generator computes HT, the row sums, X and Y and the CORDIC
directly from the Energy sums section of the interface specification, with plain Python
integers and no code shared with the RTL. It also checks the model against two float
references before any simulation starts:

- the CORDIC alone, against the exact polar form of the integer X and Y, within 0.6 counts and
  0.6 angle units for every event
- the whole computation, against a float sum with exact cosines and sines, within the accuracy
  target of the specification (2 counts, 1024/72 angle units, the angle compared where the float
  vector is at least one count)

Either check failing fails the test. The generator prints the worst errors of every group.

For every event the testbench drives the 88-row replay with its tag on the first row, random
unsubtracted towers and random event numbers on rows where they must not be read, then the 12
jets at the event's jet cycle. It checks:

- one result per event, in event order, with HT, `met`, `met_angle` and the whole tag
- no result for an event cut by the reset, and no result that was not expected
- the result no later than 4 cycles after the jets and no later than 120 cycles after the
  replay start, whichever comes later

Replays start 90 cycles apart, with a few longer gaps. Jets come between 89 and 510 cycles after
the replay start, in event order, so most arrive during the replay of a later event and some
before the missing ET of their own event is ready. The event number starts at `0xfff6` so that
it wraps. A reset is applied for three cycles in the middle of one replay, while jets of earlier
events are still due, and the next event starts in the first cycle after it with event number 0.

## Cases

| group | what it exercises |
|---|---|
| `zero` | an empty event, with and without jets |
| `single_row` | one tower in each of the 72 rows, and a saturated row every fifth phi |
| `saturated` | every tower saturated, half the detector saturated, all rows but one saturated |
| `triple` | three saturated rows 120 degrees apart, so the float vector is zero |
| `tiny` | two single towers half a turn apart or nearly, and a pure Y vector |
| `wrap` | vectors just below phi 0, so the angle rounds from 1023 up to 0 |
| `sparse`, `moderate`, `dense`, `balanced` | random towers at 2, 10 and 60 percent occupancy, and every tower between 2000 and 6000 |
| `cancelling` | rows of saturated towers drawn until the vector falls below the magnitude clamp, where table rounding weighs most |
| `ht_edge` | jets at, just above and just below the HT threshold, and an invalid slot |
| `ht_saturate` | HT sums above 65535 and just below, single jets and groups of four on powers of two |
| `late`, `early`, `gap` | jets 510 cycles after the replay start, jets right after the replay, longer gaps |
