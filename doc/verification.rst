Verification
============

The block is verified in a C++ testbench on Verilator. The testbench hosts
behavioral models of the interpolators, the phase detectors, the DRAM and
the memory controller, and a transaction-level reference model of every
calibration and training decision. The reference model and the top-level
tests were written from the interface note alone. Where the design and the
model disagree, the interface note decides which one is fixed. The stepper
and the table builder are the hardest units, so each has a testbench of its
own as well, and so has the register file, whose mission events have no
source in the top level yet.

``make test`` builds the testbenches and runs every unit testbench and every
line of the test lists (``dv/tests/*.list``, a test name and a seed per
line). It prints one line per test and a last line ``N passed, M failed``.
A test passes only when it ends with no error. A crash, a test that prints
nothing, a wall-clock time-out and the testbench's own cycle watchdog all
count as failures. Tests listed in ``dv/tests/known_issues.list`` still run,
and are reported as known issues without failing the target.

Models
------

.. list-table::
   :header-rows: 1

   * - model
     - behaviour
   * - interpolator
     - a phase per raw code, random INL of up to four steps from low
       harmonics with optional backward steps at quadrant boundaries, or an
       explicit table; takes ``pi_code`` on the rising edge of ``pi_update``;
       reset to code 0 by ``por_n`` only; 3 ps rms jitter
   * - phase detector
     - the XOR of the interpolator output and the 320 MHz reference at each
       tone edge, and the early/late sign, from the jittered phase
   * - DRAM, per lane
     - leveling feedback from write DQS against CK/CA with chatter near the
       edge; MPR and pattern data through a read eye and a write eye of
       random center and width, evaluated when the burst is sampled; an
       application region that training must leave alone; faults of stuck
       leveling feedback, empty eyes and a stuck sampler bit
   * - controller
     - grants commands with random and long backpressure, returns one burst
       per lane per read at a latency within the arrival window, and can
       drop, add or delay bursts
   * - calibration reference
     - phase from counts, unwrap, nearest-of-all-codes table with residues,
       the three table checks, band and ratio verdicts, valid flags; the
       per-code counts come from a bound probe on the builder's input and
       are themselves checked against the interpolator model
   * - training reference
     - votes, leveling edge, eyes, centers and write DQ from the
       controller's log of commands and bursts (exact) and from the
       noise-free DRAM rule (within the noise band), run by run: the first
       attempt on every lane, each retry on the lanes that failed before
       with the widened sweep, votes and reads, and a run cut short taken
       as failed on all its lanes
   * - table SRAM
     - the macro's behaviour, plus read and write counts per word, so that a
       test can flip a stored bit for a given number of reads, until it
       undoes it, or until the word is written again; entries are found
       through debug reads of ``TBL_ENTRY`` and their parity flag
   * - recovery reference
     - center check rows and the faulty lane rule, the retrain queue
       (lowest lane first), read eye and write eye steps with their
       attempts, fallbacks and the lanes left out of tracking, widened
       settings of each retry, and the detection latency in windows
   * - maintenance windows
     - grants ``maint_req`` after a random delay, can withhold the grant or
       drop it early, and keeps the start of every window

Checks on every test
--------------------

* One gray bit per code change, never a skipped raw code, exactly one
  strobe per change, the code stable around its strobe, and no strobe
  outside a permitted window (C++ monitor and ``pmr_pi_checker``).
* Every valid table read back over APB equals the reference and is
  monotonic in true phase and spans one period.
* In training tests: no strobe of a lane interpolator while a transfer is in
  flight, no code move outside the running sweep, no move while
  ``init_done`` is high, and the DRAM's application region unchanged.
* The bound checkers of every unit (handshakes, one SRAM access per cycle,
  APB protocol, boot ownership rules) with assertions on.

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - test
     - what it shows
   * - ``boot_cal_full``
     - full boot of all 13 calibrations at 16,384 samples against the
       reference; calibration boot time against 2,300,000 tone cycles
   * - ``lin_target``
     - 208 random interpolators at 16,384 samples: INL, monotonicity and
       strict monotonicity of each table, each model's floor, and the list
       of misses against the target; fails when a table differs from the
       reference or exceeds its floor by more than 0.25 step
   * - ``backstep_wrap``
     - backward steps at 127 to 0 and 0 to 1
   * - ``random_init_boot``
     - short boots from a random initial state of every flop
   * - ``parity_start``
     - parity error on a start-code lookup: PARITY, PARITY_PI, code held
   * - ``tone_band``
     - tones just inside and outside the band
   * - ``tone_ratio_exact``, ``tone_ratio_near``
     - tones on and near r = 54/13, 129/31, 187/45, and s of order 64 and 67
   * - ``tone_commensurate``
     - a tone at exactly a quarter of the DRAM clock
   * - ``tone_sweep``
     - 41 tones across 70 to 84 MHz; verdict against the rule applied to the
       measured counts, counts within two of the ideal
   * - ``reset_walk_cut``
     - ``rst_n`` at every cycle offset 0 to 15 of an update in a walk, then a
       new boot
   * - ``tone_reset_in_cal``, ``rst_in_cal``
     - each reset alone in mid-calibration
   * - ``apb_after_reset``
     - an APB access in the first cycle after each reset ends
   * - ``boot_train_full``
     - all four lanes trained; training time against 300,000 cycles
   * - ``wl_chatter``, ``wl_edge_wrap``
     - chattering feedback; leveling edges at 125, 126, 127, 0 and 1
   * - ``eye_wrap``
     - read and write eyes straddling the wrap
   * - ``bursts``, ``gnt_stall``
     - dropped, extra and late bursts; ``trn_gnt`` low for long stretches,
       with the port watchdog set above the longest stall
   * - ``resets``
     - ``rst_n`` and ``por_n`` alone in mid-training, APB access after each
   * - ``seeds``
     - random lane skews and eye widths, partial sweeps across the wrap
   * - ``wl_no_edge``
     - leveling feedback stuck at 0 or 1 on one lane: WL_FAIL, the lane's
       write interpolators back on their last-good codes, other lanes
       trained
   * - ``eye_none``
     - an empty read eye and an empty write eye: EYE_FAIL, zero result
       fields, last-good codes
   * - ``stuck_dq``
     - a stuck sampler bit: the lane's eyes fail and LANE_FAIL shows exactly
       that bit
   * - ``train_rules``
     - the training reference against cases worked by hand
   * - ``tone_count_wrap``
     - tones of 26.25 and 40.5 MHz, whose short count passes or nearly
       fills the 17 bits of ``TONE_SHORT``; the band verdict follows the
       ideal count
   * - ``tone_fast_restart``
     - eight rounds of ``rst_n`` in early CAL and a new boot, on a tone near
       200 MHz with the band set around it; the new long window is counted
       on its own
   * - ``sram_inject``
     - the injection path: every entry found holds 16 bits, a flip for one
       read shows in exactly one debug read, a kept flip until undone
   * - ``recov_rules``
     - the recovery reference against cases worked by hand
   * - ``fault_stuck_bit``
     - stuck sampler bits at 0 and 1 on random lanes and bits under drift,
       two that clear once flagged (retrain) and two that stay (fallback,
       then a retrain by software)
   * - ``fault_eye_vanish``
     - an eye that closes and returns (retrain passes) and one that closes
       for good (the lane falls back in that eye)
   * - ``fault_tone_lost``
     - tone stopped under drift: ``TONE_LOST`` and ``irq`` within
       ``LOST_LIMIT`` + 24 cycles, tracking goes on, a recalibration is
       refused while lost and passes through RECHECK once the tone is back
   * - ``fault_second_lane``
     - a second lane faults during the first lane's retrain: flagged within
       two windows, retrained after the first, never two lanes in retrain
   * - ``fault_isolation``
     - a fault on one lane with the other eyes still (no working code of
       another lane moves) and with them drifting (each working code within
       one step of its eye center)
   * - ``fault_permanent``
     - a fault that never clears: one fallback, no retrain for 30 windows
       or after the fault is gone, until ``LANE_FALLBACK`` is cleared
   * - ``fault_parity``
     - parity errors on a tracking lookup, on a retrain lookup and over
       the entries of a fallback walk
   * - ``wdog_gnt``
     - grants withheld for three port budgets in leveling, in the read eye
       and in a window: ``WDOG`` bit 5, a retry that passes
   * - ``wdog_engines``
     - leveling and eye budgets of 3,000 cycles for the first runs: both
       runs aborted, the retries on every lane pass
   * - ``wdog_bursts``
     - no bursts from one lane: reads expire, no watchdog, the lane falls
       back in leveling (boot) and in its retrain (mission)
   * - ``wdog_tone``
     - a tone stopped in the short window and in the sweep past their
       budgets (retry passes), and a lost tone (no retry)
   * - ``wdog_maint_ack``
     - ``maint_ack`` withheld for five intervals (nothing moves, no
       watchdog), then a tracker budget of 16 cycles for one window
   * - ``wdog_step``
     - the START walk of CK/CA cut by the stepper budget; it stays where it
       stopped and training follows it
   * - ``retry_widened``
     - a leveling edge and a read eye outside a partial sweep, found by the
       full-circle retry; tables that fail their gap check at 32 samples
       and pass at 64
   * - ``fallback``
     - a stuck sampler bit that fails both eyes of a lane in every attempt
       and a table that fails its span check at every sample count: last-good
       codes, ``FALLBACK``, ``irq``, the other lanes track on
   * - ``fault_resets``
     - ``rst_n`` alone in a retrain slice, inside its MPR part and in a
       fallback walk, an APB access in the first cycle after it, and a boot
       that must pass

Fault tests
-----------

Faults are injected through the models between two windows, never through
a switch in the design. A failing read returns random data in these tests,
as the tracker's match counts expect. Each fault test prints the detection latency of
every fault, counted in windows that began after the injection up to the
window in which the sticky bit was set, and the worst latency of each fault
kind. A latency above two windows fails the test. The recovery reference
runs alongside every mission test. It takes the noise-free center check of
every lane at the end of each window and checks ``CENTER_FAIL`` and the
window in which a lane becomes faulty. Recoveries must end within the bound
that the interface note gives.

The center check of each window and the slices of each retrain are rebuilt
from the controller's log. A slice is taken to start at an MPR_EXIT
followed by WL_EXIT after the window's center check, and its reads make the
next points of the attempt in sweep order. A retrain that a parity error
cuts short is checked on its outcome alone.

Where the interface note leaves a reading open, the tests take these.

* A center check report counts for a row whatever the lane was doing, so a
  lane whose last report in retrain failed is marked at once when the first
  report after the retrain fails too.
* A retrain writes its edges and centers to ``LANE_RD`` and ``LANE_WR``,
  because the tracker arms a lane from those fields.
* ``WL_FAIL`` and ``EYE_FAIL`` are raised by every run that ends with a
  failed lane, also when a retry then passes, and never by a run cut by a
  watchdog.
* With still eyes, "no code moves" means that no working code moves.
  Probe moves within a window are the lane's own tracking.

Register tests
--------------

The register tests take the register map, reset values and access rules
from the interface note, not from the register header. Tests named
``regs_*_mission``, ``regs_cfg_in_boot``, ``regs_ctrl_requests`` and the
tests of the watchdog, retry, fallback, recalibration, retrain, window and
fault bits cover the tracking and recovery registers and the rules that
came with them. They are written against the note and join the test
list once that RTL is in the design.

.. list-table::
   :header-rows: 1

   * - test
     - what it shows
   * - ``regs_reset``, ``regs_reset_mission``
     - every register after power-on, then after ``rst_n``, ``por_n`` and
       ``tone_rst_n`` alone, each after non-reset values were written
   * - ``regs_masks``, ``regs_masks_mission``
     - all ones, all zeros and random values in every read-write register,
       read back through its mask with no other register disturbed; writes
       to read-only registers and to ``TBL_ENTRY`` before and after a boot;
       W1C registers cleared bit by bit; byte addresses of every register
   * - ``regs_unmapped``
     - every unlisted word address of the 4 KiB space, at a random byte
       offset, read and written: ``pslverr``, read data 0, one access
       cycle, every register unchanged
   * - ``regs_w1c_boot_done``, ``regs_w1c_tone_lost``, ``regs_w1c_wl_fail``
     - a STICKY clear whose access phase ends on the edge that sets the bit,
       and on the edges either side of it
   * - ``regs_irq_*``
     - one test per STICKY bit that a stimulus can raise, with the bit's
       enable on and with every other enable on
   * - ``regs_boot_in_boot``
     - ``CTRL.BOOT`` written in every boot state that the polls catch
   * - ``regs_cfg_in_boot``
     - training fields, ``SWEEP``, ``START_CODE3`` and the enables written
       in WL, against the leveling and eye commands of that boot and of the
       recalibration after it
   * - ``regs_settle_in_walk``
     - ``SETTLE`` raised in a 64-step walk: every step takes ``SETTLE`` + 6
       cycles, with the new value from the update after the write
   * - ``regs_cfg_in_mission``
     - ``TRK_INTERVAL`` written between two window requests, and
       ``TRACK_EN`` cleared in an open window
   * - ``regs_ctrl_requests``
     - ``CTRL.RETRAIN`` in IDLE, with ``CTRL.BOOT`` and during a boot;
       ``CTRL.RETRAIN`` in DONE; ``CTRL.BOOT`` in DONE with the tone lost
       and with the tone present
   * - ``regs_apb_after_reset``
     - a read and a write whose setup phase is the first cycle after the
       release of each reset alone, and whose access phase starts inside
       the reset

The same-cycle tests rebuild the testbench from one seed for every run, so
the event lands on the same edge each time. The first run finds that edge
from ``irq`` with only the bit enabled, and the clears and reads of the
later runs are placed on edges around it.

The interface note leaves some points open. We decided them as follows.

* Result registers without a stated reset value (``TONE_SHORT``,
  ``TONE_LONG``, ``FAIL_*``, ``LANE_RD``, ``LANE_WR``, ``WORK``) must read 0
  after ``por_n``, because nothing has run since. After ``por_n`` a
  ``CODE`` register must show raw code 0, index 0 and residue 0 with
  ``BUSY`` clear. Its ``SETTLED`` bit is not checked.
* The note does not say whether a read returns its register as it stood at
  the end of the setup phase or of the access phase. The tests accept
  either, so they read no register on the edge after an event and compare
  ``irq`` with read data at both ends of the setup phase.
* ``pready`` after ``rst_n`` or ``por_n`` is read as low up to and
  including the second rising edge after the release, which releases the
  synchronized reset, and high on the third. An access whose setup phase is
  the first cycle after the release therefore takes two access cycles.
* A short count too large for the 17 bits of ``TONE_SHORT`` must not read
  at or below ``BAND_MAX``.
* Bit 17 of ``TBL_ENTRY`` is the even-parity check of the stored bit
  against code and residue, also for entries that no build has written.
* The note sets no upper limit on the tone frequency other than the band,
  so ``tone_fast_restart`` programs the band around a tone near 200 MHz.

Unit testbenches
----------------

``unit:stepper`` checks power-on, raw walks (wrap, the half-turn tie, a move
to the current code), linear moves with random grant delays and parity
errors, working and last-good codes, settle values, the walk rate for
SETTLE 0 to 8, ``maint_ack`` dropped at every cycle of a walk for one, two,
three and more cycles, ``mv_abort`` at every cycle of a walk or lookup with
the window open, closed and closing, ``rst_n`` at every offset of a
pipelined walk (with cut requests that the stage takes), ``por_n`` in a walk,
a random soak with aborts, resets, window changes and settle changes,
requests forced into the stage over a strobe, and that its own checks catch
a forced bad step. Its model of the output stage and of the stepper's
timing rules predicts every code change, strobe, ``mv_done``, end of an
abort and ``st_settled`` to the cycle.

``unit:recovery`` runs the error supervisor alone against models of the
window side of the tracker, the eye trainer, the steppers and the
``LANE_FALLBACK`` register. It checks the detection window and ``DETECT``,
the number of slots and eye runs of a retrain against the slice rule, the
retry and fallback counts and the fallback interpolators, that no
interpolator of another lane leaves the tracker, a second fault during a
retrain, a tracking fallback, a dropped window in a slot, expiries of the
eye and window watchdogs, and a boot in the middle of a retrain.

``unit:builder`` builds about 2,600 tables per run (smooth, dense and sparse,
backward codes, wrap cases, edge cases one count either side of each limit,
failing tables, random counts, sample counts and tolerances across their
range, abandoned builds) and compares every entry and outcome flag with an
independent implementation of the interface note, with lookups and debug
reads running alongside and parity errors injected.

``unit:regs`` drives the register file alone with random APB traffic
(every mapped address, unmapped addresses, byte offsets, table reads with
random acknowledge delays and ``TBL_SEL`` past 12), random event pulses,
random status inputs, a random ``sv_busy`` and controller resets. A model
written from the interface note predicts every read, ``pslverr``, ``irq``,
the control pulses and every configuration output in every cycle,
including the held boot configuration. Events are sent in the cycle of
a clearing write of the same bits about 2,000 times per run. The run fails
if it reaches too few of these races, writes during a boot, table reads,
slave errors or falls of ``irq``.

Not yet covered
---------------

The following wait for the drift tracker and the fault recovery, which are
not built:

* drift of one step per 20,000 cycles with a window every 1,000 cycles, on
  models near the INL limit and with repeated codes at the eye center,
  reporting the worst distance and the window length;
* injected faults (stuck sampler bit, vanished eye, lost tone) detected
  within two windows, with no other lane's code moving;
* ``maint_ack`` dropped at each cycle of a walk and with a probe out;
* a second fault on another lane during a retrain;
* a lost tone under drift;
* application data kept across maintenance windows.

Line and branch coverage and formal proofs are not run yet.

Mutants
-------

The mutant table (``dv/mutants/mutants.tsv``) holds 30 one-line faults,
drawn by ``dv/mutants/draw.sh`` across the units, about half in control
logic. Each row names the test that must catch it. Five rows left the table
when the training engines were restructured and their lines went away, and
five new draws replaced them. CI runs the rows of the stepper and the
builder, whose unit testbenches catch them quickly. The others each need a
rebuild of the top-level testbench and run with ``make mutants``. The last
full run killed 28 of 30. The two survivors now name tests that kill
them, and no row is waived.

* M07 lets the short window count wrap instead of saturating. It is not
  equivalent at the ports: a tone near 26 MHz wraps its count into the band,
  and ``tone_count_wrap`` sees the band verdict fail.
* M01 shortens the gap of a restarted long window from four tone cycles to
  two. The cut follows the request by a fixed number of tone edges, so the
  gap always spans a ``clk`` edge at ratios near 3.5 (tones of 280 to
  300 MHz) and can miss one near 2.5. On a tone near 200 MHz
  ``tone_fast_restart`` at seed 1 reads a long count of 80,165 against an
  ideal 53,406 in three of its eight rounds.

Both were run on their own (``dv/mutants/run.sh M01 M07``) and killed. The
other rows were not run again.
