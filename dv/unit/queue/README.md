# Queue unit test

The testbench runs the large and the small build of `cct_queue` side by side, each against a
vector file from `gen.py`. The generator holds its own model of the queue, written from the
Queue section of the interface specification as a plain loop over the 180 window cycles of one
event. It presents the rows in pass-4 order from break row 30, issues pops, performs each pop at
once, makes the pushes and staging entries at the end of each cycle, and judges the flag by the
fixed-point rule on the final labels. It shares no code or structure with the RTL. Its sweeps
for the swept cases follow the Sweeps section with break rows 0, 30, 66 and 30. Cases that aim
at the break are placed relative to pass 4's break row, so they follow it if it moves.

Every event is checked on these points:

- all 80 readout rows, in the order 68 to 71, 0 to 71, 0 to 3, with `index`, `first`, `last`,
  `phi` and the tag on the first row
- the readout start, 181 cycles after the first pass-4 row at the queue input, and one row per
  cycle after it
- one flag report per event, 262 cycles after the first pass-4 row, with slot `seq[2:0]`, the
  model's unconverged bit and no other flag
- the engine that closes (events alternate between the two), its pop count and the entries left
  in its FIFO, side buffer and staging buffer at the window close, read inside the engine

Events follow each other 90 cycles apart, and some later (91, 93, 97, 130, 181, 270 and 451
cycles). The event number starts at `0xfffa` so that it wraps during the run, which also checks
that the frame copy does not follow the event number.

## Cases

| group | what it exercises |
|---|---|
| `raw_random` | random masks and labels that no sweep produces, FIFO and side drops, the budget |
| `swept_random`, `showers`, `plateau` | random masks, showers and ET plateaus taken through the seed rule and the four sweeps, some centred on the break rows 30 and 31 and on the seam rows 71 and 0 |
| `break_snake` | snakes across rows 29 to 31, with pushes into row 30 sent aside and pops beside the break |
| `deadline_done_171` to `174` | a walk whose last raising pop issues in cycle 171 to 174 and completes the labels |
| `deadline_cut_171` to `174` | a walk whose last raising pop issues in cycle 171 to 174 with raises still owed at the deadline |
| `budget_done`, `budget_cut` | parallel walks that converge with exactly 80 pops, and ones that need an 81st |
| `budget_done_last_raises`, `budget_cut_last_raises` | the same with the 80th pop raising towers whose own pops never come |
| `fifo_full_*`, `stage_full_no_fifo_drop` | rising label staircases that fill the FIFO, the staging buffer or both |
| `side_full` | the second row over an unlabelled break row, 40 pushes into the 16-entry side buffer |
| `last_over_first` | the last row presented (31) over the first (30), the only compare across the pass-4 seam |
| `idle_entries` | a labelled row between two unlabelled ones, converged with entries left at the deadline |
| `stuck_in_row` | two labels in one mask run with nothing above or below, unconverged with no queue work |
| `boundary_*` | inputs picked because a near miss of one rule changes the result (see below) |
| `empty` | no mask |

The eight deadline cases come back to back, so each engine runs to its deadline while the other
does the same. The generator stops with an error if it cannot find a case for one of the groups
above, or if the list lacks a converged event with entries left, an unconverged event with
entries left, an unconverged event with nothing left or a pop that raises a tower whose earlier
push a full FIFO dropped. The large build's list must also raise a tower whose push a full side
buffer dropped. It writes a table of per-event statistics to `queue_cases.txt`.

The boundary cases come from a search. For each candidate input the model is run once as
specified and once with one rule moved by a step: the last cycle that sends the break row aside
(70 and 72), the row sent aside (29 and 31), the first side-buffer issue cycle (73), the
compare of the last row with the first, the staging entry placed before the cycle's pushes, the
budget (79 and 81), the last issue cycle (173 and 175), the pop-to-push delay (2 and 4), the
neighbour order, and the staging depth (7 and 9). An input is kept if the labels, the flag, the
pop count or an occupancy at the close differ.

## Notes

- The FIFO head is issued without the check that its rows are written, since every entry meets
  the rule from the cycle after its push. An assertion in the RTL checks this, and no test can
  tell the check's presence from its absence.
- The depths of the FIFO (256) and the side buffer (16) cannot change the labels. An entry that
  finds either full has more entries ahead of it than the pops left can reach. The occupancy
  check at the close covers them.
- The RTL compares its flag with a fixed-point check over the whole frame copy in every event,
  so a wrong flag fails both there and against the generator.

## Results

| check | target | result |
|---|---|---|
| unit test | `make test-unit-queue`, SEED 1 | TEST PASSED, 66 large and 47 small events |
| synthesis alone, ASAP7 RVT SS, 2.5 ns | `make synth-unit UNIT=cct_queue` | worst slack 887.8 ps, 582,841 cells, 78,380 µm², 83,329 flops |

The worst path of the unit is the pop pipeline, from the bank addresses through the owner
select, the frame read, forwarding and compare to the raise flags. It arrives at 1,601.1 ps in
engine 1 and 1,570.0 ps in engine 0 (pass 4 breaking at row 30). The per-engine figures come from
an extra OpenSTA query on the `synth-unit` netlist, with the same constraints, through the nets
`nb_raise` of each engine.
