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
     - Windows are cut to a center check and one or two edges, in a fixed
       rotation, and the design note derives their length.
     - ``window_budget``, ``track_window_budget``; the 300-cycle limit of
       the third review is missed, a known issue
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
     - One read per point counted by bits and accumulated over windows,
       read and write transfers kept apart, a rotation through the edges,
       probe entries fetched ahead, and a walk of one code every
       ``SETTLE`` + 2 cycles.
     - ``window_budget``; the limit is still missed, a known issue with
       its figure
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
