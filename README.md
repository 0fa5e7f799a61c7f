# Pamiers-PHY

Pamiers-PHY is the digital training and drift-tracking engine of a x32 DDR3L
PHY. It drives the 13 phase interpolators of the PHY (a write DQS, a write
DQ and a read DQS per byte lane, and one for CK/CA), 128 steps per clock
each. It linearizes every interpolator by two-tone code-density counting
into a table in an IHP SG13G2 SRAM macro, steps codes glitch-free in gray
code, levels the writes and trains the read and write eyes of the four lanes
in parallel. In mission it tracks drift in maintenance windows and recovers
lanes from faults. The RTL is Verilog-2005.

This tree is the candidate for release 1.0. It has every feature of the
requirements, meets 80 MHz in synthesis of the whole block, and has been
laid out unit by unit and as a whole block at both corners, with every
routed netlist proven equal to its RTL. The targets the block misses are
listed with their best figures under Known issues.

```
            tone_clk domain             clk domain (80 MHz)
 pd_xor  +-----------------+  4-phase  +-------------+   +----------------+
 pd_early| pmr_cal_counter |<--------->| pmr_cal_ctrl|-->| pmr_lin_builder|
 ------->| 13 channels,    | handshake +-------------+   | pmr_lin_merge  |
         | freq. windows   |-- gates -->+-------------+  +-------+--------+
         +-----------------+            | pmr_tone_mon|          | writes
                                        +------+------+   +------v--------+
  APB  +--------------+   +----------------+   | verdicts | pmr_table     |
 <---->| pmr_apb_regs |<->| pmr_boot_seq,  |<--+          | SRAM, parity, |
  irq  | config,status|   | pmr_recovery,  |              | valid flags   |
       +--------------+   | pmr_watchdog   |              +------^--------+
                          +--+---------+---+                     | lookups
 maint_req/ack +-------------v-----+   |  slots   +--------------+---------+
 <------------>| pmr_drift_tracker |<--+          | pmr_stepper x13        |
               | window control,   |------------->| gray walk, settle,     |
               | probes, estimates |   moves      | working and last-good  |
               +--------+----------+              +-----------+------------+
 trn_req/cmd/gnt  +-----v--------+  +-------+                 | step request
 <--------------->|pmr_train_port|<-|pmr_wl_|                 v
 dq/dqs_smp ----->| read windows,|  |engine,|--> moves +------------------------+
                  | compare,     |  |pmr_eye|          | pmr_pi_out x13 (por_n) |--> pi_code,
                  | match counts |  |trainer|          | code, pending, strobe  |    pi_update
                  +--------------+  +-------+          +------------------------+
```

## Features

- Calibration of all 13 interpolators in parallel: 16,384 samples per code
  (programmable power of two), phase from the XOR duty with the 0/pi fold
  resolved by the early/late sign, step-by-step unwrap from raw code 0.
- Streaming nearest-phase table build with an 8-bit residue per entry, even
  parity, and three checks (monotonic tolerance, three-step gap, one-period
  span). A failed table is left invalid and maps every index to itself.
- Tone check against a band and against low-order ratios to the DRAM clock,
  on a 2^16-cycle window and again on a window over the whole sweep, with
  the limit widened by the count uncertainty at each order.
- Code steppers that walk the shorter way through every raw code, one gray
  bit and one strobe per update, with a programmable settle time and updates
  only in permitted windows. Steps are pipelined, one code every settle
  time plus one cycle (3 cycles at the reset settle time), and a move can
  be aborted. The output stage is
  reset by `por_n` alone, so a controller reset never cuts an update.
- Training command port with up to four reads in flight, per-read arrival
  windows, and per-lane compare with the failing DQ bits.
- Write leveling with majority votes and a circular edge search confirmed by
  a run of ones; read and write eye training with the eye center computed in
  measured phase from the table residues; both work across the code wrap.
- Drift tracker in maintenance windows requested at a programmed interval:
  a center check of every lane in every window, one edge probed a window in
  a fixed rotation (six read windows and two write windows in eight), two
  points of four reads in flight together, write probes to probe words read
  back at home, pass fractions counted by bits and averaged over windows,
  edges and center in measured phase modulo one period, and moves of at
  most one linear step a window with hysteresis and a persistence count.
  An early drop of `maint_ack` is followed by a restore window.
- Boot sequencer with a watchdog on every step, retries widened each time
  (full-circle sweeps, more votes and reads) and fallback to last-good
  codes; the tables that passed are kept when the others are calibrated
  again.
- Error supervisor for mission: center-check fault detection within two
  windows, lane retrain in slots of about 300 cycles while the other lanes
  keep tracking, ending with narrow write and read refreshes so that the
  lane comes back on its drifting eyes, tracking retries and fallback,
  recalibration refused while the tone is lost.
- APB register file with sticky status and one interrupt, C register header
  in `sw/pmr_regs.h`.


## Documents

- `doc/interface.rst`: ports, registers and behaviour, enough to verify from.
- `doc/design.rst`: units, clock and reset domains, contracts between units.
- `doc/design_review.rst`: findings of the reviews of the plan and their tests.
- `doc/verification.rst`: testbench, models and test plan.
- `tools/README.rst`: which tool runs each step, and their versions.

## Running

The test command is

```
make ci
```

It runs these targets, each of which fails on its own:

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped RTL, waivers with their reasons in `rtl/lint.vlt` |
| `make test` | unit and top-level tests of `dv/tests/*.list`, last line `N passed, M failed`; a run listed in `dv/tests/known_issues.list` is reported apart only when it fails with exactly the ERROR lines its pattern names, and fails the target otherwise |
| `make elab` | the elaboration check for latches, loops, undriven and multiply driven nets |
| `make coverage` | instrumented copies of the testbenches, every test once in its shorter form, line, branch and cover-point coverage of `rtl/` (exclusions with their reasons in `dv/coverage/exclusions.txt`) |
| `make formal` | the SymbiYosys proofs of `dv/formal`, then the same harnesses in the simulator with the bound checkers |
| `make mutants-ci` | every row of `dv/mutants/mutants.tsv` on a copy of the tree against its test |

CI calls it through `.ci/run`, which installs the Debian packages it needs
and checks that the tools are present. `make synth`, `make pnr`,
`make eqcheck`, `make gatesim`, `make xstart`, `make mutants` and
`make track-loop` (the closed loop of the tracking rules, with settings in
`LOOP_SET`) run outside CI. The tools behind each target are listed in
`tools/README.rst`.

On the 8-core machine of this release `.ci/run` took 48 minutes on a clean
clone of commit 2a72f38, with nothing else running. `make test` gave 307
passed, 0 failed and 14 known issues there, the same as in the run on
b984342 that the figures below come from.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | RTL, one module per file; `rtl/pmr_rtl.f` lists it, shared constants in `rtl/include/` |
| `dv/` | testbench: `tb/` harness and tests, `models/`, `ref/` reference models, `sva/` bound checkers and cover points, `unit/` unit testbenches, `sim/` our simulation model of the SRAM macro, `tests/` test lists, `mutants/` the mutant table, `coverage/` exclusions, cover list and report, `formal/` proof harnesses, `gate/` netlist benches |
| `doc/` | specification and notes |
| `syn/` | timing constraints and the layout configuration |
| `sw/` | register header |
| `tools/` | tool-specific scripts and make rules |

## Measured results

Each figure names the make target and test that measured it. Top-level
figures are from the `make ci` run of this release on a clean clone
unless the row says otherwise.

| figure | target | measured | target and test |
| --- | --- | --- | --- |
| calibration boot time | at most 2,300,000 tone cycles | 2,166,485 tone cycles (seed 1) | `make test`, `boot_cal_full` |
| write leveling and both eyes | at most 300,000 cycles | 26,568 cycles (seed 1, 70 % grant) | `make test`, `boot_train_full` |
| walk rate with the window open | one code every SETTLE + 1 cycles | 3 cycles per code at the reset SETTLE of 2 (64 codes in 199 cycles), 5 at SETTLE 4, 9 at SETTLE 8 | `make test`, `unit:stepper` (`pace`) |
| linearization | INL at most 0.5 step and strictly monotonic | 18 of 208 models meet it; worst INL 1.35 step; every table within 0.09 step of its model's floor | `make test`, `lin_target` |
| drift tracking, near-ideal interpolators | read DQS within one step of the eye center | worst read DQS 0.86, 0.95 and 0.82 step on seeds 1 to 3 | `make test`, `drift_target_ideal` |
| drift tracking, up to 4 steps of INL | read DQS within one step of the eye center | worst read DQS 1.00, 1.20 and 1.14 step on seeds 1 to 3, each within its floor plus the design note's budget | `make test`, `drift_target` |
| window length | at most 300 cycles at reset settings, 40-step eye | not met: 19 to 36 of 1,500 windows per seed above 300 cycles, longest 311 (seeds 2 and 3, read windows with a move in step 1), median 276 to 277, on seeds 1 to 4 with grants at probability 0.7 per cycle and no bound on the wait, read latency 4 to 32 cycles, drift of one step per 20,000 cycles | `make test`, `window_length`, `window_budget` 1 (known issues) |
| window rate | a window every `TRK_INTERVAL` cycles (1,000) | every one of 39 rises one interval after the one before | `make test`, `window_budget`, `track_window_budget` |
| channel time taken by maintenance | none given | 29.1 % at reset settings with 40-step eyes | `make test`, `window_budget` |
| still eyes | a still eye never moves its lane's code | not met: 229 to 888 moves in 2,000 windows with half the centers half-way between two indices | `make test`, `still_eyes` (known issue) |
| fault detection | within two windows | worst of each kind: stuck sampler bit 2 windows, vanished eye 2, second lane 2, missing bursts 2, tracker window budget 1, lost tone, lookup parity error and grant stall 0; every injected fault is flagged | `make test`, fault list |
| recovery time | within the bound of the interface note (2,050 windows at reset settings) | retrains that pass 68 to 73 windows, 113 for one retried after a parity error; fallbacks 155 to 185 windows | `make test`, fault list |
| other lanes during a recovery | read DQS within one step of the eye center | up to 1.82 steps on drifting eyes | `make test`, `fault_isolation`, `fault_eye_vanish` 2 (known issues) |
| tones rejected by the ratio check | none given | 23.8 % of 70 to 84 MHz at reset settings | `make test`, `tone_sweep` |
| synthesis, slow corner, 80 MHz | no negative slack | met: worst setup slack +0.084 ns (`visit_q[1]` of the tracker's step sequencer, from `span_q[1]` of lane 0), no negative slack; 107,399 cells, 18,048 flops, 1.85 mm² with the SRAM macro (commit eac07c6) | `make synth` |
| layout of the 16 units and of the whole block, slow and fast corners | every net routed, no router DRC violation, no negative setup or hold slack (clk 80 MHz, tone_clk 84 MHz) | met by every unit: worst setup slack +3.544 ns (`move_mux`, slow), worst hold slack +0.151 ns (whole block, fast); figures per unit under Layout and sign-off | `make pnr` |
| equivalence of each routed unit to its RTL | equivalent | 17 of 17 equivalent, the whole block among them | `make pnr`, `make eqcheck` |
| synthesized netlist, top-level test | passes | `track_smoke` seed 1 (quick) passes: boot with calibration, leveling and both eyes, then 30 tracking windows; the routed netlist of the whole block passes it too | `make gatesim` |
| synthesized netlist from X | every control output known after reset | known in every one of 400 cycles after the resets are released | `make xstart` |
| line and branch coverage | at least 90 % of RTL lines and branches, every cover point of the test plan hit | lines 99.7 % (3,306 of 3,316), branches 99.3 % (1,612 of 1,624), 43 of 43 cover points, 6 points excluded with reasons (each test once, shorter forms) | `make coverage` |
| formal proofs | every proof passes | 8 of 8: 7 unbounded (status, watchdogs, one watchdog counter, move ownership, window, stepper, boot order of the tone verdict), the count crossing bounded at 140 steps only | `make formal` |
| mutants | every one killed, at most two waived | 92 rows in the table (the others have left it with their lines): 91 killed, M52 waived as equivalent (proved), 0 not killed | `make mutants-ci` |

## Layout and sign-off

The block has about 107,000 cells, so `make pnr` lays it out unit by unit,
from one flow configuration (`syn/config.mk`) and one SDC
(`syn/pmr_top.sdc`). Each unit is a module directly below `pmr_top`, or the
whole block. It is synthesized alone with that module as top, and the flow
places and routes it at the slow (1.08 V, 125 °C) and fast (1.32 V, −40 °C)
corners of IHP SG13G2. `make pnr UNIT=NAME` lays out one unit and checks it. The unit
names are listed in `syn/units.mk`.

The units hold every module below `pmr_top` but the reset synchronizers.
Because the 13 steppers and output stages are identical, one `stepper` and
one `pi_out` stand for all of them. The logic of `pmr_top` itself (three
reset synchronizers and the selects of the command port, the table writes
and the lookups) is in no unit, so `make pnr` ends with the whole block
(`top`) laid out at once.

The SDC times clk at 80 MHz and tone_clk at 84 MHz, the top of the tone
band. Every port has a maximum delay of 25 % and a minimum of 5 % of its
clock period, on each side. A unit without a clock port keeps its port
delays on a virtual clock of the same name, and the tone counter, which has
no clk port, is timed on tone_clk alone. The two clocks have no fixed
phase, and the paths between them stay timed. The single-bit crossings and
the tone reset are cut at the first flop of their synchronizers. Two
crossings are bundles of data qualified by a synchronized bit, not
synchronizers: the command (`cc_cmd`, `cc_log2`) that the calibration
counter decodes in the tone domain once its synchronized request has risen,
and the count bundle that `pmr_cal_ctrl` loads through its select while its
synchronized acknowledge holds it. Each bundle has a datapath-only maximum
delay of one period of its capturing clock and no hold check, so that it
settles before the qualifier is used. A crossing that the SDC does not name
shows up as a timing failure.

A unit passes when `syn/layout_check.py` finds every net routed (every net
but power and ground is counted, clock and reset nets among them), no DRC
violation left by the router, and no negative setup or hold slack at either
corner. The flow repairs hold to a margin of 0.2 ns. The check fails on a
missing report or a line it cannot read. The equivalence checker then
proves the routed netlist of the unit equal to its RTL in two chained
proofs, the RTL against the synthesized netlist that the flow took and that
netlist against the routed one. Only a proof that ends equivalent passes.

| unit | modules | RTL | cells, synthesis | area, µm² | setup slack slow, ns | setup slack fast, ns | hold slack slow, ns | hold slack fast, ns | equivalence |
| --- | --- | --- | ---: | ---: | ---: | ---: | ---: | ---: | --- |
| `cal_counter` | `pmr_cal_counter` (tone domain) | eac07c6 | 3,379 | 88,662 | 6.750 | 8.015 | 0.301 | 0.204 | equivalent |
| `cal_ctrl` | `pmr_cal_ctrl` | 3054f4f | 847 | 17,914 | 7.080 | 8.405 | 0.356 | 0.199 | equivalent |
| `tone_mon` | `pmr_tone_mon` | 8e1b229 | 2,546 | 44,672 | 4.131 | 8.110 | 0.320 | 0.198 | equivalent |
| `lin_builder` | `pmr_lin_builder`, `pmr_lin_merge` | 0fbb9e3 | 26,968 | 469,801 | 5.370 | 5.888 | 0.315 | 0.194 | equivalent |
| `table` | `pmr_table`, `pmr_table_ram`, SRAM macro | 3054f4f | 520 | 154,464 | 4.086 | 7.391 | 0.200 | 0.197 | equivalent |
| `move_mux` | `pmr_move_mux` | 72488c7 | 820 | 15,987 | 3.544 | 4.947 | 0.407 | 0.173 | equivalent |
| `stepper` | `pmr_stepper`, one of 13 | 72488c7 | 533 | 12,015 | 3.630 | 5.165 | 0.375 | 0.201 | equivalent |
| `pi_out` | `pmr_pi_out`, one of 13 | 72488c7 | 50 | 1,825 | 7.225 | 8.473 | 0.494 | 0.206 | equivalent |
| `train_port` | `pmr_train_port`, `pmr_match_count` | 6130c03 | 2,794 | 54,216 | 4.392 | 5.476 | 0.379 | 0.200 | equivalent |
| `wl_engine` | `pmr_wl_engine`, `pmr_sweep_seq`, `pmr_run_search`, `pmr_lane_moves` | 72488c7 | 4,365 | 80,480 | 6.673 | 8.229 | 0.376 | 0.195 | equivalent |
| `eye_trainer` | `pmr_eye_trainer`, `pmr_sweep_seq`, `pmr_run_search`, `pmr_lane_moves` | c0276f1 | 6,620 | 122,926 | 4.717 | 5.610 | 0.308 | 0.197 | equivalent |
| `boot_seq` | `pmr_boot_seq`, `pmr_boot_cal`, `pmr_boot_train` | 8e1b229 | 1,185 | 34,673 | 5.715 | 7.838 | 0.470 | 0.198 | equivalent |
| `recovery` | `pmr_recovery` | c0276f1 | 1,525 | 31,912 | 3.803 | 5.220 | 0.344 | 0.198 | equivalent |
| `watchdog` | `pmr_watchdog`, `pmr_wdog_count` | 3054f4f | 3,094 | 52,396 | 6.396 | 8.133 | 0.493 | 0.204 | equivalent |
| `apb_regs` | `pmr_apb_regs`, `pmr_reg_config`, `pmr_reg_status` | 72488c7 | 4,581 | 109,573 | 3.882 | 5.239 | 0.443 | 0.197 | equivalent |
| `drift_tracker` | `pmr_drift_tracker` and the `pmr_track_*` and `pmr_window_ctrl` modules | 236cf03 | 40,213 | 649,582 | 4.360 | 5.442 | 0.311 | 0.196 | equivalent |
| `top` | the whole block | eac07c6 | 107,399 | 1,933,033 | 3.818 | 5.519 | 0.314 | 0.151 | equivalent |

Areas are those of the placed standard cells and the macro. Every unit was
routed with no unrouted net, no router DRC violation and no slew,
capacitance or fanout violation in the final metrics. Without `top`, the
units hold 107,036 synthesized cells, counting the stepper and its output
stage 13 times. The proofs compare the macro at its pins and, with two
clocks in a unit, leave glitches and crossings unchecked.

The RTL column gives the commit each unit was laid out from. The release
RTL is that of commit eac07c6. On 3054f4f, 72488c7, c0276f1, 236cf03,
0fbb9e3, 6130c03 and 8e1b229 the modules of the units laid out there, the
include files, the SDC and the layout scripts are the same as on eac07c6.
After c0276f1 the step sequencer of the tracker (`pmr_track_seq`) and the
table merge changed, and `drift_tracker` was laid out again on 236cf03 and
`lin_builder` on 0fbb9e3. After 0fbb9e3 the command port and the boot
sequencer changed (the exits sent in FINISH), and `train_port` was laid out
on 6130c03. After 6130c03 the tone check changed in the calibration
counter, the tone monitor, the boot sequencer and the wiring of `pmr_top`.
`tone_mon` and `boot_seq` were laid out on 8e1b229, and `cal_counter` and
`top` on eac07c6, where the calibration counter changed once more.

The paths from the `maint_ack` pin to the command-port withdrawal and to
the tracker's move abort are timed in the `drift_tracker` and `top` layouts
(worst +4.36 ns and +5.13 ns at the slow corner). The two bundled crossings
have +9.41 ns (command) and +10.09 ns (count) at the slow corner of the
whole block. These four figures come from a timing report on the routed
databases of `make pnr`, run by hand and not part of the target
(`drift_tracker` on 236cf03, the others on the `top` layout of 6130c03).
The report is not kept in the tree, and the three figures of the whole
block have not been measured again on its layout of eac07c6.

The synthesized netlist of the whole block is also simulated. `make
gatesim` runs the top-level harness around it in Verilator, with each cell
modelled from its Liberty function and no timing. The bound checkers and
the probe need nets of the RTL, so they are left out and a stub declares
the probe's calls; the test (`track_smoke`) uses the ports alone. `make
xstart` runs the netlist four-state from unknown register values with the
kit's cell models, releases the resets, and checks that `pi_update`,
`pi_code`, `trn_req`, `trn_cmd`, `maint_req`, `init_done`, `irq`, `pready`
and `pslverr` are known in every cycle from the last cycle of reset on.

## Known issues

The failing test runs are listed with their reasons in
`dv/tests/known_issues.list`. They run in `make test` and are reported
apart only when the run ends on the test's own failure line and every ERROR
line it prints matches the pattern of its row. A hang, a crash, an
assertion or any other error fails the target as usual. No entry below is
a corruption of data or a hang of the block. Two are rules that software
must keep, and they are listed apart.

Targets missed:

- The still-eye requirement is not met at reset settings. A lane whose eye
  stands still with its center half-way between two indices moves between
  them on estimate noise (`still_eyes` 1 to 3, `fault_resets` 1, and the
  still-eye legs of `fault_isolation`). Holding it needs a dead band or a
  persistence count that costs the drift target more than its margin. The
  design note (Drift tracking, Hysteresis and still eyes) gives the trade
  table measured by `make track-loop`, for the customer to choose between
  the two targets. Only `HYST` 240 with `PERSIST` 4 holds a half-way eye,
  and it puts the read DQS up to 1.23 steps from its center.
- While another lane is retrained or falls back, tracked lanes on drifting
  eyes reach up to 1.82 steps (read DQS) and 3.12 (write DQ) from their
  centers, against one step for read DQS (`fault_isolation` 1 and 2,
  `fault_eye_vanish` 2). Every
  window of these lanes agrees with the tracking reference, so the lag
  comes from the rules and the spacing of the windows, not from a wrong
  move.
- After a retrain the write DQ can sit up to 2.4 steps from its drifting
  eye center (`fault_second_lane` 1, against the test's 1.5). A write edge
  is probed once in eight windows, so tracking takes long to pull it in.
  The read DQS comes back on the index nearest its center or a neighbour,
  up to 1.51 steps from the center (`fault_isolation` 2, against the
  test's 1.5).
- The window length target is not met. Under the controller model, which
  grants each command with probability 0.7 in a cycle and so puts no bound
  on the wait, 19 to 36 of 1,500 windows per seed last more than 300
  cycles, the longest 311 (`window_length` 1 to 4), and two windows of
  `window_budget` 1 last 302 and 306 cycles. Each of them is a read window
  with a move in step 1. The design note (Drift tracking, Window length)
  derives 302 cycles for that case, assuming every grant within two cycles
  and probe walks of 20 codes out and 21 back, and the runs exceed both. No
  fixed window content can bound the window under an unbounded grant wait,
  and the RTL was left as it is. A retry window at `RETRY_CFG.SPAN` 4 takes
  about 610 cycles. In the fault tests 8 or 9 of 268 to 298 windows with a
  slot last more than 600 cycles, mostly the last slice of an eye run, and
  each delays the next request by up to about 390 cycles (design note,
  Training path, Retrain cost and drift).
- The drift target is met on near-ideal interpolators but not on every
  random model with up to 4 steps of INL, where read DQS reached 1.20 step.
  Every run stays within its model's half-gap floor plus the budget of the
  design note (`drift_target`).
- The linearization target is missed on 190 of 208 models (`lin_target`).
  Each table reaches its model's floor, the largest distance from a grid
  point to the nearest raw phase, within 0.09 step, and most misses are
  models whose floor is above 0.5 step or whose table repeats a code. A
  7-bit raw code cannot do better on these models.
- At reset settings the ratio check rejects 23.8 % of tones across 70 to
  84 MHz (`tone_sweep`), because the limit at high orders is widened by the
  count uncertainty. A rejected tone leaves the tables invalid, so that
  boot runs unlinearized. Short calibrations (below 16,384 samples a code)
  resolve fewer orders and need a lower `QMAX` for valid tables.

Rules for software:

- A lane carries no application traffic while it is retrained, because
  its swept interpolator rests on a sweep point between slots. Software
  that asks for a retrain with `CTRL.RETRAIN` must keep data off that byte
  lane until the retrain has ended. A lane retrained after a fault carries
  no good data anyway.
- `SETTLE` below 2 at 80 MHz does not meet the interpolator's settle time
  of 20 ns. The register accepts it, because the minimum depends on the
  clock period (interface note, section Interpolator interface).

Weaknesses:

- A parity error in the table entry of a probe point is found only in the
  next window that probes that edge, four windows later for a read edge and
  eight for a write edge, and the retry of the step probes another edge, so
  a lasting error never reaches a fallback and freezes that edge's
  estimate. The lane's center check still fails once the eye has drifted
  away, which starts a retrain. Parity errors are not among the faults of
  the requirements.
- The recovery bound of the interface note is 2,050 windows at reset
  settings, with the time-bounded slices and the two refreshes.
- The interface note (Errors and recovery, Retrain in mission) gives the
  edges at which an early drop near either end of a retrain slot turns
  from one outcome to the other. `drop_bound_start`,
  `drop_bound_read_pause` and `drop_bound_write_pause` check them for a
  slot that starts after a walk or a read-back and for paused slices. The
  starts after returns that change no code (t + 6, t + 7, t + 9), the end
  of a run, a final move that changes no code and the walks to the
  last-good codes were derived from the RTL, and no test checks them. All
  but t + 7 and the final move that changes no code were also seen in
  runs with a temporary probe. After a write-eye point whose move changed no code
  the ports cannot tell whether the slice paused, so those drops are
  accepted either way. The edge at which a run's edge, center and OK
  fields change (u + S + 4) was seen with a temporary probe in 31 runs
  whose final move had steps. Which drops leave those fields as they were,
  and the edge for a final move that changes no code, come from the RTL
  alone, and no test checks the fields after such a drop.
- No test checks the edge up to which a slice stopped by a recalibration
  can still put a command on `trn_req` (interface note, Requests during a
  boot, a retrain or a window). `recal_exit_slice` accepts any number of
  MPR_READs behind the one that waited for its grant, each put on
  `trn_req` at the edge that takes the one before, where the rule allows
  them up to the second edge after `init_done` falls. No test starts a
  slot at the edge at which `init_done` falls, the one case that reaches
  the third edge. Both edges were seen in runs with a temporary probe.
- A watchdog 5 expiry on the grant of the exit that follows an aborted
  slice is charged to the tracker and fails the tracking step of every lane
  tracked in the window, although their steps had passed, as after any
  tracker abort before a window is judged (`abort_exit_grant` 3).
- An eye-trainer move offered in the cycle of its abort can be taken in a
  restore window granted one edge after the drop. The abort reaches the
  stepper in the next cycle, before any step, so no code changes, but the
  stepper does a table lookup in that window.
- The return of a restore window waits until the error supervisor has
  handed the lane of a cut slot back to the tracker. That wait is bounded
  by the drain of the aborted eye run, and no watchdog of its own covers it.
- A watchdog 6 expiry at the end of a move still aborts the move's owner.
  The rule that an expiry at the end of its step has no effect but its
  status is stated for watchdogs 0 to 4 only.
- The controller model stops checking code moves at the restore grant.
  Moves inside a restore window are checked by the tracking reference and
  by the drop tests at the window's end. `drop_launch` drifts the read eyes
  at four times the drift target to get frequent moves, and its restore
  windows have no mode to exit.
- No test drops a restore window by plan, drops at the edge at which
  `maint_req` falls, or starts the retrains of `drop_stress` from a fault
  rather than `CTRL.RETRAIN`. Reachable branches that no test takes are
  listed in the verification note (Coverage, Gaps), among them a cancel
  while the error supervisor waits for its first slot and the saturation
  of the window counters.
- The tracking reference does not model when the command port goes idle
  after a center check, so a drop in that gap would be judged against
  saves that the design has not made yet.
- Among the fault tests only `fault_isolation` compares the moves of the
  lanes outside a fault with the tracking reference model, window by
  window. The others hold them to one step a window and to the isolation
  limits.
- The count crossing is proved to a depth of 140 steps only, and the
  stepper proof covers `SETTLE` 0 to 7. The coverage exclusions of unused
  state codes rest on simulation assertions, not on proofs, and the
  coverage run takes every test once in its shorter form.
- After `rst_n` a watchdog counter has one cycle left, so a step running
  in the first cycle would expire at once. The engines share that reset,
  so it does not happen (verification note, Formal proofs).
- The tone check's retry after a watchdog 1 expiry is timed by
  `tone_retry_wait`, `tone_cut_scan` and `boot_tone_cut_scan`, which
  require it to end 512 cycles later than a clean check plus the budget,
  within 24 cycles. The interface note says "about 512", so the 24 cycles
  are the tests' own figure, and so is the bound of 10 cycles from the end
  of the budget to the expiry in `WDOG_STATUS` that `tone_retry_wait`
  counts from the BOOT write. The note gives no time from the BOOT write
  to the request that starts watchdog 1. The scans write every BOOT at
  one tone phase per seed, so that trials of a seed compare alike, and
  their two seeds find the same edge of the verdict.
- A fault that hands the interpolators to the calibration before they
  have settled after a reset would show at no port or register when
  `SETTLE` is at its reset value, because the tone side starts no window
  before edge 34 after the reset. Only the bound checkers of the hand-over
  report it, in `boot_first_cycle` and `boot_after_short_reset`, which
  write BOOT in the first access cycle after the reset.
- A pulse of `tone_rst_n` shorter than one clk period less one tone
  period, with a tone above 80 MHz, can pass between two rising clk edges.
  The tone side's reset synchronizer then holds the tone domain in reset
  for one or two tone periods only, the controller never sees the tone as
  lost, and the boot in TONE judges the count of the window that the
  reset cut (a probe run on a copy with a pulse of zero width at 83.9 MHz
  gave `TONE_BAND` on a count of 2,473). The interface note gives no least
  width for `tone_rst_n`, and a third stage in that synchronizer would
  close the gap. The RTL was left as it is.
- `backstep_wrap` 2 fails (known issue): the table of pi 8, whose code 1
  lies 1.2 steps before code 0, fails its checks at 1,024 samples a code
  in that seed's measurement noise, where the test requires every corner
  within two steps to pass. The design agrees with the calibration
  reference on every table. The seed passed before this release's changes
  to the tone check moved the boot by a few cycles, which changed the
  noise that the sweep sees.
- Simulation does not model metastability. The reset hazards of the output
  stage are handled by structure, and the tests show only that both
  outcomes of a cut request are clean.
- KLayout's DRC and LVS decks have not been run on any layout, only the
  router's own DRC. The gate-level test is one test on one seed, without
  timing. The equivalence check runs with its control rule off, so glitches
  on clocks and resets and the clock crossings are not checked by it.
