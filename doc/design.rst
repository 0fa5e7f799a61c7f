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
     - result intake, phase conversion, unwrap, monotonic and span checks,
       outcome
   * - ``pmr_lin_merge``
     - controller
     - pending grid points, final entries, gap checks, table writes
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

The builder keeps a state per interpolator: the previous measured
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

The builder is two modules with registered signals between them.
``pmr_lin_builder`` takes the results, unwraps the phase in stages 1 to 4
and keeps the last code, its phase and the highest phase of each
interpolator. ``pmr_lin_merge`` takes the unwrapped code from stage 4,
updates and finalizes the pending grid points in stages 5 and 6, writes the
entries in stage 7 and refills the freed slot in stage 8. It returns the
stage 6 results, which the front end writes back into its state, the window
base of each interpolator, which stage 3 needs for the slot distances, and
the interpolators that still have codes in its stages or entries to write.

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
ends at once. ``save_work`` copies the current raw code, index and residue
into the working code. ``save_good`` copies the working code, as updated by
a ``save_work`` in the same cycle, into the last-good code. Both start at
raw code 0, index 0, residue 0.

A move takes ``cfg_settle`` when it is accepted and keeps it to its end,
because each step is launched before the strobe of the step ahead of it.
While the stepper is idle, ``st_settled`` uses the current ``cfg_settle``.

Walk
~~~~

The walk goes the shorter way. For each step the stepper sets ``step_dir``
and pulses ``step_req``. The output stage takes the request through its
two-flop synchronizer, sets its code to the next gray code in ``step_dir``
and sets pending at the same edge. While pending, and with the window open
in that cycle, it raises ``pi_update`` for one cycle and clears pending at
the same edge. The stepper reads the stage's code and pending flag back.

A step launched in cycle L (the cycle in which the stepper decides it)
shows as follows, with the window open.

.. list-table::
   :header-rows: 1

   * - cycle
     - stepper
     - output stage
   * - L+1
     - ``step_req`` high
     -
   * - L+2
     -
     - request in the first synchronizer flop
   * - L+3
     -
     - request in the second flop, taken or dropped at the end of the cycle
   * - L+4
     - sees the new code and pending
     - new code, pending
   * - L+5
     - sees pending fall
     - ``pi_update`` high

A code change in cycle c after a strobe in cycle s needs c >= s + SETTLE + 1
(SETTLE full cycles between them) and c >= s + 2, because the code must not
change as the strobe falls. A walk can therefore advance one code every
P = max(SETTLE, 1) + 2 cycles. The stepper keeps this pace by launching
the next step before the strobe of the current one, under three rules. Let
c be the cycle in which the current step's code change shows.

.. list-table::
   :header-rows: 1

   * - rule
     - launch in cycle
     - condition
     - next change
   * - quiet
     - s + SETTLE - 3 or later, after the strobe s; s itself when SETTLE
       <= 3
     - no request in flight, no strobe pending
     - s + SETTLE + 1 or later
   * - in sync
     - c - 1
     - SETTLE <= 1, the current step in the second flop, no strobe
       pending, two or more codes to go
     - c + 3
   * - at landing
     - c
     - SETTLE = 2, the code change seen in this cycle
     - c + 4

The quiet rule also starts every walk. Requests are at least three cycles
apart, so at most one is in flight when another is launched.

The output stage drops a request that reaches its second flop while a
strobe is pending, in the cycle of a strobe, or in the cycle after a strobe
that the window held back. The stepper sees the drop as a landing cycle with
no code change and walks on from the stage's code, so a dropped request
costs time but never a code.

Timing argument
~~~~~~~~~~~~~~~

*One bit per change.* The stage computes the next code from its own code
register, one step up or down, in gray code. ``step_dir`` changes only at a
launch with nothing in flight. An in-sync or at-landing launch writes the
same direction again, because the target is the same and the raw code has
moved towards it. Every request therefore lands with the direction it was
launched with.

*One strobe per change.* The code change and pending are set at one edge
by the one synchronized request. Pending is cleared only by the strobe, and
the stage takes no request while pending or while the strobe is high, so a
second change can never come before the strobe of the first.

*Settle after a strobe.* A quiet launch is made after the strobe has been
seen, so its change is at s + SETTLE + 1 or later. The other two rules
launch before the strobe of the current step. If that strobe comes on time
(s = c + 1), the in-sync step changes the code at c + 3 = s + 2 and the
at-landing step at c + 4 = s + 3, which meets SETTLE 1 and 2. If the window
holds the strobe back (s >= c + 2), the early request is dropped. If the
current step is itself dropped, the early one lands alone, later than the
rule needs.

* An in-sync request reaches the second flop in c + 2. The strobe is
  pending then if s > c + 2 and is high if s = c + 2.
* An at-landing request reaches the second flop in c + 3. The strobe is
  pending then if s > c + 3, is high if s = c + 3, and went out held in the
  cycle before if s = c + 2.

Whatever the stepper sends, the drops alone keep at least one cycle
between a strobe and the next code change, and two after a held strobe.

*Strobe only in a window.* The stage raises ``pi_update`` only if it saw
the window open in the cycle before, as the interface note defines it.
Nothing in the stepper can raise it.

*Window closed with steps in flight.* When ``maint_ack`` falls, the step
that lands keeps its strobe pending and the code stays. At most one further
request is on its way (in sync or at landing), and the stage drops it. The
stepper launches nothing while a strobe is pending: the quiet and in-sync
rules need pending low and the at-landing rule needs a code change. When
the window reopens the strobe goes out first, and the next step is a quiet
launch counted from that strobe. So a closed window costs one dropped
request per held strobe and never an extra code change.

*rst_n at any offset.* The stage is reset by ``por_n`` only, so ``rst_n``
leaves its code, pending flag, strobe and drop flags alone.

* A request already in the synchronizer lands with the timing it was
  launched with. With SETTLE <= 1 two requests can be on their way, one in
  the second flop and one just launched, spaced as the rules above.
* A ``step_req`` pulse cut by ``rst_n`` reaches the first flop only, which
  resolves to a step or to none. The code and pending both follow the
  second flop, so the stage takes a whole step or nothing, and a cut
  request lands no later than the third cycle after the one in which
  ``rst_n`` asserted.
* ``step_dir`` has no reset. Its input changes only at a launch with
  nothing in flight, so a reset at that edge can disturb only the request
  launched there, which the stage uses two cycles later, after the flop
  has settled to either direction. Either is a one-bit change to a
  neighbouring code with its own strobe.
* After ``rst_n`` the stepper counts three cycles from its reset release
  before it raises ``mv_ready`` and treats the stage's code as final. Its
  reset comes through ``pmr_reset_sync``, which holds it for two edges
  after ``rst_n`` is released, so the count ends at least two cycles after
  the last cycle in which a cut request can land. Until then the index
  follows the raw code, with residue 0. The settle time restarts in the
  first cycle after that with no strobe pending, and ``st_settled`` and the
  first launch wait for it.

After any ``rst_n`` the code bus therefore holds a code the interpolator
has taken, or a neighbouring code with its one strobe still to come, which
goes out once the window is open.

Walk rate
~~~~~~~~~

With the window open, a walk advances one code every SETTLE + 2 cycles, or
every 3 cycles at SETTLE 0 (6 cycles at the reset value of 4). A walk of n
codes that starts settled takes n times that period plus 6 cycles from the
acceptance of the move to ``mv_done`` (plus 5 at SETTLE 0).

.. list-table::
   :header-rows: 1

   * - SETTLE
     - cycles per code
     - 64 codes, acceptance to ``mv_done``
   * - 0
     - 3
     - 197
   * - 1
     - 3
     - 198
   * - 2
     - 4
     - 262
   * - 4
     - 6
     - 390
   * - 8
     - 10
     - 646

At SETTLE 0 the walk rate is 3 cycles and not 2, because the interface note
keeps the code constant until the strobe has fallen.

Abort
~~~~~

``mv_abort`` is a one-cycle pulse from the owner of the move port.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``mv_abort``
     - in
     - pulse, ends the move in progress with neither ``mv_done`` nor
       ``mv_err``

A stepper that is idle ignores it, including in the cycle in which it
accepts a move. A stepper that is busy (``st_busy``) takes it in any cycle,
also in the cycle in which its walk would end or its lookup is
acknowledged. From that cycle on it launches no step. A lookup in progress
keeps ``lk_req`` up until its acknowledge, whose result is dropped. The
stepper goes idle in the cycle after the first cycle in which all of these
hold.

* No lookup is outstanding.
* No request is in flight, that is the last request launched has reached
  the cycle in which its code change shows or its drop is seen.
* The stepper is settled (no strobe pending and SETTLE cycles passed after
  the last strobe), or a strobe has been pending for two cycles in a row,
  which means the window is holding it.

While the abort runs, the index follows the raw code with residue 0, so the
stepper ends with index equal to the raw code and residue 0, as after a
reset. If it ends with a strobe pending it is idle with ``mv_ready`` high
and ``st_settled`` low. The strobe goes out when the window opens, and a
move accepted in the meantime makes its first step only after that strobe
and its settle time, from the code the stage holds. This lets a watchdog
end a walk whose window never opens.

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
* A window must fit its interval. At reset settings a walk advances one
  code every six cycles, so a probe excursion of 26 codes out and back
  costs over 300 cycles per edge. The tracker must therefore overlap the read DQS and
  write DQ excursions, take one or two reads per probe point and accumulate
  pass fractions over windows, and keep all four edges in every window.
  The window length at reset settings will be stated here and measured by
  the drift test.
