# Corundumite-CT

Corundumite-CT is a level-1 calorimeter clustering trigger processor in SystemVerilog. It takes a
72 (phi) by 40 (eta) tower image every 90 cycles of one 400 MHz clock on ten 64-bit input lanes,
grows topological clusters from seeds by four sweeps and a bounded queue, splits and measures
them, and sends up to 64 clusters with the event's energy sums to the global trigger exactly
L = 630 cycles after the event's first input row. A small build (72 by 16 towers, four lanes)
shares the RTL and the schedule.

```
 lanes x10 ─► cct_ingest ─► cct_calib ─► cct_pileup ─► cct_seed ─► cct_sweep x4 ─► cct_queue
  (64 bit)   deskew, lock,   16-segment   density,      3x3 maxima,   fwd, rev,      256-entry
             CRC-32, tag     gain/offset  88-row replay  labels       fwd, rev       FIFO, 9 banks
                                                            │                            │
                                                            └── delay line ──► cct_cluster ◄┘
                                                                              split, properties
                                                                                     │
 AXI4-Lite ◄─► cct_csr (registers, tables, counters)            cct_sort_out ◄───────┘
                                                          bitonic sort, frame at T0+L ─► AXI4-Stream
                                                                                         (128 bit)
```

## Features

- Ten lanes (four in the small build) with per-lane deskew up to 16 cycles, lock on an event in
  which every enabled lane agrees, resync under traffic, crossing-ID prediction and a 64-bit
  parallel CRC-32. A failed lane is zeroed for its event only and timing never moves.
- Per-ring piecewise-linear calibration (16 segments of gain and offset) with a tower mask,
  shadow tables and commits that change results from exactly the next event.
- Per-ring pile-up density from the event's own soft towers, subtracted per tower.
- Seeds as 3x3 local maxima with an asymmetric tie rule, raster labels, up to 64 seeds.
- Four sweep passes with a one-cycle thermometer-coded label loop, and a hybrid queue of 80 pops
  per event on two alternating engines with a 180-cycle deadline. An event is flagged
  unconverged exactly when its final labels are not a fixed point.
- Energy sharing between the two leading seeds within two towers, far-tower pools, cluster ET,
  centroids in 1/16 tower, shape and isolation.
- Jets from full-width 9x9 window sums of the unsubtracted towers (row sums over nine towers,
  column sums over nine line buffers), a separable 9x9 local-maximum test with the seed tie rule,
  per-ring area subtraction with the event's density and a pipelined top 12, valid 15 cycles
  after the last replay row.
- Bitonic sort and a fixed 40-beat output frame at exactly T0+L, with a two-frame output FIFO.
- AXI4-Lite register block with snapshot counters. The register map is in
  [doc/interface.rst](doc/interface.rst) and the C header in `sw/include/cct_regs.h`.

Not in this release: the spy buffers. The spy port stays idle.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | RTL, `large.f` and `small.f` file lists |
| `dv/` | unit testbenches (`dv/unit`), top-level testbench (`dv/tb`), reference model (`dv/model`), case descriptions (`dv/tests/cases`), mutants (`dv/mutants`) |
| `doc/` | specification (`interface.rst`), architecture notes, design review, verification |
| `syn/` | unit synthesis and timing scripts for ASAP7 |
| `sw/include/` | register header |

## Building and testing

The test command is `.ci/run`, which installs its Debian and Python packages and then runs
`make lint`, `make elab`, `make test` and `make mutants` on a clean checkout with as many jobs as
the machine has cores. It needs Verilator 5, slang, Yosys with `read_slang` and Verible on the
path, and installs GNU make, ccache, Python 3, NumPy and SciPy. Verilator compiles through ccache,
whose cache is kept in `build/ccache`.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys reads both builds and fails on latches, loops, undriven or multiply driven nets |
| `make test` | every unit testbench and the top-level CI cases against the reference model |
| `make test-latency` | 20,000 events of mixed traffic (empty, high-occupancy, showers, lane errors, commits), latency and throughput |
| `make test-showers` | the 20,000-event shower run of use case 1 |
| `make test-convergence` | the 10,000-event high-occupancy run |
| `make synth` | Yosys and OpenSTA on both whole builds at 2.5 ns, ASAP7 slow corner, with RAM macros |
| `make synth-unit UNIT=<module>` | Yosys and OpenSTA on one unit at 2.5 ns, ASAP7 slow corner |
| `make mutants` | the mutant table in `dv/mutants/mutants.tsv` |
| `make coverage` | line, branch and cover-point coverage of the RTL under the unit tests and the top-level CI cases |

## Measured results

All figures below come from the make target named beside them. Targets are the requirements'
figures. Timing is pre-layout (Yosys and OpenSTA, ASAP7 RVT slow corner, data pins only).

| target | requirement | measured | make target |
| --- | --- | --- | --- |
| latency | at most 640, no variation | L = 630 on every exact frame of the 26 CI cases (3,612 of 3,630 frames), variation 0 | `make test-top` |
| latency, long run | 20,000 events of empty, dense, error and register-write traffic | L = 630 on all 20,000 frames, variation 0, every frame bit-exact | `make test-latency` |
| throughput | one event per 90 cycles | one frame every 90 cycles over 20,000 consecutive frames, none lost or duplicated | `make test-latency` |
| shower clusters (use case 1) | 20,000 shower events bit-exact at constant L | 20,000 of 20,000 frames bit-exact, L = 630, variation 0 | `make test-showers` |
| cluster ET | bit-exact against the model | every cluster of every CI case bit-exact, both builds | `make test-top` |
| convergence | at least 99.9% on the high-occupancy set | 97.34% (9,734 of 10,000), not met | `make test-convergence` |
| centroids | within 1/16 tower of a float model | 98 of 289,562 clusters beyond 1/16 tower (largest 0.131) against a float split of the shares, not met | `make test-convergence` |
| independent clustering check | SciPy labels and iterated `grey_dilation` agree | 0 failures on 9,734 converged high-occupancy events and 20,000 shower events | `make test-convergence`, `make test-showers` |
| jet ET | bit-exact against the model | every jet beat of the 31 CI cases (4,061 frames, eleven of them jet and missing-ET cases) bit-exact, both builds | `make test-top` |
| jet ET, unit | bit-exact against the model | 312 jets of 70 events (seam, eta edges, plateaus, saturation, more than 12 candidates, failed lanes, random), both builds, bit-exact against a NumPy implementation of the jet rules | `make test-unit-jet` |
| missing-ET accuracy | 2 LSB, one table step | worst 0.501 counts and 0.585 angle units (one step is 14.2) over 20,000 shower events, 0.501 counts and 0.582 units over 10,000 high-occupancy events, none beyond either target, against NumPy float sums with exact cosines | `make test-latency`, `make test-convergence` |
| jets and sums, long runs | bit-exact against the model | all 20,000 shower and 10,000 high-occupancy frames bit-exact with jets, HT and missing ET, and 160,164 jets of the model checked against a brute-force finder | `make test-latency`, `make test-convergence` |

| unit | worst setup slack at 2.5 ns | make target |
| --- | --- | --- |
| `cct_ingest` | +1,291 ps | `make synth-unit UNIT=cct_ingest` |
| `cct_calib` | +646 ps | `make synth-unit UNIT=cct_calib` |
| `cct_pileup` | +861 ps | `make synth-unit UNIT=cct_pileup` |
| `cct_csr` | +606 ps | `make synth-unit UNIT=cct_csr` |
| `cct_seed` | +1,297 ps | `make synth-unit UNIT=cct_seed` |
| `cct_sweep` | +1,542 ps (label loop 877 ps) | `make synth-unit UNIT=cct_sweep` |
| `cct_queue` | +927 ps (pop pipeline 1,452 ps) | `make synth-unit UNIT=cct_queue` |
| `cct_jet` | +938 ps | `make synth-unit UNIT=cct_jet` |
| `cct_sort_out` (with the jet and sums store) | +1,130 ps | `make synth-unit UNIT=cct_sort_out` |
| `cct_cluster` (split and properties) | not run | |

The unit runs synthesize the RAM wrappers as flops, so their areas and memory paths are
approximate.

`make synth` synthesizes both whole builds, one after the other, and times them before
placement. The units keep their own hierarchy, so the summary it prints (and keeps in
`build/synth/<build>/summary.txt`) gives cells, flops, macros and worst slack per unit, the macro
list, the worst paths and the two large flop arrays. Every RAM wrapper over 4,096 bits is tiled
onto the platform's `fakeregfile` (one read and one write port) or `fakeram7` (one port) macros,
by width and depth, choosing the size with the least macro area. OpenSTA reads the macros'
Liberty. The wrappers switch to the macros only under `CCT_RAM_MACROS`, which the synthesis
script alone defines, so lint and simulation always see the behavioural arrays. `cct_split`,
`cct_props` and the dividers are timed as part of the whole.

| build | cells | flops | macros | worst setup slack at 2.5 ns | Yosys time and peak memory | make target |
| --- | --- | --- | --- | --- | --- | --- |
| large | not finished | 292,092 before cell mapping | | not timed | more than 9 GB | `make synth` |
| small | 1,194,506 | 169,241 | 60 `fakeregfile` | +744 ps (`cct_props` seed FIFO read pointer) | 28 min, 4.7 GB | `make synth` |

The two largest flop arrays are the queue frame (`cct_queue_frame`, 18,432 flops in the small
build) and the calibration tables of `cct_calib` (18,688). In the large build they hold 46,080
and 46,720 flops, counted on the generic netlist before cell mapping.

Timing covers data pins only. The reset, the paths that start at its synchronizer and the
recovery and removal checks are left to layout, because the synchronized reset is one
unbuffered net of about 20,000 loads (small build) until the reset tree is built. The times
were taken on a shared machine with a load of about two per core.

## Known issues

Each line is an open item of this release, with its reason.

- `CNT_JETS` (0x0138) answers `SLVERR` on this branch, because the register unit does not have it
  yet. The case `jets_counter` checks it and stays out of CI until the register unit counts jets,
  and the other cases skip that one counter.
- The spy buffers are not built, so the spy port is idle.
- Convergence is 97.34% on the high-occupancy set against 99.9%. Unfinished events are almost all
  components near the phi seam, where pass 4 ends and the queue has about 13 issue cycles left.
  Two changes were measured on 2,000 events in the model and neither reaches the target: a
  fixed-point check as the unconverged flag (97.5%) and starting pass 4 at row 35 (99.15%).
  Neither is built.
- Centroids miss 1/16 tower for 0.034% of high-occupancy clusters (1 of 52,942 shower clusters)
  when compared with a float split of the shared towers. The misses are low-energy clusters with
  several shared towers, where the floored integer shares move the centroid.
- `cct_split_delay` has not been synthesized on its own. Its delay line holds five events and
  would be flops in a unit run, so it waits for the RAM macros of the layout flow.
- No full-design synthesis, layout or gate-level simulation has been run (`make synth`,
  `make pnr` do not exist yet).
- The formal target is not set up. `make coverage` (11.5 minutes on two cores from a clean
  build) is not yet part of CI.
- The 30 mutants of `dv/mutants/mutants.tsv` run under `make mutants` but not in CI, because a
  full run takes about 15 minutes here with four jobs and would add roughly an hour to CI on two
  cores. Each row rebuilds its unit testbench from scratch. In the last run 28 rows were caught (one by `make elab`) and rows 4 and 22 are
  waived as equivalent, each with its reason in the table.
- CI took 25 minutes on a clean checkout here (`make -j2` on a loaded machine), against an aim
  of ten minutes.
- Staging and FIFO overflow of the queue are reached only in the queue unit test.
