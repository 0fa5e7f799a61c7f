Interface
=========

This note specifies what is seen at the ports and registers of ``pmr_top``.
It is written so that the block can be verified from it alone. Every number
that a test needs is given here once. Where two requests can meet on one
resource, the outcome is stated.

Conventions
-----------

* ``clk`` is the controller clock (80 MHz in the reference flow). Every
  controller, APB and training port is synchronous to it. A cycle is a
  ``clk`` cycle unless a tone cycle is named.
* A transfer on a valid/ready pair happens in a cycle in which both are high
  at the rising edge of ``clk``.
* Interpolators are numbered lane-major. Lane L (0 to 3) owns interpolator 3L
  (write DQS), 3L+1 (write DQ) and 3L+2 (read DQS). Interpolator 12 drives
  CK/CA. A bus of one field per interpolator or lane puts item n at bits
  ``n*W`` to ``n*W+W-1``.
* One period of the DRAM clock is 65,536 phase units. One step, the
  nominal distance between raw codes, is 1/128 period (512 units).
* A raw code is the interpolator's own 7-bit code, shown in binary in
  registers and in gray code on ``pi_code``. A linear index (0 to 127) is a
  point of the ideal grid at index times 512 units. The table maps an index
  to a raw code.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 8 8 66

   * - port
     - dir
     - width
     - description
   * - ``clk``
     - in
     - 1
     - controller clock
   * - ``rst_n``
     - in
     - 1
     - controller reset, asynchronous, active low
   * - ``por_n``
     - in
     - 1
     - power-on reset, asynchronous, active low; also resets everything that
       ``rst_n`` and ``tone_rst_n`` reset
   * - ``tone_clk``
     - in
     - 1
     - calibration tone, asynchronous to ``clk``
   * - ``tone_rst_n``
     - in
     - 1
     - tone domain reset, asynchronous, active low
   * - ``pi_code``
     - out
     - 13x7
     - gray-coded code of each interpolator
   * - ``pi_update``
     - out
     - 13
     - update strobe, one ``clk`` cycle high; the interpolator takes
       ``pi_code`` on its rising edge
   * - ``pd_xor``
     - in
     - 13
     - XOR of each interpolator output against the reference clock,
       asynchronous
   * - ``pd_early``
     - in
     - 13
     - early/late sign of each phase detector, asynchronous
   * - ``dq_smp``
     - in
     - 4x64
     - sampled DQ of each lane, bit ``beat*8+dq`` for 8 beats of 8 bits
   * - ``dqs_smp``
     - in
     - 4x8
     - sampled DQS of each lane, bit ``beat``
   * - ``smp_valid``
     - in
     - 4
     - one burst of the lane is present in this cycle
   * - ``trn_req``
     - out
     - 1
     - training command request
   * - ``trn_cmd``
     - out
     - 8
     - training command, ``[3:0]`` opcode, ``[7:4]`` pattern select or
       probe word
   * - ``trn_gnt``
     - in
     - 1
     - the controller takes the command in a cycle with ``trn_req`` high
   * - ``maint_req``
     - out
     - 1
     - maintenance window request
   * - ``maint_ack``
     - in
     - 1
     - maintenance window granted
   * - ``init_done``
     - out
     - 1
     - the block has finished its boot and the DRAM is free for traffic,
       in neither MPR nor leveling mode
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB control
   * - ``paddr``
     - in
     - 12
     - APB byte address, bits 1:0 ignored
   * - ``pwdata``
     - in
     - 32
     - APB write data
   * - ``prdata``
     - out
     - 32
     - APB read data
   * - ``pready``
     - out
     - 1
     - APB ready
   * - ``pslverr``
     - out
     - 1
     - APB error, valid with ``pready``
   * - ``irq``
     - out
     - 1
     - level interrupt, OR of the enabled sticky status bits

Interpolator interface
----------------------

``pi_code`` of an interpolator changes only at a rising edge of ``clk``,
and only in gray code steps of exactly one bit, between codes that are
neighbours modulo 128 (127 and 0 are neighbours). After a code change,
``pi_update`` rises at a later rising edge, stays high for one cycle, and
``pi_code`` stays constant from the change until after ``pi_update`` has
fallen. Every code change is followed by exactly one strobe before the next
change, so the interpolator sees every raw code on a walk and never a
two-bit change between strobes.

A strobe may rise only in a permitted window. The window is open in a cycle
when ``init_done`` is low, or when ``maint_req`` and ``maint_ack`` are both
high. ``pi_update`` rises at an edge only if the window was open in the
cycle before that edge, with ``maint_ack`` taken as it is at that edge. A
strobe withheld because the window is closed stays pending and is the first
update once the window opens again. ``init_done`` and ``maint_req`` pass a
two-flop synchronizer into the output stage, so a change of either takes
effect on the strobe two cycles later. The block drops ``maint_req`` and
raises ``init_done`` only when no strobe is pending, so this delay never
lets a strobe out of a window.

The interpolator takes ``pi_code`` at the rising edge of ``pi_update`` and
must have settled 20 ns after that edge. From then on its output has the
phase of the code it took. Before then the output may keep the old phase or
lie anywhere between the old and the new one, so a phase-detector sample or
a DRAM burst taken with it can be wrong. The block assumes this timing of
every interpolator.

.. list-table::
   :header-rows: 1

   * - parameter
     - value
   * - settle time, from the rise of ``pi_update`` to the new phase
     - 20 ns at most
   * - ``pi_code`` stable before the rise of ``pi_update``
     - one ``clk`` cycle at least
   * - ``pi_code`` stable after the fall of ``pi_update``
     - one ``clk`` cycle at least

``SETTLE`` covers the settle time. The next strobe of an interpolator comes
``SETTLE + 1`` cycles or more after its last strobe, so that ``SETTLE`` full
cycles pass between the two. A move ends, with ``CODE.SETTLED`` set, no
earlier than that cycle, and the engines sample through an interpolator only
after its move has ended. With the window open a walk advances one code
every ``SETTLE + 1`` cycles. For ``SETTLE`` 0 to 2 it advances one code every
3 cycles, the shortest period that the two stable times in the table allow.
A walk that is running when ``SETTLE`` is written keeps the value it started
with. A walk from raw code a to raw code b goes the shorter way round (up
when ``(b - a) mod 128`` is 64 or less, otherwise down) and passes through
every code in between.

``SETTLE`` must be at least the settle time in ``clk`` cycles, rounded up.
The cycle of the strobe itself is then the margin, one full cycle. At 80 MHz
this gives the reset value of 2, which leaves the interpolator 37.5 ns from
a strobe to the next strobe or the first sample, 17.5 ns more than it
needs. A ``SETTLE`` of 1 would leave 5 ns, less than a cycle, and 0 would
let a sample come 12.5 ns after a strobe. The block does not raise smaller
values, because the minimum depends on the ``clk`` period, which the block
does not know. Software must keep the rule.

The output stage is reset by ``por_n`` only. ``por_n`` sets every code to 0
with no strobe pending, which matches an interpolator that ``por_n`` also
resets to code 0. ``rst_n`` leaves every code bus, pending strobe and
strobe in progress alone, so a walk cut by ``rst_n`` leaves each interpolator
on a code that it has taken, or with one last strobe still to come, and the
next boot walks on from there.

Phase detector interface
------------------------

Let theta be the phase of an interpolator's output clock against the
reference clock, in [0, 1) of a period. ``pd_xor`` is the XOR of the two
square waves, so its duty is ``2*theta`` for theta up to one half and
``2 - 2*theta`` above. ``pd_early`` is high when theta lies in (0, 1/2).
Both inputs are asynchronous and are sampled on ``tone_clk`` after a
two-flop synchronizer.

Calibration
-----------

Calibration runs at the start of a boot for all 13 interpolators at once.
The steps below are those of the reference model.

Tone check
~~~~~~~~~~

The block counts ``clk`` cycles N_S over a window of exactly 2^16 tone
cycles. The tone is in band when ``BAND_MIN <= N_S <= BAND_MAX``. The ratio
r of the DRAM clock (four times ``clk``) to the tone is ``4*N/2^K`` for a
count N over 2^K tone cycles. The check works on s = 2r, kept as the 24-bit
fraction ``F = (N << (27-K)) mod 2^24``. For q from 1 to a maximum Q, with
``A_q = (q*F) mod 2^24`` and ``D_q = min(A_q, 2^24 - A_q)``, the tone is
rejected when

``q * D_q < RATIO_LIMIT * 2^8 + q*q * 2^(27-K)``

for any q. The second term widens the limit by the change that one count of
N makes at that order. The short window uses K = 16 and
Q = ``QMAX_SHORT``. A tone that fails the band or this check, or that is
lost, is not used for calibration. Each verdict comes from a window that
the boot step judging it has requested itself. A window cut short by an
abort or by a reset is never judged.

Sweep and counts
~~~~~~~~~~~~~~~~

The sample count is n = 2^L. L is ``SAMPLE_LOG2`` (4 to 14) in a first
calibration attempt and ``SAMPLE_LOG2 + 1`` (up to 15) in a widened retry
(section Errors and recovery, Retries). The block walks every interpolator
to raw code 0 and then up to 127. At each code, with every interpolator
settled, the tone side counts over n tone cycles how many of the
synchronized ``pd_xor`` samples (X) and ``pd_early`` samples (E) were
high. Codes never change during a count. A second frequency window of
exactly ``128*n`` tone cycles starts before the count of code 0 and gives
the count N_L, with K = L + 7. Before any table is marked valid, N_L passes
the ratio check with Q = ``QMAX``.

Phase of a code
~~~~~~~~~~~~~~~

For each code the folded phase is ``f = X << (15-L)`` (0 to 32,768 units).
The measured phase m is f when ``E > n/2`` and ``(65536 - f) mod 65536``
otherwise. The phases are unwrapped step by step from code 0: ``p_0 = 0``
and ``p_c = p_{c-1} + d_c``, where d_c is ``m_c - m_{c-1}`` taken as a
signed 16-bit value. So p_c is the phase of code c relative to code 0, and
linear index 0 is raw code 0. Code 0 taken again after 127 has the phase
``p_128 = 65536``.

Table build
~~~~~~~~~~~

Index k (0 to 127) has the grid point ``g_k = 512*k``. Its entry is the raw
code c in 0 to 128 (128 standing for code 0 after the wrap) whose phase p_c
is nearest g_k, the lowest c winning a tie. Codes whose phase runs
backwards are candidates like any other. The stored code is ``c mod 128``.
The residue of the entry is
``(p_c - g_k + 8) >>> 4``, clamped to -128 to 127, in 1/32 step.

Table checks
~~~~~~~~~~~~

A table fails, and stays invalid, when any of these holds.

* Monotonic: a code c in 1 to 127 has ``p_c < M_{c-1} - T``, where
  ``M_{c-1}`` is the highest phase of codes 0 to c-1 and T is
  ``MONO_TOL * 16`` units (reset value 2 steps).
* Gap: two consecutive indices k and k+1 hold entries of different raw
  code whose phases differ by more than 1,536 units (three steps). The step
  from the entry of index 127 to the wrap code needs no test of its own,
  because that entry always lies within 512 units of it.
* Span: ``|p_127 + 512 - 65536| > 1024`` (one period within two steps).

A table is valid only when all three checks pass, the short and the long
tone checks passed and the tone was not lost from the start of the boot to
the end of the sweep. ``TABLE_VALID`` shows the flags. Otherwise the table
is invalid and its lookups return the raw code equal to the index, with
residue 0. The builder holds at most eight pending grid points of one
interpolator. A table that passes the monotonic and the gap checks never
needs more. Where a table would, it fails the gap check. For a table that
fails the monotonic check, ``FAIL_GAP`` and the entries written are left
open.

Boot
----

A boot starts when 1 is written to ``CTRL.BOOT`` and runs these states,
shown in ``STATUS.STATE``.

.. list-table::
   :header-rows: 1

   * - state
     - value
     - work
   * - IDLE
     - 0
     - no boot since reset
   * - TONE
     - 1
     - short frequency window and its check
   * - CAL
     - 2
     - sweep of all 13 interpolators, table build and long window check
   * - FINE
     - 3
     - valid flags set from the checks, one cycle
   * - START
     - 4
     - linear moves of all 13 interpolators to ``START_CODE``
   * - WL
     - 5
     - write leveling, when ``CTRL.WL_EN``
   * - RDEYE
     - 6
     - read eye, when ``CTRL.RDEYE_EN``
   * - WREYE
     - 7
     - write eye, when ``CTRL.WREYE_EN``
   * - FINISH
     - 8
     - exits of any mode that may be open, and a wait until every
       interpolator is settled
   * - DONE
     - 9
     - ``init_done`` high
   * - RECHECK
     - 10
     - tone check of a recalibration, with ``init_done`` still high

CAL ends only when the sweep, the table build and the long window verdict
have all come, and FINE acts on the long verdict in its first cycle. The
long window closes while the sweep still runs, so in a normal boot the
verdict is already there when the build ends, and the wait costs no time.
A verdict that never comes fails the attempt on watchdog 0 (section Errors
and recovery, Watchdogs).

At boot start every table is marked invalid. A tone that fails the short
check skips CAL and FINE; a tone lost during TONE, CAL or FINE ends
calibration at once. In both cases the boot goes on at START with invalid
tables and raises the sticky bit of the cause (``TONE_BAND``,
``TONE_RATIO``, ``TONE_LOST``). A table failing its checks raises
``TABLE_FAIL`` and the reason in ``FAIL_MONO``, ``FAIL_GAP`` or
``FAIL_SPAN``. The start codes, and at the end of each later state the
trained codes, become the working and last-good codes of the
interpolators. DONE raises ``init_done`` and the sticky bit ``BOOT_DONE``. The result fields of a
state that a boot skips keep the values of the last boot that ran it.

The DRAM may be left in MPR or leveling mode when ``init_done`` falls or
a run of that mode is aborted or cut. FINISH therefore closes every mode
that may be open before ``init_done`` rises. It sends MPR_EXIT when MPR
mode may be open and then WL_EXIT when leveling mode may be, each held
until it is granted. MPR mode may be open when an MPR_ENTER has been taken
with no MPR_EXIT taken after it, and leveling mode likewise for WL_ENTER
and WL_EXIT. After a reset of ``rst_n`` (or ``por_n``) both count as open,
because a run cut by the reset can have left either. Every training run
starts with both exits, so a boot whose training runs all end normally
sends nothing in FINISH. The first boot after a reset that runs no
training state sends MPR_EXIT and WL_EXIT there.

The long window is 128 times the sample count, so at a sample count below
16,384 it resolves fewer orders. The widened limit then rejects most tones
when ``QMAX`` is at its reset value, which leaves the tables invalid. A short
calibration, as used for fast tests, needs a lower ``QMAX`` to give valid
tables.

A write of ``CTRL.BOOT`` while a boot is running (``STATUS.BUSY``) is
ignored. A write in DONE is a recalibration, which passes through RECHECK
first (section Errors and recovery).

The calibration boot time, from the ``CTRL.BOOT`` write to the end of FINE,
must not exceed 2,300,000 tone cycles at a sample count of 16,384. The time
from the start of WL to the end of WREYE must not exceed 300,000 cycles.

Training commands
-----------------

The block is the only issuer of training commands. ``trn_req`` and
``trn_cmd`` stay unchanged from the cycle ``trn_req`` rises until the command
is taken in a cycle with ``trn_gnt`` high. The one exception is a command
withdrawn when a maintenance window closes early (section Mission).

.. list-table::
   :header-rows: 1

   * - opcode
     - name
     - response
   * - 1
     - WL_ENTER
     - none
   * - 2
     - WL_PULSE
     - one burst per lane, leveling feedback
   * - 3
     - WL_EXIT
     - none
   * - 4
     - MPR_ENTER
     - none
   * - 5
     - MPR_READ
     - one burst per lane, MPR pattern
   * - 6
     - MPR_EXIT
     - none
   * - 7
     - PAT_WRITE
     - write burst of the selected pattern leaves ``WR_LAT`` cycles after
       the command is taken
   * - 8
     - PAT_READ
     - one burst per lane, the pattern last written
   * - 9
     - PRB_WRITE
     - write burst of the pattern of the selected probe word, leaving
       ``WR_LAT`` cycles after the command is taken
   * - 10
     - PRB_READ
     - one burst per lane, the selected probe word

Pattern writes and reads address one DRAM location that the controller
reserves for training and excludes from application traffic. The block
sends no address, so the controller maps every PAT_WRITE and PAT_READ to
that location. The patterns are listed below, bit ``beat*8+dq``.

.. list-table::
   :header-rows: 1

   * - select
     - pattern
   * - MPR
     - ``0xFF00FF00FF00FF00``
   * - 0
     - ``0xAA55AA5555AA55AA``
   * - 1
     - ``0x0F0FF0F0C3C33C3C``
   * - 2
     - ``0xFE01FD02FB04F708``
   * - 3
     - ``0x01FE02FD04FB08F7``

A PAT_WRITE and the PAT_READs that follow it carry the same pattern
select. The controller also reserves 16 probe words beside the training
location and excludes them from application traffic. PRB_WRITE and
PRB_READ carry the word j (0 to 15) in ``trn_cmd[7:4]``, and word j holds
pattern ``j mod 4``, so a PRB_READ of word j expects that pattern. The
block reads a probe word back only after writing it in the same window.
Every other command carries 0 in ``trn_cmd[7:4]``.

Every read burst is expected with ``dqs_smp = 0x55``. A read passes on a
lane when the lane's burst equals the expected pattern and DQS pattern. The
leveling feedback of a lane is bit 0 of its ``dq_smp`` (DQ0, beat 0).

Arrival windows
~~~~~~~~~~~~~~~

A read or leveling pulse taken in cycle a expects one burst per lane in a
cycle t with ``LAT_MIN <= t - a <= LAT_MAX``. Bursts of one lane are matched
in command order to the oldest unretired read whose window holds t. A burst
that meets no open window is dropped and raises ``PROTO``. A read whose
window closes without a burst retires as a fail on that lane and raises
``PROTO``. At most four reads and pulses are unretired at once. A sweep
point ends only when every read has retired and every write burst has left,
and no interpolator of a lane is strobed while a transfer of that lane is
in flight.

Write leveling
--------------

Every run of either training engine starts with MPR_EXIT and then WL_EXIT,
before any other command and before any interpolator moves. An earlier run
can have been aborted, or cut by ``rst_n``, with the DRAM still in MPR or
leveling mode, and both exits are harmless when it is not.

For each point P of the sweep (``SWEEP_FIRST`` plus 0 to
``SWEEP_COUNT - 1``, modulo 128), the write DQS interpolators of the lanes in
the run move to index P. Once they are settled the block sends ``WL_VOTES``
pulses (odd, reset value 5). The vote of a lane at P is 1 when more than half
of its feedback bits were 1; a pulse that expired counts as 0. The edge is a
point E whose vote is 1, whose predecessor in the sweep has vote 0 (for a
full-circle sweep, the predecessor of the first point is the last), and
which is followed by a run of ones of at least ``WL_CONFIRM`` points
including E. Of several such points the one with the longest run wins, then
the earliest in sweep order. Write DQS then moves to E and write DQ to
``(E + 32) mod 128``, a quarter period later. A lane with no edge raises
``WL_FAIL`` and both its write interpolators return to their last-good
codes. In a sweep of fewer than 128 points the first point has no
predecessor, so it can never be the edge.

A leveling run of n points with v votes per point sends exactly this
command stream:

.. code-block:: text

   MPR_EXIT, WL_EXIT, WL_ENTER, n*v WL_PULSE, WL_EXIT

A boot levels all four lanes with the settings above. A retry (section
Errors and recovery) runs on a set of lanes and is widened:

* Only the interpolators of the lanes in the set move. The other lanes keep
  their codes, their edge and their ``WL_OK`` bit, and ``WL_FAIL`` is raised
  only for a lane in the set. The command stream is the same, because the
  DRAM commands address every lane.
* A widened run changes only the number of points and of pulses per point,
  so its stream follows from the one above. ``WL_CONFIRM`` applies
  unchanged.

Aborted runs
~~~~~~~~~~~~

The error supervisor aborts a run of either engine when its watchdog
expires. From the cycle after the abort the engine offers no command and
requests no move. A command offered in the cycle of the abort can still be
taken by the port, and is then on ``trn_req`` from the edge that ends that
cycle. A command already handed to the port stays on ``trn_req`` until
``trn_gnt`` takes it. Each interpolator with a move in progress gets a
move abort, and its walk ends once the steps it has launched have landed.
The run ends when every read in flight has retired, no write burst is left
to send and the steppers of its lanes are idle. An aborted run sends no
closing exit. The mode it leaves open is closed by the next run, by FINISH
before ``init_done`` rises (section Boot), or in mission by the tracker
after the slot (section Errors and recovery, Retrain in mission). The run
changes no result field, raises neither ``WL_FAIL`` nor
``EYE_FAIL``, and leaves each interpolator at the code its walk reached. An
abort that comes once the final moves of a run have ended has no effect,
and the run ends normally.

Eye training
------------

The read eye sweeps the read DQS of the lanes in the run over the sweep
points inside MPR_ENTER and MPR_EXIT, with ``READS`` MPR reads per point.
The write eye sweeps write DQ and never moves read DQS, which stays at the
code the read eye left. At sweep position i (0 first) it sends one
PAT_WRITE of pattern ``i mod 4`` and then ``READS`` PAT_READs of it, so data
left by the previous point cannot pass. A point passes when all its reads
pass. The eye is the longest run of passing points in sweep order, taken
circularly when the sweep covers all 128 points, with the earliest start
winning a tie. When every point passes, L is the first point of the sweep
and R the last. Its left edge L and right edge R are its first and last
points. With the residues of L and R taken from the table,
``c = (512*L + 16*res_L + 512*L' + 16*res_R) >>> 1``, where L' is R
unwrapped past L (R, or R + 128 when the eye straddles the wrap), and the
center index is ``((c + 256) >> 9) mod 128``. The interpolator moves to the
center. A lane with no passing point raises ``EYE_FAIL`` and returns to its
last-good code.

With n points and r reads per point, an eye run sends exactly these
command streams:

.. list-table::
   :header-rows: 1

   * - run
     - command stream
   * - read eye
     - MPR_EXIT, WL_EXIT, MPR_ENTER, n*r MPR_READ, MPR_EXIT
   * - write eye
     - MPR_EXIT, WL_EXIT, then for i = 0 to n-1: PAT_WRITE of pattern
       ``i mod 4`` and r PAT_READ

The edge, left, right and center fields of a lane that fails read 0, and
its OK bit reads 0.

A parity error on any move of a sweep fails that lane for the engine, and
the lane returns to its last-good codes. A parity error on the final move
leaves the lane failed with its code where it is. An expired read reports
all eight DQ bits of the lane as failing.

Lane sets, widened runs and aborts work as for leveling. A
``RETRY_CFG.READS`` of 0 acts as 1, as ``READS`` does.

Slices
~~~~~~

In mission a retrain runs one slice of an eye run per slot (section Errors
and recovery), and a boot never slices. A slice sends MPR_EXIT and WL_EXIT,
then MPR_ENTER for the read eye, and measures at least one point and at most
s points (eight in mission). A slice is also bounded in time. We count these
cycles:

* T, the cycles since the slice started, just ahead of its first MPR_EXIT;
* P, the cycles since the swept interpolators of the point just measured had
  settled, which stands for the next point.

After a point that is not the last of the sweep, the engine pauses when the
slice has measured s points or when ``T + P`` reaches 300 cycles. The read
eye then sends MPR_EXIT and the write eye sends nothing. Once the port is
idle the slice ends, and the run sends nothing until the next slice starts.
The swept interpolators stay on the point just measured, and no
interpolator moves at a pause.

The next slice starts with the same commands as the first. Once the port is
idle it moves the swept interpolators to the next point of the sweep
through the table and goes on from there. The write eye keeps the pattern
of the sweep position (``i mod 4``). The points recorded in earlier slices
are kept, and the eye is searched over the whole sweep as at boot. The
slice that measures the last point of the sweep ends the run, with its
final moves, instead of pausing.

A read eye of n points in k slices, with ceil(n/s) <= k <= n, therefore
sends k groups of MPR_EXIT, WL_EXIT, MPR_ENTER, the MPR_READs of the slice
and MPR_EXIT. A write eye sends k groups of MPR_EXIT, WL_EXIT and the
PAT_WRITEs and PAT_READs of the slice. How many points a slice measures
depends on the grants and latencies of the controller and, in the first
slice, on the distance from the lane's code to the first point. A slice
that pauses with fewer than s points does so only once ``T + P`` has
reached the bound.

The write eye of a retrain needs read DQS at the new read center. As the
write eye never moves read DQS, read DQS stays on its last-good code, which
is the new read center once the read eye of the retrain has passed, because
a passing step makes its codes the working and last-good codes.

Mission
-------

After ``init_done`` rises the block tracks drift in maintenance windows,
when ``TRK_CFG.TRACK_EN`` is set. The controller keeps application traffic
away from the DRAM until ``init_done`` is high, and while a window is open
or requested (``maint_req`` or ``maint_ack`` high).

Tracking is enabled in a cycle when ``init_done`` and ``TRACK_EN`` are
both high. The interpolators of mission are the read DQS and the write DQ of
each lane. The read DQS of lane L is tracked when L is set in
``LANE_STATE.TRACKED`` and ``RD_OK`` of the lane is set, and its write DQ
when L is tracked and ``WR_OK`` is set. Without a retrain in progress every
lane is tracked.

Window protocol
~~~~~~~~~~~~~~~

* The first rise of ``maint_req`` comes at edge e + ``WINDOW_INTERVAL``,
  where e is the edge after which ``init_done`` and ``TRACK_EN`` are first
  both high (for a write of ``TRACK_EN``, the edge that completes it).
  Each later rise comes
  ``WINDOW_INTERVAL`` cycles after the previous one (a rise at edge t is
  followed by a rise at edge t + ``WINDOW_INTERVAL``), however long the
  controller takes to grant. A rise that falls due while a window is still
  requested or open, before ``maint_ack`` has been seen low after the last
  window, or before the next tracking window is prepared (section Decision),
  is delayed until the first edge at which none of these holds. A
  ``WINDOW_INTERVAL`` of 0 acts as 1.
* The controller raises ``maint_ack`` to open the window and holds it until
  ``maint_req`` falls. It may also drop it earlier, which the block handles
  as an early drop (below). After the fall it drops ``maint_ack``, and the
  block does not raise ``maint_req`` again before it has seen ``maint_ack``
  low.
* The block drops ``maint_req`` only when every stepper is settled, no
  strobe is pending, the command port is idle, no read is in flight and
  the DRAM is in neither MPR nor leveling mode.
  The two exceptions are an early drop of ``maint_ack`` and the fall of
  ``init_done``, below.
* Mission pattern commands use the reserved training location, and write
  probes use the probe words (section Training commands).
* The controller must not grant a command (``trn_gnt``) in a cycle in which
  ``maint_ack`` is low while ``init_done`` is high.
* A window requested or granted runs to its end when ``TRACK_EN`` is
  cleared. No new window is requested while tracking is disabled. When it
  is enabled again, also before that window has ended, tracking starts
  after the window as after a first enable (n = 0, every tracked lane armed
  again).
* When ``init_done`` falls (a recalibration), a request that has not been
  granted falls at the next edge. A window already granted is ended by the
  abort rule of section Errors and recovery: no further probe, the reads
  drain, the tracker's interpolators return to their working codes and
  ``maint_req`` falls with no slot. No estimate or working code is updated
  after the fall, and no window is requested until tracking is enabled
  again.

Early drop and restore window
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An early drop is an edge at which ``maint_ack`` is low while ``maint_req``
is high and ``maint_ack`` was high at the edge before. From that edge the
block sends no further command and starts no move of its own until the
restore window is granted, and no strobe can rise because the window is
closed. A step that a walk launched before the drop edge can still change
``pi_code`` in the first four cycles after it (section Code stepper of the design
note), and its strobe then waits, pending, for the restore window. Such a
change is the end of a step already taken, not a new move. ``WIN_DROP`` is raised and ``maint_req`` stays high: from the drop
on it is the request of the restore window, and the controller grants it
again by raising ``maint_ack``. So ``maint_req`` never falls between the
dropped window and its restore window, and the controller has no cycle in
which it may start traffic while a probe is out or a mode is entered. The
interval goes on counting from the rise of the dropped window.

A command that is waiting for its grant when ``maint_ack`` falls early is
withdrawn. This is the one exception to the rule that ``trn_req`` is held
until taken: ``trn_req`` is low from the first edge at which ``maint_ack`` is
low, and the command is never sent, not even in the restore window. A
watchdog abort or the fall of ``init_done`` withdraws nothing, because the
window is still open. Reads already taken retire by the arrival-window
rules, and their results are discarded.

The restore window first waits until no read is in flight. It then sends
MPR_EXIT when an MPR_ENTER has been taken with no MPR_EXIT taken after it,
and WL_EXIT likewise for WL_ENTER. It moves every interpolator that the
tracker owns back to its working code with no table lookup (``MV_WORK``),
which restores its index and residue, and ends. It sends no other command
and updates no working code or estimate. A step that was launched but not
strobed when the window closed is strobed first, as soon as the restore
window opens. An early drop of the restore window leads to another restore
window.

The saves of step 3 are made at a single edge, the fourth after the edge at
which the center-check read retired, or later when the command port is
still busy then (a command waiting for its grant, a read not retired or a
write burst still to leave). They are made only when ``maint_ack`` is
still high at that edge. A drop at that edge or earlier therefore leaves
every working and last-good code as it was, and a drop after it keeps the
saves.

Window content
~~~~~~~~~~~~~~

A tracking window has a number n, the count of tracking windows that
ended without an early drop since tracking was last enabled (the first
window has n = 0). A dropped or restore window leaves n unchanged, so the
next tracking window repeats its number. A window cut short by the window
watchdog (``WDOG4``) counts as dropped for n and for the estimates. It
needs no restore window, because the block returns its interpolators to
their working codes before it ends that window.

Window n is a write window when ``n mod 8`` is 3 or 7 and a read window
otherwise. A read window probes at most one read edge of each
lane and a write window at most one write edge (section Edge estimates).
With ``c = n mod 4``, a tracking window runs these steps in order.

#. Moves. Every tracked interpolator whose decision (below) is a move gets
   a linear move to its new index (``MV_LIN``), all at once.
#. Center check. One PAT_WRITE of pattern c and one PAT_READ of pattern c.
   A lane passes its center check when that read passes (the 64 DQ bits
   and the DQS pattern match). Every lane is checked.
#. Saves. In every lane that passed, each interpolator that completed its
   move in step 1 has its working and last-good codes set to the new code.
   A lane that failed keeps its working codes, and its interpolators return
   to them in step 6. Saves made before the tracker acts on an abort stand,
   and no save is made after it.
#. Out. Every interpolator that probes an edge in this window moves to its
   first probe point by a raw move (``MV_RAW``) to the raw code of the
   table entry, all at once.
#. Probes. For k = 0, 1, ... up to the largest point count of the edges
   probed, the interpolators with a point k move to it (raw move), and the
   commands of point k are then sent back to back. In a read window these
   are R PAT_READs of pattern c. In a write window they are R' PRB_WRITEs,
   to probe words ``k*R'`` to ``k*R' + R' - 1`` in that order.
#. Return. Every tracked read DQS and write DQ moves to its working code
   (``MV_WORK``). One that is already there ends its move at once.
#. Read-back, in a write window only. One PRB_READ of each probe word
   written in step 5, in the order of the words and back to back. The
   read of word ``k*R' + j`` is read j of point k.

A step, and each point of step 5, ends when every move of it has ended,
every stepper is settled and the command port is idle. Steps 5 and 7 are
skipped when no edge is probed. The window
then ends. When a lane has fewer points than another, its interpolator
stays on its last point until the return. While an interpolator is on a
probe point, its ``CODE`` register shows the probe's raw code as the
index, with residue 0, because a raw move carries no index.

Every command carries 0 in ``trn_cmd[7:4]`` except pattern and probe
commands, whose select is given above. Probe commands are sent only in
step 5 and step 7 of write windows, so neither boot nor a retrain slot
touches a probe word.

The requirement on the window length is 300 cycles at reset settings, from
the rise of ``maint_ack`` to the fall of ``maint_req``, for a tracking
window without a slot and eyes of 40 steps whose edges lie 20 steps from
the working codes. It applies to windows at ``TRK_CFG.SPAN``. A retry
window probes its lane at ``RETRY_CFG.SPAN`` and is longer (about 610
cycles at reset settings). The design note, section Drift tracking, Window
length, derives what the steps above take.

Settings
~~~~~~~~

The fields of ``TRK_CFG`` act with these limits. S is the span of a lane:
``RETRY_CFG.SPAN`` for a lane that the error supervisor has widened, and
``TRK_CFG.SPAN`` otherwise.

.. list-table::
   :header-rows: 1

   * - field
     - acts as
   * - ``SPAN``, ``RETRY_CFG.SPAN``
     - 0 acts as 1, values above 4 as 4
   * - ``TRK_READS`` (R)
     - 0 acts as 1, 3 as 2, values above 4 as 4. A write point takes
       R' = min(R, 2) probe words, each read back once
   * - ``ACC``
     - 0 acts as 1, values above 8 as 8
   * - ``EDGE_SET``
     - an edge whose bit is clear is never probed and its estimate is kept
   * - ``HYST``
     - as written, in phase units
   * - ``PERSIST`` (K)
     - 0 acts as 1, values above 8 as 8

Phase arithmetic
~~~~~~~~~~~~~~~~

Every phase is a 16-bit value modulo 2^16 (65,536 units a period). The
phase of index k of an interpolator is ``ph(k) = (512*k + 16*res_k) mod
2^16``, with ``res_k`` the signed residue of its table entry (0 for an
invalid table). ``sd(a)`` is a 16-bit value taken as signed (-32,768 to
32,767). Index arithmetic is modulo 128. ``x >>> s`` is an arithmetic shift
of a signed integer, so it rounds toward minus infinity.

Edge estimates
~~~~~~~~~~~~~~

Each tracked interpolator has two edge estimates, left (toward lower phase)
and right, each a phase E. A lane is armed when a tracking window is
prepared with the lane tracked and not yet armed. Arming clears the history
of all four edges and centers the edges of each tracked interpolator on its
working phase ``P = ph(W)``, the center that training or tracking left. For
the read DQS, with ``w = (RD_RIGHT - RD_LEFT) mod 128`` the eye width in
indices, ``E_left = (P - 256*w - 256) mod 2^16`` and
``E_right = (P + 256*w + 256) mod 2^16``, and the same for the write DQ
from ``WR_LEFT`` and ``WR_RIGHT``. When the lookup of W finds a parity
error, arming takes ``E_left = (512*RD_LEFT - 256) mod 2^16`` and
``E_right = (512*RD_RIGHT + 256) mod 2^16`` instead. A lane is disarmed
whenever tracking is disabled or the lane is not tracked when a tracking
window is prepared.

Windows probe the edges in a fixed rotation by n mod 8.

.. list-table::
   :header-rows: 1

   * - n mod 8
     - edge probed
   * - 0, 2, 5
     - read left
   * - 1, 4, 6
     - read right
   * - 3
     - write left
   * - 7
     - write right

An edge is probed in a window when the rotation names it, its bit is set in
``EDGE_SET``, its interpolator is tracked and no lookup of that interpolator
in the preparation found a parity error (section Lookup parity errors).

Probe points
~~~~~~~~~~~~

With b = ``E >> 9`` (the index at or below the estimate), an edge has
m = 2S probe points. In order from outside the eye to inside they are the
indices

* left edge: b - S + 1, b - S + 2, ..., b + S;
* right edge: b + S, b + S - 1, ..., b - S + 1.

The estimate in use is the one at the start of the window. Points are
visited from inside to outside, so step k of the probes visits point
m - 1 - k of this list, and every probe point is taken on the way out.

Window estimate
~~~~~~~~~~~~~~~

For the point i in the order above (x_i its phase ``ph``), r_i is the
number of its R reads whose burst arrived, and M_i the sum over those reads
of the number of DQ bits of the lane's burst that equal the expected
pattern. The reads of a write edge's point are the read-backs of its probe
words in step 7, and R stands for R' in what follows for a write edge. An expired read is left out of both, so it moves no estimate. Far
outside the eye a bit matches by chance half the time, so the count is
corrected for chance and scaled to R reads:
``G_i = (max(0, 2*M_i - 64*r_i) * U(r_i) + 2^11) >> 12``, which runs from 0
to 64R, with ``U(r) = 4096*R/r`` rounded to nearest (5,461 for R = 4 and
r = 3, exact otherwise). When every read of one point has expired, the
edge counts as not probed in that window. With d = +1 for a left edge and
-1 for a right edge,

* ``du_i = d * sd(x_{i+1} - x_i)`` for i = 0 to m - 2,
* ``A = sum over i = 0 to m-2 of (G_i + G_{i+1}) * du_i``,
* ``s = 7 + log2(R)`` (7, 8 and 9 for R = 1, 2 and 4),
* ``T = 8 * (64*R - G_0 - G_{m-1}) / R``, an integer because R is 1, 2 or 4,
* ``W_e = (x_{m-1} - d * ((A + 2^(s-1)) >>> s) + d * T) mod 2^16``.

This is the innermost point less the trapezoidal integral of the pass
fraction ``G/(64R)`` along the probe, the mean position of the fail-to-pass
transition. The term T extends the probe by two steps at both ends, to a
pass fraction of 1 inside and 0 outside. When every point fails, ``W_e``
therefore lies one step beyond the innermost point, and when every point
passes, one step outside the outermost one.

The end points are then held against their grid points. With i_in and
i_out the indices of the innermost and the outermost point, and h = 512
for a read edge and 1024 for a write edge,

* when ``G_{m-1} < 8R``, ``W_e`` becomes ``(512*i_in + h*d) mod 2^16``
  if ``d * sd(W_e - (512*i_in + h*d)) < 0``;
* otherwise, when ``G_0 > 56R``, ``W_e`` becomes
  ``(512*i_out - h*d) mod 2^16`` if ``d * sd(W_e - (512*i_out - h*d)) > 0``.

An edge that has left the points is thereby searched h past the grid point
of the end point, and a point whose raw code lies far behind its grid point
(a run of repeated codes) cannot hold the estimate, and with it the probe
base, while the edge drifts past.

Accumulation
~~~~~~~~~~~~

Each edge keeps a history of eight slots. When tracking window n ends
without an early drop, slot ``n mod 8`` of every edge of every
interpolator tracked when the window was prepared, also one whose lane
becomes faulty in that window, takes ``W_e`` and is marked valid if the
edge was probed, and is marked invalid otherwise. Then, for each such edge,
with A' = ``ACC`` after its limits, the valid slots among ``(n - j) mod 8``
for j = 0 to A' - 1 are counted (cnt). When cnt is above 0,

* ``S = sum over those valid slots of sd(slot - E)``,
* ``E = (E + ((S * Q(cnt) + 2^15) >>> 16)) mod 2^16``,

with Q(1..8) = 65536, 32768, 21845, 16384, 13107, 10923, 9362, 8192
(2^16/cnt rounded to nearest). With cnt = 0 the estimate is kept.

Decision
~~~~~~~~

A tracking window is prepared after the previous window has ended, or
after tracking has been enabled for the first window. Preparation arms and
disarms lanes, makes the decisions from the estimates and the working index
W of each tracked interpolator as they stand then, and looks up the probe
points. ``maint_req`` rises only once it has finished, so a granted
tracking window never waits for it. Preparation finishes at most 420 cycles
after the fall of ``maint_req`` that ended the previous window, or after
tracking became enabled with no preparation running, when no ``TBL_ENTRY``
read is made meanwhile.

* ``P = ph(W)``.
* ``C_abs = (E_left + ((E_right - E_left) mod 2^16 >> 1)) mod 2^16``, the
  center, and ``C = sd(C_abs - P)``.
* The direction s is +1 when C >= 0 and -1 otherwise.
* The neighbour V is the first of ``W + s``, ``W + 2s``, ``W + 3s``,
  ``W + 4s`` whose raw code differs from the raw code of W and whose phase
  lies more than ``HYST`` beyond P in direction s, that is
  ``s * sd(ph(V) - P) > HYST``, or ``W + 4s`` when none does.
  ``D = sd(ph(V) - P)``.
* The move is wanted when ``|C - D| + HYST < |C|``, evaluated without wrap
  on integers.

Each tracked interpolator keeps a wanted direction and a count, both
cleared when its lane is armed, and the count also in every preparation
in which the interpolator is not tracked. An interpolator is decided in a preparation
only when an accumulation since its previous preparation gave one of its
edges a valid slot. Otherwise it stays, and its count and direction are
kept. When a decided interpolator wants a move in direction s, the count
is incremented if the wanted direction is s and set to 1 otherwise, and
the wanted direction becomes s. When it wants no move, the count is
cleared. The interpolator moves to index ``W + s`` (one index, even when V
lies further) when the count is K or more, and the count is then cleared,
also when a parity error in the preparation holds the lane. Otherwise it
stays. A move that is later dropped or fails its center check is not
counted again, so the next move needs K decisions.

Lookup parity errors
~~~~~~~~~~~~~~~~~~~~

A tracking window makes these table lookups for each tracked interpolator:

* in the preparation, the entry of W, the four neighbours in direction s
  and, when its edge is probed, the probe points from inside to outside;
* in step 1, the entry of the new index ``W + s``, which the linear move
  looks up.

Every lookup that finds a parity error raises ``PARITY`` and sets the
interpolator's bit in ``PARITY_PI``, and fails the tracking step of its lane
in that window. A failed step changes no working code:

* After an error in the preparation, no interpolator of the lane moves in
  step 1. The interpolator with the error looks up no probe point after it,
  and its edge is not probed, so its history slot is marked invalid.
* An error on the lookup of the new index fails that move, and the code
  stays where it is. No interpolator of the lane is saved in step 3, so a
  move of the other interpolator that completed is undone by its return in
  step 6.
* The center check of the lane, the probes of its other interpolator and
  the other lanes run as usual.

The failure is reported to the error supervisor at the end of step 1 of the
window that the preparation was for. When that window is dropped earlier,
the report waits for the next tracking window that passes step 1, and a
tracker abort, which fails every tracked lane, clears it. There is no retry
within the window. The step is judged when the window ends, as every
tracking step (section Errors and recovery, Retries): ``RETRY`` is raised
then, and the next tracking window is the retry, with the probe span
``RETRY_CFG.SPAN`` on that lane. A lane is retried up to ``RETRY_MAX``
times in a row and falls back when the last retry fails too. A window in
which its step passes returns the lane to attempt 0 and to ``SPAN``. The
tracking attempt count is not shown in a register, because
``RECOV_STATUS.ATTEMPT`` follows boot and retrain steps only.

Edge register
~~~~~~~~~~~~~

After the accumulation of each tracking window, each field of
``TRK_EDGE`` of an armed lane takes
``clamp((sd(E - 512*W) + 64) >>> 7, -128, 127)``, the estimate in 1/4 step
relative to the working index W of its interpolator at that time, as a
signed 8-bit value. Fields of a lane that is not armed keep their value.

Window status
~~~~~~~~~~~~~

``TRK_STATUS.WINDOWS`` counts the windows that ended, by a fall of
``maint_req`` after a grant or by an early drop, so a dropped window and its
restore window count two. It is held at 0 while ``init_done`` is low.
``TRK_STATUS.WIN_LEN_MAX`` is the largest number of cycles in which
``maint_req`` and ``maint_ack`` were both high within one window since
``init_done`` rose, saturating at 65,535, and is held at 0 while ``init_done``
is low. A window runs from the rise of ``maint_req``, or from an early drop
for a restore window, to the next fall or early drop. ``LANE_STATE.CENTER_FAIL`` shows the center-check verdicts of the
last tracking window that reached step 3.

Errors and recovery
-------------------

Every step of a boot and of a mission runs under a watchdog. A step that
fails is run again with wider settings, on what failed and nothing else.
When the retries are used up, the interpolators of the step walk back to
their last-good codes and are marked as fallen back. In mission, a lane
whose center check fails is taken out of tracking and retrained one window
at a time, while the other lanes go on tracking.

Working and last-good codes
~~~~~~~~~~~~~~~~~~~~~~~~~~~

At the end of START the working and last-good codes of every interpolator
become its start code (``WORK`` registers). At the end of every step that
passes on a lane, the interpolators that the step trains take their new
codes as working and last-good codes:

* write leveling: write DQS and write DQ;
* read eye: read DQS;
* write eye: write DQ;
* tracking: every move of a working code by the tracker, on the
  interpolator moved.

A fallback walks an interpolator to its last-good code as a raw code, with
no table lookup, so a parity error cannot stop it.

Watchdogs
~~~~~~~~~

Watchdog n counts the cycles of the step it guards and expires when the
step has lasted ``WDOGn`` cycles without ending (a budget of 0 acts as 1).
The budget is taken when the step starts, and for watchdogs 5 and 6 again
at every restart.
An expiry raises ``WDOG`` and bit n of ``WDOG_STATUS``. The engine of the
step is aborted, which ends its run with no result field changed and no
``WL_FAIL`` or ``EYE_FAIL``, once its reads have drained. The step then
counts as failed. An expiry of watchdog 0, 1, 2 or 3 at the edge at which
its step ends, or of watchdog 4 at the edge at which its window ends (the
fall of ``maint_req`` or an early drop), comes too late to stop the step.
It is reported in ``WDOG_STATUS`` and ``STICKY.WDOG`` and has no other
effect.

.. list-table::
   :header-rows: 1
   :widths: 8 40 52

   * - n
     - counts
     - on expiry
   * - 0
     - in CAL, from the start of the sweep until the sweep, the table
       build and the long window verdict have all come
     - the sweep stops; the attempt fails for every interpolator being
       calibrated
   * - 1
     - in TONE and RECHECK, from the short window request to its verdict
     - the short window is dropped and the tone check fails
   * - 2
     - from the start of a leveling run to its end
     - the run stops; the attempt fails on every lane of the run
   * - 3
     - from the start or resume of an eye run to its end or pause
     - the run stops; the attempt fails on every lane of the run
   * - 4
     - in mission, from the rise of ``maint_ack`` until the slot starts or
       the window ends
     - an expiry before the edge at which the window ends fails the
       tracking step of every tracked lane. With g the first edge at which
       ``maint_ack`` is high, the expiry comes at edge g + ``WDOG4`` and
       sets ``WDOG_STATUS`` bit 4 at the next edge. In a tracking window the
       tracker takes no command and makes no save from edge
       g + ``WDOG4`` + 3 and cuts the window short by the abort rule below,
       unless it had finished its steps and given no slot when it acts on
       the expiry, in which case the window closes normally and counts. A
       restore window runs to its end
   * - 5
     - while a command waits for its grant or a read is unretired; it
       restarts at every grant and every retired read
     - the owner of the command port is aborted as on its own watchdog.
       In FINISH no engine runs, so the expiry is only reported and the
       exit keeps waiting for its grant
   * - 6
     - per interpolator, while a move is in progress (``CODE.BUSY``); it
       restarts at every new move
     - the move ends once its launched steps have landed; the owner of the
       interpolator is aborted as on its own watchdog. A move of the boot
       sequencer or of a fallback ends there and the interpolator stays
       where it stopped

On a tracker abort the tracker issues no further probe, lets its reads
drain, returns its lanes to their working codes and ends the window with
no slot. An abort that comes once a retrain slot has started lets the slot
and the exit after it run to their end, and the window then closes. Apart from the withdrawal on an early drop of a window (section
Mission), a command that waits for its grant is not withdrawn, because
``trn_req`` must stay up until it is taken. After an expiry on a missing
grant the retry therefore starts once the grant has come and the reads have
drained. The budget of watchdog 6 must cover the longest move, a table
lookup followed by a walk of 64 codes of ``SETTLE + 1`` cycles each (3 for
``SETTLE`` 0 to 2) and 7 cycles more. The reset budget covers ``SETTLE``
255 with a lookup of up to 500 cycles, far more than the round robin of the
table port lets a lookup wait.

Retries
~~~~~~~

A failed step runs again up to ``RETRY_MAX`` times. Attempt 0 is the first
run and each later attempt is a retry, which raises ``RETRY`` at its start.
A retry runs only on what failed, and every retry is widened as below.

.. list-table::
   :header-rows: 1
   :widths: 16 32 22 30

   * - step
     - fails on
     - retry runs on
     - widened to
   * - calibration (CAL and FINE)
     - an interpolator whose table fails a check; every interpolator being
       calibrated on an expiry of watchdog 0
     - the failed interpolators
     - ``SAMPLE_LOG2 + 1`` (15 at most), the same on every retry
   * - tone check (TONE, RECHECK)
     - an expiry of watchdog 1
     - the short window, requested about 512 cycles after the expiry so
       that no late report of the dropped window is taken for its own. The
       request also waits until the tone has run for eight cycles, and a
       check of the dropped window that runs longer (``QMAX_SHORT`` above
       about 490) delays it until that check has ended
     - not widened
   * - write leveling
     - a lane with no edge or a parity error; every lane of the run on an
       expiry
     - the failed lanes
     - 128 points from ``SWEEP_FIRST``, ``RETRY_CFG.WL_VOTES`` votes
   * - read eye, write eye
     - a lane with no passing point or a parity error; every lane of the
       run on an expiry or a dropped window
     - the failed lanes
     - 128 points from ``SWEEP_FIRST``, ``RETRY_CFG.READS`` reads per point
   * - tracking
     - a lane named by a failed tracking step (a parity error on a
       lookup); every tracked lane on a tracker abort
     - the same lane in the next window
     - probe span ``RETRY_CFG.SPAN``

A calibration retry sweeps all 13 interpolators, because they are measured
together, but writes only the tables of the failed ones. The tables, valid
flags and ``FAIL_MONO``, ``FAIL_GAP`` and ``FAIL_SPAN`` bits of the others
are kept. Each attempt ends in FINE with its own long window check, and a
table passes only when its checks and that long check pass. ``TABLE_FAIL``
is raised by every attempt in which a table fails. Band and ratio verdicts
and a lost tone are verdicts on the tone, not failures of a step. They are
not retried and end calibration as in the Boot section.

A lane's tracking attempt count returns to 0, and its probe span to
``SPAN``, after a window that reported its center checks and in which the
lane was tracked and its step did not fail. The step of a lane is judged
when the window ends, and only for a lane that is still tracked then.

A retry runs within its boot state, and lanes outside it keep the results
and codes of their last attempt. The boot time limits of the Boot section
apply to a boot without retries. START is not retried. A parity error on a start-code move leaves the code
where it is, as in the Boot section.

``RECOV_STATUS.ATTEMPT`` shows the attempt of the boot step or retrain step
in progress, and after it ends that of the last one, in a boot, in mission
and from the end of a boot into the mission. The attempts of tracking steps
are not shown. A step is in progress from the start of its first run (in
mission, its first slice), so ATTEMPT reads 0 from then until the step
retries, and START reads 0. A retry shows in ATTEMPT at the latest at the
edge at which its ``RETRY`` is set in ``STICKY``. In mission a retry of a
retrain step shows, and raises RETRY, from the error supervisor's judgement
of the failed attempt at the end of its slice, before the walk to the
last-good codes. After a slot cut by a dropped window that is after the
drop and before the restore window that follows it has ended, so ahead of
the walk slot and of the slot in which the retry runs. After a reset ATTEMPT
reads 0. The tone check of RECHECK is not shown, because ``RECOV_STATUS``
shows the mission while it runs. A refused recalibration therefore leaves
ATTEMPT as it was, and after a passing one ATTEMPT keeps its value until the
sweep of CAL starts.

Fallback
~~~~~~~~

After a failure in the last attempt, the interpolators of the failed step
walk to their last-good codes and are marked in ``PI_FALLBACK``, and
``FALLBACK`` is raised. A lane whose training or tracking falls back is
also marked in ``LANE_FALLBACK``. ``PI_FALLBACK`` is a record only.
Clearing its bits moves no code and changes no tracking or retrain, while
clearing a ``LANE_FALLBACK`` bit can queue the lane (section Retrain in
mission).

.. list-table::
   :header-rows: 1
   :widths: 22 34 44

   * - step
     - interpolators
     - what follows
   * - calibration, tone check in TONE
     - every interpolator that failed (all 13 after the tone check)
     - the tables stay invalid, so START walks them to their start codes as
       raw codes; no lane is marked
   * - tone check in RECHECK
     - none
     - the recalibration is refused (below)
   * - write leveling
     - write DQS and write DQ of the lane
     - the boot goes on; the later training states still train the lane
   * - read eye, write eye
     - read DQS, or write DQ, of the lane
     - as for leveling
   * - tracking
     - read DQS and write DQ of the lane
     - the walk runs in the next slot

The walk takes place in the boot state or slot where the last attempt
ended. A lane that has fallen back is not tracked from then on, and stays
on its last-good codes, until a retrain of it passes or a new boot starts.
``irq`` follows through ``IRQ_EN``.

Fault detection
~~~~~~~~~~~~~~~

The tracker reports the center check of every lane once per window, in
every window but a restore window, whether or not the lane is tracked,
being retrained or fallen back. ``LANE_STATE.CENTER_FAIL`` shows the last
report. A lane whose center check fails in two reports in a row becomes
faulty: ``LANE_STATE.FAULTY`` is set and ``LANE_FAULT`` is raised. A
restore window does not break a row. The rule applies to every lane that is
neither faulty nor queued for a retrain nor being retrained, but every
report counts for the row whatever the lane was doing. The one exception is
a retrain that passes (``RETRAIN_OK``), which starts the row of its lane
again, because the lane sits on sweep points during the center checks of
its own retrain. A lane whose last report while it waited for a retrain
failed therefore becomes faulty at once when the first report after that
wait fails too. A lane stays faulty until a retrain of it passes or a new
boot starts.

A fault that fails the center check is therefore flagged in the second
window with a center check after the fault appears, which covers a stuck
sampler bit and a vanished eye. ``RECOV_STATUS.DETECT`` counts the windows
opened after the window of the first failed check of the row, up to and
including the window of ``LANE_FAULT``. It is 1 for a lane that was watched
through the row with no restore window between, and saturates at 255.

Retrain in mission
~~~~~~~~~~~~~~~~~~

A lane is queued for a retrain when it is faulty, ``TRK_CFG.RECOVER_EN`` is
set and its ``LANE_FALLBACK`` bit is clear. This is checked all the time,
so clearing the ``LANE_FALLBACK`` bit of a faulty lane queues it. A lane is
also queued by ``CTRL.RETRAIN``. Queued lanes are not tracked. The lowest
queued lane is retrained first, one lane at a time, so a lane found faulty
during another lane's retrain waits for it. A faulty lane that is not
queued (``RECOVER_EN`` clear, or fallen back) is not tracked and does not
move.

A retrain is in progress, and its lane is shown in ``RETRAINING``, from the
slot in which its first slice runs. The exception is a lane that is
waiting when the retrain or tracking fallback walk ahead of it ends, with
no tracking fallback walk waiting. The retrain of the lowest queued lane is
then in progress from the next cycle, and its first slice runs in the next
slot. ``RETRAINING`` therefore passes from one lane to the next in one
cycle.

A retrain is four steps of the lane, each with the retries above: a read
eye, a write eye, a write refresh and a read refresh. The refreshes measure
both eyes again once their full sweeps have found them, so that the lane
comes back on the centers of its eyes as they stand at the end of the
retrain, and not as they stood during the sweeps. L and R are the edges
that the eye of the same kind left when its step passed (``WR_LEFT`` and
``WR_RIGHT`` for the write refresh, ``RD_LEFT`` and ``RD_RIGHT`` for the
read refresh), and attempt a of a refresh has the margin ``m = 8 * 2^a``
(8, 16, 32, then 64). The attempt is an eye run of its kind over the
``min(128, ((R - L) mod 128) + 2*m + 1)`` points from ``(L - m) mod 128``,
with ``READS`` reads a point at attempt 0 and ``RETRY_CFG.READS`` on a
retry. It passes only when its eye holds neither its first nor its last
point, unless it sweeps 128 points, because an eye that reaches an end of
the sweep may go on past it. An attempt that fails on this rule keeps the
edge and center fields that its run wrote, and its interpolator returns to
its last-good code as after any failed attempt. A passing refresh sets the edge
and center fields of its kind and makes its center the working and
last-good code, as an eye run does. The write refresh reads back with read
DQS on the center of the first read eye.

A retrain needs windows, which the tracker opens only when
``TRK_CFG.TRACK_EN`` is set. The retrain asks for a slot in every window.
Within a window the tracker first does its own work on the tracked lanes,
then gives the rest of the window to the retrain as a slot, and closes the
window once the slot has ended. A slice aborted by a watchdog can leave MPR
mode open. The tracker then sends MPR_EXIT after the slot, as the restore
window does, and closes the window once it has been taken. It sends
nothing else then and moves no interpolator. During a slot the lane's three
interpolators and the command port belong to the eye trainer. Between the
slots of an eye run the interpolator that the run sweeps stays on the last
point measured, and the other two stay on their last-good codes. A restore
window or a tracker abort returns all three to their working codes with
the tracker's own interpolators (``MV_WORK``), and the next slice walks
out from there. The lane therefore does not carry application traffic
while it is retrained: between windows its reads and writes are corrupt
whenever the swept interpolator rests outside its eye. A faulty lane
carries corrupt data anyway. Software that sets ``CTRL.RETRAIN`` for a lane
must keep application data off that byte lane until ``RETRAINING`` of the
lane has cleared (``RETRAIN_OK``, or ``FALLBACK`` with the lane in
``LANE_FALLBACK``). The interpolators of the tracked lanes stay with the
tracker throughout.

Each slot runs one slice (section Eye training, Slices), so a slot lasts at
most the time bound of a slice plus one point and the closing MPR_EXIT. The
first slice of a run walks from the lane's code to the first point and the
last searches the sweep and walks to the center, and each of these can
outlast the bound by that walk and the search, because its first point or
its end always runs. A slice begins with the exit commands of any mode that
may have been left entered (MPR_EXIT, WL_EXIT), moves to its first point and
measures its points. Unless the run has ended, it then sends MPR_EXIT (read
eye only) and ends the slot. The next slice goes on from the next point. The
slice in which a run ends also makes its final move, or the return of a
failed lane to its last-good code, and the next step or attempt starts in
the next slot.

A dropped window (``WIN_DROP``) during a slot ends the slot. Until the slice
has been judged (below) the drop also stops the slice and fails the attempt,
even when the slice has already paused. A run's edge, center and OK
fields take their new values at edge u + S + 4, with u and S as in the
End of a run item below, or one edge before the bound given there when
its final move changes no code. A drop two or more edges before that edge
leaves them as they were, and a later drop finds them written. A step of
the slice that was launched but not strobed completes in the restore
window. The error supervisor then walks the lane to its last-good codes in
its next slot,
which does nothing else, and the retry starts in the slot after that. The
restore window moves only the tracker's interpolators. The lane of the cut
slot is handed back to the tracker before the return and goes to its
working codes with the others. A walk to the
last-good codes that a dropped window cuts, after a failed attempt or for a
fallback, is made again in the next slot, and ``FALLBACK`` is raised once
that walk has ended.

The slot starts, and the slice is judged, a fixed number of edges after
edges that the ports show. A window that drops at or before the edge at
which its slot starts has no slot, and the next slot runs the slice that
was due. A drop after the slice has been judged keeps its outcome, and the
next slot goes on from it. With S the value of ``SETTLE``, and as long as
it is not written while the window is open, the edges are these.

* Start. Let t be the later of the edge that samples the last burst of the
  tracker's last read in the window (the last edge of its arrival window
  when the read expires) and the edge S + 1 after the last rise of
  ``pi_update`` in the window. The slot starts at edge t + 3. When the
  tracker's last read is followed only by returns that change no code, it
  starts at t + 7 after a probe read and at t + 9 after the center check,
  and at t + 6 in a window that tracks no lane.
* Paused read eye. A drop at edge g + 2 or earlier cuts the slot, where g
  is the edge at which its closing MPR_EXIT is taken.
* Paused write eye. A drop at edge d + 5 or earlier cuts the slot, where d
  is the edge at which the last read of its last point retires, or at the
  third edge after the write burst of that point leaves or earlier, if
  that is later.
* End of a run. A drop at edge u + S + 5 or earlier cuts the slot, where u
  is the edge at which ``pi_update`` rises for the last step of the final
  move. A final move that changes no code is judged after the search and
  the table lookups, which the ports do not show. Its bound then lies
  n + 33 edges after that of a pause of the same eye, where n is the number
  of points of the sweep (of a full circle with an eye open at its last
  point, plus the points up to the end of that eye), and one edge later
  for each ``TBL_ENTRY`` read that meets a lookup.

A slice that fails has the outcome of a cut slot either way, so for it the
walk to the last-good codes decides. A drop at edge u + S + 2 or earlier
cuts the walk, where u is the edge at which ``pi_update`` rises for its
last step. A walk that changes no code can be cut up to four edges after
the bound of its slice, or after the start of its own slot. For a point
whose move changed no code, P (section Eye training, Slices) counts from an
edge that the ports do not show, so after such a point the ports cannot
tell whether the slice paused.

The outcome of a retrain is one of these.

* All four steps pass: ``RETRAIN_OK`` is raised, the lane is no longer
  faulty and is tracked again from the next window, and its tracking
  attempt count is 0.
* A step fails in its last attempt: that step falls back and the retrain
  ends. The read steps fall back on read DQS and the write steps on write
  DQ. No step runs after a failed one. The lane stays faulty if it
  was, and is not tracked.

Let N be the number of sweep points of a first attempt (``SWEEP_COUNT``,
0 acting as 1 and values above 128 as 128) and R be ``RETRY_MAX``. An eye
attempt takes ``ceil(N/8)`` to N slices at attempt 0 and 16 to 128 slices
on a retry, because a slice measures one to eight points. A refresh
attempt takes at most 128 slices. One retrain therefore ends within
``2*N + 128*(4*R + 2)`` slots, 2,048 at reset settings, and a tracking
fallback within one slot. Counted in windows, a recovery ends
at most that many windows after the window of its ``LANE_FAULT`` (the first
slice may run in that window or the next), plus one window for every window
without a slot (a restore window or a window ended by a tracker abort),
plus two for every slot cut by a dropped window (the cut slot and the
walk), plus the recoveries of the lanes queued ahead of it.

Recovery status
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - ``RECOV_STATE``
     - value
     - meaning
   * - IDLE
     - 0
     - no retry in a boot and no retrain queued or running
   * - WAIT
     - 1
     - lanes waiting for a retrain or a tracking fallback walk, none in
       progress
   * - RDEYE
     - 2
     - read eye or read refresh of the lane in ``RECOV_LANE``
   * - WREYE
     - 3
     - write eye or write refresh of the lane in ``RECOV_LANE``
   * - FALLBACK
     - 4
     - walk of a fallback, in a boot or in a slot
   * - RETRY
     - 5
     - a boot step in a retry

``RECOV_LANE`` is the lane of the retrain or tracking fallback in progress,
or of the last one. In ``LANE_STATE``, ``TRACKED`` shows the lanes the
tracker may track (all lanes that have not fallen back, are not faulty and
are not queued or being retrained, and none while ``init_done`` is low)
and ``RETRAINING`` the lane of the retrain in progress. A new boot clears
the faulty, queued, fallen-back and center-check state of every lane and
the tracking attempt counts. It does not clear ``LANE_FALLBACK`` or
``PI_FALLBACK``.

Requests during a boot, a retrain or a window
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A boot in DONE is a recalibration, and runs a tone check before it gives up
the current tables.

.. list-table::
   :header-rows: 1
   :widths: 18 26 56

   * - write
     - when
     - outcome
   * - ``CTRL.BOOT``
     - IDLE
     - a boot starts (Boot section)
   * - ``CTRL.BOOT``
     - ``STATUS.BUSY``
     - ignored
   * - ``CTRL.BOOT``
     - DONE, ``STATUS.TONE_LOST`` set
     - refused: ``RECAL_REFUSED`` is raised and nothing else changes
   * - ``CTRL.BOOT``
     - DONE, tone present
     - RECHECK (below)
   * - ``CTRL.RETRAIN``
     - DONE
     - the lanes in ``RETRAIN_LANES`` that are not already queued or being
       retrained are queued, whatever their ``LANE_FALLBACK`` bit and
       ``RECOVER_EN``
   * - ``CTRL.RETRAIN``
     - any other state
     - ignored
   * - both
     - any
     - ``CTRL.BOOT`` is acted on and ``CTRL.RETRAIN`` ignored

In RECHECK (``STATUS.STATE`` 10, ``STATUS.BUSY`` set) the block runs the
short tone check with watchdog 1 and its retries while the mission goes on,
with ``init_done`` high. ``TONE_OK`` is cleared as RECHECK starts.

* The check passes: ``TONE_OK`` is set, every table is marked invalid, and
  in the next cycle ``init_done`` falls and ``STATUS.STATE`` reads CAL. The
  queue is emptied and a slice in progress is stopped as on an expiry
  (section Write leveling, Aborted runs), with the abort in the second
  cycle in which ``init_done`` is low. The slice can therefore still put a
  command on ``trn_req`` up to the second edge after ``init_done`` falls,
  and none after that edge. The exception is a slice whose slot starts at
  the edge at which ``init_done`` falls. It is aborted one cycle later and
  can put its first command, MPR_EXIT, on ``trn_req`` at the third edge.
  The tracker ends a window in progress by the abort rule. The sweep of CAL
  starts only once that window has ended and every interpolator is
  settled, so CAL can show while the window is still granted. A tone lost
  before the sweep starts sends the boot to START, whose moves wait for
  the window in the same way.
* The band or ratio check fails, the tone is lost at any time in RECHECK,
  or watchdog 1 expires in the last attempt: ``RECAL_REFUSED`` is raised with the sticky bit of the
  cause, and the block returns to DONE with its tables, codes, tracking and
  recovery as they were.

Lost tone and parity in mission
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A lost tone raises ``STATUS.TONE_LOST`` within ``LOST_LIMIT`` + 24 cycles
of the last tone edge. ``STICKY.TONE_LOST``, and ``irq`` when enabled, is
raised with it when ``STATUS.TONE_LOST`` has been low at some time since
the last controller reset, and also when a boot meets a lost tone (Boot
section). A tone lost ever since reset shows only in
``STATUS.TONE_LOST``. In mission nothing else follows: no code moves, and
tracking and retrains go on. A recalibration is refused while the tone is
lost and accepted once the tone has returned and passed the check of
RECHECK.

A parity error on a lookup in mission fails its move, which leaves the code
where it is, and raises ``PARITY`` and the interpolator's ``PARITY_PI``
bit. In tracking, the tracking step of that lane fails and is retried in
the next window. In a retrain, the eye run fails on the lane and the
attempt is retried.

Resets
------

.. list-table::
   :header-rows: 1

   * - reset alone
     - effect
   * - ``por_n``
     - everything, including the output stages: codes 0, no strobe pending,
       ``init_done`` low
   * - ``rst_n``
     - every controller-domain register, table valid flags, APB registers
       to reset values. Output stages keep their codes and complete a
       pending strobe once the window is open (``init_done`` low opens it
       two cycles after reset). The tone side sees the request fall and
       returns to idle. A short window it had running is never judged. The
       first short window after the reset is requested once the tone has
       run for eight cycles after the release and a check of the cut
       window, if one runs, has ended. A long window it had running runs on
       until it ends or the next sweep closes it, and that sweep acts on its
       own window. The table SRAM keeps its contents but no table is valid.
       ``pready`` is low as given below the table.
   * - ``tone_rst_n``
     - the tone domain: counts, frequency windows and the activity divider.
       The controller sees the tone as lost. If a boot is in TONE, CAL or
       FINE it ends calibration with ``TONE_LOST`` and goes on to START with
       invalid tables. In RECHECK it refuses the recalibration. At any
       other time it only shows in ``STATUS.TONE_LOST`` and the sticky
       bit.

The tone is lost while its activity toggle (one edge every 8 tone cycles)
has not changed for more than ``LOST_LIMIT`` cycles, or while the tone
domain is in reset.

Count the rising edges of ``clk`` from the rise of ``rst_n`` or ``por_n``,
edge 1 being the first edge after it. The reset synchronizer releases the
controller reset after edge 2, so the APB slave takes its first decision at
edge 3. ``pready`` is low at every edge from the fall of the reset up to and
including edge 3. An access phase that is under way at edge 3, or that
began inside the reset, completes at edge 4 at the earliest. A transfer
whose setup phase ends at edge 3 or later has no wait state.

Shared resources
----------------

.. list-table::
   :header-rows: 1

   * - resource
     - requests that can meet
     - outcome
   * - table port
     - builder write, APB debug read, 13 stepper lookups, engine lookup,
       tracker lookup
     - one access per cycle, in this priority: builder write, debug read,
       lookups in round robin among the requesters; a lookup of an invalid
       table never reaches the SRAM and is answered in the same pipeline
   * - stepper move port
     - a move while a walk or lookup is in progress
     - ``mv_ready`` is low until the stepper is idle; the move is taken
       then, and its first update waits for the settle time of the last
   * - command port
     - write leveling, eye trainer, tracker
     - one owner at a time: the engine of the boot state in a boot; in
       mission the tracker, and the eye trainer during a retrain slot
   * - interpolators
     - boot engines, tracker, retrain
     - each interpolator has one owner at a time; in mission the lanes in
       retrain belong to the retrain and the tracked lanes to the tracker
   * - ``CTRL``
     - a write of ``BOOT`` or ``RETRAIN`` while a boot, a retrain or a
       window is running
     - the register file passes every such write on as a request in the
       next cycle, whatever is running; the outcome is given in the section
       Errors and recovery
   * - a W1C bit
     - a clearing write and the event that sets the bit, in one cycle
     - the bit stays set
   * - a configuration field
     - a write while an engine uses the field
     - the write takes effect as given in the section Configuration changes
   * - APB access during reset
     - any
     - held with ``pready`` low until the reset has been released

Registers
---------

All registers are 32 bits. Unlisted bits read 0 and ignore writes. An
access to an unlisted address completes with ``pslverr`` high, reads 0 and
changes nothing. Every access completes with ``pready`` high in its first
access cycle, except reads of ``TBL_ENTRY``, which insert wait states until
the SRAM read returns. Writes to read-only registers are ignored without
error.

A W1C register clears the bits written as 1 at the end of the access cycle
in which ``pready`` is high, and ignores bits written as 0. An event that
sets a bit in that same cycle wins, so the bit stays set. Only events set
these bits and only writes and resets clear them, so a boot clears none.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 66

   * - offset
     - name
     - access
     - fields (reset value)
   * - 0x000
     - ID
     - RO
     - ``0x504D5201``
   * - 0x004
     - CTRL
     - RW
     - [0] BOOT, write 1 to start a boot, reads 0; [1] RETRAIN, write 1
       to retrain the lanes in RETRAIN_LANES in mission, reads 0; [7:4]
       RETRAIN_LANES, reads 0; [8] WL_EN (1);
       [9] RDEYE_EN (1); [10] WREYE_EN (1)
   * - 0x008
     - STATUS
     - RO
     - [4:0] STATE; [8] BUSY; [9] INIT_DONE; [10] TONE_LOST (live);
       [11] TONE_OK, cleared at boot start and set while the tone
       checks of that boot have passed
   * - 0x00C
     - STICKY
     - W1C
     - [0] BOOT_DONE; [1] TONE_BAND; [2] TONE_RATIO; [3] TONE_LOST;
       [4] TABLE_FAIL; [5] PARITY; [6] PROTO; [7] WL_FAIL; [8] EYE_FAIL;
       [9] WDOG; [10] RETRY; [11] FALLBACK; [12] LANE_FAULT; [13]
       WIN_DROP; [14] RETRAIN_OK; [15] RECAL_REFUSED (all 0). WDOG is
       also set with every bit of WDOG_STATUS, and FALLBACK with every bit
       of LANE_FALLBACK and PI_FALLBACK
   * - 0x010
     - IRQ_EN
     - RW
     - bits as STICKY (0)
   * - 0x014
     - SETTLE
     - RW
     - [7:0] fewest cycles between two strobes of one interpolator (2).
       Every value is taken as written, and values below the rule of
       section Interpolator interface (2 at 80 MHz) do not meet the
       interpolator's settle time
   * - 0x018
     - CAL_CFG
     - RW
     - [3:0] SAMPLE_LOG2 (14), values below 4 act as 4 and above 14 as 14;
       [14:8] MONO_TOL in 1/32 step (64)
   * - 0x01C
     - BAND_MIN
     - RW
     - [16:0] lowest N_S (62,415, a tone of 84 MHz)
   * - 0x020
     - BAND_MAX
     - RW
     - [16:0] highest N_S (74,898, a tone of 70 MHz)
   * - 0x024
     - RATIO_QMAX
     - RW
     - [8:0] QMAX for the long window (256); [24:16] QMAX_SHORT (8)
   * - 0x028
     - RATIO_LIMIT
     - RW
     - [15:0] limit in 2^-16 (655, about 0.01)
   * - 0x02C
     - LOST_LIMIT
     - RW
     - [15:0] cycles without tone activity (64)
   * - 0x030
     - TONE_SHORT
     - RO
     - [16:0] N_S of the last short window, or after a short window
       dropped by watchdog 1 the count reached when it was cut
   * - 0x034
     - TONE_LONG
     - RO
     - [23:0] N_L of the last long window
   * - 0x038
     - TABLE_VALID
     - RO
     - [12:0] valid flag per interpolator
   * - 0x03C
     - FAIL_MONO
     - RO
     - [12:0] monotonic check failed in the last build
   * - 0x040
     - FAIL_GAP
     - RO
     - [12:0] gap check failed in the last build
   * - 0x044
     - FAIL_SPAN
     - RO
     - [12:0] span check failed in the last build
   * - 0x048 to 0x054
     - START_CODE0 to 3
     - RW
     - start index of interpolator n in bits ``[8*(n%4)+6 : 8*(n%4)]`` of
       word n/4 (0)
   * - 0x058
     - TBL_SEL
     - RW
     - [3:0] interpolator of ``TBL_ENTRY`` reads (0)
   * - 0x05C
     - PARITY_PI
     - W1C
     - [12:0] interpolators that met a parity error (0)
   * - 0x080
     - TRN_CFG
     - RW
     - [3:0] WL_VOTES (5), 0 sends no pulse so no edge is found;
       [11:8] WL_CONFIRM (4); [19:16] READS (4), 0 acts as 1
   * - 0x084
     - TRN_LAT
     - RW
     - [7:0] LAT_MIN (4); [15:8] LAT_MAX (32); [23:16] WR_LAT (8)
   * - 0x088
     - SWEEP
     - RW
     - [6:0] SWEEP_FIRST (0); [15:8] SWEEP_COUNT (128), 0 acts as 1 and
       values above 128 as 128
   * - 0x08C
     - TRK_CFG
     - RW
     - [0] TRACK_EN (0); [1] RECOVER_EN, automatic retrain of a faulty
       lane (1); [7:4] SPAN, probe points either side of an edge (1);
       [11:8] TRK_READS, reads per probe point in a window (4), 0 acts as
       1; [15:12] EDGE_SET, bit 0 read left, 1 read right, 2 write left,
       3 write right (0xF); [23:16] HYST in phase units (32, 1/16 step);
       [27:24] ACC, accumulation depth of the pass fractions (4);
       [31:28] PERSIST, decisions in a row that must want the same move
       (1)
   * - 0x090
     - TRK_INTERVAL
     - RW
     - [15:0] WINDOW_INTERVAL, cycles from one ``maint_req`` rise to the
       next (1,000)
   * - 0x094
     - TRK_STATUS
     - RO
     - [15:0] WINDOWS, windows ended since ``init_done`` rose, wrapping;
       [31:16] WIN_LEN_MAX, longest window in cycles from the rise of
       ``maint_ack`` to the fall of ``maint_req``, saturating at 65,535
       (all 0)
   * - 0x098
     - RETRY_CFG
     - RW
     - [1:0] RETRY_MAX (3); [11:8] WL_VOTES of a widened leveling (9),
       0 sends no pulse as in TRN_CFG; [15:12] READS of a widened eye (8),
       0 acts as 1; [19:16] SPAN of a widened tracking probe (4)
   * - 0x0A0 to 0x0B8
     - WDOG0 to 6
     - RW
     - [23:0] cycle budget of watchdog n: 0 calibration sweep and build
       (0xFFFFFF), 1 tone check (0x040000), 2 write leveling (0x100000),
       3 eye trainer (0x100000), 4 tracker window (0x001000), 5 command
       port (0x000400), 6 stepper move (0x004200)
   * - 0x0BC
     - WDOG_STATUS
     - W1C
     - [6:0] watchdog n has expired, set with ``STICKY.WDOG`` (0)
   * - 0x0C0 to 0x0CC
     - LANE_RD0 to 3
     - RO
     - [6:0] WL_EDGE; [14:8] RD_LEFT; [22:16] RD_RIGHT; [30:24] RD_CENTER
   * - 0x0D0 to 0x0DC
     - LANE_WR0 to 3
     - RO
     - [6:0] WR_LEFT; [14:8] WR_RIGHT; [22:16] WR_CENTER; [24] WL_OK;
       [25] RD_OK; [26] WR_OK
   * - 0x0E0
     - LANE_FAIL
     - W1C
     - failing DQ bits of lane L in ``[8L+7:8L]``, set by every MPR or
       pattern read that retires with a mismatch on that bit, and on all
       eight bits by a read or leveling pulse whose burst never came; a
       leveling pulse with its burst sets nothing, and a boot does not
       clear the register (0)
   * - 0x0E4
     - LANE_STATE
     - RO
     - [3:0] TRACKED; [7:4] FAULTY, center check failed in two windows in
       a row and not yet recovered; [11:8] RETRAINING; [15:12]
       CENTER_FAIL, center check failed in the last window (all 0)
   * - 0x0E8
     - LANE_FALLBACK
     - W1C
     - [3:0] lane has fallen back to its last-good codes and is left out
       of automatic retrains until its bit is cleared, set with
       ``STICKY.FALLBACK`` (0)
   * - 0x0EC
     - PI_FALLBACK
     - W1C
     - [12:0] interpolator has fallen back to its last-good code, set
       with ``STICKY.FALLBACK`` (0)
   * - 0x0F0
     - RECOV_STATUS
     - RO
     - [2:0] RECOV_STATE; [5:4] RECOV_LANE; [9:8] ATTEMPT; [23:16]
       DETECT, windows from the first failed center check of the last
       fault to its ``LANE_FAULT`` (all 0)
   * - 0x100 to 0x130
     - CODE0 to 12
     - RO
     - [6:0] raw code (binary); [14:8] index; [23:16] residue;
       [24] BUSY; [25] SETTLED
   * - 0x140 to 0x170
     - WORK0 to 12
     - RO
     - [6:0] working index; [14:8] last-good index
   * - 0x180 to 0x18C
     - TRK_EDGE0 to 3
     - RO
     - tracked edge estimates of lane L in 1/4 step relative to the
       working index of their interpolator, signed, as in section Mission:
       [7:0] read left; [15:8] read right; [23:16] write left; [31:24]
       write right (0)
   * - 0x800 to 0x9FC
     - TBL_ENTRY0 to 127
     - RO
     - entry of index k of interpolator ``TBL_SEL`` as stored in the SRAM,
       also for an invalid table, whose lookups do not use it: [6:0] code;
       [15:8] residue; [16] stored parity bit; [17] parity error. A read
       with ``TBL_SEL`` above 12 completes with ``pslverr``.

Table entries are kept with even parity over code and residue. A lookup
that finds a parity error leaves the code where it is, fails the move of the
engine that asked for it, raises ``PARITY`` and sets the interpolator's bit
in ``PARITY_PI``.

``irq`` is high in exactly the cycles in which a bit of
``STICKY & IRQ_EN`` reads as set. WDOG_STATUS, LANE_FALLBACK and
PI_FALLBACK have no enables of their own and reach ``irq`` through
``STICKY.WDOG`` and ``STICKY.FALLBACK``, which every one of their events
also sets, as PARITY_PI does through ``STICKY.PARITY``. LANE_FAIL does
not reach ``irq``. Clearing a detail bit leaves the sticky bit set, and
clearing the sticky bit leaves the detail bits set.

Configuration changes
~~~~~~~~~~~~~~~~~~~~~

A read-write field reads back the value last written from the cycle after
the write. When the engines see it depends on the field.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - fields
     - a write takes effect
   * - ``CTRL.WL_EN``, ``RDEYE_EN``, ``WREYE_EN``, CAL_CFG, BAND_MIN,
       BAND_MAX, RATIO_QMAX, RATIO_LIMIT, START_CODE0 to 3, TRN_CFG,
       TRN_LAT, SWEEP
     - in the next cycle while ``STATUS.BUSY`` is low. While it is high (a
       boot, RECHECK included) the engines use the values that these fields
       held when it rose, and a write takes effect when it falls.
   * - TRN_CFG, SWEEP in mission
     - as above, and then at the start of the next leveling or eye run,
       which samples them
   * - TRN_LAT in mission
     - as above, and then at once, also for reads in flight, so it is
       written only while ``TRACK_EN`` is clear and no retrain runs
   * - SETTLE
     - at the next move of each interpolator, which takes it when the move
       is accepted. ``CODE.SETTLED`` of an idle interpolator uses it at once
   * - LOST_LIMIT, IRQ_EN
     - in the next cycle
   * - TBL_SEL
     - at the next ``TBL_ENTRY`` read
   * - ``TRK_CFG.TRACK_EN``, ``TRK_CFG.RECOVER_EN``
     - in the next cycle, by the rules of the sections Window protocol and
       Retrain in mission
   * - TRK_INTERVAL
     - sampled when tracking becomes enabled and at each rise of
       ``maint_req``, for the time to the next rise
   * - TRK_CFG (other fields), ``RETRY_CFG.SPAN``
     - sampled for the next tracking window when its preparation starts:
       at the edge after each fall of ``maint_req`` that ends a window while
       ``init_done`` is high, and at the first edge at which tracking is
       enabled and no preparation is running. ``ACC`` sampled after a window
       also acts on the accumulation of that window.
   * - RETRY_CFG (other fields)
     - at the start of the next retry
   * - WDOG0 to 6
     - at the next start of the watchdog, which loads its budget
