Rubellite-DBA test plan
=======================

The allocation engine is verified at its ports against the specification. A
top-level testbench, ``rbl_dba_tb``, drives every input of ``rbl_dba`` through
behavioral models and hands every transfer, in the order of the cycle it
happened in, to the transaction-level reference model in C. The model predicts
every beat of every map, every register read and the interrupt line. A few
checks do not need the model at all and are taken straight from the
specification, so a fault shared by the model and the design can still show.
Expected values come from the model or the specification, never from the
design.

Testbench
---------

==========================  =================================================
Item                        Content
==========================  =================================================
``rbl_dba_tb``              Top level: clock, the design, the models, and the
                            port monitor that feeds the reference model
``rbl_dba_tests_if``        The ports and the settings of the models, which
                            the test package reaches through a virtual
                            interface
``rbl_dba_tests_pkg``       The test environment class (drivers, register
                            and table access, port monitor, final checks)
                            and the tests, one task each
APB master                  One access at a time, with a check that every
                            access completes in its first access cycle and
                            that PSLVERR and read data hold no unknown bit
Framer model                Reads maps with random backpressure (ready
                            probability in parts per million), can stop, and
                            can stop after a given number of beats; checks
                            the shape of each map, fails on an unknown bit in
                            a beat and hands every beat to the model
Upstream model              One queue per entry that grows once a frame by
                            its offered load and drains by the payload of
                            each map read out whole. Every record with the
                            DBRu flag sends a report of the queue before that
                            map's payload, after a round trip of 2 to 6
                            frames per entry, at up to one report a cycle.
                            Tests can also inject reports from a given cycle.
==========================  =================================================

The clock runs at 622.08 MHz. To keep runs short, the testbench issues frame
starts every ``24 * NUM_ALLOC + 1,024`` cycles, the build bound plus 512,
instead of every 77,760. Only ``dba_slow_framer`` puts frame starts closer, on
purpose.

The port monitor calls the model once per rising edge in this order: the APB
write, report, ONU event and directed request accepted at that edge, then the
frame start, then the map beats taken at the edge before. The model is told
whether a build is still running at a frame start from the specification's
bound: a build is taken to run until its map is first offered, or until
``24 * NUM_ALLOC + 512 + 2 * R`` cycles have passed, where ``R`` is the
testbench's upper bound of reports still waiting in the FIFO. A test that has
measured the publish cycle of the build in flight tells the model that instead:
the build runs up to and including that cycle.

The publish cycle is taken from the ports. It is the cycle that raises the map
cause, found from the interface's rule that a cause cleared in the cycle it is
raised stays set: the tests clear ``IRQ_MAP`` in builds of the same tables at
successive cycles and take the last clear that leaves the cause set. The
tables alternate two slots a cycle, and a build can be a cycle longer or
shorter with the parity of its frame start cycle, so the frame starts of such
a test keep one parity at a time. In the design the cycle found this way is
``BUILD_LAST - 1`` cycles after the frame start, so ``BUILD_LAST`` counts the
frame start cycle and the publish cycle both. The specification's "counted
from the frame start cycle to the cycle in which the map is published" allows
this count. The tests accept a publish cycle ``BUILD_LAST - 1`` or
``BUILD_LAST`` cycles after the frame start and aim at the one the cause
gives.

Checks in every test
--------------------

======================================  =====================================
Check                                   Source of the expected value
======================================  =====================================
Every map beat equals the model's       Model
Header first, with the record count;    Specification
last on the final beat only; records
in start order without overlap
Sequence numbers of the maps read       Specification
follow each other from 0 after reset
No record ends beyond ``FRAME_WORDS``   Specification
as taken at its build start
Every register read, PSLVERR included   Model (its mask of known bits)
``o_irq`` at every edge where known     Model
Every ready and valid output low in     Interface document
every cycle of reset
No directed request taken with eight    Model's queue
queued
``o_onu_ready`` low in the two cycles   Specification
after a frame start that builds
A refused config write, read or state   Interface document
write sets ``TBL_CMD.ERROR``
``BUILD_WORST`` within the bound, and   Specification
no map first offered later than it
``o_onu_ready`` high in the two cycles  Specification
after a frame start with
``CTRL.ENABLE`` clear and no build
running
======================================  =====================================

Each test ends, where it can, at a quiet point (no build, no report waiting,
no table command busy) and reads every counter, the interrupt causes and the
status against the model. It prints ``METRIC build_cycles_worst <n> bound
<b>`` with the bound it applied, and fails when over.

Tests
-----

=============================  ================================================
Test                           What it checks
=============================  ================================================
``dba_init_walk``              Reset, the init walk within ``2 * 8 * NUM_ALLOC``
                               cycles, no input port ready before it ends, a
                               frame start and a table command during the walk
                               (ignored, and busy until the walk ends), the
                               tables as the walk leaves them, refused commands,
                               reset values, unmapped addresses, byte strobes,
                               the test and clear of interrupt causes, and an
                               empty map after the walk
``dba_fixed_assured``          Up to 64 entries on up to 16 ONUs with fixed words
                               (service intervals 1 to 4) and assured rates that
                               fit the frame, with reports and backpressure. In
                               every map, from the model's statistics, each
                               entry gets all its fixed and assured words due and
                               no shortfall is counted. From the maps themselves,
                               each fixed entry has a record of its fixed words
                               in every service interval.
``dba_overbooked``             32 entries with about 72,000 fixed words a
                               frame: a shortfall in every map, the last record
                               ending within 2,564 words of ``FRAME_WORDS`` and
                               never beyond it, and a smaller ``FRAME_WORDS``
                               written during a build taken from the next map
``dba_grant_limit``            One entry alone with 100,000 words queued: at
                               least four maps in eight with a record of
                               exactly 16,383 words; a directed allocation of
                               20,000 words cut to 16,383; fixed words one
                               above ``16,383 - DBRU_WORDS`` refused and at the
                               limit accepted, for two DBRu sizes
``dba_empty_maps``             Header-only maps back to back, maps of only
                               quiet windows (one or two a map, one the whole
                               frame), a window longer than the frame dropped
                               and counted once the queue has drained, and maps
                               whose ONUs are all in low power
``dba_record_limit``           Every entry wants a DBRu record and four directed
                               allocations are queued each map: each map holds
                               exactly ``MAP_RECORDS`` records and record cuts
                               are counted
``dba_slow_framer``            A stopped framer: two maps built, the next frame
                               starts skipped; the maps read afterwards are the
                               ones built. The last beat of a map taken in the
                               cycle of a frame start (skipped) and a frame start
                               in the next cycle (built). A framer that takes
                               three frames a map. A frame start a few cycles
                               into a build (overrun).
``dba_frame_at_publish``       With an empty table and then with traffic, and for
                               frame starts in even and in odd cycles: the
                               publish cycle found as above, then frame starts
                               aimed one cycle before it, in it and one cycle
                               after it. The first two are overruns
                               (``CNT_OVERRUNS`` and the overrun cause, no map
                               started, the build's map published and read), the
                               third starts a build. Each aimed build's
                               ``BUILD_LAST`` equals that of the probes, and
                               ``o_onu_ready`` is low in the publish cycle.
``dba_count_at_publish``       A ``CNT_MAPS`` clear a cycle before the publish
                               cycle leaves the map counted, one in the publish
                               cycle or after it does not (the interface's rule
                               for a counter write and its event)
``dba_overrun_cycle``          An overrun 8 to 23 cycles into a build, with a
                               ``CNT_OVERRUNS`` clear a cycle before, in and after
                               its frame start cycle, and an overrun cause clear
                               in it and in the two cycles after it: the count
                               and the cause belong to the frame start cycle.
                               Then ``o_irq`` from the overrun cause alone
                               against the model at every edge.
``dba_frame_disabled``         Frame starts with ``CTRL.ENABLE`` clear: on an
                               idle block, a few cycles into a build that
                               began before the clear, and with both buffers
                               full. Each is ignored. No map is built beyond
                               the build in flight, which publishes its map,
                               and ``CNT_MAPS``, ``CNT_OVERRUNS`` and
                               ``CNT_SKIPPED`` stay as they were. The next map
                               built takes the next sequence number.
``dba_enable_at_frame``        ``CTRL.ENABLE`` cleared and set by writes a
                               cycle before, in and after the frame start
                               cycle. A write in that cycle counts as accepted
                               before the frame start, so only the write a
                               cycle after it leaves the frame start to the
                               old value. The writes in the frame start cycle
                               come last.
``dba_overrun_no_buffer``      The framer holds the older map back while the
                               next build runs into the other buffer, so a
                               frame start finds a build running and no free
                               buffer. With the publish cycle found as above,
                               frame starts at a random point of the build, a
                               cycle before and in the publish cycle are
                               overruns and one a cycle after it is a skipped
                               map, each counted once and in its own counter
                               and cause. Then, with reports, frame starts in
                               the first half of the build are overruns.
``dba_reset_mid_build``        Resets at the start, middle and end of a build and
                               while the framer is in the middle of a map, each
                               followed by an APB read, a report, an ONU event, a
                               directed request and a frame start in the first
                               cycle after reset; the tables are written again
                               and maps follow
``dba_soak``                   Random contracts on every entry (a few out of ONU
                               order, a few refused), reports from the upstream
                               model, random ONU events, directed requests,
                               injected reports in and out of the window, config
                               rewrites (some moving the entry), register writes,
                               unmapped accesses and backpressure; every fourth
                               frame start meets an APB write, a report, an ONU
                               event and a directed request in its own cycle. In
                               every map the model's statistics show no entry
                               granted beyond its demand and fixed words or its
                               credits, and no idle word or starved entry that
                               the specification does not explain.
``dba_surplus_saturation``     Every surplus class with its own ONUs and weights
                               from 1 to 255, half of the entries without reports
                               and half with queues that never drain. In map m the
                               classes above class m mod 5 are in low power, so
                               each class in turn receives the capacity. Over 256
                               maps, from the maps read: each entry's words within
                               5 % of its weight's share of its class, no idle word
                               while an entry is still eligible unless its record
                               size, the record limit or a burst overhead explains
                               it, and no eligible entry of a class that covers one
                               record and one burst overhead per entry left without
                               surplus. ``BUILD_WORST`` within
                               ``24 * NUM_ALLOC + 512`` with every class active
``dba_surplus_capped``         One best-effort class of four non-reporting
                               entries on their own ONUs, weights 14, 1, 233
                               and 169, with ``FRAME_WORDS`` 40,000 and no
                               limit from the credits, so the weight-233 and
                               weight-169 shares pass the 16,383 words of a
                               record. Over 256 maps, from the maps read: each
                               entry's words within 5 % of its share of what
                               the class received, where an entry whose
                               weight's share passes its record limit gets the
                               limit and the rest is divided again by weight
                               among the others, and no word idle while an
                               entry is below its record limit
``dba_surplus_chain``          One best-effort class of five non-reporting
                               entries on their own ONUs, weights 255, 60, 14,
                               3 and 1 in table order, with ``FRAME_WORDS``
                               65,535 and no limit from the credits, so the
                               first three records fill one after the other
                               and what each leaves is divided again among the
                               rest. Over 256 maps, from the maps read: each
                               entry's words within 5 % of its share of what
                               the class received, found as for
                               ``dba_surplus_capped`` with the cap applied
                               again until no share passes its record limit,
                               and no word idle while an entry is below its
                               record limit
``dba_surplus_reserve``        Two inputs whose capacity covers one word and
                               one burst cost for each eligible entry, 256 maps
                               each. First, twelve weight-1 entries of best
                               effort 1, each alone on a profile-0 ONU with the
                               reset overhead of 64, and ``FRAME_WORDS`` 789.
                               Then non-assured entries with a word of credit
                               a map and best effort 0 entries, weights from 1
                               to 255, on ONUs of all four profiles (overheads
                               64, 40, 96 and 24), one ONU with an entry in
                               each class, one with two best effort 0 entries
                               and one with PLOAMu raised before every frame
                               start. From the maps read:
                               every entry has exactly one record of at least
                               one word in every map, and each map's words and
                               burst costs add up to ``FRAME_WORDS``. In the
                               first input each entry's words are also within
                               5 % of a twelfth of what the class received. Map
                               beats that differ from the model fail the run at
                               its end, so the figures are printed either way.
``dba_surplus_record_limit``   One best-effort class of saturated
                               non-reporting entries, four to an ONU (five in
                               the maximum build), with weight 1 where the
                               entry number is 5 modulo 16 and 40 elsewhere,
                               and ``FRAME_WORDS`` 65,535. Eight directed
                               allocations of 16 words are queued before every
                               frame start, so 56 records are left for 64
                               entries in the minimum build, 248 for 256 in
                               the default and 504 for 640 in the maximum.
                               Over 256 maps, from the maps read: every map
                               refuses some entry a record, every entry's
                               share comes to at least a word a map, and each
                               entry's words are within 5 % of the class's
                               words times its weight over the weight sum.
                               Map beats that differ from the model fail the
                               run at its end, so the figures are printed
                               either way.
``dba_reports_line_rate``      Every entry has a DBRu-only record in every map.
                               Bursts of one report a cycle for the two maps before
                               the last one built, up to ``2 * MAP_RECORDS + 64`` a
                               frame, split in four ways around a frame start:
                               ``o_report_ready`` never low, every report sent is
                               accepted, and every one is applied
``dba_stale_reports``          Reports for an entry beyond the table (not in the
                               maximum build, whose entry field cannot hold it),
                               for d of 0, 1, 8 and 255, for a snapshot slot never
                               valid and one without the entry's DBRu record, for
                               the map being built, and after reset for a map
                               before it: each counts ``CNT_STALE`` and leaves the
                               report table as it was
``dba_seq_wrap``               300 maps with reports from the upstream model and
                               frame starts as soon as each map is read: sequence
                               numbers wrap in order, no report is stale, every
                               report is applied and grants go on after the wrap
``dba_silent_onu``             One report of 100,000 words and then no more, for an
                               entry with 16,000 fixed words: over 1,080 maps (more
                               than 2^24 words granted after the report) the words
                               beyond the fixed ones never exceed what is left of
                               the report, and once it is used up the entry gets
                               exactly its fixed words. With ``G_START`` near the
                               wrap, ``G`` wraps while the report is valid.
``dba_config_rewrite``         An entry with a live report of 40,000 words is
                               rewritten keeping its Alloc-ID and ONU (report kept,
                               assured words granted from it), then moved to
                               another Alloc-ID and ONU (report and every snapshot
                               slot cleared, a report in flight for the old
                               allocation stale, no words granted to the new one)
``dba_over_grant``             Random contracts and traffic: in every map each
                               active reporting entry is granted at most its demand
                               at pass 1 plus its fixed words when due, taken from
                               the maps read, and the model counts no over-grant
``dba_onu_low_power``          An ONU with fixed, assured and surplus words gets
                               only DBRu-only records in low power, then a PLOAMu
                               record and FWI records, while another ONU is served,
                               and is served again from the map after it wakes
``dba_onu_fwi``                FWI on every record of its ONU from the next map, an
                               empty record with FWI for an ONU with nothing else
                               due, and neither after forced wake is turned off
``dba_onu_ploamu``             PLOAMu words between the overhead and the ONU's first
                               record, only that record flagged, an empty PLOAMu
                               record for an ONU with nothing else due, and no
                               PLOAMu in the map after it was placed
``dba_onu_event_at_build``     Enable, low power in and out, PLOAMu, FWI and
                               disable, each accepted in the cycle of a frame start
                               and seen in the map of that frame start
``dba_directed_quiet``         A quiet window alone moves the table's records behind
                               it and makes no record. Windows of 0 words and of the
                               whole frame are taken.
``dba_directed_full_queue``    Eight requests fill the queue and hold
                               ``o_directed_ready`` low, a ninth waits for a build,
                               and the eight are placed in queue order at the
                               starts the specification gives
``dba_directed_too_large``     A request larger than the capacity left waits and
                               holds the requests behind it, a directed allocation
                               with PLOAMu starts after its overhead and the PLOAMu
                               words, and requests larger than the frame are
                               dropped and count ``CNT_DIRECTED_DROPPED``
``dba_directed_table_full``    A window and four allocations in each map ahead of a
                               table that asks for more words or records than the
                               map holds: the directed records come first at the
                               specified starts and the table fills the rest
=============================  ================================================

Cover points
------------

The testbench counts each condition below where it happens and prints it as
``METRIC cover <name> <count>`` at the end of a passing run. A frame start
that builds nothing because the init walk is still running is counted apart
from one that finds ``CTRL.ENABLE`` clear, because the two are separate rules
of the specification. The ``_in_build`` and ``_no_buffer`` points count the
frame starts that also find a build running or both buffers holding a map.
``surplus_share_capped`` counts the maps in which a surplus entry's weight
share of what its class received is above its record limit.

==================================  ==========================================
Cover point                         Test that aims at it
==================================  ==========================================
``frame_start_built``               every test
``frame_start_in_init_walk``        ``dba_init_walk``, ``dba_reset_mid_build``
``frame_start_disabled``            ``dba_frame_disabled``,
                                    ``dba_enable_at_frame``
``frame_start_disabled_in_build``   ``dba_frame_disabled``
``frame_start_disabled_no_buffer``  ``dba_frame_disabled``
``frame_start_skipped``             ``dba_slow_framer``,
                                    ``dba_overrun_no_buffer``
``frame_start_overrun``             ``dba_slow_framer``,
                                    ``dba_frame_at_publish``,
                                    ``dba_overrun_cycle``,
                                    ``dba_overrun_no_buffer``
``frame_start_overrun_no_buffer``   ``dba_overrun_no_buffer``
``frame_start_at_publish``          ``dba_frame_at_publish``
``frame_start_with_last_beat``      ``dba_slow_framer``
``frame_start_with_report``         ``dba_soak``
``frame_start_with_onu_event``      ``dba_soak``
``frame_start_with_directed``       ``dba_soak``
``frame_start_with_apb_write``      ``dba_soak``
``reset_in_build``                  ``dba_reset_mid_build``
``reset_in_map_read``               ``dba_reset_mid_build``
``surplus_share_capped``            ``dba_surplus_capped``,
                                    ``dba_surplus_chain``
==================================  ==========================================

The script ``dv/tests/check_dba_cover.py`` takes the names from the first
column of this table, sums each point over the logs of a run of the
regression list and prints the hits and the tests that made them. It fails
when a point of the table is never hit, when a log prints a point that the
table does not name, when a cover line cannot be read, and when the log
folder or a log of the list is missing. A run that fails prints no cover
line, so its hits are not counted.

Running
-------

The testbench takes the parameters ``NUM_ALLOC``, ``NUM_ONU``,
``MAP_RECORDS`` and ``G_START`` of the build, and the plusargs ``+TEST=<name>``,
``+SEED=<n>``, ``+MAPS=<n>`` (maps of the tests that run a fixed number) and
``+TRACE`` (frame starts and beats). The regression list
``dv/tests/cases/dba_regress.list`` runs every test in the three builds, and
the soak with a second seed. ``dv/tests/cases/dba_random_init.list`` runs
``dba_soak``, ``dba_reset_mid_build``, ``dba_reports_line_rate`` and
``dba_init_walk`` in the open simulator with every register starting from a
random value, once in each of the three builds. Runs that fail and are known
stand in ``dv/tests/cases/dba_known_issues.list``.
