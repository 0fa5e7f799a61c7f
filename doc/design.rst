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

Every single-bit crossing sits behind ``pmr_sync_bit``. The two bundles
of the calibration handshake cross as data qualified by a synchronized bit,
and the SDC bounds each with a datapath-only maximum delay of one period of
its capturing clock.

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
   * - ``pmr_boot_seq``
     - controller
     - boot order, boot ownership, retries and fallbacks of boot steps
   * - ``pmr_boot_cal``
     - controller
     - held calibration abort, quiet time after it and after reset, sweep
       progress, tone-lost event
   * - ``pmr_boot_train``
     - controller
     - training order and enables of a boot, start-code and fallback moves
   * - ``pmr_recovery``
     - controller
     - fault detection, retrain slices, tracking fallbacks, mission
       ownership of steppers and the command port
   * - ``pmr_watchdog``
     - controller
     - cycle budgets of the steps, the command port and the steppers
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
     - holds ``cc_gate_long`` low for four tone cycles, then raises it for
       exactly 2^(``cc_log2`` + 7) tone cycles and raises ``cc_ack`` as it
       rises; the window runs on by itself

The tone side drops ``cc_ack`` once it sees ``cc_req`` low. If the request
falls before the command has finished, the tone side abandons it and returns
to idle. After a request that fell without an acknowledge (an abort or a
controller reset) the controller keeps ``cc_req`` low for 31 cycles, so a late
acknowledge of the old command is never taken for the next one. A LONG
command closes an earlier long window that is still open, as after an abort
or a reset, and the four low cycles before every new window let the monitor
see a fall between two windows even when the earlier one closed just
before the command. The monitor never counts across two windows, and it
reports a verdict for a cut window soon after the new LONG command. The real long window always
closes before the last code of the sweep has been measured, so the
supervisor keeps the last long verdict that arrives during CAL and leaves
CAL only once it has one. The two-cycle gap before the SHORT acknowledge keeps the gate's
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
(``tm_band_ok`` is then 1). The ratio check tests one order per cycle, so a
check of 256 orders takes under 300 cycles. The product of the order and the
distance is registered as two partial products, split at order bit 4, and
the compare stage adds them.
``tm_lost`` is high while the activity toggle has not changed for more than
``cfg_lost_limit`` cycles or while the tone domain is in reset. Its cycle
count has one bit more than ``cfg_lost_limit`` so that a limit of all ones
still detects a loss. ``tm_tick`` marks each edge of the toggle.
``tm_short_idle`` is high while the synchronized short gate is low and was
low in the cycle before, and no short count waits for the checker or is
being checked.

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

The interpolator acts only at the strobe, so the settle time is counted
from one strobe to the next: a strobe in cycle s allows the next strobe in
s + SETTLE + 1. The code bus adds c >= s + 2 for a change in cycle c,
because the code must not change as the strobe falls. With the window open
the strobe follows its change by one cycle, so a change needs c >= s +
SETTLE and c >= s + 2, and a walk can advance one code every
P = max(SETTLE, 2) + 1 cycles. The stepper keeps this pace by launching the
next step before the strobe of the current one, under three rules. Let c be
the cycle in which the current step's code change shows.

.. list-table::
   :header-rows: 1

   * - rule
     - launch in cycle
     - condition
     - next change
   * - quiet
     - s + SETTLE - 4 or later, after the strobe s; s itself when SETTLE
       <= 4
     - no request in flight, no strobe pending
     - s + SETTLE or later, s + 4 at the earliest
   * - in sync
     - c - 1
     - SETTLE <= 2, the current step in the second flop, no strobe
       pending, two or more codes to go
     - c + 3
   * - at landing
     - c
     - SETTLE = 3, the code change seen in this cycle, one or more codes
       to go after it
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
seen, so its change is at s + SETTLE or later and its own strobe at
s + SETTLE + 1 or later. The other two rules launch before the strobe of
the current step. If that strobe comes on time (s = c + 1), the in-sync
step changes the code at c + 3 = s + 2 and the at-landing step at
c + 4 = s + 3, which meets SETTLE 2 and 3. If the window holds the strobe
back (s >= c + 2), the early request is dropped. If the current step is
itself dropped, the early one lands alone, later than the rule needs. A
strobe is never earlier than the cycle after its change, so every rule that
keeps c >= s + SETTLE also keeps the next strobe at s + SETTLE + 1 or
later, whatever the window does.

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
  launched with. With SETTLE <= 2 two requests can be on their way, one in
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

With the window open, a walk advances one code every SETTLE + 1 cycles, or
every 3 cycles at SETTLE 0 to 2 (3 cycles at the reset value of 2). A raw
move of n codes that starts settled takes (n - 1) times that period plus
SETTLE + 8 cycles from its acceptance to ``mv_done``. A linear move adds
its lookup, because its walk starts in the cycle after ``lk_ack`` as a raw
move starts in the cycle after its acceptance. The table gives the figures
of the ``pace`` test of the stepper testbench (``make test``,
``unit:stepper``). SETTLE 0 and 1 are below the minimum of the interface
note at 80 MHz and are listed for the shortest period.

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
     - 3
     - 199
   * - 4
     - 5
     - 327
   * - 8
     - 9
     - 583

Below SETTLE 2 the period is set by the code bus and not by the
synchronizer. A change, its strobe one cycle later and the cycle in which
the strobe falls take three cycles, and the interface note keeps the code
constant through all three. The synchronizer puts four cycles between a
launch and its change, which is more than a period, so a walk at SETTLE 3
or less keeps its next request in flight before it sees the strobe, and
relies on the drops of the stage when the window closes. What the
synchronizer costs is latency. The first change of a raw move shows five
cycles after its acceptance, and after a held strobe the next change comes
at least four cycles after that strobe, because the stepper launches it
only once it has seen the strobe.

Counting SETTLE from strobe to strobe, rather than from a strobe to the
next code change, saves one cycle per code. The interpolator takes the code
at the strobe, so the cycle between a change and its strobe adds nothing to
its settling.

Abort
~~~~~

``mv_abort`` comes from the owner of the move port. The training engines
send a one-cycle pulse, and the error supervisor holds it high as a level
(``slot_hold``) while no window is open with ``maint_ack`` high.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``mv_abort``
     - in
     - ends the move in progress with neither ``mv_done`` nor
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

The engines run the lanes of a run in parallel. At a point they move the
interpolators of every lane in training, wait until all of them are
settled, send the point's commands, and end the point only when
``tp_idle`` is high. The supervisor gives every stepper to one owner at a
time and the command port to one engine at a time, in boot order.

Run sequence
~~~~~~~~~~~~

Both engines are built on ``pmr_sweep_seq``, which holds the point
sequence, and ``pmr_lane_moves``, which issues and tracks the moves. A run
goes through these steps:

#. MPR_EXIT and WL_EXIT, then the opening command when the sweep is
   bracketed (WL_ENTER, or MPR_ENTER for the read eye).
#. A wait for ``tp_idle``, so that no strobe meets the opening command.
#. Per point: the moves, the settle wait, the commands and the drain. Only
   results that arrive while the commands of a point are out or draining are
   counted, because the port's result pulses reach every engine.
#. The closing command, the run search over the recorded points and, in
   the eye trainer, the eight residue lookups and the center sum.
#. The final moves, then the results of the lanes in the run and the done
   pulse.

The lane set, the widening and the slice length are taken at
``wl_start`` or ``eye_start``. A widened run takes 128 points from
``SWEEP_FIRST`` and the retry vote or read count (``cfg_retry_votes``,
``cfg_retry_reads``). The interpolator masks of a lane set come from the
lane-major numbering by the constant function ``lane_pi_mask``.

Abort
~~~~~

``wl_abort`` and ``eye_abort`` are taken in every state but idle. In the
abort cycle the engine clears its move requests, and a command it offers is
withdrawn in the next cycle with ``tp_abort`` high. A move that a stepper
takes in the abort cycle is still counted, so the move abort pulse
(``wl_mv_abort``, ``eye_mv_abort``) goes out one cycle later, to every
interpolator whose move has been taken and has not ended. From then on a
move counts as ended at ``mv_done``, ``mv_err`` or ``mv_ready``, because an
aborted stepper returns to idle without either pulse and may still have a
strobe pending. A residue lookup already requested is held until its
acknowledge. The run ends with the done pulse once ``tp_idle`` is high and
no move is pending. An abort in the cycle that the final moves end takes
precedence, so the run still ends without results.

Pause and resume
~~~~~~~~~~~~~~~~

``eye_slice`` counts the points of a slice. When the drain of the last
point of a slice ends and points remain, the sweep position advances as
usual, the read eye sends MPR_EXIT, and ``eye_pause`` is pulsed once the
port is idle. The swept interpolators stay on the point just measured.
``eye_resume`` reloads the slice length and goes back to the two exit
commands, so that every slice opens as a run does, and from there to the
moves of the next point, which is one index away. The per-lane point
records of ``pmr_run_search`` are written once per sweep position and kept
across a pause, so the search at the end sees the whole sweep.

A slice also pauses on time. ``eye_slice_cycles`` (300 in mission, 0 at
boot) is the budget. Two saturating 12-bit counters in ``pmr_sweep_seq``
measure the slice so far (T) and the point just measured (P), which stands
for the next one, so a pause is decided when ``T + P`` reaches the budget
and the slot ends close to it. The first point always runs. The decision is
registered, one cycle behind the counters, to keep the adder out of the
path to the move requests.

Between slots the lane in retrain is owned by the tracker, which never
moves it in a tracking window. A restore window or a tracker abort returns
it to its working code with the other interpolators of the tracker
(``MV_WORK``), and the next slice then walks out from there. This costs
time, never a wrong point, because every move of a slice is a linear move
to an index.

Retrain cost and drift
~~~~~~~~~~~~~~~~~~~~~~

A retrain shares its windows with tracking. The tracker follows a move of
the center in about four windows (estimate age, decision delay and the move
rule), so the lag of the tracked lanes in steps grows with the time between
windows, and a slot must not hold back the next rise. The tracker runs all
its steps, probes and moves before it gives the slot, so a slot takes
nothing from the tracking in its window. The lane in retrain is not
tracked, and the full sweeps of its eyes are several windows old by the end
of the retrain. Both costs are bounded.

* Between its first point and its end, a run walks the swept interpolator
  only from one point to the next. Between slots the interpolator stays on the last point measured, unless
  a restore window or a tracker abort returns it to its working code
  (section Pause and resume). A slice therefore costs its commands and its
  points. In the fault tests a point takes 54 to 55 cycles in the read
  eye and 56 in the write eye, from the first read of one point to that of
  the next, and a read eye of 128 points takes 26 slices (``make test``,
  below). The time budget is 300 cycles, the window length target, so a
  window with a slot lasts at most the tracker's part plus about 300
  cycles, and the windows keep the interval whenever the tracker's part,
  the slot and the preparation fit in it.
* A retrain ends with two refreshes (interface note, section Errors and
  recovery, Retrain in mission). Once the write eye has passed, the write
  eye runs again over the points from eight below its left edge to eight
  above its right edge, and then the read eye likewise. On the eyes of 20
  to 36 steps of ``fault_isolation`` and ``fault_stuck_bit`` (``make
  test``), the read refresh sweeps 40 to 51 points in 9 to 11 slices and
  the write refresh 34 to 51 points in 7 to 11. Read DQS is therefore
  trained on points of the last 9 to 11 windows of the retrain, and write
  DQ on points of the 7 to 11 windows before those. At that rate the 57
  points of a 40-step read eye take about 12 slices. The read refresh
  comes last because the drift target is set on read DQS.
* The margin of eight steps covers a drift of eight steps between a full
  sweep and its refresh. A retrain whose write eye is retried or cut by
  dropped windows can take longer, and the eye can then reach past an end
  of the refresh sweep, which would shift its center by half the
  overshoot. Such an attempt fails, and the retry sweeps the same edges
  with twice the margin, so a late refresh costs a few slots and never a
  stale full sweep.

The figures below are printed at the end of ``fault_isolation`` seeds 1
and 2 and ``fault_parity`` seed 1 (``make test``). The eyes drift one step
per 20,000 cycles and ``TRK_INTERVAL`` is 1,000 cycles. The rise intervals
come from ``fault_isolation`` alone, because ``fault_parity`` withholds
grants, and the retrain length from ``fault_stuck_bit`` seeds 1 and 2. A
negative distance lies behind the drift.

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - windows with a slot, mean and longest
     - 543 to 545 and 797 to 835 cycles (90 % at most 564)
   * - rise to rise after a window with a slot and after one without, mean
     - 1,011 and 1,002 cycles (seed 1), 1,017 and 1,003 cycles (seed 2)
   * - lanes outside the fault, mean distance from center in the direction
       of the drift (read, write)
     - -0.05 and -0.09 step (seed 1), 0.03 and -0.11 step (seed 2), -0.14
       and -0.30 step (``fault_parity`` 1)
   * - lanes outside the fault, largest distance from center (read, write)
     - 1.69 and 2.21 steps (seed 1), 1.79 and 1.69 steps (seed 2), 2.09 and
       2.49 steps (``fault_parity`` 1)
   * - retried lane of ``fault_parity`` 1 at ``RETRAIN_OK`` (read, write)
     - -0.07 and -0.08 step
   * - retrains that pass at attempt 0 (``fault_stuck_bit``)
     - 68 to 73 windows

A window with a slot is followed by the next rise 9 to 14 cycles later
on average than one without. The largest distances of the lanes outside
the fault come during retrains and the fallback, and they are above the
limits of ``fault_isolation`` (one step for read DQS, 1.63 steps for write
DQ), so both seeds of that test are known issues. ``fault_parity`` holds
those lanes to three steps only.

A few slices of a run outlast the budget, because their first point or
their end always runs. The first slice of a run walks from the lane's code
to the first point, up to 64 codes, and the last slice searches the sweep
(up to 256 cycles on a full circle) and walks to the center, up to 64 codes
at the walk rate of section Code stepper, Walk rate. In the runs of the
table, 6 to 9 of the 269 to 297 windows with a slot last more than 600
cycles. The longest rise to rise after a window with a slot is 1,384
cycles (``fault_isolation`` 1) and 1,593 cycles (seed 2), so such a window
delays the next rise by up to about 590 cycles. Moving the search and the
final walk into a slot of their own would remove this, and is not built.

Checks
~~~~~~

The bound engine checker watches both engines:

* the first two commands of a run and of every slice are MPR_EXIT and
  WL_EXIT, and no move is requested before both are taken;
* WL_PULSE is sent only in leveling mode and MPR_READ only in MPR mode;
* no move request or move abort reaches an interpolator outside the lanes
  of the run;
* after an abort no command or move is requested, and the done pulse comes
  with the port idle, every moved stepper idle, no failure pulse and the
  results unchanged;
* at a pause the port is idle, MPR mode has been left, every interpolator
  moved in the run is settled and took a linear move last, and nothing is
  requested until the resume.

The top-level tests reach only boot runs. The engine unit testbench
(``dv/unit/engines``) runs both engines on the real command port with
models of the steppers, the table port and the DRAM, and checks lane sets,
widened runs, slices, narrow runs (``eye_narrow``, with ``SWEEP`` values
that the run must ignore), an abort at every cycle offset of a short run
and the exits sent on ``tp_close`` for each set of open modes against its
own model of the command streams and decision rules. At every pause it
checks that the swept interpolators sit on the last point measured.

Supervisor
----------

The supervisor is split in three units. ``pmr_boot_seq`` runs the boot
states of the interface note with their retries and fallbacks. It keeps
its calibration bookkeeping in ``pmr_boot_cal`` and the choice of the
training states, the boot's training enables and its own moves in
``pmr_boot_train``. Both hold only registers that the sequence reads, and
the sequence itself stays in ``pmr_boot_seq``.
``pmr_recovery`` runs the mission side (fault detection, the retrain queue,
retrain slices and tracking fallbacks), and is also where the owners, the
supervisor's move port, the saves and the eye trainer controls of both
sides meet. It passes those of the boot sequencer through until
``bs_mission`` rises with ``init_done``, and its own after that.
``pmr_watchdog`` holds the budget counters (``pmr_wdog_count``), six for
the steps and one per stepper.

Boot sequencer
~~~~~~~~~~~~~~

Each boot state runs a short sequence: hand the steppers over and start
the unit, wait for it, wait until every stepper is settled and the port is
idle, save the codes. In a boot every stepper has one owner at a time: the
calibration controller in TONE and CAL, the sequencer itself in START and
in fallback walks, the leveling engine in WL and the eye trainer in RDEYE
and WREYE. ``cal_abort`` follows ``tm_lost`` during TONE, CAL and FINE, and
also an expiry of watchdog 0 or 1. The abort is held until the calibration
controller is idle.

CAL waits for three events of the attempt: ``cal_done``, ``lb_done`` and the
long verdict (``tm_long_done``). ``pmr_boot_cal`` latches each of them from
the start of the sweep, so CAL can leave in the cycle of the last one, and a
long verdict that comes in that cycle is latched as CAL leaves. FINE then
lasts one cycle and takes the latched verdict. The long window closes at
least 127 code steps before the last count ends, so the verdict never holds
up a normal boot. A verdict that never comes keeps CAL waiting until
watchdog 0 expires, which is why FINE needs no watchdog of its own and
watchdog 1 guards the short window alone.

A calibration attempt keeps a mask of the interpolators being calibrated
(``tw_mask``), all 13 at attempt 0 and the failed ones on a retry. The top
level writes a builder result into the table only when its interpolator is
in the mask, and takes the others without writing them. The builder itself
has no mask and builds all 13 tables. The sample count of a
retry is passed as ``cal_log2`` to the calibration controller, the builder
and the tone monitor together. It is ``SAMPLE_LOG2 + 1`` and reaches 15 at
the reset value, so the tone-side counters, the result stream and the
builder's counts are 16 bits wide and the long window runs for 2^22 tone
cycles. The valid flags and the ``FAIL_*`` bits are
taken at the end of FINE for the masked interpolators only.

A short window cut by an abort or by a controller reset can still reach
the tone monitor. The tone side drops its gate only once it sees the
request fall, and after a reset the monitor's synchronizers, which are
reset with the controller, see a gate that is still high as a window that
has just opened. The check of that window ends QMAX_SHORT orders after the
gate's fall. ``pmr_boot_cal`` therefore holds ``quiet`` low for 511 cycles
after every abort. After an abort and after reset it also holds it low
until ``tm_tick`` has shown three edges of the activity toggle, and after
that for as long as ``tm_short_idle`` is low. Three edges mean that the
tone has run at least eight cycles, so the tone side has seen the request
low even where the tone paused with a stale request in its synchronizer.
The first edge after a reset can be false, because the monitor's edge
detector resets low. A gate still high at the release shows at the
monitor from edge 4, before a boot written in the first access cycle can
request its window, so the 511 cycles are not needed after a reset. Each
short window and each sweep starts only with ``quiet``, so no late short
verdict is taken for the next window, however large QMAX_SHORT is. A long window cut by a reset keeps running on the tone
side until its end or until the next LONG command closes it, and its
verdict is overwritten as described under Handshake commands.

The wait ends only once the short gate is low, so the tone side clears
that gate in every state but the one of the short window. A controller
reset changes ``cc_cmd`` as the request falls, and a tone edge that takes
both can load another state beside a high gate.

RECHECK refuses on ``tm_lost`` in every step, also while it waits for
``quiet``. A stopped tone would otherwise keep it waiting with no watchdog
running, because ``quiet`` needs edges of the tone.

A training state runs the engine on ``wl_lanes`` or ``eye_lanes``, all four
at attempt 0 and the failed lanes on a retry, with ``wl_wide`` or
``eye_wide`` set from attempt 1. When the run ends it saves the trained
interpolators of the lanes that passed. After the last attempt it walks the
trained interpolators of the failed lanes to their last-good codes with
``MV_GOOD`` moves, raises the fallback events and records the lanes in
``bs_failed_lanes``, which the mission reads when it starts. An engine that
is aborted ends with its done pulse once its port has drained, and the
sequencer counts every lane of that run as failed.

The attempt counter returns to 0 as soon as a step ends, because the next
step's widening depends on it. The attempt shown in ``RECOV_STATUS``
(``bs_attempt``) therefore has a register of its own, which is loaded when a
run of any step starts and when a retry is decided, and keeps the last
step's attempt in between.

A ``CTRL.BOOT`` in DONE goes to RECHECK, where the short window runs with
the mission untouched. On a pass the sequencer clears the valid flags,
drops ``init_done`` and pulses ``bs_boot_start``, and waits in CAL until
``mission_idle`` (no retrain in progress, ``maint_req`` and ``win_open``
low) and every stepper is settled. Only then does ``bs_mission`` fall and
ownership return to the boot. A tone lost while CAL waits sends the
recalibration to START still in mission, and START waits for the same
conditions and drops ``bs_mission`` as it takes the steppers.

FINISH raises ``tp_close``, and the port sends the exit of each mode that
may be open. The sequencer raises ``init_done`` once every stepper is
settled, the port is idle and both ``tp_mpr_open`` and ``tp_wl_open`` are
clear. An exit waiting for its grant keeps ``tp_idle`` low, so watchdog 5
counts in FINISH. Its expiry is only reported there, because the sequencer
aborts on it only during the run of a training state and the supervisor
only in mission.

Error supervisor
~~~~~~~~~~~~~~~~

``pmr_recovery`` keeps per lane the faulty, queued, fallen-back and
tracking-fallback flags, the last center check, a streak bit and a count of
windows since the first failed check, and a tracking attempt count. A
report with ``trk_center_valid`` updates them for every lane. A lane is
tracked (``rc_track_lanes``) when none of the flags is set and it is not the
lane in retrain.

One lane is served at a time by a small sequencer.

.. list-table::
   :header-rows: 1

   * - step
     - work
   * - IDLE
     - asks for a slot when a lane waits, and picks the lowest waiting lane
       when the slot starts
   * - WAIT
     - asks for the next slot of the lane, with ``lane_settled`` only; after
       a dropped window that slot only walks the lane back
   * - RUN
     - lane on the eye trainer, ``eye_start`` or ``eye_resume``, until
       ``eye_pause`` or ``eye_done``
   * - SETTLE
     - waits for the lane and the port; on a passed run saves the trained
       interpolator, on a failed or aborted one starts the walk
   * - FALL
     - ``MV_GOOD`` moves of the lane, and the fallback events after the
       last attempt
   * - END
     - hands the slot back with ``win_slot_done`` and the lane to the
       tracker; after the last slice or walk of a lane it takes the lowest
       queued lane at once and goes to WAIT, unless a tracking fallback
       walk is waiting

The steps of a retrain (read eye, write eye, write refresh, read refresh)
are held in a two-bit step register. As a refresh begins, the supervisor
latches the ``wr_left`` and ``wr_right`` or ``rd_left`` and ``rd_right``
fields of the lane, which the eye of the same kind wrote when its step
passed and the other kind leaves alone. It gives the eye trainer the first
point and the count of the narrow sweep from these and the margin of the
attempt (8 shifted left by the attempt number). Once the run has ended it
compares the new fields with the first and last points of the sweep, and a
run whose eye touches either fails the attempt. A passing retrain also
clears the streak bit of its lane, which starts its row of center checks
again.

In mission ``recov_attempt`` comes from the supervisor's own copy of the
shown attempt. It follows ``bs_attempt`` while ``bs_mission`` is low, is
cleared when a retrain starts from IDLE, and is loaded from the
retrain's attempt counter with every ``eye_start`` of a retrain run and
every retry. A tracking walk or a recalibration's tone check therefore
leaves it alone.

In mission the interpolators of the lane being served belong to the eye
trainer during RUN and SETTLE, to the supervisor during FALL, and to the
tracker otherwise. Every other lane belongs to the tracker throughout, and
CK/CA to the supervisor, which never moves it in mission. The command port
belongs to the eye trainer while the lane does, and to the tracker
otherwise. Both changes happen only with the interpolators settled and the
port idle, which the slot guarantees at ``win_slot_go``.

A slot that arrives with nothing to do is handed back in the next cycle, so
the window can always close. ``bs_boot_start`` cancels the sequencer, which
aborts a running or paused eye run and returns to IDLE without a walk.

A dropped window ends the slot with no ``win_slot_done``, and so does a
fall of ``init_done``. The supervisor judges a slice in the cycle in which
SETTLE ends, and a ``win_drop`` or ``bs_boot_start`` pulse up to that cycle
counts. A drop then fails the attempt and a boot cancels it. A running eye
run is aborted in RUN, and a run that has paused is aborted as SETTLE ends,
because the eye trainer takes ``eye_start`` only when idle and would
otherwise stay paused. The launched steps of the run land in the restore
window. The walk back to the last-good codes then waits for the lane's next
slot, so that no walk of the supervisor straddles a window it does not own.
A drop after the judgement, in FALL or END, keeps the outcome. A walk of the
supervisor that a dropped window cuts (FALL) hands over no further move and
lets its launched step land. It holds its moves from the cycle after the
drop pulse on and not only while ``slot_hold`` is high, because a restore
window granted at the edge after the drop edge lowers ``slot_hold`` before
the pending moves are cleared. The lane walks again in its next slot, and
the fallback events wait for that walk. The supervisor also ignores a
``win_slot_go`` in the cycle of a ``win_drop`` pulse, which the tracker
never sends.

A tracking step is judged when a window ends, for the lanes tracked in
that window and still tracked then. A tracker abort (``rc_trk_abort``) that
comes before the window is judged fails every lane tracked in the window.
The abort follows an expiry of watchdog 4, of watchdog 5 while the tracker
owns the port, or of watchdog 6 on one of the tracker's steppers.

Watchdogs
~~~~~~~~~

A counter loads its budget while its step is not active and at every
restart, counts down while the step is active, and fires once at 1, so the
expiry pulse comes in the cycle after the step has lasted its budget. A
budget written during a step therefore takes effect at the next one. The port watchdog is active while ``tp_idle`` is
low and restarts at every grant and every retired read. A stepper watchdog
is active while ``st_busy`` is high and restarts when a move is taken. Its
expiry goes to the stepper as ``mv_abort`` (ORed with the owner's abort) and
to the unit that owns the stepper.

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

In mission the drift tracker (``pmr_drift_tracker`` and the units under
it, among them the window protocol) works beside the boot sequencer
(``pmr_boot_seq``) and the error supervisor (``pmr_recovery``). Ownership of the steppers is set per interpolator
(``own_sel``, owner codes ``OWN_*`` of the shared include file), so a lane
can be retrained while the tracker owns the others. The command port has
three owners (``tp_sel``: leveling, eye trainer, tracker). Within a window
the tracker owns the port first. When its own work is done and its lanes
are back on their working codes, it gives the rest of the window to the
error supervisor as a slot, and closes the window once the slot is done.
The tracker keeps its interpolators and the port while ``maint_req`` is
high, also after ``init_done`` falls, so that its abort path can return
them. The error supervisor drives ``own_sel`` and ``tp_sel``, and passes
the boot sequencer's choice on outside mission.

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
       engine stops issuing moves and commands and drains the port; a slot
       in progress ends with no ``win_slot_done``, and a ``win_slot_done``
       in the cycle of the pulse was handed back at the drop edge
   * - ``win_slot_req``
     - supervisor
     - tracker
     - level, the supervisor wants a slot in the next window
   * - ``win_slot_go``
     - tracker
     - supervisor
     - pulse, the slot starts; the port is idle and owned by the
       supervisor until ``win_slot_done``; a slot the supervisor has no
       use for is handed back in the next cycle; given only when
       ``maint_ack`` is high at its edge, so never with or after
       ``win_drop`` in the same window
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
       the window with no slot, except in the states given in section Early
       drop, abort and init_done
   * - ``trk_center_valid``, ``trk_center_pass``
     - tracker
     - supervisor, registers
     - pulse once per window after the center checks, with the pass flag
       of every lane
   * - ``trk_fail``, ``trk_fail_lanes``
     - tracker
     - supervisor
     - pulse at the end of step 1 of a window, the tracking steps of these
       lanes failed on a parity error in a lookup of the preparation or of
       the step 1 move; no working code of the lane changes in that window
   * - ``wl_lanes``, ``wl_wide``, ``wl_abort``
     - supervisor
     - leveling engine
     - lanes to level at the next ``wl_start``; widened run (full circle,
       ``RETRY_CFG.WL_VOTES``); pulse that ends a run early with no result
       and no ``WL_FAIL``, after the port has drained, with a ``wl_done``
       pulse; lanes outside ``wl_lanes`` keep their results
   * - ``eye_lanes``, ``eye_wide``, ``eye_abort``
     - supervisor
     - eye trainer
     - as for leveling, widened is full circle with ``RETRY_CFG.READS``
   * - ``eye_slice``, ``eye_pause``, ``eye_resume``
     - supervisor, eye trainer
     - eye trainer, supervisor
     - in mission a run stops after ``eye_slice`` sweep points (0 for no
       limit, 8 in mission), or earlier once ``eye_slice_cycles`` (300 in
       mission) is used up, exits MPR mode, leaves its swept interpolators
       on the last point and pulses ``eye_pause``; ``eye_resume`` continues
       it in a later slot; ``eye_abort`` is also taken while paused
   * - ``eye_narrow``, ``eye_sweep_first``, ``eye_sweep_count``
     - supervisor
     - eye trainer
     - levels, taken at ``eye_start``; with ``eye_narrow`` set the run
       sweeps ``eye_sweep_count`` points from ``eye_sweep_first`` instead of
       the ``SWEEP`` fields, and ``eye_wide`` then selects only
       ``RETRY_CFG.READS`` (the refreshes of a retrain)
   * - ``slot_hold``
     - top level
     - eye trainer (``eye_hold``), supervisor
     - level, ``init_done`` is high and the window is not open with
       ``maint_ack`` high; neither unit hands a move to a stepper, and a
       move in progress gets its abort in the same cycle, so that no step
       starts after an early drop while the registered ``win_drop`` is on
       its way
   * - ``mv_abort``
     - owner of the move port, or the stepper's watchdog
     - stepper
     - pulse, the move in progress ends after its launched steps have
       landed, with neither ``mv_done`` nor ``mv_err``
   * - ``save_work``, ``save_good``
     - boot sequencer, error supervisor, tracker
     - stepper
     - pulses, each unit for the interpolators it owns, ORed at the top
       level
   * - ``lane_tracked``, ``lane_faulty``, ``lane_retraining``,
       ``lane_center_fail``, ``recov_state``, ``recov_lane``,
       ``recov_attempt``, ``recov_detect``
     - supervisor
     - registers
     - levels, the fields of ``LANE_STATE`` and ``RECOV_STATUS``
       (``lane_center_fail``, the center check failed in the last window)
   * - ``lane_fallback``
     - registers
     - supervisor
     - level, ``LANE_FALLBACK``; such a lane is not retrained
       automatically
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
   * - ``tp_withdraw``
     - tracker
     - command port
     - level, no command may wait for its grant (section Early drop, abort
       and init_done); a command still waiting is dropped and no new one is
       taken
   * - ``tp_res_match``
     - command port
     - tracker
     - with ``tp_res_valid``, per lane, DQ bits of the burst equal to the
       expected pattern (0 to 64); 0 for an expired read or a leveling
       pulse
   * - ``tp_res_expired``
     - command port
     - tracker
     - with ``tp_res_valid``, per lane, the read retired with no burst
   * - ``tp_mpr_open``, ``tp_wl_open``
     - command port
     - tracker, boot sequencer
     - level, MPR (leveling) mode may be open; set by a reset and by a taken
       MPR_ENTER (WL_ENTER), cleared by a taken MPR_EXIT (WL_EXIT)
   * - ``tp_close``
     - boot sequencer
     - command port
     - level, high in FINISH; whenever its command register is empty the
       port loads MPR_EXIT if ``tp_mpr_open`` is set, else WL_EXIT if
       ``tp_wl_open`` is set, with pattern field 0, held until granted; it
       does this whatever ``tp_abort`` and the owner's valid are, and no
       owner offers a command and ``tp_withdraw`` is low while it is high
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
     - edge estimates, probe points, move decision
   * - ``pmr_track_probe`` (x4)
     - point results and window estimate of the probed edge
   * - ``pmr_track_acc`` (x4)
     - history flags and accumulation, ``TRK_EDGE`` fields
   * - ``pmr_track_moves``
     - move requests to the 13 steppers, per-owner ``mv_abort``
   * - ``pmr_track_ram`` (x4)
     - 32 x 16 history register file of one lane (4 edges x 8 slots)
   * - ``pmr_match_count`` (x4)
     - matching bits of a burst in the command port, an adder tree

Between windows
~~~~~~~~~~~~~~~

Once a window has ended, the lanes fold its window estimates into their
histories and update their estimates. This is serial per lane, one history
slot per cycle, then a multiply by the reciprocal of the slot count at two
reciprocal bits a cycle, 15 + ``ACC`` cycles an edge and 76 cycles for the
four edges at reset. The sequencer then arms or disarms lanes, latches the
plan (rotation, spans, working indices) and starts the fetch.
The ``TRK_CFG`` fields of the window are sampled in registers when this
preparation starts, so a write during it changes nothing until the next.

The fetch looks up, lane by lane, the working entry of each tracked
interpolator, lets the lanes compute their centers and directions in one
cycle, then looks up the four neighbours in that direction and every probe
point. The count of lookups is fixed by the plan, never by what the table
holds, so no lookup waits on the result of another beyond the direction.
The table grants a requester one lookup every three cycles, and the fetch
raises its next request in the cycle after an acknowledge, so an entry
costs three cycles and an item that a lane does not need one cycle. A lane
needs at most 18 entries (the working entry and four neighbours of each
interpolator, and the points of one edge), 12 at reset settings. At reset
the fetch takes about 190 cycles and the whole preparation about 270. At
the largest settings (``SPAN`` 4, ``ACC`` 8) the fetch takes about 240
cycles and the accumulation 92, so the preparation takes about 350.

A lane armed in this preparation re-centers its edge estimates on the
working entry as it returns, so the lanes take their probe bases in the
same cycle as their centers, after the working entries and before the
first probe point lookup.

A parity error in these lookups is known to the lane before the window
opens. The lane then holds both its interpolators for the window and skips
the probe of the interpolator concerned. The error supervisor still counts
the window before at that time, so the sequencer keeps the failed lanes
until step 1 of the window and reports them there, together with the
failed moves of step 1. A lane with a failed move saves neither
interpolator in step 3.

``maint_req`` rises only once the preparation has finished. A window never
waits for its lookups, so its length is its own content. When a window
outlasts the gap to the next due rise, that rise is held until the
preparation has finished, at most about 270 cycles after the fall at reset
settings. A ``TBL_ENTRY`` read during the preparation delays it, because
the debug port wins over lookups in the table's arbiter.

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
summed per lane as they arrive (``tp_res_match``), with the reads whose
burst arrived counted beside them, and an expired read
(``tp_res_expired``) adds to neither. When the point's reads have retired,
each lane turns its sum into the chance-corrected count and adds one
trapezoid to its running sum, so the window estimate of an edge is ready a
few cycles after its last point. A point with no arrived read marks the
window estimate of its edge invalid.

A window probes one edge per lane. The walks out and back are the largest
part of a window and cannot overlap the center check, because the center
check needs both interpolators on their working codes. Probing two edges
in one window would cost a second pair of walks or a wait for the read DQS
to come home. The rotation gives six of every
eight windows to the read edges, which set the drift target, and one each
to the write edges. The two write windows are four windows apart, so no
history of four windows holds both, and every read decision has at least
one probe of each read edge within its last three windows.

A point costs its walk of one code and the latency of its reads, and the
R reads of a point are sent back to back and are in flight together. More
reads on fewer points therefore buy more samples for almost no time. By
the mean column of section Window length, two points of four reads take
about 76 cycles with the step between them, where four points of two reads
take about 147. We weighed moving on from a point as soon as its last
burst has arrived rather than when the port is idle. The port is idle one
or two cycles later, and a window has one step between points at reset,
so the gain is a few cycles and the results would still be in flight
during the move. Points end when the port is idle.

Write probes write their points to probe words of their own, one word per
write, as the write DQ walks out. The read-back then runs with every
interpolator home, so each word is read once at the working read DQS and
the write DQ walks only once. Every read-back reads a word of its own, so
the R' writes of a point are independent samples. The read-backs of all
points go out back to back, four in flight, and each lane closes a point
after its own R' results, because results come back in command order. A
write point takes at most two words, because four words a point would add
about 27 cycles of read-back and take the longest write window past 300.

Rotation and window kind come from n mod 8, the history slot, so they need
no counter of their own.

Each lane notes which of its interpolators got a valid slot in the last
accumulation and decides only those in the next preparation. The
persistence count then advances once per new estimate. Counting every
preparation would let one estimate of a write edge, which is kept through
the seven windows that do not probe it, fill a count of K on its own, and
a dropped window would count its estimate twice.

Early drop, abort and init_done
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An early drop is detected at the first edge with ``maint_ack`` low. The
window controller keeps ``maint_req`` high as the restore request, the
command port withdraws a waiting command in the same cycle
(``tp_withdraw``), and the sequencer aborts its moves in that cycle too.
The move requests are cleared and every stepper with a tracker move in
progress gets ``mv_abort`` in the next cycle. An abort that waited for the
registered drop pulse would reach the steppers a cycle later, and a
stepper could launch one more step in between, which lands in a restore
window granted at the edge after the drop. The port's mode flags
(``tp_mpr_open``, ``tp_wl_open``) tell the restore window which exit to
send, and decide whether a slot is followed by exits (``ST_SEXIT``) before
the window closes. In mission they follow the commands taken exactly,
because FINISH has closed both modes before ``init_done`` rose. An eye run
aborted by a watchdog sends no closing MPR_EXIT, and a window closed in MPR
mode would hand the controller a rank whose reads return the MPR pattern
and whose writes miss the array. A mode left open by an aborted run of a
boot, or by a retrain slice stopped when ``init_done`` falls, is closed in
FINISH.

The withdrawal is a level and not a pulse of the drop edge. The eye
trainer of a retrain slot learns of the drop only through the registered
``WIN_DROP`` pulse and the supervisor's abort, so it still offers the
commands of its point for two cycles after the drop. In mission the port
therefore takes no command and keeps none waiting unless ``maint_req`` and
``maint_ack`` are both high, which also covers every other owner that
might offer a command outside a granted window. From a drop until the
window ends, the withdrawal also holds through the restore grant and lifts
only while the restore window has an exit to send or waiting in the port
(``seq_exit``). The grant alone is not enough, because the controller can
grant the restore window one cycle after the drop, while the eye trainer
still offers. The engine that offered simply waits, and its abort then
ends the offer.

The return of a restore window waits until no lane interpolator is owned
by the eye trainer or the supervisor. After a drop in a slot, the
supervisor hands the lane back only once the aborted eye run or the cut
walk has drained the port and its launched steps have landed, which can be
after the restore grant. With the wait, that lane returns to its working
codes with the tracker's interpolators, as it does when the drop finds it
between slots. An MPR_EXIT that the restore window owes waits for the same
hand-back, because the port follows the lane.

A watchdog abort (``rc_trk_abort``) and the fall of ``init_done`` in a
granted window take the abort path: no more commands, the reads drain, the
tracker's interpolators return to their working codes and the window
closes. A watchdog abort is ignored from the cycle of ``win_slot_go`` until
the slot and its exits have ended (``ST_SLOT``, ``ST_SEXIT``), past the
tracker's steps with no slot given (``ST_CLOSE``) and in a restore window,
and that window closes normally. A watchdog abort in the cycle in which the slot would be given
gives no slot. The stepper owners and the command port stay with the
tracker while ``maint_req`` is high, so that return can finish after
``init_done`` falls. With ``init_done`` low a window that is not granted loses
its request, for example when the controller takes ``maint_ack`` away in
the cycle of the fall or during the return. The tracker then stops at once
and leaves its interpolators where they are, because no move can be handed
over any more, and the boot that follows sets them again.
A window that ends this way or by an early drop starts no accumulation, and
the next preparation clears the window estimates that its probes left, so
none of it reaches the history. A failed preparation held for step 1 is
dropped by an abort, because the abort already fails every tracked lane.

Window length
~~~~~~~~~~~~~

We derive the length from the rise of ``maint_ack`` to the fall of
``maint_req`` at reset settings (``SETTLE`` 2, ``SPAN`` 1, ``TRK_READS`` 4,
``WR_LAT`` 8) with a 40-step eye whose edges lie 20 steps either side of
the working code, grants with probability 0.7 per cycle and read latencies
spread evenly over 4 to 32 cycles (the controller model). The walk takes
one code every three cycles, and a walk of n codes takes 3n + 7 cycles
from acceptance to ``mv_done`` (section Code stepper, Walk rate).

The longest case puts the probe base one index outward (an edge estimate
just below a grid point, or the first window after arming) and has a
move in step 1. The read DQS then walks 20 codes out, one between the
points and 21 back. The longest column takes every latency at 32 and
assumes that every grant comes within two cycles.

.. list-table::
   :header-rows: 1

   * - part
     - read window, mean
     - read window, longest
     - write window, mean
     - write window, longest
   * - grant seen, step 1
     - 4
     - 14
     - 4
     - 14
   * - center check, write then read, and its drain
     - 33
     - 47
     - 33
     - 47
   * - save, walk out
     - 67
     - 70
     - 67
     - 70
   * - two points (four reads, or two writes each)
     - 64
     - 84
     - 26
     - 28
   * - one code between the points
     - 12
     - 12
     - 12
     - 12
   * - return, close
     - 72
     - 75
     - 72
     - 75
   * - read-back of four words, back to back
     - 0
     - 0
     - 35
     - 43
   * - **window**
     - **252**
     - **302**
     - **249**
     - **289**

The read window has no margin in its longest case, and the write window
about 10 cycles. The controller model does not keep the assumption on
grants. It grants with probability 0.7 in each cycle, so the wait for a
grant has no bound, and no fixed window content can keep every window
within 300 cycles. The probe walks of a read window also reach 22 codes
out and 23 back in the runs below, where the derivation takes 20 and 21.
The window length target is therefore not met at reset settings.

``window_length`` (``make test``) measures 1,500 windows on each of seeds 1
to 4 under the controller model, with 40-step eyes drifting one step per
20,000 cycles. The median window lasts 276 to 277 cycles, and 19 to 36
windows of each seed last more than 300. Every one of them is a read window
with a move in step 1. The longest lasts 311 cycles (seeds 2 and 3), on
seed 3 with walks of 21 codes out and 22 back and grants that waited 9
cycles in all and at most 5 at a time. Over 39 windows ``window_budget``
measures 306 cycles on seed 1 (two windows above 300, a known issue), and
``track_window_budget`` 294 cycles over 24 windows, with every window
rising exactly one interval after the one before.

Three choices in the schedule shorten the window. The read-backs of a write
window go out back to back rather than point by point, which saves about 30
cycles. Both interpolators of a lane return in one step, and a write window
goes from the walk out straight to its probes. These two save about 4 cycles
each. We weighed two more. Sending the center-check write while the read DQS
makes its step-1 move saves a write grant only, because the read burst still
follows the write burst. Making the decided move in step 6 and confirming it
by the next center check removes the step-1 walk, but changes the save rule
of every step and is not built.

The length depends on the walk rate and the span. At SETTLE 4 (five cycles
a code) a read window takes about 330 cycles. At ``SPAN`` 2 the same
derivation gives a longest window of about 370 cycles, and a retry window
at ``RETRY_CFG.SPAN`` 4 about 610 (eight points of four reads), so the
requirement holds for windows at ``TRK_CFG.SPAN`` only, as the interface
note states. The preparation takes about 270 cycles, so with
``TRK_INTERVAL`` 1,000 the tracker leaves about 430 cycles of every
interval to a retrain slot before a rise would be held.

Drift budget
~~~~~~~~~~~~

The target is a read DQS within one step of its eye center, for a drift of
one step per 20,000 cycles with a window every 1,000 cycles (0.05 step per
window). The budget below is in steps above the half-gap floor, at reset
settings (``SPAN`` 1, ``TRK_READS`` 4, ``ACC`` 4, ``HYST`` 32,
``PERSIST`` 1), for eye edges with 1 step rms of jitter on every bit and
0.12 step rms of interpolator jitter on every burst, as in the DRAM model.

.. list-table::
   :header-rows: 1

   * - term
     - read DQS
     - write DQ
     - reason
   * - half the local raw gap (floor)
     - 0.5 to 1.5
     - 0.5 to 1.5
     - the code can only sit on a raw code
   * - hysteresis
     - 0.03
     - 0.03
     - the code moves once the center lies (D + ``HYST``)/2 from it
   * - lag
     - 0.1
     - 0.25
     - mean age of the probes behind the center, at most two windows for a
       read center and five for a write center
   * - decision delay
     - 0.05
     - 0.05
     - a decision uses the estimates of the window before
   * - persistence
     - 0
     - 0
     - 0.05 (K - 1), the windows that must agree before a move
   * - estimate noise
     - 0.31
     - 0.50
     - four standard deviations of the center estimate, below
   * - uneven probe points
     - up to 0.3
     - up to 0.3
     - raw gaps of up to three steps between probe points, 0 for an even
       interpolator
   * - **total above the floor**
     - **0.49, up to 0.79**
     - **0.83, up to 1.13**
     - even interpolator, raw gaps up to three steps

With the rotation of the interface note every history of four windows
holds three read probes, two of one read edge and one of the other, so
the read terms are the same after every window. On paper an even
interpolator keeps its read DQS within 0.99 step of the center. An
interpolator is decided only after a window that probed one of its edges,
and a read DQS skips the decision after a write window, which has no new
read estimate to act on, so this adds no delay. The paper sum is
conservative. ``drift_target_ideal`` (``make test``) measures the worst
read DQS on the design at 0.915 step on seed 1, 0.885 on seed 2 and 0.877
on seed 3.

Estimate noise
^^^^^^^^^^^^^^

A failing bit reads a random value, so it matches the pattern half the
time. For a bit that passes with probability q, the chance-corrected count
of a point gives the pass fraction ``g = G/(64R)`` with a variance of
``(1 - q^2)/(64R)``, 1/64 per read far outside the eye. The two points of
a span of 1 straddle the estimate, and the term T of the window estimate
stands for the tails beyond them. With q from a Gaussian edge of 1 step
rms, the window estimate of an edge has a standard deviation of 0.125 step
with four reads per point and 0.176 with two, taken as rms over the
position of the edge between grid points, and a bias within 0.015 step.
Four points of two reads (``SPAN`` 2) give 0.177, the same as two points of
two reads, because the outer points far from the edge add noise and little
else.

Every read-back reads its own probe word, so the R' = 2 words of a write
point are independent samples and a write edge has 0.176.

With ``ACC`` 4 the read center holds two probes of one edge and one of the
other, with a standard deviation of 0.077 step. A write edge holds one
probe, its last, and the write center has 0.125. A run of 800 windows
makes 800 decisions, and the largest error among them grows with the
number of runs, so the budget takes four standard deviations.

The count ``G = max(0, 2M - 64R)`` averages 3.2 per read at a fully
failing point instead of 0, which moves both edges outward by a few
hundredths of a step and cancels in the center.

With a sharp edge (no jitter) every point passes or fails outright, and
the estimate lies half a step either side of the edge, depending on which
of the two points fail. The center of an eye whose width is a whole number
of steps then settles half a step off.

Hysteresis and still eyes
^^^^^^^^^^^^^^^^^^^^^^^^^

A still eye must never move its lane's code. The hard case is a center
half-way between two indices, where both indices are equally good and only
the hysteresis holds the code. The move rule wants the move as soon as the
noise of the center passes ``HYST``/2 in the direction of the neighbour,
and the noise is 0.077 step for a read center and 0.125 for a write
center. Over 2,000 windows on eight interpolators and three seeds
the band must be about 4.5 standard deviations wide, so ``HYST`` would
need about 0.7 step for the read DQS and 1.1 for the write DQ. That is more
than the 255 units the field holds, and it adds ``HYST``/2 to the budget
above, which already sits at the target.

Persistence (``PERSIST``) asks for the same move in K decisions in a row.
An interpolator is decided only after a new probe of one of its edges, so
a count of K stands for K estimates, but successive read centers still
share two of their three probes. K decisions therefore cut the false moves
by much less than the K-th power, and each decision of K costs about 0.05
step of lag on the read DQS and 0.2 on the write DQ, whose estimates change
every four windows.

No setting holds a still half-way eye and meets the drift target at once,
because both spend the same noise, and more reads a window, the one lever
that lowers it, do not fit the 300-cycle window. This is a conflict
between two targets of the requirements that the customer must settle with
the trade table below. Until then we keep the drift target at reset
settings, and the still-eye requirement is not met there.

Trade table
^^^^^^^^^^^

Each row changes the reset settings as named. The longest window is
derived as in section Window length, and measured on the design by
``window_length`` (``make test``) for the reset row. The worst read DQS and the still-eye
moves come from the closed loop of the tracking rules (``make track-loop``
with the row's settings as ``LOOP_SET``, seeds 1, 2 and 3): the worst read
DQS of near-ideal interpolators under the drift of the requirement, and
the windows in which a working index moved, out of 801, with every eye still and its center half-way between two indices
(``drift=0 halfway=1``). The moves are counted apart for read DQS and
write DQ, four lanes summed, and the column gives the range over the three
seeds and both model sets. ``still_eyes`` runs the still case on the
design. Only the last row holds a still half-way eye, and it misses the
drift target.

.. list-table::
   :header-rows: 1

   * - setting
     - longest window, derived
     - worst read DQS
     - still-eye moves
   * - reset (``SPAN`` 1, ``TRK_READS`` 4, ``HYST`` 32, ``PERSIST`` 1)
     - 302 (314 measured)
     - 0.87
     - 180 to 405
   * - ``SPAN`` 2, ``TRK_READS`` 2
     - 370
     - 0.86
     - 171 to 502
   * - ``HYST`` 128
     - 302
     - 0.97
     - 57 to 78
   * - ``PERSIST`` 4
     - 302
     - 1.07
     - 16 to 82
   * - ``HYST`` 240, ``PERSIST`` 4
     - 302
     - 1.23
     - 0

Reset settings
^^^^^^^^^^^^^^

``SPAN`` 1 keeps the edge in reach with the end term T and the grid hold
of the window estimate. With b = ``E >> 9`` the two points are b and b + 1
on the grid. When the edge has left them, every point fails (or passes)
and the term T alone puts the window estimate one step beyond the innermost
point (or outside the outermost). Where that point's raw code lies more
than a step behind its grid point, as in a run of repeated codes, this
would leave the estimate below the next grid point for good, and the probe
base would never move while the edge drifts away. The grid hold puts the
estimate one step (read edge) or two steps (write edge) past the grid point
of the innermost index, or inside that of the outermost, so the base moves
on in every window of that edge until the points reach the edge. A write
edge is probed only once in eight windows, so it takes the larger hold to
catch up in fewer of its windows. Read edges keep one step, because a
larger hold moves the probe points outward after an overshoot and lengthens
the read window, which has no margin left (section Window length). While
the points straddle the edge, the innermost point passes on more than half
its bits and the hold never acts, so it costs nothing in steady tracking. A
retry of a tracking step widens to ``RETRY_CFG.SPAN`` (4).

``TRK_READS`` 4 fills the four reads that the command port keeps in
flight, so a point costs one latency whatever R is. Write points take two
words each, which keeps the read-back within the window budget.

``ACC`` 4 keeps three read probes. ``ACC`` 6 keeps four or five, lowers the
noise term to about 0.26 and raises the lag to about 0.15 step, which is no
net gain. A write edge has one probe in any history of
eight, so ``ACC`` does not change the write DQ.

``HYST`` 32 and ``PERSIST`` 1 keep the drift target (section Hysteresis
and still eyes).

The estimator also assumes that a failing bit matches by chance. A burst
that fails on one to three bits out of 64 counts as 95 % matching, and a
window of such points reads as wholly passing, which walks the estimate
outward. The tests run the DRAM model with random data in failing bursts.

Resources
~~~~~~~~~

The four history register files hold 2,048 bits. Each lane also keeps 16
probe entries of code and residue (240 flops), four estimates and its
decision state with its persistence counts, and has two multipliers, 10 x
17 bits for the trapezoid and 20 x 18 bits for the mean, and a constant
multiply by 5,461 for a point with three of four reads, registered before
the trapezoid. The match counters add four 64-bit adder trees in the
command port, one register stage after the sample registers.

Repeated codes and returns
~~~~~~~~~~~~~~~~~~~~~~~~~~

* Estimates are made in measured phase (grid point plus residue). Where the
  neighbouring index holds the same raw code as the working index, or a
  code whose phase lies within ``HYST`` of the working phase or behind it,
  the tracker compares the center with the next index in that direction
  that lies more than ``HYST`` beyond, and still moves the working index by
  at most one per window. A neighbour within ``HYST`` can never pass the
  move rule, so without this a run of repeated codes or a short raw step
  would hold the working code for good while the eye drifts away.
* Returns and fallbacks are raw moves to saved codes, so a parity error can
  fail a tracking step but never strand a probe.
