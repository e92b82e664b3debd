# Ingest unit test

The testbench plays recorded lane traffic into `cct_ingest` and compares every output in every cycle with a behavioural model. The model lives in `gen.py`. It is written from the interface specification at the ports and shares no code or structure with the RTL. It computes frame CRCs with `zlib.crc32`.

Both builds are tested at once. `tb_ingest` instantiates one `tb_ingest_bench` with `CfgLarge` (10 lanes) and one with `CfgSmall` (4 lanes), each reading its own vectors. A third bench checks one lane on its own after reset (see below). The test stops with `$fatal` on any mismatch or if the benches do not finish within the watchdog.

## Running

```
python3 dv/unit/ingest/gen.py OUTDIR
verilator --binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
    -f dv/unit/ingest/files.f --top-module tb_ingest
obj_dir/Vtb_ingest +outdir=OUTDIR +verilator+rand+reset+2 +verilator+seed+1
```

## Vectors

For each build, `gen.py` writes `<build>_stim.txt`, `<build>_exp.txt` and `<build>_cases.txt`. A stimulus line holds the inputs of one cycle. An expected line holds the outputs of that cycle, or a single 0 for a cycle in reset, which is not checked.

The register unit is emulated. A commit written in cycle W is pending from W+1. At the T0 where it applies, the bank bit toggles and the active settings take the shadow values in the next cycle, and the pending bit clears 12 cycles after that T0. A resync written in cycle W arrives as a pulse in W+1, and a search that it starts at once starts in W.

The bench checks these outputs in every cycle:

| output | checked |
| --- | --- |
| `t0_o`, `commit_apply_o`, `row_valid_o`, `lane_fail_valid_o`, `flag_valid_o`, `lane_err_o` | always |
| `t0_tag_o` | with `t0_o` |
| `row_o` (first, last, phi, towers) | with `row_valid_o` |
| `row_tag_o` | on the first row |
| `lane_fail_o`, `flag_o` | with `lane_fail_valid_o` |
| `locked_o`, `ever_locked_o`, `resync_active_o`, `lane_skew_o` | always |
| `phase_o` | while locked |
| `lane_accept_o` | over the period of every normal slot, `T0-1` to `T0+88` |

Each case also states what it was built to show: the lane-failure mask of every frame it sends traffic for, and where it matters the T0 cycles and the resync frames. `gen.py` stops if the model disagrees, so a slip in the model that happens to match the RTL does not pass unseen.

## Cases

Traffic is random apart from what a case sets. Idle cycles carry valid words without a start and starts without a valid, which must be ignored. Unless noted, lane 0 has skew 0 in every event and the other lanes take random skews from 0 to 16.

| case | build | traffic |
| --- | --- | --- |
| `basic` | both | clean events |
| `skew_edges` | both | after the lock, every lane steps through skews 0, 16, 17 and 8 |
| `crc_error` | both | a bad trailer on one lane, a flipped row bit on another |
| `lane_drop` | large | a lane drops at row 30 and returns, a one-cycle gap, a missing trailer |
| `wrong_bcid` | large | wrong crossing IDs and lane numbers, two lanes in one event |
| `all_fail` | large | every lane with a wrong crossing ID, then every lane silent |
| `extra_headers` | large | a second header in the window, a lone header after the frame, an early header |
| `disabled_lane` | large | lock with lane 2 disabled and sending stray headers, lane 5 disabled for two events |
| `disabled_first_lane` | large | lane 0, the only lane at skew 0, disabled for the lock and then enabled, failing until a resync moves T0 back to it |
| `spurious_start` | large | starts without valid and a lone header before the traffic |
| `reset_mid_header` | large | reset released inside a header burst, and again later |
| `resync_shift_1`, `_45`, `_89` | large | resync after the traffic phase moves by 1, 45 and 89 cycles |
| `small_resync_shift_45` | small | as `resync_shift_45` |
| `resync_shift_0` | both | resync pulse in a T0, so that slot is a resync slot and the header in the cycle before opens the new window on the same phase |
| `resync_early` | large | traffic 40 cycles early, so the new window opens inside the last normal slot |
| `resync_hold` | large | resync between the first verdict and the takeover, again when locked, once during a search |
| `commit` | large | commit changing the crossing-ID step and orbit, a sum that reaches the orbit exactly |
| `commit_takeover` | large | commit applied at a takeover two periods after the lock event |
| `lock_retry` | both | lock attempts failing on CRC, lane number, duplicate header, crossing ID, a late lane and a drop |
| `quiet_edge` | large | lone headers leaving exactly 31 and exactly 32 quiet cycles before a burst |
| `lock_discard_next`, `lock_discard_same` | large (`_next` also small) | a bad CRC on lane 1 fails the first attempt and the next event follows the trailers at once. Its first header comes one cycle after lane 1's trailer and opens the next window, or (`_same`) in the trailer cycle and opens none |
| `bcid_wrap` | both | an orbit length below the crossing IDs in use, so that a prediction minus the orbit is 4096 or more (orbit 100 and step 250, orbit 0 and step 9 in the small build) |
| `lock_fail_later`, `lock_fail_earlier` | both | a failed attempt (lane 1 drops for two cycles at word 40) whose window opened one cycle later, or earlier, in the phase than the window that locks. From the lock event on, the last lane is 4 cycles late and the others at skew 0 |
| `lock_fail_later_disabled` | both | as `lock_fail_later`, with lane 2 disabled and the failed attempt missing lane 1 |
| `lock_fail_later_resync`, `lock_fail_later_reset` | both | as `lock_fail_later`, after a first lock on another phase that a resync command or a reset ends |

## Lane check after reset

`tb_ingest_lane` drives one `cct_ingest_lane` (small build) directly, with its own slot timer and write pointer, because the ingest accepts no header until a lock, which takes longer than the 16-entry deskew buffer needs to fill. It accepts a header at slot cycle 0 (the longest delay) in the first cycle after reset, twice: after power-on, when the buffer holds only its initial state, and after a reset in the middle of a frame whose valid words are still in the buffer. Every cycle from the reset on must read zero except the frame's own words, 17 cycles after they were sent, and the bench counts the frame words it saw. With `--x-initial unique` and a random seed, a valid bit kept in the unreset array shows up as a stale or random word.

## Model choices

The specification leaves a few points open. The model and the RTL follow these choices.

* The quiet count covers all traffic since reset. A failed attempt or a resync command does not restart it.
* A lock attempt fails in the cycle its first failure shows (duplicate or mismatching header, drop, bad CRC, or a lane still missing at the end of the window). A header one cycle later may open the next window.
* The crossing ID that all lock headers must carry is that of the lowest enabled lane with a header in the opening cycle.
* An old-timer T0 in the verdict cycle is still produced, and it counts for the 90-cycle takeover rule.
* A takeover two periods after the lock event applies the step twice with the settings of the takeover T0.
* A predicted crossing ID keeps the low 12 bits of `prev + step - orbit` when that is 4096 or more.
* `CTRL.RESYNC` between a verdict and the takeover is held. It acts in the cycle before the takeover, so the takeover slot is a resync frame and the search starts again there.
* `locked_o` rises in the cycle after a good verdict and falls when a resync command acts. `resync_active_o` runs from the command to the takeover. `phase_o` follows the frame timer while it runs, otherwise the newest lock.
* A lane's header is accepted when it is the first header of the slot's period and lies in the window, whatever its crossing ID or lane number. Only accepted headers of normal frames update `lane_skew_o`, disabled lanes included.
* Rows of an accepted frame read zero from the first word that breaks it. A lane that fails later (CRC, crossing ID) still passes its words.
* Resync frames send a lane-failure report with an empty mask.
