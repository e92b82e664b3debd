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
- Energy sharing between the two leading seeds within two towers, three far-tower records per
  row into label pools, cluster ET, centroids in 1/16 tower weighted by shares with four fraction
  bits, shape and isolation.
- Jets from full-width 9x9 window sums of the unsubtracted towers (row sums over nine towers,
  column sums over nine line buffers), a separable 9x9 local-maximum test with the seed tie rule,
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
| `dv/` | unit testbenches (`dv/unit`), top-level testbench (`dv/tb`), reference model (`dv/model`), case descriptions (`dv/tests/cases`), proofs (`dv/formal`), coverage report (`dv/coverage`), mutants (`dv/mutants`) |
| `doc/` | specification (`interface.rst`), architecture notes, design review, verification |
| `syn/` | unit and whole-design synthesis and timing scripts for ASAP7 |
| `sw/include/` | register header |

## Building and testing

The test command is `.ci/run`. It installs its Debian and Python packages (GNU make, ccache,
g++, Perl, Python 3, NumPy, SciPy) and runs `make lint`, `make elab`, `make test`, `make formal`,
`make coverage` and `make mutants` on a clean checkout with as many jobs as the machine has
cores, printing the time of each. Verilator 5, slang, Yosys with `read_slang`, SymbiYosys with
Yices and Bitwuzla, and Verible must be on the path. Verilator compiles through ccache, whose
cache is kept in `build/ccache`. The unit tests and the top-level CI cases of `make test` run on
builds with coverage counters, and `make coverage` reuses their data files.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds, and the generated table against its generator |
| `make elab` | Yosys reads both builds and fails on latches, loops, undriven or multiply driven nets |
| `make test` | the model's self-tests, every unit testbench and the top-level CI cases against the reference model |
| `make formal` | SymbiYosys proofs of the queue budget and deadline, the queue's engine and copy ownership, and the fixed release |
| `make coverage` | line, branch and cover-point coverage of the RTL under the unit tests and the top-level CI cases |
| `make mutants` | every row of `dv/mutants/mutants.tsv` against its unit testbench |
| `make test-latency` | 20,000 events of mixed traffic (empty, high-occupancy, showers, lane errors, commits), latency and throughput |
| `make test-showers` | the 20,000-event shower run of use case 1 |
| `make test-convergence` | the 10,000-event high-occupancy run, with the list of unconverged events |
| `make synth` | Yosys and OpenSTA on both whole builds at 2.5 ns, ASAP7 slow corner, with RAM macros |
| `make synth-unit UNIT=<module>` | Yosys and OpenSTA on one unit at 2.5 ns, ASAP7 slow corner |

## Measured results

All figures below come from the make target named beside them, run with seed 1 on the RTL of
this release unless the row says otherwise. Targets are the requirements' figures. Timing is
pre-layout (Yosys and OpenSTA, ASAP7 RVT slow corner, data pins only).

| target | requirement | measured | make target |
| --- | --- | --- | --- |
| latency | at most 640, no variation | L = 630 in both builds on every exact frame of the 40 CI cases, variation 0 | `make test-top` |
| latency, long run | 20,000 events of empty, dense, error and register-write traffic | L = 630 on all 20,000 frames, variation 0, every frame bit-exact, on a mix of empty, high-occupancy and shower events with CRC errors, drops inside a frame, lanes at skew 16 and commits under traffic | `make test-latency` |
| throughput | one event per 90 cycles | one frame every 90 cycles over 20,000 consecutive frames, none lost or duplicated | `make test-latency` |
| shower clusters (use case 1) | 20,000 shower events bit-exact at constant L | 20,000 of 20,000 frames bit-exact, L = 630, variation 0, every event converged | `make test-showers` |
| cluster, jet and sum ET | bit-exact against the model | every cluster, jet, HT and missing-ET field of every CI frame bit-exact, both builds | `make test-top` |
| convergence | at least 99.9 % on the high-occupancy set | 99.87 % (9,987 of 10,000), not met, with the 13 unconverged events listed | `make test-convergence` |
| centroids | within 1/16 tower of a float model | 0 of 289,562 high-occupancy clusters beyond 1/16 tower (largest 0.034) against a float split of the shares, and 0 of 52,942 shower clusters (largest 0.033) | `make test-convergence`, `make test-showers` |
| independent clustering check | SciPy labels and iterated `grey_dilation` agree, one more sweep changes nothing | 0 failures on the 9,987 converged high-occupancy events and all 20,000 shower events | `make test-convergence`, `make test-showers` |
| missing-ET accuracy | 2 LSB, one table step | worst 0.501 counts and 0.582 angle units (one step is 14.2) over 10,000 high-occupancy events, and 0.501 counts and 0.585 units over 20,000 shower events, none beyond either target, against NumPy float sums with exact cosines | `make test-showers`, `make test-convergence` |
| jets, unit | bit-exact against an independent implementation | 312 jets of 70 events (seam, eta edges, plateaus, saturation, more than 12 candidates, failed lanes, random), both builds | `make test-unit-jet` |
| coverage | 90 % of lines and branches, cover points hit | 96.7 % of lines (783 of 810) and 97.7 % of branches (991 of 1,014), all 9 cover points hit, one exclusion (assertion and cover code) | `make coverage` |
| formal | ordering, ownership, nothing lost, progress within a bound | three unbounded proofs (k-induction at depths 12, 4 and 4) pass in about 30 s | `make formal` |
| mutants | every row caught or waived with a reason | 52 rows: 50 caught by their unit test, 2 waived with reasons, none survived | `make mutants` |

| unit | worst setup slack at 2.5 ns | make target |
| --- | --- | --- |
| `cct_ingest` | +1,291 ps | `make synth-unit UNIT=cct_ingest` |
| `cct_calib` | +646 ps | `make synth-unit UNIT=cct_calib` |
| `cct_pileup` | +861 ps | `make synth-unit UNIT=cct_pileup` |
| `cct_csr_spy` | +660 ps | `make synth-unit UNIT=cct_csr_spy` |
| `cct_seed` | +1,297 ps | `make synth-unit UNIT=cct_seed` |
| `cct_sweep` (pass 2 of the overlapped schedule) | +1,514 ps | `make synth-unit UNIT=cct_sweep SYNTH_PARAMS="Forward=0 BreakRow=30 NextBreak=66"` |
| `cct_queue` (two engines, three copies) | +888 ps (pop pipeline 1,601 ps) | `make synth-unit UNIT=cct_queue` |
| `cct_split` (with the divider) | +898 ps | `make synth-unit UNIT=cct_split SYNTH_FILES=rtl/cct_div.sv` |
| `cct_props` | +328 ps | `make synth-unit UNIT=cct_props` |
| `cct_jet` | +938 ps | `make synth-unit UNIT=cct_jet` |
| `cct_sums` | +194 ps | `make synth-unit UNIT=cct_sums` |
| `cct_sort_out` (with the jet and sums store) | +1,130 ps | `make synth-unit UNIT=cct_sort_out` |

The unit runs synthesize the RAM wrappers as flops, so their areas and memory paths are
approximate. `make synth` synthesizes both whole builds one after the other and keeps each unit
as its own hierarchy, so its summary (`build/synth/<build>/summary.txt`) gives cells, flops,
macros and worst slack per unit, the macro list, the worst paths and the two large flop arrays.
Every RAM wrapper over 4,096 bits is tiled onto the platform's `fakeregfile` (one read and one
write port) or `fakeram7` (one port) macros, and OpenSTA reads their Liberty. The wrappers switch
to the macros only under `CCT_RAM_MACROS`, which the synthesis script alone defines, so lint and
simulation see the behavioural arrays.

| build | cells | flops | macros | worst setup slack at 2.5 ns | Yosys time and peak memory | make target |
| --- | --- | --- | --- | --- | --- | --- |
| small | 1,433,160 | 203,111 | 103 `fakeregfile` | +439 ps (`cct_props` seed FIFO read pointer) | 39 min, 6.1 GB | `make synth` |
| large | not finished here (292,092 flops before mapping, on the RTL before the queue rework) | | | not timed | more than 9 GB before mapping | `make synth` |

The two largest flop arrays are the queue frame (27,648 flops in the small build, 69,120 in the
large one by its three copies of 72 x 40 x 8 bits) and the calibration tables (18,688 in the small
build, 46,720 in the large one by their declarations). They are flops
because every pop reads and writes a 3x3 neighbourhood in nine banks each cycle with forwarding,
and every tower reads its ring's table every cycle (see the architecture notes). Timing covers
data pins only. The reset, the paths from its synchronizer and the recovery and removal checks
are left to layout, because the synchronized reset is one unbuffered net of about 20,000 loads
until the reset tree is built.

## Known issues

Each line is an open item of this release, with its reason.

- Convergence is 99.87 % (9,987 of 10,000, `make test-convergence`) on the high-occupancy set against the required 99.9 %. This is the
  best figure of the break-row sets that fit the latency with one frame buffer per sweep. At the
  180-cycle deadline every unconverged event has used all 80 pops, so the pop budget of the
  requirements is now the limit. In the model, 90 pops would give 99.92 % and 100 pops 99.94 %.
  Earlier attempts (a fixed-point flag alone, 97.5 %, and a moved pass-4 break, 99.15 %) were
  measured in the model only.
- 8,028 of the 10,000 high-occupancy events drop at least one far-tower record
  (`make test-convergence`), because their rows hold up to nine runs of far towers and the
  properties keep three per row. The dropped ET goes to unclustered ET and the event carries the
  far-drop flag. No shower event drops a record.
- A jet follows the specification's tie rule on window sums, so an isolated tower gives 81 equal
  sums and its jet sits at the first of them, four rows and four rings before the tower, and no
  centre within four rings of the upper eta edge can win. The rule is kept as specified in this
  release.
- The missing-ET angle is compared with float only where the float magnitude is at least one
  count, because below that the angle is rounding noise. The magnitude is compared on every
  event.
- The spy stays armed when `SPY_MATCH` names a crossing ID that never comes, until `DISARM` or a
  new `ARM`.
- Whole-design synthesis of the large build has not finished here. It passed 9 GB before
  technology mapping and was stopped, so its cells and timing are not shown. The small build meets
  2.5 ns (+439 ps), and every unit of the large build meets it in its own synthesis (table
  above).
- No layout or gate-level simulation has been run (`make pnr` does not exist yet), and
  `cct_split_delay` has not been synthesized on its own, because its five-event delay line would
  be flops in a unit run.
- CI takes 31 minutes on two cores against the half-hour aim. `.ci/run` on a clean clone pinned
  to two cores (`taskset -c 6,7`, empty `HOME`) took 1,879 s while a whole-design synthesis also
  ran on those cores: `make lint` 31 s, `make elab` 149 s, `make test` 991 s, `make formal` 35 s,
  `make coverage` 2 s (it reuses the data files of `make test`) and `make mutants` 671 s. The
  eight-core figure (900 s) was taken before `make coverage` reused those files and has not been
  measured again.
- In that run `make mutants` failed because row 27 was reported as not run. The runner's `tail`
  opened the row's log before the simulation had created it, so the failed check in the log
  (`cluster_bench.sv` line 284) was never read. An earlier run under the same load lost rows 11,
  20, 21 and 55 the same way, and there row 27 was caught.
- Mutant rows 4 and 26 are waived with their reasons in the table. Eight rows left the table
  because the queue, sweep and properties rework removed their lines, and no rows have been drawn
  on the new queue and readout files yet.
- The queue proofs run at eta 4 with a 32-entry FIFO, and event order before the queue is checked
  in simulation only. The reference model checks the sweep schedule with a read-to-write depth of
  four cycles, while the RTL's is three and is checked at elaboration by the sweep itself.
- Coverage counts the functions that run only at elaboration (bitonic layer geometry, CRC taps,
  the density reciprocal table) as missed lines, and no test reaches the release of a frame whose
  sums are missing.
- Staging and FIFO overflow of the queue are reached only in the queue unit test.
