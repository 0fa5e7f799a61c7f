Design
======

Pamiers-PHY trains and tracks the 13 phase interpolators of a x32 DDR3L PHY.
It runs on the controller clock ``clk`` and on a free-running calibration
tone ``tone_clk`` that is asynchronous to it. The analog interpolators, the
samplers, the phase detectors, the DRAM and the memory controller are
outside the block. What is seen at the ports and registers is specified in
the interface note. This note describes the units and the contracts between
them, which the unit testbenches check.

All training works in linear phase index. Only the calibration sweep works
in raw codes. The table converts an index to a raw code and the stepper
walks the raw code there.

Clock and reset domains
-----------------------

.. list-table::
   :header-rows: 1

   * - domain
     - clock
     - reset
     - contents
   * - controller
     - ``clk``
     - ``rst_n`` and ``por_n``
     - engines, APB registers, table, steppers
   * - output stage
     - ``clk``
     - ``por_n``
     - code, pending and strobe registers of each interpolator
   * - tone
     - ``tone_clk``
     - ``tone_rst_n`` and ``por_n``
     - code-density counters, frequency windows, activity divider

Each reset is synchronized in ``pmr_reset_sync`` (asynchronous assert,
synchronous release over two flops). The controller reset is the AND of
``rst_n`` and ``por_n`` before its synchronizer, and so is the tone reset
with ``tone_rst_n``.

The output stage sits outside the ``rst_n`` domain so that a reset never
cuts an update in half. The stepper drives it with a one-cycle step request
and a direction register that has no reset. The output stage passes the
request, ``init_done`` and ``maint_req`` through its own two-flop
synchronizers before it uses them. An ``rst_n`` that asserts while the
request falls therefore reaches one flop only, which resolves to a step or
to none, and the code change and the pending flag both follow that one
flop. The next gray code is computed from the stage's own code register.

Every crossing sits behind ``pmr_sync_bit``.

* The calibration handshake is four-phase. The controller raises
  ``cc_req`` with ``cc_cmd`` and ``cc_log2`` held stable, and the tone side
  raises ``cc_ack`` with all 13 pairs of counts held stable until the
  request falls. The count registers have no reset, so a reset on either
  side never changes data that the other side is sampling.
* The frequency windows are levels (``cc_gate_short``, ``cc_gate_long``).
  The controller counts ``clk`` cycles while the synchronized gate is high,
  clearing the count on its rising edge, so both edges see the same
  synchronizer delay and the count is within one of the true value.
* Tone activity is bit 3 of a free-running tone counter, watched by a
  ``clk`` counter.
* The tone domain's synchronized reset is passed into the controller
  domain. Its low time lasts at least two tone cycles, so it is always seen.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - domain
     - job
   * - ``pmr_cal_counter``
     - tone
     - 13 code-density channels, frequency windows, activity divider, tone
       side of the handshake
   * - ``pmr_cal_ctrl``
     - controller
     - calibration sweep, controller side of the handshake, result stream
   * - ``pmr_tone_mon``
     - controller
     - lost-tone watchdog, window counts, band and ratio verdicts
   * - ``pmr_lin_builder``
     - controller
     - phase conversion, unwrap, streaming table build, table checks
   * - ``pmr_table``
     - controller
     - SRAM wrapper, port arbiter, parity, valid flags
   * - ``pmr_stepper`` (x13)
     - controller
     - raw and linear moves, gray walk, settle, working and last-good codes
   * - ``pmr_pi_out`` (x13)
     - output stage
     - code register, pending strobe, window gate
   * - ``pmr_move_mux``
     - controller
     - move port of each stepper from its owner
   * - ``pmr_train_port``
     - controller
     - training command issue, read tracking, per-lane compare
   * - ``pmr_wl_engine``
     - controller
     - write leveling of four lanes in parallel
   * - ``pmr_eye_trainer``
     - controller
     - read eye and write eye of four lanes in parallel
   * - ``pmr_sweep_seq``
     - controller
     - sweep points, point sequence and result scan, shared by both engines
   * - ``pmr_run_search`` (x4 per engine)
     - controller
     - recorded points of one lane and the circular longest-run search
   * - ``pmr_lane_moves``
     - controller
     - move issue and tracking of the interpolators an engine trains
   * - ``pmr_supervisor``
     - controller
     - boot order, ownership of steppers and the command port
   * - ``pmr_apb_regs``
     - controller
     - APB slave, address decode, read multiplexer, table debug read
   * - ``pmr_reg_config``
     - controller
     - read-write configuration registers and the boot hold
   * - ``pmr_reg_status``
     - controller
     - sticky status, W1C registers, interrupt

Calibration path
----------------

Handshake commands
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - ``cc_cmd``
     - tone side
   * - MEASURE (0)
     - clears all 26 counters, counts 2^``cc_log2`` samples of the
       synchronized ``pd_xor`` and ``pd_early`` of every channel, stores
       the counts and raises ``cc_ack``
   * - SHORT (1)
     - raises ``cc_gate_short`` for exactly 2^16 tone cycles, and raises
       ``cc_ack`` two tone cycles after the gate falls
   * - LONG (2)
     - raises ``cc_gate_long`` for exactly 2^(``cc_log2`` + 7) tone cycles
       and raises ``cc_ack`` at once; the window runs on by itself

The tone side drops ``cc_ack`` once it sees ``cc_req`` low. If the request
falls before the command has finished, the tone side abandons it and returns
to idle. After a request that fell without an acknowledge (an abort or a
controller reset) the controller keeps ``cc_req`` low for 31 cycles, so a late
acknowledge of the old command is never taken for the next one. A LONG
command that finds an earlier long window still open closes it and holds the
gate low for four tone cycles before the new window starts, so the monitor
never counts across two windows. The monitor then reports a verdict for the
cut window soon after the new LONG command. The real long window always
closes before the last code of the sweep has been measured, so the
supervisor keeps the last long verdict that arrives during CAL and, if none
has arrived when CAL ends, waits for it in FINE. The two-cycle gap before the SHORT acknowledge keeps the gate's
fall ahead of the acknowledge through the two synchronizers.

Sweep
~~~~~

On ``cal_start_short`` the controller runs the SHORT command. On
``cal_start_sweep`` it moves every interpolator to raw code 0 (``MV_RAW``),
runs the LONG command, and then for each code 0 to 127 waits until every
stepper is settled, runs MEASURE, and streams the 13 results on the result
stream in interpolator order 0 to 12 while the acknowledge holds the counts.
It moves every stepper to the next code once the stream of the current code
is out, and ``res_last`` marks code 127 of interpolator 12. ``cal_done``
pulses at the end. ``cal_abort`` drops the request and ends the operation.

The per-code overhead is about 20 tone cycles of handshake and the settle of
one update, so a sweep at 16,384 samples takes about 2,110,000 tone cycles
after the 65,536-cycle short window.

Tone monitor
~~~~~~~~~~~~

``pmr_tone_mon`` captures the short count at the fall of the synchronized
short gate, runs the band and ratio checks and pulses ``tm_short_done`` with
``tm_band_ok`` and ``tm_ratio_ok``. At the fall of the long gate it runs the
ratio check with ``QMAX`` and K = L + 7 and pulses ``tm_long_done``
(``tm_band_ok`` is then 1). The ratio check tests one order per cycle with
a registered multiplier, so a check of 256 orders takes under 300 cycles.
``tm_lost`` is high while the activity toggle has not changed for more than
``cfg_lost_limit`` cycles or while the tone domain is in reset.

Table build
~~~~~~~~~~~

``pmr_lin_builder`` keeps a state per interpolator: the previous measured
phase, the unwrapped phase, the highest phase so far and a window of eight
pending grid points, each with the best code, its phase and its distance so
far. A new code updates every pending grid point in one cycle. Grid point k
is final once no later code can come nearer, which holds when the smaller of
65,536 (the wrap code) and the highest phase so far minus the monotonic
tolerance is at least ``g_k`` plus its best distance. Only two codes can
win a grid point that enters the window (the highest code before the last
one, and the last one), so a freed slot is refilled without a search. Final points are written in index order. After ``res_last`` the
wrap code (code 0 at 65,536 units) is offered to every pending grid point
and the rest are written. The checks are those of the interface note.

The builder takes one result per cycle and may hold ``res_ready`` low while
it writes final entries. ``lb_done`` pulses once the last write has been
taken, and the outcome vectors stay until the next ``lb_start``.

Table
~~~~~

An entry is 16 bits: the raw code in [6:0], the residue in [14:7] and even
parity over both in [15]. One SRAM word holds the entries of an even index
(bits 15:0) and of the next odd index (bits 31:16), so the word address is
``pi*64 + index[6:1]``. The bit mask writes one entry at a time.

The table port takes one access per cycle: a builder write first, then a
debug read, then lookups in round robin over the 14 requesters. A lookup
holds ``lk_req`` until its one-cycle ``lk_ack``, which carries the code,
residue and parity error. A requester is not granted again from its grant
until the cycle after its acknowledge. The SRAM reads in one cycle and the
parity check is registered, so ``lk_ack`` follows the grant by two cycles
and lookups are pipelined. A lookup of an invalid table returns code equal
to the index, residue 0 and no parity error through the same pipeline.

Code stepper
------------

A stepper accepts one move when it is idle (``mv_ready``). A move is one of
``MV_RAW`` (to a raw code; index becomes the code and residue 0),
``MV_LIN`` (look up the index; index and residue come from the table),
``MV_WORK`` and ``MV_GOOD`` (raw moves to the saved raw code, restoring its
index and residue). A lookup that returns a parity error pulses ``mv_err``
instead of walking, and the code stays. Every other move ends with
``mv_done`` when the walk is over and the settle time of its last update has
expired, which is also when ``st_settled`` rises. A move to the current code
ends at once.

The walk goes the shorter way. For each step the stepper sets ``step_dir``,
pulses ``step_req``, waits until ``out_code`` has changed and
``out_pending`` is low (the strobe has gone out), and then counts
``cfg_settle`` cycles. ``save_work`` copies the current raw code, index and
residue into the working code. ``save_good`` copies the working code, as
updated by a ``save_work`` in the same cycle, into the last-good code. Both
start at raw code 0, index 0, residue 0.

The output stage takes the synchronized step request, sets its code to the
next gray code in ``step_dir`` and sets pending. While pending and with the
window open in that cycle it raises ``pi_update`` for one cycle and clears
pending at the same edge. Three cycles pass from ``step_req`` to the code
change and at least one more to the strobe. With the window open, one step
of a walk takes ``cfg_settle`` + 6 cycles from strobe to strobe.

After ``rst_n`` the stepper leaves the output stage alone for three cycles,
because a step request cut by the reset can still change the code. It then
takes the stage's code as its raw code and index, with residue 0, and
starts its first update only once no strobe is pending and a full settle
time has passed.

Training path
-------------

``pmr_train_port`` is the only issuer of commands. An engine hands it one
command per ``tp_cmd_valid``/``tp_cmd_ready`` transfer. The port keeps
``trn_req`` and ``trn_cmd`` in registers, keeps a queue of up to four
unretired reads and pulses with the cycle of acceptance, matches the bursts
of each lane to the queue in order within the arrival window and compares
them. Every retired read gives ``tp_res_valid`` for its lane with the pass
flag, the leveling feedback and the failing DQ bits, in command order. A
pattern write counts as in flight for ``WR_LAT`` cycles after it is taken.
``tp_idle`` is high when no command waits, no read is unretired and no
write burst is still to leave. ``tp_abort`` stops the port from taking new
commands while reads drain.

The engines run the four lanes in parallel. At a point they move the
interpolators of every lane in training, wait until all of them are
settled, send the point's commands, and end the point only when
``tp_idle`` is high. The supervisor gives every stepper to one owner at a
time and the command port to one engine at a time, in boot order.

Supervisor
----------

The supervisor runs the boot states of the interface note. In TONE and CAL
it gives every stepper to the calibration controller, in START to itself,
in WL to the leveling engine and in RDEYE and WREYE to the eye trainer.
``cal_abort`` follows ``tm_lost`` during TONE, CAL and FINE. In FINE it
sets the valid flag of each interpolator whose table passed, when the short
and the long tone checks passed and the tone was not lost. At the end of
START and of each training state it waits until every stepper is settled
and then pulses ``save_work`` and ``save_good`` for all 13. FINISH waits
until every stepper is settled and the command port is idle before it
raises ``init_done``.

Register file
-------------

``pmr_apb_regs`` is the APB slave. It decodes the word address, answers
every access in its first access cycle except a ``TBL_ENTRY`` read, and
registers the read data and ``pslverr`` in the setup cycle. A ``TBL_ENTRY``
read takes the debug port of the table and waits for its acknowledge.
``pmr_reg_config`` holds the read-write configuration and gives the
read-back of its own registers, and ``pmr_reg_status`` holds the sticky
and W1C registers and ``irq``.

The engines sample the boot configuration at different points of a boot.
The calibration controller takes ``SAMPLE_LOG2`` when the sweep starts,
the tone monitor takes ``QMAX`` at each check and uses ``RATIO_LIMIT`` and
the band throughout it, and the builder reads ``SAMPLE_LOG2`` and
``MONO_TOL`` with every result. A write during a boot would therefore split
one boot between two settings. We keep a copy of the boot fields (the
``CTRL`` enables, CAL_CFG, BAND_MIN, BAND_MAX, RATIO_QMAX, RATIO_LIMIT,
START_CODE, TRN_CFG, TRN_LAT and SWEEP, 224 flops) that follows the
registers while ``sv_busy`` is low and holds while it is high, and the
engines see the copy during a boot. Because ``sv_busy`` rises in the cycle
after ``ctrl_boot``, the copy includes the enables written with ``BOOT``.
The boot sequencer must keep that timing.

``irq`` is a flop fed with the next values of STICKY and IRQ_EN, so it
matches ``STICKY & IRQ_EN`` in every cycle. WDOG_STATUS, LANE_FALLBACK and
PI_FALLBACK reach it only through the summary bits WDOG and FALLBACK,
which every event of theirs also sets. This keeps one enable per cause
and one register for software to poll.

Mission and recovery contracts
------------------------------

The mission part adds the drift tracker (``pmr_drift_tracker`` and the
units under it, among them the window protocol) and splits the supervisor
into the boot sequencer (``pmr_boot_seq``) and the error supervisor
(``pmr_recovery``). Ownership of the steppers is set per interpolator
(``own_sel``, owner codes ``OWN_*`` of the shared include file), so a lane
can be retrained while the tracker owns the others. The command port has
three owners (``tp_sel``: leveling, eye trainer, tracker). Within a window
the tracker owns the port first. When its own work is done and its lanes
are back on their working codes, it gives the rest of the window to the
error supervisor as a slot, and closes the window once the slot is done.

The signals between these units are fixed below. Pulses are one cycle
wide. Lane vectors carry lane L in bit L.

.. list-table::
   :header-rows: 1
   :widths: 24 14 14 48

   * - signal
     - from
     - to
     - meaning
   * - ``maint_req``
     - tracker
     - port
     - window request, by the window protocol of the interface note
   * - ``win_open``
     - tracker
     - all
     - level, ``maint_req`` and ``maint_ack`` both high
   * - ``win_drop``
     - tracker
     - supervisor, registers
     - pulse, ``maint_ack`` fell while ``maint_req`` was high; every
       engine stops issuing moves and commands and drains the port
   * - ``win_slot_req``
     - supervisor
     - tracker
     - level, the supervisor wants a slot in the next window
   * - ``win_slot_go``
     - tracker
     - supervisor
     - pulse, the slot starts; the port is idle and owned by the
       supervisor until ``win_slot_done``
   * - ``win_slot_done``
     - supervisor
     - tracker
     - pulse, the slot has ended with its lanes parked and the port idle
   * - ``rc_track_lanes``
     - supervisor
     - tracker
     - lanes whose edges the tracker probes and whose working codes it
       moves; the center check runs on every lane
   * - ``rc_wide_lanes``
     - supervisor
     - tracker
     - lanes probed with the widened span (``RETRY_CFG.SPAN``)
   * - ``rc_trk_abort``
     - supervisor
     - tracker
     - pulse, window watchdog expiry; the tracker aborts its walks,
       drains the port, returns its lanes to their working codes and ends
       the window
   * - ``trk_center_valid``, ``trk_center_pass``
     - tracker
     - supervisor, registers
     - pulse once per window after the center checks, with the pass flag
       of every lane
   * - ``trk_fail``, ``trk_fail_lanes``
     - tracker
     - supervisor
     - pulse, a tracking step of these lanes failed (a parity error on a
       lookup); the lane's codes did not move
   * - ``wl_lanes``, ``wl_wide``, ``wl_abort``
     - supervisor
     - leveling engine
     - lanes to level at the next ``wl_start``; widened run (full circle,
       ``RETRY_CFG.WL_VOTES``); pulse that ends a run early with no result
       and no ``WL_FAIL``, after the port has drained
   * - ``eye_lanes``, ``eye_wide``, ``eye_abort``
     - supervisor
     - eye trainer
     - as for leveling, widened is full circle with ``RETRY_CFG.READS``
   * - ``eye_slice``, ``eye_pause``, ``eye_resume``
     - supervisor, eye trainer
     - eye trainer, supervisor
     - in mission a run stops after ``eye_slice`` sweep points (0 for no
       limit), exits MPR mode, parks its lanes on their last-good codes and
       pulses ``eye_pause``; ``eye_resume`` continues it in a later slot
   * - ``mv_abort``
     - owner of the move port
     - stepper
     - pulse, the move in progress ends after its launched steps have
       landed, with neither ``mv_done`` nor ``mv_err``
   * - ``lane_fallback``
     - registers
     - supervisor
     - level, ``LANE_FALLBACK``; such a lane is not retrained
       automatically
   * - ``pi_fallback``
     - registers
     - supervisor
     - level, ``PI_FALLBACK``
   * - ``sv_busy``
     - boot sequencer
     - registers
     - level, ``STATUS.BUSY`` (a boot, RECHECK included); rises in the
       cycle after a ``ctrl_boot`` that starts a boot or RECHECK, and holds
       the boot configuration while high
   * - ``ctrl_retrain``, ``ctrl_retrain_lanes``
     - registers
     - supervisor
     - pulse, a ``CTRL`` write with ``RETRAIN``, in the cycle after the
       write whatever is running; the lanes of ``RETRAIN_LANES``, valid
       with the pulse and held until the next one
   * - ``cfg_track_en``, ``cfg_recover_en``, ``cfg_span``,
       ``cfg_trk_reads``, ``cfg_edge_set``, ``cfg_hyst``, ``cfg_acc``,
       ``cfg_interval``
     - registers
     - tracker, supervisor
     - levels, the TRK_CFG and TRK_INTERVAL fields; the tracker samples
       them at each rise of ``maint_req`` (``cfg_interval`` also when
       tracking becomes enabled), and acts on ``cfg_track_en`` and
       ``cfg_recover_en`` in every cycle; ``cfg_trk_reads`` is never 0
   * - ``cfg_retry_max``, ``cfg_retry_votes``, ``cfg_retry_reads``,
       ``cfg_retry_span``
     - registers
     - supervisor, tracker
     - levels, the RETRY_CFG fields, sampled when a retry starts
       (``cfg_retry_span`` with the other tracker fields);
       ``cfg_retry_reads`` is never 0
   * - ``cfg_wdog``
     - registers
     - watchdogs
     - levels, the budget of watchdog n at bits ``n*WDOG_W``, loaded when
       the watchdog starts
   * - ``lane_tracked``, ``lane_faulty``, ``lane_retraining``
     - supervisor
     - registers
     - levels, the fields of LANE_STATE
   * - ``lane_center_fail``
     - tracker
     - registers
     - level, center check failed in the last window
   * - ``recov_state``, ``recov_lane``, ``recov_attempt``,
       ``recov_detect``
     - supervisor
     - registers
     - levels, the fields of RECOV_STATUS
   * - ``trk_windows``, ``trk_win_len_max``, ``trk_edge``
     - tracker
     - registers
     - levels, TRK_STATUS and TRK_EDGE, lane L of ``trk_edge`` at bits
       ``32*L``
   * - ``ev_retry``, ``ev_fallback``, ``ev_lane_fault``,
       ``ev_win_drop``, ``ev_retrain_ok``, ``ev_recal_refused``
     - supervisor, tracker
     - registers
     - pulses that set the sticky bits of the same name
   * - ``ev_wdog``, ``ev_lane_fallback``, ``ev_pi_fallback``
     - watchdogs, supervisor
     - registers
     - pulses per watchdog, lane or interpolator that set the bits of
       WDOG_STATUS, LANE_FALLBACK and PI_FALLBACK, and with them
       ``STICKY.WDOG`` or ``STICKY.FALLBACK``
   * - ``ev_*``
     - units
     - registers
     - pulses that set the sticky bits of the interface note, one per bit

Drift tracking
--------------

Drift tracking is not built in this release and ``maint_req`` stays low.
The rules below bind the tracker when it is built, because they came out of
the review of the plan.

* Estimates are made in measured phase (grid point plus residue). Where the
  neighbouring index holds the same raw code as the working index, the
  tracker compares the center with the next index in that direction that
  holds a different raw code, and still moves the working index by at most
  one per window. Otherwise a run of repeated codes would hold the working
  code for good.
* A window must fit its interval. At reset settings one update costs about
  eight cycles (two synchronizer cycles, the code and strobe cycles and a
  settle of four), so a probe excursion of 26 codes out and back costs over
  400 cycles per edge. The tracker must therefore overlap the read DQS and
  write DQ excursions, take one or two reads per probe point and accumulate
  pass fractions over windows, and keep all four edges in every window.
  The window length at reset settings will be stated here and measured by
  the drift test.
