# Queue unit test

The testbench runs the large and the small build of `cct_queue` side by side, each against a
vector file from `gen.py`. The generator holds its own model of the queue window, written from
the Queue section of the interface specification as a plain cycle loop. It presents the rows,
issues pops, performs each pop at once, and makes the pushes and staging entries at the end of
each cycle. It does not share code or structure with the RTL.

Every event is checked on these points:

- all 80 readout rows, in the order 68 to 71, 0 to 71, 0 to 3, with `index`, `first`, `last`,
  `phi` and the tag on the first row
- the readout start, which must fall in window cycles 90 to 92 counted from the first row at the
  queue input (the RTL starts at 91)
- one flag report per event, with slot `seq[2:0]`, the model's unconverged bit and no other flag
- the pop count and the entries left in the FIFO, the side buffer and the staging buffer at the
  window close, read inside the queue
- whether the input rows keep the invariants of a reverse sweep, compared with the queue's own
  check that qualifies its fixed-point assertion

Events follow each other 90 cycles apart, and a few later. The event number starts at `0xfffa`
so that it wraps during the run.

## Cases

| group | what it exercises |
|---|---|
| `raw_random` | random masks and labels that no sweep produces, FIFO and side drops, the budget |
| `swept_random`, `showers`, `plateau` | random masks, showers and ET plateaus (some across the seam) taken through the seed rule and the four sweeps |
| `seam_snake` | snakes across rows 70, 71 and 0, with side-buffer pushes and pops on the seam rows |
| `serpentine_converged_last81` to `84` | a snake whose last pop issues in cycle 81 to 84 and converges |
| `serpentine_window_raise81` to `84` | a snake whose last raising pop issues in cycle 81 to 84, so the window closes with work queued |
| `walk_budget_converged`, `walk_budget_unconverged` | parallel walks that converge with exactly 80 pops, and ones that need an 81st |
| `fifo_full_*`, `stage_full_no_fifo_drop` | falling label staircases that fill the FIFO, the staging buffer or both |
| `side_full`, `seam_row0_over_row71` | row 70 over an unlabelled row 71, and row 0 over row 71 |
| `boundary_*` | inputs picked because a near miss of one rule changes the result (see below) |
| `empty` | no mask |

The generator stops with an error if it cannot find a case for one of the groups above, and it
writes a table of per-event statistics to `queue_cases.txt`.

The boundary cases come from a search. For each candidate input the model is run once as
specified and once with one rule moved by a step: the last cycle that sends row 71 aside (70 and
72), the first side-buffer issue cycle (73), the staging entry placed before the cycle's pushes,
the budget (79 and 81) and the pop-to-push delay (2 and 4). An input is kept if the labels, the
flag or the pop count differ.

## Notes

- The specification leaves open whether a staging entry at the end of a cycle sees the buffer
  before or after that cycle's pushes. We take it after the pushes, in the model and the RTL, and
  `boundary_stage_entry_first` tells the two readings apart.
- The depths of the FIFO (256) and the side buffer (16) cannot be seen at the ports. An entry
  that finds either full has more entries ahead of it than the pops left can reach (80 per event,
  13 for the side buffer), and the event is unconverged either way. The staging depth (8) is
  hard to see for a similar reason, and the search found no input where a depth of 7 or 9
  changes the labels, the flag or the pop count. The occupancy check at the window close covers
  all three.
- The FIFO head is issued without the check that its rows are written, since every entry meets
  the rule from the cycle after its push. An assertion in the RTL checks this, and no test can
  tell the check's presence from its absence.
- The fixed-point assertion in the RTL applies only when the input keeps the reverse-sweep
  invariants (uniform mask runs, no row below a neighbour in the row presented before it). The
  `raw_random` and some boundary inputs do not, and for them a converged result need not be a
  fixed point.

## Results

| check | target | result |
|---|---|---|
| unit test | `make test-unit-queue`, SEED 1 to 5 | TEST PASSED, 52 large and 34 small events |
| synthesis alone, ASAP7 RVT SS, 2.5 ns | `make synth-unit UNIT=cct_queue` | worst slack 926.7 ps, 377,168 cells, 50,692 µm² |

The worst path of the pop pipeline, from the bank addresses through the frame read, forwarding
and compare to the raise flags, arrives at 1,451.7 ps. That figure comes from an extra OpenSTA
query on the `synth-unit` netlist, with the same constraints, through the nets `nb_raise`.
