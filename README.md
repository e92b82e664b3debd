# Corundumite-CT

Corundumite-CT is a level-1 calorimeter clustering and jet trigger processor in SystemVerilog. It
takes a 72 (phi) by 40 (eta) tower image every 90 cycles of one 400 MHz clock on ten 64-bit input
lanes, grows topological clusters from seeds by four sweeps and a bounded queue, splits and
measures them, finds jets and the energy sums, and sends up to 64 clusters, 12 jets, HT and
missing ET to the global trigger exactly L = 630 cycles after the event's first input row. A
small build (72 by 16 towers, four lanes) shares the RTL, the schedule and L.

```
 lanes x10 ─► cct_ingest ─► cct_calib ─► cct_pileup ─┬─► cct_seed ─► cct_sweep x4 ─► cct_queue
  (64 bit)   deskew, lock,   16-segment   density,   │   3x3 maxima   fwd, rev,      two engines,
             CRC-32, tag     gain/offset  88-row     │   labels       fwd, rev       9 banks, flag
                 │                        replay     │      │                            │
                 │                                   │      └─ delay line ─► cct_cluster ◄┘
                 │                                   │                    split, properties
                 │                                   ├─► cct_jet ──────────────┐     │
                 │                                   └─► cct_sums ◄── jets     │     │
                 │                                          │                  ▼     ▼
 AXI4-Lite ◄─► cct_csr_spy ◄── lanes, frames ───────────────┴──────────► cct_sort_out
   spy (64 bit) ◄─┘  registers, tables, counters, spy        bitonic sort, frame at T0+L
                                                                       ─► AXI4-Stream (128 bit)
```

## Features

- Ten lanes (four in the small build) with per-lane deskew up to 16 cycles, lock on an event in
  which every enabled lane agrees, resync under traffic, crossing-ID prediction and a 64-bit
  parallel CRC-32. A failed lane is zeroed for its event only and timing never moves.
- Per-ring piecewise-linear calibration (16 segments of gain and offset) with a tower mask,
  shadow tables and commits that change results from exactly the next event.
- Per-ring pile-up density from the event's own soft towers, subtracted per tower and per jet
  area.
- Seeds as 3x3 local maxima with an asymmetric tie rule, raster labels, up to 64 seeds.
- Four overlapped sweep passes (forward, reverse, forward, reverse, breaking at rows 0, 30, 66 and
  30) with a one-cycle thermometer-coded label loop, each starting 41 or 38 cycles after its
  predecessor's first write.
- A hybrid queue of 80 pops per event on two alternating engines with a 180-cycle deadline,
  three frame copies in nine (eta mod 3, phi mod 3) banks with forwarding. An event is flagged
  unconverged exactly when its final labels are not a fixed point.
- Energy sharing between the two leading seeds within two towers, far towers merged by final
  label into up to eight label slots per row and accumulated into label pools at the rate of the
  rows, cluster ET, centroids in 1/16 tower weighted by shares with four fraction bits, shape and
  isolation.
- Jets from full-width 9x9 window sums of the unsubtracted towers (row sums over nine towers,
  column sums over nine line buffers), a separable 9x9 local-maximum test on a key of window sum,
  centre tower, cross sum and a row bit, with the seed tie rule only between equal keys,
  area subtraction with the event's density and a pipelined top 12, valid at T0+199.
- HT from the jets, and missing ET from per-row sums and 72-entry cosine and sine tables (a
  generated constant table, `rtl/gen/trig_table.py`) with magnitude and angle by a pipelined
  12-step CORDIC, valid at T0+202.
- Bitonic sort and a fixed 40-beat output frame at exactly T0+L, with a two-frame output FIFO.
- AXI4-Lite register block with snapshot counters (per-object rates for clusters and jets), and
  spy buffers of one event's input lane frames and output frame, armed for the next event or a
  given crossing ID and read out on the 64-bit spy stream. The register map is in
  [doc/interface.rst](doc/interface.rst) and the C header in `sw/include/cct_regs.h`.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | RTL, `large.f` and `small.f` file lists, the trig table generator in `rtl/gen` |
| `dv/` | unit testbenches (`dv/unit`), top-level testbench (`dv/tb`), reference model (`dv/model`), case descriptions (`dv/tests/cases`), proofs (`dv/formal`), coverage report (`dv/coverage`), mutants (`dv/mutants`), gate-level checks and macro models (`dv/gate`) |
| `doc/` | specification (`interface.rst`), architecture notes, design review, verification |
| `syn/` | unit and whole-design synthesis and timing scripts for ASAP7 |
| `sw/include/` | register header |

## Building and testing

The test command is `.ci/run`. It installs its Debian and Python packages (GNU make, ccache, g++,
Perl, Python 3, NumPy, SciPy) and runs `make lint`, `make elab`, `make test`, `make formal`,
`make coverage` and `make mutants` on a clean checkout with as many jobs as the machine has cores,
printing the wall time and the processor time of each. Verilator 5, slang, Yosys with `read_slang`,
SymbiYosys with Yices and Bitwuzla, and Verible must be on the path. Verilator compiles through
ccache, whose cache is kept in `build/ccache`. The unit tests and the top-level CI cases of
`make test` run on builds with coverage counters, and `make coverage` reuses their data files.
`make pnr` is not part of CI, because one unit takes from minutes to hours, and it needs
OpenROAD-flow-scripts in `$FLOW_HOME`.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds, and the generated table against its generator |
| `make elab` | Yosys reads both builds and fails on latches, loops, undriven or multiply driven nets |
| `make test` | the model's self-tests, every unit testbench and the top-level CI cases against the reference model |
| `make formal` | SymbiYosys proofs of event order through the stages from the ingest to the sums (the cluster unit on its delay line), the queue budget and deadline, the queue's engine and copy ownership, and the fixed release |
| `make coverage` | line, branch and cover-point coverage of the RTL under the unit tests and the top-level CI cases |
| `make mutants` | every row of `dv/mutants/mutants.tsv` against the unit testbench named in its row, or an eqy equivalence proof where the row names one |
| `make test-latency` | 20,000 events of mixed traffic (empty, high-occupancy, showers, lane errors, commits), latency and throughput |
| `make test-showers` | the 20,000-event shower run of use case 1 |
| `make test-convergence` | the 10,000-event high-occupancy run, with the list of unconverged events |
| `make synth` | Yosys and OpenSTA on both whole builds at 2.5 ns, ASAP7 slow corner, with RAM macros |
| `make synth-unit UNIT=<module>` | Yosys and OpenSTA on one unit at 2.5 ns, ASAP7 slow corner |
| `make pnr` | the stock OpenROAD flow on every unit in `PNR_UNITS`, each to a routed layout at 2.5 ns, timed at the slow and fast corners, then the summary (outside CI) |
| `make pnr-unit UNIT=<module>` | the same on one unit |
| `make gate` | gate-level runs with the ASAP7 cell models: reset from X in Icarus on unit netlists and on the whole small-build netlist, and the top-level case `small_registers` in Verilator with unit netlists inside the RTL top and on the whole small-build netlist. The whole netlist comes from `make synth-small`, and `make gate` fails without it |

## Measured results

All figures below come from the make target named beside them, run with seed 1 on the RTL of
this release unless the row says otherwise. Targets are the requirements' figures. Timing is
pre-layout (Yosys and OpenSTA, ASAP7 RVT slow corner, data pins only).

The rows of `make test-top`, `make coverage`, `make formal` and `make mutants` come from one
`.ci/run` on a clean clone of the final RTL, with 131 top-level CI cases. The long runs (`make test-latency`, `make test-showers` and `make test-convergence`)
ran on this release's RTL before the reset gating of the register block's enables (design review
row 49) and before the comment and width edits, which leave the elaborated logic unchanged (both
builds' Yosys RTLIL identical apart from source positions). None of the long runs holds a valid
through a reset, which is the only case row 49 changes.

| target | requirement | measured | make target |
| --- | --- | --- | --- |
| latency | at most 640, no variation | L = 630 in both builds on every frame of the 131 CI cases, variation 0 in each. Of the 5,711 frames 5,654 are bit-exact, 54 are checked for order only where their cases plan it, and 3 are cut by a reset on purpose | `make test-top` |
| latency, long run | 20,000 events of empty, dense, error and register-write traffic | L = 630 on all 20,000 frames, variation 0, every frame bit-exact, on a mix of empty, high-occupancy and shower events with CRC errors, drops inside a frame, lanes at skew 16 and commits under traffic | `make test-latency` |
| throughput | one event per 90 cycles | one frame every 90 cycles over 20,000 consecutive frames, none lost or duplicated | `make test-latency` |
| shower clusters (use case 1) | 20,000 shower events bit-exact at constant L | 20,000 of 20,000 frames bit-exact, L = 630, variation 0, every event converged | `make test-showers` |
| cluster, jet and sum ET | bit-exact against the model | every cluster, jet, HT and missing-ET field of the 5,654 exact frames of the 131 CI cases bit-exact, both builds | `make test-top` |
| convergence | at least 99.9 % on the high-occupancy set | 99.87 % (9,987 of 10,000), not met, with the 13 unconverged events listed | `make test-convergence` |
| far-tower energy | every far tower reaches its component's leading seed | far drop in 0 of 10,000 high-occupancy events (8,028 with the earlier three records per row), 0 of 20,000 shower events and 0 of 20,000 mixed events, every frame bit-exact | `make test-convergence`, `make test-showers`, `make test-latency` |
| centroids | within 1/16 tower of a float model | 0 of 289,562 high-occupancy clusters beyond 1/16 tower (largest 0.034) against a float split of the shares, and 0 of 52,942 shower clusters (largest 0.033) | `make test-convergence`, `make test-showers` |
| independent clustering check | SciPy labels and iterated `grey_dilation` agree, one more sweep changes nothing | 0 failures on the 9,987 converged high-occupancy events and all 20,000 shower events | `make test-convergence`, `make test-showers` |
| missing-ET accuracy | 2 LSB, one table step | worst 0.501 counts and 0.582 angle units (one step is 14.2) over 10,000 high-occupancy events, and 0.501 counts and 0.585 units over 20,000 shower events, none beyond either target, against NumPy float sums with exact cosines | `make test-showers`, `make test-convergence` |
| jets, unit | bit-exact against an independent implementation | 509 jets of 100 events (lone towers at every eta and seam row, equal pairs 1 to 8 apart, hot towers beside single counts, patterns repeating around phi, seam, eta edges, plateaus, saturation, more than 12 candidates, failed lanes, random), both builds | `make test-unit-jet` |
| coverage | 90 % of lines and branches, cover points hit | 98.8 % of lines (737 of 746) and 98.7 % of branches (995 of 1,008), all 9 cover points hit, with five exclusions (assertion and cover code, and the functions that run only at elaboration in four files) | `make coverage` |
| formal | ordering, ownership, nothing lost, progress within a bound | 18 unbounded proofs pass by k-induction (depths 4 to 26), 270 s of proof time run two at a time: event order at a fixed offset through the ingest, calibration, pile-up, seed, the four sweeps, the cluster delay line, jets and sums, the queue budget, deadline and ownership at eta 4 and at the sizes of both builds, and the fixed release | `make formal` |
| mutants | every row caught or waived with a reason | 84 rows: 80 caught by their unit test, 2 proved equivalent by eqy, 2 waived with reasons, none survived | `make mutants` |

| unit | worst setup slack at 2.5 ns | make target |
| --- | --- | --- |
| `cct_ingest` | +1,364 ps | `make synth-unit UNIT=cct_ingest` |
| `cct_calib` | +646 ps | `make synth-unit UNIT=cct_calib` |
| `cct_pileup` | +861 ps | `make synth-unit UNIT=cct_pileup` |
| `cct_csr_spy` | +632 ps | `make synth-unit UNIT=cct_csr_spy` |
| `cct_seed` | +1,297 ps | `make synth-unit UNIT=cct_seed` |
| `cct_sweep` (pass 2 of the overlapped schedule) | +1,514 ps | `make synth-unit UNIT=cct_sweep SYNTH_PARAMS="Forward=0 BreakRow=30 NextBreak=66"` |
| `cct_queue` (two engines, three copies) | +888 ps (pop pipeline 1,601 ps) | `make synth-unit UNIT=cct_queue` |
| `cct_split` (with the divider) | +898 ps | `make synth-unit UNIT=cct_split SYNTH_FILES=rtl/cct_div.sv` |
| `cct_props` | +522 ps (far stage bank select) | `make synth-unit UNIT=cct_props SYNTH_FILES=rtl/cct_div.sv` |
| `cct_jet` | +895 ps | `make synth-unit UNIT=cct_jet` |
| `cct_sums` | +194 ps | `make synth-unit UNIT=cct_sums` |
| `cct_sort_out` (with the jet and sums store) | +1,180 ps | `make synth-unit UNIT=cct_sort_out` |

The unit runs synthesize the RAM wrappers as flops, so their areas and memory paths are
approximate. `make synth` synthesizes both whole builds one after the other. Each build is
elaborated once, and every kept unit is then mapped in its own Yosys process with the kept units
below it as black boxes, several at a time as the cores and free memory allow (`SYNTH_JOBS`). No
optimization crosses a unit boundary in either case, and on the small build one process keeping
the same hierarchy gave 1,433,160 cells and +439 ps against 1,433,535 cells and +445 ps here, with
the same 203,111 flops. One process on the large build passed 12 GB and was stopped, while a unit
process stays under 3 GB. The unit netlists are joined and OpenSTA times the
whole build. The summary (`build/synth/<build>/summary.txt`) gives cells, flops, macros and worst
slack per unit, the macro list, the worst paths and the two large flop arrays.
Every RAM wrapper over 4,096 bits is tiled onto the platform's `fakeregfile` macros (one read
and one write port), and OpenSTA reads their Liberty. The wrappers switch
to the macros only under `CCT_RAM_MACROS`, which the synthesis script alone defines, so lint and
simulation see the behavioural arrays. An array more than eight tiles wide drives its enables and
addresses through a buffer tree (`cct_ram_fanout`), because the mapper takes the tile pins for one
small load. Without it the 65 tiles of the large build's seed row FIFO cost about 2 ns on one
minimum-size gate. Both builds were run while other jobs shared the machine, so the wall times are
long. The small build ran on this release's RTL before the reset gating of the register block's
enables (design review row 49). The large build ran on the RTL before the jet peak key, the
far-tower label slots and the trig table without a ROM, and has not been run again. Those changes
were timed for it by unit synthesis only (table above): the jet unit grew from 181,472 to 356,979
cells and the properties unit from 1,113,924 to 1,199,410 cells in `make synth-unit`.

| build | cells | flops | macros | worst setup slack at 2.5 ns | time and peak memory | make target |
| --- | --- | --- | --- | --- | --- | --- |
| small | 1,523,783 | 211,920 | 114 `fakeregfile` | +639 ps (`cct_queue_engine` FIFO write from the queue input register) | 44 min on four parts at a time, 2.1 GB per part; OpenSTA 9 min, 5.2 GB | `make synth-small` |
| large | 2,673,870 | 365,008 | 213 `fakeregfile` (135 32x46, 76 128x64, 2 64x64) | +574 ps (`cct_queue_engine` FIFO write from the queue input register) | 35 min on four parts at a time, 2.8 GB per part; OpenSTA 5 min, 9.1 GB | `make synth-large` |

The two largest flop arrays are the queue frame (27,648 flops in the small build, 69,120 in the
large one by its three copies of 72 x 40 x 8 bits) and the calibration tables (18,688 in the small
build, 46,720 in the large one by their declarations). They are flops
because every pop reads and writes a 3x3 neighbourhood in nine banks each cycle with forwarding,
and every tower reads its ring's table every cycle (see the architecture notes). Timing covers
data pins only. The reset, the paths from its synchronizer and the recovery and removal checks
are left to layout, because the synchronized reset is one unbuffered net of about 20,000 loads
until the reset tree is built. The reset reaches logic only through the asynchronous pins of
flops and, in the register unit, the three ready terms, which also gate the unit's write, read,
table and command enables (design review row 49). Layout times those paths once the reset tree
is in place.

`make pnr` lays out every unit in `PNR_UNITS` with the stock OpenROAD flow from one config and
one SDC (`syn/pnr`), at 2.5 ns with a maximum external delay of 500 ps and a minimum of 125 ps on
every other port, in the small build's configuration or the reduced one given below. The figures
are after detailed routing, timed on the extracted parasitics at the ASAP7 slow and fast corners,
with the flow on two to four threads beside other jobs, so the run times are long. Utilization
is the cell area over the core area. Every unit in the table has every net routed. The run time
is the sum of the flow's stage times. `PNR_KEEP=1` continues a run from its last finished stage
when the unit's RTL, parameters and config are unchanged. The `cct_sums` and `cct_split` runs
were continued that way from global routing, `cct_split` because its detailed routing had to
wait for memory.

The macro halo beside the pins is 5 um since this release (2 um before), because the RAM tiles
have their pins on one long side and the 2 um halo left no placement rows at the pins, where
clock tree synthesis puts the macros' clock buffers (`cct_split_delay` failed on that). The halo
is read only by macro placement, so the units without macros are laid out exactly as before.
`cct_sweep` (two tiles) was laid out with the 2 um halo, because its run had started before the
change. It passes, and a run with the 5 um halo is still to be made.

Two more settings of the config changed in this release. The output FIFO (`cct_sort_out_fifo`)
is nine RAM tiles and few cells, and at the 40 % utilization of the other units the halos beside
its tiles filled the core, so macro placement failed. It is laid out at 20 %. Hold is now
repaired with a 20 ps margin after clock tree synthesis and global routing, because `cct_pileup`
was repaired to zero margin and then routed with a hold slack of -5.9 ps at the fast corner, on
the write data of a RAM tile. With the margin it passes, continued with `PNR_KEEP=1` from
placement (its run time counts the stages of both runs up to placement and the second run from
clock tree synthesis, whose detailed routing ran on eight threads). The other units in the table
below were laid out before the margin was added. Since their runs, the RTL of every unit in the
table has changed only in named widths and in the place of assertions, neither of which changes
the logic.

| unit | configuration | cells | flops | macros | core area | utilization | worst setup slack, slow / fast corner | worst hold slack, slow / fast corner | DRC violations | run time, peak memory | make target |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `cct_queue_readout` | small build | 2,685 | 431 | 0 | 854 um<sup>2</sup> | 46 % | +1,153 ps / +1,339 ps | +14 ps / +43 ps | 0 | 13 min, 1.8 GB | `make pnr-unit UNIT=cct_queue_readout` |
| `cct_sort_out_fifo` | as in the product (80 beats of 129 bits), 20 % utilization | 2,750 | 300 | 9 | 5,847 um<sup>2</sup> | 22 % | +1,224 ps / +1,372 ps | +17 ps / +12 ps | 0 | 50 min, 3.4 GB | `make pnr-unit UNIT=cct_sort_out_fifo` |
| `cct_pileup` | 8 eta, 2 lanes, 20 ps hold margin | 25,922 | 2,114 | 2 | 9,374 um<sup>2</sup> | 42 % | +1,027 ps / +1,779 ps | +62 ps / +15 ps | 0 | 65 min, 9.4 GB | `make pnr-unit UNIT=cct_pileup` |
| `cct_seed` | small build | 11,303 | 1,204 | 0 | 3,645 um<sup>2</sup> | 42 % | +1,282 ps / +1,638 ps | +29 ps / +40 ps | 0 | 128 min, 4.1 GB | `make pnr-unit UNIT=cct_seed` |
| `cct_split` | 4 eta, 1 lane | 25,589 | 5,016 | 0 | 9,905 um<sup>2</sup> | 43 % | +895 ps / +1,497 ps | +51 ps / +20 ps | 0 | 114 min, 9.3 GB | `make pnr-unit UNIT=cct_split` |
| `cct_split_delay` | small build | 26,384 | 3,450 | 18 | 19,200 um<sup>2</sup> | 44 % | +882 ps / +1,373 ps | +61 ps / +49 ps | 0 | 195 min, 10.4 GB | `make pnr-unit UNIT=cct_split_delay` |
| `cct_sums` | small build | 31,568 | 3,091 | 0 | 9,888 um<sup>2</sup> | 43 % | +335 ps / +1,420 ps | +47 ps / +20 ps | 0 | 126 min, 9.6 GB | `make pnr-unit UNIT=cct_sums` |
| `cct_sweep` | small build, pass 2, 2 um halo | 20,995 | 1,697 | 2 | 7,484 um<sup>2</sup> | 42 % | +1,350 ps / +1,635 ps | +18 ps / +17 ps | 0 | 176 min, 8.3 GB | `make pnr-unit UNIT=cct_sweep` |

The units below have no passing layout. Each was taken through the flow's synthesis and floorplan,
with macro placement, tap cells and the power grid, on the RTL of this release before the reset
gating of the register block's enables, and in the configuration that its layout run will use. The cells are counted after the flow's synthesis,
before the tie cells, buffers and clock tree of the later stages. Utilization is that of the
floorplan. Time is the wall time of the whole run beside other jobs, and memory is the peak of
its largest stage.

| unit | configuration | cells after the flow's synthesis | macros | core area | utilization | floorplan | time, peak memory | make target |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `cct_props_gather` | 4 eta, 1 lane | 23,865 | 0 | 9,198 um<sup>2</sup> | 40 % | pass | 5 min, 0.4 GB | `PNR_TARGET=floorplan PNR_CORES=2 make pnr-unit UNIT=cct_props_gather` |
| `cct_ingest` | small build | 30,431 | 0 | 10,929 um<sup>2</sup> | 40 % | pass | 4 min, 0.4 GB | `PNR_TARGET=floorplan PNR_CORES=2 make pnr-unit UNIT=cct_ingest` |
| `cct_calib` | 4 eta, 1 lane | 32,812 | 0 | 11,403 um<sup>2</sup> | 42 % | pass | 5 min, 0.5 GB | `PNR_TARGET=floorplan PNR_CORES=2 make pnr-unit UNIT=cct_calib` |
| `cct_props_far` | 8 eta, 2 lanes, 8 labels | 33,280 | 0 | 11,397 um<sup>2</sup> | 40 % | pass | 7 min, 0.5 GB | `PNR_TARGET=floorplan PNR_CORES=2 make pnr-unit UNIT=cct_props_far` |
| `cct_props_seeds` | small build | 34,345 | 43 (32x46) | 22,747 um<sup>2</sup> | 41 % | pass | 10 min, 0.5 GB | `PNR_TARGET=floorplan PNR_CORES=2 make pnr-unit UNIT=cct_props_seeds` |
| `cct_props_final` | small build, 1 lane, 16 labels | 34,841 | 0 | 12,111 um<sup>2</sup> | 40 % | pass | 4 min, 0.5 GB | `PNR_TARGET=floorplan PNR_CORES=2 make pnr-unit UNIT=cct_props_final` |
| `cct_queue_engine` | small build | 36,084 | 0 | 11,271 um<sup>2</sup> | 40 % | pass | 6 min, 0.5 GB | `PNR_TARGET=floorplan PNR_CORES=2 make pnr-unit UNIT=cct_queue_engine` |
| `cct_sort_out_bitonic` | 32 inputs, 16-bit keys, 2 layers per stage | 36,737 | 0 | 11,810 um<sup>2</sup> | 40 % | pass | 4 min, 0.5 GB | `PNR_TARGET=floorplan PNR_CORES=2 make pnr-unit UNIT=cct_sort_out_bitonic` |
| `cct_jet` | 4 eta, 1 lane | 38,977 | 0 | 14,216 um<sup>2</sup> | 40 % | pass | 5 min, 0.5 GB | `PNR_TARGET=floorplan PNR_CORES=2 make pnr-unit UNIT=cct_jet` |
| `cct_csr_spy` | 8 eta, 2 lanes | 39,051 | 2 (128x64) | 15,198 um<sup>2</sup> | 41 % | pass | 12 min, 0.5 GB | `PNR_TARGET=floorplan PNR_CORES=2 make pnr-unit UNIT=cct_csr_spy` |
| `cct_sort_out` | small build, 16 clusters | 39,449 | 28 (26 32x46, 2 64x64) | 20,354 um<sup>2</sup> | 41 % | pass | 10 min, 0.5 GB | `PNR_TARGET=floorplan PNR_CORES=2 make pnr-unit UNIT=cct_sort_out` |
| `cct_queue_frame` | 4 eta, 1 lane | 60,321 | 0 | 18,547 um<sup>2</sup> | 40 % | pass | 4 min, 0.6 GB | `PNR_TARGET=floorplan PNR_CORES=4 make pnr-unit UNIT=cct_queue_frame` |

In earlier releases `cct_jet` reached detailed routing with the peak key and was stopped in its
first iteration to keep the machine's memory for two other runs, and `cct_csr_spy` was stopped in
global routing before its spy capture changed twice. Neither has been routed since.

Macro placement passes on every unit with macros. On `cct_props_seeds` and `cct_sort_out` it
warns that it found no solution at its target utilization of 0.6 and raised it to 0.67, and it
then places every macro. The 43 tiles of `cct_props_seeds` and their halos cover 63 % of its core,
against 48 % in `cct_sort_out`, so it is the unit most likely to need a lower utilization of its
own if placement finds it too dense. The floorplan adds a tie cell for the unused set or reset pin
of every flop with an asynchronous reset, 4,677 of them in `cct_calib`, which brings its
utilization to 42 %. The floorplan's setup repair finds negative slack only in `cct_calib`
(-12.3 ns at a set pin of the tables) and `cct_csr_spy` (-3.3 ns at the AXI4-Lite ready outputs),
both on the reset net, which stays unbuffered until placement builds its tree.

We keep the small build wherever a unit comes to about 30,000 cells after the flow's synthesis,
which routes in about an hour, and reduce the eta and lane counts (or a unit's own size
parameter) where it is well past that. The smallest configuration the package allows is 4 eta
and 1 lane, because the eta count must be four times the lane count.

- `cct_sweep` is laid out as pass 2 of the schedule (`Forward 0 BreakRow 30 NextBreak 66`), one
  of the four instances of the small build.
- `cct_pileup` goes at 8 eta and 2 lanes, because the small build is 49,205 cells.
- `cct_csr_spy` goes at 8 eta and 2 lanes, because the small build was 40,686 cells in an earlier
  release. Its registers, counters and spy frame do not depend on the lane count, so two lanes
  bring it only to 39,051 in this release, and it is expected to route for longer than an hour.
- `cct_split`, `cct_calib` and `cct_jet` go at 4 eta and 1 lane, the smallest configuration.
  Their small-build sizes in the flow were not measured here. `cct_jet` has no size parameter of
  its own, so it goes at 38,977 cells, and it is expected to route for longer than an hour.
- `cct_ingest` and `cct_queue_engine` go in the small build.
- `cct_queue_frame` goes at 4 eta and 1 lane, the smallest configuration, and is still 60,321
  cells (200,864 in the small build), because every pop reads and writes a 3x3 neighbourhood in
  each of its three copies with forwarding. It is expected to route for well over an
  hour and was the last unit added to the layout list.
- `cct_split_delay` is laid out in the small build. Its row types default to those of the cluster
  unit, so that it can be the flow's top level.
- `cct_sums` is laid out in the small build. Its cosine and sine table is generated as one select
  per row with the rows OR-ed together, because the flow's synthesis turned the earlier case
  statement into a 6,144-bit ROM, over its limit of 4,096 bits for a memory.
- `cct_props` is laid out as its four parts, because no configuration brings it near the size
  that routes (1,199,410 cells in `make synth-unit` at the large build). Each part has default
  types equal to those that `cct_props` passes, so that it can be the flow's top level, and
  `cct_props_far` and `cct_props_final` have a label count (`NumLabels`, 64 in the product) that
  only a layout sets lower. The reduced parts are not product configurations and are not
  simulated.
  - `cct_props_gather` goes at 4 eta and 1 lane. It is 112,211 cells in the small build and 53,495
    at 8 eta and 2 lanes. Its window rows are packed arrays, because the flow's synthesis made a
    13,064-bit memory of the unpacked shift register and rejected it.
  - `cct_props_seeds` goes in the small build, with 43 register-file macros.
  - `cct_props_far` goes at 8 eta, 2 lanes and 8 labels. It is 148,687 cells in the small build,
    61,708 at 16 labels and 46,546 at 8 eta and 16 labels. Its pools take about 1,800 cells per
    label, and 8 eta is the least that holds the 8 far labels it takes per row.
  - `cct_props_final` goes at 1 lane and 16 labels, with its three dividers at their product
    widths. It is 201,997 cells in the small build (4 lanes, 64 labels), 53,538 at 1 lane and 32
    labels and 55,424 at 2 lanes and 16 labels.
  - The event banks of `cct_props` itself (the tags and seed phi of two events, 1,146 flops) are in
    none of the parts and are not laid out.
- `cct_sort_out` is laid out at 16 clusters (`NumClusters`, 64 in the product), with its frame and
  jet RAMs, its output FIFO and a 16-input network with the product's 32-bit keys. It is 224,034
  cells after the flow's synthesis in the small build, of which the 64-input network alone is
  203,712.
  - `cct_sort_out_bitonic` goes alone at 32 inputs with 16-bit keys and two layers per stage. It is
    72,065 cells at 32 inputs with 32-bit keys and 24,399 at 16 inputs, the size already inside the
    `cct_sort_out` layout.
  - `cct_sort_out_fifo` goes as in the product.
- `cct_cluster`, the whole `cct_queue` and the top level are not in `PNR_UNITS`, and the queue is
  laid out as its engine and readout, because its three frame copies alone are 27,648 flops in
  the small build.

The gate-level runs below use the `synth-unit` netlists (large-build parameters, RAMs as flops),
the kept units of the small build, each synthesized alone with its macros by the commands of
`make synth` (`build/synth/small_parts`), and the whole small-build netlist of
`make synth-small`. The reset check starts every flop and macro word at X, holds the inputs idle
and requires every control output of `dv/gate/units.txt` to be known for 200 cycles after reset
(700 on the whole netlist). The top-level case is `small_registers` (8 events with 27 clusters
and 29 jets, 41 register writes), checked against the model as on the RTL. The verification
notes describe the checks.

Every netlist is read as the flow writes it. `make gate-top` and `make gate-top-unit` verilate
each kept unit in a Verilator process of its own, under plain module names, because Verilator
5.052 flattens a block with an escaped name into the top. The rewrite of the combinational cells
as assignments was removed once the whole netlist passed the reset check without it. The
whole-netlist runs had up to 20 GB and shared the machine with simulations and unit runs under
3 GB only, while the earlier unit runs of this release shared it with layouts.

The RTL column gives the RTL of each row. "final" is the RTL of this release. "final before row
49" is the same RTL before the reset gating of the register block's enables (design review row
49), which changes `cct_csr_spy` alone. The comment and width edits of this release leave the
elaborated logic of both builds unchanged. "this release" rows ran before design review rows 46
to 48, which change `cct_csr_spy`, `cct_ingest` and `cct_sort_out`, and rows marked "earlier" on
the RTL of an earlier release, and neither has been run again. The earlier `cct_ingest` and
`cct_csr_spy` rows are from the RTL with the resync search from the write cycle and the spy event
at T0 beside a command, the `cct_jet` rows from the RTL with the peak key, and the earlier
`cct_props` row from the RTL with the far-tower slots, before its parts gained their layout
parameters and default types.

| unit | check | result | RTL | make target |
| --- | --- | --- | --- | --- |
| flop models | shift chains, platform models in Icarus and ours in Verilator | pass in both | earlier | `make gate-flops` |
| `cct_ingest` (large parameters, 73,432 cells) | reset withheld, X must be seen | pass, X on 10 of 14 outputs (Icarus 14 s and 0.8 GB to compile, 16 s and 0.3 GB to run) | this release | `make gate-self` |
| `cct_ingest` (large parameters, 73,432 cells) | reset from X | pass, 14 outputs known for 200 cycles (Icarus 13 s and 0.8 GB to compile, 22 s and 0.3 GB to run) | this release | `make gate-units GATE_UNITS="cct_ingest cct_csr_spy"` |
| `cct_seed`, `cct_sweep` (pass 2), `cct_sums`, `cct_queue_readout` (large parameters) | reset from X | pass | earlier | `make gate-units` |
| `cct_csr_spy` (large parameters, 264,235 cells) | reset from X | pass, 17 outputs known for 200 cycles (Icarus 47 s and 2.7 GB to compile, 59 s and 0.9 GB to run) | this release | `make gate-units GATE_UNITS="cct_ingest cct_csr_spy"` |
| `cct_pileup` (large parameters, 301,587 cells) | reset from X | pass, 4 outputs known for 200 cycles (Icarus 41 s and 3.0 GB to compile, 35 s and 1.1 GB to run) | earlier | `make gate-units GATE_UNITS=cct_pileup` |
| `cct_sort_out` (large parameters, 299,442 cells, whole netlist) | reset from X | pass, 4 outputs known for 200 cycles (Icarus 111 s and 3.0 GB to compile, 68 s and 1.1 GB to run) | earlier | `make gate-units GATE_UNITS=cct_sort_out` |
| `cct_ingest` (small build, 30,374 cells) | reset from X | pass, 14 outputs known for 200 cycles (Icarus 6 s and 0.3 GB to compile, 8 s and 0.1 GB to run) | this release | `make gate-small-units GATE_PARTS="ingest csr_spy"` |
| `cct_csr_spy` (small build, 34,131 cells) | reset from X | pass, 17 outputs known for 200 cycles (Icarus 8 s and 0.4 GB to compile, 13 s and 0.2 GB to run) | this release | `make gate-small-units GATE_PARTS="ingest csr_spy"` |
| `cct_calib`, `cct_pileup`, `cct_seed`, the four sweeps, `cct_split_delay`, `cct_split` (small build) | reset from X | pass | earlier | `make gate-small-units` |
| `cct_sums` (small build, 26,747 cells) | reset from X | pass, 1 output known for 200 cycles | earlier | `make gate-small-units GATE_PARTS=sums` |
| `cct_jet` (small build, 127,212 cells) with the peak key | reset from X | pass, 2 outputs known for 200 cycles (Icarus 55 s and 1.3 GB to compile, 34 s and 0.5 GB to run) | earlier | `make gate-small-units GATE_PARTS=jet` |
| `cct_sort_out` (small build, 209,097 cells) | reset from X | pass, 4 outputs known for 200 cycles (Icarus 181 s and 2.1 GB to compile, 55 s and 0.8 GB to run) | this release | `make gate-small-units GATE_PARTS="sort_out queue"` |
| `cct_queue` with its frame (small build, 270,317 cells) | reset from X | pass, 3 outputs known for 200 cycles (Icarus 87 s and 2.8 GB to compile, 63 s and 1.0 GB to run), on the second run. The first was killed by the kernel for memory at 2.7 GB after 92 s of compiling (`make gate-small-units GATE_PARTS="sort_out queue"`), beside layouts that held about 17 GB | this release | `make gate-small-units GATE_PARTS=queue` |
| both `cct_queue_engine` instances and `cct_queue_readout` inside the `cct_queue` netlist above | reset from X | pass, 4, 4 and 5 outputs known for 200 cycles (Icarus under 7 s and 0.4 GB each) | this release | `make gate-small-units GATE_PARTS=queue` |
| `cct_props` (small build, 449,384 cells) with the far-tower slots | reset from X | pass, 4 outputs known for 200 cycles (Icarus 779 s and 4.6 GB to compile, 54 s and 1.7 GB to run) | earlier | `make gate-small-units GATE_PARTS=props` |
| `cct_props` (small build, 449,981 cells) with the layout parameters and default types | reset from X | pass, 4 outputs known for 200 cycles (Icarus 1,082 s and 4.6 GB to compile, 157 s and 1.7 GB to run) | final | `make gate-small-units GATE_PARTS=props` |
| `cct_queue_frame` (small build) | reset from X | nothing to check, data outputs only | earlier | `make gate-small-units` |
| `cct_sums` (small build) in the RTL top | `small_registers` | pass, 8 of 8 frames exact, L = 630 (Verilator build 244 s, 0.9 GB) | earlier | `make gate-top-unit GATE_UNIT=sums` |
| `cct_jet` (small build) with the peak key in the RTL top | `small_registers` | pass, 8 of 8 frames exact, L = 630 (Verilator build 1,698 s, 2.7 GB) | earlier | `make gate-top-unit GATE_UNIT=jet` |
| `cct_calib` (small build, 118,275 cells) in the RTL top | `small_registers` | pass, 8 of 8 frames exact, L = 630 (front end 370 s and 2.5 GB, C++ compile 312 s and 1.3 GB with 2 jobs) | earlier | `make gate-top-unit GATE_UNIT=calib JOBS=2` |
| `cct_seed`, `cct_split`, `cct_split_delay`, `cct_pileup` (small build) in the RTL top | `small_registers` | pass, 8 of 8 frames exact, L = 630 | earlier | `make gate-top-unit GATE_UNIT=<name>` |
| `cct_ingest` (small build, 30,374 cells) in the RTL top | `small_registers` | pass, 8 of 8 frames exact, L = 630 (front end 115 s and 0.9 GB, C++ compile 307 s and 0.9 GB with 2 jobs) | this release | `make gate-top-unit GATE_UNIT=ingest JOBS=2` |
| `cct_csr_spy` (small build, 34,131 cells) in the RTL top | `small_registers` | pass, 8 of 8 frames exact, L = 630, 41 register writes and 101 reads checked, no spy readout in this case (front end 138 s and 0.9 GB, C++ compile 310 s and 1.0 GB with 2 jobs) | this release | `make gate-top-unit GATE_UNIT=csr_spy JOBS=2` |
| `cct_ingest` (small build, 29,829 cells) with the deskew valid register, in the RTL top | `small_registers`, `small_late_lock`, `small_lock_discard` | pass, 8, 11 and 16 frames, all exact, L = 630 (front end 105 s and 0.9 GB, C++ compile 175 s and 0.9 GB with 2 jobs) | final | `make gate-top-unit GATE_UNIT=ingest GATE_CASE="small_registers small_late_lock small_lock_discard" JOBS=2` |
| `cct_csr_spy` (small build, 34,321 cells) with the watch of the frame reports, in the RTL top | `small_registers`, `small_fifo_edges`, `small_spy_disarm_t0` | pass, 8, 22 and 10 frames, L = 630, every frame exact except the 9 of `small_fifo_edges` that the case checks for order only (front end 141 s and 0.9 GB, C++ compile 183 s and 0.9 GB with 2 jobs) | final | `make gate-top-unit GATE_UNIT=csr_spy GATE_CASE="small_registers small_fifo_edges small_spy_disarm_t0" JOBS=2` |
| `cct_csr_spy` (small build, 34,369 cells) with the reset gating of its enables | reset from X | pass, 17 outputs known for 200 cycles (Icarus 5 s and 0.4 GB to compile, 8 s and 0.2 GB to run) | final | `make gate-small-units GATE_PARTS=csr_spy` |
| `cct_csr_spy` (small build, 34,369 cells) with the reset gating of its enables, in the RTL top, hierarchical | `small_registers`, `small_fifo_edges`, `small_spy_disarm_t0` | pass, 8, 22 and 10 frames, L = 630, every frame exact except the 9 of `small_fifo_edges` that the case checks for order only (plan 10 s and 0.4 GB, blocks and top 71 s and 0.7 GB, C++ compile 222 s and 0.4 GB with 2 jobs) | final | `make gate-top-unit GATE_UNIT=csr_spy GATE_CASE="small_registers small_fifo_edges small_spy_disarm_t0" JOBS=2` |
| `cct_sort_out` (small build, 209,241 cells) with the bank clear fix, in the RTL top | `small_registers`, `small_release_held` | pass, 8 and 13 frames, L = 630, every frame exact except the 5 of `small_release_held` that the case checks for order only (front end 1,940 s and 4.4 GB, C++ compile 322 s and 1.6 GB with 2 jobs) | final | `make gate-top-unit GATE_UNIT=sort_out GATE_CASE="small_registers small_release_held" JOBS=2` |
| `cct_sort_out` (small build, 209,097 cells) in the RTL top | `small_registers` | pass, 8 of 8 frames exact, L = 630 (front end 2,443 s and 4.4 GB, C++ compile 601 s and 1.6 GB with 2 jobs) | this release | `make gate-top-unit GATE_UNIT=sort_out JOBS=2` |
| `cct_queue`, `cct_props` (small build) in the RTL top | `small_registers` | not run on their own. Both are inside the whole netlist that passes the case (last row) | final | `make gate-top-unit GATE_UNIT=<name> JOBS=2` |
| `cct_ingest` (small build, 29,829 cells), plain | reset from X | pass, 14 outputs known for 200 cycles (Icarus 12 s and 330 MB to compile, 22 s and 119 MB to run) | final | `make gate-small-units GATE_PARTS="ingest csr_spy"` |
| `cct_csr_spy` (small build, 34,321 cells), plain | reset from X | pass, 17 outputs known for 200 cycles (Icarus 17 s and 409 MB to compile, 39 s and 151 MB to run) | final before row 49 | `make gate-small-units GATE_PARTS="ingest csr_spy"` |
| `cct_sums` (small build, 26,746 cells) in the RTL top, flat | `small_registers` | pass, 8 of 8 frames exact, L = 630 (front end 165 s and 0.83 GB, C++ compile 349 s and 0.87 GB with 2 jobs) | final | `make gate-top-unit GATE_UNIT=sums GATE_HIER=0 JOBS=2` |
| `cct_ingest` (small build) in the RTL top, hierarchical with plain module names | `small_registers` | pass, 8 of 8 frames exact, L = 630 (plan 10 s and 0.36 GB, block 52 s and 0.60 GB, top 47 s and 0.51 GB, C++ compile 572 s and 0.35 GB with 1 job, 0.63 GB for the whole run) | final | `make gate-top-unit GATE_UNIT=ingest JOBS=1 GATE_BLOCK_JOBS=1` |
| whole small build (`make synth-small` netlist, 1,523,783 cells) | reset from X | pass, 11 outputs known for 700 cycles (Icarus 836 s and 16.0 GB to compile, 387 s and 5.8 GB to run). With the combinational cells as assignments, a form since removed, it passed too (1,370 s and 12.0 GB, 404 s and 3.7 GB) | final before row 49 | `make gate-small` |
| whole small build (`make synth-small` netlist, 1,523,783 cells), hierarchical with plain module names | `small_registers` | pass, 8 of 8 frames exact, L = 630, variation 0 (plan 257 s and 14.0 GB, blocks and top 7,098 s and 12.7 GB in the largest process, C++ compile 1,308 s and 2.3 GB with 4 jobs, 2 h 25 min in all) | final before row 49 | `make gate-top JOBS=4` |

## Known issues

This version is not marked as release 1.0. The release still needs the layouts of twelve units
and of `cct_sweep` with the present halo (`make pnr`), `make gate` run as one target on the final
RTL, and the convergence target, each in a line below.

Each line is an open item of this release, with its reason.

- Convergence is 99.87 % (9,987 of 10,000, `make test-convergence`) on the high-occupancy set
  against the required 99.9 %. This is the best figure of the break-row sets that fit the latency
  with one frame buffer per sweep. At the 180-cycle deadline every unconverged event has used all
  80 pops, so the pop budget of the requirements is now the limit. A study of the queue model
  (`python3 -m dv.model.queue_study`, architecture notes, Queue pushes) found one duplicate push
  in 19,304 pops. A queued bit per tower against duplicate pushes, a drop of entries known to be
  useless without a frame read, and serving higher labels first each leave the same 13 events
  unconverged, so none of them is built. Only rules that know before a pop that it will raise
  nothing reach 99.94 %, and they need a second read of the frame ahead of issue. Earlier
  attempts (a fixed-point flag alone, 97.5 %, a moved pass-4 break, 99.15 %, and 90 pops, which
  the requirements do not allow, 99.92 %) were measured in the model only.
- A row with more than eight far labels drops the towers of its ninth and later labels into
  unclustered ET, with the far-drop flag and `CNT_FAR_DROP`. No event of the generated sets has
  more than five far labels in a row (`python3 -m dv.model.far_study`), while the eta width allows
  20 in a converged event. The `far_worst` cases reach the drop path.
- A pattern that repeats around the whole phi ring (for example every tower saturated, or an eta
  ring lit evenly) gives no seed, because every tower has an equal neighbour above it and the
  seed tie rule needs that one to be strictly lower. Such a pattern forms no cluster. The jet key
  has a row bit against the same effect, and the seed rule is unchanged in this release.
- The missing-ET angle is compared with float only where the float magnitude is at least one
  count, because below that the angle is rounding noise. The magnitude is compared on every
  event.
- The spy stays armed when `SPY_MATCH` names a crossing ID that never comes, until `DISARM` or a
  new `ARM`.
- Clusters of very low energy can miss the 1/16-tower centroid target, because the shares carry
  the four fraction bits of the specification. On the tie sets, whose random towers take a few
  values, 4 of 18,403 clusters of `small_tie_soak` (largest error 0.234 tower), 6 of 19,095 of
  `tie_soak` (0.119), 2 of `small_tie_soup` (0.195) and 1 of `tie_soup` (0.066) miss it, all with
  E from 0 to 5. The RTL agrees with the model on every one of them (`dv/tb/run_top.sh` on these
  cases), and the generated sets miss it on none (table above).
- Two corners of the jets are reached by no case: a saturated tower exactly five towers from the
  centre with J at most 65535 (which needs an area term that keeps the jet off that tower), and
  eight jet candidates in one row of the large build (seven is the most built so far).
- `make pnr` has not passed. Eight units pass (`cct_queue_readout`, `cct_seed`, `cct_sums`,
  `cct_sweep`, `cct_sort_out_fifo`, `cct_split_delay`, `cct_split` and `cct_pileup`: every net
  routed, no DRC violation, no negative setup or hold slack at either corner), `cct_sweep` with
  the 2 um macro halo of the config before this release's change, and all but `cct_pileup`
  before the 20 ps hold margin. The other twelve units have been taken only to floorplan in this
  release, which each of them passes (layout tables above), and `cct_jet` was stopped in detailed
  routing for memory in an earlier release. `cct_jet`, `cct_csr_spy` and `cct_sort_out` are about
  39,000 cells after the flow's synthesis, well past the 30,000 that routes in about an hour, and
  `cct_jet` is at the smallest configuration already. `cct_queue_frame`, added to the layout list
  in this release, is 60,321 cells at the smallest configuration. Detailed routing is the long
  stage (up to 10.4 GB and one to three hours per unit here, on four threads), and only two fit
  the machine's memory at a time. Its early iterations show mostly M2 end-of-line violations, and
  lower placement density or cell padding may shorten it, which has not been tried because it
  would change the units laid out so far. Most hold buffers sit on paths from input ports (4,380
  of 5,255 in an earlier `cct_split_delay` run), because the SDC's minimum input delay of 125 ps
  is below the clock insertion delay at the fast corner (about 230 to 250 ps).
- `make gate` has not been run as one target. Its release checks pass on the whole small-build
  netlist of this release's RTL before the reset gating of the register block's enables (design
  review row 49): reset from X in Icarus with all 11 control outputs known (`make gate-small`,
  16.0 GB) and `small_registers` with every frame exact (`make gate-top`, 14.0 GB at its
  largest step, 2 h 25 min). The `cct_csr_spy` netlist with row 49 passes the reset check and
  three cases inside the RTL top (rows marked "final"). The unit rows marked "this release" or
  "earlier" have not been run again on the final RTL, and `cct_queue` and `cct_props` have not
  been run inside the RTL top on their own. `make gate-top` names each kept unit by a copy of the
  netlist's modules under plain names, a substitution on module names only, because Verilator
  5.052 flattens a hierarchical block whose name is escaped. Synthesis could write plain names
  instead, which would drop that copy, and has not been changed. In the whole-netlist build every
  block process read the whole netlist (9.4 GB or more each), so two blocks side by side need
  about 21 GB, and the run kept them to one at a time.
  `cct_sort_out` masks `out_tlast_o` with `out_tvalid_o`, because the output data register of its
  FIFO has no reset.
- CI on two cores is estimated at about 37 minutes, above the half-hour aim of the requirements.
  `.ci/run` on a clean clone of the final RTL, pinned to four cores (`taskset -c 4-7`) beside a
  gate-level build on the other cores, took 1,283 s of wall time and 4,432 s of processor time
  (user and system), with every target passing. Half the processor time, about 2,216 s, is what
  two cores of their own would need at best, which is an estimate and not a two-core run. The
  run before the changes below took 3,671 s of wall time and 10,105 s of processor time on four
  more heavily loaded cores, with 127 cases.

  | target | wall, four cores | processor |
  | --- | --- | --- |
  | `make lint` | 32 s | 64 s |
  | `make elab` | 177 s | 224 s |
  | `make test` | 466 s | 1,815 s |
  | `make formal` | 87 s | 313 s |
  | `make coverage` | 5 s | 5 s |
  | `make mutants` | 516 s | 2,011 s |

  The unit builds, both the unit tests and the mutant copies, leave procedural loops rolled
  (`--unroll-count 1`), and the mutant runner runs every unit built as its copies are on the
  unchanged tree before it counts a kill there. On two cores of the shared machine
  (`taskset -c 6,7`, `JOBS=2`, compiler cache empty) this took 15 mutant rows of five units from
  1,056 s to 677 s of processor time (`make mutants IDS="85 24 72 12 31 46 60 84 48 45 64 6 63 62
  70"`), and five unit tests from 537 s to 286 s. These did not pay or needed no change:
  - The copies were already built without coverage counters.
  - A fault in a loop bound, a local parameter or a width renumbers every generated file, so
    ccache reuses nothing of such a copy (66 to 210 s each, against 8 to 59 s for a copy that
    hits the cache).
  - Twenty-four compile groups instead of eight made a full cluster build 15 % dearer, and
    Verilator without `-Wall` or with `-fno-dfg` was no faster.
  - `make test` and `make coverage` build nothing twice.

  The top-level builds have not been tried with rolled loops. The proofs run two side by side
  (`make -j2 formal`), the longest first, and the mutant runner starts with the warm-ups, the
  eqy rows and the heavy units, so that short copies end the run. `queue_copies_large` took
  467 s of its 600 s limit in an earlier run on two cores shared with a mutant run, so a heavily
  loaded machine can bring it close to a time-out.
- A review of the RTL against the coding rules left one point open. The properties finalize
  starts the odd bank first when both banks are ready in one cycle, which the 90-cycle event
  spacing never allows and an order assertion would catch.
- The meeting points of a `SPY_EVENT` read beside a `SPY_CTRL` command, a reset that catches a
  write after one of its channels and differing crossing IDs in a lock window are driven by
  `small_spy_event_commands`, `small_reset_cut_write`, `small_lock_crossing` and `lock_crossing`,
  which pass in CI (`make test-top`). Some limits remain. The cycle in which an
  attempt with differing crossing IDs is discarded is not seen exactly at the ports, because the
  quiet count keeps the next window shut for 32 cycles after the last header, so the cases show
  only that the discard comes no later than that. The first two cases are in CI on the small
  build only, because the specification gives their rules alike for both builds. Expanded once
  for the large build with the same generators and seeds (`python3 -m dv.model.make_case` and
  the binary of `make tb-build`), both passed, though there the 741-word input readout was still
  running at the later `READ_OUT` and `ARM`, which were refused as specified. The testbench
  checks the ready levels of a write with one channel taken only for writes that a reset cuts,
  and not for the other split writes.
  The lock rule does not say whether the headers of disabled lanes are compared, and the model
  compares those of enabled lanes only.
- Mutant rows 4 and 26 are waived with their reasons in the table, and rows 69 and 74 are closed
  by eqy equivalence proofs instead of a test. Eight rows left the table because the queue, sweep
  and properties rework removed their lines.
- The order proofs run at eta 4 and the sort and output proof on the small build, while the
  queue proofs also run at the sizes of both builds. The cluster unit's event order is proved on
  its delay line only. The finalize order of the properties, which depends on the data, is
  checked by assertions in simulation, and so is the path in which HT waits for the missing ET,
  which the block's schedule never takes.
- Coverage leaves out the functions that run only at elaboration (CRC taps, the density
  reciprocal table, the bitonic layer geometry and the sweep's read schedule), each with its
  reason in `dv/coverage/exclusions.txt`. The release of a frame whose sums are missing is one of
  the missed branch points of `make coverage`. The sort and output unit test reaches that release
  in a case of its own, which stops at the specification's assertion and so leaves no coverage
  data.
- At the top level the queue FIFO overflows in both builds, and the staging and the side buffer in
  the large build (`queue_overflow`, `small_queue_overflow`, `make test-top`). A FIFO drop never
  changes a frame, because a push is dropped only behind 256 waiting entries and an event makes at
  most 80 pops, so these cases show that the design drops cleanly and starts every event empty,
  not the buffer depths. No image we found fills the staging of the small build, so its overflow
  is not reached at the top level.
