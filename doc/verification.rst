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
       harmonics with optional backward steps at quadrant boundaries, a
       near-ideal curve with 0.1 step of INL, a repeated-code curve, or an
       explicit table; takes ``pi_code`` on the rising edge of ``pi_update``;
       reset to code 0 by ``por_n`` only; 3 ps rms jitter
   * - phase detector
     - the XOR of the interpolator output and the 320 MHz reference at each
       tone edge, and the early/late sign, from the jittered phase
   * - DRAM, per lane
     - leveling feedback from write DQS against CK/CA with chatter near the
       edge; MPR and pattern data through a read eye and a write eye of
       random center and width, evaluated when the burst is sampled, with
       jittered edges and centers that drift; MPR and leveling modes; an
       application region that training must leave alone; faults of stuck
       leveling feedback, empty and vanished eyes and a stuck sampler bit
   * - controller
     - grants commands with random and long backpressure, returns one burst
       per lane per read at a latency within the arrival window, and can
       drop, add or delay bursts; grants maintenance windows and can take
       a grant back early; runs its own application traffic between windows
   * - drift path and floor
     - piecewise linear center offsets; the half-gap floor of an
       interpolator model along a path, from the model alone
   * - calibration reference
     - phase from counts, unwrap, nearest-of-all-codes table with residues,
       the three table checks, band and ratio verdicts, valid flags; the
       per-code counts come from a bound probe on the builder's input and
       are themselves checked against the interpolator model
   * - training reference
     - votes, leveling edge, eyes, centers and write DQ from the
       controller's log of commands and bursts (exact) and from the
       noise-free DRAM rule (within the noise band)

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

Mission models
--------------

The eye edges carry Gaussian jitter of ``edge_jitter`` steps rms (1.0 by
default), drawn once per bit, per beat or per burst when a burst is sampled.
A bit sampled outside its eye, by a read or by a pattern write, takes a
random value, as the data of a neighbouring bit time would. It matches by
chance half the time, which is what the window estimate of the interface
note corrects for. Pass fractions fall gradually across an edge. The boot tests set the jitter to 0, because their
noise band assumes sharp edges.

Each lane has a read and a write drift path, added to its eye centers from
the path origin on. A random path alternates direction, with runs of random
length at a random rate up to the given maximum (one step per 20,000 cycles
for the drift target). ``rd_center_at`` and ``wr_center_at`` give the exact
center at any cycle, and the tests measure the tracking error against them
rather than against the design.

The half-gap floor of an interpolator along a path is the largest distance,
over every center the path visits, to the nearest raw code phase of the
model. It is exact, because the distance to the nearest code peaks at the
middle of a gap, and ``mission_models`` checks it against dense sampling.

The repeated-code model places two or more codes within 0.02 step of each
other, a quarter step off the grid, with the next code 2.8 steps away. Indices
64 and 65 then hold one raw code, and the table still passes its gap check.
The grid point of index 64 is placed on a given phase, so the pair can be put
at or next to an eye center.

The controller grants a window after a random delay (1 to 40 cycles, and
with a probability of 0.1 up to 600), holds ``maint_ack`` until
``maint_req`` falls and drops it 0 to 3 cycles later. A drop plan takes the
grant back early at a chosen point of a chosen window: a number of cycles
after the grant, with a code change waiting for its strobe, after a strobe
(a step in flight), in MPR or leveling mode, or with a read in flight. Every
grant is recorded with the rise of ``maint_req``, the rise and fall of
``maint_ack``, the fall of ``maint_req`` and the window length from the rise
of ``maint_ack`` to the fall of ``maint_req``. In cycles with ``init_done``
high and both ``maint_req`` and ``maint_ack`` low, the controller reads and
writes the application region at a random rate with its own data.

Model hooks
~~~~~~~~~~~

The hooks are public members that a test sets directly.

.. list-table::
   :header-rows: 1

   * - hook
     - use
   * - ``DramModel::edge_jitter``, ``grain``, ``eye_errors``
     - edge jitter in steps rms, whether it is drawn per bit, beat or burst,
       and the failing bits of one sample
   * - ``DramLane::rd_drift``, ``wr_drift``, ``DramModel::start_drift``
     - drift paths of a lane (``DriftPath::add``, ``randomize``) and their
       common origin
   * - ``DramModel::rd_center_at``, ``wr_center_at``
     - exact eye center of a lane at a cycle, in steps
   * - ``DramLane::rd_vanished``, ``wr_vanished``
     - every bit of every read, or of every pattern write, is random until
       the flag is cleared
   * - ``DramLane::dq_stuck_bit``, ``dq_stuck_value``, ``feedback_stuck``
     - stuck sampler bit and stuck leveling feedback
   * - ``DramModel::mode``
     - MPR or leveling mode as the commands left it
   * - ``CtrlConfig::ack_min`` to ``release_max``, ``app_rate``
     - grant delays, release delay and application traffic rate
   * - ``CtrlModel::drops``
     - early drops (``DropPlan``: window, event, skip, delay; ``fired`` and
       ``cycle`` once done)
   * - ``CtrlModel::windows``, ``req_rises``
     - every grant (``WindowRecord``) and every rise of ``maint_req``
   * - ``CtrlModel::check_app``
     - compares the application region with the controller's own data
   * - ``StepMonitor::set_table``, ``set_index``, ``unchecked``
     - raw code of every index, as read over APB, a known working index,
       and interpolators left out of the step check
   * - ``StepMonitor::windows``, ``moved_between``
     - raw code of every interpolator at the open and close of each window,
       and the interpolators that changed code or moved
   * - ``PiMonitor::maint_allowed``
     - lets ``maint_req`` rise
   * - ``PiBank::make_near_ideal``, ``make_repeated``
     - interpolator curves for the drift tests
   * - ``half_gap_floor``, ``path_floor``
     - half-gap floor of a model over an arc or along a drift path

Checks in mission
~~~~~~~~~~~~~~~~~

The controller model and ``StepMonitor`` add these checks to those above.

* After ``init_done``, training commands are granted only while
  ``maint_ack`` is high, and ``trn_req`` must be low at every edge with
  ``maint_ack`` low. A request may fall without its grant only at an early
  drop or at the fall of ``init_done``.
* ``maint_req`` must not rise while ``maint_ack`` is still high, nor fall
  before its grant unless the grant was taken back early. After an early
  drop it is low for exactly one cycle, and only that new rise is granted.
* When ``maint_req`` falls, except after an early drop or the fall of
  ``init_done``, no command request is up, no read or write burst is in
  flight, no strobe is pending, the last strobe is at least ``SETTLE``
  cycles old and the DRAM is in neither MPR nor leveling mode.
* After ``init_done``, codes change only while ``maint_req`` is high, and
  never from an early drop until the restore window is granted.
* An application command that finds the DRAM in MPR or leveling mode is an
  error, every application read must return the controller's data, and the
  whole region is compared after every window.
* Each window that ends normally leaves every interpolator on a raw code at
  most one linear step from its working index before the window. The monitor
  follows the working index as the set of indices that the codes seen at
  window ends allow. A repeated raw code widens the set until a later code
  narrows it, and a window cut short widens it by one step. Interpolators
  named in ``unchecked`` (a lane in a retrain, for example) are left out.

Readings of the interface note
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The interface note leaves these points open, and the models take the
reading given here.

* MPR_EXIT and WL_EXIT are taken in any mode and each leaves only its own
  mode, because a retrain slice sends both whatever mode was left entered.
* The controller runs application traffic in every cycle that the rule
  allows, including the one cycle with ``maint_req`` low between an early
  drop and its restore window. An application command that finds the DRAM
  still in MPR mode there is reported.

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
     - dropped, extra and late bursts; ``trn_gnt`` low for long stretches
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
   * - ``mission_models``
     - drift paths, the half-gap floor, the near-ideal and repeated-code
       curves, pass fractions across jittered edges, drift, vanished eyes and
       modes against cases worked by hand
   * - ``mission_harness``
     - the controller model and the monitors driven by a scripted stand-in
       for the block: windows, every kind of early drop with its restore
       pass, application traffic, and five planted faults that must each be
       reported
   * - ``tone_count_wrap``
     - tones of 26.25 and 40.5 MHz, whose short count passes or nearly
       fills the 17 bits of ``TONE_SHORT``; the band verdict follows the
       ideal count
   * - ``tone_fast_restart``
     - eight rounds of ``rst_n`` in early CAL and a new boot, on a tone near
       200 MHz with the band set around it; the new long window is counted
       on its own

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
errors, working and last-good codes, settle values, the window closing in a
walk, ``rst_n`` at every offset of an update, ``por_n`` in a walk and a random
soak, and that its own checks catch a forced bad step.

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
