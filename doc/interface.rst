Rubellite-PSM interface
=======================

This document gives every port and register of ``rbl_psm`` as seen from
outside, and the outcome wherever two requests meet on one register or
resource. Behaviour behind the ports is in the Rubellite-PSM specification.

Ports
-----

Every port but the sleep clock and its reset is synchronous to ``i_clk``.
``i_pwr_ack`` may come from the optics' own logic and passes a synchronizer.
A valid/ready transfer takes place in a cycle where both are high. A source
holds valid and its payload until the transfer.

Clocks and resets
~~~~~~~~~~~~~~~~~

=================  ===  =====  ==============================================
Port               Dir  Width  Description
=================  ===  =====  ==============================================
``i_clk``          in   1      Main clock, 622.08 MHz
``i_rst_n``        in   1      Main reset, synchronous, active low; APB too
``i_sleep_clk``    in   1      Always-on sleep clock, 32.768 kHz
``i_sleep_rst_n``  in   1      Sleep-domain reset, synchronous to
                               ``i_sleep_clk``, active low
=================  ===  =====  ==============================================

APB4
~~~~

=================  ===  =====  ==============================================
Port               Dir  Width  Description
=================  ===  =====  ==============================================
``i_psel``         in   1      Select
``i_penable``      in   1      Access phase
``i_pwrite``       in   1      Write
``i_paddr``        in   12     Byte address, bits 1:0 ignored
``i_pwdata``       in   32     Write data
``i_pstrb``        in   4      Byte lanes written
``i_pprot``        in   3      Ignored
``o_prdata``       out  32     Read data, valid with ``o_pready`` on a read
``o_pready``       out  1      Low in reset
``o_pslverr``      out  1      High with ``o_pready`` for an unmapped address
``o_irq``          out  1      Level, OR of enabled pending interrupt causes
=================  ===  =====  ==============================================

A write completes in its first access cycle (``o_pready`` high). A read takes
one wait state: ``o_pready`` is low in the first access cycle and high in the
second, with ``o_prdata``. An access to an unmapped address completes in the
same number of cycles with ``o_pslverr`` high, writes nothing and reads 0.
Writes to read-only fields are ignored without an error. Only the bytes whose
``i_pstrb`` bit is set are written, and ``i_pstrb`` is ignored on reads.
``o_prdata`` holds its value between reads. A write takes effect at the end of
its access cycle, except that a write of 1 to ``SW_WAKE`` or ``LOAD`` pulses in
the following cycle and a counter write lands in the following cycle, which no
read can observe because a read returns data two cycles after its setup at the
earliest.

OLT events
~~~~~~~~~~

==================  ===  =====  ==============================================
Port                Dir  Width  Description
==================  ===  =====  ==============================================
``i_olt_valid``     in   1      Event valid
``o_olt_ready``     out  1      High in every cycle out of reset
``i_olt_event``     in   2      0 sleep-allow on, 1 sleep-allow off,
                                2 acknowledgment, 3 operational state lost
``i_olt_mask``      in   3      Allowed modes with sleep-allow on: bit 0 doze,
                                bit 1 cyclic, bit 2 watchful
``i_olt_ack_type``  in   2      Type acknowledged, with an acknowledgment
==================  ===  =====  ==============================================

Requests to the PLOAM engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

===============  ===  =====  ==============================================
Port             Dir  Width  Description
===============  ===  =====  ==============================================
``o_req_valid``  out  1      Request offered, low in reset
``i_req_ready``  in   1      PLOAM engine takes it
``o_req_type``   out  2      0 awake, 1 doze, 2 sleep (cyclic), 3 watch
===============  ===  =====  ==============================================

Grants and misses
~~~~~~~~~~~~~~~~~

===================  ===  =====  ==============================================
Port                 Dir  Width  Description
===================  ===  =====  ==============================================
``i_grant_valid``    in   1      Record offered
``o_grant_ready``    out  1      Low when the queue is full or in reset
``i_grant_start``    in   32     Burst start in local time
``i_grant_size``     in   17     Burst length in main cycles
``i_grant_forced``   in   1      Forced-wake flag, taken whatever ready is
``i_grant_tag``      in   16     Tag returned with a miss
``o_miss_valid``     out  1      One-cycle pulse per missed record
``o_miss_tag``       out  16     Tag of the missed record
``o_miss_reason``    out  3      0 order, 1 past, 2 lead, 3 state, 4 late,
                                 5 sync
===================  ===  =====  ==============================================

Framer and time
~~~~~~~~~~~~~~~

========================  ===  =====  ==============================================
Port                      Dir  Width  Description
========================  ===  =====  ==============================================
``i_rx_sync``             in   1      Framer in sync
``i_frame_sync``          in   1      One-cycle pulse at each downstream frame start
``i_sfc``                 in   51     Superframe count of the frame, with
                                      ``i_frame_sync``
``o_local_time``          out  32     Free-running main-cycle count
``o_pred_frame_start``    out  1      Predicted frame start pulse while the
                                      prediction is valid and the framer is out
                                      of sync
``o_pred_sfc``            out  51     Superframe count of the predicted frame
``o_pred_valid``          out  1      Prediction valid
========================  ===  =====  ==============================================

UNI and power
~~~~~~~~~~~~~

==================  ===  ===============  ==============================================
Port                Dir  Width            Description
==================  ===  ===============  ==============================================
``i_class_occ``     in   16 per class     Occupancy of each watched class
``o_pwr_req``       out  1 per domain     Power request level, domain 0 first
``i_pwr_ack``       in   1 per domain     Domain state, asynchronous
``o_state``         out  4                Engine state
==================  ===  ===============  ==============================================

Engine states: 0 active-held, 1 active-free, 2 doze-aware, 3 doze, 4
sleep-aware, 5 asleep, 6 listen, 7 watch-aware, 8 watch-off, 9 watch-on.

Registers
---------

Addresses are byte offsets. Access types: RW read and write, RO read only, W1C
write 1 to clear, WO write only (reads 0), W1P write 1 for a one-cycle pulse
(reads 0). Bits not listed read 0 and ignore writes. The C header
``sw/rbl_psm_regs.h`` carries the same map.

Control and status
~~~~~~~~~~~~~~~~~~

======  ============  ======  =========  ==========  ==================================
Offset  Register      Bits    Field      Access      Reset, meaning
======  ============  ======  =========  ==========  ==================================
0x000   ID            31:0    ID         RO          0x52500100
0x004   CTRL          0       PS_EN      RW          0, power saving enabled
\                     2:1     MODE       RW          0, preferred mode: 0 doze,
                                                     1 cyclic, 2 watchful, 3 none
\                     8       SW_WAKE    W1P         software wake
0x008   STATUS        3:0     STATE      RO          engine state
\                     5:4     TARGET     RO          0 off, 1 receive path, 2 full
\                     8:6     ALLOW      RO          sleep-allow mask
\                     9       LOCK       RO          estimator locked
\                     10      PRED       RO          prediction valid
\                     11      ARMED      RO          receiver-off interval armed
\                     12      TB_FAULT   RO          timebase fault
\                     13      BURST      RO          burst in progress
\                     14      DEMAND     RO          transmitter demand
\                     15      SYNC       RO          receiver sync (registered)
0x00C   IRQ_STATUS    7:0     IRQ        W1C         0, pending causes, see below
0x010   IRQ_ENABLE    7:0     IRQ_EN     RW          0
0x014   CAUSE         2:0     CAUSE      RO          0, last recorded wake cause
0x018   PWR_STATUS    7:0     REQ        RO          power requests
\                     15:8    ACK        RO          synchronized acknowledgments
0x01C   PWR_FAULT     7:0     FAULT      W1C         0, per-domain fault bits
======  ============  ======  =========  ==========  ==================================

The PWR_FAULT bits do not drive ``o_irq`` themselves. Each fault also sets the
power-fault interrupt cause, which does.

Interrupt causes: bit 0 wake, 1 low-power entry, 2 power fault (timeout or
dropped acknowledgment), 3 request failure, 4 oscillator fault, 5 grant miss,
6 estimator re-initialization, 7 phase error recorded.
Bit 0 sets with every counted wake, whether by a forced, remote, traffic,
software or timebase cause. A move to active-held on a request failure sets
bit 3 only.

Wake causes in CAUSE: 0 none, 1 forced, 2 remote, 3 traffic, 4 software, 5
timebase, 6 request failure.

Timers and negotiation
~~~~~~~~~~~~~~~~~~~~~~

======  ============  ======  =========  ======  ==================================
Offset  Register      Bits    Field      Access  Reset, meaning
======  ============  ======  =========  ======  ==================================
0x020   T_HOLD        15:0    FRAMES     RW      8
0x024   T_AWARE       15:0    FRAMES     RW      8
0x028   T_LOWPOWER    15:0    FRAMES     RW      160
0x02C   T_SLEEP       15:0    FRAMES     RW      1600
0x030   T_LISTEN      15:0    FRAMES     RW      16
0x034   RETRY         15:0    INTERVAL   RW      16 frames
\                     19:16   LIMIT      RW      3 retries
======  ============  ======  =========  ======  ==================================

Grants, traffic and timekeeping
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

======  ============  ======  =========  ======  ==================================
Offset  Register      Bits    Field      Access  Reset, meaning
======  ============  ======  =========  ======  ==================================
0x040   GUARD         15:0    CYCLES     RW      64
0x044   WARMUP        23:0    CYCLES     RW      31,200
0x048   GAP           23:0    CYCLES     RW      62,208
0x04C   URGENT        3:0     CLASS      RW      0
\                     8       EN         RW      0
0x050   EST_GAIN      15:0    KP         RW      0x4000 (1/4)
\                     31:16   KI         RW      0x0100 (1/256)
0x054   EST_OUTLIER   15:0    THRESH     RW      64 cycles
\                     23:16   RUN        RW      4
0x058   EST_LOCK      15:0    BOUND      RW      8 cycles
\                     23:16   RUN        RW      64
0x05C   RATIO_INT     14:0    INT        RW      read: current ratio, 18,984;
                                                 write: load value, reset 18,984
0x060   RATIO_FRAC    31:0    FRAC       RW      read: fraction captured by the
                                                 last RATIO_INT read, 0x60000000
                                                 before the first; write: load
                                                 value, reset 0x60000000
0x064   RATIO_LOAD    0       LOAD       W1P     load the staged ratio
0x068   DRIFT_GUARD   15:0    CYCLES     RW      0x0BAA, cycles per frame, 8.8
0x06C   WDOG          23:0    THRESH     RW      60,000 cycles
\                     31:24   RUN        RW      4 ticks
0x070   PHASE_ERR     31:0    CYCLES     RO      0, signed, last recorded
0x074   EST_ERR       31:0    CYCLES     RO      0, signed, last estimator error
======  ============  ======  =========  ======  ==================================

Per class and per domain
~~~~~~~~~~~~~~~~~~~~~~~~

===============  ============  ======  ======  ======  ============================
Offset           Register      Bits    Field   Access  Reset, meaning
===============  ============  ======  ======  ======  ============================
0x080 + 4c       THRESH[c]     15:0    OCC     RW      0xFFFF, c below NUM_CLASSES
0x0C0 + 4d       TIMEOUT[d]    23:0    CYCLES  RW      124,416, d below NUM_DOMAINS
0x0E0 + 4d       LOCK_TIME[d]  23:0    CYCLES  RW      12,442, d below NUM_DOMAINS
0x100 + 4i       COUNTER[i]    31:0    COUNT   RW      0, i below 18
===============  ============  ======  ======  ======  ============================

Offsets for classes or domains beyond the build's count are unmapped. The
counters are, in order: wakes by forced, remote, traffic, software and timebase
cause; low-power entries to doze, cyclic and watchful sleep; grant misses; power
timeouts; dropped acknowledgments; request retries, supersedes and failures;
mismatched acknowledgments; estimator outliers; oscillator faults; grants
served. Each saturates at 0xFFFFFFFF.

Requests that meet
------------------

Two requests meet when they act on the same register, field, queue, power
domain, engine or timebase decision in the same cycle, or when one arrives
while the other is still under way. The tables give the outcome of every such
pair. Where a row says the order is free, both orders give the same result.
APB accesses never meet each other, because the bus carries one at a time.
The rows were read from the RTL and checked against the specification, and a
test checks each row. The rows checked last name their test. The ``GAP`` row
is checked to the cycle. When a write with access cycle W lowers ``GAP`` so
that the bridge no longer holds, demand is low from cycle W + 3, or from the
end of the burst ahead if that is later, and the TX request falls one cycle
after the demand.

Two rows cannot be met as such from the ports. The engine asks for an arm only
while no arm is in progress in the timebase, so a new arm request never meets
one in progress. The ``arm_idle`` proof shows that no arm request comes while
an earlier one waits, is worked out or crosses, or while the busy flag is
high, and ``pair_arm_given_up`` runs the nearest case, a record that ends
while the first transfer crosses. The grant hold that the engine reads as a
queued grant is high in every cycle of a burst, so an arm ready in the cycle a
burst starts always meets a queued grant as well (the ``burst_hold`` proof).
This also covers a record decided straight from its check stage, whose burst
starts after it has left the queue. ``pair_arm_given_up`` runs a burst across
the arm becoming ready. An arm request before the link has first come up after
a main reset cannot happen either, because until the main side of the timebase
raises its flag no tick reaches the estimator, the estimator never locks, and
the engine stays out of cyclic and watchful sleep (the ``arm_link`` proof). An
arm request while the sleep domain is down, and a snapshot taken as the core
sees the main flag fall, are met by their tests, but the ports show the same
outcome as a sleep reset during the transfer and a reset between snapshots.

A counter event or interrupt cause pulses in the cycle the specification
gives for it: a wake or entry in the first cycle of the new state, a
negotiation outcome one cycle after its deciding cycle, a served grant in its
start cycle and a grant miss in the cycle of ``o_miss_valid``. The bit sets or
the count moves at the end of that cycle. For example, a mismatched
acknowledgment at the OLT port in cycle e pulses in e + 2, so a write to its
counter whose access cycle is e + 2 or earlier reads back as the written value
plus one, and one whose access cycle is e + 3 or later reads back as the
written value.

Registers
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Meeting
     - Outcome
   * - APB write to a counter whose event pulses in the access cycle
     - The written value is stored and the event is added to it, saturating.
       An event in the cycle after the access cycle is added as well, and one
       in the cycle before it is lost under the written bytes.
   * - Counter read whose first access cycle is the cycle of an event pulse
     - The read returns the count before that event. The next read shows it.
   * - Read of a status register or a recorded value (``STATUS``, ``CAUSE``,
       ``PWR_STATUS``, ``PHASE_ERR``, ``EST_ERR``) in the cycle hardware
       changes it
     - The read returns the value held in its first access cycle. The change
       shows at the next read.
       Checked by ``pair_cause_read`` and ``pair_status_read``.
   * - W1C of an interrupt or fault bit in the cycle hardware sets it
     - The bit stays set. This holds for ``IRQ_STATUS`` and ``PWR_FAULT``
       alike.
   * - ``IRQ_ENABLE`` write in the cycle an interrupt cause is set
     - The order is free. ``o_irq`` is formed from the new enable and the new
       pending bit together, one cycle later.
   * - ``RATIO_LOAD`` in the cycle the estimator updates the ratio
     - The load wins and the update is discarded. An update still running is
       abandoned, and the lock flag clears whatever that update would have
       done.
   * - ``RATIO_LOAD`` while a timebase fault freezes the estimator
     - The loaded ratio replaces the current one and the lock flag clears.
       The freeze still keeps the estimator from updating.
   * - ``RATIO_INT`` read while the ratio changes
     - The read and the captured fraction come from one cycle's ratio.
   * - ``RATIO_FRAC`` read after a ``RATIO_INT`` read, with the ratio changed
       in between
     - The read returns the fraction captured by the ``RATIO_INT`` read, so
       the pair stays consistent. Every ``RATIO_INT`` read replaces the
       capture.
   * - ``RATIO_INT`` or ``RATIO_FRAC`` write while the estimator updates
     - The order is free. The writes only stage a value, which reaches the
       ratio at the next ``RATIO_LOAD``.
   * - ``CTRL.PS_EN`` cleared in the cycle the engine leaves active-free
     - The engine still enters the aware state and hands its mode request.
       In the next cycle the software cause moves it to active-held, and the
       wake is recorded and counted.
   * - ``CTRL.MODE`` written in the cycle the engine leaves active-free
     - The entry follows the old mode. In every other state a new mode waits
       until the engine is back in active-free.
   * - ``SW_WAKE`` pulse in active-free in a cycle where entry is possible
     - Entry is blocked in that cycle. Nothing is recorded or counted.
   * - A timer register written in the cycle its timer starts
     - The timer starts with the old value. A running timer keeps its count,
       and the new value applies from the next start.
   * - ``RETRY`` written while a request is in flight
     - The new limit applies at the next expiry of the retry interval. The
       new interval applies from the next send. A send taken in the access
       cycle of the write already uses the new interval.

Engine
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Meeting
     - Outcome
   * - A wake cause in the cycle of a state transition to a low-power state
     - The cause wins, and the engine goes to active-held.
   * - Sleep-allow revoked in the cycle the aware timer expires
     - The revoke wins.
   * - Several wake causes in one cycle
     - One wake. The cause of highest rank is recorded in ``CAUSE`` and
       counted, and the others are neither recorded nor counted.
   * - A request failure and a wake cause in one cycle
     - The cause wins. It is recorded and counted and an awake request is
       handed to negotiation. The failure is still counted and interrupts.
   * - Timed wake and a wake cause in one cycle, in asleep or watch-off
     - The cause wins. The engine goes to active-held and skips listen or
       watch-on.
       Checked by ``pair_timed_wake_cause``.
   * - Timed wake in the cycle of entry to asleep or watch-off
     - Cannot happen, because the armed flag falls in the cycle the timed wake
       is reported.
   * - Timed wake in an aware state, from an arm that fired before entry
     - The wake is ignored and a fresh arm replaces the spent one.
       Checked with a wake cause in the same cycle by ``pair_timed_wake_aware``.
   * - Arm ready in the cycle a burst starts, a grant is queued or a cause
       arrives
     - No entry. The arm is given up, and a new one is made once the
       conditions hold again.
       Checked by ``grant_arm_accept`` and ``pair_arm_given_up``.
   * - Low-power timer expiry in watch-on in the cycle the next arm is ready
     - The engine returns to watch-aware, and the arm is given up.
       Checked by ``pair_watch_expiry_arm``.
   * - Forced wake in active-held in the cycle the hold timer expires
     - The engine stays in active-held and the hold timer restarts.
   * - Forced wake in active-free in a cycle where entry is possible
     - The engine goes to active-held without entry. Nothing is recorded or
       counted.
   * - Timebase fault in active-free in a cycle where entry is possible
     - Entry to cyclic or watchful sleep is blocked. Entry to doze goes ahead.

Timebase
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Meeting
     - Outcome
   * - Frame sync within half a frame after a flywheel strobe, or a flywheel
       strobe due within half a frame after a frame sync
     - One strobe for the frame. The frame sync joins the frame of the
       flywheel strobe, and the late flywheel strobe is dropped.
       Checked by ``pair_strobe_relock``.
   * - A snapshot load that crosses a frame boundary
     - Exactly one strobe for that frame.
       Checked by ``pair_snapshot_crossing``.
   * - A new arm request while an arm is in progress
     - The new request supersedes the old one. The armed flag stays low until
       the new transfer completes.
       Not reachable from the ports (see above).
   * - An arm request while the sleep domain is down or its link is not up
     - The transfer ends at once and the armed flag stays low.
       Checked for the sleep domain down by ``pair_arm_sleep_down``.
   * - Sleep-domain reset while armed or while an arm is crossing
     - The armed flag falls and the arm is dropped. The timebase fault wakes
       the engine from a cyclic or watchful state.
   * - A snapshot taken in the sleep edges before the core sees the main flag
       fall
     - The snapshot is dropped on both sides.
       Checked by ``pair_snapshot_reset``.

Grant queue
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Meeting
     - Outcome
   * - A grant offered while the queue is full
     - Not taken. Its forced-wake flag acts at once.
   * - A grant offered in the cycle the oldest record of a full queue is
       decided
     - Not taken in that cycle, because the decided record occupies the queue
       until then. It is taken in the next cycle.
   * - An acceptance miss and a start miss in one cycle
     - The start miss is reported first. The acceptance miss waits for the
       next cycle without a start miss, and acceptance misses leave in
       acceptance order.
   * - Two records with the same start, the first of size 0
     - Both get an outcome. The second is decided in its start cycle, so its
       served event or miss report comes one cycle after its start.
   * - A grant accepted in the cycle the engine would enter asleep or
       watch-off
     - The hold covers the acceptance cycle, so the engine does not enter. It
       enters once the record has been served and nothing is queued. With E the
       first cycle ``o_state`` shows asleep, a record accepted in E - 1 blocks
       the entry, and one accepted in E is too late: the entry stands and the
       record is missed with reason state at its start.
       Checked by ``grant_arm_accept`` and ``grant_watch_off_accept``.
   * - A forced-wake grant accepted around the entry to asleep
     - Accepted in E - 1, it blocks the entry and the engine shows active-held
       in E + 1. Accepted in E, the entry stands and is counted, and the
       engine shows active-held in E + 2, the usual two cycles from the flag
       at the port. The forced wake is counted in both cases.
   * - ``GUARD`` or ``WARMUP`` written around an acceptance
     - A record accepted up to two cycles after the access cycle of the write
       keeps the old values, for its lead, its turn-on time and its demand
       alike. A record accepted three or more cycles after it takes the new
       ones.
   * - ``GAP`` written while demand bridges the time to the next record
     - The demand decision takes the new value from the third cycle after the
       access cycle of the write, for a queued record and one in its check
       stage alike.
       Checked to the cycle by ``grant_gap_cycle``.
   * - Receiver sync lost or transmission forbidden in the decision cycle of a
       record
     - The record is missed with reason sync or state, even though the TX
       requests are still high and acknowledged in that cycle.
   * - Transmitter demand while transmission is not allowed
     - Demand stays low, so no TX domain is requested in asleep or watch-off.
       A record that starts there is missed with reason state.
       Checked by ``grant_demand_not_allowed``.
   * - Main reset while records are queued or reports wait
     - Every record and report is dropped without an outcome. Ready stays low
       until the reset ends.

Power domains
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Meeting
     - Outcome
   * - Raise and lower requests meeting mid-sequence (the target changes while
       a domain is in flight)
     - If the wanted level of the domain in flight flips, its request reverses
       in the next cycle, unless the dependency order holds it back: it
       reverses up only when no domain below it is in flight or still has to
       rise, and down only when no domain above it is in flight or still has
       to fall. Otherwise that transition finishes first. The walk
       then goes on with the new target, highest falling domain first, then
       lowest rising domain.
   * - A reversal before the PMU has finished the abandoned leg
     - The domain stays in flight until its acknowledgment has reached the
       abandoned level and then the new one. The pass through the abandoned
       level is no fault, and the timeout reloads at each acknowledgment
       change.
   * - Timeout in the cycle the acknowledgment arrives
     - The acknowledgment wins, and no fault is recorded.
   * - Timeout in the cycle the wanted level of that domain flips
     - The timeout is counted and the fault bit is set. The walk then changes
       the request as a new transition.
       Checked by ``pair_timeout_flip``.
   * - Dropped acknowledgment in the cycle the walk lowers that domain
     - The drop is counted and the fault bit is set, and the fall goes ahead.
       Checked by ``pair_drop_at_lower``.
   * - Faults of several domains in one cycle
     - Every fault is counted, one per cycle, from a backlog of up to 63.
   * - ``TIMEOUT`` written while its domain is in flight
     - The running count is kept. The new value is loaded at the next request
       or acknowledgment change of that domain.
   * - Receiver sync lost while the walk raises a TX domain or one is in
       flight
     - Every TX request falls in the next cycle whatever the walk is doing.
       Each TX domain is tracked with its own timeout, and the walk waits until
       they have all ended.
       Checked by ``pair_sync_tx``.
   * - Receiver sync back while TX domains are still falling
     - A TX domain still in flight reverses up as soon as nothing below it is
       in flight or still has to rise. One that has finished its fall by then
       is raised by the walk in order.
       Checked by ``pair_sync_tx``.
   * - Transmitter demand back while a TX domain powers down
     - A TX domain in flight reverses, and one not yet lowered stays up. The
       transmitter counts as acknowledged only once the acknowledgment of the
       reversed domain has fallen and risen again.

Request port
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Meeting
     - Outcome
   * - Two OLT events
     - They cannot meet. There is one event per cycle, and each acts in order
       of arrival.
   * - A new engine request while one is pending or in flight
     - The pending request is replaced, and the new request supersedes the one
       in flight. The engine never asks again for the type it has in flight.
   * - A new engine request in the cycle the PLOAM engine takes the request on
       the port
     - The taken request goes in flight. The new request supersedes it, and the
       supersede is counted.
   * - Acknowledgment in the cycle a retry interval expires
     - The acknowledgment wins. No retry or failure is counted.
   * - Acknowledgment in the cycle a new request supersedes the one in flight
     - The acknowledgment is applied first, so the request in flight is
       acknowledged and not counted as superseded. The new request then
       clears the record and goes pending.
   * - Supersede in the cycle a retry interval expires
     - The supersede wins. No retry or failure is counted.
   * - Operational state lost in the cycle of a new engine request
     - The loss is applied first. The new request is then offered, or waits
       behind a request already on the port.
   * - Acknowledgment while a resend is on the port
     - The request is acknowledged. The resend still goes out and is then
       forgotten.
   * - Acknowledgment in the cycle the PLOAM engine takes a resend
     - The request is acknowledged and nothing more is sent.
       Checked by ``pair_ack_at_resend``.
   * - A request replaced, dropped or superseded while on the port
     - It is still sent and then forgotten, so its later acknowledgment counts
       as mismatched.
   * - Main reset while a request is on the port
     - ``o_req_valid`` falls at once and the request is not sent.
