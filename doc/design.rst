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
     - APB slave, register map, sticky status, interrupt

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
The tracker keeps its interpolators and the port while ``maint_req`` is
high, also after ``init_done`` falls, so that its abort path can return
them. Until the error supervisor drives ``own_sel`` and ``tp_sel``,
``pmr_top`` gives every stepper and the port to the tracker while
``init_done`` or ``maint_req`` is high.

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
   * - ``ev_*``
     - units
     - registers
     - pulses that set the sticky bits of the interface note, one per bit
   * - ``tp_withdraw``
     - tracker
     - command port
     - level, ``maint_ack`` fell early; a command still waiting for its
       grant is dropped and no new one is taken
   * - ``tp_res_match``
     - command port
     - tracker
     - with ``tp_res_valid``, per lane, DQ bits of the burst equal to the
       expected pattern (0 to 64); 0 for an expired read or a leveling
       pulse
   * - ``tp_mpr_open``, ``tp_wl_open``
     - command port
     - tracker
     - level, an MPR_ENTER (WL_ENTER) was taken with no exit taken after it
   * - ``trk_parity_pi``
     - tracker
     - registers
     - pulse per interpolator, a parity error on a tracker lookup; ORed
       with ``mv_err`` into ``PARITY`` and ``PARITY_PI``

Drift tracking
--------------

The tracker keeps the read DQS and write DQ of every tracked lane on the
center of its eye while the eyes drift. What it does in a window, and every
rule that decides a move, is in the interface note, section Mission. This
section covers how the units do it and what it costs.

Units
~~~~~

.. list-table::
   :header-rows: 1

   * - unit
     - job
   * - ``pmr_drift_tracker``
     - unit top, settings as they act, wiring
   * - ``pmr_window_ctrl``
     - interval count, ``maint_req``, early drop and restore request,
       withdrawal, window count and longest window
   * - ``pmr_track_seq``
     - steps of tracking, restore and abort windows, commands, move
       batches, saves, center verdicts
   * - ``pmr_track_fetch``
     - table lookups of the next window's plan on its own requester
       (``LK_TRACK``)
   * - ``pmr_track_lane`` (x4)
     - edge estimates, probe points, window estimate, history and
       accumulation, move decision, ``TRK_EDGE`` fields
   * - ``pmr_track_moves``
     - move requests to the 13 steppers, per-owner ``mv_abort``
   * - ``pmr_track_ram`` (x4)
     - 32 x 16 history register file of one lane (4 edges x 8 slots)
   * - ``pmr_match_count`` (x4)
     - matching bits of a burst in the command port, an adder tree

Between windows
~~~~~~~~~~~~~~~

Once a window has ended, the lanes first fold its window estimates into
their histories and update their estimates. This is serial per lane, one
history slot per cycle, with one multiply by the reciprocal of the slot
count, about 50 cycles for the four edges. The sequencer then arms or
disarms lanes, latches the plan (rotation, probe bases, spans, working
indices) and starts the fetch.

The fetch looks up, lane by lane, the working entry of each tracked
interpolator, waits one cycle for the lanes to compute their centers and
directions, then looks up the four neighbours in that direction and every
probe point. The count of lookups is fixed by the plan, never by what the
table holds, so no lookup waits on the result of another beyond the
direction. A lane needs at most 26 entries, 12 at reset settings in a window
with a write edge, and the table grants one lookup of a requester every
three cycles, so a fetch takes about 150 cycles at reset. Decisions are
registered when the last entry is in. A window granted before this is done
waits for it.

Probe points are walked with raw moves to the raw codes fetched here, so the
walk needs no lookup and a parity error is known before the window. The
stepper's index is therefore wrong while it sits on a probe point, which
the interface note states for ``CODE``. The return is ``MV_WORK``, which
restores index and residue.

In the window
~~~~~~~~~~~~~

The window runs the steps of the interface note. Every step issues one
batch of moves to all the interpolators it concerns and ends when the
batch has ended, every stepper is settled and the command port is idle.
Moves and commands are handed over only while ``maint_ack`` is high in the
same cycle, so an early drop stops both at once. The results of a burst are
summed per lane as they arrive (``tp_res_match``). When the point's reads
have retired, each lane turns its sum into the chance-corrected count and
adds one trapezoid to its running sum, two cycles later, so the window
estimate of an edge is ready a few cycles after its last point.

We overlap the walks of the read DQS and the write DQ, and take each probe
point on the way out. A write probe's read-back needs the read DQS on its
working code, and read probes need the good pattern of the center check in
the DRAM, so the write probes can only run once the read DQS is back. Both
interpolators walk out together, the read probes follow, the read DQS walks
back, then the write probes run and the write DQ walks back.

Rotation is fixed: every window probes one read edge, alternating left and
right, and every second window one write edge, alternating too. This is the
least probing that meets the rule of every read edge at least every second
window and every write edge at least every fourth. Six edge probes are due
in four windows, so half the windows must carry two edges.

Early drop, abort and init_done
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An early drop is detected at the first edge with ``maint_ack`` low. The
window controller keeps ``maint_req`` high as the restore request, the
command port withdraws a waiting command in the same cycle
(``tp_withdraw``), and the move requests are cleared with an ``mv_abort``
pulse to every stepper with a tracker move in progress. Until the stepper
takes ``mv_abort``, the aborted walk resumes when the restore window opens
and the return waits for it. The port tracks MPR and leveling mode from the
commands it has seen taken (``tp_mpr_open``, ``tp_wl_open``), which tells the
restore window which exit to send.

A watchdog abort (``rc_trk_abort``) and the fall of ``init_done`` in a
granted window take the abort path: no more commands, the reads drain, the
tracker's interpolators return to their working codes and the window
closes. The stepper owners and the command port stay with the tracker while
``maint_req`` is high, so that return can finish after ``init_done`` falls.

Window length
~~~~~~~~~~~~~

We derive the length from the rise of ``maint_ack`` to the fall of
``maint_req`` at reset settings (``SETTLE`` 4, ``SPAN`` 2, ``TRK_READS`` 1,
``WR_LAT`` 8) with a 40-step eye whose edges lie 20 steps either side of the
working code, one code walked every ``SETTLE + 2`` = 6 cycles, grants with
probability 0.7 per cycle and read latencies spread evenly over 4 to 32
cycles (the controller model). With the left edge at W - 20 the probe base
is W - 20, so the read DQS walks 18 codes to its innermost point, 3 codes
between points and 21 codes back.

Every batch of moves costs 5 cycles on top of its walk (hand-over, the done
pulse and the end of the step), and every burst 1 cycle to hand the command
over, 1.4 cycles of grant on average, the latency, and 4 cycles until the
port is idle and the next step starts. A read that follows a write waits
for the write burst, 9 cycles after the write is taken.

.. list-table::
   :header-rows: 1

   * - part
     - cycles, mean
     - cycles, shortest
   * - grant seen, step 1 with no move
     - 4
     - 4
   * - center check, write then read
     - 26
     - 16
   * - save, walk out 18 codes
     - 114
     - 114
   * - four read probes, one code between them
     - 134
     - 74
   * - walk back 21 codes, empty write return, close
     - 135
     - 135
   * - **window with a read edge**
     - **413**
     - **343**
   * - four write probes, one code between them
     - 140
     - 90
   * - write DQ walk back, 21 codes
     - 131
     - 131
   * - **window with a read and a write edge**
     - **682**
     - **562**

The 300-cycle budget cannot be met at reset settings with a 40-step eye.
The walks alone take 42 codes (252 cycles) for any read edge, and a window
that also probes a write edge needs 24 codes more, because its probes must
wait for the read DQS to come home and its return cannot overlap anything.
The rotation rules force a write edge into every second window. The
schedule above is the best we found, about 410 and 680 cycles. A span of 1
saves 2 codes of walk and 2 reads per edge and still leaves a window with a
read edge above 300 cycles.

We measure it in ``track_window_budget`` with ``SETTLE`` 0, which gives the
present stepper (one code every ``SETTLE + 6`` cycles) the pace of 6 cycles
per code. Over 24 windows (seed 1) the lengths run from 484 to 1,012 cycles,
median 756. They exceed the derivation because the windows with a write
edge outlast the gap to the next request, so the next window is granted
before its preparation (about 300 cycles of accumulation and lookups) has
finished and waits for it inside the window. At ``SETTLE`` 4 the present
stepper gives about 700 and 1,400 cycles. ``TRK_STATUS.WIN_LEN_MAX``
saturates at 255 and so reads 255 for every window at reset settings.

Drift budget
~~~~~~~~~~~~

The target is a read DQS within one step of its eye center. We budget it
for a drift of 0.05 step per window (one step per 20,000 cycles with a
window every 1,000), in steps.

.. list-table::
   :header-rows: 1

   * - term
     - steps
     - reason
   * - half the local raw gap
     - 0.5, up to 1.5
     - the code can only sit on a raw code, 0.5 for an even interpolator
       and up to 1.5 next to a three-step gap; no estimate can do better
   * - lag of the estimates
     - 0.075 (read), 0.1 (write)
     - the mean age of the history within ``ACC`` = 4 windows, an edge
       probed every second (read) or fourth (write) window, both edges of
       a center
   * - decision delay
     - 0.05
     - a decision uses the estimates of the window before
   * - edge-estimate error
     - up to 0.5 on the center
     - with a sharp edge every probe point passes or fails outright, so
       an edge is found only to the middle of the two points that straddle
       it; rms jitter of 0.3 step or more makes the fractions at those
       points partial and brings this under 0.1
   * - hysteresis
     - 0.06
     - ``HYST`` = 32 units

For an even interpolator the raw gap and the estimate error are not
independent. The estimated center then steps by half steps, the code
settles on the raw code below it, and the code can trail the true center by
up to one step before the next step of the estimate. Adding lag, delay and
hysteresis, the worst distance is about 1.2 steps for a sharp eye whose
width is a whole number of steps, and about 0.8 step once jitter smears the
edges over a third of a step. The smoke test measures up to 1.2 steps on such
eyes (80 windows, four lanes). The target is therefore met only with smeared edges, and the drift
test decides it.

The estimator also assumes that a failing bit matches by chance. A burst
that fails on one to three bits out of 64 counts as 95 % matching, and a
window of such points reads as wholly passing, which walks the estimate
outward. The tests run the DRAM model with random data in failing bursts.

Resources
~~~~~~~~~

The four history register files hold 2,048 bits. Each lane also keeps 16
probe entries of code and residue (240 flops), four estimates and its
decision state, and has two multipliers, 10 x 17 bits for the trapezoid and
20 x 18 bits for the mean. The match counters add four 64-bit adder trees
in the command port, one register stage after the sample registers.

Rules kept from the review
~~~~~~~~~~~~~~~~~~~~~~~~~~

* Estimates are made in measured phase (grid point plus residue). Where the
  neighbouring index holds the same raw code as the working index, the
  tracker compares the center with the next index in that direction that
  holds a different raw code, and still moves the working index by at most
  one per window. Otherwise a run of repeated codes would hold the working
  code for good.
* Returns and fallbacks are raw moves to saved codes, so a parity error can
  fail a tracking step but never strand a probe.
