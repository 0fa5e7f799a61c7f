Design review
=============

The plan was reviewed twice by readers who had no part in it and got only
the requirements and the plan. Each finding below is a case that broke the
plan, the fix now in the design, and the test or run that covers it. Tests
named ``unit:`` run in a unit testbench, the others in the top-level
testbench (``make test``). A finding whose part is not built yet says so,
and its rule is kept in the design note so that the part is built to it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - failing case
     - severity
     - fix
     - covered by
   * - Write-leveling edge at index 126 with a confirm run of 4: a linear
       scan sees only two ones after the change, so edges from 125 to 0
       are never found.
     - high
     - The edge search is circular over a full-circle sweep.
     - ``wl_edge_wrap`` (edges at 125, 126, 127, 0 and 1)
   * - A 0.3-step backward step from code 127 to code 0 makes a
       modulo-period unwrap read the step from 126 to 127 as almost a full
       period backwards, and the table is thrown away.
     - high
     - Phases are unwrapped step by step from code 0 with signed 16-bit
       differences.
     - ``backstep_wrap``; ``unit:builder`` (wrap-back curves)
   * - The next point's move starts before the last bursts of a point
       return, so they are sampled at one phase and scored at another.
     - medium
     - A point ends only when every read has retired and every write burst
       has left.
     - bound checker ``pmr_top_train_checker`` and the controller model's
       in-flight check, on every training test; long latencies in
       ``gnt_stall`` and ``bursts``
   * - Edges and center in index units add table error at both edges and
       at the center, about 1.9 steps against a target of one.
     - high
     - Every entry stores its residue, and the eye center and the tracked
       edges are computed in measured phase.
     - center formula checked in ``boot_train_full`` and ``eye_wrap``;
       ``drift_target``, ``drift_repeated_codes``, ``unit:tracker``
   * - ``init_done`` raised as the last walk starts lets its strobes land
       with no window open.
     - medium
     - ``init_done`` rises only when every stepper is settled and the
       command port is idle.
     - window check of the interpolator monitor on every top-level test;
       ``pmr_pi_checker``; ``pmr_boot_seq_checker``
   * - An asynchronous ``rst_n`` on an update lets the output stage take a
       partial code, or a code with no strobe.
     - high
     - One-bit step request and a direction register with no reset, both
       taken through the output stage's own synchronizer.
     - ``unit:stepper`` (``reset_offsets``); ``reset_walk_cut``
   * - A parity error on the lookup for a return or the final move leaves
       the lane on a probe point.
     - high
     - Working and last-good codes are held as raw codes, so returns and
       fallbacks need no lookup, and a parity error fails the step.
     - ``parity_start`` (parity error on a start-code lookup);
       ``unit:stepper`` (``work_good``); ``fault_parity`` (a tracking
       lookup, a retrain lookup and a fallback walk over corrupt entries).
       The retry of a tracking step failed by parity is a known issue.
   * - One lost or extra ``smp_valid`` shifts the pairing of every later
       burst.
     - high
     - Arrival windows per read, stray bursts dropped as protocol errors,
       expired reads retired as fails.
     - ``bursts``
   * - ``maint_ack`` dropped early lets a strobe out after the window has
       closed.
     - medium
     - A strobe rises only if the window was open in the cycle before, and
       a withheld strobe waits for the next window. The block then asks for
       a restore window that only returns every probe to its working code.
     - ``unit:stepper`` (``window``); ``pmr_pi_checker``;
       ``maint_ack_drop``; ``track_drop``; ``pmr_track_checker``
   * - A 0.8-step backward step at a quadrant boundary fails a half-step
       tolerance and leaves the interpolator unlinearized.
     - high
     - The monotonic tolerance (two steps) applies to backward raw steps;
       the three-step limit applies between table entries.
     - ``unit:builder`` (quadrant curves); ``lin_target``
   * - A strictly monotonic 128-entry table over 128 codes keeps the raw
       INL, so the linearization target cannot be met on most models.
     - high
     - None exists within a 7-bit raw code. The target stands, and every
       model's floor is reported beside its INL.
     - ``lin_target``; the misses are a known issue
   * - Exact ratios near 54/13, 129/31 and 187/45 bias the measured phase,
       and a single distance limit either rejects good tones or passes bad
       ones.
     - medium
     - The q times distance rule, checked again on the count over the
       whole sweep before any table is marked valid.
     - ``tone_ratio_exact``, ``tone_ratio_near``, ``tone_sweep``
   * - With tracking suspended during a retrain, a fault on another lane is
       found many windows late.
     - medium
     - Every window runs the center check of every lane, and the error
       supervisor watches every lane that is not faulty or in retrain.
     - ``fault_second_lane`` (the second fault is flagged within two
       windows); ``unit:recovery``
   * - A lost tone that froze all codes would let drift break the one-step
       bound.
     - low
     - A lost tone only blocks recalibration. No code moves and tracking
       goes on.
     - ``fault_tone_lost``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - failing case
     - severity
     - fix
     - covered by
   * - Two neighbouring indices hold the same raw code. The tracker compares
       the center only with the next index, whose phase is the same, so it
       never moves past the repeated code and drift goes unfollowed.
     - high
     - The tracker compares the center with the next index of a different
       raw code and still moves by one index a window.
     - ``drift_repeated_codes``; ``unit:tracker``
   * - Pattern writes carry no address, so a controller may map them onto
       application data, which mission windows would then overwrite.
     - high
     - The interface note requires the controller to map pattern writes
       and reads to a reserved location.
     - the DRAM model's application region is checked unchanged in every
       training test and after every window of every mission test
   * - An ``rst_n`` that asserts as the step request falls reaches the code
       flop but not the pending flop, so the bus changes with no strobe and
       the next update skips a code.
     - high
     - The step request, ``init_done`` and ``maint_req`` pass the output
       stage's own synchronizers, and the code change and the pending flag
       both follow the one synchronized request.
     - ``unit:stepper`` (``reset_offsets``); ``pmr_pi_checker``. Simulation
       does not model metastability, so the test shows only that both
       outcomes are clean.
   * - A tracking window at reset settings takes longer than the
       1,000-cycle interval.
     - high
     - Windows probe one edge each in a fixed rotation, and the design
       note derives their length.
     - ``window_budget`` (longest 296, 299 and 298 cycles on seeds 1 to
       3) and ``track_window_budget`` (290), every window rising one
       interval after the one before
   * - Skipping raw codes that run backwards discards the codes nearest the
       grid (codes 30 to 34 at 30.0, 32.9, 31.0, 32.0 and 33.0 steps).
     - medium
     - Each index takes the nearest raw code of all, including those that
       run backwards, through a window of eight pending grid points.
     - ``unit:builder`` (the directed case above); ``lin_target``
   * - A tone at s = 557/67 passes a check limited to order 64, and an
       exact order-64 ratio passes because one count changes the tested
       value by more than the limit.
     - high
     - The long check tests orders up to 256, and the limit at each order
       is widened by the change that one count makes there.
     - ``tone_ratio_exact`` (orders 13, 31, 45, 64 and 67)

Third review, mission part
--------------------------

One reader worked the mission cases through the revised plan before the
tracker and the error supervisor were built.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - failing case
     - severity
     - fix
     - covered by
   * - Left edges only, a 40-step eye, five points per edge and 8 reads
       per point take about 410 cycles against a 300-cycle window.
     - high
     - Counts by bits accumulated over windows, one edge a window, two
       points of four reads in flight together, write probes to probe
       words read back at home, probe entries fetched ahead, and a walk
       of one code every three cycles.
     - ``window_budget``, ``track_window_budget``, ``window_length``; not
       met, see the design note, section Window length
   * - A 40-step eye centered at index 4 has its edges near 57,344 and
       12,288 units, and their mean lies on the far side of the circle.
     - high
     - All tracker phase arithmetic is modulo 2^16 and relative to the
       working code's phase.
     - ``drift_wrap``; ``unit:tracker``
   * - A retrain cannot fit one window, suspending the other lanes lets
       them drift, and a fallen-back lane is retrained for ever.
     - high
     - Retrains run in slices of eight points in window slots, the other
       lanes track on, and a fallen-back lane is latched out of automatic
       retrains.
     - ``fault_permanent``, ``fault_isolation``, ``fault_second_lane``
   * - Half a raw gap, near-binary pass fractions and a long accumulation
       add up to more than a step.
     - high
     - The design note adds up the budget, the DRAM model has jittered
       edges, and the test computes each model's half-gap floor.
     - ``drift_target``, ``drift_target_ideal``, ``track_loop``
   * - ``rst_n`` or an early drop of ``maint_ack`` in the read-eye part of
       a retrain leaves the DRAM in MPR mode.
     - medium
     - Every training run, restore window and retrain slice begins with
       MPR_EXIT and WL_EXIT, and the DRAM model fails any application
       command in MPR or leveling mode.
     - ``fault_resets``, ``maint_ack_drop``, ``unit:engines``

Review of the settle time and walk rate
---------------------------------------

One reader checked the change that counts ``SETTLE`` from strobe to strobe
against the interface and design notes, with a cycle model of the output
stage and the launch rules.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - failing case
     - severity
     - fix
     - covered by
   * - ``SETTLE`` 255, ``WDOG6`` at its reset value of 16,384 and a move of
       64 codes: ``mv_done`` comes 16,391 cycles after acceptance, and a
       linear move adds its lookup, so a healthy move is cut by the
       watchdog.
     - medium
     - The budget rule of the interface note covers a lookup and the walk.
       The reset value of ``WDOG6`` is 0x004200, which covers ``SETTLE`` 255
       with a lookup of up to 500 cycles. The design note gives the walk
       time of a raw move and adds the lookup for a linear one.
     - ``regs_wdog_longest_move`` (13 linear moves of 64 codes at once at
       ``SETTLE`` 255); ``unit:stepper`` (``pace``)
   * - ``SETTLE`` 0 lets a move end, and the block sample, 12.5 ns after a
       strobe, inside the 20 ns settle time.
     - medium
     - No change to the register. The minimum depends on the ``clk``
       period, which the block does not know, and a fixed floor of 2 would
       still be too low above 100 MHz. The register row and the interface
       note state the minimum and that smaller values do not meet the
       settle time, and the walk-rate table marks 0 and 1 as below it.
     - ``pi_settle_model`` (reset value); the rule for other values is
       software's and not tested
   * - Figures of the design note at reset settings (Pause and resume,
       Window length) still assume one code every six cycles.
     - medium
     - The walk figures are recomputed at three cycles a code and the
       window lengths are measured again. The slice-budget table is marked
       as run at six cycles a code and has not been run again.
     - ``track_window_budget``, ``window_budget``
   * - ``SETTLE`` 3 and a move of one code: read literally, the at-landing
       rule launches a second step and overshoots the target.
     - low
     - The rule states one or more codes to go after the change, as the
       stepper already did.
     - ``unit:stepper`` (``pace``: walks of 1 and 2 codes at ``SETTLE`` 3
       end on their target, timed to the cycle)

Review of the maintenance window
--------------------------------

One reader worked the redesign of the tracking window through its
interface and design notes, before its RTL.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - failing case
     - severity
     - fix
     - covered by
   * - Read-back point by point costs two latencies, the probe base can
       sit one index outward, and a step-1 move adds a walk: a window
       with all three reaches 314 to 324 cycles.
     - high
     - Read-backs go out back to back, both interpolators return in one
       step, and write windows skip the read DQS return. The longest case
       is derived with the outward base and a move (302 cycles).
     - ``window_budget``, ``track_window_budget``, ``window_length``; not
       met, see the design note, section Window length
   * - Two indices on one raw code 1.2 steps behind the grid: with
       ``SPAN`` 1 both points fail for ever, the probe base never moves
       and the read DQS falls 17 steps behind in 800 windows with no
       failed center check.
     - high
     - A failing innermost point holds the window estimate past the grid
       point of its index (one step on a read edge, two on a write edge),
       and a passing outermost point as far inside its own.
     - ``unit:tracker`` (the hold against its model); a closed-loop case
       with this table is not written yet
   * - A parity error in a probe entry of the read left edge is found
       four windows later (eight for a write edge), and its retries
       probe other edges, pass, and never reach a fallback.
     - high
     - Not fixed. Table parity errors are outside the faults of the
       requirements. Looking up the skipped edges' inner entries in every
       preparation, and retrying on the failed edge, are the planned fix.
     - none; listed in the README
   * - A still eye half-way between two indices moves 110 to 120 times in
       800 windows at reset, and ``PERSIST`` 4 counts one write estimate
       four times.
     - high
     - An interpolator is decided only after a new probe of its edges.
       The still-eye target and the drift target spend the same noise, so
       the design note gives the trade table for the customer, and reset
       settings keep the drift target.
     - ``still_eyes``, ``make track-loop``; not met at reset, listed in the
       README
   * - The drift budget sums to 1.06 step after the two write windows,
       when each read edge holds one probe.
     - medium
     - The write windows are four windows apart (3 and 7), so every
       history of four holds three read probes and the sum is 0.99.
     - ``drift_target_ideal``, ``drift_target``
   * - ``PERSIST`` lowered from 8 to 2 with a count of 5: a rule of
       "count equals K" never moves again.
     - medium
     - A move is made when the count is K or more.
     - ``unit:tracker`` (random ``PERSIST`` between windows)
   * - A retry window at ``RETRY_CFG.SPAN`` 4 takes about 610 cycles, and
       with a slot 1,225.
     - medium
     - The interface note states that the 300-cycle requirement holds for
       windows at ``TRK_CFG.SPAN`` and gives the retry figure. No change
       of the retry span.
     - none; listed in the README
   * - A window dropped after its preparation counts the same estimate
       twice toward ``PERSIST``.
     - low
     - Counting only after a new slot covers it. A move that is dropped or
       fails its center check is not counted again, by the rule of the
       interface note.
     - ``unit:tracker``
   * - The preparation at ``SPAN`` 4 and ``ACC`` 8 takes about 350 cycles,
       not 290.
     - low
     - Figure corrected, within the 420 of the interface note.
     - ``window_budget`` (rises held 0 cycles)
   * - The spec commit changed the register table but not the reset
       constants.
     - low
     - The constants changed with the RTL of the schedule.
     - register reset tests (``regs.list``)
   * - With a retrain slot, the last slice of an eye can take about 805
       cycles and hold the next rise by about 380 cycles.
     - medium
     - Belongs to the retrain slices. The tracker part keeps the slot
       interface and leaves about 430 cycles of each interval to a slot.
     - fault list
   * - After a retrain about half the lanes report a failed center check,
       because the read DQS sits on a refresh point.
     - medium
     - Belongs to the retrain slices, which the error supervisor handles.
     - fault list

Review of the retrain slices and refreshes
------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - failing case
     - severity
     - fix
     - covered by
   * - Write DQ of a retrained lane is trained on the eye of some 26
       windows before the end of the retrain, 1.3 steps of drift.
     - high
     - A write refresh runs after the write eye, ahead of the read
       refresh, so both interpolators are trained on narrow sweeps near
       the end of the retrain.
     - ``fault_parity`` (both interpolators within 0.25 step at
       ``RETRAIN_OK`` in the merged runs); ``unit:recovery``
       (``detect_retrain``, ``refresh_fallback``)
   * - A retrain whose write eye is retried or cut by dropped windows ends
       130 windows after its read eye. The eye then reaches past the first
       refresh point, and the refresh passes on a truncated eye 1.25 steps
       off. A widened retry of the refresh would bring back a stale full
       sweep.
     - high
     - A refresh whose eye holds its first or last point fails. Its
       retries stay narrow around the same edges with the margin doubled
       each time (8, 16, 32, 64), and attempt 0 has a margin of eight, not
       four.
     - ``unit:recovery`` (``refresh_unbracketed``); ``unit:engines``
       (``eye_narrow``, narrow runs widened at random); ``recov_rules``
   * - Between slots the swept interpolator rests on a sweep point, so a
       healthy lane queued by ``CTRL.RETRAIN`` corrupts its application
       reads and writes until the retrain ends.
     - high
     - Not fixed in the design, because parking the lane costs two walks a
       slot and brings the long slots back. The interface note now states
       that the lane carries no application traffic during its retrain and
       that software must keep data off the byte lane of a retrain it asks
       for. A faulty lane carries corrupt data anyway.
     - none; the rule is in the interface note, section Errors and
       recovery, Retrain in mission
   * - The refresh pauses with read DQS outside the eye, its center check
       fails, and a single late burst after ``RETRAIN_OK`` makes the lane
       faulty again at once.
     - medium
     - A passing retrain starts the row of its lane again.
     - ``unit:recovery`` (``row_after_retrain``); ``fault_stuck_bit``,
       ``fault_second_lane``
   * - The last slice of a run measures up to the bound, then searches 128
       points and walks to the center, about 805 cycles, and the next rise
       comes about 380 cycles late.
     - medium
     - Not fixed. The overrun is measured (4 to 7 windows of 219 to 263
       with a slot above 600 cycles, about three a retrain) and the design
       note, section Training path, Retrain cost and drift, states it.
       Moving the search and the final walk into a slot of their own is
       the fix.
     - ``fault_isolation``, ``fault_parity``
   * - The slot bound is 300 cycles plus one point and the closing
       MPR_EXIT, about 345, not 300.
     - low
     - The interface note states the bound that way.
     - ``fault_isolation`` (windows with a slot, 90 % below 574 cycles
       in the merged runs)
   * - The design note quoted walk figures of the old stepper.
     - low
     - The note refers to the walk rate of section Code stepper instead
       of quoting a figure.
     - none needed

Review of the mode exit after a slot
------------------------------------

A read-eye slice aborted by a watchdog after its MPR_ENTER sent no closing
MPR_EXIT, and the window then closed with the rank in MPR mode. The change
lets the tracker send the exit after the slot. One reader worked it
through with the requirements and the changed plan alone. The first row is
the fault that led to the change.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - failing case
     - severity
     - fix
     - covered by
   * - A read-eye slice in mission is aborted by watchdog 3, 5 or 6 after
       its MPR_ENTER was taken. The supervisor walks the lane back and
       hands the slot back, and ``maint_req`` falls with the DRAM in MPR
       mode, so the reads of the controller return the MPR pattern and its
       writes miss the array.
     - high
     - The tracker sends MPR_EXIT (and WL_EXIT for an open leveling mode)
       after the slot and closes the window once the exit is taken.
     - ``abort_exit_wdog``, ``abort_exit_grant``; cover point
       ``c_slot_exit``
   * - The exit waits past watchdog 5. The expiry is charged to the
       tracker, which owns the port again, and by the rule of the tracking
       step it fails every lane tracked in the window, although their
       steps had passed.
     - medium
     - Not changed. The tracker ignores the abort in the exit step, sends
       the exit once granted and closes the window normally, as it does
       for the exits of a restore window. The tracking steps fail as after
       any tracker abort before a window is judged, and the README lists
       it as a weakness.
     - ``abort_exit_grant``
   * - An early drop withdraws the waiting exit, the port goes idle with
       MPR mode still open, and an exit step that ends on an idle port
       would close the window in MPR mode.
     - low
     - The exit step ends only once the exit has been taken. A drop takes
       the sequence to the restore window, which sends the exit.
     - ``abort_exit_drop``
   * - A boot with the write eye disabled whose read eye's last attempt is
       aborted after MPR_ENTER raises ``init_done`` in MPR mode. So does a
       leveling run aborted in its last attempt with both eyes disabled, and
       a recalibration with no training enabled that passes RECHECK during
       a read-eye slice.
     - high
     - Fixed by the mode close before ``init_done`` (next section).
     - see the next section

Review of the mode close before init_done
-----------------------------------------

A boot or recalibration could raise ``init_done`` with the DRAM in MPR or
leveling mode after a run of that mode was aborted, cut by the fall of
``init_done`` or cut by ``rst_n``. The change lets FINISH send the exit of
every mode that may be open, from the port's mode flags, which now also
count as open after a reset. One reader worked it through with the
requirements and the changed plan alone. The first row is the fault that
led to the change.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - failing case
     - severity
     - fix
     - covered by
   * - The read eye is aborted by watchdog 3 after its MPR_ENTER in every
       attempt, with the write eye disabled, and FINISH raises
       ``init_done`` in MPR mode. So does leveling aborted in every
       attempt with both eyes disabled (leveling mode), a boot with no
       training after ``rst_n`` cut a read eye, and a recalibration with
       no training that passes RECHECK during a read-eye slice.
     - high
     - FINISH sends MPR_EXIT and then WL_EXIT for the modes that may be
       open and raises ``init_done`` once both are closed. The flags count
       both modes as open after a reset.
     - ``boot_exit_rdeye``, ``boot_exit_wl_rdeye``, ``boot_exit_wl``,
       ``boot_exit_reset``, ``recal_exit_slice``; cover point
       ``c_finish_exit``
   * - The close waits for the owner's abort level and the withdrawal to
       be low. After an aborted run the owner can still hold its abort in
       FINISH, the close never loads, the port stays idle so watchdog 5
       does not count, and the boot stops in FINISH with nothing reported.
     - medium
     - The close ignores the owner's abort and offer. The withdrawal
       cannot be high in FINISH, because the window has ended before the
       sweep, and a bound checker asserts it. The only wait left is the
       grant, which watchdog 5 reports.
     - ``boot_exit_rdeye``, ``boot_exit_wdog5``; bound checker of the
       command port
   * - A close that reloads the command register in the cycle of a grant
       still sees the flag of the exit being granted and sends that exit
       twice.
     - low
     - The close loads only when the register is empty in the current
       cycle, after the grant has cleared the flag. A bound checker
       asserts that no exit is loaded for a closed mode.
     - ``unit:engines``; bound checker of the command port
   * - A boot with no training enabled after a reset sent no command
       before and now sends two exits, which need grants.
     - low
     - Stated in the interface note, section Boot. Tests that assumed an
       empty command stream follow the note.
     - ``boot_exit_first``
   * - MPR mode stays open through the whole calibration of a
       recalibration that cut a read-eye slice, and the DRAM cannot be
       refreshed in MPR mode.
     - low
     - Not changed. The calibration sweep moves the CK/CA interpolator,
       so the controller cannot command the DRAM during CAL in any case.
     - none
   * - After ``rst_n`` cut a leveling run, FINISH sends MPR_EXIT to a DRAM
       in leveling mode before WL_EXIT.
     - low
     - Not changed. Every training run opens with the same two exits in
       the same order.
     - ``boot_exit_reset`` 3
