# Corundumite-CT

Corundumite-CT is a level-1 calorimeter clustering and jet trigger processor in SystemVerilog. It
takes a 72 (phi) by 40 (eta) tower image every 90 cycles of one 400 MHz clock on ten 64-bit input
lanes, grows topological clusters from seeds by four sweeps and a bounded queue, splits and
measures them, finds jets and the energy sums, and sends up to 64 clusters, 12 jets, HT and
missing ET to the global trigger L = 630 cycles after the event's first input row. A
small build (72 by 16 towers, four lanes) shares the RTL, the schedule and L.

```
 lanes x10 ─► cct_ingest ─► cct_calib ─► cct_pileup ─┬─► cct_seed ─► cct_sweep x4 ─► cct_queue
  (64 bit)   deskew, lock,   16-segment   density,   │   3x3 maxima   fwd, rev,      two engines,
             CRC-32, tag     gain/offset  88-row     │   labels       fwd, rev       9 banks, flag
                 │                        replay     │      │                             │
                 │                                   │      └─ delay line ─► cct_cluster ◄┘
                 │                                   │              split, properties │
                 │                                   ├─► cct_jet ──┬───────────┐      │
                 │                                   │             │ jets      │      │
                 │                                   └─► cct_sums ◄┘           │      │
                 │                                          │                  ▼      ▼
                 │                                          └─────────────► cct_sort_out ─► AXI4-Stream
                 ▼                                                        bitonic sort,     (128 bit)
 AXI4-Lite ◄─► cct_csr_spy ◄── lane ports, output stream                  frame at T0+L
 spy (64 bit) ◄──┘  registers, tables, counters, spy buffers
```

## Features

- Ten lanes (four in the small build) with deskew up to 16 cycles, lock, resync under traffic and a
  64-bit CRC-32. A failed lane is zeroed for its event only, and the timing does not move.
- Calibration per ring (16 segments of gain and offset) with a tower mask and shadow tables, and
  pile-up density per ring, subtracted per tower and per jet area.
- Seeds as 3x3 local maxima with a tie rule by raster position, also across the phi seam.
- Four overlapped sweep passes (breaks at rows 0, 30, 66 and 30) and a queue of 80 pops on two
  engines with a 180-cycle deadline. An event is flagged unconverged exactly when its final labels
  are not a fixed point.
- Sharing between the two leading seeds within two towers, far towers merged into eight label slots
  per row, and cluster ET, centroids in 1/16 tower, shape and isolation.
- Jets from 9x9 window sums with a key of window sum, centre tower, cross sum and row bit, and a top
  12 at T0+199. HT, and missing ET by a 12-step CORDIC from generated tables, at T0+202.
- Bitonic sort and a fixed 40-beat output frame at T0+L through a two-frame FIFO.
- AXI4-Lite registers with snapshot counters, and spy buffers of one event's lane frames and output
  frame. The register map is in the interface specification and the C header in
  `sw/include/cct_regs.h`.

RTL and its file lists are in `rtl/`, testbenches, model, cases, proofs, coverage, mutants and
gate-level checks in `dv/`, the documents in `doc/`, synthesis and layout scripts in `syn/` and the
register header in `sw/include/`.

## Building and testing

The test command is `.ci/run`. It installs its Debian and PyPI packages (GNU make, ccache, g++,
Perl, Python 3, NumPy, SciPy), checks that Verilator 5, slang, Yosys with `read_slang`, SymbiYosys
with Yices and Bitwuzla, and Verible are on `PATH`, and runs `make lint`, `make elab`, `make test`,
`make formal`, `make coverage` and `make mutants` on a clean checkout with as many jobs as the
machine has cores, printing the wall and processor time of each. Synthesis, layout and the
gate-level runs are outside CI and need OpenROAD-flow-scripts in `$FLOW_HOME`.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds, slang on the testbench, and the generated table against its generator |
| `make elab` | Yosys reads both builds and fails on latches, loops, undriven or multiply driven nets |
| `make test` | the model's self-tests, all unit testbenches and the top-level CI cases against the reference model, and two short cases again from a second start-up seed |
| `make formal` | SymbiYosys proofs of event order from the ingest to the sums, the queue budget, deadline and ownership, and the fixed release |
| `make coverage` | line, branch and cover-point coverage of the RTL under the unit tests and the top-level CI cases |
| `make mutants` | each row of `dv/mutants/mutants.tsv` against the unit testbench named in its row, or an eqy proof where the row names one |
| `make test-latency` | 20,000 events of mixed traffic (empty, high-occupancy, showers, lane errors, commits) |
| `make test-showers` | the 20,000-event shower run of use case 1 |
| `make test-release` | every top-level case outside CI except the long runs (soaks, lock retry phases, stall and reset edges), run for each release |
| `make test-convergence` | the high-occupancy set of 10,000 events (the second set with `HOLDOUT=1`), with the list of unconverged events |
| `make synth` | Yosys and OpenSTA on both whole builds at 2.5 ns, ASAP7 slow corner, with RAM macros |
| `make synth-unit UNIT=<module>` | Yosys and OpenSTA on one unit at 2.5 ns, ASAP7 slow corner, RAMs as flops |
| `make sta-ports UNIT=<module> SIZE=large\|small` | Yosys and OpenSTA on one unit at a build's size with the port delays of the layout SDC, setup, hold, recovery and removal at the slow and fast corners |
| `make pnr` | the stock OpenROAD flow on each unit in `PNR_UNITS` to a routed layout at 2.5 ns, timed at the slow and fast corners |
| `make pnr-unit UNIT=<module>` | the same on one unit |
| `make pnr-clock UNIT=<module> [PNR_DIR=<folder>]` | reads a routed unit and gives, at both corners, the earliest and latest clock arrival at its registers and at its flops with an asynchronous reset, and the skew between timed pairs |
| `make gate` | gate-level reset checks in Icarus and the case `small_registers` in Verilator, on unit netlists and on the whole small-build netlist of `make synth-small` |

## Measured results

Every figure comes from the make target beside it, run with seed 1. Targets are the requirements'
figures. No release is marked (known issues). The `make test-top`, coverage, formal, mutant and CI
time figures come from one `.ci/run` on a clean clone with the RTL, testbenches and test scripts of
this commit. The five long runs ran on this RTL, one after another with `JOBS=2` beside other work on
the machine. They took 37 and 23 min of wall time for `make test-latency` in the large and the
small build, 35 min for `make test-showers` and 17 and 19 min for the two `make test-convergence`
sets, with no process above 0.8 GB. Both `make test-latency` runs were repeated on the register
accesses as now placed, with the same figures, in 68 and 25 min beside other work.

| target | requirement | measured | make target |
| --- | --- | --- | --- |
| latency | at most 640 cycles, no variation | L = 630 in both builds on every bit-exact frame of the 206 CI cases, variation 0. Of the 7,147 frames 6,958 are bit-exact, 181 are checked for order only where their cases plan output stalls, and 8 are cut by a reset on purpose | `make test-top` |
| latency, long run | 20,000 events of empty, dense, error and register-write traffic | L = 630 on all 20,000 frames, variation 0, every frame bit-exact, with 383 CRC errors, 387 drops inside a frame, 397 lanes at skew 16, 500 commits and 2,178 register writes under traffic | `make test-latency` |
| latency, long run, small build | 20,000 events of empty, dense, error and register-write traffic | L = 630 on all 20,000 frames, variation 0, every frame bit-exact, with 417 CRC errors, 409 drops inside a frame, 390 lanes at skew 16, 500 commits and 1,797 register writes under traffic | `make test-latency TOP_LATENCY_CASE=small_latency_20k` |
| throughput | one event per 90 cycles | One frame every 90 cycles over 20,000 consecutive frames in each build, none lost or duplicated | `make test-latency`, `make test-latency TOP_LATENCY_CASE=small_latency_20k` |
| shower clusters (use case 1) | 20,000 shower events bit-exact at constant L | 20,000 of 20,000 frames bit-exact, L = 630, variation 0, one frame every 90 cycles, every event converged | `make test-showers` |
| cluster, jet and sum ET | bit-exact against the model | every cluster, jet, HT and missing-ET field of the 6,958 exact frames of the CI cases, both builds | `make test-top` |
| jets, unit | bit-exact against an independent implementation | 509 jets of 100 events (lone towers at every eta and seam row, equal pairs, repeating patterns, eta edges, plateaus, saturation, more than 12 candidates, failed lanes), both builds | `make test-unit-jet` |
| convergence, `occupancy_10k` (generator seed 202), the set that chose the sweep break rows | at least 99.9 % on the high-occupancy set | 99.87 % (9,987 of 10,000), not met, and `make test-convergence` fails on it, with the 13 unconverged events listed. All 10,000 frames bit-exact, L = 630, variation 0, one frame every 90 cycles | `make test-convergence` |
| convergence, `occupancy_holdout_10k` (generator seed 5393), a second set that chose nothing | at least 99.9 % on the high-occupancy set | 99.80 % (9,980 of 10,000), not met, and `make test-convergence HOLDOUT=1` fails on it, with the 20 unconverged events listed. All 10,000 frames bit-exact, L = 630, variation 0, one frame every 90 cycles | `make test-convergence HOLDOUT=1` |
| far-tower energy | every far tower reaches its component's leading seed | far drop in 0 of each 10,000 high-occupancy set, 0 of 20,000 shower events and 0 of the 20,000 mixed events of each build, every frame bit-exact | `make test-convergence` (both sets), `make test-showers`, `make test-latency` (both builds) |
| centroids | within 1/16 tower of a float model | 15-bit weights: 0 beyond 1/16 tower of the 4,729 and 4,485 clusters of `centroid_mix` and `small_centroid_mix` (largest 0.0312), checked strictly, with 22 and 27 exempt clusters of weight below 1600 units (all of weight 0), and the review event of `small_seed_centroid` within target in both builds | `make test-top` |
| centroids, long runs | within 1/16 tower of a float model | 0 beyond 1/16 tower of the 289,561 and 289,146 clusters of the two high-occupancy sets (largest 0.0313 and 0.0312) and of 52,942 shower clusters (largest 0.0312), with 3, 2 and 0 exempt clusters of weight below 1600 units (all of weight 0) | `make test-convergence` (both sets), `make test-showers` |
| independent clustering check | SciPy labels and iterated `grey_dilation` agree, one more sweep changes nothing | 0 failures on the 9,987 and 9,980 converged events of the two high-occupancy sets, on all 20,000 shower events and on the 19,997 converged mixed events of each build | `make test-convergence` (both sets), `make test-showers`, `make test-latency` (both builds) |
| missing ET | magnitude within 2 LSB, angle within one table step | worst 0.502 counts and 0.587 angle units (one step is 14.2) over both high-occupancy sets, the showers and the mixed sets of both builds, none beyond either target, against NumPy float sums with exact cosines | `make test-convergence` (both sets), `make test-showers`, `make test-latency` (both builds) |
| cases outside CI | a test that has passed keeps passing | 21 of 21 pass: the soaks of seeds, ties, density, lanes, register accesses and FIFO stalls, the lock retry phases, the reset edges and the stall chains, 11 min of wall time with `JOBS=3` | `make test-release` |
| coverage | 90 % of lines and branches, every cover point hit | 98.8 % of lines (745 of 754), 98.7 % of branches (999 of 1,012), all 11 cover points, five exclusions with reasons | `make coverage` |
| formal | ordering, ownership, nothing lost, progress within a bound | 18 unbounded proofs pass by k-induction (depths 4 to 26) | `make formal` |
| mutants | every row caught or proved equivalent, at most two waived | 92 rows, 88 caught by their unit test, 2 proved equivalent by eqy, 2 waived with reasons, none survived | `make mutants` |
| CI time | half an hour | 2,185 s of wall time and 8,296 s of processor time on eight cores, beside one layout in detailed routing on six of them and a long run, every target passing. Wall and processor time per target: lint 52 and 94 s, elab 256 and 318 s, test 839 and 3,559 s, formal 209 and 588 s, coverage 15 and 14 s, mutants 814 and 3,723 s. Not met (known issues) | `.ci/run` |

## Synthesis

`make synth` elaborates a whole build once, maps each kept unit in its own Yosys process with the
kept units below it as black boxes, tiles each RAM over 4,096 bits onto `fakeregfile` macros and
times the joined netlist in OpenSTA. Timing is pre-layout with ideal clocks, at 2.5 ns on data
pins at the ASAP7 RVT slow corner. Recovery and removal are timed from the reset synchronizer's
last stage to every flop at the slow and the fast corner, on the reset tree model of the
architecture notes (Reset), with the fast corner in a second OpenSTA run. The figures below are
from the RTL before the register stage of the AXI4-Lite port, timed by a script that still left
the paths from the synchronizer to layout. Neither build has been synthesized since, so the
whole-design recovery and removal checks have not run yet.

| build | cells | flops | macros | worst setup slack | run time, peak memory | make target |
| --- | --- | --- | --- | --- | --- | --- |
| small | 1,523,315 | 211,922 | 114 `fakeregfile` | +639 ps (`cct_queue_engine` 0) | Yosys 31 min on two parts at a time, 2.0 GB per part; OpenSTA 3 min, 5.2 GB | `make synth-small` |
| large | 2,909,729 | 392,981 | 225 `fakeregfile` | -263 ps, not met (register write into the calibration shadow table, below) | Yosys 106 min on four parts at a time, 3.1 GB per part; OpenSTA 7 min, 9.9 GB | `make synth-large` |

Cells include the macros and leave out the kept units below. Slack is the worst setup slack of
the unit's endpoints.

| unit | small: cells | flops | macros | slack | large: cells | flops | macros | slack |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `cct_ingest` | 30,203 | 5,346 | 0 | +1,436 ps | 72,702 | 12,948 | 0 | +1,449 ps |
| `cct_calib` | 118,262 | 20,199 | 0 | +829 ps | 291,667 | 49,839 | 0 | -263 ps |
| `cct_pileup` | 46,367 | 3,924 | 4 | +1,030 ps | 92,958 | 4,320 | 22 | +1,021 ps |
| `cct_seed` | 10,312 | 1,206 | 0 | +1,524 ps | 26,030 | 2,766 | 0 | +1,203 ps |
| `cct_sweep` pass 1 | 19,932 | 1,695 | 2 | +1,785 ps | 58,652 | 3,975 | 5 | +1,765 ps |
| `cct_sweep` pass 2 | 19,821 | 1,695 | 2 | +1,765 ps | 59,371 | 3,975 | 5 | +1,743 ps |
| `cct_sweep` pass 3 | 19,998 | 1,695 | 2 | +1,797 ps | 58,814 | 3,975 | 5 | +1,751 ps |
| `cct_sweep` pass 4 | 19,871 | 1,675 | 0 | +1,779 ps | 58,404 | 3,955 | 0 | +1,759 ps |
| `cct_queue` | 4,670 | 867 | 0 | +1,393 ps | 11,242 | 1,600 | 0 | +961 ps |
| `cct_queue_engine` 0 | 31,836 | 4,449 | 0 | +639 ps | 49,295 | 6,048 | 0 | +789 ps |
| `cct_queue_engine` 1 | 31,902 | 4,449 | 0 | +651 ps | 49,495 | 6,048 | 0 | +588 ps |
| `cct_queue_frame` | 200,864 | 27,648 | 0 | +1,522 ps | 495,065 | 69,120 | 0 | +1,532 ps |
| `cct_queue_readout` | 2,292 | 431 | 0 | +1,190 ps | 4,922 | 815 | 0 | +1,070 ps |
| `cct_split_delay` | 16,410 | 3,432 | 18 | +1,794 ps | 21,986 | 3,624 | 42 | +1,829 ps |
| `cct_split` | 103,575 | 20,100 | 0 | +1,101 ps | 262,478 | 50,268 | 0 | +1,104 ps |
| `cct_props` | 449,621 | 55,338 | 43 | +916 ps | 708,553 | 81,272 | 81 | +783 ps |
| `cct_jet` | 127,221 | 20,743 | 11 | +1,081 ps | 311,348 | 49,271 | 27 | +1,056 ps |
| `cct_sums` | 26,747 | 3,091 | 0 | +1,074 ps | 29,060 | 3,595 | 0 | +1,030 ps |
| `cct_sort_out` | 209,014 | 25,881 | 28 | +1,172 ps | 208,271 | 25,881 | 28 | +1,161 ps |
| `cct_csr_spy` | 34,391 | 8,056 | 4 | +841 ps | 39,410 | 9,684 | 10 | -132 ps |
| top-level glue | 6 | 2 | 0 | +1,491 ps | 6 | 2 | 0 | +381 ps |

- The large build misses by 263 ps on 29,869 endpoints (TNS -5,294 ns), all of them register
  writes: the calibration and mask shadow tables, the spy frame buffer and the snapshot and
  active registers of `cct_csr_spy`. The worst path starts at `aw_held_q` of the register block
  and passes the AND gate of `aw_ready`, whose other input is the synchronized reset. OpenSTA
  gives that gate the slew of the unbuffered reset net (13.3 ns), so the buffer behind it takes
  1,735 ps. The register block was the only unit that used the reset as logic, to hold its
  readies low in reset. Its readies now come from flops only, and no gate takes the reset
  (architecture notes, Reset). Whether the large build then meets the period is not known until
  `make synth-large` runs on it.
- The small build had the same three gates on the reset and met the period, with +829 ps on the
  calibration tables.
- Most of the large build's Yosys time is the `cct_queue` glue, whose part took 67 minutes, 53 of
  them in ABC.
- `make synth-unit UNIT=<module>` maps one unit alone with its RAMs as flops, for the layout's
  sizes and quick checks. Its figures are not repeated here, except for `cct_props_gather`, whose
  weight sums grew after its layout. On this RTL `make synth-unit UNIT=cct_props_gather` maps
  359,532 cells with 46,728 flops and meets 2.5 ns with +437.6 ps, on a path from `window_q[22937]`
  to `row_weight1_q[2013]`. About 1.56 ns of that path is a chain of 31 `BUFx2` that ABC puts on the
  fanout of the window bit, and the logic behind it takes 0.4 ns. Yosys took 13 minutes and
  1.4 GB.

`make sta-ports UNIT=<module> SIZE=large|small` maps one unit at the Cfg of a build, with its RAMs
as flops as in `make synth-unit`, and times it with the port constraints of the layout SDC: 500 ps
maximum and 125 ps minimum external delay on every input and output, a `BUFx2` driver on the
inputs and 3.9 fF on the outputs. Clocks are ideal, setup and hold are checked at the slow and the
fast corner, and so are recovery and removal. `rst_ni` keeps its external delay but has no driver,
and the net behind it is ideal on the reset tree model. The target fails on a negative slack, a
missing report section or an unparsed line. A unit whose `rst_ni` reaches no flop
(`cct_queue_frame`, where it only qualifies the assertions) has no recovery or removal check.
`PORTS` adds rows for the paths from or to the named ports. `cct_queue_engine` takes
`SYNTH_FILES="rtl/cct_queue_stage.sv rtl/cct_queue_fifo.sv"`, as in `make synth-unit`. Most units
ran in 1 to 10 minutes with OpenSTA under 2 GB. OpenSTA took 64 minutes and 1.5 GB on
`cct_sort_out`, and 15 minutes and 2.7 GB on the large build of `cct_queue_frame` (495,425
cells).
The large builds of `cct_queue_readout`, `cct_seed` and `cct_sums` ran before the register stage,
which changed none of their sources.

| unit | build | setup, slow / fast | hold, slow / fast | recovery, slow / fast | removal, slow / fast | worst setup path, slow corner |
| --- | --- | --- | --- | --- | --- | --- |
| `cct_csr_spy` | large | +137.3 / +1,118.9 ps | +67.2 / +30.8 ps | +1,951.9 / +1,966.8 ps | +69.0 / +78.9 ps | `frame_report_valid_i` to `u_regs.count_q[63]` |
| `cct_csr_spy` | small | +138.3 / +1,120.1 ps | +67.2 / +30.8 ps | +1,951.9 / +1,966.8 ps | +69.0 / +78.9 ps | `frame_report_valid_i` to `u_regs.count_q[511]` |
| `cct_calib` | large | +630.9 / +1,589.2 ps | +77.4 / +36.1 ps | +1,951.9 / +1,966.8 ps | +69.0 / +78.9 ps | `s1_row_q[378]` to `s2_product_q[695]` |
| `cct_calib` | small | +644.0 / +1,601.6 ps | +76.8 / +35.8 ps | +1,951.9 / +1,966.8 ps | +69.0 / +78.9 ps | `s1_row_q[9]` to `s2_product_q[27]` |
| `cct_queue_readout` | large | +1,212.2 / +1,362.6 ps | +82.8 / +38.9 ps | +2,017.0 / +2,023.3 ps | +69.0 / +78.9 ps | `start_i` to `read_copy_o[0]` |
| `cct_queue_readout` | small | +1,208.5 / +1,361.1 ps | +78.4 / +37.1 ps | +2,017.0 / +2,023.3 ps | +69.0 / +78.9 ps | `start_i` to `read_copy_o[0]` |
| `cct_seed` | large | +1,322.2 / +1,709.9 ps | +79.0 / +36.9 ps | +2,017.0 / +2,023.3 ps | +69.0 / +78.9 ps | `s1_seed[2]` to `delay_row_q[259]` |
| `cct_seed` | small | +1,447.4 / +1,735.0 ps | +79.5 / +37.4 ps | +2,017.0 / +2,023.3 ps | +69.0 / +78.9 ps | `in_row_i[353]` to `s1_seed[9]` |
| `cct_sums` | large | +286.5 / +1,444.4 ps | +67.2 / +30.8 ps | +2,017.0 / +2,023.3 ps | +69.0 / +78.9 ps | `g_tree[2].phi_q[3]` to `part_sin_high_q[30]` |
| `cct_sums` | small | +319.5 / +1,459.4 ps | +67.2 / +30.8 ps | +2,017.0 / +2,023.3 ps | +69.0 / +78.9 ps | `g_tree[1].phi_q[5]` to `part_cos_low_q[31]` |
| `cct_ingest` | large | +565.5 / +1,057.2 ps | +74.9 / +34.9 ps | +1,951.9 / +1,966.8 ps | +69.0 / +78.9 ps | `commit_pending_i` to `t0_tag_o[102]` |
| `cct_ingest` | small | +620.9 / +1,078.6 ps | +75.1 / +35.0 ps | +1,951.9 / +1,966.8 ps | +69.0 / +78.9 ps | `commit_pending_i` to `t0_tag_o[101]` |
| `cct_queue_engine` | large | +621.2 / +1,341.3 ps | +73.8 / +36.7 ps | +2,017.0 / +2,023.3 ps | +69.0 / +78.9 ps | `open_i` to `u_fifo.wr_ptr_q[7]` |
| `cct_queue_engine` | small | +618.1 / +1,335.4 ps | +73.8 / +36.7 ps | +2,017.0 / +2,023.3 ps | +69.0 / +78.9 ps | `open_i` to `u_fifo.g_bank[4].words_q[73]` |
| `cct_queue_frame` | large | +683.8 / +1,105.3 ps | +104.3 / +51.0 ps | no reset pins | no reset pins | `engine_busy_i[1]` to `pop_word_o[46]` |
| `cct_queue_frame` | small | +742.6 / +1,133.4 ps | +104.3 / +51.0 ps | no reset pins | no reset pins | `engine_busy_i[1]` to `pop_word_o[32]` |
| `cct_sort_out` | large and small | +750.7 / +1,408.8 ps | +67.2 / +30.8 ps | +2,017.0 / +2,023.3 ps | +69.0 / +78.9 ps | `clusters_i[4246]` to `u_bitonic.g_layer[1].out_keys[1449]` |

The register port was timed with `PORTS="s_axil_*_i tbl_wr_*"` on `cct_csr_spy` and
`PORTS="tbl_wr_*"` on `cct_calib`.

| path | build | setup, slow / fast | hold, slow / fast | worst setup path, slow corner |
| --- | --- | --- | --- | --- |
| AXI4-Lite inputs of `cct_csr_spy` | large | +1,571.9 / +1,800.5 ps | +123.3 / +122.9 ps | `s_axil_awaddr_i[11]` to `u_regs.wr_sel_q[6]` |
| AXI4-Lite inputs of `cct_csr_spy` | small | +1,558.4 / +1,792.8 ps | +123.3 / +122.9 ps | `s_axil_awaddr_i[11]` to `u_regs.wr_sel_q[4]` |
| `tbl_wr_*` outputs of `cct_csr_spy` | large | +1,448.4 / +1,737.7 ps | +221.0 / +172.2 ps | `u_regs.wr_sel_q[8]` to `tbl_wr_en_o` |
| `tbl_wr_*` outputs of `cct_csr_spy` | small | +1,524.6 / +1,773.8 ps | +221.0 / +172.2 ps | `u_regs.wr_sel_q[8]` to `tbl_wr_en_o` |
| `tbl_wr_*` inputs of `cct_calib` | large | +1,457.5 / +1,740.0 ps | +221.5 / +170.9 ps | `tbl_wr_addr_i[7]` to `cal_shadow_q[10245]` |
| `tbl_wr_*` inputs of `cct_calib` | small | +1,460.1 / +1,740.3 ps | +185.7 / +153.6 ps | `tbl_wr_addr_i[8]` to `cal_shadow_q[1166]` |

- Every check of these units meets the layout SDC at both corners.
- The port budget holds across a unit boundary only where both sides together fit the period. A
  path from a flop in one unit through an output and the next unit's input to a flop closes when
  the setup slack of the output and that of the input add up to at least 1,500 ps (the period
  less the two 500 ps budgets). The table writes from `cct_csr_spy` into `cct_calib` add up to
  +2,905.9 ps in the large build and +2,984.7 ps in the small one at the slow corner, so they close
  with over 1.4 ns to spare.
- The writes start at the register stage, and the readies at flops. The only output of
  `cct_csr_spy` that still depends on an input in the same cycle is `s_axil_rdata_o`, which takes
  a table word from `tbl_rd_data_i` (+1,450.5 ps through the unit at the slow corner).
- The worst path of `cct_csr_spy` is the frame counters, whose increment takes the whole
  cycle after the 500 ps budget of `frame_report_valid_i`.
- `cct_ingest`, `cct_queue_readout` and `cct_queue_frame` have paths straight from an input to an
  output (`commit_pending_i` to `t0_tag_o`, `start_i` to `read_copy_o`, and both read ports of the
  frame copies, which are not registered). They are summed across the units below.
- Recovery and removal come out the same in every unit, because the model gives every reset pin
  the same arrival and transition. The removal margin of 69 ps at the slow corner is what is left
  for clock skew between the synchronizer and a flop, which the ideal clocks leave out. The routed
  `cct_ingest`, `cct_sort_out_fifo` and `cct_sort_out_bitonic` show at most 27.6 ps of it among
  their reset flops (Layout).

A path from a flop in one unit to a flop in another is summed from the port rows of each unit at
the slow corner. An output and the next input share the period less their two 500 ps budgets, so
the path closes when the setup slacks along it add up to at least 1,500 ps for each boundary it
crosses. A unit that the path passes straight through, from an input to an output, adds a
boundary. Each sum takes the worst slack of every port group in its own unit, which bounds all
paths of those ports from below. The ports were timed with `make sta-ports` at both builds, with
`PORTS` as below and the `SYNTH_FILES` of `cct_queue_engine` above.

| unit | `PORTS` |
| --- | --- |
| `cct_csr_spy` | `commit_pending_o settings_active_o settings_shadow_o bank_o t0_tag_i commit_apply_i frame_report_valid_i` |
| `cct_ingest` | `commit_pending_i settings_active_i settings_shadow_i bank_i t0_tag_o commit_apply_o` |
| `cct_sort_out` | `frame_report_valid_o t0_tag_i t0_i` |
| `cct_queue_engine` | `close_o copy_o busy_o rd_phi3_o rd_eta3_o rd_word_i` |
| `cct_queue_readout` | `start_i copy_i tag_i read_copy_o read_row_o read_data_i` |
| `cct_queue_frame` | `read_copy_i read_phi3_i read_phim_i read_row_o engine_busy_i engine_copy_i pop_rd_phi3_i pop_rd_eta3_i pop_word_o` |

| path | boundaries | build | setup slacks along the path, slow corner | sum | needed | make target |
| --- | --- | --- | --- | --- | --- | --- |
| frame report into the frame counters: `cct_sort_out` `frame_report_valid_o` into `frame_report_valid_i` of `cct_csr_spy` | 1 | large | +1,882.5, +137.3 ps | +2,019.8 ps | 1,500 ps | `make sta-ports` on `cct_sort_out` and `cct_csr_spy` |
| frame report into the frame counters | 1 | small | +1,882.5, +138.3 ps | +2,020.8 ps | 1,500 ps | the same |
| commit and settings into the T0 tag: `commit_pending_o` of `cct_csr_spy` through `cct_ingest` to `t0_tag_o`, into `t0_tag_i` of `cct_sort_out` | 2 | large | +1,836.7, +565.5, +1,904.8 ps | +4,307.0 ps | 3,000 ps | `make sta-ports` on `cct_csr_spy`, `cct_ingest` and `cct_sort_out` |
| commit and settings into the T0 tag | 2 | small | +1,827.5, +620.9, +1,904.8 ps | +4,353.2 ps | 3,000 ps | the same |
| commit apply: `commit_pending_o` of `cct_csr_spy` through `cct_ingest` to `commit_apply_o`, into `commit_apply_i` of `cct_csr_spy` | 2 | large | +1,836.7, +1,161.3, +1,739.5 ps | +4,737.5 ps | 3,000 ps | `make sta-ports` on `cct_csr_spy` and `cct_ingest` |
| commit apply | 2 | small | +1,827.5, +1,167.0, +1,731.6 ps | +4,726.1 ps | 3,000 ps | the same |
| readout start: `close_o` of `cct_queue_engine` through `cct_queue_readout` (`start_i` to `read_row_o`) and `cct_queue_frame` (`read_phi3_i` to `read_row_o`), into `read_data_i` of `cct_queue_readout` | 3 | large | +1,636.5, +1,248.0, +847.9, +1,954.1 ps | +5,686.5 ps | 4,500 ps | `make sta-ports` on `cct_queue_engine`, `cct_queue_readout` and `cct_queue_frame` |
| readout start | 3 | small | +1,541.7, +1,280.7, +879.8, +1,954.1 ps | +5,656.3 ps | 4,500 ps | the same |
| pop reads: `busy_o` of `cct_queue_engine` through `cct_queue_frame` (`engine_busy_i` to `pop_word_o`), into `rd_word_i` of `cct_queue_engine` | 2 | large | +1,832.2, +683.8, +1,215.1 ps | +3,731.1 ps | 3,000 ps | `make sta-ports` on `cct_queue_engine` and `cct_queue_frame` |
| pop reads | 2 | small | +1,827.1, +742.6, +1,205.4 ps | +3,775.1 ps | 3,000 ps | the same |

- Every path summed here closes. The frame report has the least to spare, 519.8 ps in the large
  build, because `frame_report_valid_o` comes from a flop through one inverter (+1,882.5 ps against
  the 1,363 ps that the frame counters need).
- The settings and bank outputs of `cct_csr_spy` reach `t0_tag_o` the same way, with sums of at
  least +4,353.4 ps (large) and +4,434.5 ps (small). `t0_tag_i` of `cct_csr_spy` has +1,964.8 ps in
  both builds, more than that of `cct_sort_out`. The flops of `cct_ingest` that drive `t0_tag_o`
  cross one boundary, with at least +2,470.3 ps (large) and +2,525.7 ps (small).
- `cct_sort_out` takes only the latency and the slot spacing from the Cfg, which both builds share,
  so both map to the same netlist, and its figures are those of the large build's run.
- The readout rows follow the worst route. Through `read_copy_o` and `read_copy_i` the sum is
  +5,701.3 ps (large) and +5,668.8 ps (small). The other pop reads (`copy_o`, `rd_phi3_o` and
  `rd_eta3_o` into `engine_copy_i`, `pop_rd_phi3_i` and `pop_rd_eta3_i`) sum to +3,790.3 to
  +3,955.8 ps (large) and +3,838.4 to +4,004.9 ps (small).
- The engines' `close_o` reach `start_i` through an OR in the glue of `cct_queue`, and their
  `copy_o` reach `copy_i` through a select there. No `make sta-ports` run contains that glue, so
  the readout sums leave those gates out.

## Layout

`make pnr` lays out each unit of `PNR_UNITS` with the stock OpenROAD flow from one config and one
SDC (`syn/pnr`), at 2.5 ns with external delays of 500 ps maximum and 125 ps minimum on the ports.
A unit goes in the small build's configuration up to about 30,000 cells after the flow's
synthesis, the size that routes in about an hour, and reduced beyond that. Reduced configurations
are not simulated. Each row was measured by `make pnr-unit UNIT=<unit>` after detailed routing,
on extracted parasitics at the slow and fast corners. Utilization is cell area over core area,
and run time is the sum of the stage times. A passing row has all nets routed.

| unit | configuration | cells | core area | utilization | setup slack, slow / fast | hold slack, slow / fast | DRC | run time, peak memory |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `cct_queue_readout` | small build | 2,685 | 854 um<sup>2</sup> | 46 % | +1,153 / +1,339 ps | +14 / +43 ps | 0 | 13 min, 1.8 GB |
| `cct_sort_out_fifo` | product size, 20 % utilization | 2,891 | 5,980 um<sup>2</sup> | 22 % | +1,182 / +1,350 ps | +42 / +28 ps | 0 | 71 min, 3.1 GB |
| `cct_seed` | small build | 11,912 | 3,770 um<sup>2</sup> | 43 % | +1,352 / +1,685 ps | +38 / +45 ps | 0 | 85 min, 4.7 GB |
| `cct_sweep` | small build, pass 2 | 21,355 | 7,484 um<sup>2</sup> | 43 % | +1,228 / +1,633 ps | +46 / +18 ps | 0 | 196 min, 10.6 GB |
| `cct_split` | 4 eta, 1 lane, RTL before the 15-bit weights | 25,589 | 9,905 um<sup>2</sup> | 43 % | +895 / +1,497 ps | +51 / +20 ps | 0 | 114 min, 9.3 GB |
| `cct_pileup` | 8 eta, 2 lanes, 20 ps hold margin | 25,922 | 9,374 um<sup>2</sup> | 42 % | +1,027 / +1,779 ps | +62 / +15 ps | 0 | 65 min, 9.4 GB |
| `cct_split_delay` | small build | 26,384 | 19,200 um<sup>2</sup> | 44 % | +882 / +1,373 ps | +61 / +49 ps | 0 | 195 min, 10.4 GB |
| `cct_props_gather` | 4 eta, 1 lane, RTL before the 15-bit weights | 27,746 | 9,198 um<sup>2</sup> | 45 % | +467 / +1,464 ps | +54 / +23 ps | 0 | 116 min, 8.8 GB |
| `cct_sums` | small build | 31,568 | 9,888 um<sup>2</sup> | 43 % | +335 / +1,420 ps | +47 / +20 ps | 0 | 126 min, 9.6 GB |
| `cct_ingest` | small build | 32,448 | 10,929 um<sup>2</sup> | 43 % | +382 / +932 ps | +77 / +37 ps | 0 | 126 min, 11.1 GB |
| `cct_queue_engine` | small build | 34,978 | 11,271 um<sup>2</sup> | 41 % | +620 / +1,330 ps | +56 / +26 ps | 0 | 37 min, 10.7 GB |
| `cct_props_far` | 8 eta, 2 lanes, 8 labels, RTL before the 15-bit weights | 35,372 | 11,397 um<sup>2</sup> | 43 % | +743 / +1,622 ps | +53 / +25 ps | 0 | 40 min, 11.2 GB |
| `cct_calib` | 4 eta, 1 lane | 38,164 | 11,403 um<sup>2</sup> | 44 % | +574 / +1,495 ps | +75 / +29 ps | 0 | 37 min, 11.5 GB |
| `cct_sort_out_bitonic` | 32 inputs, 16-bit keys, 2 layers per stage | 40,043 | 11,810 um<sup>2</sup> | 44 % | +827 / +1,466 ps | +68 / +31 ps | 0 | 170 min, 11.9 GB |
| `cct_jet` | 4 eta, 1 lane | 40,090 | 14,216 um<sup>2</sup> | 42 % | +863 / +1,593 ps | +79 / +35 ps | 0 | 46 min, 12.7 GB |
| `cct_csr_spy` | 4 eta, 1 lane | 41,563 | 14,005 um<sup>2</sup> | 44 % | +1,068 / +1,444 ps | +64 / +28 ps | 0 | 129 min, 13.6 GB |
| `cct_props_seeds` | small build | fails in the floorplan, the power grid cannot close a channel between its 48 RAM tiles | | | | | | |
| `cct_queue_frame` | 4 eta, 1 lane, 2 copies, 1 engine | not run, floorplan only | | | | | | |
| `cct_props_final` | small build, 1 lane, 16 labels | not run, floorplan only | | | | | | |
| `cct_sort_out` | small build, 8 clusters | fails in clock tree synthesis, hold repair stops at its buffer limit with -199 ps left | | | | | | |

- `cct_sweep` is pass 2 (`Forward 0 BreakRow 30 NextBreak 66`). The config gives a 5 um macro
  halo, because the RAM tiles have their pins on one long side and 2 um leaves no placement rows
  there for the clock buffers of the macros.
- `cct_sort_out_fifo` goes at 20 % utilization, because at 40 % its tile halos fill the core.
- Hold is repaired with a 20 ps margin, because routing left `cct_pileup` at -5.9 ps at the fast
  corner with none. `cct_queue_readout`, `cct_sort_out_fifo`, `cct_split`, `cct_split_delay` and
  `cct_sums` were laid out without it.
- `cct_pileup`, `cct_sums` and `cct_split` were continued with `PNR_KEEP=1`, and their run times
  add the stages of both runs.
- Units well past 30,000 cells in the small build go reduced (`cct_pileup` is 49,205), and the
  Makefile's layout section gives the reason beside each one.
- 4 eta and 1 lane is the smallest configuration the package allows. `cct_jet` has no other size
  parameter, `cct_csr_spy` is mostly registers that do not scale with the lanes, and
  `cct_queue_frame` is also at its fewest copies and engines, so all three stay above 30,000
  cells. `cct_jet` and `cct_csr_spy` routed at 40,090 and 41,563 cells. A smaller layout of any of
  them needs an RTL change.
- `cct_props` goes as four parts, because its gather, far and finalize parts alone are 112,211,
  148,687 and 201,997 cells in the small build. Its event banks (1,146 flops) are in no part.
- `cct_sort_out` goes at 8 clusters, because its 64-input network alone is 203,712 cells and 16
  clusters are still well past the aim. The network is laid out on its own as
  `cct_sort_out_bitonic`.
- `cct_cluster`, the whole `cct_queue` and the top level are not laid out.
- The flow times recovery and removal from each unit's `rst_ni` through the reset tree that it
  buffers, with the SDC's 500 and 125 ps on the port, because OpenROAD checks them by default. The
  summary now gives them per corner in columns of their own, from the asynchronous path group, and
  fails when either section is missing. The rows above were measured before those columns, when
  the setup and hold columns took the worst path of every path group, the asynchronous one
  included. Each such row's recovery and removal slack is therefore at least its setup and hold
  figure, but neither was reported on its own. The rows of `cct_sort_out_fifo`,
  `cct_sort_out_bitonic`, `cct_ingest` and `cct_csr_spy` were measured on this RTL with the new
  report. Recovery and removal, slow / fast: +2,003 / +2,019 ps and +46 / +67 ps (fifo),
  +1,963 / +2,008 ps and +124 / +94 ps (bitonic), +1,552 / +1,814 ps and +109 / +89 ps (ingest),
  +1,317 / +1,657 ps and +147 / +101 ps (csr_spy).
- Hold repair also delays the reset to meet removal, because the port's 125 ps is counted from
  the ideal clock edge while the flops see the clock tree's latency. The new report, run on the
  global route of a `make pnr-unit UNIT=cct_sort_out_bitonic` run with estimated parasitics, shows
  a chain of hold buffers between `rst_ni` and the reset pins. In the whole design the
  synchronizer sees the same clock latency, so that delay would not be needed there.

`make pnr-clock UNIT=<unit>` reads a routed layout and gives, at each corner on the extracted
parasitics, the clock arrival at every register and macro clock pin and at the flops with an
asynchronous reset or set. Its skew between timed pairs is the flow's `report_clock_skew`. The
spread of arrival over the reset flops is the skew that the removal check of `make sta-ports`
leaves out, whose margin is 69.0 ps at the slow corner and 78.9 ps at the fast one.

| unit | clock pins | arrival, slow | arrival, fast | reset flops | arrival, slow | arrival, fast | skew between timed pairs, slow / fast |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `cct_sort_out_fifo` | 300 | 116.8 to 153.0 ps | 71.3 to 96.5 ps | 31 | 127.4 to 139.8 ps | 75.2 to 84.2 ps | 22.7 / 20.5 ps |
| `cct_sort_out_bitonic` | 4,104 | 208.8 to 242.4 ps | 127.4 to 153.0 ps | 8 | 215.0 to 229.8 ps | 133.5 to 143.0 ps | 28.5 / 20.4 ps |
| `cct_ingest` | 5,346 | 208.9 to 245.0 ps | 129.9 to 157.8 ps | 461 | 208.9 to 236.6 ps | 130.0 to 149.6 ps | 24.2 / 17.9 ps |
| `cct_csr_spy` | 7,272 | 242.6 to 285.2 ps | 141.4 to 179.0 ps | 1,524 | 252.8 to 282.9 ps | 155.5 to 176.9 ps | 34.6 / 32.7 ps |

- Within each of these units the reset flops see at most 30.1 ps of spread at the slow corner
  and all clock pins at most 42.6 ps, so a synchronizer on the same tree would keep at least
  26.4 ps of the 69 ps removal margin. The rows are from `make pnr-clock` on the layouts of the
  table above. The other routed units have not been read.
- The skew between the synchronizer and a flop of another unit is not known. Each unit's tree is
  built alone, so their clock arrivals range from 116.8 to 285.2 ps at the slow corner, and the
  whole-design clock and reset trees have not been laid out. The removal check across units waits
  for that layout.

`make pnr` runs the units on `PNR_JOBS` lanes side by side, sized from the available memory at
`PNR_UNIT_GB` (14 GB) a unit and from the core count, and the lanes share the cores. A lane takes
the next unit of `PNR_UNITS` as it frees up, so the list starts with the units still to be laid
out, largest first. The summary fails on any missing report, section, stage log or unparsed line.

## Gate level

`make gate` runs the checks below with the ASAP7 cell models. The reset check starts all flops
and macro words at X with the inputs idle, and each control output of `dv/gate/units.txt` must be
known 200 cycles after reset (700 on the whole netlist). In the Verilator runs each kept unit is
verilated in a separate process under a plain module name, because Verilator 5.052 flattens a
hierarchical block whose name is escaped. The flop chains, `gate-self` and `gate-units` ran on
this RTL, with the staged register port and the 15-bit centroid weights, each unit of `gate-units`
in a run of its own beside a layout. The other rows need the whole small-build synthesis or its
parts, which did not run on this RTL. `gate-small-units` last passed on the RTL before the gate copy
of the synchronized reset, and the rows marked not run were last run on RTL before the seed tie
rule at the phi seam or the reset gating of the register block's enables.

| netlist | check | result | make target |
| --- | --- | --- | --- |
| flop models, the platform's in Icarus and ours in Verilator (no RTL) | shift chains | pass | `make gate-flops` |
| `cct_ingest` of `make synth-unit` | reset withheld, X must be seen | pass, X on 10 of 14 outputs | `make gate-self` |
| the nine `GATE_UNITS` of `make synth-unit` (large parameters) | reset from X | pass, every control output known for 200 cycles (table below) | `make gate-units GATE_UNITS=<unit>` for each unit |
| the 16 `GATE_PARTS` of the small build, with macros | reset from X | earlier RTL. Pass, every control output of the 19 kept units in them that have one known for 200 cycles (`cct_queue_frame` has data ports only). The largest, `cct_props`, took 908 s and 4.6 GB to compile in Icarus | `make gate-small-units` |
| the 12 `GATE_TOP_PARTS` of the small build, each inside the RTL top | `small_registers` | not run on this RTL | `make gate-top-units` |
| whole small build of `make synth-small` | reset from X | not run on this RTL | `make gate-small` |
| whole small build of `make synth-small` | `small_registers` | not run on this RTL | `make gate-top` |

| unit | control outputs known | Icarus compile | simulation |
| --- | --- | --- | --- |
| `cct_queue_readout` | 5 | 1 s, 72 MB | 0 s, 25 MB |
| `cct_seed` | 4 | 6 s, 277 MB | 5 s, 99 MB |
| `cct_sums` | 1 | 4 s, 288 MB | 3 s, 106 MB |
| `cct_ingest` | 14 | 9 s, 756 MB | 16 s, 274 MB |
| `cct_csr_spy` | 17 | 36 s, 2,662 MB | 40 s, 942 MB |
| `cct_sweep` (pass 2) | 1 | 55 s, 1,557 MB | 29 s, 546 MB |
| `cct_pileup` | 4 | 55 s, 2,991 MB | 70 s, 1,068 MB |
| `cct_sort_out` | 4 | 92 s, 3,006 MB | 45 s, 1,070 MB |
| `cct_jet` | 2 | 168 s, 3,644 MB | 46 s, 1,318 MB |

Each unit's run printed `GATE RESET PASSED` and `gate-reset <unit>: 1 checks, 0 failed`. The
withheld reset of `gate-self` printed `GATE RESET FAILED: 2000 X or Z samples on the control
outputs`, as it must, and the target passes on that failure.

## Known issues

- No release is marked, because the layouts and the gate-level checks are not complete, the large
  build has not met the period in a whole-design synthesis and convergence misses its target.
- Units without a passing layout. `cct_sort_out` stops in clock tree synthesis, where hold repair
  reaches the flow's buffer limit with -199 ps left after 5,663 buffers (-257 ps before repair).
  `cct_props_seeds` now stops in the floorplan, where the power grid cannot close a channel
  between its 48 RAM tiles (PDN-0179), because the 15-bit centroid weights widened its seed row
  FIFO from 27 to 32 tiles. Before that it stopped in clock tree synthesis with -165 ps left. Both
  were run with `make pnr-unit UNIT=<unit> PNR_TARGET=cts`. The failing hold paths of both units
  start at input ports. The layout SDC lets an input change 125 ps after the ideal clock edge,
  while the clock tree puts the flops and tiles 270 to 480 ps after it, so every input bit that
  the unit captures needs a chain of hold buffers, and these two units capture many bits against
  few cells. Writing their RAMs from flops only moves that need onto the flops (a copy so built
  still stopped with -198 and -122 ps left), so the cure lies in input delays that follow the clock
  latency of the driving flops in the whole design, which the layout SDC does not model.
  `cct_queue_frame` and `cct_props_final` have not been run, because a unit takes about 40 minutes
  to three hours and up to 13.6 GB, and only one such run fits the memory beside other work.
- Three laid-out units changed after their layout: `cct_split`, `cct_props_gather` and
  `cct_props_far` carry the wider centroid weights, and their rows are from the earlier RTL. On
  this RTL `make synth-unit` meets 2.5 ns on all three, with +883, +438 and +691 ps of setup slack.
- `make gate` has not been run on this RTL as one target. The flop chains, `make gate-self` and
  `make gate-units` pass on it. `make gate-small-units`, `make gate-top-units`, `make gate-small`
  and `make gate-top` need the whole small-build synthesis or its parts, which has not run on this
  RTL (Gate level).
- Neither build has been synthesized whole since the register port was staged and the centroid
  weights widened, so the whole-design figures in Synthesis are from older RTL and the
  whole-design recovery and removal check has not run. The large build missed 2.5 ns by 263 ps
  there, on register writes that now start at the register stage. `make sta-ports` meets the
  layout SDC at both corners on `cct_csr_spy` and `cct_calib` of both builds, and
  `make synth-unit` meets 2.5 ns on `cct_split`, `cct_props_final` and `cct_props_gather`.
- The paths across unit boundaries close in the sums of Synthesis, but those sums leave out the
  glue of `cct_queue` on the readout start. The removal margin (69 ps at the slow corner) covers
  the clock skew inside the routed units read by `make pnr-clock`, but the skew between the reset
  synchronizer and the flops of other units is not known, because the whole-design clock and reset
  trees are not laid out (Layout).
- Convergence is 99.87 % on the set that chose the sweep break rows and 99.80 % on a second set
  that chose nothing, against 99.9 %, because every unconverged event uses all 80 pops
  (architecture notes, Queue pushes). `make test-convergence` fails on both sets while the target
  is missed.
- CI misses its half-hour aim. The last `.ci/run` took 2,185 s of wall time on eight cores beside
  a layout and 8,296 s of processor time, about 69 minutes on two cores. The run before it took
  1,806 s and 7,735 s, and the one before that 842 s and 2,860 s. Most of the rise from the
  earliest of these is the machine, not the work. Lint, elaboration and formal, which
  ran the same tools on nearly the same RTL and proofs in both runs, took 2.5 to 2.7 times the
  processor time, as did the whole run. `make -k -j2 JOBS=2 lint` took 70 to 82 s of processor time
  in five runs on the earlier run's tree and 70 to 85 s in four on the last one's, all on one
  loaded machine, where the two CI runs had reported 34 and 90 s. The work itself grew less, to 200
  CI cases with 7,045 events from 169 with 6,201 and to 92 mutant rows from 91, with the same build
  flags, optimization levels and compiler cache.
- In the run of 1,806 s the tests took 3,318 s of processor time and the mutants 3,480 s. The simulations
  of the 200 top-level cases took 840 s of it, 199 s in `showers_ci`. The 90 mutant copies spent
  3,410 s building (wall time, eight side by side), 1,472 s of it in the 12 copies that took over
  100 s each. Rows 30 and 72 among them change a header of the model, and their copies missed the
  compiler cache in 22 of 26 and 18 of 22 compiles when built alone after the warm-up
  (`make unit-bin-cluster JOBS=1 UNIT_OPT=-O0` in the copy). The Verilator runtime is compiled once
  before the builds that start side by side. On an empty cache
  `make -j2 JOBS=2 test-unit-jet test-unit-sums` then compiles its five files once instead of twice,
  and two runs each way took 96 and 95 s of processor time against 118 and 97 s. The last
  `.ci/run` ran on these scripts, beside a layout, so its figures do not show the saving. CI has
  not been run on two cores.
- `queue_copies_large` has taken up to 467 s of its 600 s limit on two loaded cores (78 s in the
  last CI run), so a heavily loaded machine can time it out.
- Towers of a ninth or later far label in a row go to unclustered ET with the far-drop flag and
  `CNT_FAR_DROP`, because a row has eight label slots.
- A plateau of three or more rows that crosses the phi seam without closing gives a second seed in
  row 0 (a saturated column over rows 70 to 0 gives two clusters of half its ET), and equal ET
  across the seam gives other seeds than the same pattern rotated in phi, because no local tie
  rule can tell such a plateau from one that closes round phi (architecture notes, Seed tie rule).
  The component-level remedy described there is not built.
- Clusters with a weight sum below 1600 units (about 0.05 count) can miss the 1/16-tower centroid
  target, because their centroid rests on fractions of a count and no fixed-point weight bounds it
  (interface specification, Cluster properties). The centroid checks count them apart.
- The register port takes an access on a side three cycles after the one before at the
  earliest, so no case can follow a refused spy readout with the same command in the next cycle,
  snap the counters in two cycles in a row or read `LANE_SKEW` in both cycles around one update.
  `small_spy_readout`, `small_resync_drops`, `stray_words` and `small_stray_words` test the two
  sides of such an edge in different slots or cases (verification notes, Top-level cases). The
  case expansion fails when the port spacing would move an access placed at a given cycle, and
  no case does.
- The testbench presents the two channels of a write at most 64 cycles apart, while the
  specification allows them to come any number of cycles apart, so longer leads are not tested
  (verification notes, Stimulus).
- A cluster that spans more than half the phi ring gets its centroid from phi differences wrapped
  into -36 to 35, so the centroid can lie away from the centre of its energy (interface
  specification, Cluster properties).
- An equivalence proof reads an index past the end of an array of 2<sup>n</sup> words as a word
  of the array, where SystemVerilog reads x, so a mutant that only adds such a read can prove
  equivalent. No row of the table does (verification notes, Mutants).
- The missing-ET angle is compared only at float magnitudes of one count or more, because below
  that it is rounding noise.
- The spy stays armed for a `SPY_MATCH` crossing ID that never comes, because the specification
  gives the arm no time-out.
- Most hold buffers sit on input-port paths, because the minimum input delay (125 ps) is below the
  clock insertion delay at the fast corner.
- The finalize starts the odd bank first when both are ready in one cycle, which the event spacing
  never allows and an order assertion would catch.
- The discard of a lock attempt with differing crossing IDs is not seen to the cycle at the ports,
  because the quiet count keeps the next window shut for 32 cycles.
- Mutant rows 4 and 26 are waived and rows 69 and 74 closed by eqy, with reasons in the table.
  Nine rows left the table because their lines are gone.
- The order proofs run at eta 4, because the offsets do not depend on eta except in the sums. The
  cluster unit is proved on its delay line only, and the finalize order by assertions.
- Coverage misses the release of a frame whose sums are missing, because the unit case that
  reaches it stops at an assertion and leaves no data.
- The queue overflow cases show clean drops, not buffer depths, because a push is dropped only
  behind 256 entries. No image we found fills the small build's staging at the top level.
