Verification
============

The block is verified in a C++ testbench on Verilator. The testbench hosts
behavioral models of the interpolators, the phase detectors, the DRAM and
the memory controller, and a transaction-level reference model of every
calibration and training decision. The reference model and the top-level
tests were written from the interface note alone. Where the design and the
model disagree, the interface note decides which one is fixed. The stepper
and the table builder are the hardest units, so each has a testbench of its
own as well.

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

Unit testbenches
----------------

``unit:stepper`` checks power-on, raw walks (wrap, the half-turn tie, a move
to the current code), linear moves with random grant delays and parity
errors, working and last-good codes, settle values, the window closing in a
walk, ``rst_n`` at every offset of an update, ``por_n`` in a walk and a random
soak, and that its own checks catch a forced bad step.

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
full run killed 28 of 30. The two survivors are waived in the table with
their reasons: one is equivalent at the ports, and the other removes a
margin that only a tone faster than ``clk`` can need, which no test at a
fixed seed hits reliably.
