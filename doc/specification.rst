Rubellite-PSM specification
===========================

Rubellite-PSM is the power-saving controller of a 50G-class PON ONU. It decides
when the optics and SerDes may doze or sleep, sequences their power domains,
keeps downstream frame time on the 32.768 kHz sleep clock while the receiver is
off, and turns the transmitter on ahead of every upstream burst it can reach.
The ports and registers are specified in the Rubellite-PSM interface document.
This document describes what the block does with them.

Clocks and time
---------------

The main clock ``i_clk`` runs at 622.08 MHz in every state. A downstream frame
is 125 µs, which is 77,760 main cycles. While the CDR is locked the main clock
is traceable to the OLT. While the receiver is off the SoC feeds it from a local
reference that may be off by up to ±100 ppm, so we never carry downstream time
on main cycles across a receiver-off interval.

The sleep clock ``i_sleep_clk`` is an always-on 32.768 kHz oscillator with an
offset of up to ±150 ppm and a wander of up to 1 ppm/s. Only the sleep timebase
core runs on it. A sleep tick is one period of the sleep clock. The ratio of
main cycles per tick is nominally 18,984.375. It is held as an unsigned fixed
point number with 15 integer and ``FRAC_WIDTH`` fraction bits, and software sees
it as 15.32.

The local time ``o_local_time`` is a free-running 32-bit count of main cycles,
zero at the first cycle after the main reset, wrapping at 2^32. The top-level
parameter ``LOCAL_TIME_START`` sets that first value instead. It is 0 in every
shipped build, and only the test build ``wrap`` moves it, so that a simulation
reaches the wrap. Grant start times are given in the local time. All
comparisons of local times are modular: time ``a`` is before ``b`` when the
32-bit difference ``b - a`` read as signed is positive.

The frame strobe is a one-cycle internal pulse at every frame start. While the
framer is in sync it follows ``i_frame_sync`` by two cycles. There is exactly
one strobe per frame, also when sync is regained: a frame sync that arrives
within half a frame after a flywheel strobe belongs to the frame of that
strobe and gives no second strobe, and a flywheel strobe due within half a
frame after a frame sync is dropped. Otherwise the frame
timer flywheels on 77,760 cycles from the last frame start or from the last
timebase snapshot. The main reset gives no strobe. The frame timer counts from
the first cycle after the reset, and its first flywheel strobe comes 77,760
cycles later. A frame sync that comes before that strobe always gives a strobe
of its own, however soon after the reset it comes. Every timer of the engine
and of negotiation counts frame strobes. A timer started with the value N
expires at the N-th frame strobe after it is started. N = 0 expires in the
cycle after it is started.

Parameters
----------

=================  ==========  =======  =============================================
Parameter          Range       Default  Meaning
=================  ==========  =======  =============================================
``GRANT_DEPTH``    8 to 32     16       Grant records the queue holds
``NUM_CLASSES``    4 to 16     8        Watched ingress classes
``NUM_DOMAINS``    4 to 8      6        Power domains
``FRAC_WIDTH``     24 to 32    32       Fraction bits of the ratio and frame phase
``DOMAIN_KIND``    see below            Kind of each domain
=================  ==========  =======  =============================================

Domains are indexed in dependency order, lowest first. Each has a kind: PLL and
SERDES serve both paths, RX and CDR serve the receive path, TX is the
transmitter. The three shipped builds are:

=========  ==========================================================  =====  =======  ====
Build      Domains 0 upward                                            Depth  Classes  Frac
=========  ==========================================================  =====  =======  ====
minimum    PLL, RX, SERDES, TX                                         8      4        24
default    PLL, RX, CDR, SERDES, SERDES, TX                            16     8        32
maximum    PLL, PLL, RX, CDR, SERDES, SERDES, TX, TX                   32     16       32
=========  ==========================================================  =====  =======  ====

The receive path is every domain that is not TX. The transmit path is every TX
domain.

Power states
------------

The engine holds ten states. Each has a power target, and every transition
takes one cycle.

================  =============  ==========================================
State             Target         Transmitter
================  =============  ==========================================
active-held       full           on while in sync
active-free       full           on while in sync
doze-aware        full           on while in sync
doze              receive path   on demand, while in sync
sleep-aware       full           on while in sync
asleep            off            off
listen            receive path   on demand, while in sync
watch-aware       full           on while in sync
watch-off         off            off
watch-on          receive path   on demand, while in sync
================  =============  ==========================================

Transmission is allowed in every state except asleep and watch-off. The
receiver is off in asleep and watch-off. These two are the receiver-off states,
and a stay in one of them is a receiver-off interval.

Normal operation
~~~~~~~~~~~~~~~~

The engine leaves reset in active-held and starts the hold timer with
``T_HOLD``. When it expires the engine moves to active-free.

In active-free the engine looks at the preferred mode ``CTRL.MODE``. It moves to
that mode's aware state, and hands a request of the mode's type to negotiation,
in the first cycle in which all of these hold:

* power saving is enabled (``CTRL.PS_EN``),
* the mode is allowed by the OLT (its bit of the sleep-allow mask),
* no wake cause is pending (see below),
* for cyclic and watchful sleep, the estimator is locked and there is no
  timebase fault.

A ``CTRL.MODE`` of 3 selects no mode, and the engine stays in active-free.

In the aware state the aware timer runs for ``T_AWARE`` frames. The engine
moves on to the mode's low-power state once every condition below holds:

* the aware timer has expired,
* the last request acknowledged by the OLT is the mode's request and no request
  has been handed to negotiation since,
* no burst is in progress,
* for cyclic and watchful sleep, no grant is queued and the current interval is
  armed (see Arming).

For cyclic and watchful sleep the engine asks the timebase to arm the coming
receiver-off interval as soon as the first three conditions and "no grant
queued" hold, and then waits for the armed flag.

The low-power states behave as follows.

* doze: the receive path stays on and the transmitter follows grant demand. The
  low-power timer runs for ``T_LOWPOWER`` frames from entry, and at its expiry
  the engine returns to doze-aware. It goes back to doze when the doze-aware
  exit conditions hold again. No new request is sent, because the OLT's
  acknowledgment still stands.
* cyclic sleep: asleep lasts until the timed wake, and the engine moves to
  listen. The receiver-off interval is ``T_LOWPOWER`` frames long. Listen keeps
  the receive path on for ``T_LISTEN`` frames from the timed wake, and then the
  engine returns to sleep-aware, where the aware timer runs again. No new
  request is sent.
* watchful sleep: watch-off lasts until the timed wake, and the engine moves to
  watch-on. The receiver-off interval is ``T_SLEEP`` frames long. In watch-on the
  listen timer runs for ``T_LISTEN`` frames. When it has expired, and no burst
  is in progress and no grant is queued, the engine arms the next interval and
  moves to watch-off once it is armed. The low-power timer starts with
  ``T_LOWPOWER`` frames when the engine first enters watch-off from watch-aware.
  When it has expired and the engine is in watch-on, the engine returns to
  watch-aware instead of arming another interval.

Wake causes
~~~~~~~~~~~

Each wake cause belongs to one of three ranks, forced before remote before
local.

==============  ========  ==========================================================
Cause           Rank      Condition
==============  ========  ==========================================================
forced          forced    a grant record with the forced-wake flag is offered
remote          remote    the sleep-allow mask no longer holds the current mode's
                          bit (sleep-allow off, mode withdrawn, operational state
                          lost)
traffic         local     a class occupancy over its threshold, or the urgent class
                          not empty
software        local     ``CTRL.SW_WAKE`` written with 1, or ``CTRL.PS_EN`` low
timebase        local     a timebase fault, in the cyclic and watchful states only
==============  ========  ==========================================================

In any aware or low-power state a pending cause moves the engine to active-held
in the next cycle, restarts the hold timer and hands an awake request to
negotiation. The cause of highest rank present in that cycle is recorded in
``CAUSE`` and counted. Within the local rank traffic comes before software,
and software before timebase. A forced wake in active-held or active-free moves
the engine to active-held and restarts the hold timer, with nothing recorded or
counted. In active-free a pending traffic, remote or timebase cause blocks
entry to the mode it concerns.

A failed sleep request (see Negotiation) moves the engine to active-held only
while it is still in that mode's aware state. The engine records the cause as
request failure and hands no awake request to negotiation.

When the OLT revokes sleep-allow in the same cycle as the aware timer expires,
the revoke wins: the engine goes to active-held, not to the low-power state.

Engine details
~~~~~~~~~~~~~~

A few rules fix the engine's behaviour cycle by cycle.

* A timer expires in the cycle of its N-th frame strobe after the cycle it was
  started in. A strobe in the starting cycle does not count.
* After reset the hold timer is started with ``T_HOLD`` in the first cycle. No
  frame strobe can fall in that cycle, because the frame timer leaves reset
  with the engine, so the first strobe after reset counts. With the framer in
  sync before the first flywheel strobe, the hold timer expires at the strobe
  of the ``T_HOLD``-th frame sync after the reset, and the engine is in
  active-free one cycle later. For example, with ``T_HOLD`` at 8 and frame
  syncs at local times 20,000 + k x 77,760, the eighth sync comes at 564,320,
  its strobe at 564,322, and active-free at 564,323.
* The request to negotiation is a one-cycle pulse in the first cycle of the new
  aware or active-held state. No request is sent on the moves from doze to
  doze-aware, listen to sleep-aware, or watch-on to watch-aware.
* An arm is issued only while no arm transfer is in progress. If the arming
  conditions lapse before entry (a burst, a queued grant, a cause), the arm is
  given up, and a fresh one is made when they hold again, so every
  receiver-off interval starts at its own arm. An arm that fired or was lost
  before entry is replaced in the same way.
* In watch-on the engine returns to watch-aware as soon as the low-power timer
  has expired, without waiting for the listen window.
* A software wake pulse in active-free blocks entry in that cycle.
* ``CTRL.MODE`` is read only in active-free. The remote cause and the
  timebase cause look at the mode of the current state.
* A request failure and a wake cause in the same cycle: the cause wins.
* The wake and entry events (counters and interrupts) pulse in the first
  cycle of the new state. Low-power entries are counted on doze-aware to doze,
  sleep-aware to asleep and watch-aware to watch-off. Watch-on to watch-off is
  not counted.

Wake latency
~~~~~~~~~~~~

From a wake cause at the ports to the first change of ``o_pwr_req`` takes at
most 6 cycles. The design takes the counts below. The change is the reversal of
a domain in flight or the request of the first domain allowed to rise. A TX
domain also waits for receiver sync.

=====================================  ======  ========================================
Cause                                  Cycles  Stages
=====================================  ======  ========================================
traffic, urgent class                  4       input flop, compare flop, engine, request
sleep-allow off, mode withdrawn,       4       input flop, allow-mask flop, engine,
operational state lost                         request
forced-wake flag                       3       input flop, engine, request
oscillator stopped                     3       fault flop, engine, request
timed wake, timebase fault, software   2       from the synchronizer or register
                                               output: engine, request
=====================================  ======  ========================================

The stopped oscillator has no port of its own. Its cause starts in the cycle in
which the watchdog counter reaches ``WDOG.THRESH`` (see Oscillator watchdog),
and the bound counts from that cycle. A wake that changes no domain's wanted
level has no request change to measure. This happens in an aware state, where
the target is already full, and in listen or watch-on with every domain already
at its full-power level or the transmitter waiting for receiver sync. The
engine is then in active-held 2 cycles after the cause starts.

The forced-wake flag is taken from ``i_grant_valid`` and ``i_grant_forced``
whether ``o_grant_ready`` is high or not, once per record, so a full grant queue
never delays it. A record counts once from the first cycle it is offered until
it is accepted.

Power sequencer
---------------

The sequencer turns the engine's target into one request level per domain. The
wanted level of a domain is:

=============  =========================  ===================================
Target         receive-path domain        TX domain
=============  =========================  ===================================
full           1                          receiver sync
receive path   1                          transmitter demand and receiver sync
off            0                          0
=============  =========================  ===================================

Receiver sync here is ``i_rx_sync`` registered once. Every acknowledgment
passes a two-flop synchronizer before the sequencer uses it.

The PMU contract is as follows. The PMU samples each request on ``i_clk``. When
a domain is idle and its request differs from its state, it starts a transition
and finishes it whatever the request does meanwhile. The acknowledgment is the
domain's state, and it changes only at the end of a transition.

Normally one transition is in flight at a time. When none is, the sequencer
picks the highest domain whose request must fall, or else the lowest domain
whose request must rise, and changes its request. The transition ends when the
synchronized acknowledgment equals the request. Raising in ascending and
lowering in descending index order keeps the dependency order, because every
lower domain has finished before a higher one starts.

Each transition loads the domain's ``TIMEOUT`` register, counted in main cycles.
If it runs out, the domain's fault bit is set, the timeout is counted and
interrupts, the request level is kept, and the walk moves on. A domain that
timed out counts as finished. If the synchronized acknowledgment of a finished
domain with its request high falls, that is a dropped acknowledgment: the fault
bit is set, it is counted and interrupts, and the request stays high.

When the wanted level of the domain in flight flips, its request reverses in the
next cycle. This reversal is the first power request of a wake. The PMU will
finish the transition it has started, so the domain stays in flight until its
acknowledgment has reached the abandoned level and then the new level. The
acknowledgment passing through the abandoned level is expected and is no fault.
The timeout is reloaded at the reversal and again when the abandoned level is
reached.

Transmitter requests are ANDed with registered receiver sync at the output flop.
When sync drops, every TX request falls in the next cycle whatever the walk is
doing, and each such domain is tracked as a transition of its own with its own
timeout. This is the one case in which more than one transition is in flight.

During the main reset every request is low. Each domain whose acknowledgment is
still high then has a transition in flight downward, which the PMU finishes.
For the first three cycles after reset the sequencer changes no request while
the synchronizers fill. It then treats every domain whose synchronized
acknowledgment is high as in flight downward, waits for each to fall (with its
timeout), and only then raises domains in order.

The transmitter is acknowledged (for the grant scheduler) when every TX domain
has its request high and has settled there, meaning that the acknowledgment of
its latest rise has arrived. A plain rise is acknowledged in the cycle its
synchronized acknowledgment rises. After a reversal in the middle of a
power-down, the acknowledgment is still high from the abandoned rise while the
PMU powers the domain down, and that does not count. The transmitter is
acknowledged only once the acknowledgment has fallen and risen again, even if
the domain timed out meanwhile.

The sequencer's cycle-level rules are these.

* A transition ends when the sequencer's own model of the PMU contract, run
  on the synchronized acknowledgment and on the request as the PMU saw it,
  shows the domain idle at its request. For a plain transition that is the
  synchronized acknowledgment equal to the request.
* Each domain has its own timeout counter. It is reloaded at every request
  change and at every acknowledgment change while the domain is in flight, so
  each leg of a round trip gets the full timeout. The fault pulse comes
  ``TIMEOUT`` + 1 cycles after the request change shows on ``o_pwr_req``.
* Every transition ends, acknowledged or timed out, within 2 x ``TIMEOUT`` + 4
  cycles. We count from 1 in the first cycle that shows the latest request
  change on ``o_pwr_req`` (or the first cycle of a take-down) up to the last
  cycle in flight. A transition that starts with the PMU idle at the old level
  ends within ``TIMEOUT`` + 1. The 4 cycles beyond the two timeouts come from a
  leg that the PMU started before the request change, such as a rise cut off by
  a main reset, because its end still reloads the timeout. With the reset
  value of ``TIMEOUT`` (124,416) the bound is 248,836 cycles, or 400 µs.
* A domain is settled in cycle n when its synchronized acknowledgment equals
  its request, the request is the same in cycles n - 2, n - 1 and n, and the
  PMU model is idle. The model is busy in cycle n if the synchronized
  acknowledgment did not change in cycle n and either the model was busy in
  cycle n - 1 or the request in cycle n - 3 differed from the synchronized
  acknowledgment in cycle n - 1. When cycle n - 1 is one of the three quiet
  cycles after reset, the model counts as busy in it if the synchronized
  acknowledgment was high then. The transmitter is acknowledged in cycle n
  when every TX domain has its request high and is settled in cycle n.
* After a timeout or a dropped acknowledgment the domain counts as finished
  until it settles or its request changes. Faults found in the same cycle are
  all counted, one per cycle, from a backlog of up to 63.
* When several domains are in flight after a sync drop, a domain reverses up
  only if nothing below it is in flight or still has to rise, and down only if
  nothing above it is.
* No request changes in the first three cycles after reset, so the earliest
  change is in the fifth cycle. After that, any domain not in flight whose
  request is low and whose acknowledgment is high is taken down first, as
  after a reset. A rise that the PMU started before the reset and that has not
  yet moved its acknowledgment cannot be seen, so the order can be broken
  briefly after a reset.
* The request flop changes in the cycle after the target changes, and the walk
  picks the next domain in the cycle the previous transition ends.

Negotiation
-----------

OLT events arrive on a valid/ready port that is ready in every cycle out of
reset. Each accepted event is registered, and acts in the following cycle.

================  ===========================================================
Event             Effect
================  ===========================================================
sleep-allow on    the sleep-allow mask becomes the event's mask
sleep-allow off   the mask becomes 0
acknowledgment    if a request of the same type is in flight, it is
                  acknowledged; otherwise it is ignored and counted as mismatched
operational       the mask becomes 0, the request in flight and the pending
state lost        request are dropped without a count, and no acknowledgment
                  stands any longer
================  ===========================================================

Sleep-allow is off after reset. The mask has one bit per mode (doze, cyclic,
watchful).

Requests go to the PLOAM engine on a valid/ready port. Negotiation holds one
request in flight, sent and waiting for its acknowledgment, and one pending,
waiting to be sent. The pending request is offered when nothing is in flight,
and goes in flight when the PLOAM engine takes it. A new request from the engine
replaces the pending one. If a request is in flight, the new request supersedes
it: retries stop, the old request is counted as superseded, and the new one is
sent next.

Negotiation does not compare the type of a new request with the one at the
head. The engine never hands over a request of the type that is on the port or
in flight. An awake request comes only on a wake from an aware or low-power
state, and that state was entered with a mode request, which replaced the
awake one. Two mode requests come in a row only when the first has failed, and
the failure leaves nothing in flight. For example, a doze request that fails
sends the engine to active-held, and the next doze request from active-free
finds negotiation idle. This is proved for the engine and negotiation together,
and checked by the simulator in every top-level test.

A request in flight that is not acknowledged within ``RETRY.INTERVAL`` frames
of being sent is sent again and counted as a retry, up to ``RETRY.LIMIT``
times. When the interval after the last send runs out, the request fails: it is
counted, it interrupts, and the engine is told its type. A matching
acknowledgment records the type as the last acknowledged request. That record is
cleared whenever the engine hands over a new request.

A request offered on the port cannot be withdrawn, except by the main reset,
which takes it off the port at once. If it is replaced, dropped
by operational-state loss, or superseded while on the port, it is still sent
and then forgotten, so its later acknowledgment counts as mismatched. A
supersede wins over a retry interval that expires in the same cycle, and
operational-state loss applies before a new request of the same cycle. A
request waits in the pending slot only behind such a forgotten request, and is
offered once the PLOAM engine has taken it. A retry is counted when the
interval expires, and the next interval starts when the resend is taken. The
retry settings are read live.
The sleep-allow mask changes two cycles after the event at the port, and
outcome pulses come one cycle after the deciding cycle.

Wake-on-traffic detector
------------------------

Each class's 16-bit occupancy is registered at the port, compared with its
threshold, and the result is registered. A class wakes when its occupancy is
greater than its threshold, so a threshold of 0xFFFF never wakes. The urgent
class, when enabled, wakes when its occupancy is not zero. The traffic level is
the OR of all classes and goes to the engine exactly two cycles after the
occupancy changes at the port. The level blocks entry to low-power states while
it is high, and is a wake cause in every aware and low-power state. Thresholds
and the urgent class index above ``NUM_CLASSES`` - 1 have no effect.

Timekeeping
-----------

Tick stamps
~~~~~~~~~~~

The timebase core counts sleep ticks in a 16-bit Gray counter that the main side
synchronizes. The main side stamps each increment with the local time. The
two to three cycle synchronizer delay cancels in the ratio, and we subtract it
once when we form an anchor.

Estimator
~~~~~~~~~

The estimator predicts the stamp of the next tick by adding the ratio to the
last prediction at each tick. After a reset the prediction starts at the stamp
of the first tick. At each frame strobe while in sync it takes the phase error
e of the latest tick, the stamp minus its prediction, in cycles.

* When ``|e|`` exceeds ``EST_OUTLIER.THRESH`` (default 64 cycles) the sample is
  rejected and counted. ``EST_OUTLIER.RUN`` rejections in a row re-initialize the
  prediction from the latest stamp, keep the ratio, clear the lock flag and
  interrupt.
* Otherwise the ratio gains Ki·e and the prediction Kp·e. Kp and Ki are
  unsigned 0.16 fractions (default 1/4 and 1/256). The multiplies are serial
  and finish within the frame.

The first in-sync frame strobe the estimator takes after a reset, a
receiver-off interval, a loss of sync, a timebase fault or a ratio load is a
reload. The estimator measures e, then reloads the prediction from the latest
stamp with nothing counted, and the next in-sync strobe is an ordinary update.
After a reset, with no ratio loaded, both strobes see the error of the reset
ratio (18,984.375) alone. Each e is S1 - (S0 + n x 18,984.375), rounded half
up, where S1 is the stamp of the latest tick, S0 is the stamp of the first
tick for the reload and the stamp the reload used for the update, and n is the
number of ticks from S0 to S1. At ±150 ppm the reset ratio is off by about
2.85 cycles per tick, so the update sees about 12 cycles over a frame, well
inside the outlier threshold, and no outlier is counted after a start.

After a receiver-off interval the reload also corrects the ratio, so that
wander accumulated over many sleeps is removed. The correction is the interval
error divided by the ticks N since the last in-sync strobe the estimator took.
The interval error is e less the local time between those two strobes, reduced
modulo 77,760 into the range -38,880 to +38,880. Because whole frames lie
between two in-sync strobes, the main clock's drift while the receiver was off
drops out, and only the error of the ratio remains. Both divisions are serial.
No correction is made when no strobe was taken since reset, a freeze or a load,
when N is 0 or saturated, or when the correction exceeds
``EST_OUTLIER.THRESH`` cycles per tick.

The estimator's cycle-level rules are these. It takes its frame strobe from
``i_frame_sync`` registered once, one cycle after the port, and the cycle
counts below start there. The 64 frames of the settling target count from the
first in-sync strobe the estimator takes, which at the top level is the
first one after the first tick. The error e is rounded half up, and
``EST_ERR`` shows it 2 cycles after the strobe. The outlier and lock
decision follows 4 cycles after the strobe and the ratio changes 39 cycles
after it (the wake correction about 106 cycles after it). A tick less than 2
cycles before a strobe counts as after it. Strobes are ignored until the first
tick after reset and while an update is running. A rejection or a reload
restarts the lock run, and an accepted update or a reload restarts the outlier
run. A run setting of 0 acts as 1. A loaded ratio is truncated to
``FRAC_WIDTH`` fraction bits, and the prediction restarts at the next in-sync
strobe. The ratio saturates at 0 and at its largest value. Ticks keep
advancing the prediction while the estimator is frozen.

The lock flag sets after ``EST_LOCK.RUN`` accepted updates in a row with ``|e|`` at
most ``EST_LOCK.BOUND``. It clears on reset, on a timebase fault, on an outlier
re-initialization and on a ratio load. The engine enters cyclic and watchful
sleep only while it is set. Software may load a stored ratio (``RATIO_LOAD``);
the loaded ratio replaces the current one at once and the prediction restarts.

With the default gains the ratio settles within 2 ppm of the true ratio within
64 frames of a 50 ppm step, and acquires from the reset ratio at ±150 ppm.

The default run of 64 updates is that settling time, so the first sleep after
a reset starts from a settled ratio. The bound alone does not show settling. Near the nominal ratio e stays within 8 cycles from the first
strobe, and a run of 16 then locked at +20 ppm with the ratio still 7 ppm off,
which is about 940 cycles of phase error after a 200 ms sleep.

Arming
~~~~~~

Every receiver-off interval is armed by one transfer to the core: in the aware
state before asleep or watch-off, and in watch-on before each further watch-off.
An arm carries the early-wake point. While the framer is in sync it also
carries the anchor (the tick count, the SFC and the frame phase at that tick)
and the ratio. Otherwise the core keeps its running prediction.

The early-wake point is the interval's end minus the sum of the receive-path
``LOCK_TIME`` registers, minus the drift guard (interval frames times
``DRIFT_GUARD`` cycles per frame, 8.8 fixed point, default 150 ppm of a frame),
minus one tick. The interval starts at the arm. An interval shorter than its
wake lead fires at once and is spent with the receiver on.

The armed flag rises when the transfer completes. It falls at a new arm
request, in the cycle the timed wake is reported (so the engine never enters a
receiver-off state on an arm that has fired), and when the sleep domain resets.
The timed wake fires once per arm. A timed wake that arrives in any state other
than asleep or watch-off is ignored.

Core prediction
~~~~~~~~~~~~~~~

The core advances a frame-phase accumulator by the ratio at every tick, wrapping
the phase at 77,760 cycles and carrying into a 51-bit superframe count that wraps
at 2^51. From each arm until the framer regains sync it publishes a snapshot
(tick count, SFC, phase) about every four ticks. The main side loads the frame
timer from each, aligned through the tick stamps, so the frame timer drives
``o_pred_frame_start`` and ``o_pred_sfc`` with ``o_pred_valid`` high. A listen
window must cover the receive-path lock times, sync acquisition and about five
ticks for the next arm.

At the first frame sync after a receiver-off interval the frame timer records
the signed phase error of the prediction: the cycle of the actual frame start
minus the cycle of the nearest predicted frame start. It is shown in
``PHASE_ERR`` and interrupts. The target is an error within 622 cycles (1 µs)
for sleeps up to 200 ms at any offset within ±150 ppm and wander up to 1 ppm/s.

Phase budget for a 200 ms sleep (6,554 ticks, 124.4 million cycles): 622
cycles. A ratio error of 2 ppm costs 249 and 1 ppm/s wander costs 12. The anchor
and stamps cost 3, and 100 ppm of main-clock error over one snapshot interval
costs 8, which leaves about 4.8 ppm for the ratio.

Timebase details
~~~~~~~~~~~~~~~~

The rules below fix the timebase to the cycle.

* Stamps. A tick edge lies 2 to 3 cycles before its stamp (2.5 on average),
  and the stamp reaches the estimator one cycle after the stamped cycle.
* Arm payload. An arm carries a wake enable, the early-wake point, a
  reference tick (the last stamped tick at the arm), and, when in sync, an
  anchor (SFC and phase at the reference tick, and the ratio). The phase is the
  frame timer's count at the stamp minus 2.5 cycles. A transfer with the wake
  enable low carries an anchor alone, which re-anchors the core after a
  sleep-domain reset once the framer is in sync.
* Early-wake point. It is counted in whole cycles after the reference tick:
  interval frames times 77,760, plus the cycles from the reference stamp to the
  arm plus 3, minus the ratio's integer part plus 1, minus the receive-path lock
  times, minus the drift guard rounded down plus 1. A negative result fires at
  once.
* Firing. The core fires at the sleep edge of tick R + n, where R is the
  reference tick and n is the smallest count of ticks whose product with the
  ratio is at least the early-wake point. The ratio is taken with all its
  ``FRAC_WIDTH`` fraction bits, from the arm when it carries an anchor and
  otherwise the one the core already holds. An arm lands on the sleep edge of
  tick R + 4 to R + 6, and the core never fires on that edge, so a point
  already reached there fires on the next tick. For example, with the ratio at
  18,984.375, an early-wake point of 85,429 cycles (about 4.5 ticks) and an arm
  landing at tick R + 4, the core fires at tick R + 5. The prediction catches
  up the ticks past R at two per tick, and the firing does not wait for it.
* Arm timing. The armed flag rises 3 to 4 ticks after the request. A request
  while the sleep domain is down ends the transfer at once with the flag low. A
  new request supersedes one in progress.
* Snapshots. The first snapshot follows the catch-up, then one every 4 ticks.
  Snapshots stop at the first tick on which sync is seen again after the arm. A
  snapshot loads the frame timer with its phase plus the cycles since the
  snapshot's stamp plus 3, and a load that crosses a frame boundary still gives
  exactly one strobe per frame.
* Prediction valid is set by a frame sync in sync or by a snapshot of an
  anchored arm, and cleared by any timebase fault and by either reset. The
  phase error is recorded only while the prediction is valid and there is no
  fault. ``o_pred_frame_start`` follows the frame timer's strobe.
* Link. After a main reset the main side raises its flag after 4 tick
  increments in a row that each come with the core's flag high and its echo of
  the main flag low. A low core flag, a high echo or a jump of the count
  restarts the count. The core disarms whenever it sees the main flag low.
  Until the main flag is up nothing from the core is used: no tick or stamp
  reaches the estimator, the watchdog is held, no fault is raised, and an arm
  request ends at once with the armed flag low. An oscillator that never
  starts, or a sleep reset before the flag is up, therefore gives no fault,
  and the estimator never locks, so cyclic and watchful sleep stay closed.
  When the link comes up after each reset order is given under Resets.
  ``o_tick_stamp`` reads 0 until the first tick.
* The fault event counts every rise of the timebase fault, whether from the
  watchdog or from a sleep-domain reset. A core not seen out of reset since the
  main reset is no fault.
* The minimum listen window is the framer's sync acquisition plus one frame
  plus about 5 ticks (153 µs) for the next arm. The lock times are already
  covered before the interval's end.

Oscillator watchdog
~~~~~~~~~~~~~~~~~~~

The watchdog counts main cycles since the last tick. The counter restarts from 0
in the cycle after each tick's stamp cycle, so with no further tick it reaches
``WDOG.THRESH`` in the cycle whose local time is the last stamp plus
``WDOG.THRESH`` plus 1. Counted from the sleep clock, that cycle starts at the
(``WDOG.THRESH`` + 4)-th rising main clock edge after the last tick edge,
because the tick passes two synchronizer flops and the Gray-to-binary flop
before it is stamped. In that cycle the watchdog declares the oscillator
stopped, and the stopped-oscillator wake cause starts there. A tick stamped at
most ``WDOG.THRESH`` cycles after the one before is good.

The timebase fault rises in the next cycle. It is a local wake cause in the
cyclic and watchful states, forbids their entry, freezes the estimator,
invalidates the prediction, counts and interrupts. The first change of
``o_pwr_req`` follows 3 cycles after the cause starts, within the 6-cycle wake
bound. For example, with the default threshold of 60,000 and a last tick
stamped at local time 1,000, the cause starts at 61,001, the fault is high
from 61,002, the engine is in active-held at 61,003 and the first request
changes at 61,004. The fault clears after ``WDOG.RUN`` good ticks in a row.

Grant scheduler
---------------

Grant records arrive in start order on a valid/ready port and queue
``GRANT_DEPTH`` deep. Ready is low only when the queue is full or in reset. A
record's lead is its start minus the local time of the cycle it is accepted.

The scheduler works on the head record. Its turn-on time is start minus
``GUARD`` minus ``WARMUP``. From the turn-on time until the burst ends (start
plus size) the scheduler raises transmitter demand. The warm-up register must be
programmed to cover the worst-case remaining power-down plus the power-up of
the transmit path, the acknowledgment synchronizer, and the block's fixed
latency of 3 cycles from acceptance to ``o_pwr_req``. A record accepted after
its turn-on time with a lead of at least the warm-up raises demand at once.

Each record gets exactly one outcome. It is served when the transmitter is
acknowledged at its start. Otherwise it is reported missed by its start at the
latest, with its tag and one reason:

==========  ==============================================================
Reason      When
==========  ==============================================================
order       its start is before the end of the record accepted before it,
            or before the end of the last record that entered the queue
past        its start is not after its acceptance
lead        its lead is below the warm-up and the transmitter is not
            acknowledged at acceptance
state       transmission is not allowed at its start
late        the transmitter is not acknowledged at its start
sync        receiver sync is low at its start
==========  ==============================================================

Every grant whose lead is at least the warm-up has the transmitter acknowledged
by its start, and by start minus guard when the lead allows. After a burst ends,
demand drops when the next record's turn-on time is more than ``GAP`` cycles
away, or when none is queued.

The rules below fix the scheduler to the cycle.

* A record passes one check stage after acceptance, where the order, past and
  lead rules are applied against the local time of the acceptance cycle and
  the turn-on time is formed. ``GUARD`` and ``WARMUP`` are taken per record
  at acceptance, and ``GAP`` is read continuously. A register write takes
  effect 2 to 3 cycles later.
* The outcome is decided from the transmitter acknowledgment, the state's
  transmit permission and receiver sync in the cycle whose local time is start
  minus 1. The served event or the miss report appears in the start cycle.
  The reason is state if transmission is not allowed, else sync if sync is low,
  else late.
* For a record accepted after its turn-on time, demand rises 2 cycles after
  acceptance and ``o_pwr_req`` can follow one cycle later. Otherwise demand and
  burst rise in the turn-on cycle and last until end minus 1 (start minus 1 for
  a missed record). Demand is gated by the state's transmit permission.
* Misses found at acceptance are reported 2 cycles after acceptance at the
  earliest, in acceptance order. One report leaves per cycle, and a miss at a
  record's start takes precedence, so an acceptance miss waits at most
  ``GRANT_DEPTH`` - 1 cycles.
* A record occupies the queue from the cycle after acceptance until its
  decision. Exactly ``GRANT_DEPTH`` future records are taken before ready
  drops. Ready can fall for one cycle while the check stage holds a record that
  turns out to be a miss.
* The hold output to the engine also covers the cycle in which a record is
  accepted, so a record accepted as the engine decides to sleep still holds it
  awake.
* Stored record ends more than 2^30 cycles old are forgotten, so the modular
  comparisons stay valid after a long time without grants.

A few reports cannot be made by the start, because one report leaves per
cycle and the outcome is decided at start minus 1: a record whose start is
already past, a record with a lead of 1, a record with the same start as a
preceding record of size 0, and an acceptance miss displaced by a run of
misses at consecutive starts. Each is still reported, at most a few cycles
late.

Burst-in-progress is high while a record that is not reported missed lies
between its turn-on time and its end. The engine holds every low-power entry
until it clears. The engine also holds entry to asleep and watch-off while any
record is queued.

Errors
------

======================================  ============================================
Error                                   Behaviour
======================================  ============================================
power acknowledgment timeout            fault bit, count, interrupt, level kept
dropped acknowledgment                  fault bit, count, interrupt, level kept
request not acknowledged                retries, then failure (count, interrupt)
mismatched acknowledgment               ignored and counted
estimator outlier                       rejected and counted, a run re-initializes
oscillator stopped                      timebase fault as above
grant not reachable                     miss report with reason, count, interrupt
unmapped register address               PSLVERR, no effect
======================================  ============================================

Resets
------

Each clock domain has its own synchronous active-low reset. APB shares the main
reset. Every ready output is low in reset, so no port accepts a transfer while
the logic behind it is in reset.

The timebase core and the main side each export a registered out-of-reset flag,
which the other side synchronizes in two stages. An endpoint of the arm or
snapshot crossing works only while its link is up, that is, its own flag is
high and the peer's flag is seen high. While the link is down the endpoint
clears its toggle. The request and acknowledgment toggles cross in three
stages, one more than the flags. A reset clears a toggle in the same edge as
the flag, so the peer always sees the flag fall no later than the cleared
toggle, and a toggle cleared by a reset is never taken as a transfer or as an
acknowledgment. A source can still take a transfer in the two edges before it
sees its peer's flag fall. Such a transfer is dropped on both sides, and an arm
dropped this way leaves the armed flag low.

Power-up
~~~~~~~~

At power-up both resets are asserted, and each must span at least one edge of
its own clock, for the sleep reset one edge after the oscillator has started.
The resets may be released in any order.

============  ===================================================================
Released      Behaviour
============  ===================================================================
main first    The main side runs at once. The engine starts in active-held, the
              sequencer raises the domains in order, and APB, negotiation, doze
              and grants work. The timebase keeps the main flag low while the
              core's flag is low, so nothing from the core is used (see Link
              under Timebase details) and cyclic and watchful sleep stay
              closed. After the sleep reset is released the main flag rises on
              the fourth sleep edge, and the core's link comes up two sleep
              edges later.
sleep first   The core counts ticks and advances its prediction from the reset
              ratio, unanchored. It stays disarmed and offers no snapshot while
              the main flag is low. The main domain holds every power request
              low. After the main reset is released the main flag rises 4 to 5
              sleep edges later, and the core's link two sleep edges after it.
together      As main first. The main flag rises on the fourth sleep edge after
              the release.
============  ===================================================================

In every order the estimator starts from 18,984.375 unless software loads a
stored ratio, and cyclic and watchful sleep open once it has locked.

Reset of one domain
~~~~~~~~~~~~~~~~~~~

============  ===================================================================
Reset         Effect
============  ===================================================================
main alone    Every power request goes low. On exit the sequencer takes down the
              domains whose acknowledgment is still high, then raises all in
              order, and the engine starts in active-held. The core sees the
              main flag fall within two sleep edges and disarms, and a snapshot
              it takes in those edges is dropped. The main side keeps its flag
              low, and every crossing idle, until the core has confirmed that it
              saw the flag low. The flag is up again about 7 ticks after a short
              main reset. The estimator restarts from 18,984.375 unless software
              loads a stored ratio.
sleep alone   Tick count, accumulator and target are lost. The main flag stays
              up. The main side sees the core's flag drop and treats it as a
              timebase fault: it marks the prediction invalid, drops an arm in
              flight, clears the armed flag and the estimator lock, and wakes
              the engine from a cyclic or watchful state. When the core returns
              and the framer is in sync, the main side sends an anchor alone,
              and the fault clears when that transfer completes.
============  ===================================================================

With the framer in sync, the fault of a sleep reset clears a few cycles after
the fifth sleep edge after the sleep reset is released. Without sync it stays
until sync returns and the anchor has been sent. ``WDOG.RUN`` does not apply to
it unless the core stays in reset for more than ``WDOG.THRESH`` cycles. The
watchdog then fires as well, and the fault also waits for ``WDOG.RUN`` good
ticks, of which the first tick after the reset cannot be one.

No transfer completes twice or half across a reset of either side.

Verification status
-------------------

Every rule in this document that the test plan names is checked by the tests
and proofs it lists, and all of them pass on the released RTL. The rules of
the interface document's section "Requests that meet" are checked except for
the rows it lists as not yet reached. Timing is checked by synthesis and
layout of the default build at the ASAP7 slow and fast corners only.
