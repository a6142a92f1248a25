Rubellite-DBA specification
===========================

Rubellite-DBA is the dynamic bandwidth allocation engine of a 50G-class PON
OLT, one PON port per instance. Once per 125 us downstream frame it builds the
bandwidth map, the list of upstream allocations that the OLT's downstream
framer sends in the next frame header. Each map is computed from the service
contract of every allocation, the queue reports that the ONUs send back, and
the power state of each ONU. The block is usable without Rubellite-PSM and
shares no logic with it.

The block runs on one clock, ``i_clk`` at 622.08 MHz (77,760 cycles a frame),
with one synchronous active-low reset, ``i_rst_n``. It ends at decoded
interfaces. The downstream framer encodes the map, the upstream framer
decodes queue reports, and the OLT's activation and power logic send decoded
requests and events. Ports and registers are given in the Rubellite-DBA
interface document.

Units of measure
----------------

Every size and time is in upstream words, the unit of a record's start time
and grant size. A frame holds ``FRAME_WORDS`` words (a register, at most
65,535). The upstream framer scales a report's queue occupancy to words
before it reaches the block.

==============  ==============================================================
Term            Meaning
==============  ==============================================================
entry           One row of the allocation table, addressed by its index
                ``0 .. NUM_ALLOC-1``. It holds an Alloc-ID, the ONU index and
                the contract.
record          One allocation structure of a map: Alloc-ID, start (16 bits),
                size (14 bits), DBRu, PLOAMu and FWI flags, burst profile.
burst           The records of one ONU in one map, contiguous in time and
                preceded by the overhead of the ONU's burst profile.
map ``m``       The map of the ``m``-th build since reset, counted from 0.
                Its sequence number is ``m mod 256``.
==============  ==============================================================

Parameters
----------

===============  =======  =======  =======  ====================================
Parameter        Minimum  Default  Maximum  Meaning
===============  =======  =======  =======  ====================================
``NUM_ALLOC``    64       256      1,024    Entries of the allocation table
``NUM_ONU``      16       64       256      ONUs
``MAP_RECORDS``  64       256      512      Records a map can hold
===============  =======  =======  =======  ====================================

The three columns are the shipped builds (``rtl/rbl_dba_min.f``,
``rtl/rbl_dba_default.f``, ``rtl/rbl_dba_max.f``). ``NUM_ALLOC`` and
``NUM_ONU`` are powers of two.

Units
-----

====================  ==========================================================
Unit                  Job
====================  ==========================================================
``rbl_dba_frame``     Build control: build start, the pass sequence, map
                      numbers, build time, overruns and skipped maps, the
                      register values taken at build start, the slot phase
``rbl_dba_tables``    The config, state, report and snapshot RAMs with their
                      slot multiplexers, the init walk and the software port
``rbl_dba_report``    Report intake, the report FIFO, the window check and the
                      snapshot lookup
``rbl_dba_pass``      Pass 1 and the surplus passes with the serial divider
``rbl_dba_layout``    The directed-request queue and the layout walk: start
                      times, flags, records, grant counters and snapshots
``rbl_dba_map_out``   Two map buffers and the beat stream to the framer
``rbl_dba_onu``       Per-ONU state from the ONU event port
``rbl_dba_regs``      APB4 registers, indirect table access, interrupt,
                      counters
====================  ==========================================================

Tables
------

=============================  ==============================================
Table                          Content per entry
=============================  ==============================================
config (``NUM_ALLOC``)         Alloc-ID, ONU, enable, reporting, fixed words,
                               service interval, assured rate and bucket,
                               maximum rate and bucket, surplus class,
                               weight, DBRu period
state (``NUM_ALLOC``)          grant counter ``G`` (24 bits, modulo), assured
                               and maximum credit, share remainder, service
                               and DBRu phases, and the per-map fields:
                               remaining demand, payload, DBRu due, record
                               made
report (``NUM_ALLOC``)         valid, occupancy (24 bits), ``Gref``
snapshot (``NUM_ALLOC x 8``)   valid, tag (8 bits), ``G``
=============================  ==============================================

Every table RAM takes one access a cycle, and the cycles alternate between two
slots. The build owns slot A of every table it reads and slot B of every
table it writes. The report unit and software take the slots that the build
leaves. Software table commands run only while no build is running, so
software never stalls a build. The ONU state is held in flops.

A configuration write sets the entry's new-configuration flag (the
configuration generation). Pass 1 clears it and resets the entry's credits,
phases and share remainder at the same time. ``G`` is never reset. A
configuration write that changes the entry's Alloc-ID or ONU also clears the
entry's report and its eight snapshot slots, because the queue they describe
belongs to another allocation. Reports still in flight for the old
allocation then fail the snapshot check.

Frame and build
---------------

A frame start (``i_frame_start``) begins a build of map ``m`` when the init
walk is done, ``CTRL.ENABLE`` is set, no build is running and a map buffer is
free. A frame start that finds a build still running counts an overrun and
raises ``IRQ_OVERRUN``. One that finds no free buffer, because the framer has
not read out the older of the two maps, counts a skipped map and raises
``IRQ_SKIPPED``. A frame start that finds both is an overrun. Neither starts a build, and map numbers count builds only.
Frame starts are ignored during the init walk and while ``CTRL.ENABLE`` is
clear.

A buffer is free from the cycle after the transfer of its last beat. The
register values ``FRAME_WORDS``, ``DBRU_WORDS``, ``PLOAMU_WORDS`` and the four
profile overheads are taken at build start and hold for the whole build.

A transfer on any input port that is accepted in the cycle of a frame start
counts as accepted before it. The build of map ``m`` uses every table write,
ONU event, directed request and report accepted before its frame start and
none accepted after it.

The build runs these steps in order:

1. Directed requests.
2. Drain: the reports accepted before the frame start are applied.
3. Pass 1.
4. Surplus, one class after the other.
5. Layout, then publication of the map.

The build time is counted from the frame start cycle to the cycle in which the
map is published. The drain applies one report every two cycles, so a build
whose frame start finds ``R`` reports waiting is published within
``24 * NUM_ALLOC + 512 + 2 * R`` cycles, and within ``24 * NUM_ALLOC + 512``
cycles (25,088 at the maximum build) when none wait. A frame start in the
publish cycle still finds the build running and is an overrun. ``BUILD_LAST`` and ``BUILD_WORST`` hold the last and
the largest build time since reset. Both the frame start cycle and the publish
cycle count, so a build whose frame start is in cycle ``F`` publishes its map
in cycle ``F + BUILD_LAST - 1``.

Directed requests
~~~~~~~~~~~~~~~~~

The directed-request queue holds 8 requests. At build start the requests
accepted before the frame start are taken in order while they fit, and the
first that does not fit stops the step. The rest stay queued in order for
later maps. A request whose cost alone exceeds ``FRAME_WORDS`` can never be
placed. When the step reaches it, it leaves the queue unplaced and counts
``CNT_DIRECTED_DROPPED``, and the step goes on with the next request. A
quiet window costs its ``words`` and makes no record. A directed allocation
makes one record with size ``min(words, 16,383)`` and the request's Alloc-ID,
flags and profile. Its PLOAMu words (``PLOAMU_WORDS`` when its PLOAMu flag is
set, 0 otherwise) sit between the overhead and the record, as for table
records, so its start is ``cursor + overhead + PLOAMu words`` and its cost is
the overhead of its profile plus the PLOAMu words plus the size. A request fits when its cost
is at most ``FRAME_WORDS`` less the cursor, and for an allocation when fewer
than ``MAP_RECORDS`` records are made. A quiet window of 0 words always fits.
The cursor starts at 0 and moves by the cost of each request taken. Each
request taken counts ``CNT_DIRECTED``.

Capacity ``free`` starts each map at ``FRAME_WORDS`` less the directed
requests' costs.

Pass 1
~~~~~~

Pass 1 visits the entries in table order. An entry is active when its config
``enable`` is set and its ONU is enabled. An inactive entry is passed over and
its state is left as it is. For an active entry ``e`` of ONU ``u``:

1. If the new-configuration flag is set, the assured and maximum credits,
   share remainder, service phase and DBRu phase are set to 0 and the flag is
   cleared.
2. Credits: ``AC = min(AC + assured_rate, assured_bucket)`` and
   ``MC = min(MC + max_rate, max_bucket)``.
3. Phases: fixed words are due when the service phase is 0, and DBRu is due
   when ``dbru_period`` is not 0 and the DBRu phase is 0. Each phase then
   counts up and returns to 0 when it reaches its period
   (``service_interval + 1`` frames, ``dbru_period`` frames). With
   ``dbru_period`` 0 the DBRu phase stays 0.
4. Demand. A non-reporting entry has demand ``2^24 - 1``. A reporting entry
   with no valid report has demand 0. Otherwise ``used = (G - Gref) mod 2^24``.
   If ``used >= occupancy`` the report is used up, its valid bit is cleared
   and the demand is 0, otherwise the demand is ``occupancy - used``.
5. The entry's record. The entry is the ONU's first entry if no earlier
   active entry of ONU ``u`` was visited in this pass 1. A record is wanted
   for DBRu when DBRu is due, and at the ONU's first entry when the ONU has
   PLOAMu or FWI pending. The record's fixed cost is the DBRu words if DBRu is
   due, plus, if ONU ``u`` has no record yet in this map, the overhead of its
   profile and, with PLOAMu pending, the PLOAMu words.
6. Grants. The 14-bit limit is ``lim = 16,383 - dbru_words(if due)``. With
   ``avail = free - fixed cost``, the fixed grant is
   ``gf = min(fixed_words if due else 0, avail, lim)`` and the assured grant is
   ``ga = min(demand - min(demand, gf), AC, avail - gf, lim - gf)``.
   An ONU in low power gets ``gf = ga = 0``.
   When the fixed cost exceeds ``free``, ``gf = ga = 0``.
7. The record is made when it is wanted or ``gf + ga > 0``, its fixed cost is
   at most ``free``, and fewer than ``MAP_RECORDS`` records are made. If it is
   not made, ``gf = ga = 0`` and the DBRu of this entry is dropped for the
   whole map (no later record of the map carries it). A record that was
   wanted or had ``gf + ga > 0`` when ``MAP_RECORDS`` records were already
   made counts ``CNT_RECORD_CUT`` once, whatever its fixed cost.
8. When the record is made: ``free -= fixed cost + gf + ga``, the record
   count grows by one, ONU ``u`` has a record in this map, the payload is
   ``gf + ga``, ``AC -= ga``, ``MC -= min(MC, gf + ga)`` and the remaining
   demand is ``demand - min(demand, gf) - ga``.
9. Shortfall. Let ``wf = fixed_words if due else 0`` and
   ``wa = min(demand - min(demand, wf), AC)``, each capped by ``lim``
   (``wf`` first). When the ONU is not in low power and ``gf + ga`` of step 6
   (before the record limit of step 7) is below ``wf + wa``,
   ``CNT_SHORTFALL`` counts once for the entry. A record refused only by the
   record limit therefore counts a shortfall only when the frame would also
   have left it short.

A record of an entry keeps the DBRu flag of step 3 for the whole map. Pass 1
also forms, for each surplus class, the sum of the weights of its eligible
entries and the number of its eligible entries without a record. An entry is eligible for surplus when it is active, its ONU is not in
low power, its class is not ``CLASS_NONE``, its weight is not 0, and after
pass 1 both its remaining demand and ``MC`` are above 0.

The burst reserve of a class is, at every point of the build after pass 1,
the sum of the burst costs of the ONUs that have an eligible entry of the
class and no record yet. An ONU's burst cost is the overhead of its profile
plus the PLOAMu words when PLOAMu is pending, and each ONU is counted once
per class. Pass 1 forms the reserves as it goes, and the ONU's first record,
in pass 1 or in any surplus pass of any class, takes its cost out of the
reserve of every class that counts it.

Surplus
~~~~~~~

The classes take their turn in strict priority: non-assured, then best effort
0 to 3. A class whose weight sum is 0 takes no pass. A class runs share rounds
and then a fill pass. Each round divides the capacity left by the weight of
the entries that can still take it, so what a capped entry cannot take is
divided again by weight among the others. The second and third rounds run
whenever capacity and listed entries remain. A later round runs only after a
round that capped an entry, and a build runs at most four rounds after a third
in all its classes together, which bounds the build time.

An entry can take words when it is eligible (Pass 1), its remaining demand
and ``MC`` are above 0, and its record has room, that is
``16,383 - dbru_words(if due) - payload > 0``. The class keeps a list of such
entries in visit order and the sum ``W'`` of their weights. The list is held
in a RAM of the pass unit with its own read and write ports, so it takes no
table slot. Pass 1 also links the eligible entries of each class in table
order in a second RAM of the pass unit, and keeps for each class its first and
last linked entry, their count ``N`` and the first one at or after each of
the class's two start points, so the first round reads only the entries of
its class.

Each class has two start points, the hold point and the record point, entry
numbers kept from map to map. Reset sets both to 0. When the class begins, its
first share round starts from the record point if fewer records are free than
the class has eligible entries without a record, and from the hold point
otherwise. After the round, the point it started from moves and the other
keeps its value. The point becomes the first entry that the round refused for
want of a free record, or, when the round refused none, the entry after the
one the round visited first (0 after entry ``NUM_ALLOC - 1``). A class that
takes no pass keeps both points.

With a record for every entry, the first round therefore begins one eligible
entry further on in each map. Near the record limit the next such map begins
with the entries that the last one left without a record, also when maps with
enough records come in between.

For a class with weight sum ``W``:

1. Share. A serial divider gives
   ``share = floor(max(free - reserve, 0) * 2^16 / W)`` with ``free`` and the
   class's reserve taken when the class begins.
2. First share round. The eligible entries of the class are visited in table
   order, starting at the first one at or after the start point chosen above
   (at the first of the class when there is none) and wrapping round. Each one
   computes ``q = weight * share + rem`` and wants ``max(floor(q / 2^16), 1)``
   words. The round holds back, at each entry, the class's reserve as it then
   stands and one word for each entry that the round visits after this one:
   ``hold = reserve + (N - 1 - k)`` for the entry visited ``k``-th, counted
   from 0. An entry whose ONU has no record yet has its own burst cost in the
   reserve, so its grant (below) is capped by ``free - hold`` in place of
   ``free - fixed cost``. After its grant each entry that can still take words
   is appended to the list and its weight is added to ``W'``.
3. Later share rounds. The second and the third round run when ``free > 0``
   and the list is not empty after the previous round. A fourth or later round
   runs under the same condition only when the previous round capped an entry
   and fewer than four rounds after a third have run in this build, in any
   class. An entry is capped when it is granted words and its grant is below
   its want because its demand, ``MC`` or ``lim`` is, and capacity did not
   hold it lower (a grant held by capacity in a later round leaves no
   capacity for another round). Each round starts from an empty list and
   ``W' = 0``. The divider gives ``share = floor(free * 2^16 / W')`` with
   ``W'`` and ``free`` as the previous round left them (no reserve). The entries of the previous round's list are
   visited in list order. Each one computes ``q`` as in step 2 and wants
   ``floor(q / 2^16)`` words, and each one that can still take words after its
   grant is appended to the new list.
4. Fill pass, when ``free > 0`` and the list is not empty after the last
   share round. The entries of the list are visited in list order. Each wants
   its remaining demand, ``rem`` is unchanged, and the list is not rebuilt.

In every round and in the fill pass an entry's grant is
``g = min(want, demand, MC, cap, lim)`` with
``lim = 16,383 - dbru_words(if due) - payload``. The capacity ``cap`` is
``max(free - hold, 0)`` in the first share round and ``free - fixed cost``
otherwise. The fixed cost is 0 when the entry already has a record in this
map, and otherwise as in pass 1 (DBRu words are never due here, because a due
DBRu already made a record). A new record needs a free record (otherwise
``CNT_RECORD_CUT`` counts and nothing is granted; the count is made once a
visit and only when ``g`` would be above 0) and a fixed cost of at most
``free``. When ``g > 0`` the grant is made: the payload, ``free``, ``MC`` and
the demand are updated as in pass 1, and a new record is counted. An entry
that drops out of the list stays out for the rest of the map, because its
demand, ``MC`` and room only shrink, and the fill pass would grant it nothing.
An entry refused for want of a free record (it needs a new record and none is
free, whatever its grant would have been), or because its fixed cost is above
``free``, is not appended to the list and its weight is not added to ``W'``. Neither refusal can lift later in the map, because the record count
only grows and ``free`` only shrinks, so the later rounds divide the capacity
among the entries that can still take it.

In a share round each entry's remainder is updated at every visit, also when
the grant is 0 or refused. It becomes ``q mod 2^16``, except when
``q >= 2^16`` and the capacity holds the grant below
``min(want, demand, MC, lim)``, whether or not a record is free: then it
becomes ``2^16 - 1``, so the entry carries up to a word of what it was owed
into its next visit instead of losing it. An entry that wanted its word only
because of the first round's minimum keeps ``q``, so a class that receives no
capacity in a map keeps its remainders as they were.

The hold keeps the entries visited first, whose wants the carried remainders
can raise above their share, from spending the burst cost or the word of an
entry that the round visits later. When ``free - reserve`` at the start of
the first round is at least ``N``, every entry of the class that has room and
a free record is granted at least one word in that round. The hold point
moves the entry visited last, whose grant the hold cuts first, from map to
map, and the carried remainder gives back up to a word of what a cut entry
was owed. An entry whose share comes to less than a word still wants one word
in the first round, so in a class where a weight's share is below a word a map
the low weights take more than their proportion.

When more entries of a class can take words than records are left, the
first round makes records in visit order until they run out and refuses the
rest. The refused entries take no part in the later rounds, so those rounds
divide what the refused entries would have taken among the entries with a
record, and the next map near the record limit begins with the refused
entries. The
records therefore go round the class, and every entry has a record in nearly
the same number of maps. For example, with 64 saturated entries of one class
and 56 records left, every map refuses 8 entries, the next map begins with
those 8, and over 8 maps every entry is refused exactly once.

A refused entry gets nothing in that map, and nothing carries what it was owed
into later maps. Its words over many maps therefore follow its weight only
while the weight of the refused entries is about the same in every map. With
one weight-255 entry and 63 weight-1 entries, none of them capped, and 56
records left, the refusals fall in fixed groups of eight entries. The
weight-255 entry is refused in one map of eight and takes 255/310 of the
capacity in each of the other seven, so it ends about 10 % below its
proportion, and so do the seven weight-1 entries refused with it. The other
56 weight-1 entries also share the map in which the weight-255 entry is
refused, and end about 48 % above theirs.

For example, take twelve weight-1 entries of one class on their own ONUs,
with a 64-word overhead each and ``FRAME_WORDS`` 789, so ``free - reserve`` is
21 words and the share 1.75 words. In a map where every remainder carried in
is at least a quarter of a word, each entry wants 2 words. The first nine
entries visited take 2 words each, and each of the last three finds
``free - hold`` at 1 word, takes 1 and carries just under a word into the next
map. Every entry has a record in every map, and over the maps each entry
averages about 1.75 words.

A record is filled when an entry's want is above its ``lim`` and it is granted
the whole ``lim``. A filled record holds 16,383 words and a frame at most
65,535, so at most four records of a map are filled. When only the record size
caps the shares, as under saturation, each round after a third follows a round
that filled a record, and the four rounds after a third that a build may run
are always enough. A build in which demand or credit caps entries in more
than four rounds after a third leaves what the last of them could not take to
the fill pass. A class runs at most seven rounds.

For example, take five entries of one class on their own ONUs with weights
255, 60, 14, 3 and 1, all saturated, ``FRAME_WORDS`` 65,535 and a 64-word
overhead for each ONU, so the class divides 65,215 words. In the first map
after reset the first round wants about 49,940 words for the weight-255 entry and fills its record. The
second round divides the 33,559 words left by 78 and fills the weight-60
record, and the third divides 21,180 by 18 and fills the weight-14 record.
Because the third round capped an entry, a fourth runs. It divides the 8,856
words left by 4, and the weight-3 and weight-1 entries end with 12,050 and
4,016 words, 3 to 1. No word is left for the fill pass. Later maps carry
other remainders in and give 12,049 and 4,017 words in some of them.

Layout
~~~~~~

Layout visits every entry in table order with a cursor that starts after the
directed requests. For an entry with a record:

1. If its ONU differs from the ONU of the previous placed record and already
   has a placed record in this map, the record would open a second burst. It
   is dropped, ``CNT_ORDER_ERROR`` counts, ``G`` is not advanced and its
   snapshot slot is written invalid. A dropped record and the directed
   records are never the previous placed record.
2. Otherwise at the ONU's first record the cursor moves by the profile's
   overhead and, with PLOAMu pending, by the PLOAMu words. That record
   carries the PLOAMu flag.
3. The record is written with ``start = cursor``,
   ``size = payload + dbru_words(if due)``, the DBRu flag, FWI when the ONU
   has FWI pending, and the ONU's profile. The cursor moves by the size.
4. ``G`` advances by the payload.

For every entry, with or without a record, layout writes snapshot slot
``m mod 8``: ``G`` before this map's payload, tag ``m mod 256`` and valid set
when the entry has a DBRu record in the map, valid clear otherwise. An
invalid slot gets the same ``G`` and tag. Layout also clears the per-map
fields of every active entry. An inactive entry never has a record, and its
state is not written, because pass 1 and surplus leave its per-map fields
clear. PLOAMu pending is cleared for every ONU whose
PLOAMu flag was placed. The map is published with its sequence number and
record count, ``CNT_MAPS`` counts and ``IRQ_MAP`` is raised. The map's beats
are the directed records in queue order, then the layout records in table
order, so starts never decrease.

Demand accounting
-----------------

``G`` counts every payload word granted to the entry. When the ONU's report
for map ``s`` arrives, it counts the data still queued, including what the
DBRu record of map ``s`` carried. The report unit therefore stores
``Gref = snapshot[e][s mod 8].G`` beside the occupancy, and pass 1 takes the
demand as the occupancy less everything granted since (Pass 1, step 4). The
occupancy is clamped to ``2^24 - 2^15 - 1``. A valid report is cleared once
``G - Gref`` reaches its occupancy, and ``G`` grows by at most 16,383 a map,
so the modulo difference never wraps while a report is valid.

A report ``(e, s, occupancy)`` is checked against ``m``, the map whose build
is the first to start after the report's acceptance, and against the number
``n`` of builds started before its acceptance. With
``d = (m - s) mod 256`` the report is stale when:

- ``e >= NUM_ALLOC``,
- ``d < 2`` or ``d > 7`` (a map not yet published, a future map, or one 8 or
  more maps back),
- ``d > n`` (no such map since reset), or
- snapshot slot ``s mod 8`` of entry ``e`` is not valid or its tag is not
  ``s`` (no DBRu record for the entry in that map).

Note that ``d = 1`` is stale even when map ``m - 1`` was published before the
report arrived, for example when builds pause after it. The rule keeps the
outcome independent of the cycle in which a build publishes, and the ONU's
next report restores its demand.

A stale report counts ``CNT_STALE``, raises ``IRQ_STALE`` and has no other
effect. Any other report is applied: the report table entry becomes valid
with the clamped occupancy and ``Gref``, replacing any earlier report, and
``CNT_REPORTS`` counts. The report FIFO holds ``2 * MAP_RECORDS + 64``
reports, because a hold can straddle the end of one upstream frame and the
start of the next, each carrying up to ``MAP_RECORDS`` reports.
Reports accepted before a frame start that begins a build are applied before
pass 1. Reports accepted after it wait in the FIFO until pass 1 ends.
``o_report_ready`` is low only in reset, during the init walk and with the
FIFO full.

ONU state
---------

Each ONU has: enabled, low power, FWI pending, PLOAMu pending and a 2-bit
burst profile, all clear after reset. Events set and clear them one at a time.
``ONU_SET_PROFILE`` takes the profile from the event. ``ONU_PLOAMU`` sets
PLOAMu pending until a map places the PLOAMu flag. ``o_onu_ready`` is low in
reset, during the init walk and while a build is running.

Map output
----------

A published map is read once as beats: a header beat (sequence number and
record count), then the records in start order, with ``last`` on the final
beat (on the header of an empty map). The framer reads maps in the order they
were published. A map is first offered in the fourth cycle after its publish
cycle at the earliest. A reset abandons any build and any map, and
``o_map_valid`` is low from the first cycle of reset.

Reset and init walk
-------------------

Reset clears every flop. The RAMs are not reset. After reset the init walk
writes every entry of every table: config, state, report and snapshot
entries all zero (disabled, invalid), except ``G``, which starts at
``(2^24 - G_START) mod 2^24``. ``G_START`` is a parameter of test builds
only and is 0 in every shipped build. It takes at most
``2 * 8 * NUM_ALLOC`` cycles. Until it ends, frame starts are ignored, table
commands stay busy, and the report, ONU event and directed ports are not
ready.

Targets
-------

``make test`` measures each target in every build.

- Every map holds exactly the reference model's beats.
- With contracts that fit the frame, every entry gets its fixed words in
  every service interval and its assured words up to its demand in every
  map.
- A reporting entry is never granted more payload than its reported demand
  plus its fixed words. A non-reporting entry is bounded by its credits
  only.
- Under saturation each surplus class divides the capacity it receives in
  proportion to weight within 5 % over 256 maps among its entries whose share
  is at least a word a map. In a class that receives
  capacity, no entry with demand, credit and a nonzero weight goes a map
  without surplus, provided the capacity covers one word for each such entry
  and the burst cost (overhead and PLOAMu words) of each of their ONUs that
  has no record yet, and a record is free for each such entry without one.
- No word of a frame is left idle while an eligible entry has demand and
  credit, except words that the 14-bit size of the entry's record, the
  record limit or a burst cost that leaves no word of the words left
  prevent it from taking.
- The worst build time is within ``24 * NUM_ALLOC + 512`` cycles when no
  reports wait at the frame start.
- Reports are taken at one per cycle into a FIFO with room.
