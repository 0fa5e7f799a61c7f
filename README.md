# Pamiers-PHY

Pamiers-PHY is the digital training and drift-tracking engine of a x32 DDR3L
PHY. It drives the 13 phase interpolators of the PHY (a write DQS, a write
DQ and a read DQS per byte lane, and one for CK/CA), 128 steps per clock
each. It linearizes every interpolator by two-tone code-density counting
into a table in an IHP SG13G2 SRAM macro, steps codes glitch-free in gray
code, levels the writes and trains the read and write eyes of the four lanes
in parallel. In mission it tracks drift in maintenance windows and recovers
lanes from faults. The RTL is Verilog-2005.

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
  a center check of every lane in every window, edge probes of the read and
  write eyes in a fixed rotation, pass fractions counted by bits and
  averaged over windows, edges and center in measured phase modulo one
  period, and moves of at most one linear step a window with hysteresis.
  An early drop of `maint_ack` is followed by a restore window.
- Boot sequencer with a watchdog on every step, retries widened each time
  (full-circle sweeps, more votes and reads) and fallback to last-good
  codes; the tables that passed are kept when the others are calibrated
  again.
- Error supervisor for mission: center-check fault detection within two
  windows, lane retrain in window-sized slices while the other lanes keep
  tracking, tracking retries and fallback, recalibration refused while the
  tone is lost.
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

which runs `make lint` (Verilator `-Wall` and slang, waivers with their
reasons in `rtl/lint.vlt`), `make test` (unit and top-level tests, last line
`N passed, M failed`), `make elab` (the elaboration check for latches, loops,
undriven and multiply driven nets) and `make mutants-ci`. CI calls it through
`.ci/run`, which installs the Debian packages it needs and checks that the
tools are present. `make synth`, `make pnr` and `make mutants` run outside CI.
The tools behind each target are listed in `tools/README.rst`.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | RTL, one module per file; `rtl/pmr_rtl.f` lists it, shared constants in `rtl/include/` |
| `dv/` | testbench: `tb/` harness and tests, `models/`, `ref/` reference models, `sva/` bound checkers, `unit/` unit testbenches, `sim/` our simulation model of the SRAM macro, `tests/` test lists, `mutants/` the mutant table |
| `doc/` | specification and notes |
| `syn/` | timing constraints and the layout configuration |
| `sw/` | register header |
| `tools/` | tool-specific scripts and make rules |

## Measured results

| figure | target | measured | target and test |
| --- | --- | --- | --- |
| calibration boot time | at most 2,300,000 tone cycles | 2,166,485 tone cycles (seed 1) | `make test`, `boot_cal_full` |
| write leveling and both eyes | at most 300,000 cycles | 26,422 cycles (seed 1, 70 % grant) | `make test`, `boot_train_full` |
| walk rate with the window open | one code every SETTLE + 1 cycles, 3 at SETTLE 0 to 2 | 3 cycles per code at the reset SETTLE of 2 (64 codes in 199 cycles); 5 at SETTLE 4, 9 at SETTLE 8 | `make test`, `unit:stepper` (`pace`) |
| linearization | INL at most 0.5 step and strictly monotonic | 18 of 208 models meet it; worst INL 1.35 step; every table within 0.09 step of its model's floor | `make test`, `lin_target` |
| drift tracking | read DQS within one step of the eye center | random models with up to 4 steps INL: worst read DQS 1.16 step (floor 0.83), 1.15 and 1.04 on three seeds, each within its floor plus the design note's budget; near-ideal interpolators: worst read DQS 0.95 step | `make test`, `drift_target`, `drift_target_ideal` |
| window length | at most 300 cycles at reset settings, 40-step eye | longest window 881 cycles; 457 cycles for a window with a read edge alone | `make test`, `window_budget`, `track_window_budget` |
| fault detection | within two windows | worst of each kind: stuck sampler bit 2 windows, vanished eye 2, second lane 2, missing bursts 2, tracker window budget 1, lost tone, tracking parity error and grant stall 0 (flagged before the next window); every injected fault is flagged | `make test`, fault list |
| recovery time | within the bound of the interface note (1,026 windows at reset settings) | retrains that pass 29 to 32 windows, 16 and 49 in `fault_parity`; fallbacks 70 to 89 windows | `make test`, fault list |
| tones rejected by the ratio check | none given | 23.8 % of 70 to 84 MHz by the rule at reset settings | `make test`, `tone_sweep` |
| synthesis, slow corner, 80 MHz | no negative slack | worst setup slack +0.68 ns; 101,149 cells, 17,543 flops, 1.77 mm² with the SRAM macro | `make synth` |
| mutants | every one killed, at most two waived | 66 rows: 65 killed, M52 waived as equivalent (proved) | `make mutants-ci` |

## Known issues

The failing test runs are listed with their reasons in
`dv/tests/known_issues.list`. They run in `make test` and are reported apart.

- The window length target is missed. At reset settings with a 40-step
  eye the longest window lasts 881 cycles against 300 (`window_budget`).
  The walks of one read edge alone take 44 codes, 132 cycles at one code
  every three cycles, and the rotation puts a write edge into every second
  window. The design note (Drift tracking, Window length) derives the
  figure. Two schedules were tried; the second moved the preparation of a
  window ahead of its request.
- Windows that probe a write edge outlast the gap to the next request, so
  at reset settings windows come about every 1,180 cycles rather than
  1,000.
- The drift target is met on near-ideal interpolators (read DQS within
  0.95 step) but not on every random model with up to 4 steps of INL,
  where read DQS reached 1.16 step. Every run stays within its model's
  half-gap floor plus the budget of the design note (`drift_target`).
- The fault recovery target is not met in every run. While another lane
  is retrained or falls back, tracked lanes on drifting eyes lag by up to
  1.65 steps against one (`fault_isolation`), because windows with a
  retrain slot last longer: every slice walks the lane out to its points
  and back to its last-good codes. Slices are bounded at 900 cycles in
  mission. A shorter bound made a retrain so long that its own eye drifted
  away during the sweep (at 300 cycles a retrain took about 214 windows),
  and slices of eight points without a bound gave 1.14 steps but a longer
  slot. The design note, section Pause and resume, compares the settings.
- With its eye standing still, a tracked lane's working index can move by
  one index on estimate noise, so the fault tests that require the codes of
  still lanes never to move see one-index moves (`fault_isolation`,
  `wdog_bursts`). This happens to a write DQ whose eye center lies about
  half-way between two indices, where the hysteresis leaves a dead band of
  1/16 step against 0.139 step of noise. A wider dead band or more averaging of
  the write edges would cost tracking lag; neither is built.
- The recovery bound of the interface note grew from 130 to 1,026 windows
  at reset settings with the time-bounded slices.
- The fault tests hold the lanes outside a fault to one step a window and
  to the isolation limits, but do not compare their moves with the
  tracking reference model.
- Two reads per write probe point read the same stored word, so they do
  not halve the write-edge noise.
- The linearization target is missed on 190 of 208 models (`lin_target`).
  Each table reaches its model's floor, the largest distance from a grid
  point to the nearest raw phase, within 0.09 step, and most misses are
  models whose floor is above 0.5 step or whose table repeats a code. A
  7-bit raw code cannot do better on these models.
- At reset settings the ratio check rejects 23.8 % of tones across 70 to
  84 MHz (`tone_sweep`), because the limit at high orders is widened by the
  count uncertainty. A rejected tone leaves the tables invalid, so that
  boot runs unlinearized.
- Short calibrations (sample counts below 16,384) resolve fewer orders, so
  they need a lower `QMAX` to give valid tables.
- Mutant M39 no longer survives, because CAL now waits for the long tone
  verdict, which removed its FINE branch and the line of M56 (proof `boot_fine`).
- Simulation does not model metastability. The reset hazards of the output
  stage are handled by structure, and the tests show only that both
  outcomes of a cut request are clean.
- Layout (`make pnr`), its timing at both corners and the equivalence check
  of the routed netlist have not been run to the end, and the synthesized
  netlist has not been simulated.
- Line and branch coverage and formal proofs are not run yet.
