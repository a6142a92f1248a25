Design review
=============

The plan was reviewed before any design work by reviewers who had no part in
it and were given only the requirements and the plan. Each finding below was
shown with a failing case. A second reading of the plan later added five more
cases (S1 to S5), and a code review of the finished block with the suite run
once added the C and T rows. The table keeps the case, its severity, what we changed and
the test or run that covers it. Test names are those of the regression list,
and unit tests carry the prefix of their testbench.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 5 35 7 33 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Watchful sleep armed only once in watch-aware. After the first timed
       wake the engine goes back to watch-off with a target already passed,
       so the receiver either stays on or never wakes, and snapshots have
       stopped.
     - high
     - Every receiver-off interval is armed. Watch-on moves to watch-off only
       once the next arm completes, snapshots restart with every arm, the timed
       wake fires once per arm, and the minimum listen window is stated.
     - ``sleep_watchful``
   * - R2
     - Traffic between two power-down acknowledgments. The domain going down
       is reversed while its acknowledgment is still high, counts as done at
       once, the next domain rises early, and the later drop is logged as a
       false fault. Main reset exit has the same shape.
     - high
     - A reversed domain, and one leaving reset with its acknowledgment high,
       stays in flight until the acknowledgment reaches the abandoned level and
       then the new one. The drop between is no fault and the timeout is
       reloaded. The PMU contract is stated.
     - ``ctl_powerdown_traffic``, ``ctl_main_reset``
   * - R3
     - A forced-wake record waits behind a full grant queue, so the wake takes
       tens of thousands of cycles.
     - high
     - The forced-wake flag is taken from valid and flag whatever ready is,
       once per record.
     - ``grant_forced_full``, formal proof of the forced-wake bound
   * - R4
     - Cyclic sleep entered 16 frames after reset at +150 ppm, before the
       ratio settles, gives 30 µs of phase error at wake with the prediction
       marked valid.
     - high
     - The estimator has a lock flag, and cyclic and watchful sleep wait for
       it.
     - ``sleep_after_reset_pos150``, ``sleep_after_reset_neg150``
   * - R5
     - After a 200 ms sleep with the main clock 100 ppm fast, the first stamp
       is about 12,400 cycles off the prediction, which either kicks the ratio
       or causes a false outlier run at every wake.
     - high
     - The prediction reloads from the latest stamp at the first in-sync frame
       after any receiver-off interval or sync loss, with the ratio kept and
       nothing counted.
     - ``sleep_main_error``, ``unit_estimator_sleep_main_error``
   * - R6
     - A sleep request in flight is never acknowledged because sleep-allow was
       revoked. It is retried to the limit, holds back the awake request, and
       its failure pulls the engine out of a later, valid aware state.
     - high
     - A request of another type supersedes the one in flight, and a failure
       moves the engine only while it is still in that mode's aware state.
     - ``ctl_revoke_request``, ``ctl_revoke_at_expiry``
   * - R7
     - The aware timer expires mid-burst, the engine enters asleep and the
       transmitter drops 6 µs into an 8 µs burst that was counted as served.
     - high
     - The scheduler drives a burst-in-progress flag, every low-power entry
       waits for it, and demand is computed in every state.
     - ``grant_burst_aware``
   * - R8
     - A grant with lead equal to the warm-up is reported missed, and the
       block's own latency makes a grant with a large lead miss by 3 cycles.
     - high
     - One lead, from acceptance to start. The warm-up register covers the
       transmitter's lock time and the stated fixed latency, and a grant
       accepted late with enough lead raises demand at once.
     - ``grant_warmup_window``
   * - R9
     - The 200 ms phase sweep at top level is 124 million main cycles per
       sleep, and 18 sleeps cannot run in a ten-minute CI on two cores.
     - high
     - The sweep runs on the timebase core at tick level. The top level runs
       200 ms sleeps at the two extreme offsets in the default build and short
       sleeps elsewhere.
     - ``unit_timebase_core_sweep_200ms``, ``sleep_200ms_pos150``,
       ``sleep_200ms_neg150``
   * - R10
     - An outlier threshold of 8 or 16 cycles blocks the 50 ppm step and the
       acquisition from 150 ppm, because the fallback discards the samples the
       integrator needs.
     - medium
     - The default threshold is 64 cycles, and the default gains (Kp 1/4, Ki
       1/256) come from a loop study.
     - ``unit_estimator_step_up``, ``unit_estimator_step_down``,
       ``unit_estimator_acquire_pos``, ``unit_estimator_acquire_neg``
   * - S1
     - The sleep request is acknowledged only after the early-wake point has
       passed. The timed wake fires in sleep-aware, the engine then enters
       asleep with nothing left to wake it. A sleep-domain reset after arming
       does the same.
     - high
     - The armed flag falls when the timed wake fires, when the sleep domain
       resets and at a new arm. The engine enters a receiver-off state only on
       an arm it made in the current visit, and re-arms when its arm is gone.
     - ``ctl_review_late_ack``, ``sleep_reset_sleep_mid_arm``
   * - S2
     - A grant queued in sleep-aware with a start well beyond the warm-up is
       lost, because the engine enters asleep before the grant's turn-on time
       and the target ignores demand outside doze.
     - high
     - Entry to asleep and watch-off waits while any grant is queued, and
       demand drives the transmitter in listen and watch-on as in doze.
     - ``ctl_review_aware_grant``, ``grant_aware_queued``
   * - S3
     - The warm-up omitted the power-down that a reversed transmitter must
       finish first, so a grant accepted just after demand dropped is missed
       although its lead met the warm-up.
     - high
     - The warm-up is defined to cover the worst remaining power-down plus
       the power-up of the transmit path, the acknowledgment synchronizer and
       the fixed latency. Tests program it that way.
     - ``grant_tx_reversal``
   * - S4
     - The ratio is hardly corrected between successive watchful sleeps, so
       1 ppm/s wander grows to about 10 ppm after 10 s and breaks the 1 µs
       limit.
     - high
     - At the first in-sync frame after each receiver-off interval the ratio
       is corrected by the interval error divided by the ticks since the last
       in-sync strobe, measured on the frame grid so that the main clock's
       error while the receiver was off drops out.
     - ``unit_estimator_wander_sleeps``, ``unit_estimator_wander_main_error``
   * - S5
     - A main reset of 100 cycles is shorter than a sleep tick, so the core
       misses the dropped flag, stays armed, and may take a cleared payload as
       a new arm.
     - high
     - After a main reset the main side keeps its flag low and every crossing
       idle until the core has echoed the low flag for 4 tick increments, and
       the core disarms whenever it sees the flag low.
     - ``sleep_reset_main_short``, ``unit_timebase_core_main_reset``
   * - C1
     - ``ctl_wake_sleep`` reported 821 cycles from the watchdog threshold to
       the first power request after the oscillator stopped, against the
       6-cycle wake bound. The testbench read the last rise of the power-up
       walk about 9,300 cycles after the threshold, and took its reference a
       cycle or two early.
     - none in the design
     - The specification names the cycle the cause starts in (the watchdog
       counter reaching ``WDOG.THRESH``) and gives 3 cycles from it. The
       testbench catches the first rise cycle by cycle.
     - ``ctl_wake_sleep``, ``sleep_osc_stop_wake`` (asleep, listen, watch-off
       and an arm transfer, three builds)
   * - C2
     - ``ctl_review_late_ack`` ran into its 40-million-cycle watchdog. Its
       second round waited for a cumulative acknowledgment count that never
       reached 3, while the engine went on cycling normally.
     - none in the design
     - The test counts acknowledgments per round and checks the arm after the
       acknowledgment, the wake at that arm's point and the phase at the wake.
       A sleep reset between arm and entry is a test of its own.
     - ``ctl_review_late_ack``, ``ctl_review_late_ack_sleep_reset``
   * - C3
     - In doze a wake reverses a transmitter domain in mid power-down. Ready
       was the AND of request and synchronized acknowledgment, so the
       acknowledgment of the abandoned rise read as ready while the PMU was
       still powering down, and a grant could be counted served with the
       transmitter off.
     - high
     - Transmitter ready is high only when every TX domain has its request high
       and has settled (the PMU model idle at the request, the acknowledgment
       equal to it). No other unit forms a domain's state from levels.
     - ``grant_tx_ready_reversal`` (default and maximum builds), proof
       ``tx_ready_up``
   * - C4
     - The 32-bit local time wraps every 6.9 s, so about one 200 ms sleep in 35
       crosses it, but no test could reach the wrap.
     - medium
     - The parameter ``LOCAL_TIME_START`` (0 in every shipped build) moves the
       first value of the local time, and the test build ``wrap`` starts it
       2^23 cycles before the wrap.
     - ``grant_time_wrap``, ``sleep_time_wrap``, ``sleep_est_time_wrap`` (wrap
       build)
   * - C5
     - The engine loaded its state timer from the hold-time register during
       reset, while that register was in reset too, so the first reset edge
       loaded X.
     - medium
     - The state timer resets to 0 and takes the hold time in the first cycle
       after reset. No other unit loads a non-constant value in reset.
     - ``ctl_*`` runs of the three builds, assertion ``hold_start_a``, random-
       start share of ``make test``
   * - C6
     - The assertion sections for the top level, the sequencer and negotiation
       sat in a folder that no module included, so no test ran them, and the
       sequencer's round-trip assertion was two cycles tighter than the 2T + 4
       the proof found after a reset in mid-rise.
     - medium
     - The sections are at the end of their modules and the folder is gone. The
       top level states the four required properties at the ports. One bound,
       2T + 4, stands in the specification, the package, the assertion and the
       proof.
     - every top-level test, proofs ``pwr_bound``, ``forced``, ``negotiation``
   * - C7
     - The APB ready and the request valid could be high in the first cycle of
       a main reset, so a transfer completed, or a request was taken and then
       forgotten, while the logic behind the port was in reset.
     - low
     - ``o_pready``, ``o_pslverr`` and ``o_req_valid`` are gated by the main
       reset.
     - ``ctl_main_reset``, ``ctl_reset_ports_main``, assertions
       ``ready_in_reset_a`` and ``req_idle_in_reset_a``
   * - C8
     - A reset cleared a crossing's toggle in the same edge as its out-of-reset
       flag, and both crossed in two stages. If the flag's synchronizer
       resolved an edge late, the peer took the cleared toggle as a transfer (a
       duplicate arm after a main reset).
     - medium
     - The arm and snapshot toggles cross in three stages, one more than the
       flags. The specification states what each order of reset release at
       power-up and each domain's reset alone does.
     - ``sleep_crossing_late_flag``, which holds a flag's first synchronizer
       flop high for one edge after a reset with a toggle in flight. With the
       old stage count it fails: the engine enters asleep for one cycle on an
       arm the core never took. ``ctl_powerup_*``, ``ctl_reset_ports_*`` and
       ``sleep_late_osc_start`` cover the stated orders
   * - C9
     - With Verilator's random start state the RAM wrapper's write-address
       check fired at time 0, before the first reset.
     - low
     - The wrapper takes the reset, and its check starts at the edge after the
       first reset.
     - random-start share of ``make test``
   * - C10
     - The Makefile named the team simulator as its default and held its
       commands, and the CI script named two of the team tools, so a change of
       tools meant editing files outside the tool folder.
     - low
     - The simulator selection, the tool commands and the check that the
       team tools are installed stand in the tool folder's make include. The
       Makefile and the CI script speak of the simulator and synthesis.
     - ``make check-team-tools`` in CI
   * - T1
     - Synthesis showed -251 ps worst and -57 ns total before repair with 3 ps
       left in its own layout estimate, and the first routed run left three
       endpoints within a tenth of the period.
     - medium
     - Counters step in 4-bit chunks with registered carries, the estimator
       error is added in halves, the grant offsets and the superframe counts
       take registered carries, and synthesis aims at 90% of the period so that
       routing keeps a tenth of it.
     - ``make synth``, ``make pnr``
   * - C11
     - The estimator's lock set after a bare 16-frame run inside the lock
       bound. Below about 45 ppm the phase error never leaves the bound, so the
       lock set with the ratio still a third of the offset off, and the first
       200 ms sleep after a reset woke +940.9 and −910.0 cycles off at
       ±20 ppm (±1,365 at ±30 ppm), against the limit of 622.
     - high
     - The lock run resets to 64 updates, the loop's settling time after a
       50 ppm step, and the specification states it.
     - ``sleep_after_reset_pos150``, ``_neg150``, ``_pos20``, ``_neg20``,
       ``_pos3``, ``unit_estimator_*``
   * - C12
     - A grant decided in the first cycle of a receiver sync loss was served,
       because its TX requests were still high and settled, and the
       transmitter then went down under its burst.
     - medium
     - A record is served only with the transmitter acknowledged, transmission
       allowed and sync present at its decision. Otherwise it is a miss with
       its reason.
     - ``grant_sync_decision``
   * - C13
     - A WARMUP or GUARD write one cycle before an acceptance gave the record
       the new lead limit and turn-on time but the old turn-on window, so
       demand rose at once. The gap window mixed old and new values in the
       same way.
     - low
     - Every check-stage rule takes GUARD and WARMUP from the same cycle, and
       the interface document states which acceptance sees a write.
     - ``grant_config_write``, ``grant_gap_write``
   * - C14
     - The negotiation hand-over had an empty default arm that no head state
       reaches, and the forced-wake proof script held a line that selected no
       assertion.
     - low
     - The orphan state takes the default arm, and the line is gone.
     - proofs ``negotiation`` and ``forced``, ``ctl_neg_*``
   * - T2
     - The reference model took a resend at a frame strobe inside its
       out-of-sync window as unexpected (``ctl_revoke_request`` failed in the
       open simulator only, on a different random acknowledgment delay), it
       counted a retry on a strobe in the cycle of the send that starts the
       interval, and it checked the request port in a main-reset cycle.
     - low
     - The model replays its open choices when the request port disagrees,
       ignores a strobe in the starting cycle as the specification says, and
       skips the port check in reset.
     - ``ctl_revoke_request`` (seeds 1 to 5), ``pair_supersede_at_retry``,
       ``pair_reset_on_port``
   * - T3
     - The cover module's bind left four inputs open (the sleep reset, the APB
       select, the OLT valid and the request valid), so the release-order and
       reset-under-traffic cover points read random values.
     - low
     - The inputs are bound, and the release order is taken from the cycles
       in which each reset is first seen released.
     - ``ctl_powerup_*``, ``ctl_reset_ports_sleep`` in ``make coverage``
   * - C15
     - After a reset the estimator's prediction started at 0 while the stamps
       carry the local time, so the first strobe it took (a reload, usually
       the second in-sync strobe at the port) reported in ``EST_ERR`` the time
       from the reset to the first tick, some 4 sleep ticks, and classified it
       as over the threshold. Nothing was counted.
     - low
     - The prediction starts at the first tick's stamp after a reset, and the
       specification states the reload.
     - ``unit_estimator_restart_pos``, ``unit_estimator_restart_neg``,
       ``sleep_est_start_pos150``, ``sleep_est_start_neg150``
   * - C16
     - Three branches of the negotiation hand-over, for a new request of the
       type already in flight, could not be reached from the ports, so they
       stayed untested.
     - low
     - The type compare and its branches are gone. A proof by induction of the
       engine and negotiation together shows that no request of the head's
       type is handed over while the head is offered or in flight, and the
       same property is an assertion in the unit.
     - proof ``handover``, ``ctl_neg_*``
   * - C17
     - Rows of the interface document's section "Requests that meet" had no
       test, and the ``GAP`` row was checked only to within eight cycles.
     - medium
     - Every row names the test that reaches it, and two rows that the ports
       cannot meet as such say why. The ``GAP`` row is checked to the cycle
       and shows the design one cycle later than the document, which stands
       as a known issue.
     - ``pair_*``, ``grant_gap_cycle`` (known issue)
   * - C18
     - The 200 ms sleeps at the top level ran without wander, and watchful
       sleep ran four intervals, so the wake correction under wander was
       checked at unit level only.
     - medium
     - Both 200 ms sleeps also run with 1 ppm/s of wander, one in each
       direction, and watchful sleep runs eight 200 ms intervals with wander,
       each wake's phase checked against 1 us.
     - ``sleep_200ms_pos150_wander``, ``sleep_200ms_neg150_wander``,
       ``sleep_watchful_wander``
   * - T4
     - The framer model took acknowledgment levels as power state, so its
       sync stayed up while a receive-path domain was powering down.
     - low
     - Sync follows the PMU model's true power state of each receive-path
       domain.
     - every top-level test
   * - C19
     - A ``GAP`` write reached the demand decision one cycle later than the
       interface document gives, because the value passed a register in the
       scheduler before the gap limits were formed from it.
     - low
     - The gap limits add ``GAP`` from the register block's own flop, and the
       turn-on window is formed a cycle ahead so that the gap window of a
       record in its check stage stays a single add.
     - ``grant_gap_cycle``, ``grant_gap_write``, ``grant_config_write``
   * - C20
     - A traffic wake 100 to 4,000 cycles into a cyclic sleep, right after the
       reload of an earlier wake (N = 4 ticks since the last in-sync strobe).
       The wake correction divided an interval error that is off by up to a
       cycle and a half by N, so the ratio moved 13.2 ppm with the lock flag
       still set, and the next 200 ms sleep would have ended about 1,660
       cycles off.
     - high
     - The correction is made only over 32 ticks or more, where one cycle is
       1.65 ppm. A shorter interval's reload leaves the ratio as it was.
     - ``unit_estimator_short_wakes``, ``sleep_short_wakes``
   * - C21
     - Watchful sleep with lock times that put the early-wake point about 4.5
       ticks after the arm's reference tick. The core counted the point down
       only as fast as it caught up the owed ticks, two a tick, so it fired at
       R + 6 instead of R + 5 and the receive path was requested about 19,000
       cycles later than its lock times need.
     - high
     - The comparator adds the steps still owed times the ratio, so the core
       fires at the first tick whose count since the reference reaches the
       point.
     - ``unit_timebase_core_catch_up``, ``sleep_early_point``
   * - C22
     - Power-up with the framer in sync and its first frame sync within half a
       frame of the main reset. The frame timer left reset as if a flywheel
       strobe had just been given, so that sync gave no strobe and every timer
       started in the first frame ran a frame long.
     - medium
     - Until its first strobe after a main reset, the frame timer strobes on
       every frame sync.
     - ``ctl_first_strobe``, ``sleep_reset_main_short``
   * - C23
     - A grant whose start lies 0x80000000 or 0x80000001 cycles after its
       acceptance was queued instead of missed, and the end of a record
       0x7FFFFFFF ahead was forgotten at once, so later records queued behind
       it for 2^31 cycles and were lost without a report.
     - high
     - The past check uses the acceptance time. Stored ends are aged from
       their record's acceptance, a far flag makes an end 2^31 or more cycles
       ahead count as after every start, and an end is forgotten when its age
       passes 2^30.
     - ``grant_far_start``
   * - T5
     - The sleep tests, two control tests and the meeting tests' frame strobe
       start-up ran with the reference model switched off, so engine,
       negotiation and sequencer behaviour around every receiver-off interval
       went unchecked and C22 went unreported.
     - medium
     - The model stays on in every top-level test. It takes oscillator stops
       and sleep-domain resets from the testbench.
     - every ``sleep_*`` and ``wander_*`` test

Every test named in the last column ran in ``make test`` on the released RTL
and passes, and the proofs named there pass in ``make formal``. Tests named
only as groups (``ctl_*``, ``unit_estimator_*``) ran in full.
Rows C15 to C18 and T4 came after the release. Their tests ran in
``make test`` on the RTL before the fix of C19 and pass, except
``grant_gap_cycle``, and the ``handover`` proof passes in ``make formal``.
After that fix, every grant, pair and ctl test of the four builds ran in
``make test`` and passes, ``grant_gap_cycle`` included, and so do the proofs.
Rows C20 to C23 and T5 came after that. Each new test named there fails on the
RTL before its fix and passes after it, and the whole of ``make test`` ran on
the repaired RTL with the model on in every top-level test. Every test named in
those rows passes.
