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
  in a 90-cycle window that flags unfinished events.
- Energy sharing between the two leading seeds within two towers, far-tower pools, cluster ET,
  centroids in 1/16 tower, shape and isolation.
- Bitonic sort and a fixed 40-beat output frame at exactly T0+L, with a two-frame output FIFO.
- AXI4-Lite register block with snapshot counters. The register map is in
  [doc/interface.rst](doc/interface.rst) and the C header in `sw/include/cct_regs.h`.

Not in this release: the jet finder (`cct_jet`), the HT and missing-ET sums (`cct_sums`) and the
spy buffers. Their frame beats and sums fields are zero and the spy port stays idle.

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
| `make test-latency` | the 20,000-event shower run, latency and throughput |
| `make test-convergence` | the 10,000-event high-occupancy run |
| `make synth` | Yosys and OpenSTA on both whole builds at 2.5 ns, ASAP7 slow corner, with RAM macros |
| `make synth-unit UNIT=<module>` | Yosys and OpenSTA on one unit at 2.5 ns, ASAP7 slow corner |
| `make mutants` | every row of `dv/mutants/mutants.tsv` against its unit testbench |
| `make mutants-relocate` | moves rows whose line moved and takes out rows whose text is gone |

## Measured results

All figures below come from the make target named beside them. Targets are the requirements'
figures. Timing is pre-layout (Yosys and OpenSTA, ASAP7 RVT slow corner, data pins only).

| target | requirement | measured | make target |
| --- | --- | --- | --- |
| latency | at most 640, no variation | L = 630 on every frame of the 20 CI cases (3,370 frames), variation 0 | `make test-top` |
| latency, long run | 20,000 events | L = 630 on all 20,000 shower frames, variation 0, clusters bit-exact | `make test-latency` |
| throughput | one event per 90 cycles | one frame every 90 cycles over 20,000 consecutive frames, none lost or duplicated | `make test-latency` |
| cluster ET | bit-exact against the model | every cluster of every CI case bit-exact, both builds | `make test-top` |
| convergence | at least 99.9% on the high-occupancy set | 97.34% (9,734 of 10,000), not met | `make test-convergence` |
| centroids | within 1/16 tower of a float model | 98 of 289,562 clusters beyond 1/16 tower (largest 0.131) against a float split of the shares, not met | `make test-convergence` |
| independent clustering check | SciPy labels and iterated `grey_dilation` agree | 0 failures on 9,734 converged high-occupancy events and 20,000 shower events | `make test-convergence`, `make test-latency` |
| missing-ET accuracy | 2 LSB, one table step | not built | |

| unit | worst setup slack at 2.5 ns | make target |
| --- | --- | --- |
| `cct_ingest` | +1,291 ps | `make synth-unit UNIT=cct_ingest` |
| `cct_calib` | +646 ps | `make synth-unit UNIT=cct_calib` |
| `cct_pileup` | +861 ps | `make synth-unit UNIT=cct_pileup` |
| `cct_csr` | +606 ps | `make synth-unit UNIT=cct_csr` |
| `cct_seed` | +1,297 ps | `make synth-unit UNIT=cct_seed` |
| `cct_sweep` | +1,542 ps (label loop 877 ps) | `make synth-unit UNIT=cct_sweep` |
| `cct_queue` | +927 ps (pop pipeline 1,452 ps) | `make synth-unit UNIT=cct_queue` |
| `cct_sort_out` | +1,164 ps | `make synth-unit UNIT=cct_sort_out` |
| `cct_cluster` (split and properties) | not run alone, timed in the whole design below | |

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

- `cct_jet`, `cct_sums` and the spy buffers are not built, so jets, HT and missing ET read zero
  and the spy port is idle. The jet rules settled in review (full-width window sums for the
  local-maximum test) are in the specification only.
- Convergence is 97.34% on the high-occupancy set against 99.9%. Unfinished events are almost all
  components near the phi seam, where pass 4 ends and the queue has about 13 issue cycles left.
  Two changes were measured on 2,000 events in the model and neither reaches the target: a
  fixed-point check as the unconverged flag (97.5%) and starting pass 4 at row 35 (99.15%).
  Neither is built.
- Centroids miss 1/16 tower for 0.034% of high-occupancy clusters (1 of 52,942 shower clusters)
  when compared with a float split of the shared towers. The misses are low-energy clusters with
  several shared towers, where the floored integer shares move the centroid.
- The whole-design synthesis of the large build has not finished here, so its cells, macros and
  timing are not shown. `make synth` runs it after the small build. Its Yosys run passed 9 GB
  before technology mapping, about twice the small build.
- No layout or gate-level simulation has been run (`make pnr` does not exist yet). The
  whole-design timing of `make synth` is before placement, with the reset tree left to layout.
- Coverage and formal targets are not set up. They join CI once every unit runs at the top level.
- Mutant row 26 (an empty loop in `cct_queue` that leaves a prefix sum unassigned) survives. The
  fault closes a combinational loop, so Verilator stops at its first settle, before any check of
  the queue unit testbench runs, and only `make elab` sees it, which is no test. It fails
  `make mutants` until it is caught or waived. In the last CI run the other rows that ran were
  caught (22) or are waived as equivalent (rows 4 and 22, each with its reason in the table).
- `test-unit-sort_out` does not build, because its frame report pattern lacks the `jets` field
  of the package type. `make test` fails on it, and the five `cct_sort_out` rows of the mutant
  table (6, 11, 14, 15 and 28) do not run.
- CI takes about 48 minutes on two cores against an aim of half an hour. `.ci/run` on a clean
  clone, limited to two cores with `taskset -c 0,1` on a shared machine, took 2,851 s: lint 39 s,
  elab 145 s, test 684 s and mutants 1,983 s. The mutants take most of it, one Verilator build of
  a unit testbench per row at about 80 s each, although ccache served 58% of the compiles. The
  five `cct_sort_out` rows would add about 7 minutes once they run.
- Not exercised: a lane-enable change inside a lock window, a resync in a verdict cycle, a reset
  during a resync, AW and W presented in different cycles, BREADY or RREADY held low, and the
  event-number and 64-bit counter wraps at the top level. Staging and FIFO overflow are reached
  only in the queue unit test.
