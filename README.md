# Pamiers-PHY

Pamiers-PHY is the digital training and drift-tracking engine of a x32 DDR3L
PHY. It drives the 13 phase interpolators of the PHY (a write DQS, a write
DQ and a read DQS per byte lane, and one for CK/CA), 128 steps per clock
each. It linearizes every interpolator by two-tone code-density counting
into a table in an IHP SG13G2 SRAM macro, steps codes glitch-free in gray
code, levels the writes and trains the read and write eyes of the four lanes
in parallel. The RTL is Verilog-2005.

```
            tone_clk domain             clk domain (80 MHz)
 pd_xor  +-----------------+  4-phase  +-------------+   +----------------+
 pd_early| pmr_cal_counter |<--------->| pmr_cal_ctrl|-->| pmr_lin_builder|
 ------->| 13 channels,    | handshake +-------------+   +-------+--------+
         | freq. windows   |-- gates -->+-------------+          | writes
         +-----------------+            | pmr_tone_mon|   +------v--------+
                                        +------+------+   | pmr_table     |
                                               | verdicts | SRAM, parity, |
  APB  +--------------+   +----------------+   |          | valid flags   |
 <---->| pmr_apb_regs |<->| pmr_boot_seq,  |<--+          +------^--------+
  irq  +--------------+   | pmr_recovery,  |                     | lookups
                          | pmr_watchdog   |   +-----------------+------+
                          +---+--------+---+   | pmr_stepper x13        |
                              |        |       | gray walk, settle,     |
 trn_req/cmd/gnt  +-----------v--+  +--v----+  | working and last-good  |
 <--------------->|pmr_train_port|  |pmr_wl_|  +-----------+------------+
 dq/dqs_smp ----->| read windows,|<-|engine,|--> moves     | step request
                  | compare      |  |pmr_eye|              v
                  +--------------+  |trainer|  +------------------------+
                                    +-------+  | pmr_pi_out x13 (por_n) |--> pi_code,
                                               | code, pending, strobe  |    pi_update
                                               +------------------------+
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
  time plus two cycles, and a move can be aborted. The output stage is reset by `por_n` alone, so
  a controller reset never cuts an update.
- Training command port with up to four reads in flight, per-read arrival
  windows, and per-lane compare with the failing DQ bits.
- Write leveling with majority votes and a circular edge search confirmed by
  a run of ones; read and write eye training with the eye center computed in
  measured phase from the table residues; both work across the code wrap.
- Boot sequencer with a watchdog on every step, retries widened each time
  (twice the samples, full-circle sweeps, more votes and reads) and
  fallback to last-good codes; the tables that passed are kept when the
  others are calibrated again.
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
| calibration boot time | at most 2,300,000 tone cycles | 2,166,731 tone cycles (seed 1) | `make test`, `boot_cal_full` |
| write leveling and both eyes | at most 300,000 cycles | 28,202 cycles (seed 1, 70 % grant) | `make test`, `boot_train_full` |
| walk rate with the window open | one code every SETTLE + 2 cycles | 6 cycles per code at SETTLE 4 (64 codes in 390 cycles); 3 cycles at SETTLE 0 | `make test`, `unit:stepper` (`pace`) |
| linearization | INL at most 0.5 step and strictly monotonic | 18 of 208 models meet it; worst INL 1.35 step; every table within 0.09 step of its model's floor | `make test`, `lin_target` |
| tones rejected by the ratio check | none given | 23.8 % of 70 to 84 MHz by the rule at reset settings | `make test`, `tone_sweep` |
| synthesis, slow corner, 80 MHz | no negative slack | worst setup slack +0.70 ns; 53,368 cells, 10,122 flops, 1.035 mm² with the SRAM macro | `make synth` |
| mutants | every one killed, at most two waived | 28 of 30 killed in the last full run; the other 2 killed on their own since, none waived | `make mutants` |
| drift tracking | read DQS within one step of the eye center | not measured, tracker not built | none |
| fault recovery | detection within two windows | not measured, not built | none |

## Known issues

- The linearization target is missed on 190 of 208 models (`lin_target`).
  Each table reaches its model's floor, the largest distance from a grid
  point to the nearest raw phase, within 0.09 step, and most misses are
  models whose floor is above 0.5 step or whose table repeats a code. A
  7-bit raw code cannot do better on these models.
- The fault tests (`fault.list`) fail while the controller model refuses
  the exit commands that open every training run. With those accepted,
  faults are detected within two windows and retrains end within the
  bound, but the tracked lanes lag their drifting eyes by up to 7 steps
  and the tracker's one-step checker fires on the codes that a retrain
  saves, so the fault recovery target is not met yet. The reasons per test
  are in `dv/tests/known_issues.list`.
- A window with a retrain slice lasts about 2,000 cycles at reset settings
  against about 1,000 without one, because each slice walks out of and back
  to the lane's last-good codes.
- A widened calibration retry doubles the sample count only up to 16,384
  (`SAMPLE_LOG2` 14), because the table builder clamps its sample count to
  14. At the reset value a retry therefore uses the same sample count.
- At reset settings the ratio check rejects 23.8 % of tones across 70 to
  84 MHz (`tone_sweep`), because the limit at high orders is widened by the
  count uncertainty. A rejected tone leaves the tables invalid, so that boot runs
  unlinearized.
- Short calibrations (sample counts below 16,384) resolve fewer orders, so
  they need a lower `QMAX` to give valid tables.
- Simulation does not model metastability. The reset hazards of the output
  stage are handled by structure, and the tests show only that both
  outcomes of a cut request are clean.
- Synthesis leaves the three synchronized reset nets and two other nets
  over their slew and capacitance limits, for buffering in layout. Layout
  (`make pnr`), its timing at both corners and the equivalence check of the
  routed netlist have not been run to the end, and the synthesized netlist
  has not been simulated.
- Line and branch coverage and formal proofs are not run yet. Only the
  stepper and builder mutants run in CI; `make mutants` runs all 30. The
  last full run predates the tests that kill M01 and M07, which were run on
  their own.
