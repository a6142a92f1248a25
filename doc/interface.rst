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
                                                 last RATIO_INT read; write: load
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

======================================  ==============================================
Meeting                                 Outcome
======================================  ==============================================
APB write to a counter in the cycle     The written value is stored and the increment
it increments                           of that cycle is added to it, saturating.
W1C of an interrupt or fault bit in     The bit stays set.
the cycle hardware sets it
RATIO_LOAD in the cycle the estimator   The load wins and the update is discarded.
updates the ratio
RATIO_INT read while the ratio          The read and the captured fraction come from
changes                                 one cycle's ratio.
A wake cause in the cycle of a state    The cause wins: the engine goes to
transition to a low-power state         active-held.
Sleep-allow revoked in the cycle the    The revoke wins.
aware timer expires
Two OLT events                          They cannot meet: one event per cycle, each
                                        acts in order of arrival.
A new engine request while one is       The pending request is replaced. A request of
pending or in flight                    another type than the one in flight
                                        supersedes it.
Acknowledgment in the cycle a retry     The acknowledgment wins, no retry is counted.
interval expires
Acknowledgment in the cycle a new       The acknowledgment is applied first: the
request supersedes the one in flight    request in flight is acknowledged and not
                                        counted as superseded. The new request then
                                        clears the record and goes pending.
Timed wake in the cycle of entry to     Cannot happen: the armed flag falls in the
asleep or watch-off                     cycle the timed wake is reported.
A grant offered while the queue is      Not taken; its forced-wake flag acts at once.
full
======================================  ==============================================
