Verification
============

The block is verified in a C++ testbench on Verilator. The testbench hosts
behavioral models of the interpolators, the phase detectors, the DRAM and
the memory controller, and a transaction-level reference model of every
calibration and training decision. The reference model and the top-level
tests were written from the interface note alone. Where the design and the
model disagree, the interface note decides which one is fixed. Seven units
also have a testbench of their own: the stepper, the table builder, the
register file, the error supervisor, the drift tracker, the training
engines and the tone monitor.

``make test`` builds the testbenches and runs every unit testbench and every
line of the test lists (``dv/tests/*.list``, a test name and a seed per
line). It prints one line per test and a last line ``N passed, M failed``.
A test passes only when it ends with no error. A crash, a test that prints
nothing, a wall-clock time-out and the testbench's own cycle watchdog all
count as failures.

A run that fails for a known reason is listed in
``dv/tests/known_issues.list`` as ``test_name seed /pattern/ reason``, the
pattern being a Python regular expression. It is reported as a known issue,
and does not fail the target, only when it ends on the test's own FAIL line
with exit status 1, prints one ERROR line for each error it counts, and
every ERROR line matches the pattern. Any other end
fails the target as usual, with the reason printed as a note: a crash, the
time-out, the cycle watchdog, an exception, errors past the print limit of
40 per bench, an assertion of a bound checker, an error of the simulator
or an ERROR line that the pattern does not match.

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
       reset to code 0 by ``por_n`` only; 3 ps rms jitter; for the 20 ns
       settle time after each strobe every look at the output finds a
       phase drawn between the old and the new code's
   * - phase detector
     - the XOR of the interpolator output and the 320 MHz reference at each
       tone edge, and the early/late sign, from the jittered phase of the
       output at that edge, unsettled inside the settle time
   * - DRAM, per lane
     - leveling feedback from write DQS against CK/CA with chatter near the
       edge; MPR and pattern data through a read eye and a write eye of
       random center and width, evaluated when the burst is sampled, with
       jittered edges and centers that drift; a burst is captured over the
       ``clk`` cycle before the edge that hands it over, with the output
       phases at the start of that cycle, and is corrupted when one of its
       interpolators was strobed after the command was taken or was still
       settling at that start; MPR and leveling modes; an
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
       noise-free DRAM rule (within the noise band), run by run: the first
       attempt on every lane, each retry on the lanes that failed before
       with the widened sweep, votes and reads, and a run cut short taken
       as failed on all its lanes
   * - tracking reference
     - the tracker of the interface note, section Mission, bit for bit:
       arming, probe points, window estimates, accumulation, centers and
       move decisions, the command list of each window with the raw code
       of every interpolator at each command, the walks between them,
       center-check verdicts, saves, ``TRK_EDGE`` fields and restore
       windows, from what the ports show and the tables read back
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
   * - command port of the calibration bench
     - grants every training command 0 to 3 cycles after its request while
       ``init_done`` is low, and none while it is high, because the bench
       grants no maintenance window. It keeps the commands taken and the
       modes that may be open

Checks on every test
--------------------

* One gray bit per code change, never a skipped raw code, exactly one
  strobe per change, the code stable around its strobe, and no strobe
  outside a permitted window (C++ monitor and ``pmr_pi_checker``).
* At least ``SETTLE`` cycles between two strobes of one interpolator, with
  the value of the move that changed the code, and no code change in the
  cycle after a strobe (``pmr_stepper_checker``).
* Every valid table read back over APB equals the reference and is
  monotonic in true phase and spans one period.
* In training tests: no strobe of a lane interpolator while a transfer is in
  flight, no code move outside the running sweep, no move while
  ``init_done`` is high, and the DRAM's application region unchanged.
* In calibration tests, which run no training state, every boot that
  raises ``init_done`` takes MPR_EXIT when MPR mode may be open as it
  starts, then WL_EXIT when leveling mode may be, and no other command.
  ``init_done`` rises after the last of them. Both modes count as open
  after a reset of ``rst_n`` or ``por_n``, and otherwise follow the commands
  taken (interface note, section Boot). So the first boot after a reset
  takes both exits and a recalibration after it takes none.
* In training tests, after the last run of a boot, exactly the exits that
  FINISH owes and no other command. The training reference replays the
  modes that may be open over the controller's log from the last reset,
  with both open at the reset, and expects MPR_EXIT when MPR mode may be
  open and then WL_EXIT when leveling mode may be.
* In every test with the DRAM model, the DRAM must be in neither MPR nor
  leveling mode when ``init_done`` rises and when ``maint_req`` falls with
  ``init_done`` high. The fall of ``maint_req`` that follows the fall of
  ``init_done`` is exempt, an early drop leaves ``maint_req`` high, and
  nothing is checked inside a reset. The DRAM model keeps its mode through
  ``rst_n`` and ``por_n``, as a DRAM does, so a rise after a reset that cut
  a run is checked like any other. A mode left by a reset does not restrict
  the sweep of the next boot, because the next training run, or FINISH in
  a boot without one, exits it.
* The bound checkers of every unit (handshakes, one SRAM access per cycle,
  APB protocol, boot ownership rules) with assertions on, among them the
  range of every state register whose encoding leaves values unused
  (``pmr_state_range_checker``) and the long tone verdict at FINE
  (``pmr_boot_fine_checker``).

Mission models
--------------

The eye edges carry Gaussian jitter of ``edge_jitter`` steps rms (1.0 by
default), drawn once per bit, per beat or per burst when a burst is sampled.
A bit sampled outside its eye, by a read or by a pattern write, takes a
random value, as the data of a neighbouring bit time would. It matches by
chance half the time, which is what the window estimate of the interface
note corrects for. Pass fractions fall gradually across an edge. The boot
tests set the jitter to 0, because their noise band assumes sharp edges.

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
(a step in flight), in MPR or leveling mode, or with a read in flight. It
fires only at an edge with ``maint_req`` still high, because a low
``maint_ack`` after the fall is the usual release, and a plan whose point
comes later waits for a later window. The
controller then grants the restore window on the same ``maint_req``. Every
grant is recorded with the rise of ``maint_req`` (the drop for a restore
window), the rise and fall of ``maint_ack``, the fall of ``maint_req`` and the
window length from the rise of ``maint_ack`` to the fall of ``maint_req``. In cycles with ``init_done``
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
   * - ``CtrlConfig::ack_min`` to ``release_max``, ``withhold``,
       ``app_rate``
     - grant delays, release delay, withheld grants and application traffic
       rate
   * - ``CtrlConfig::exit_hold``, ``CtrlModel::exits_held``
     - cycles that every MPR_EXIT and WL_EXIT waits for its grant, and the
       count of exits granted after that wait
   * - ``CtrlConfig::drive_maint``
     - cleared by a test that drives ``maint_ack`` itself; the grant rule
       then follows ``maint_ack`` as the test drives it
   * - ``CtrlModel::drops``
     - early drops (``DropPlan``: window, event, skip, delay, opcodes of a
       waiting slot command, edges to the restore grant; ``fired`` and
       ``cycle`` once done). Three events look at the retrain slot, which
       opens with the first MPR_EXIT that a tracking window requests: a
       slot command waiting for its grant, the end of a write-eye point once
       T + P as the ports show it has reached skip, and the end of the
       tracker's part of the window before the slot's first command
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
   * - ``PiBank::hold``
     - sets the code an interpolator holds, for runs of the models without
       the design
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
  drop or at the fall of ``init_done``. The bound checker
  ``pmr_top_train_checker`` asserts the same rule on every top-level test:
  after an edge in mission at which ``maint_req`` and ``maint_ack`` were
  not both high, ``trn_req`` is low unless ``init_done`` fell at that edge.
  From an early drop until ``maint_req`` falls it takes only MPR_EXIT or
  WL_EXIT, and only while that mode is open by the commands taken
  (``a_restore_exits_only``). The controller model checks the same at
  the port, so every test with drops fails on a command taken from the drop
  to the end of the restore window other than the exit of a mode still
  entered.
* ``maint_req`` must not rise while ``maint_ack`` is still high, nor fall
  before its grant. After an early drop it stays high as the request of the
  restore window, which the controller grants again, and it must not fall
  before that grant.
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
* Inside the block, the tracker's bound checker asserts that no
  ``win_slot_go`` comes from the edge of an early drop until ``maint_req``
  falls (``a_no_slot_after_drop``), and the supervisor's that no eye run
  starts while another is open or paused (``a_start_no_run_open``). A
  ``win_slot_done`` after the drop pulse already fails ``a_slot_done_once``.

Readings of the interface note
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The interface note leaves these points open, and the models take the
reading given here.

* MPR_EXIT and WL_EXIT are taken in any mode and each leaves only its own
  mode, because a retrain slice sends both whatever mode was left entered.
* The controller runs application traffic in every cycle that the rule
  allows. An application command that finds the DRAM in MPR or leveling
  mode is reported.
* A pattern write that a window takes after ``init_done`` has fallen
  starts no write eye. The controller drops its write-eye move rule when
  that window ends, because the sweep of CAL starts only then. An MPR or
  leveling mode that such a window leaves entered does not restrict the
  sweep either, because the next training run exits it before it moves an
  interpolator.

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
   * - ``cal_retry_wide``
     - a widened calibration retry at the reset sample count: one table
       fails its span check at 16,384 samples, the retry counts 32,768
       samples per code over a 2^22-cycle long window, and the retried
       table matches the reference while the other twelve are kept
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
   * - ``boot_first_cycle``
     - ``CTRL.BOOT`` written in the first access cycle after ``rst_n``
       alone, following a clean boot of 128 samples, and after a power-on.
       No access comes before the BOOT write, and a setting that a boot
       holds reaches only the next boot when written after it, so both
       boots calibrate at the reset settings. Even seeds write ``SETTLE``
       to 255 in the next access. Each boot reaches
       DONE against the calibration reference with ``BOOT_DONE`` alone and
       all 13 tables valid, while the bound checkers watch the hand-over
       of the interpolators to the calibration. The edges from the release
       to the BOOT write, to TONE and past TONE are printed
   * - ``boot_after_short_reset``
     - the first short window of a boot cut 2,000 to 10,000 cycles into
       TONE by a pulse of ``rst_n`` of 1 to 3 cycles by seed, and after a
       new power-on by a pulse within one cycle, each followed by a BOOT
       write in the first access cycle. Odd seeds use the 77.3 MHz tone
       and even seeds 42 MHz, which fails the reset band. The tone check
       counts a window of exactly 2^16 tone cycles, so the new boot must
       judge its own window: TONE lasts at least one short window,
       ``TONE_SHORT`` lies within two of the ideal as TONE ends and in
       DONE, and the verdicts, the valid flags and the calibration follow
       from that count
   * - ``recheck_reset_pulse``
     - the short window of RECHECK, after a boot of 128 samples to DONE,
       cut 2,000 to 10,000 cycles after the BOOT write by a pulse of
       ``rst_n``. Odd seeds drop it on a rising tone edge early in a cycle
       and raise it before the next rising ``clk`` edge, so the next rising
       tone edge comes 12.9 ns after the fall, and write ``CTRL.BOOT`` at
       edge 4 after the rise, at the reset settings. Even seeds hold it
       low for 1 to 3 cycles, write the 128-sample settings and
       ``CTRL.BOOT`` at edge 11 to 14. The new boot runs from IDLE and must
       judge its own windows: TONE lasts at least one short window,
       ``TONE_SHORT`` and ``TONE_LONG`` lie within one of the ideal,
       ``BOOT_DONE`` alone is in ``STICKY`` and all 13 tables are valid
       against the calibration reference
   * - ``cal_reset_pulse``
     - the long window of CAL cut by a pulse of ``rst_n`` (within a cycle
       on odd seeds, 1 to 3 cycles on even seeds), early or late in the
       window by seed. The cut window runs on at the tone side. A new boot
       of the same or another sample count follows, and its sweep starts
       while the old window still runs (seeds 1 and 3) or after it has
       ended in the new TONE (seed 2), which the test checks and prints.
       ``TONE_SHORT`` and ``TONE_LONG`` must lie within one of the ideal of
       the new boot's own windows, and ``TONE_RATIO`` and the valid flags
       must be those that the calibration reference gives for its own long
       count
   * - ``boot_reset_pulse``
     - a boot at the reset settings on the 77.3 MHz tone, cut 2,000 to
       10,000 cycles into TONE by a pulse of ``rst_n`` of 1 to 6 ns between
       two rising clk edges, with its fall placed 11.7 ns or more ahead of
       the next rising tone edge. Odd seeds begin the BOOT write inside the
       pulse, so it completes at edge 4 and the boot runs at the reset
       settings. Even seeds begin a write of 128 samples inside the pulse,
       write ``QMAX`` 16 next and complete the BOOT write at edge 11 to 14.
       The new boot must judge its own window. TONE ends no sooner than
       the window and ``QMAX_SHORT`` cycles after the release, and no later
       than 64 cycles for the wait on the tone's activity edges, the window
       and ``QMAX_SHORT`` + 64 cycles for the check (both 64 are the test's
       own figures). ``TONE_SHORT`` lies within one
       of the ideal as TONE ends and in DONE, and the boot matches the
       calibration reference with ``BOOT_DONE`` alone and all 13 tables
       valid. Two pulses, each after a power-on
   * - ``boot_reset_qmax``
     - as ``boot_reset_pulse``, but the access begun inside the pulse sets
       ``QMAX_SHORT`` to 511 and the BOOT write follows in the next access,
       so the check of the cut window outlasts the wait for the tone's
       activity edges after the reset. TONE ends no sooner than the window
       and 511 cycles, and no later than the window and
       twice 575 cycles, for the check of the cut window and the boot's
       own. At 511 orders every count within one of the ideal fails the
       short ratio check, so the boot must raise ``TONE_RATIO`` from its
       own window and nothing else, sweep nothing and leave every table
       invalid. Three pulses, each after a power-on
   * - ``cal_wdog_fallback``
     - a calibration budget of 2,000 to 7,000 cycles that every attempt
       outlasts, with 0, 1 or 3 retries: ``WDOG_STATUS`` bit 0 alone,
       ``FALLBACK``, ``RETRY`` only with retries, ATTEMPT up to
       ``RETRY_MAX`` in CAL, no valid table, ``PI_FALLBACK`` on all 13 and
       no lane, ``irq``, start codes as raw codes. A recalibration with the
       reset budget then matches the calibration reference
   * - ``tone_cut_scan``, ``boot_tone_cut_scan``
     - boots whose tone budget ends within a few cycles of the end of the
       short window, found by bisection, with the retry given the reset
       budget. ``tone_cut_scan`` writes every boot in DONE, so the tone
       check runs in RECHECK, and ``boot_tone_cut_scan`` writes it in IDLE
       after a pulse of ``rst_n``, so the check runs in TONE. Every BOOT
       write is placed on one tone phase per seed. Every boot matches the
       calibration reference with a short count within two of the ideal,
       an expiry comes with ``RETRY`` except on the edge of the verdict
       (one budget at most), and the outcome goes once from cut to whole as
       the budget grows. A check that was cut and retried must end 488 to
       536 cycles later than a clean check plus its budget, timed from the
       BOOT write to the first ``STATUS`` poll past the tone check
   * - ``tone_retry_wait``
     - boots of 128 samples whose tone budget of 2,000 cycles up to 2,500
       below a clean tone check expires, with the retry given the reset
       budget: ATTEMPT 0 and ``RECOV_STATE`` IDLE while the budget runs,
       read last within its final 1,024 cycles, the expiry in
       ``WDOG_STATUS`` within 10 cycles of the budget, ATTEMPT 1 in every
       poll of the wait that finds ``RETRY``, then ``RETRY``, ATTEMPT 1 and
       ``RECOV_STATE`` RETRY. TONE must end 488 to
       536 cycles later than in the clean boot plus the budget, and the boot
       matches the calibration reference with all 13 tables valid
   * - ``tone_retry_qmax``
     - a tone check at ``QMAX_SHORT`` 511, whose check runs about 504
       cycles longer than at 8, with its first short window dropped by a
       budget of 10,000 to 40,000 cycles. Odd seeds write the BOOT in IDLE
       2,048 cycles after ``rst_n``, even seeds in DONE. No count passes
       the ratio check at 511 orders, so the 77.3 MHz tone is rejected on
       its ratio, and a late report of the dropped window would show as a
       band failure. The retry is given ``WDOG1`` of a clean check plus 128
       cycles, which covers it from its request but not with the wait.
       Checked: the expiry within 12 cycles of the budget, ``TONE_SHORT``
       within one of the ideal as the check ends, the reference verdict for
       that count at 511, ``RETRY``, no second expiry, and the retry's
       verdict W cycles after a clean check plus the budget, with
       488 <= W <= max(512, T511 - T8 + 16) + 24 from the clean checks at
       511 and at 8. A boot matches the calibration reference, and a
       refused recalibration keeps DONE, ``init_done``, the valid flags and
       the codes
   * - ``tone_reset_wait``
     - ``CTRL.BOOT`` written at edge 4 after a pulse of ``rst_n`` of 3 to
       6 cycles in DONE, twice, at 77.3 MHz on odd seeds and 42 MHz on even
       seeds. TONE must last 0 to 64 cycles longer than in a boot written
       2,048 cycles after power-on (64 is the test's own bound of the wait
       for three activity edges), and the two boots must agree
       within 8 cycles. A recalibration, which follows no reset, must take
       as long as that boot within 24 cycles. Every ``TONE_SHORT`` lies
       within one of the ideal as the check ends, and every boot matches
       the calibration reference
   * - ``recheck_lost_wait``
     - recalibrations whose first short window is dropped by a budget of
       10,000 to 30,000 cycles, after which ``WDOG1`` is set to 1. The tone
       is taken away 40 to 200 cycles after the expiry (stopped on odd
       seeds, ``tone_rst_n`` on even seeds), and in a second run stopped
       100 cycles before the expiry with ``LOST_LIMIT`` 300, so the tone
       side keeps its short gate high. Either way the loss shows within
       ``LOST_LIMIT`` + 24 cycles and after the expiry. RECHECK must end
       within 488 cycles of the expiry with ``RECAL_REFUSED``,
       ``TONE_LOST`` and ``WDOG`` and no band, ratio or table bit, with no
       further expiry, ``init_done`` high in every cycle and the valid flags
       and codes unchanged, also for 4,000 cycles after the tone returns. A
       recalibration then matches the calibration reference
   * - ``tone_pause_retry``
     - boots of 128 samples on a tone of 83.5 to 83.9 MHz, so that a short
       window fits in ``WDOG1`` 63,000, with ``RETRY_MAX`` 1 and
       ``LOST_LIMIT`` 64,000 (odd seeds) or 65,535 (even seeds). The bound
       probe reports the calibration request and both frequency gates as
       the tone side samples them, and the tone is stopped one tone edge
       before the edge at which a clean boot opens the short gate, so the
       tone side holds the synchronized request with the gate closed.
       Watchdog 1 expires in the pause and the tone comes back 505 to 515
       cycles after the request fell, each case after a power-on. The
       retry must count its own window: TONE ends no sooner than a short
       window after the tone came back, CAL follows, ``TONE_SHORT`` lies
       within one of the ideal, ``TONE_BAND`` and ``TONE_RATIO`` stay
       clear, and the boot matches the calibration reference with all 13
       tables valid
   * - ``lost_limit_top``
     - ``LOST_LIMIT`` 65,535, ``RETRY_MAX`` 1 and ``WDOG1`` 20,000, with the
       tone stopped 1,000 to 9,000 cycles after the probe sees the short
       gate open, in TONE (odd seeds) or RECHECK (even seeds). Watchdog 1
       expires and the retry waits for a tone that does not come back.
       ``irq`` and ``STATUS.TONE_LOST`` must rise within ``LOST_LIMIT`` + 24
       cycles of the last tone edge, with 2 cycles for the read, and not
       before ``LOST_LIMIT`` - 8. Up to then every poll reads TONE or
       RECHECK. TONE then ends calibration with ``TONE_LOST`` and goes on to
       START, and the boot reaches DONE with invalid tables. RECHECK
       refuses with ``RECAL_REFUSED`` and returns to DONE with the valid
       flags, ``CODE`` and ``WORK`` unchanged and ``init_done`` high
       throughout
   * - ``long_window_merge``
     - boots of 1,024 samples on a tone of 80 to 84 MHz, with a pulse of
       ``rst_n`` in CAL placed so that the cut long window ends one tone
       cycle (seed 1), no cycle (seed 2) or two cycles (seed 3) before the
       tone side takes the LONG request of the next boot, as the probe
       shows the gate and the request. The pulse moves a cycle at a time,
       and the seed and tone are drawn anew, up to 120 times, while two
       neighbouring pulse times give gaps on either side of the one
       wanted. For one cycle the tone is of 83 to 84 MHz and is drawn until
       no rising ``clk`` edge falls in the low between the two windows as
       well. ``TONE_LONG`` must lie within two of the ideal count of the
       new boot's own window, with ``BOOT_DONE`` alone in ``STICKY`` and the
       verdicts and all 13 tables as the calibration reference gives them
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
   * - ``boot_skip_rdeye``
     - a recalibration with ``RDEYE_EN`` clear and read DQS started on the
       read centers of the boot before: WL and WREYE without RDEYE, no MPR
       command, the read fields of the boot before kept, read DQS on its
       start index, leveling and write eye against the references
   * - ``sweep_no_pulse``
     - ``WL_VOTES`` 0, so the first leveling sweeps its points without a
       pulse, and every exit granted five cycles late: ``WL_FAIL`` and
       ``RETRY``, then either a retry of 9 votes that trains every lane or
       one of 0 votes that falls back on every lane (``LANE_FALLBACK`` 0xF,
       write DQS and write DQ in ``PI_FALLBACK``)
   * - ``lat_max_late``
     - ``LAT_MAX`` 255 with every burst 255 cycles after its command, then
       dropped bursts and bursts at 256 cycles away from the eyes and edges:
       the results of both boots against the references, ``PROTO`` only
       in the second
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
   * - ``long_verdict_change``
     - one tone at 1,024 samples whose long count passes the ratio check
       at a ``QMAX`` of 16 and fails it at 256, and three boots at
       ``QMAX`` 256, 8 and 256, the last two recalibrations with no reset
       between: each boot follows its own long verdict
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
       watchdog), then a tracker budget of 16 cycles for one window, then
       a budget that expires on the fall of ``maint_req``
   * - ``wdog_step``
     - the START walk of CK/CA cut by the stepper budget; it stays where it
       stopped and training follows it
   * - ``recheck_wdog_refused``
     - a recalibration whose tone budget of 8,000 to 30,000 cycles every
       attempt outlasts, with tracking off and then in mission:
       ``init_done`` high throughout RECHECK, ``RECAL_REFUSED``, ``irq``,
       ``WDOG_STATUS`` bit 1 alone, ``RETRY``, ``TONE_SHORT`` at the cut,
       the time of all attempts, tables, results and recovery registers
       unchanged (codes too with tracking off), windows during RECHECK. A
       recalibration with the reset budget then passes with a short count
       within two of the ideal
   * - ``retry_widened``
     - a leveling edge and a read eye outside a partial sweep, found by the
       full-circle retry; tables that fail their gap check at 32 samples
       and pass at 64; a table that fails at 16,384 samples and passes at
       32,768
   * - ``fallback``
     - a stuck sampler bit that fails both eyes of a lane in every attempt
       and a table that fails its span check at every sample count: last-good
       codes, ``FALLBACK``, ``irq``, the other lanes track on
   * - ``fault_resets``
     - ``rst_n`` alone in a write-eye slice of a retrain, inside the MPR
       part of a read-eye slice and in a fallback walk, an APB access in the
       first cycle after it, and a boot that must pass
   * - ``attempt_boot_retry``
     - a sweep of 64 points with one lane's read eye and another lane's
       write eye outside it, so that each eye passes on its widened retry.
       ``RECOV_STATUS`` is read with every poll of ``STATUS`` and kept when
       ``STATUS.STATE`` is the same before and after. ATTEMPT reads 0 in
       WL, rises from 0 to 1 in RDEYE and again in WREYE, and reads 1 in
       FINISH, in DONE and for three windows of mission. A retrain of a
       third lane then reads 0 at its first RDEYE poll and for three windows
       after ``RETRAIN_OK``, and ``RECOV_STATUS`` reads 0 after ``rst_n``.
       ``STICKY`` holds ``RETRY`` and no ``FALLBACK``
   * - ``attempt_boot_fallback``
     - a vanished write eye on one lane, so that the write eye falls back
       after its last attempt: ``RETRY``, ``FALLBACK`` and ``EYE_FAIL``,
       ``LANE_FALLBACK`` of that lane alone, and ATTEMPT rising from 0 to
       ``RETRY_MAX`` in WREYE. It reads ``RETRY_MAX`` in FINISH, in DONE and
       in RECHECK of a recalibration, which must be seen, and must read 0 in
       CAL within 200,000 cycles. ``RECOV_STATUS`` reads 0 after ``rst_n``
   * - ``attempt_refresh_retry``
     - a retrain whose lane's read eye moves 12 steps at the first poll
       that shows its read refresh, past the margin of attempt 0 and within
       that of attempt 1. The write steps and then the read refresh are
       seen in ``RECOV_STATE``, ATTEMPT rises from 0 to 1 in the read refresh, the
       retrain ends with ``RETRAIN_OK``, ``RETRY`` and no ``FALLBACK``, and
       ATTEMPT reads 1 for three windows after it. A retrain of another
       lane then reads 0 as in ``attempt_boot_retry``
   * - ``drop_slice_pause``
     - a retrain on ``CTRL.RETRAIN`` with the other lanes faulty and
       waiting, windows granted 3 to 8 cycles after the request. Up to 16
       drops (8 in the short form) come 1 to 8 edges after the last read of
       a write-eye point retired with T + P, as the ports show it, at 304
       cycles or more, with restore windows 3 to 8 edges later. A drop is
       held back by two windows whenever a poll reads ATTEMPT at
       ``RETRY_MAX``. Every window must close within 3,000 cycles, two
       tracking windows must follow each restore window and one of them
       must have a slot command, and at least three drops must come
   * - ``drop_slot_start``
     - a lane queued with its read eye moved 33 steps. Up to 12 drops (6 in
       the short form) come 1 to 6 edges after the tracker's part of a
       window has ended (its commands taken, reads retired, codes home and
       settled) and before the slot's first command, with restore windows 3
       to 6 edges later. The restore window takes no command, because no
       mode is open. Either the first tracking window after it has a slot
       command, or the lane has fallen back, or the second one has a slot
       command and, with ``RECOV_STATE`` unchanged, ATTEMPT is one higher
       than before the drop. At least half of the drops must come
   * - ``drop_bound_read_pause``, ``drop_bound_write_pause``
     - a retrain on ``CTRL.RETRAIN``, windows and restore windows granted 3
       to 8 edges after the request. One drop per window is planned 1 to 10
       edges (each offset once in the short form, twice otherwise) after
       the reference edge of a slice pause. In the read eye this is the
       edge g at which the closing MPR_EXIT was taken. In the write eye it
       is the edge d at which the last read of the point retired, or three
       edges after its write burst left if that is later, and only points
       whose move raised ``pi_update`` and whose T + P, as the ports show
       it, is 304 cycles or more are planned. A step's last attempt gets
       only offsets at which the bound keeps the slice. Each drop is judged
       from the next two slots (a slice with ATTEMPT kept, or a walk, then
       the retry one attempt higher). A decidable drop must cut the slot up
       to g + 2 or d + 5 and keep the slice from g + 3 or d + 6. Three kinds
       of drop are accepted with either outcome and counted apart, and
       their offsets are planned again, up to four times. A drop after a
       further slice command was offered is running. A slice that had
       measured the sweep's last point is a run end, shown by a move of
       the lane up to the third edge after the drop, a new step, a new
       last-good code, an ended retrain, or a read-eye exit before s
       points and before T + P can have reached 300 cycles. A write-eye
       point with no strobe of its own is undecidable, because its P is
       not seen at the ports. Each run must judge at least 4 decidable
       drops, on both sides of the bound, and prints the outcomes by
       offset and the count of each kind. The settings that a run can
       change (``SETTLE``, ``READS``, ``RETRY_CFG.READS``, ``TRK_READS``,
       ``LAT_MIN``, ``LAT_MAX``, grant probability) are given in the test
       file
   * - ``drop_bound_start``
     - as above, with drops 0 to 10 edges after the edge t, in windows
       whose slot is due to run a slice. We take t from the ports as the
       later of the edge that sampled the last burst of the tracker's last
       read (the last edge of its arrival window when it expired) and the
       edge ``SETTLE + 1`` after the last rise of ``pi_update`` in the
       window. The slot starts at t + 3, at t + 7 when t is set by a probe
       read, at t + 9 when it is set by a lone center check and at t + 6 in
       a window that tracks no lane. A drop at the start edge or earlier
       must leave the window with no slot, so that the next slot runs the
       slice that was due, and a later drop must cut the slot. Every drop
       is decidable, and at least 4 must be judged
   * - ``drop_withdrawn``
     - a retrain with commands granted at 0.3. Up to 12 drops (6 in the
       short form) come while an MPR_READ, PAT_WRITE or PAT_READ of a slot
       has waited 1 to 3 cycles for its grant, with restore windows 1 or 2
       edges later. Each drop must find the command waiting, and at least
       half of the drops must come. That the withdrawn command is not sent
       in the restore window is left to the controller model's
       restore-window check (section Checks in mission)
   * - ``drop_withdrawn_write``
     - as ``drop_withdrawn`` in the write eye and write refresh: a
       PAT_WRITE or PAT_READ waits at the drop, restore windows 1 to 3
       edges later. The restore window takes no command and returns the
       lane to its working codes, the next slot only walks it to its
       last-good codes and the one after runs the retry.
       ``RECOV_STATUS.ATTEMPT`` and ``RETRY`` show the retry before the
       restore window ends. After the last attempt the walk is the
       fallback and the lane is queued again
   * - ``drop_stress``
     - three rounds of one or two lanes retrained on ``CTRL.RETRAIN``,
       windows granted 1 to 8 cycles after the request, commands at a
       probability drawn per window from 0.3 to 0.9. Drops in 3 to 10 %
       of the windows (drawn per seed) at a slot's start, a slice's
       pause or closing command, the end of a slot, a waiting slice
       command or any cycle, a fifth of them followed by a drop in the
       next window, restore windows 1 to 8 edges later. Every window
       closes within 3,000 cycles, every restore window returns the lane
       to its working codes, every drop is followed by a slice or by a
       walk to the last-good codes and the retry, ``ATTEMPT`` changes
       only for a retry or a new step, every retrain ends in
       ``RETRAIN_OK`` or a fallback within the recovery bound, and the
       tracking reference checks the other lanes
   * - ``drop_restore_again``
     - a lane kept in a retrain on ``CTRL.RETRAIN``. Each of 12 rounds (6
       in the short form) drops a window just after a strobe, in MPR mode
       or at a random cycle, and then its restore window 1 to 4 cycles
       after its grant, with a strobe pending or just after a strobe. The
       restore window that follows must take exactly one MPR_EXIT when MPR
       was open at the first drop and no other command, close with the
       DRAM in neither mode, and leave every lane interpolator on its
       working code. Chains after a strobe and in MPR mode must both come
   * - ``drop_at_fall``
     - the number of edges L from the point at which a window goes quiet
       (no request, reads retired, no strobe pending, settled) to the fall
       of ``maint_req`` is learned, for tracking windows and for windows
       whose read-eye slice has sent its closing MPR_EXIT. Then 16 drops
       of each kind (8 in the short form) come L and L - 1 edges after the
       window goes quiet, the edge of the fall and the edge before, and
       the controller releases with no delay otherwise. Each such drop must
       be followed by a restore window with ``maint_req`` held high, no
       command but an exit, and the DRAM in neither mode, and a window
       that ends first must have none. At least one drop at each of the
       two edges must come. That a drop at the edge of the fall counts
       rests on L being the same in every window of a kind
   * - ``window_saturation``
     - ``WINDOW_INTERVAL`` at 65,535 with the tracker and port budgets at
       their largest. Rises 65,535 cycles apart, a grant withheld for
       70,000 cycles (no rise while it waits, the next rise within the
       preparation time of the release), then ``trn_gnt`` low for 70,000
       cycles in a window: ``WIN_LEN_MAX`` reads 65,535 and no watchdog
       expires
   * - ``drop_stress_fault``
     - four rounds (two in the short form) of a lane whose read eye or
       write eye vanishes or whose sampler bit sticks, flagged by its
       center checks and retrained with ``RECOVER_EN``. The fault clears
       as the retrain starts, except in the last round of the long form.
       Drops in 3 to 10 % of the retrain's windows (drawn per seed), none
       in the last attempt of a step, at a random cycle, a waiting slice
       command, a write-eye pause, the start of the slot, in MPR mode or
       with a strobe pending, restore windows 1 to 8 edges later. Every
       window closes within 3,000 cycles, every restore window leaves the
       lane on its working codes, and every retrain ends within the
       recovery bound, in ``RETRAIN_OK`` with the lane tracked and not
       faulty, or in a fallback when the fault stays
   * - ``recal_before_slot``
     - a recalibration that passes RECHECK while the controller withholds
       every grant, once with a lane chosen after another lane's retrain
       and waiting for its first slot, and once with a lane just queued
       from IDLE. The waiting request must fall at the edge after
       ``init_done``, no window may be requested up to DONE, and the new
       boot must leave every lane tracked and none faulty, queued or in a
       retrain, with ``RECOV_STATE`` IDLE. No window after tracking is
       enabled again may hold a slot
   * - ``abort_exit_wdog``
     - a lane retrained on ``CTRL.RETRAIN`` with an eye budget of 150
       cycles and its sweep starting one to three indices below read DQS,
       so every slice expires in MPR mode, at least one with an MPR_READ in
       flight or waiting. Each attempt must raise ``WDOG`` bit 3 and ``RETRY`` (and
       ``FALLBACK`` after the last), change no ``LANE_RD`` field, leave the
       lane on its last-good codes and end its window with the slice's
       MPR_READs and one MPR_EXIT taken after that walk and before
       ``maint_req`` falls. Seed 3 restores the budget after the first
       abort and must reach ``RETRAIN_OK``. No window may end with a mode
       open and no application command may meet one
   * - ``abort_exit_grant``
     - a port budget of 200 cycles and every grant withheld from the first,
       second or third MPR_READ of the first slot until 60 cycles past it.
       At the MPR_EXIT that follows, ``WDOG`` bit 5, ``RETRY`` and ATTEMPT 1
       must show with the lane on its last-good codes, and the window must
       end with that exit taken. With seed 3 the exit's grant is also held
       past the budget, a tracker abort: ``WDOG`` bit 5 again, every lane
       interpolator on its working code, and the next tracking window
       probes at ``RETRY_CFG.SPAN`` with ``RETRY`` raised, the one after at
       ``SPAN``
   * - ``abort_exit_drop``
     - as ``abort_exit_wdog``, with ``maint_ack`` dropped while the
       MPR_EXIT after the slot of each of the first two attempts waits for
       its grant (1 to 4 edges), restore windows 1 to 4 edges later. The
       exit must be withdrawn, the restore window must take exactly one
       MPR_EXIT and leave every lane interpolator on its working code, the
       attempt stays failed and the next tracking window runs the retry.
       The lane falls back after the fourth attempt
   * - ``boot_exit_reset``
     - a boot with all three enables cut by ``rst_n`` alone in the MPR
       mode of the read eye, just after MPR_ENTER (seed 1), in the middle
       of the sweep (seed 2) or after the last MPR_READ (seed 4), and in
       leveling after WL_ENTER (seed 3). A read of CTRL set up in the first
       cycle after the release must complete at edge 4 or later, without
       ``pslverr`` and with the reset value. CTRL is then written to 0 and
       to BOOT, at 256 samples and a long-window ``QMAX`` of 16. Every
       table must be valid, every interpolator on its start code, no
       training state may show and no result field change, FINISH must
       take exactly MPR_EXIT and then WL_EXIT, and ``init_done`` must rise
       after both with the DRAM in neither mode. The DRAM's mode is
       followed from the commands at the ports as well, and the DRAM model
       must hold the mode of the cut after the release
   * - ``boot_exit_first``
     - the first boot after ``por_n`` with CTRL 0 must take MPR_EXIT and
       then WL_EXIT in FINISH and no other command. A boot with training
       written after it, checked against the training reference, and a
       recalibration with CTRL 0 after that take nothing in FINISH. Seed 2
       boots with training first after ``por_n``, then with CTRL 0, and
       repeats the first boot with CTRL 0 after a second ``por_n``
   * - ``boot_exit_wdog5``
     - the first boot after power-on with CTRL 0, a port budget of 40
       cycles and the grant of the first FINISH exit held for 200 cycles.
       While it waits, STATUS reads FINISH with ``init_done`` low and
       ``trn_req`` stays up with MPR_EXIT. ``WDOG_STATUS`` is clear 20
       cycles into the wait and shows bit 5, with ``WDOG``, 100 cycles in.
       WL_EXIT and then ``init_done`` follow the grant. The expiry has no
       other effect: no ``RETRY`` or ``FALLBACK``, ``RECOV_STATUS`` 0,
       every table valid and every interpolator on its start code
   * - ``recal_exit_slice``
     - a lane retrained on ``CTRL.RETRAIN`` with the port budget at its
       largest. The controller withholds every grant from the first,
       second or third MPR_READ (by seed) of a read-eye slice, and CTRL is
       written with BOOT and no enable, so RECHECK passes with MPR mode
       open. The grants return 0 to 15 cycles after ``init_done`` falls.
       Up to FINISH the block may take only the waiting MPR_READ and
       further MPR_READs of the slice, each presented at the edge that
       takes the one before. The test does not bound them by the edge up to
       which the stopped slice may offer commands (interface note, section
       Requests during a boot, a retrain or a window). FINISH must take
       MPR_EXIT alone, ``init_done`` must rise
       after it with the DRAM in neither mode, no training state may show,
       and the new boot must leave every lane tracked and none faulty or in
       a retrain. The application traffic after DONE must meet no open mode
   * - ``recal_lost_before_sweep``
     - a window is granted with its first command held, and CTRL.BOOT
       with no enable passes RECHECK, so CAL waits for the window. The tone is then stopped (seed 1) or its domain held in
       reset (even seeds), and the grants return once
       ``STATUS.TONE_LOST`` shows, or the cycles of the setting ``hold``
       later. The boot must reach DONE within 300,000 cycles of the grants
       with ``TONE_LOST``, no valid table and every interpolator on its
       start index as a raw code, and FINE may not show after the loss
   * - ``boot_exit_rdeye``
     - a boot after ``por_n`` and ``rst_n`` with ``RDEYE_EN`` alone, 256
       calibration samples and a ``QMAX`` low enough for every table to be
       valid, 40-step eyes and grants drawn at 0.3 to 1 per cycle. ``WDOG3``
       of 150 to 1,500 cycles and ``RETRY_MAX`` 0 to 3 (both by seed) cut
       every attempt after its MPR_ENTER. Checked: ``WDOG_STATUS`` bit 3
       alone, ``LANE_FALLBACK`` 0xF, read DQS in ``PI_FALLBACK`` and on its
       start code, ATTEMPT, every attempt aborted in the command log, and
       FINISH sending exactly the exits that the rule of the interface note
       gives for that log, here MPR_EXIT alone, both in the training
       reference and from the ``STATUS`` polls. The last MPR command before
       ``init_done`` rises must be that MPR_EXIT, shown in FINISH by the
       ``STATUS`` polls (every exit waits six cycles for its grant), and
       the DRAM model must be in normal mode at the rise and under
       application traffic up to the first tracking window
   * - ``boot_exit_wl_rdeye``
     - as ``boot_exit_rdeye`` with ``WL_EN`` and ``RDEYE_EN``: leveling
       passes on every lane, the read eye is cut in every attempt, and
       FINISH sends MPR_EXIT alone
   * - ``boot_exit_wl``
     - as ``boot_exit_rdeye`` with ``WL_EN`` alone under ``WDOG2``: every
       leveling attempt is cut after its WL_ENTER, write DQS and write DQ
       fall back, and FINISH sends WL_EXIT alone
   * - ``mode_monitor``
     - the DRAM model's mode checks driven by a script of ``init_done`` and
       ``maint_req``: ``init_done`` rising in MPR mode and ``maint_req``
       falling in leveling mode with ``init_done`` high must each give one
       report, and a fall after the fall of ``init_done``, an early drop
       and the falls of ``rst_n`` and ``por_n`` none
   * - ``finish_rules``
     - the FINISH check of the training reference on hand logs: a boot
       with no training after a reset owes MPR_EXIT and then WL_EXIT, a
       read-eye run cut after its MPR_ENTER owes MPR_EXIT alone, and a log
       cleared with no mode open owes nothing. Each log passes with the
       exits owed and gives one report with an exit missing, swapped or
       added, or with a command after the exits

Fault tests
-----------

Faults are injected through the models between two windows, never through
a switch in the design. A failing read returns random data in these tests,
as the tracker's match counts expect. The windows are granted by the
controller model with its default delays, and a test that must keep windows
shut sets ``withhold``. A window ends at the fall of ``maint_req``, at an
early drop or at a reset. Each fault test prints the detection latency of
every fault, counted in windows that began after the injection up to the
window in which the sticky bit was set. At its end it prints the worst
latency of each fault kind, and it fails when a kind is above two windows or
a fault was never flagged. Faults injected in a boot (``retry_widened``,
``fallback``, ``wdog_engines``, ``wdog_tone``, ``wdog_step`` and the boot
parts of ``wdog_gnt``, ``wdog_bursts`` and ``fault_resets``) come before any
window, so they report no latency. The summary was run once with a limit
of one window in a copy of the testbench, and ``fault_eye_vanish`` seed 1
failed on its worst latency of two windows. The recovery reference
runs alongside every mission test. It takes the noise-free center check of
every lane at the end of each window and checks ``CENTER_FAIL`` and the
window in which a lane becomes faulty. Recoveries must end within the bound
that the interface note gives.

The center check of each window and the slices of each retrain are rebuilt
from the controller's log. A slice is taken to start at an MPR_EXIT
followed by WL_EXIT after the window's center check, and its reads make the
next points of the attempt in sweep order. After the write eye the
reference expects the write refresh and then the read refresh, each over
the points of the interface note, and takes the edges and centers of a
passed retrain from the refreshes. A retrain that a parity error
cuts short is checked on its outcome alone.

The tracker watchdog is checked at its edges in ``wdog_maint_ack``, with g
the first edge at which ``maint_ack`` is high. Under a budget of 16 cycles
``irq``, with only ``STICKY.WDOG`` enabled, must rise at edge
g + ``WDOG4`` + 1. No command may be taken from edge g + ``WDOG4`` + 3 to
the end of the window, and every ``WORK`` register must read after the
window as it did before. A save is allowed four edges after the
center-check read retired, so the ``WORK`` check needs that read to retire
at edge g + ``WDOG4`` - 1 or later, and the test fails when it retired
earlier.

For the expiry on the fall, the eyes are stopped, no edge is probed and the
controller grants every command at once with a fixed read latency, so the
windows repeat their length. ``WDOG4`` is set to the length of the last
window, counted in edges from g to the fall of ``maint_req``. When the next
window ends on that edge, ``irq`` must rise at the edge after the fall,
``WDOG_STATUS`` must show bit 4 and ``STICKY`` must hold ``WDOG`` without
``RETRY``, ``WIN_DROP``, ``FALLBACK`` or ``LANE_FAULT``. The window counts,
so the next window must check the next center pattern. A window of
another length is tried again, up to six times, and the test fails when
none ends on the edge of its budget. Each of these checks failed on seed 1
in a copy of the testbench that expected a wrong edge or value.

Where the interface note leaves a reading open, the tests take these.

* A center check report counts for a row whatever the lane was doing,
  except that a passing retrain starts the row of its lane again.
* A retrain writes its edges and centers to ``LANE_RD`` and ``LANE_WR``,
  because the tracker arms a lane from those fields.
* ``WL_FAIL`` and ``EYE_FAIL`` are raised by every run that ends with a
  failed lane, also when a retry then passes, and never by a run cut by a
  watchdog.
* With still eyes, "no code moves" means that no working code moves.
  Probe moves within a window are the lane's own tracking.

Coverage of the fault list
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each case of the fault list is covered by the tests and seeds below. Lanes,
bits, fault values and interpolators are drawn from the seed and printed in
the log. Runs that fail are listed in ``dv/tests/known_issues.list``.

.. list-table::
   :header-rows: 1
   :widths: 26 20 54

   * - case
     - test and seeds
     - what runs
   * - stuck sampler bits at 0 and 1 under drift
     - ``fault_stuck_bit`` 1, 2
     - four faults a seed on random lanes and bits other than DQ0, stuck at
       0, 1, 0 and 1 in turn, with all four eyes drifting. The first two
       are removed once flagged, so the retrain passes. The last two stay,
       so the lane falls back in its read eye, and software retrains it
       once the fault is gone.
   * - an eye that closes for good and one that closes and returns
     - ``fault_eye_vanish`` 1, 2
     - a read or a write eye (drawn) closes and returns after the flag, and
       the retrain passes. Then the other kind of eye closes for good on
       another lane, which falls back in that eye.
   * - lost tone under drift
     - ``fault_tone_lost`` 1
     - ``TONE_LOST`` and ``irq`` within ``LOST_LIMIT`` + 24 cycles, ten
       windows of tracking, a refused recalibration, and one that passes
       RECHECK once the tone is back
   * - a second lane faults during a retrain
     - ``fault_second_lane`` 1, 2
     - a stuck bit on one lane, and two windows into its retrain a stuck bit
       or a closed read eye on another lane, flagged within two windows,
       retrained after the first, never two lanes in retrain
   * - isolation with still and with drifting eyes
     - ``fault_isolation`` 1, 2
     - run 0: the other eyes stand still and no working code of another
       lane moves from the injection to the end of the retrain. Run 1: the
       other eyes drift and the fault is removed once flagged, so the lane
       is retrained. Run 2: the other eyes drift and the fault stays, so
       the lane falls back. In runs 1 and 2 the read DQS of every other lane
       stays within one step of its eye center, and write DQ within the
       half-gap floor of the ideal interpolators plus the write budget of
       the design note (1.63 steps at reset settings),
       through the retrain or fallback and ten windows after it. Every
       window of the other lanes is checked by the tracking reference.
   * - a fault that never clears
     - ``fault_permanent`` 1
     - one fallback, no retrain in 30 windows, none ten windows after the
       fault is gone, and a retrain once ``LANE_FALLBACK`` is cleared, while
       the other lanes drift and track
   * - parity errors
     - ``fault_parity`` 1
     - every entry of a read DQS table corrupted until the first
       ``PARITY``, between windows (a tracking lookup), then in the read eye
       of a retrain (a retrain lookup, which must be retried and pass, and
       bring the lane back with its read DQS within one step of its
       drifting eye center), then
       from the last attempt of a retrain that falls back (the fallback walk
       needs no lookup and must reach the last-good codes)
   * - a controller that never grants
     - ``wdog_gnt`` 1
     - grants withheld for three port budgets in leveling, in the read eye
       and in a window: ``WDOG`` bit 5, a retry that passes
   * - a DRAM that never returns bursts
     - ``wdog_bursts`` 1
     - no leveling bursts from one lane in the boot, then no read bursts
       from another lane in mission: reads expire, both lanes fall back,
       no watchdog
   * - a tone that stops mid-sweep
     - ``wdog_tone`` 1
     - the tone stops in the short window and in the sweep past their
       budgets (the retry passes), then for good (``TONE_LOST``, no retry)
   * - a ``maint_ack`` that never comes
     - ``wdog_maint_ack`` 1
     - five intervals without a grant (nothing moves, no watchdog, no
       window counted), then a tracker budget of 16 cycles checked at the
       edges of the expiry, and a budget equal to the window length
   * - the other engine budgets
     - ``wdog_engines`` 1, 2; ``wdog_step`` 1
     - leveling and eye budgets of 3,000 cycles, and a START walk cut by
       the stepper budget
   * - the widened attempt succeeds
     - ``retry_widened`` 1, 2
     - a leveling edge and a read eye outside a sweep of 48 points, found
       by the full-circle retry. Tables that fail at 32 samples and pass at
       64. A table that fails its gap or span check at 16,384 samples
       (``SAMPLE_LOG2`` 14) and passes at 32,768, with ``RETRY_MAX`` 1 and
       ``QMAX`` 16. Its phase detector sees no output for 768 tone cycles
       after each update, which opens a gap of about 1,960 units at the
       folds at 16,384 samples and 1,240 at 32,768. ``TONE_LONG`` after
       each retry must show the doubled sample count.
   * - every retry fails
     - ``fallback`` 1, 2
     - a stuck bit that fails both eyes of a lane in every attempt and a
       table that fails its span check at every sample count: last-good
       codes, ``FALLBACK``, ``irq``, the other lanes track on
   * - resets
     - ``fault_resets`` 1
     - ``rst_n`` alone in a write-eye slice of a retrain, in the MPR part of
       a read-eye slice and in a fallback walk of the boot. Each is followed
       by an ID read whose setup phase is the first cycle after the reset
       (``pready`` low at edges 2 and 3, high at edge 4) and by a boot that
       must pass.

Every fault test runs the interpolator monitor and the bound checkers. In
mission the step monitor also checks that every window leaves each
interpolator of a tracked lane within one linear step of its working index,
from the codes at the ports. A lane leaves that check while it is out of
tracking and comes back from its ``WORK`` registers. The working indices of
the lanes outside a fault are read at the end of every window while those
lanes stay tracked. With still eyes they must not move from the injection
on, and with drifting eyes they must stay within the test's bound of the
eye center (one step for read DQS in ``fault_isolation``, three
elsewhere).

In ``fault_isolation`` the tracking reference runs from the boot on, from
the tables, trained edges and working indices that the training checks
passed. Each window is taken from the ports and checked as in the tracking
tests below, with the commands after the tracker's own left to the slot.
A faulty lane leaves the reference at its injection and comes back once a
retrain of it has passed, armed from ``LANE_RD`` and ``LANE_WR`` with their
centers as working indices. The polls bound the cycle at which it came
back, so a window that opened between the two polls is checked both ways
and the reading that agrees is kept. The working index of every lane that
the reference follows must equal the reference's after every window.

Tracking tests
--------------

The tracking tests boot the block on the mission models, enable tracking
and let the controller grant windows while the eyes drift. Every window is
collected from the ports as it ends, from the rise of ``maint_req``, or from
an early drop for its restore window, to the next fall or early drop: the
grant, every code change, and every command taken with the raw codes on the
bus and, for a read, its bursts. The tracking reference then plans the
window from its own state and checks it. It is started on each boot from the tables read back over APB, the trained edges and the
trained working indices. The calibration and training references check
those first, on the boot's own counts, commands and bursts, so nothing the
tracking reference starts from is taken from the design unchecked.

Each tracking window is checked for these.

* The command list: a PAT_WRITE and a PAT_READ of pattern n mod 4, then in
  a read window the PAT_READs of the read probes, and in a write window the
  PRB_WRITEs of the write probes followed by the PRB_READs of the read-back,
  each with its probe word. Commands after the tracker's own are allowed
  only while a lane is in a retrain.
* The raw code of all 13 interpolators at every command: the decided moves,
  the probe points of every edge probed, the returns, and no change on
  write DQS, CK/CA or an untracked interpolator.
* Every code change between commands: it must be the next code of the walk
  toward the interpolator's current target, the shorter way round. A
  complete window leaves each interpolator on its working code.
* The center-check verdict of each lane, the saves that follow it and the
  fault rule, then the window estimates from the match counts of the probe
  reads (the read-back of the probe words for a write edge), the
  accumulation, and the estimates that the next window uses. The
  reference keeps for every tracked interpolator whether a new valid slot
  of its edges came since its last decision, and its persistence count and
  direction, so a window that decides nothing and a decision that does not
  yet move are checked too.
* A restore window sends only the exits of the modes left open and walks
  the tracker's interpolators to their working codes.

A hundred cycles after each window that ends with a fall of ``maint_req``
the registers are read and compared: ``WORK`` of every tracked interpolator, ``TRK_EDGE`` of every armed
lane, ``LANE_STATE``, ``TRK_STATUS`` and ``STICKY``, and every eighth time
``CODE``. ``TRK_INTERVAL`` is checked on the rises of ``maint_req``: each
comes one interval after the one before. A rise that falls due earlier may
wait until two cycles after the last window has ended and its grant is low,
and until 420 cycles after the fall of ``maint_req`` that ended it, the
longest preparation that the interface note allows (section Mission,
Decision). The first rise after ``TRK_CFG`` enables tracking must come
exactly ``WINDOW_INTERVAL`` edges after the edge that completes the write
when the interval is 421 cycles or more, because the preparation has
finished by then. With a shorter interval it may come from the due edge
up to 421 edges after the write, the longest preparation and one edge
more. The register tests check the first rise in the same way. With the
first rise expected one edge later in a copy of the testbench,
``drift_wrap`` and ``regs_windows_mission`` seed 1 failed on every first
rise. The first few
mismatches of each kind are printed and the others counted.

The drift tests measure the distance in steps between the phase of read
DQS and the read eye center of the model, and between write DQ and the
write eye center, at the open of every tracking window and at the close of
every window that ends normally, from window 32 on. The first windows are
left out, because a lane starts from its trained codes, which can lie
several steps from the drifting center. Each distance is printed with the
half-gap floor of the model along the drift path and the bound, and every
one over a step is listed as a miss. A distance fails
above the floor plus the budget of the design note, section Drift tracking,
which is 0.79 step for read DQS and 1.13 for write DQ at reset settings.

.. list-table::
   :header-rows: 1

   * - term
     - read DQS
     - write DQ
   * - hysteresis
     - 0.03
     - 0.03
   * - lag
     - 0.1
     - 0.25
   * - decision delay
     - 0.05
     - 0.05
   * - persistence
     - 0.05 (K - 1)
     - 0.05 (K - 1)
   * - estimate noise
     - 0.31
     - 0.50
   * - uneven probe points
     - 0.3
     - 0.3

The uneven term is taken at its largest, for raw gaps of up to three steps,
also on near-ideal interpolators, because the note gives no figure between
an even interpolator and that case. The hysteresis term scales with
``HYST`` and the persistence term with ``PERSIST``. On near-ideal
interpolators a read DQS also fails above one step,
the target of the requirement, while write DQ is held to the budget only.

.. list-table::
   :header-rows: 1

   * - test
     - what it shows
   * - ``track_rules``
     - the tracking reference against cases worked by hand: phases,
       probe points across the wrap, window estimates with one, two and
       four reads, three of four reads arrived, the end term with every
       point failing or passing, and rounding toward minus infinity,
       accumulation, decisions with hysteresis, repeated codes, neighbours
       within ``HYST`` or behind the working phase, and the wrap, the limits
       of ``TRK_READS`` and ``PERSIST``, the kind of window by n mod 8,
       end points held against their grid points, persistence over three
       decisions, ``TRK_EDGE`` fields
   * - ``track_loop``
     - the reference's own plans run against the models without the
       design for 800 windows, on random INL of up to four steps and on
       near-ideal interpolators, with exact tables. A probe word is written
       and read back at once, on the read DQS code of the write. The
       reference must
       agree with itself, and the distances are judged as on the design.
       With still eyes (``drift=0``) any move of a working index after
       the first 16 windows fails. ``make track-loop`` runs it on the seeds
       of ``LOOP_SEEDS`` with the settings of ``LOOP_SET`` (the ``TRK_CFG``
       fields, the window period, the drift rate, the run length, the INL,
       centers half-way between indices, the edge jitter), and prints one
       result line per seed and model set: the worst distance of read DQS
       and write DQ, its excess over the floor, and the windows with a move
   * - ``drift_target``
     - random INL of up to four steps, read and write centers drifting at
       up to one step per 20,000 cycles in runs of 20,000 to 200,000
       cycles in both directions, a window every 1,000 cycles, 800,000
       cycles after ``init_done``, at 1,024 samples
   * - ``drift_target_ideal``
     - as ``drift_target`` on near-ideal interpolators, read DQS within one
       step
   * - ``drift_wrap``
     - eye centers from 13.5 steps below raw code 0 to 13.5 above it in
       two boots, eyes straddling the wrap, and drift that carries the
       centers within five steps of it across
   * - ``drift_repeated_codes``
     - two or three repeated raw codes at the read and write centers and
       0.5, 1 and 1.5 steps off them, the centers drifting four steps up,
       eight down and four up again; calibrated at 4,096 samples a code,
       because at 1,024 the table misses the repeat or fails its gap check
       on some seeds
   * - ``still_eyes``
     - eyes that never drift on random INL of up to four steps, half of
       the read and write centers half-way between the phases of two
       neighbouring indices; 2,000 tracking windows on each of three seeds
       in which no working code of any lane may move. A move fails naming
       the interpolator, the window and both indices. The boot runs with
       sharp edges so that every trained index is next to its center, and
       the jitter is 1.0 step from the first window on. Windows are
       requested every 500 cycles, because still eyes need no drift
       interval, and a run takes about 35 seconds. The three runs are
       listed as known issues, because interpolators whose centers lie
       half-way between two indices move between them.
   * - ``window_budget``
     - the longest window at reset settings (``SETTLE`` included) with
       40-step eyes against 300 cycles, with the shortest length that the
       window content of the note allows. Grants come within 40 cycles, so
       every rise of ``maint_req`` must come one ``WINDOW_INTERVAL`` after
       the one before. The share of cycles with ``maint_req`` or
       ``maint_ack`` high is printed as the channel time that maintenance
       takes.
   * - ``window_length``
     - the window length under the controller of the design note's
       derivation (section Window length): 40-step eyes whose centers
       drift one step per 20,000 cycles in runs of 20,000 to 200,000
       cycles, commands granted with probability 0.7 in each cycle with no
       bound on the wait, read latencies uniform over 4 to 32 cycles, and
       windows granted within 40 cycles. 1,500 tracking windows (200 in the
       short form) on each of seeds 1 to 4, failing on every window over
       300 cycles. The longest window and every window over the limit are
       printed with their walks and grant waits. The target is not met: 9 to
       48 windows of each seed last more than 300 cycles, up to 314 (seed
       2), and the four runs are listed as known issues. A run takes about
       45 seconds.
   * - ``track_window_budget``
     - the same budget, rise rule and share on ideal interpolators with
       windows counted from the ports alone
   * - ``track_smoke``
     - a boot at 64 samples per code, then 80 tracking windows (30 in the
       short form) on 40-step eyes drifting one step per 20,000 cycles:
       windows at the interval, working codes between windows, every read
       DQS and write DQ within 1.5 steps of its eye center. The netlist
       tests run it
   * - ``track_drop``
     - early drops 1 to 500 cycles into about three windows in ten, over
       60 windows (30 in the short form): ``WIN_DROP``, working codes
       between windows, read DQS and write DQ within 1.5 steps of their eye
       centers
   * - ``maint_ack_drop``
     - sixteen early drops at random cycles, between a code change and its
       strobe, after a strobe with steps to come and with a read in
       flight, then a retrain of one lane with drops in its MPR mode,
       RETRAIN_OK and tracking of that lane again
   * - ``drop_sweep``
     - early drops at every delay from 1 to 119 cycles after the grant and
       then every 15 cycles (25 in the short form) to 1,200, then at 0 to 7
       cycles after the center check's read retired, one in every third
       window: every drop within 120 cycles and every drop timed from the
       read fires, the windows that the controller dropped, the restore
       grants that follow them and the restore windows that the tracking
       reference sees all match the drops in number, ``WIN_DROP`` is set,
       and the tracking reference checks every window. Seeds 1 to 6 run in
       about 17 seconds each
   * - ``drop_launch``
     - drops around the launch of a move, with read eyes drifting both
       ways: at each of the edges 1 to 16 after the grant of a window whose
       step 1 moves a code (the reference's plan tells which), and at each
       of the edges 1 to 17 after the center-check read retired, ahead of
       the raw move of step 4, each with the restore grant 1, 2 and 3 edges
       after the drop (99 drops, every third edge in the short form).
       Windows without a drop must show the first code of both moves
       within the sweep, from two edges before the launch to the second
       landing. From each drop to the end of its restore window the ports
       must show ``maint_req`` high, no strobe before the restore grant,
       every strobe still pending at the restore grant given at that edge,
       no request and no command but the exit of an open mode, and code
       changes only as the landing of a step launched before the drop or as moves of the
       restore window, which go one way. The tracking reference checks
       every window. Read eyes drift one step per 5,000 cycles, four times
       the drift target, because the test needs frequent moves rather than
       a close track. A run takes about 15 seconds on an idle machine
   * - ``drop_after_saves``
     - read eyes drifting one step per 5,000 cycles, up or down by lane.
       In five windows whose step 1 changed a code, ``maint_ack`` falls at
       edge 5, 3, 4, 6 and 7 after the edge at which the center-check read
       retired, and each restore window must leave every moved read DQS and
       write DQ on its step 1 code after a drop at edge 5 or later and on
       its code at the grant after one at edge 4 or earlier. All five drops
       must come within 2,000,000 cycles
   * - ``mission_resets``
     - ``rst_n`` at a random cycle of a window and right after a code change
       of a walk, ``tone_rst_n`` alone with tracking going on, ``por_n`` in a
       window, an APB read in the first cycle after each, the codes held
       after ``rst_n``, and tracking after each new boot

The boots use 64 samples and a long-window ``QMAX`` of 16 on a 77.3 MHz
tone, and 1,024 samples with ``QMAX`` 32 where the distance is measured, so
that the residues are fine enough for it. A model whose table fails its checks on noise-free counts is drawn again,
because with an invalid table the tracker works in raw codes and the floor
does not apply. The calibration verdict and entries of every boot are
checked against the calibration reference on the counts that the bound
probe saw, so a short calibration may fail a table without failing a test.
A drift run takes 30 to 45 seconds.

The note leaves these points open, and the tests take the reading given
here.

* The first read probe point of the step Out is the first point visited,
  point m - 1, the innermost.
* The tracking reference does not time the saves of step 3, because the
  note lets them wait for a busy command port. After an early drop they
  count as made when the center-check read retired at least five cycles
  before the drop, and as not made when it retired at the drop or later.
  In between either is accepted, and the codes of the restore window or
  ``WORK`` tell which. ``drop_after_saves`` checks the save edge itself.
* ``TRK_EDGE`` and ``CENTER_FAIL`` are read 100 cycles after the fall of
  ``maint_req``, because the note gives no latency. The check is skipped
  when the next window has taken its center-check read by then.
* ``WIN_LEN_MAX`` is accepted as the count from the rise of ``maint_ack`` to
  the end of the window (register table) or as the count of cycles with
  both high (section Window status), which is one more.
* A code change in the first four cycles after an early drop is the
  landing of a step launched before it when it is the next code of the walk
  the dropped window was on, and it comes at most once per interpolator.
  Any other change, and any strobe, before the restore window is granted
  fails. We count the four cycles from the drop edge D itself, so a
  landing comes at edge D + 3 at the latest: a step launched before D has
  its request registered at D or earlier, and the two synchronizer flops
  put its code out three edges later. A change at D + 4 comes from a step
  launched after the drop edge. ``drop_launch`` also takes a move of the
  restore window as launched at the restore grant or later, so shown from
  the fourth edge after the grant on, and fails any change in between.
* An eye attempt cut by a drop may raise ``EYE_FAIL``.
* A lane handed to a retrain is not followed by the tracking reference. Once
  ``RETRAIN_OK`` is seen it is armed again in the next window, from
  ``LANE_RD``, ``LANE_WR`` and ``WORK`` as the retrain left them.

Register tests
--------------

The register tests take the register map, reset values and access rules
from the interface note, not from the register header. Tests named
``regs_*_mission``, ``regs_cfg_in_boot``, ``regs_ctrl_requests``,
``regs_wdog_in_window`` and the tests of the watchdog, retry, fallback,
recalibration, retrain, window and fault bits cover the tracking and
recovery registers and the rules that came with them.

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
   * - ``regs_w1c_win_drop``
     - the same for ``WIN_DROP``, raised by an early drop six cycles into
       the first window of a mission
   * - ``regs_w1c_wdog_status``, ``regs_w1c_fallback``
     - the same for a detail register, whose bit is set in the cycle of its
       STICKY bit: ``WDOG_STATUS`` bit 1 from a tone check watchdog of one
       cycle without retries, ``LANE_FALLBACK`` bit 0 and ``PI_FALLBACK``
       bit 0 from a leveling fallback of lane 0
   * - ``regs_irq_*``
     - one test per STICKY bit that a stimulus can raise, with the bit's
       enable on and with every other enable on
   * - ``regs_boot_in_boot``
     - ``CTRL.BOOT`` written in every boot state that the polls catch
   * - ``regs_cfg_in_boot``
     - training fields, ``SWEEP``, ``START_CODE3`` and the enables written
       in WL, against the leveling and eye commands of that boot and of the
       recalibration after it
   * - ``regs_cal_cfg_in_boot``
     - a band that fails every tone written in TONE, and ``RATIO_LIMIT``
       0xFFFF, ``SAMPLE_LOG2`` 8 and other start codes written in CAL: the
       fields read back at once, while the boot passes both tone checks,
       spans its long window over 128 times the held sample count and
       starts every interpolator on its held start index; the
       recalibration after it is refused with ``TONE_RATIO``
   * - ``regs_qmax_in_boot``
     - long ``QMAX`` written to 256 in CAL: that boot checks its long count
       to order 16 and keeps every table valid, and the recalibration after
       it raises ``TONE_RATIO`` with every table invalid. By the rule of the
       interface note a 77.3 MHz tone at 64 samples (long count 8,474 to
       8,482) passes at order 16 and fails below order 64
   * - ``regs_retry_cfg_in_boot``
     - with one retry, ``RETRY_CFG.READS`` written in attempt 0 of a read
       eye that fails on lane 0 (128 points of 4 MPR reads in attempt 0 and
       of 2 in the retry), and ``RETRY_CFG.WL_VOTES`` written in attempt 0
       of a leveling run with stuck feedback on lane 0 (128 points of 5
       pulses, then of 3), and ``RETRY_MAX`` cut from 3 to 1 with ``READS``
       in attempt 0 of the failing read eye (one retry of 2 reads a point);
       ``RETRY`` and ``FALLBACK`` after each
   * - ``regs_lost_limit``
     - the tone stopped with ``LOST_LIMIT`` 2,000: no loss for 600 cycles,
       then ``LOST_LIMIT`` 100 written, after which ``TONE_LOST`` shows
       within 24 cycles; the tone back clears the live bit
   * - ``regs_settle_in_walk``
     - START walks of 64, 28 and 1 codes, up and down and across the wrap,
       at ``SETTLE`` 4, 24, 0 and 2, each written to another value after
       the tenth strobe: at least ``SETTLE`` cycles pass between two
       strobes, no code changes in the cycle after a strobe, and the walk
       moves one code every ``SETTLE`` + 1 cycles (3 for ``SETTLE`` 0 to 2)
       with the value it started with
   * - ``pi_settle_model``
     - a START walk of 60 codes of one read DQS at the reset ``SETTLE``:
       inside the 20 ns after each strobe the model's output lies between
       the old and the new phase and never on the new one, and an MPR burst
       captured then is corrupted; after the settle time and before the
       next strobe the output has the new phase and a burst is clean
   * - ``regs_wdog_longest_move``
     - START moves of 64 codes of all 13 interpolators at ``SETTLE`` 255,
       each with its lookup, under the reset budget of watchdog 6: no
       watchdog expires and every code ends on its target
   * - ``regs_windows_mission``
     - window requests at a ``TRK_INTERVAL`` of 300 cycles, which the
       preparation outlasts, and of 900 cycles, at which every rise is due
       by the interval alone; each rise between its earliest and latest
       edge; ``TRACK_EN`` cleared in an open window, and ``TRK_STATUS``
       against the windows counted at the ports; no edge is probed
   * - ``regs_trk_cfg_probes``
     - ``SPAN``, ``TRK_READS`` and ``EDGE_SET`` at values inside and past
       their limits, written alternately inside an open window and after a
       window has ended: the commands of every window against the setting
       that its preparation sampled, the rotation by n mod 4, 2S probe
       steps of R reads and one write per write step, and the pattern of
       each
   * - ``regs_track_reenable``
     - ``TRACK_EN`` cleared and set again, twice, with ``SPAN`` 2 and
       ``TRK_READS`` 1: the first window after it is window 0 again, with
       the center pattern and probe rotation of window 0
   * - ``regs_retry_span``
     - window 2 cut by ``WDOG4`` at a budget of 1 and ``RETRY_CFG.SPAN``
       written to 2 while it is open: the next window repeats n = 2 with
       every edge probed over 2S = 4 points, and the one after is n = 3 at
       ``SPAN`` 3 again
   * - ``regs_acc_in_window``
     - ``ACC`` written to 1, 8, 0, 12 and 2, each in an open tracking
       window of a mission checked by the tracking reference, which takes
       the new value for the accumulation of that same window: ``TRK_EDGE``,
       working codes and probe points of every later window agree with it
   * - ``regs_drop_in_slot``
     - ``maint_ack`` dropped while the read eye of a retrain holds the DRAM
       in MPR mode: ``WIN_DROP``, ``RETRY``, a restore window that sends
       MPR_EXIT alone, and ``RETRAIN_OK`` at the end
   * - ``regs_cfg_in_mission``
     - ``TRK_INTERVAL`` written between two rises of ``maint_req``: the
       next rise keeps the old interval and the one after takes the new
       one, each rise within the bounds below
   * - ``regs_ctrl_requests``
     - ``CTRL.RETRAIN`` in IDLE, with ``CTRL.BOOT`` and during a boot;
       ``CTRL.RETRAIN`` in DONE; ``CTRL.BOOT`` in DONE with the tone lost
       and with the tone present
   * - ``regs_ctrl_in_mission``
     - ``CTRL.RETRAIN`` of a lane in a window, of the lane under retrain
       and another lane during that retrain (the next retrain is of the
       other lane), then ``CTRL.BOOT`` with ``CTRL.RETRAIN`` while that
       retrain runs in an open window: RECHECK, STATUS in CAL as
       ``init_done`` falls, no sweep move (CK/CA or a write DQS of a lane
       not in retrain) before the window met by the fall has ended, a
       request not granted at the fall gone at the next edge, no rise
       while ``init_done`` is low, every lane tracked and no retrain
       queued after DONE, and a window requested again. RECHECK lasts
       about 68,000 cycles, so the seed decides what the fall of
       ``init_done`` meets, and the test reports it. Seeds 1, 2 and 4 all
       meet a granted window, so no listed seed covers a fall with no
       request
   * - ``regs_recheck_refused``
     - ``CTRL.BOOT`` in DONE with a band that excludes the tone, and again
       with the tone stopped once RECHECK shows: ``RECAL_REFUSED`` with
       ``TONE_BAND`` and with ``TONE_LOST``, DONE again, ``init_done`` high
       throughout and no code moved
   * - ``regs_ctrl_recal_pending``
     - as ``regs_ctrl_in_mission``, with the controller granting no window
       from 60,000 cycles into RECHECK until ``init_done`` falls, so that
       the fall meets a request that is not granted: ``maint_req`` must
       fall at the next edge
   * - ``regs_wdog_in_window``
     - ``WDOG4`` written to 1 in an open window: that window ends without
       an expiry, the next one expires, and after the reset budget is
       written back three windows end without one
   * - ``regs_trn_cfg_in_mission``
     - ``TRN_CFG.READS`` and ``SWEEP`` written while the read eye of a
       retrain runs, without retries: that read eye sends 128 points of 4
       MPR reads, and the read eye of the next retrain 32 points of 2
   * - ``regs_trn_lat_in_mission``
     - ``TRN_LAT`` written to an arrival window of 36 to 44 cycles with
       ``TRACK_EN`` clear, the controller then returning every burst after
       40 cycles: four windows with no ``PROTO``, ``LANE_FAULT`` or failed
       center check
   * - ``regs_recover_en``
     - a vanished read eye on lane 0 with ``RECOVER_EN`` clear: the lane is
       faulty, untracked and not queued for 3,000 cycles, and is queued
       within four cycles of ``RECOVER_EN`` being set
   * - ``regs_apb_after_reset``
     - a read and a write after each reset alone, begun inside the reset or
       with the setup phase ending at edge 1, 2, 3 or 4 after the release:
       ``pready`` low at every edge up to edge 3 after ``rst_n`` and
       ``por_n``, completion at edge 4 or in the first access cycle after
       that, and no wait state after ``tone_rst_n``

The register checks that the block must pass, and the tests that cover
them, are listed below.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - check
     - tests
   * - reset value of every register
     - ``regs_reset``, ``regs_reset_mission``
   * - read and write masks, writes to read-only registers, byte addresses
     - ``regs_masks``, ``regs_masks_mission``, ``unit:regs``
   * - W1C clear against a hardware set in the same cycle
     - ``regs_w1c_boot_done``, ``regs_w1c_tone_lost``, ``regs_w1c_wl_fail``,
       ``regs_w1c_win_drop`` (STICKY); ``regs_w1c_wdog_status``,
       ``regs_w1c_fallback`` (detail registers); ``unit:regs`` for every
       W1C bit
   * - ``irq`` per bit and per enable
     - ``regs_irq_*``, one test for each of the 16 STICKY bits; detail
       registers reach ``irq`` in ``regs_irq_parity``, ``regs_irq_wdog``
       and ``regs_irq_fallback``, and ``LANE_FAIL`` does not in
       ``regs_masks``
   * - ``pslverr`` on unmapped addresses
     - ``regs_unmapped``; ``TBL_ENTRY`` with ``TBL_SEL`` above 12 in
       ``regs_masks``
   * - ``CTRL.BOOT`` or ``CTRL.RETRAIN`` while a boot runs
     - ``regs_boot_in_boot``, ``regs_ctrl_requests``
   * - ``CTRL.BOOT`` or ``CTRL.RETRAIN`` while a retrain or a window runs
     - ``regs_ctrl_in_mission``, ``regs_ctrl_recal_pending``
   * - a recalibration refused in RECHECK
     - ``regs_recheck_refused``
   * - configuration written while an engine uses it
     - ``regs_cfg_in_boot`` (``TRN_CFG``, ``SWEEP``, ``START_CODE3``, the
       enables in WL), ``regs_settle_in_walk`` (``SETTLE``),
       ``regs_cfg_in_mission`` (``TRK_INTERVAL``), ``regs_trk_cfg_probes``
       (``TRK_CFG``),
       ``regs_windows_mission`` and ``regs_track_reenable``
       (``TRACK_EN``), ``regs_recover_en`` (``RECOVER_EN``),
       ``regs_trn_cfg_in_mission`` (``TRN_CFG`` and ``SWEEP`` in mission),
       ``regs_trn_lat_in_mission`` (``TRN_LAT`` in mission),
       ``regs_lost_limit`` (``LOST_LIMIT``), ``regs_wdog_in_window``
       (``WDOG4``), ``regs_irq_*`` (``IRQ_EN``), ``regs_masks``
       (``TBL_SEL``), ``regs_cal_cfg_in_boot`` (``BAND_MIN``, ``BAND_MAX``,
       ``CAL_CFG``, ``RATIO_LIMIT``, ``START_CODE0`` to 3 in a boot),
       ``regs_qmax_in_boot`` (``RATIO_QMAX``),
       ``regs_retry_cfg_in_boot`` (``RETRY_CFG``), ``regs_retry_span``
       (``RETRY_CFG.SPAN``), ``regs_acc_in_window`` (``ACC``); ``unit:regs``
       for the
       held boot configuration of every field
   * - an access in the first cycle after each reset
     - ``regs_apb_after_reset``

Every field of the table "Configuration changes" of the interface note has
a top-level test. A ``TRN_LAT`` write with reads in flight is not tested,
because the note leaves software to avoid it, and ``RETRY_MAX`` is tested
only in a boot step. The same-cycle race of ``PARITY_PI`` and ``LANE_FAIL``
runs only in ``unit:regs``, because ``LANE_FAIL`` has no path to ``irq``
from which a top-level test could find the edge, and a parity boot takes
too long to repeat six times.

The window tests place every rise of ``maint_req`` between two edges. The
earliest is the latest of these: the edge at which the interval falls due,
the first edge at which ``maint_ack`` is seen low after the window before,
and the edge after the start of the preparation. The latest is the latest of
the due edge, one edge after ``maint_ack`` is seen low, and 420 cycles after
the preparation started. The preparation starts at the edge after the fall of
``maint_req``, or at the first edge at which tracking is enabled. When the
interval is longer than the window and the preparation, the two bounds meet
and the rise must come on the due edge. In ``regs_windows_mission`` seed 1
(``make test``) the design prepares a window in 267 cycles. With the bound
cut to 200 cycles in a copy of the testbench, ``regs_windows_mission``
failed on the five rises that wait for the preparation, so the check can
fail.

Two more checks were run once against a planted fault in a copy of the
testbench, and both failed as they should. With the tracking reference
taking a new ``ACC`` one window late, ``regs_acc_in_window`` saw
``TRK_EDGE``, probe points and ``WORK`` differ from window 17 on. With the
``TRN_LAT`` write left out, ``regs_trn_lat_in_mission`` saw ``PROTO``,
``LANE_FAULT`` and failed center checks on every lane.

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
* An access held by ``rst_n`` or ``por_n`` must complete at edge 4 after the
  release, although the note says only "at the earliest". A register
  access has no other cause to wait, so a later completion is taken as an
  error.
* A configuration field sampled at an edge takes a write whose access phase
  ended at least two edges before it. A write one edge before, or on that
  edge, may or may not be taken, so the tests place no write there.
* A rise of ``maint_req`` that waits for ``maint_ack`` low or for the
  preparation may come on the edge at which the condition ends or on the
  next one.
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
SETTLE 0 to 8 (every walk timed to the cycle, on lengths of 1 to 64 codes
and across the wrap both ways), ``maint_ack`` dropped at every cycle of a
walk for one, two, three and more cycles, ``mv_abort`` at every cycle of a
walk or lookup with the window open, closed and closing, ``rst_n`` at every
offset of a pipelined walk at SETTLE 0 to 3 and at random values (with cut
requests that the stage takes), ``por_n`` in a walk, a random soak with
aborts, resets, window changes and settle changes, requests forced into the
stage over a strobe, and that its own checks catch a forced bad step. Its
model of the output stage and of the stepper's timing rules predicts every
code change, strobe, ``mv_done``, end of an abort and ``st_settled`` to the
cycle.

``unit:recovery`` runs the error supervisor alone against models of the
window side of the tracker, the eye trainer, the steppers and the
``LANE_FALLBACK`` register. It checks the detection window and ``DETECT``,
the number of slots and eye runs of a retrain against the slice rule, the
sweep of each refresh against the edges that its eye model reported, a
refresh that fails in every attempt, the
retry and fallback counts and the fallback interpolators, that no
interpolator of another lane leaves the tracker, a second fault during a
retrain, a tracking fallback, a dropped window in a slot, expiries of the
eye and window watchdogs, and a boot in the middle of a retrain. In every
case the eye model fails the run on an ``eye_start`` while a run is open or
paused, and the window model on a ``win_slot_done`` with no slot in
progress. The window model ends a dropped window at the drop pulse and
grants no restore window, except in ``drop_at_walk``. These cases meet the ends of a slot or follow
``ATTEMPT``:

.. list-table::
   :header-rows: 1

   * - case
     - what it checks
   * - ``drop_races``
     - a slot offered in the cycle of a drop pulse starts no eye run, takes
       no move and raises no ``RETRY`` in the next half interval. A drop 0
       or 1 cycle after ``eye_pause`` (RUN, and SETTLE where the slice is
       judged) raises one ``RETRY``, the next slot only walks the lane (no
       eye run, one move per interpolator of the lane) and the slot after
       it starts the retry. A drop 2 cycles after it (END) raises no
       ``RETRY`` and the next slot resumes the run with no move. The retrain
       must then end with ``RETRAIN_OK``
   * - ``boot_at_pause``
     - ``bs_boot_start`` with ``init_done`` low 0, 1 and 2 cycles after
       ``eye_pause``: half an interval later no eye run is open or paused
       and ``mission_idle`` is high, and no ``RETRY`` or ``FALLBACK`` comes
       over the three boots
   * - ``attempt_shown``
     - ``recov_attempt`` in every cycle against a value that takes
       ``bs_attempt`` (2) before the mission, turns 0 at every
       ``eye_start`` that is not widened and rises by one at every
       ``ev_retry`` with a lane in retrain, with two cycles allowed after
       each change. It runs a retrain whose read eye and read refresh pass
       on their retries (1 after ``RETRAIN_OK``), one whose write eye falls
       back (``RETRY_MAX`` after ``FALLBACK``), tracking retries with their
       fallback walk, and a recalibration whose ``bs_attempt`` reads 1,
       where the mission's value must hold for 50 cycles and 0 must show in
       the cycle after ``bs_mission`` falls
   * - ``drop_at_walk``
     - the window drops 1, 2 and 3 cycles after a failed run ended, so that
       the drop meets the judgement and the first two cycles of the walk to
       the last-good codes, and a restore window is granted in the cycle
       after each drop pulse. The supervisor must hand over no move outside
       a slot, the next slot must only walk the lane and the slot after it
       must run the retry

``unit:tracker`` runs the fetch engine and the four lanes of the drift
tracker for 2,000 windows against its own model of the interface note,
section Mission. Tables carry repeated and backward codes and random
parity errors, settings change every seventh window, and reads expire at
random. It checks every lookup and its order, the decisions, targets and
probe points, the seeding of a freshly armed lane, the window estimates
with expired reads left out, the history, the estimates and the
``TRK_EDGE`` fields. The same testbench runs the window controller and the
step sequencer with the steppers played as always ready and the command
port as always ready, except after a slot. It checks the ``TRK_INTERVAL`` sample at each rise, the window count after
``TRACK_EN`` is cleared at four different points and set again, the report
of a failed preparation in step 1 of its window and its loss on an abort,
and that a lane with a failed move saves nothing. With slots asked for, it
drops windows from three cycles before to two after the edge of
``win_slot_go``, with restore grants 0 to 3 cycles later, and checks that
no slot is given at or after the drop edge and that the withdrawal stays
up until the restore window ends. A tracker abort at the same edges must
give no slot, and a slot given before it must run to its end. Drops spread
over the steps of a window must abort the tracker's moves in the cycle of
the drop edge itself, not only with the drop pulse after it. Drops in the
slot that leave a lane with the eye trainer for up to 12 cycles after the
restore grant must hold the return of the restore window until the lane is
handed back, and the return must then take the lane along. Windows whose
``init_done`` falls in the cycle of the drop pulse, or falls in the granted
window one to three cycles before a drop, must end their request with no
restore window, and windows must follow again once ``init_done`` is back.

Slots then end with MPR mode, leveling mode or both left open, or with
neither, in a port whose mode flags follow the exits it takes. The port
holds its readiness back for 0 to 4 cycles before each exit and is busy
for 1 to 4 cycles after it. The commands taken after the slot must be
exactly MPR_EXIT and then WL_EXIT, for the open modes only, with no move,
and ``maint_req`` must fall at an edge after the one at which the last
exit was taken, with no mode left open. A slot with no mode open must be
followed by no command. The grant is also dropped while an exit waits,
before any exit or after MPR_EXIT of a pair, and the restore window must
then send exactly the exits still owed.

``unit:builder`` builds about 2,600 tables per run (smooth, dense and sparse,
backward codes, wrap cases, edge cases one count either side of each limit,
failing tables, random counts, sample counts and tolerances across their
range up to the 32,768 samples of a widened retry, abandoned builds) and compares every entry and outcome flag with an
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

``unit:engines`` runs the leveling engine, the eye trainer, the sweep
sequencer and the training port against models of the steppers, the
lookups and the DRAM and controller, and against decision rules of its own
written from the interface note, sections Write leveling and Eye training.
Its cases are random leveling and eye runs, eye runs cut into slices and
resumed, slices with a budget of one cycle, which must pause after every
point, the narrow sweeps of the refreshes, widened or not, and an abort at
every cycle offset of a short leveling, read and write run, each followed
by a plain run. It checks every command and its pattern, the DRAM mode of
each command, the moves of each point and that no move is taken with the
port busy or outside the lanes of the run, the pauses, the results of each
lane, and that an aborted run stops its moves and commands and changes no
result.

``unit:tone_mon`` runs the tone monitor alone, with the gates, the activity
toggle and the tone-domain reset changing half a period away from the
clock edges. Its model, written from the design note (section Tone monitor)
and the interface note (sections Tone check and Resets), follows these
inputs through two-flop synchronizers that ``rst_n`` clears. It predicts
``tm_tick`` and ``tm_short_idle`` in every cycle and ``tm_lost`` in every
cycle in which its condition has held for four cycles. A verdict must
carry the number of cycles in which the synchronized gate was high, and
its band and ratio verdicts must match the calibration reference. It must
come within the orders of every check still due, plus 44 cycles each
(256 orders in under 300 cycles). Short and long verdicts never share a
cycle, because they share ``tm_band_ok`` and ``tm_ratio_ok``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - case
     - what it checks
   * - ``short_count``
     - 26 short windows: counts one below, on and one above both band
       limits, counts first rejected at order Q and at Q + 1 for
       ``QMAX_SHORT`` 1, 2, 8 and 64, late rejections and passes at 300
       and 511, ``QMAX_SHORT`` 0, and counts near 68,000 at the reset
       settings
   * - ``long_count``
     - 30 long windows under a band that no long count meets, so
       ``tm_band_ok`` must come from the long verdict. Nine pairs of L (4
       to 15) and ``QMAX`` (1 to 511) take a count first rejected at Q,
       one first rejected at Q + 1 and one rejected at order 1. Also
       ``QMAX`` 0 and two windows of a tone near the clock
   * - ``short_idle``
     - a short and a long window of ``QMAX`` 511, the long gate falling
       6 cycles before to 6 cycles after the short one. Where it falls
       first, the short count waits, and its verdict must come after the
       long one and no sooner than 511 cycles after the long fall. Also
       a long check alone, during which
       ``tm_short_idle`` must stay high, short windows 1 to 3 cycles
       apart and a short window that closes while the check of the one
       before runs
   * - ``tick``
     - one ``tm_tick`` per toggle at gaps of 1 to 12 cycles, both edges
   * - ``lost``
     - ``LOST_LIMIT`` 40, 200, 1,000 and 65,535. A stopped toggle must
       raise ``tm_lost`` and the next edge must clear it. Below 65,535,
       edges ``LOST_LIMIT`` + 1 cycles apart must never raise it and edges
       ``LOST_LIMIT`` + 2 apart must raise it in every gap. Also
       tone-domain resets of 1 to 200 cycles, a toggle still after such a
       reset, which must keep ``tm_lost`` high, and the reset value
   * - ``reset_window``
     - a short or long gate high as ``rst_n`` is released, risen before or
       during the reset, must give one verdict counting the cycles after
       the release, and a check cut by ``rst_n`` must give none

The model takes either outcome in five places, where the notes leave the
result open:

* the level of ``tm_short_idle`` in the cycle of a short verdict (the
  design shows it high)
* the cycle in which ``tm_lost`` follows its condition, up to three
  cycles. The delay after a still toggle and after an edge must not vary.
  The design follows the count after two cycles and the tone-domain reset
  after one
* ``tm_lost`` after ``rst_n`` until the first edge or ``LOST_LIMIT`` + 1
  cycles, because the notes do not say where the count starts. The design
  shows the tone as present in some of these cycles
* the first three cycles after a tone-domain reset in which the count has
  passed ``LOST_LIMIT``. Because of the two delays above, a toggle that
  has been still for ``LOST_LIMIT`` + 1 cycles as the reset ends makes
  ``tm_lost`` drop for one cycle, although its condition holds throughout
* the verdict of a short window when a later short window has closed
  before it. The boot never lets this happen, because it starts a short
  window only with ``tm_short_idle`` high. The design then shows the later
  count and judges the band on it

Netlist tests
-------------

The synthesized netlist of the whole block runs in the same harness.
``make gatesim`` models every cell from its Liberty function, builds the
harness around the netlist in Verilator and runs ``track_smoke`` (seed 1,
quick). That is a boot that calibrates all 13 interpolators at 64 samples
per code, levels the writes and trains both eyes, followed by 30 tracking
windows on drifting eyes. The test reads ports and registers alone. The
bound checkers and the calibration probe need nets of the RTL, which a flat
netlist does not keep, so they are left out, and a stub declares the
probe's DPI calls for the harness to link. Cells have no delay, and the
flops start from random values as in every test. ``GATE_NETLIST`` names
another netlist of the block. The routed netlist of the whole block
(``build/pnr/top/results/ihp-sg13g2/top/base/6_final.v``) passes the same
test.

``make xstart`` runs the synthesized netlist four-state from unknown
register values, with the kit's cell models and no timing. The bench holds
``por_n``, ``rst_n`` and ``tone_rst_n`` low for eight cycles and releases
them between clock edges. It requires ``pi_update``, ``pi_code``,
``trn_req``, ``trn_cmd``, ``maint_req``, ``init_done``, ``irq``, ``pready``
and ``pslverr`` to be known in the last cycle of reset and in each of the
400 cycles after it. The inputs are held at zero, so no APB transfer or
training command starts from unknown state in this bench.

Not yet covered
---------------

* The slices of a retrain are not checked by the tracking reference. The
  fault tests check them with the recovery reference.
* Once the design leaves the plan of the tracking reference, the
  reference goes on from its own state, so the checks of later windows
  repeat the first difference.
* ``drop_sweep`` sweeps every cycle of the first 119 after a grant and
  every 15th after them, so the later walks of a window are not met at
  every cycle.
* ``drop_launch`` drops tracking windows without a retrain slot, so its
  restore windows never have an exit to send. Its write eyes stay still,
  though about half of its step 1 drops still meet a move of a write DQ.
* A boot in the mission tests whose short calibration fails a table and
  retries it is followed by the probe sweep by sweep. Tables that passed
  the first sweep are checked on its counts, and the others on the last
  sweep at the widened sample count. After two or more retries those
  others are not checked, because the probe keeps only the first and the
  last sweep.
* A move of the eye trainer or the supervisor taken in a restore window
  passes every test, as long as the lane ends on its working codes.
  ``drop_stress_fault``, ``drop_restore_again`` and ``abort_exit_drop``
  check that the lane in retrain is on its working codes once the restore
  window has closed.
* Only ``fault_isolation`` runs the tracking reference among the fault
  tests. The others hold the moves of the other lanes to one step a
  window, to no move of a working code with still eyes and to three steps
  from the center with drifting eyes.

Coverage
--------

``make coverage`` builds a second copy of the top-level testbench and of
every unit testbench under ``build/coverage``, with Verilator's line and
branch points and the cover properties of the bound cover modules
(``dv/sva/*_cover.sv``). The plain builds of ``make test`` are left as they
are. Each testbench writes the counts of every bench it builds into its own
file, ``verilator_coverage`` merges the files, and ``dv/coverage/report.py``
reads the merged file and prints one table per source file, the cover
points with their counts and a last line with the three figures.

We count the RTL under ``rtl/`` alone, summed over every instance and every
testbench that holds it.

* A line counts when a statement block that covers it ran.
* A branch is each arm of an ``if``, ``else if``, ``else``, ``case`` item and
  ``?:``. An ``if`` without an ``else`` has a point for its missing arm too.
* Every cover point listed in ``dv/coverage/covers.txt`` must be hit at
  least once.

The target fails below 90 % of lines or of branches, on a cover point that
is never hit or that the build does not contain, on a cover point that the
list does not name, when no coverage file was written, on a line of the
merged file that cannot be read, on an exclusion that matches no point or
whose code ran, and when a test fails that is not a known issue.

What it runs
~~~~~~~~~~~~

To keep the run near ten minutes, every test of ``dv/tests/*.list`` runs
once, on the first seed it is listed with, and in its shorter form where it
has one (``--quick``: fewer boots in ``lin_target``, 4,096 samples in
``boot_cal_full``, shorter missions in the drift tests, fewer drops in
``maint_ack_drop`` and ``drop_sweep``, no neighbour budgets in
``boot_tone_cut_scan``, one budget in ``tone_retry_wait``, no power-on
boot in ``boot_first_cycle``, one pulse in ``boot_after_short_reset``,
``boot_reset_pulse``, ``boot_reset_qmax`` and ``tone_reset_wait`` (its boot
not run to DONE), a BOOT write at edge 11 to 14 and 128 samples in
``recheck_reset_pulse``, one trial in ``tone_retry_qmax``, three returns
of the tone in ``tone_pause_retry`` and one draw of the seed in
``long_window_merge``). The lists hold 172 top-level tests.
Every one of the seven unit testbenches runs its own cases once. The other
seeds and the full forms run in ``make test`` only, and their coverage is
not counted. Known issues still run and count.
Toggle and expression coverage are not collected, and the testbench, the
checkers and our model of the SRAM macro are not counted.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` holds one exclusion a line: the file, the
source text of the excluded point and its reason. The text gives the line
the point starts on and, after ``|``, as many following lines as make it
unique, so an exclusion follows the code when lines move. Every exclusion
must match a point, and a point that it excludes must never run.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - excluded
     - reason
   * - ``default`` arms of the state registers of ``pmr_cal_counter``,
       ``pmr_cal_ctrl``, ``pmr_boot_seq``, ``pmr_track_fetch``,
       ``pmr_track_acc`` and ``pmr_sweep_seq``
     - each register holds a named state after reset, which
       ``a_state_legal`` of ``dv/sva/pmr_state_range_checker.sv`` asserts
       in every test

Results
~~~~~~~

The run of ``.ci/run`` on a clean clone of commit b984342 (8 cores) gave
the figures below for ``make coverage``.

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - measured
   * - lines of ``rtl/``
     - at least 90 %
     - 3,306 of 3,316, 99.7 %
   * - branches of ``rtl/``
     - at least 90 %
     - 1,612 of 1,624, 99.3 %
   * - cover points hit
     - all
     - 43 of 43, 6 points excluded by 6 entries, 306 coverage files
   * - run time
     - none given
     - 30 minutes on commit 8182846 at four jobs, 21 of them for the
       instrumented builds; not timed apart in the run on b984342

Cover points
~~~~~~~~~~~~

The cover points are cover properties in bound modules of their own, one
file per design unit, so the unit testbenches that hold a unit count them
too. The counts are those of the run above. A count is the number of
cycles in which the property held, so a state that lasts counts every
cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - cover points
     - what they show
     - counts
   * - ``c_wrap_up``, ``c_wrap_down``
     - an output stage walks from raw code 127 to 0 and from 0 to 127
     - 7,316, 3,677
   * - ``c_abort_in_walk``, ``c_abort_in_lookup``
     - ``mv_abort`` while a stepper walks and while its lookup is in flight
     - 824, 51
   * - ``c_drop_move``, ``c_drop_center``, ``c_drop_save``, ``c_drop_out``,
       ``c_drop_read_probe``, ``c_drop_write_probe``, ``c_drop_return``,
       ``c_drop_read_back``
     - an early drop of ``maint_ack`` in window steps 1 to 7 (step 2 with
       its drain, step 5 of a read and of a write window with its commands,
       drains and steps, step 7 with its commands and drain)
     - 31, 59, 9, 101, 21, 5, 21, 5
   * - ``c_drop_slot``
     - an early drop in the slot of a retrain
     - 85
   * - ``c_slot_exit``
     - an exit taken after a slot that an aborted slice left in MPR mode
     - 57
   * - ``c_finish_exit``
     - an exit taken in FINISH for a mode that may be open
     - 206
   * - ``c_retrain_lane0`` to ``c_retrain_lane3``
     - the read eye of a retrain of each lane
     - 698,718, 545,446, 812,004, 736,794
   * - ``c_retrain_write_eye``, ``c_retrain_fallback``
     - the write eye of a retrain, and the walk of a lane that falls back
     - 1,660,240, 286
   * - ``c_cal_attempt1`` to ``3``, ``c_wl_attempt1`` to ``3``,
       ``c_eye_attempt1`` to ``3``
     - each widened retry of the calibration sweep, of write leveling and of
       an eye run in a boot
     - 6, 1, 1, 16, 3, 3, 14, 4, 3
   * - ``c_parity_stepper``, ``c_parity_engine``, ``c_parity_tracker``
     - a parity error on a lookup of a stepper, of the training engines and
       of the tracker
     - 1,184, 67, 1
   * - ``c_tone_band_low``, ``c_tone_band_high``, ``c_tone_ratio_short``,
       ``c_tone_ratio_long``
     - a tone rejected below and above the band and by the ratio check on
       the short and on the long count
     - 43, 27, 33, 55
   * - ``c_w1c_sticky``, ``c_w1c_parity_pi``, ``c_w1c_lane_fail``,
       ``c_w1c_wdog_status``, ``c_w1c_lane_fallback``, ``c_w1c_pi_fallback``
     - a clearing write of a bit in the cycle its event sets it, for every
       W1C register
     - 1,247, 1,156, 1,156, 1,157, 1,102, 1,126

``c_drop_save`` is hit by ``drop_sweep`` alone, because step 3 lasts one
cycle. Its place moves with the read latency of the center check, so the
test also times eight drops from the retirement of that read, one cycle
apart.

The window steps are named by the state encoding of ``pmr_track_seq``
(``ST_MOVE`` to ``ST_BDRAIN``, ``ST_SLOT`` and ``ST_SEXIT``), which the bind of
``dv/sva/pmr_track_seq_cover.sv`` maps to steps 1 to 7 of the interface
note, section Mission. A change of that encoding must be followed there.

Gaps
~~~~

These lines and branches ran in no test of the run on commit b984342. The
reading of why the tests miss them is ours and has not been checked by a
run. The tests written for the earlier list of gaps reach the rest of it:
``cal_wdog_fallback``, ``recheck_wdog_refused``, ``boot_skip_rdeye``,
``sweep_no_pulse``, ``lat_max_late``, ``recal_before_slot``,
``window_saturation`` and the slot-exit case of ``unit:tracker``.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - code
     - not reached because
   * - ``pmr_cal_counter``: the request withdrawn in ``ST_COUNT``,
       ``ST_SHORT`` and ``ST_TAIL``
     - the interface note has no cancel of a calibration. ``tone_cut_scan``
       and ``recheck_wdog_refused`` withdraw requests by watchdog expiries,
       which reach the counter only once it has reported
   * - ``pmr_boot_seq``: the waiting arms of ``hand_ok`` and ``settle_ok``
       in the training states
     - the engines always finish with the steppers settled and the port
       idle, so the sequencer never waits; not proved unreachable
   * - ``pmr_recovery``: a slot handed back at once because a boot started
       between the slot request and the slot
     - ``recal_before_slot`` withholds the grants, so no slot comes; RECHECK
       would have to pass within a few cycles of a slot
   * - ``pmr_tone_mon``: the lost-tone count saturated at 2^17 - 1
     - no test leaves the tone stopped for 131,071 cycles with the
       controller out of reset; ``lost_limit_top`` stops it for
       ``LOST_LIMIT`` 65535 and a little more
   * - ``pmr_recovery``: ``refresh_count`` saturated at 128
     - no refresh sweep is long enough, with the margin of its attempt,
       to reach 256 points
   * - ``pmr_lin_merge``: the guards of ``pick_pi`` and ``pick_slot``
       against indices past the last interpolator and slot
     - no build presents such an index, which may be impossible; not
       proved
   * - ``pmr_sweep_seq``: mode exits not taken in their first cycle
     - the port is idle when a run or slice offers its first exits, so it
       takes them at once; a held grant (``sweep_no_pulse``) delays
       ``trn_gnt`` but not the hand-over to the port

Formal proofs
-------------

Eight proofs, one ``.sby`` file each in ``dv/formal``, cover seven
properties of the block. Seven are unbounded, and the count crossing is
proved only to a bound of 140 steps. Each runs in SymbiYosys on a small
harness, which instantiates the units, models the side of the block that
drives them with free inputs, and states the rules as immediate assertions
over history registers, because the Yosys front end (``read_slang``) takes
no sequences. Rules about the environment are built into the harness rather
than assumed, so a harness can also run in simulation with random inputs.
The one assumption is the clock ratio of the count crossing.

``make formal`` runs every ``.sby`` file, three at a time
(``FORMAL_JOBS``), and then ``make formal-sim``, which runs each harness
that has a testbench in ``dv/formal/sim`` with random stimulus on seeds 1
to 3 and the bound checkers of ``dv/sva`` (see ``tools/README.rst``). Six
harnesses have one: ``status``, ``watchdog``, ``move_mux``, ``window``,
``stepper`` and ``cal_cross``. ``wdog_count`` and ``boot_fine`` have none.
The counter of ``wdog_count`` runs inside the ``watchdog`` harness, and
the assertion of ``boot_fine`` is bound into every top-level test. A proof
passes only when SymbiYosys reports PASS. A failed or undecided proof, an
error and the time-out of 600 s each fail the target.

.. list-table::
   :header-rows: 1
   :widths: 14 46 22 18

   * - proof
     - what it states
     - bound and engine
     - size
   * - ``status``
     - Every bit of STICKY, PARITY_PI, LANE_FAIL, WDOG_STATUS,
       LANE_FALLBACK and PI_FALLBACK is set by its event, cleared by a
       write of 1 and kept set when both meet in one cycle. IRQ_EN takes
       its writes, and ``irq`` equals ``|(STICKY & IRQ_EN)`` in every cycle.
     - unbounded, k-induction (yices) at depth 4
     - full register widths
   * - ``watchdog``
     - Each of watchdogs 0 to 5 and the 13 stepper watchdogs of
       ``pmr_watchdog`` expires exactly one cycle after its stall has lasted
       its budget (0 acting as 1), with the step and restart signals of the
       interface note, and at no other time. ``ev_wdog`` follows the
       expiries.
     - unbounded, ABC ``pdr``
     - budgets 0 to 3
   * - ``wdog_count``
     - The same expiry rule for one ``pmr_wdog_count``, with the count
       left named in a helper assertion so that induction closes.
     - unbounded, k-induction (yices) at depth 6
     - full 24-bit budget
   * - ``move_mux``
     - Every interpolator has one owner, only the owner gets ``mv_ready``,
       the stepper sees the owner's move and abort, and the stepper takes a
       move exactly when one client sees its move taken, also while owners
       change under waiting moves.
     - unbounded, k-induction (yices) at depth 3
     - all 13 interpolators, owner codes 0 to 4
   * - ``window``
     - ``maint_req`` falls only with its grant, ``seq_close`` and
       ``close_ok`` (steppers settled, no strobe pending, port idle), or
       after ``init_done`` fell. It rises at exactly the first edge at which
       a rise is due. An early drop keeps it high as a restore window until
       the grant, and a window ends at the edge after its work is done. No
       command may wait in mission unless the window is granted, and from
       an early drop until ``maint_req`` falls only while ``seq_exit`` is
       high.
     - unbounded, ABC ``pdr``
     - ``WINDOW_INTERVAL`` 0 to 7
   * - ``stepper``
     - On ``pmr_stepper`` with ``pmr_pi_out``, every code change is one
       gray bit to a neighbour code and comes only after the last code had
       its strobe. Strobes last one cycle, follow a change, rise only with
       the window open and come at least ``SETTLE + 1`` cycles apart. The
       code does not change once the stepper has been idle for a cycle,
       which covers the end of an abort and the recovery after ``rst_n``.
     - unbounded, ABC ``pdr``
     - ``SETTLE`` 0 to 7, held from power-on
   * - ``boot_fine``
     - On ``pmr_boot_seq`` with ``pmr_boot_cal`` and ``pmr_boot_train``,
       every input free: in FINE a long tone verdict has come since the
       sweep started, and ``TONE_OK`` then takes the verdict that was
       latched.
     - unbounded, ABC ``pdr``
     - full widths
   * - ``cal_cross``
     - On ``pmr_cal_counter`` and ``pmr_cal_ctrl`` with their
       synchronizers and two free clocks, every count that the controller
       loads comes from the one bundle written after its MEASURE request,
       and that bundle is not written again until the last interpolator is
       loaded. A stream starts at interpolator 0.
     - bounded, ABC ``bmc3`` to 140 steps of the two clocks; not an
       unbounded proof
     - 16 samples per code, clocks within a ratio of two

The count crossing is the one bounded proof. A step of it is one edge of
either clock, so 140 steps reach about 70 ``clk`` cycles from the reset,
which is where the first stream of counts starts on the shortest path (the
handshake guard alone holds the first request for 32 cycles). The same
proof at 160 steps passed in 7.5 minutes. An unbounded run with ABC ``pdr``
had not finished after 20 minutes.

On the shared machine ``make formal`` took 3 to 3.5 minutes with three
jobs. The count crossing took 3 minutes of it, the watchdog proof 15 s and
every other proof 3 s or less, and the harness runs in the simulator took
10 s.

The stepper proof runs on the walk timing in which ``SETTLE`` counts from
strobe to strobe. The design before that change meets the same bound with a
slower walk. A launch one cycle earlier than the design's (``LAUNCH_LEAD``
of 6) breaks it, so the bound is tight.

Each rule is also a concurrent assertion, bound into every top-level test
and run in ``make formal-sim``.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - proof
     - concurrent assertions
   * - ``status``
     - ``pmr_w1c_checker`` (each W1C register), ``pmr_reg_status_checker``
   * - ``watchdog``, ``wdog_count``
     - ``pmr_wdog_checker``, bound to every ``pmr_wdog_count``
   * - ``move_mux``
     - ``pmr_move_mux_checker``, bound to ``pmr_top``
   * - ``window``
     - ``pmr_window_checker``
   * - ``stepper``
     - ``pmr_pi_checker`` and ``pmr_stepper_checker``
       (``a_idle_code_still`` added)
   * - ``cal_cross``
     - ``pmr_cal_cross_checker``, bound to ``pmr_top``, with
       ``pmr_cal_checker`` and ``pmr_cal_counter_checker``
   * - ``boot_fine``
     - ``a_fine_has_long_verdict`` of ``pmr_boot_fine_checker``, bound to
       ``pmr_boot_seq``, for the first of its two rules

Planted faults
~~~~~~~~~~~~~~

A proof that cannot fail proves nothing, so each one was run on a copy of
the tree with a one-line fault. Every fault below made its proof fail with
a counterexample. None of them is kept in the tree.

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - proof
     - fault
     - failed rule
   * - ``status``
     - a clearing write wins over a STICKY event
     - STICKY next value
   * - ``status``
     - a clearing write wins over a PARITY_PI event
     - PARITY_PI next value
   * - ``watchdog``
     - the counter expires at 0 instead of 1, a cycle late
     - expiry at the budget
   * - ``wdog_count``
     - the counter expires at 0 instead of 1, a cycle late
     - expiry at the budget
   * - ``wdog_count``
     - the top bit of the budget is dropped
     - helper assertion, in the induction step (no counterexample within
       the base depth, so the proof ends undecided and fails)
   * - ``move_mux``
     - calibration gets ``mv_ready`` whatever the owner
     - ready to the owner only
   * - ``window``
     - a window closes without ``close_ok``
     - fall with work done
   * - ``window``
     - an early drop lowers ``maint_req``
     - restore window
   * - ``window``
     - the interval comparison is strict
     - rise when due
   * - ``stepper``
     - the output stage steps two codes
     - one gray bit, neighbour code
   * - ``stepper``
     - ``LAUNCH_LEAD`` of 6
     - ``SETTLE + 1`` between strobes
   * - ``stepper``
     - the strobe ignores the window
     - strobe in the window
   * - ``stepper``
     - ``mv_ready`` does not wait for the recovery after ``rst_n``
     - ``SETTLE + 1`` between strobes
   * - ``stepper``
     - an abort ends with a step in flight
     - idle stepper leaves the code
   * - ``cal_cross``
     - a request may rise while the last acknowledge is still high
     - count from the bundle of its request
   * - ``cal_cross``
     - the handshake guard is cut to one cycle
     - count from the bundle of its request
   * - ``boot_fine``
     - CAL is left at the end of the sweep and the build, without waiting
       for the long verdict
     - long verdict in FINE
   * - ``boot_fine``
     - ``long_pass`` back to its old choice, the live ratio verdict in the
       cycle of ``tm_long_done``
     - ``TONE_OK`` takes the latched verdict

``make formal-sim`` fails as well with the faults of the move multiplexer,
the window close, the watchdog, the STICKY write, the strobe window and the
request guard.

Findings
~~~~~~~~

* Owner codes 5 to 7 select the supervisor's move in ``pmr_move_mux`` but
  give it no ``mv_ready``, so the stepper would take the move and the
  supervisor would offer it again. The boot sequencer and the recovery
  unit give only the five owner codes, so the proof leaves the others out,
  and ``a_owner_code`` checks in every test that they never appear.
* A watchdog counter comes out of ``rst_n`` with one cycle left, so a step
  running in the first cycle after the reset would expire after one cycle
  whatever its budget. The engines share ``rst_n`` and start no step in
  that cycle, and the harness holds the steps low there.
* After a window that closed normally, ``pmr_window_ctrl`` raises the next
  request no earlier than the edge after the first edge with ``maint_ack``
  low. After a request that ``init_done`` dropped in the cycle of its grant,
  the rise can come at that first edge. Both meet the window protocol of the
  interface note, and the proof states the rule in this form.

Limits
~~~~~~

* The proofs run at the sizes in the table. Budgets above 3 are proved for
  one counter alone, not with the step and restart wiring of
  ``pmr_watchdog``. Intervals above 7 and ``SETTLE`` above 7 are not proved, nor a change of
  ``SETTLE`` during a walk.
* Each harness resets its units once at the start, except the stepper
  proof, where ``rst_n`` is free. A reset of one domain in the middle of a
  count is left to the reset tests.
* The stepper proof does not show that all three recovery cycles after
  ``rst_n`` are needed. With one, a step cut by the reset still lands
  before ``mv_ready`` rises, and the proof passes. It fails when ``mv_ready``
  does not wait for the recovery at all.
* The window proof covers ``pmr_window_ctrl`` alone, and takes
  ``seq_close``, ``seq_ready`` and ``close_ok`` as free inputs. How long
  the sequencer takes to finish a window is bounded by watchdog 4, which
  the watchdog proof covers.
* The count crossing assumes that neither clock has more than two edges
  between two edges of the other. The tone check rejects tones far from
  the clock.
* ``boot_fine`` covers the boot sequencer alone, with the tone monitor,
  the calibration and the engines played by free inputs.
* The proofs run on the logic as Yosys reads it. Timing, the synchronizer
  flops as real metastable cells and the X behaviour of registers without
  reset are outside them.

Mutants
-------

The mutant table (``dv/mutants/mutants.tsv``) holds one-line faults drawn
by ``dv/mutants/draw.sh`` across the units, about half in control logic.
Each row gives the file, the line, the old and the new text, and the test
that must catch the fault. That test is a unit testbench (``unit:NAME``,
all of its cases) or one top-level test and seed (``top:TEST:SEED``, with
``:quick`` added for the shorter run of that test). ``dv/mutants/run.sh``
applies each row to a copy of the tree under ``build/mutants`` and runs its
test there, so the product is never changed. Lines move as the design
changes, so a row applies to the occurrence of its old text nearest the
recorded line, indentation aside. A row is refused, and the run fails, when
its text is no longer in the file or stands at two lines equally near the
recorded one. ``dv/mutants/run.sh --check`` applies every row to a scratch
copy of its file without building, lists the rows whose line has moved and
fails on a refused row. A row whose line has gone stays in the table as a
``#left`` comment, and a later draw adds a row in its place. Draws only add
rows.

Each row ends with one verdict.

* killed: the test fails, by a check of its own, a bound checker or the
  cycle watchdog of the testbench.
* survived: every check passes. A survivor counts as waived only when the
  table holds a ``#waived`` line for it with the reason it is equivalent,
  and the table may hold two such lines at most.
* not killed for another reason: a build error, a refused row, the
  wall-clock limit (``MUTANT_TIMEOUT``, 600 s) or ``no-baseline``. None of
  these counts as a kill.

Baseline
~~~~~~~~

A row proves nothing when its test already fails on the unmutated design.
Before any row runs, ``run.sh`` copies the unmutated tree to
``build/mutants/base-DIGEST`` and runs every distinct test of the selection
there once. A row whose test fails there is reported as ``no-baseline``.
The digest covers every file a test is built from (``Makefile``, ``rtl/``,
``dv/`` outside ``dv/mutants/``, ``sw/`` and ``tools/``), so the baselines
run again only when one of them changes. Each verdict notes the base copy it
was judged against (``build/mutants/ID/tree``).

Shared builds
~~~~~~~~~~~~~

A top-level row needs the whole testbench built with its changed line. The
base copy builds it once, and each row starts from a copy of its objects.
The simulator writes every generated file anew, so ``dv/mutants/verilate.sh``
gives each file that came out unchanged the time of its copy, and make then
compiles only the files that the changed line reaches. Most rows recompile
one file of the design and link. A row that changes the declarations of the
design (M03, for example) recompiles the whole model.

With two rows at a time on a shared machine (a load of 25 to 36 on 8
cores) a top-level row took 65 to 740 s including its test, and a unit row
12 to 45 s. A build from scratch took about 5 minutes at a load of 20.

CI
~~

``make mutants-ci``, part of ``make ci``, runs every row of the table, as
``make mutants`` does. It prints one line per row and a last line
``K killed, W waived, N not killed of T``, and it fails when N is not 0 or
the table holds more than two waiver lines. The base copy builds with
every core (``MUTANT_BASE_NPROC``). The rows then run one per core (``MUTANT_JOBS``, the core count
by default), each built with two make jobs (``MUTANT_NPROC``).

The whole set has not been timed on an idle machine yet. When the machine
was nearly idle, with two rows at a time at two jobs each, a top-level row
took 21 to 90 s and a unit row 5 to 40 s. No row has been tried yet with the
``:quick`` run of its test.

Draws
~~~~~

The first draw gave 30 rows, and five of them were replaced when the
training engines were restructured. A second draw added M36 to M65 for the
tracker, the split register file and the error supervisor. We take the
share of a unit to be its part of the candidate lines that ``draw.sh``
finds, times the 60 rows of those two draws. That is one row for about 16
candidate lines (959 candidates before the split of the boot sequencer, 980
after it). Four units were below their share, and later draws
(``draw.sh --add N`` with the file named) added rows for them.

.. list-table::
   :header-rows: 1

   * - unit
     - candidate lines
     - share
     - rows before
     - rows added
   * - ``pmr_recovery``
     - 106
     - 7
     - 4
     - M66, M67, M68
   * - ``pmr_track_lane``
     - 112
     - 7
     - 4
     - M69, M70, M71
   * - ``pmr_track_seq``
     - 74
     - 5
     - 4
     - M72
   * - ``pmr_boot_seq`` after its split
     - 81
     - 5
     - 4
     - M75

The other units named for this check hold their share or more
(``pmr_boot_cal``, ``pmr_boot_train``, ``pmr_wdog_count``,
``pmr_window_ctrl``, ``pmr_drift_tracker``, ``pmr_track_fetch``,
``pmr_reg_config`` and ``pmr_reg_status``). ``pmr_watchdog`` (1 candidate
line), ``pmr_track_moves`` (6) and ``pmr_track_ram`` (1) have a share below
one half and no row. The lines of M62 and M71 went away with later designs,
so M73 and M74 were drawn for their files, ``pmr_wdog_count`` and
``pmr_track_lane``. The line of M74 later moved with the probe logic into
``pmr_track_probe``, where the table now names it. M39 and M56 went away with the
change to FINE (section Equivalent rows). ``pmr_boot_cal`` keeps its share
of one row, while ``pmr_boot_seq`` is left with four rows for 77 candidate
lines, one below its share, until a later draw adds one.

M76 to M95 were not drawn. They came with the design changes that added
their conditions to the error supervisor (M76 to M79 and M83), the window
controller (M80), the step sequencer of the tracker (M81, M82 and M84 to
M88) and the mode close in FINISH. The rows of the mode close are the reset
values of the two mode flags of the command port (M89, M90), the empty
register that a close exit needs (M91), the order of the exits (M92), the
mode condition of FINISH (M93), the drop of ``bs_mission`` in START (M94)
and the state decode of ``tp_close`` (M95). The withdraw term of the close
load has no row, because no test could kill it. With ``init_done`` low,
``tp_withdraw`` is raised only while a maintenance request is up. FINISH is
reached only through START, which in mission waits for ``mission_idle``,
and no request can rise while ``init_done`` is low. The bound checker of
the command port asserts that ``tp_withdraw`` is low while ``tp_close`` is
high. M36, M57, M59 and M67 left the table when their lines changed.

M96 was not drawn either. It lets TONE request its short window on
``hand_ok`` or ``quiet`` where the design needs both, and differs from the
design in two cases only. After an expiry
of watchdog 1 with a retry left, the mutant requests the retry three
cycles after the expiry instead of 512. The late report of the cut window
then arrives while the retry runs and is taken as its verdict, so STATUS
leaves TONE about 20 cycles after the expiry, and a cut count outside the
band raises ``TONE_BAND`` and leaves every table invalid.
``tone_retry_wait`` kills it by the time at which TONE ends and by the
outcome of the boot, and ``boot_tone_cut_scan`` by the time, on the
budgets nearest the edge of the verdict by the outcome too. After
a reset the mutant can also request the first short window before the
interpolators have settled, when ``CTRL.BOOT`` is taken within
``SETTLE`` + 4 edges of the end of the reset. The interface note gives no
time from ``CTRL.BOOT`` to that request, and the tone side starts no
window before edge 34 after the reset, so with ``SETTLE`` at its reset
value no port or register differs. Only the ownership assertions of the
boot sequencer and the error supervisor fire then (``a_owner_change_idle``
and ``a_owner_change_settled``). ``boot_first_cycle`` and
``boot_after_short_reset`` write ``CTRL.BOOT`` at edge 4 after the reset,
and seed 1 of each (``boot_after_short_reset`` in its quick form) failed on
M96 by these assertions. This case is argued from the RTL and was traced
once with a temporary probe. The mutant does not reach RECHECK, whose
operand of the line it leaves as it is, so ``tone_cut_scan`` does not kill
it. Since ``quiet`` also holds the first window after a reset, the mutant
requests that window without waiting for the tone's activity edges and
the idle tone monitor too, and so can take the report of a window that
the reset cut. That is argued from the RTL and was not run.

M97 to M105 were not drawn either. They came with the wait of the tone
check after an abort or a reset, and each breaks one of its terms:

* M97 keeps the count of activity edges at an abort, so a retry after a
  tone that paused with a short request in the tone side's synchronizer
  takes the one-cycle gate the tone side opens as it resumes.
  ``tone_pause_retry`` kills it.
* M98 drops the idle tone monitor from ``quiet``, so after a short
  ``rst_n`` pulse with ``QMAX_SHORT`` 511 the new boot requests its window
  while the check of the cut window still runs and takes its count of 1.
  ``boot_reset_qmax`` kills it.
* M99, M103 and M104 each drop one term of ``tm_short_idle`` (the check
  of a short count, the count waiting for the checker, the gate falling).
  ``unit:tone_mon`` kills all three, since its idle case checks the level
  cycle by cycle. No top-level test found M103: the count waits for the
  checker only behind a long check or for one cycle.
* M105 lets ``tm_tick`` mark only the rising edges of the activity toggle,
  and ``unit:tone_mon`` kills it.
* M100 compares the lost-tone count without its top bit, so at
  ``LOST_LIMIT`` 65535 a stopped tone is never lost and the wait holds TONE
  for ever. ``lost_limit_top`` kills it.
* M101 lets a LONG command that finds the gate low start its window at
  once. ``long_window_merge`` kills it by a long count four cycles off the
  ideal. The merged count of two windows that the four low cycles prevent
  shows only in the run before the mend (commit a355da0).
* M102 lets RECHECK refuse on a lost tone only once it has requested its
  window. ``recheck_lost_wait`` kills it. With the tone stopped in the wait
  RECHECK leaves only once the retry has been requested, and with the short
  gate left high the wait never ends.

Results
~~~~~~~

The table holds 105 rows: 92 live rows and 13 ``#left`` rows. ``make
mutants-ci`` in the run of ``.ci/run`` on a clean clone of commit b984342
gave 91 killed, 1 waived and 0 not killed of 92. M52 is the waived row
(section Equivalent rows). The table below gives the verdict of every live
row.

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - rows
     - test
     - verdict
   * - M03, M17, M29
     - ``top:apb_after_reset:1``
     - killed
   * - M95
     - ``top:boot_exit_first:1``
     - killed
   * - M93
     - ``top:boot_exit_wdog5:1``
     - killed
   * - M04, M18, M21, M25, M33, M34
     - ``top:boot_train_full:1``
     - killed
   * - M61
     - ``top:cal_retry_attempt:1``
     - killed
   * - M51
     - ``top:drift_target:1``
     - killed
   * - M58, M72
     - ``top:maint_ack_drop:1``
     - killed
   * - M05, M06, M09, M15, M23, M28
     - ``top:random_init_boot:1``
     - killed
   * - M94
     - ``top:recal_lost_before_sweep:1``
     - killed
   * - M46
     - ``top:regs_cfg_in_boot:1``
     - killed
   * - M73
     - ``top:regs_irq_wdog:1``
     - killed
   * - M87
     - ``top:abort_exit_wdog:1``
     - killed
   * - M75
     - ``top:regs_reset:1``
     - killed
   * - M26
     - ``top:rst_in_cal:1``
     - killed
   * - M07
     - ``top:tone_count_wrap:1``
     - killed
   * - M01
     - ``top:tone_fast_restart:1``
     - killed
   * - M08, M19, M24
     - ``top:tone_sweep:1``
     - killed
   * - M43, M44, M53
     - ``top:trk_fields_windows:1``
     - killed
   * - M78
     - ``top:wdog_maint_ack:1``
     - killed
   * - M48
     - ``top:wdog_tone:1``
     - killed
   * - M96
     - ``top:tone_retry_wait:1``
     - killed
   * - M97
     - ``top:tone_pause_retry:1``
     - killed
   * - M98
     - ``top:boot_reset_qmax:1``
     - killed
   * - M100
     - ``top:lost_limit_top:1``
     - killed
   * - M101
     - ``top:long_window_merge:1``
     - killed
   * - M102
     - ``top:recheck_lost_wait:1``
     - killed
   * - M45, M47, M60
     - ``top:window_requests_status:1``
     - killed
   * - M10, M22, M31, M32, M35
     - ``unit:builder``
     - killed
   * - M89, M90, M91, M92
     - ``unit:engines``
     - killed
   * - M38, M54, M66, M68, M76, M77, M79, M83
     - ``unit:recovery``
     - killed
   * - M37, M49, M50, M63, M64
     - ``unit:regs``
     - killed
   * - M02, M12, M13, M16
     - ``unit:stepper``
     - killed
   * - M99, M103, M104, M105
     - ``unit:tone_mon``
     - killed
   * - M40, M41, M42, M55, M65, M69, M70, M74, M80, M81, M82, M84, M85,
       M86, M88
     - ``unit:tracker``
     - killed
   * - M52
     - ``unit:tracker``
     - survived, waived

Rows are applied at the occurrence of their old text nearest the line they
name, and ``dv/mutants/run.sh --check`` applies every row to a scratch copy
of its file without building, so a row whose line has moved is found and
its line number updated. Seven rows moved with the mode close (M04, M21
and M25 in the command port, M05, M09, M61 and M75 in the boot sequencer)
and name their new lines, and every live row resolves to the line it
names.

Equivalent rows
~~~~~~~~~~~~~~~

M52 is the one row equivalent to the design. It widens a zero fill that
the assignment cuts back to the width of ``nb_wr_step``, and
``make mutant-eq ID=M52`` proves it equivalent from the reset. It is
waived, and the table has no ``#survivor`` line.

M39 and M56 were equivalent as well, in every run we could reason out or
set up. M39 inverted the watchdog 1 branch that FINE took while the long
verdict was missing, and M56 swapped the two sources of the verdict that
FINE read. Both differed from the design only when FINE was entered before
the long verdict, which no run does, because the long window closes at
least 127 code steps of the sweep before the last count ends. M56 was
waived, and M39 was kept as a known survivor because a third waiver is not
allowed.

We removed that logic rather than keep the survivor. CAL now leaves only
when the long verdict has been latched as well (interface note, section
Boot), and FINE acts on the latched verdict in its first cycle with no
watchdog of its own. The lines of both rows are gone, so the rows are
marked ``#left`` and their ``#waived`` and ``#survivor`` lines were
removed. The rule no longer rests on the timing of the sweep. The proof
``boot_fine`` states it on ``pmr_boot_seq`` with its submodules and every
input free (section Formal proofs).

Tests written for the rows
~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests were written from the interface note for rows whose earlier
test failed on the unmutated design or let the row survive. They run in
``make test`` from ``dv/tests/mutant_kill.list``.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - test
     - checks
   * - ``window_requests_status``
     - rises of ``maint_req`` exactly one ``WINDOW_INTERVAL`` apart where
       the window before has ended and its preparation has had 420 cycles,
       the last window after ``TRACK_EN`` is cleared in an open one, and
       ``TRK_STATUS`` against the windows seen at the ports
   * - ``trk_fields_windows``
     - the commands of 24 windows under six settings of ``SPAN``,
       ``TRK_READS`` and ``EDGE_SET``, each written while a window is open
       so that the next preparation samples it, and ``TRK_EDGE`` over the
       first four windows: an edge never probed shows its armed value,
       centered on the working index with the trained eye width, and an
       edge not probed in a window keeps its estimate while it has one valid
       history slot
   * - ``cal_retry_attempt``
     - a tone that stops in the sweep past the calibration budget and short
       of ``LOST_LIMIT``: the retry shows as attempt 1 with ``RECOV_STATE``
       RETRY, and the boot ends with ``RETRY``, watchdog 0 alone and no
       fallback
   * - ``long_check_short_sweep``
     - a boot at SETTLE 0, 16 samples, ``QMAX`` 511 and a tone near
       611 MHz, checked against the calibration reference, with no retry
       and no fallback. The calibration probe now takes the codes of a
       count when its acknowledge rises, where the count ends. It took them
       when the builder accepted the result, which at SETTLE 0 can come
       after the next step
