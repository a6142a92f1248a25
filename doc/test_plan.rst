Rubellite-PSM test plan
=======================

The block is verified from its specification by tests that never look inside
the RTL. A top-level testbench drives every port through behavioral models of
the OLT and framer, the PMU and optics, the UNI queues, the sleep oscillator and
an APB master, and compares what it sees with a transaction-level reference
model in C. Two units, the drift estimator and the sleep timebase core, also
have testbenches of their own, because their error bounds are easier to reach
at tick level. Expected values come from the C model or from the
specification, never from the design.

Testbenches and models
----------------------

==============================  ============================================================
Item                            Content
==============================  ============================================================
``rbl_psm_tb``                  Top level, three builds, every port, the C model checks,
                                the four requirement properties as port-level checks and a
                                cycle watchdog that fails a hung test
``rbl_psm_estimator_tb``        Estimator alone, tick stamps from the oscillator model,
                                frame syncs, receiver-off intervals with main-clock error
``rbl_psm_timebase_core_tb``    Timebase core alone at tick level, arm payloads computed
                                from the drift model
Engine and negotiation model    States, timers, wake ranking, requests, retries, supersede,
                                the timebase fault from the sleep-clock edges
Grant model                     Records, turn-on times, one outcome per record, reasons
Drift and phase predictor       True ratio and frame phase in double precision, error bounds
Sleep oscillator model          Offset, wander, stop and restart in true time (fs precision)
PMU and optics model            Per-domain lock times, the PMU contract, stuck and dropped
                                acknowledgments, the true power state of each domain
==============================  ============================================================

True time is simulation time. The main clock runs at 1,607.510288 ps and takes a
settable error while the receiver is off.

Every top-level test is compared with the model on every cycle from power-up
to its end. No run of the lists turns it off (``+NOMODEL`` is a debugging
switch). An unknown bit in read data or PSLVERR, or on a control output after
the first main reset, fails the test, and so does one in a field while its
valid is high. The testbench reports each
sleep-clock edge with the sleep reset it samples, and the model derives the
timebase fault from these edges by the watchdog and reset rules of the
specification, so a stopped oscillator or a sleep reset needs no help from
the test. While the receiver is out of sync the model takes the frame strobe
in a window around true frame time. With the main clock more than 100 ppm
off, as in the slowed middle of the long sleeps below and in
``pair_snapshot_crossing``, that window no longer holds and the specification
gives no cycle for the strobe. The window then stays open, so the model takes
the design's strobe wherever it falls and checks only that strobes are at least
half a frame apart and what follows from them.

The longer sleep tests run the middle of each receiver-off interval on a main
clock slowed 256 times, from 8 sleep ticks after the entry to 24 ticks before
the timed wake, to keep the runs short. Where a test resets the design or stops
the oscillator in mid-sleep, the last 8 or 16 ticks before that event run at
full speed. The design keeps no time on main cycles across an interval, so
this only stresses that rule. The tests whose checks act on the main clock's
error during the interval (``sleep_main_error``, ``pair_snapshot_crossing``)
and the interval across the local-time wrap keep the main clock at its error
throughout.

Targets
-------

Each target of the requirements is measured by ``make test``, which prints the
figures as ``METRIC`` lines.

===========================================  ============================================
Target                                       How it is measured
===========================================  ============================================
Wake decision in 6 cycles or fewer           Every cause at the ports (traffic, urgent
                                             class, sleep-allow off, mode withdrawn,
                                             operational state lost, forced wake, timed
                                             wake, timebase fault, software wake) to the
                                             first ``o_pwr_req`` change, worst per cause
                                             (``ctl_wake_doze``, ``ctl_wake_sleep``), and
                                             the stopped oscillator in asleep, listen,
                                             watch-off and an arm transfer in all three
                                             builds (``sleep_osc_stop_wake``)
Every grant with lead at least the warm-up   Random grant trains in doze and full power,
has the transmitter enabled by its start     reachable grants counted against the same
                                             lead rule and not served counted; must be 0
                                             (``grant_train``)
Estimator within 2 ppm of the true ratio     Ratio against the drift model at frame 64
within 64 frames of a 50 ppm step            after ±50 ppm steps, and acquisition from the
                                             reset ratio at ±150 ppm
                                             (``unit_estimator_step_*``,
                                             ``unit_estimator_acquire_*``,
                                             ``sleep_est_settle_*``)
Frame phase at wake within 1 µs for sleeps   Sweep of offsets from −150 to +150 ppm with
up to 200 ms, ±150 ppm, 1 ppm/s wander       ±1 ppm/s wander on the core at tick level
                                             (``unit_timebase_core_sweep_200ms``), and
                                             200 ms sleeps at both extreme offsets at the
                                             top level (``sleep_200ms_pos150``,
                                             ``sleep_200ms_neg150``), the same with
                                             1 ppm/s of wander towards zero
                                             (``sleep_200ms_pos150_wander``,
                                             ``sleep_200ms_neg150_wander``), and eight
                                             200 ms watchful intervals from −120 ppm
                                             with 1 ppm/s of wander, each wake checked
                                             (``sleep_watchful_wander``)
===========================================  ============================================

Test groups
-----------

===============  ===================================================================
Group            Tests
===============  ===================================================================
Control          Doze cycle end to end, wake latency in doze and in sleep, revoke in
                 the cycle the aware timer expires, revoke while the sleep request is
                 pending or in flight with re-allow during the retry window, traffic
                 at every point of a power-down with the PMU's round trip,
                 acknowledgment timeouts and dropped acknowledgments on every domain
                 kind, retries exhausted, every register's reset value, access type
                 and side effect, counter writes against increments, unmapped
                 accesses and byte strobes, main reset in mid-traffic with an access
                 in the first cycle after it, each domain's reset alone under
                 traffic on every port with an access at each port in the first
                 cycle after it, the three release orders at power-up, the hold
                 timer counting the strobe of the first frame sync after power-up
                 (``ctl_first_strobe`` in three builds, on the example of the
                 specification's Engine details), a random
                 soak against the model with gaps and backpressure on every port,
                 and the review cases of a late acknowledgment and of a grant
                 queued in the aware state
Grants           Random trains (the target), leads of warm-up − 1, warm-up and
                 warm-up + guard, forced wake with the queue full, backpressure with
                 the queue full, out-of-order and overlapping records, doze gap gating
                 on both sides of the threshold, receiver sync lost mid-burst, aware
                 expiry during a burst in each mode, a grant queued in the aware
                 state, a grant accepted while the transmitter powers down, the walk
                 down reversed by a grant or by a wake with every served start
                 checked against the PMU's true state, and a random train across
                 the local time wrap in the wrap build
Sleep            Cyclic sleep in all three builds, watchful sleep over four intervals,
                 200 ms sleeps at ±150 ppm, the superframe count wrapping during a
                 sleep, the oscillator dying mid-sleep, sleep right after reset at
                 ±150 ppm, repeated sleeps with main-clock error, each domain's reset
                 alone in mid-sleep and mid-arm, a short main reset, the
                 estimator's settling at the top level, the oscillator stopping
                 in each receiver-off and listen state and during an arm transfer,
                 the oscillator starting long after the main reset, and, in the
                 ``wrap`` build, a sleep and the estimator across the local time
                 wrap; 200 ms sleeps and eight watchful intervals with wander, and
                 no estimator outlier after a power-up in each release order, a
                 main reset or a wake at ±150 ppm (``sleep_est_start_*``)
Requests that    Two requests on one register, field, domain, queue or timebase
meet             decision, at the meeting cycle and a cycle either side (``pair_*``
                 and the grant-queue pairs); the last rows checked are in the table
                 below
Estimator unit   Steps, acquisition, outliers and re-initialization, lock rules,
                 ratio load, wakes with main-clock error, wander over 52 sleeps
Timebase core    The 200 ms sweep, superframe wrap, resets of either side, the
                 oscillator stopping, intervals shorter than the wake lead
Register header  The C header against the package and this document's tables
===============  ===================================================================

The pairs on the timebase, the power domains, the grant queue and the status
registers that were checked last have tests of their own. Where a meeting
cycle depends on the sleep clock, the test predicts the next sleep-clock edge
from the one before and the oscillator's offset, and checks afterwards that
the edge fell in the predicted cycle.

============================  ===================================================
Test                          What it checks
============================  ===================================================
``pair_status_read``          ``STATUS.STATE``, ``PWR_STATUS.REQ`` and ``ACK``
                              read across a traffic wake from doze and the TX
                              power-up, each against the port in the read's first
                              access cycle, ``EST_ERR`` across a frame strobe, and
                              ``PHASE_ERR`` read every 4 cycles across a relock,
                              which must show the old value and then the new one
``pair_timed_wake_cause``     traffic or a forced wake meeting the timed wake in
                              asleep and watch-off, with an interval of 0 frames
                              so that the core fires at the first edge after the
                              entry
``pair_timed_wake_aware``     the same in sleep-aware and watch-aware, with the
                              arm given up to a record and firing there
``pair_watch_expiry_arm``     the low-power timer expiring in watch-on in the
                              cycle the next arm is ready, with the oscillator
                              stopped and restarted so that the arm lands where
                              needed
``pair_strobe_relock``        the listen timer counting one strobe per frame
                              across a relock, with the prediction about 120
                              cycles early, late and on time
``pair_snapshot_crossing``    one predicted frame start per frame, with
                              consecutive superframe counts, while snapshot loads
                              move the frame timer back or forward across
                              boundaries (main clock 5 % and 30 % off in either
                              direction while the receiver is off)
``pair_snapshot_reset``       a short main reset in asleep at six successive
                              ticks; the prediction stays invalid until the
                              framer is back in sync, and the next sleep is on
                              time
``pair_arm_given_up``         a record that ends while the first arm crosses, and
                              a burst across the arm becoming ready; the entry and
                              the timed wake follow a fresh arm
``pair_arm_sleep_down``       an arm request moved across the cycle the main side
                              sees a sleep reset; no entry, the armed flag low, a
                              timebase wake, and a checked sleep afterwards
``pair_timeout_flip``         a traffic wake flipping the wanted level of a TX
                              domain held in its power-down, around the cycle its
                              timeout is decided
``pair_drop_at_lower``        a TX acknowledgment dropped around the cycle the
                              walk lowers that domain at doze entry
``pair_sync_tx``              sync lost around the cycle the walk raises the first
                              TX domain and while it rises, and sync back while
                              every TX domain is still powering down
``pair_ack_at_resend``        an acknowledgment acting in the cycle the PLOAM
                              engine takes a resend
``grant_demand_not_allowed``  ``STATUS.DEMAND`` low and no TX request from the
                              turn-on to the start of a record in asleep and in
                              watch-off, and the miss with reason state
``grant_gap_cycle``           ``GAP`` lowered while demand bridges a gap, from
                              2 cycles before to 5 cycles after the write that
                              meets the burst's end, with ``STATUS.DEMAND`` and
                              the TX request's fall checked to the cycle
``grant_watch_off_accept``    a record accepted in the cycle watch-off is entered
                              from watch-aware, and in the cycle before
============================  ===================================================

Three directed tests hold single rules of the estimator, the timebase and the
scheduler at the top level, in all three builds. Their expected values come
from the specification's formulas, the drift model and the grant model.

============================  ===================================================
Test                          What it checks
============================  ===================================================
``sleep_short_wakes``         twelve cyclic sleeps, each ended by traffic 100 to
                              4,000 cycles after the entry (every sixth after
                              40 ticks) and held until the estimator has taken
                              the first in-sync strobe, with the true ratio
                              loaded at a random offset within ±150 ppm.
                              After every wake correction the ratio
                              must lie within 4.8 ppm (the ratio's share of the
                              phase budget) of the drift model's true ratio
``sleep_early_point``         eight watchful intervals of 2 frames whose
                              receive-path lock times put the early-wake point
                              about 0.5 to 7.5 ticks after the arm's reference
                              tick. The timed wake must come on the first tick
                              whose count since the reference times the ratio
                              read back reaches the point, and never on or
                              before the tick the arm lands on. Watch-on must
                              follow that tick's sleep-clock edge by the same
                              count of cycles in every round
``grant_far_start``           records whose start lies 2^31, 2^31 + 1 and
                              2^31 − 1 cycles after their acceptance, each
                              between two near records and followed by 16 more.
                              The first two are past misses reported 2 cycles
                              after their acceptance, and every record after
                              them is served. The third stays queued, and every
                              record after it is an order miss reported within
                              ``GRANT_DEPTH`` + 1 cycles of its acceptance. A
                              second far record is queued behind it, and a
                              record with a lead of 4 a cycle later is an order
                              miss. The grant model checks every outcome and its
                              cycle
============================  ===================================================

The list of runs, with builds and seeds, is ``dv/tests/cases/regress.list``.
Runs that fail and stand in the known-issues list of the README are listed in
``dv/tests/cases/known_issues.list`` and do not fail the suite.

Assertions and proofs
---------------------

Every module ends with concurrent assertions on its handshakes, queues and
invariants, and they run in every test. The four requirement properties are
also proved by SymbiYosys on the units (``make formal``), as the formal
README in ``formal/`` describes.

Mutants
-------

Thirty one-line faults are planted in copies of the RTL and each must be
caught by its test (``make mutants``). The table and the results are in
``dv/mutants/``.

Cover points
------------

Each cover point is one or more cover properties, bound into the top level from
``dv/tb/rbl_psm_cover.sv`` and into every estimator from
``dv/tb/rbl_psm_cover_estimator.sv``. They read the ports and the outputs of
the engine, the sequencer and negotiation, never a unit's internal state.
Names below stand for a group: ``state_*_c`` is one property per engine state.

================================================  ==========================================  ================================
Cover point                                       Test                                        Cover properties
================================================  ==========================================  ================================
Every engine state entered                        ``ctl_soak``, ``sleep_watchful``            ``state_*_c``
Every wake cause recorded                         ``ctl_wake_sleep``                          ``cause_*_c``
Revoke and aware expiry in one cycle              ``ctl_revoke_at_expiry``                    ``revoke_at_expiry_c``
Reversal of a domain in flight                    ``ctl_powerdown_traffic``                   ``reversal_raise_c``,
                                                                                              ``reversal_lower_c``
Timeout and dropped acknowledgment per kind       ``ctl_ack_faults``                          ``timeout_*_c``, ``drop_*_c``
Retry limit reached                               ``ctl_retry_exhausted``                     ``retry_c``, ``retry_limit_c``
Supersede of a request in flight                  ``ctl_revoke_request``                      ``supersede_c``
Every miss reason                                 ``grant_order``, ``grant_sync_loss``        ``miss_*_c``
                                                  ``grant_miss_late``, ``grant_miss_state``
TX reversal in mid power-down before a grant      ``grant_tx_ready_reversal``                 ``tx_reversal_power_down_c``
Reset of each domain under traffic                ``ctl_main_reset``,                         ``main_reset_under_traffic_c``,
                                                  ``ctl_reset_ports_sleep``                   ``sleep_reset_under_traffic_c``
Each release order at power-up                    ``ctl_powerup_*``                           ``powerup_*_c``
Grant queue full                                  ``grant_backpressure``                      ``grant_queue_full_c``
Local time wrap                                   ``grant_time_wrap``, ``sleep_time_wrap``,   ``local_time_wrap_c``
                                                  ``sleep_est_time_wrap``
Sleep oscillator starting after the main reset    ``sleep_late_osc_start``                    none yet
Superframe count wrap in a sleep                  ``sleep_sfc_wrap``                          ``sfc_wrap_in_sleep_c``
Oscillator stop and restart                       ``sleep_osc_dies``                          ``osc_stop_c``, ``osc_restart_c``
Oscillator stop in each sleep state and mid-arm   ``sleep_osc_stop_wake``                     none yet
Arm made after a late acknowledgment              ``ctl_review_late_ack``                     ``timed_wake_before_entry_c``,
                                                                                              ``rearm_after_early_wake_c``
Sleep reset between arm and entry                 ``ctl_review_late_ack_sleep_reset``         none yet
Outlier run re-initialization                     ``unit_estimator_outlier``                  ``outlier_c``, ``outlier_reinit_c``
================================================  ==========================================  ================================

A wake cause counts as recorded when the engine's cause output takes that
value or the engine enters active-held with it. The aware timer for
``revoke_at_expiry_c`` is counted in the cover module from the engine's frame
strobe and ``T_AWARE``, by the timer rules of the specification (Engine
details). A timeout and a dropped acknowledgment are told apart by whether the
synchronized acknowledgment had been high since the request rose.

The release order at power-up is read from the main cycles in which each reset
is first seen released. Releases up to two main cycles apart count as
together, and any wider gap counts as main first or sleep first. The together
stimulus releases the sleep reset 1 ps after the main edge that releases the
main reset, so the two can land in neighbouring cycles, depending on how a
simulator orders that edge's nonblocking update. Sleep first releases the main reset about
15 cycles after the sleep reset, inside the same sleep-clock cycle, which is
why the window is counted in main cycles. A sleep reset counts as under
traffic when it is asserted while the main side runs and a port carries
traffic (an APB transfer, an OLT event, a request, a grant or a miss report)
in any cycle of it. The sleep reset held from power-up in the main-first order
does not count.

Coverage
--------

``make coverage`` runs the regression list in Verilator with line, branch and
user coverage, merges the data of every run over the three builds, the wrap
build and the unit benches, and counts lines and branches of ``rtl/`` only.
The goal is 90 % of the lines and 90 % of the branches. Every run of the list
is measured. A run may be left out only with its measured reason in
``dv/coverage/skip.list``, which lists none at present. The runner starts the
longest runs first, from the seconds in ``dv/coverage/run_times.txt``, so that
the last minutes are not spent waiting on one sleep run. Each coverage run
writes a fresh table of that kind to ``build/coverage/run_times.txt``. Lines
that no simulation can execute (a function evaluated only at elaboration, say)
are listed with their reason in ``dv/coverage/exclusions.txt``, which is the
only place for exclusions. A hole is closed with a test, not an exclusion. A
cover point that is not hit fails ``make coverage`` unless the same file lists
it with its reason.

The report prints the figures per file and in total and each cover point's
hit count, and ``build/coverage/holes.txt`` lists the lines and branches
missed. ``build/coverage/cover_runs.txt`` names the runs that hit each cover
point, read from the data each run writes. Every run of ``make coverage`` also
starts from random register values, as the random-start share of
``make test`` does (``dv/tests/cases/random_init.list``).

In the last ``make coverage`` on the released RTL every run of the list passed
and every cover point of the table above was hit (53 of 53), with 98.4 % of
the lines and 97.4 % of the branches of ``rtl/`` covered. The runs that hit
each point are those in ``build/coverage/cover_runs.txt``; the table names one
or more of them. Not run: gate-level simulation beyond ``make gatesim``, and
the minimum and maximum builds outside simulation.
