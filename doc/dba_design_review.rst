Rubellite-DBA design review
===========================

The plan of the allocation engine was reviewed before any design work by a
reviewer who had no part in it and was given only the requirements and the
plan (D1 to D5). Two more faults were found while the plan was written out as
the specification (D6, D7), and a second reviewer, given the requirements and
the specification, worked further cases through it (D8 to D18). D19 to D22
came up after the design was built. The fix of D22 was reviewed in the same
way by a reviewer given the requirements and the changed specification (D23).
D24 also came up after the design was built, and its fix was reviewed by a
reviewer given the requirements and the changed specification, who worked
cases through an independent model of the surplus rules (D25 to D28). D27
and D28 were mended in the specification's text. The fix of D25 and D26 was
reviewed in the same way, again with an independent model of the surplus
rules (D29 to D33). D29 and D33 were mended before the fix was taken into the
design. D30 to D32 are still open. Each row keeps the failing case, its
severity, what we changed and the test or run that covers it. Test names are
those of the block's regression list.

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
   * - D1
     - Surplus by deficit round robin with a small quantum under a budget of
       8 passes: a non-assured entry takes all 8 passes at 256 words each,
       best effort never runs, and 28,832 words of a 38,880-word frame stay
       idle every map.
     - high
     - Per class one share pass from a serial divide of free capacity by the
       class's weight sum, then one fill pass only when capacity and demand
       remain. At most two passes a class, and the build bound is
       ``24 * NUM_ALLOC + 512`` cycles.
     - ``dba_surplus_saturation`` (every class active, worst build time in the maximum build)
   * - D2
     - One awake ONU with 30,000 words of best-effort demand in a
       38,880-word frame: the record size 30,001 wraps to 13,617 in its
       14-bit field while the cursor moves 30,001 and ``G`` grows 30,000.
     - high
     - Every grant is held to 16,383 words less the DBRu words and the
       payload already granted in the map, and a config write with larger
       fixed words is refused.
     - ``dba_grant_limit``
   * - D3
     - An empty map has no beat to read, so its buffer is never released and
       the next build waits forever.
     - high
     - Every map starts with a header beat, and ``last`` is on the header of
       an empty map.
     - ``dba_empty_maps``
   * - D4
     - Maximum build, light load: about 183 reports arrive during the hold of
       drain and pass 1, a 64-entry FIFO fills after 760 cycles, and the
       upstream framer, which cannot pause an ONU, loses about 120 reports.
       A build delayed by a slow framer stretched the hold further.
     - high
     - A deeper report FIFO behind the 1R1W wrapper (see D11 for its final
       depth), and a map whose buffer is still being read is skipped and
       counted, never delayed.
     - ``dba_slow_framer``, ``dba_reports_line_rate``
   * - D5
     - 4,096 fixed words a frame and a last report of 40,000 words whose ONU
       has gone silent: after 4,096 maps the 24-bit ``G - Gref`` wraps to 0
       and the stale 40,000 words are granted again, every 0.512 s. Zeroing
       ``G`` at a config change did the same at once.
     - high
     - Pass 1 clears a report once ``G - Gref`` reaches its occupancy, the
       occupancy is clamped below ``2^24 - 2^15``, and ``G`` is never reset.
     - ``dba_silent_onu`` (default build over 1,080 maps, and the build whose grant counters start near their wrap)
   * - D6
     - An entry has a DBRu record in map ``s - 256`` and none in the maps
       since that share its snapshot slot. A late or repeated report for map
       ``s`` matches the slot's old tag ``s mod 256`` and takes a ``Gref``
       256 maps old, so its demand is wrong.
     - medium
     - Layout writes slot ``m mod 8`` of every entry in every map, valid only
       with a DBRu record, so a slot never holds a tag older than 8 maps.
     - ``dba_seq_wrap``, ``dba_stale_reports``
   * - D7
     - A report for the map just built is accepted before or after that map
       is published, depending on the cycle in which the build ends. A
       transaction-level model cannot tell which.
     - low
     - A report is in the window only when ``(m - s) mod 256`` is 2 to 7,
       which never depends on the publish cycle. D15 records its cost.
     - ``dba_stale_reports``
   * - D8
     - 64 ONUs with one best-effort entry each, weight 1: the share of 607.5
       words leaves out the 64-word burst overhead of every new burst, the
       share pass runs out after 57 entries, and the last six entries in
       visit order go 192 maps in a row without surplus (25 % of the class
       average over 256 maps).
     - high
     - Pass 1 forms a burst reserve per class (overhead and PLOAMu words of
       every ONU with an eligible entry and no record yet), and the share is
       taken from the free capacity less that reserve.
     - ``dba_surplus_saturation`` (missed maps)
   * - D9
     - A quiet window of 40,000 words in a 38,880-word frame heads the
       directed queue. It never fits, the queue fills behind it, and ranging
       stops until reset.
     - high
     - A request whose cost alone exceeds ``FRAME_WORDS`` leaves the queue
       unplaced and counts ``CNT_DIRECTED_DROPPED``.
     - ``dba_directed_too_large``
   * - D10
     - A directed allocation with the PLOAMu flag was charged no PLOAMu words,
       so its PLOAMu field overlapped the burst before it, or the previous
       upstream frame.
     - high
     - A directed allocation with PLOAMu set starts after the overhead and
       the PLOAMu words and is charged both.
     - ``dba_directed_too_large``; the layout proof
   * - D11
     - Maximum build, 512 DBRu-only records of 2 words in each of two maps,
       placed at the end of one upstream frame and the start of the next:
       about 836 reports arrive during one hold and a FIFO of
       ``MAP_RECORDS + 64`` loses about 260.
     - high
     - The report FIFO holds ``2 * MAP_RECORDS + 64`` reports.
     - ``dba_reports_line_rate``
   * - D12
     - With the report unit applying one report every two cycles, a full
       FIFO at the frame start needs a drain longer than the 512 cycles the
       build bound allows for it.
     - medium
     - The specification states the drain rate and the bound
       ``24 * NUM_ALLOC + 512 + 2 * R`` for ``R`` waiting reports. The bound
       of the targets applies when none wait. A faster drain is not built.
     - ``dba_soak``, ``dba_reports_line_rate`` (bound with the drain term)
   * - D13
     - Entry 7 is rewritten from Alloc-ID 1030 of ONU 3 to Alloc-ID 2000 of
       ONU 9 while a report of 40,000 words is live. The new allocation is
       granted data it never reported, and an in-flight report of ONU 3
       matches its snapshot.
     - medium
     - A config write that changes the Alloc-ID or ONU clears the entry's
       report and its eight snapshot slots.
     - ``dba_config_rewrite``
   * - D14
     - The targets "no idle word", "no map without surplus" and "no
       over-grant" cannot hold as written: the 14-bit record size, the record
       limit, the burst overhead and non-reporting entries defeat them.
     - medium
     - The specification's targets state their conditions.
     - ``dba_surplus_saturation``, ``dba_over_grant``
   * - D15
     - Builds pause after map 9, and the ONUs' reports for map 9 arrive: with
       ``d = 1`` they are stale, although map 9 was published and sent.
     - medium
     - Kept, for D7's reason. The ONU's next report restores its demand, and
       the specification says so.
     - ``dba_stale_reports``
   * - D16
     - Zero-size records (a forced-wake record, or DBRU_WORDS 0) share a start
       with the next record, which a property of increasing starts forbids.
     - low
     - Starts are non-decreasing, and each record ends at or before the next
       one's start.
     - the layout proof (zero-size records), ``dba_onu_fwi``
   * - D17
     - A frame start in the cycle a map is published had no defined outcome.
     - low
     - The build still counts as running in its publish cycle, so that frame
       start is an overrun.
     - ``dba_frame_at_publish`` (frame starts a cycle before, in and after the
       publish cycle, which the test finds from the map cause)
   * - D18
     - The specification and the interface named the report and ONU-event
       ready ports differently.
     - low
     - The specification uses the interface's names.
     - document only
   * - D19
     - A frame start 8 to 23 cycles into a build is an overrun, but the count
       and the cause landed a cycle after the frame start. A ``CNT_OVERRUNS``
       clear written in the frame start cycle left the overrun counted, an
       overrun cause clear in the next cycle left the cause set, and ``o_irq``
       rose a cycle late. A skipped map was late in the same way.
     - low
     - The frame unit sends the overrun and the skipped map to the counters
       and causes in the frame start cycle. Their other terms come from flops,
       so the path from ``i_frame_start`` gains only a gate.
     - ``dba_overrun_cycle`` (the overrun only)
   * - D20
     - A ``CTRL.ENABLE`` write accepted in the cycle of a frame start was
       taken after it. A clear in that cycle still let the frame start build,
       and a set left it ignored, because the frame unit read the enable
       register, which a write changes only at the end of its access cycle.
     - low
     - The register block decodes a write to ``CTRL`` with byte 0 strobed in
       the setup cycle, where APB4 already holds the address, direction,
       strobes and data, and registers it with the written bit. In the access
       cycle that flop, with ``PSEL`` and ``PENABLE``, selects the written
       bit for the frame unit, so the write decode stays off the path to the
       build decision. An assertion checks that this bit equals the register
       after every access cycle. ``FRAME_WORDS``, ``DBRU_WORDS``,
       ``PLOAMU_WORDS`` and ``OVERHEADn`` needed no change, because the build
       takes them in the cycle after its frame start, when a write of the
       frame start cycle has landed.
     - ``dba_enable_at_frame`` (a set and a clear a cycle before, in and
       after the frame start cycle)
   * - D21
     - Four saturated entries of one surplus class with weights 14, 1, 233
       and 169 at 40,000 words a frame. The weight-233 share passed the
       16,383-word record, and the fill pass gave the excess to the first
       entry in visit order, so the weight-14 entry got 297 % more than its
       share and the weight-169 entry 25 % less.
     - high
     - The first share round lists the entries that can still take words, up
       to two more rounds share what is left by the listed weight, and the
       fill pass visits only the list.
     - ``dba_surplus_capped``, ``dba_surplus_saturation``, ``dba_soak`` (build
       time)
   * - D22
     - Five saturated entries of one surplus class with weights 255, 60, 14, 3
       and 1 at 65,535 words a frame. The three share rounds filled the
       weight-255, weight-60 and weight-14 records in turn, and the fill pass
       gave the 8,856 words left to the weight-3 entry, so the weight-1 entry
       got 54.3 % less than its share.
     - high
     - A round after the third runs when the one before it capped an entry,
       up to four such rounds a build. The first round of a class reads a
       chain of its eligible entries that pass 1 links, which pays for the
       later rounds within the build bound.
     - ``dba_surplus_chain``, ``unit_pass_budget`` (build time, three builds)
   * - D23
     - Found on the first draft of the D22 fix, which went on only after a
       filled record. Six entries of one class in the minimum build at
       65,535 words, weights 1 and 1 without credit limits and 255, 128, 64
       and 32 whose maximum rate and bucket are 6,000 to 16,000 words. The
       third round capped the weight-64 entry by its credit, no fourth round
       ran, and the fill pass gave the first weight-1 entry 15,938 words a
       map against 1,212 for the second.
     - high
     - Any entry held below its want by demand, credit or record size counts
       as capped and brings another round.
     - ``dba_soak``, ``dba_over_grant`` (maps with rounds after the third,
       against the reference model)
   * - D24
     - Twelve weight-1 entries of one surplus class, one per ONU with a
       64-word overhead each, at ``FRAME_WORDS`` 789 in the default build.
       The carried remainders let the entries visited first in the first
       share round spend the overhead that the reserve kept for the entries
       visited later, so the last entry visited got no record, mostly the
       same one. Entry 11 went without a record in 52 of the first 64 maps.
     - high
     - The first share round caps each grant by ``free - hold``, where the
       hold is the class's burst reserve as it then stands plus a word for
       each entry still to visit, and every entry wants at least one word in
       that round. A grant held back by capacity carries a remainder of
       ``2^16 - 1`` when its share came to a word, and each class's start
       point moves one eligible entry a map.
     - ``dba_surplus_reserve`` (three builds)
   * - D25
     - Maximum build at 65,535 words, 640 saturated entries of one
       best-effort class, five to an ONU on 128 ONUs with 64-word overheads,
       weights 1 and 16 in turn. Only 512 records fit, so 128 entries are
       refused a record in every map. They stay listed with their weight in
       ``W'``, their shares of the second and third rounds are left for the
       fill pass, and the fill pass gives them to the first listed entry,
       541 words a map on average and 831 at most. Over 256 maps a weight-1
       entry got 47 % more than its share among the entries with a record.
     - medium
     - An entry refused for want of a free record, or because its fixed cost
       is above ``free``, leaves the list and adds no weight to ``W'``.
       Neither refusal can lift later in the map. The first round of a class
       that is short of records starts from a record point that moves to the
       first entry the round refused, so the refusals go round the class
       (D29).
     - ``dba_surplus_record_limit`` (three builds)
   * - D26
     - The proportion target cannot hold in two cases the specification
       allows. With 64 saturated entries of one class on their own ONUs,
       64-word overheads, one of weight 1 and 63 of weight 255, at
       ``FRAME_WORDS`` 12,096, the weight-1 share is half a word a map, but
       the first round wants a word for it, as the no-starvation target
       needs, so it takes 100.8 % more than its share. In the case of D25 the
       start point moves one entry a map while 128 entries are refused a
       record, so over 256 maps an entry is refused in 0 to 128 maps and
       the totals differ from the weights' proportion by -38.1 % to
       +52.4 %.
     - medium
     - The proportion target now covers the entries whose share is at least
       a word a map, and the Surplus section says what the others take. The
       record-limit case is mended with D25 for weights like those of D25.
       What is still open near the record limit is D30.
     - specification text; ``dba_surplus_record_limit`` (three builds)
   * - D27
     - The conditions in the targets name the burst overhead alone. One
       entry whose ONU has a 64-word overhead and PLOAMu pending, with
       ``PLOAMU_WORDS`` 40 and ``FRAME_WORDS`` 100, finds capacity for one
       record and one burst overhead, yet its burst costs 104 words with the
       PLOAMu words and no record can be made. One entry with a 64-word
       overhead at ``FRAME_WORDS`` 64 leaves 64 words idle, which the
       idle-word target allows only for an overhead larger than the words
       left.
     - low
     - The targets now speak of the burst cost (the overhead plus the
       PLOAMu words when pending), counted once per ONU, of a free record for
       each such entry, and of a burst cost that leaves no word of the words
       left.
     - specification text only
   * - D28
     - In the first share round an entry is refused for want of a free
       record while ``free - hold`` is also below its want. The remainder
       rule says only that a grant held back by capacity carries
       ``2^16 - 1``, so the reference model and the design may carry
       different remainders and part from the next map on.
     - low
     - The remainder rule now says that a grant held back by capacity
       carries ``2^16 - 1`` whether or not a record is free, and the
       reference model and the design do so.
     - the reference model's own tests (not in ``make test``); no top-level
       test reaches the case
   * - D29
     - With one start point that moves to the first entry the first round
       refused a record, and one entry on when it refused none, a map short
       of records followed by one that is not takes the point back. Minimum
       build, 64 saturated weight-1 entries on 16 ONUs, ``FRAME_WORDS``
       16,000, one directed allocation in even maps only: the same entry is
       refused in every even map and ends 50 % under its share.
     - high
     - Each class keeps a hold point and a record point. The first round
       starts from the record point when fewer records are free than the
       class has eligible entries without one, and from the hold point
       otherwise, and only the point it started from moves.
     - ``unit_pass_records`` (record-point rounds kept through a round
       from the hold point), and the reference model's own tests (not in
       ``make test``)
   * - D30
     - A refused entry gets nothing in that map, and nothing carries what it
       was owed into later maps, so near the record limit the proportion
       target holds only while the refused weight is about the same in every
       map. With 64 entries, 56 records, one weight-255 and 63 weight-1
       entries, the weight-255 entry and the seven weight-1 entries refused
       with it end about 10 % under their share, and the other 56 about 48 %
       over. With 55 records held by entries of no class and one record left
       for nine entries, eight of weight 255 and one of weight 1, the
       weight-1 entry took 448,000 words in 256 maps against a share of
       2,007.
     - high
     - None yet. Records would have to be handed out by weight, which needs
       a record credit per entry that the state table does not hold. Listed
       among the known issues.
     - open, no test
   * - D31
     - The proportion target does not name the 14-bit record size. In the
       Surplus section's example of five entries with weights 255, 60, 14,
       3 and 1, the weight-255 entry is held to 16,383 words against a
       proportional 49,939.
     - medium
     - None in the text. The tests measure the target against shares that
       give an entry the record size caps its full record and divide the
       rest by weight among the others.
     - ``dba_surplus_capped``, ``dba_surplus_chain``
   * - D32
     - Pass 1 visits the table in order from entry 0 in every map. Minimum
       build, 64 reporting entries with a DBRu due in every map and four
       directed allocations a map: pass 1 runs out of records at entry 60 in
       every map, so entries 60 to 63 never carry a DBRu, their demand stays
       0, and their ONU never gets its FWI or PLOAMu placed.
     - medium
     - None yet. The case is older than D25's fix and was not changed by it.
       A record point for pass 1 would spread the refusals as D29's does.
       Listed among the known issues.
     - open, no test
   * - D33
     - The text did not say whether an entry that needs a new record when
       none is free counts as refused when its grant would have been 0 in
       any case. The two readings give different grants from the next map
       on.
     - low
     - The Surplus section says that such an entry is refused whatever its
       grant would have been. The reference model and the design do so.
     - no test reaches a case where the readings differ

The named tests run in ``make test`` in the three builds (``dba_silent_onu``
also in the test build whose grant counters start near their wrap), and the
layout proof runs in ``make formal``.
