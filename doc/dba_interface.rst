Rubellite-DBA interface
=======================

This document gives every port and register of ``rbl_dba`` as seen from
outside, and the outcome wherever two requests meet on one table entry,
register or buffer. Behaviour behind the ports is in the Rubellite-DBA
specification.

Ports
-----

Every port is synchronous to ``i_clk``. A valid/ready transfer takes place in
a cycle where both are high. A source holds valid and its payload until the
transfer. Every ready and valid output of the block is low in every cycle in
which ``i_rst_n`` is low, the first included.

Clock and reset
~~~~~~~~~~~~~~~

===========  ===  =====  ====================================================
Port         Dir  Width  Description
===========  ===  =====  ====================================================
``i_clk``    in   1      Clock, 622.08 MHz
``i_rst_n``  in   1      Reset, synchronous, active low; APB too
===========  ===  =====  ====================================================

APB4
~~~~

================  ===  =====  ===============================================
Port              Dir  Width  Description
================  ===  =====  ===============================================
``i_psel``        in   1      Select
``i_penable``     in   1      Access phase
``i_pwrite``      in   1      Write
``i_paddr``       in   12     Byte address, word aligned
``i_pwdata``      in   32     Write data
``i_pstrb``       in   4      Byte strobes; a write with any strobe low is
                              applied to the strobed bytes only
``i_pprot``       in   3      Ignored
``o_prdata``      out  32     Read data
``o_pready``      out  1      Ready; every access takes one access cycle
``o_pslverr``     out  1      Slave error on an unmapped address, or on a
                              write to ``TBL_INDEX``, ``TBL_DATAn`` or
                              ``TBL_CMD`` while a command is busy
``o_irq``         out  1      Level, OR of the enabled interrupt causes
================  ===  =====  ===============================================

Frame and map
~~~~~~~~~~~~~

==================  ===  =====  =============================================
Port                Dir  Width  Description
==================  ===  =====  =============================================
``i_frame_start``   in   1      One-cycle pulse at each downstream frame start
``o_map_valid``     out  1      A beat is offered
``i_map_ready``     in   1      The framer takes the beat
``o_map_header``    out  1      The beat is a header
``o_map_last``      out  1      The beat is the last of its map
``o_map_data``      out  49     A record (``record_t``) or a header
                                (``header_t``: sequence number in bits
                                17:10, record count in bits 9:0)
==================  ===  =====  =============================================

Record fields in ``o_map_data``, most significant first:

============  ======  =======================================================
Field         Bits    Meaning
============  ======  =======================================================
alloc_id      48:35   Alloc-ID
start         34:19   Start time in words
size          18:5    Grant size in words, DBRu words included
dbru          4       DBRu flag
ploamu        3       PLOAMu flag
fwi           2       Forced-wake indication
profile       1:0     Burst profile
============  ======  =======================================================

Reports
~~~~~~~

========================  ===  =====  =======================================
Port                      Dir  Width  Description
========================  ===  =====  =======================================
``i_report_valid``        in   1      A report is offered
``o_report_ready``        out  1      Low only in reset, during the init
                                      walk and with the FIFO full
``i_report_entry``        in   10     Entry index
``i_report_seq``          in   8      Sequence number of the map whose DBRu
                                      record carried the report
``i_report_occupancy``    in   24     Queue occupancy in words
========================  ===  =====  =======================================

ONU events
~~~~~~~~~~

====================  ===  =====  ===========================================
Port                  Dir  Width  Description
====================  ===  =====  ===========================================
``i_onu_valid``       in   1      An event is offered
``o_onu_ready``       out  1      Low in reset, during the init walk and
                                  while a build runs
``i_onu_index``       in   8      ONU; an index at or above ``NUM_ONU`` is
                                  taken and ignored
``i_onu_event``       in   3      ``onu_event_e``: 0 enable, 1 disable,
                                  2 set profile, 3 low power in, 4 low power
                                  out, 5 forced wake on, 6 forced wake off,
                                  7 PLOAMu request
``i_onu_profile``     in   2      Profile for set profile
====================  ===  =====  ===========================================

Directed requests
~~~~~~~~~~~~~~~~~

=========================  ===  =====  ======================================
Port                       Dir  Width  Description
=========================  ===  =====  ======================================
``i_directed_valid``       in   1      A request is offered
``o_directed_ready``       out  1      Low in reset, during the init walk
                                       and with the 8-entry queue full
``i_directed_kind``        in   1      0 directed allocation, 1 quiet
                                       window
``i_directed_alloc_id``    in   14     Alloc-ID of an allocation
``i_directed_words``       in   16     Size of an allocation or length of a
                                       window
``i_directed_dbru``        in   1      Flags of an allocation
``i_directed_ploamu``      in   1
``i_directed_fwi``         in   1
``i_directed_profile``     in   2      Burst profile of an allocation
=========================  ===  =====  ======================================

Registers
---------

Every register is 32 bits at a word address. Unlisted addresses answer with
``PSLVERR`` and read as 0. Reserved bits read as 0 and ignore writes. Writes
to read-only registers are ignored without an error, and ``IRQ_TEST`` reads
as 0. A counter write clears the strobed bytes only.

============  ================  ====  ==========  ===============================
Offset        Name              Type  Reset       Fields
============  ================  ====  ==========  ===============================
0x000         ``ID``            RO    0x44420100  Block identity and version
0x004         ``CTRL``          RW    0           bit 0 ``ENABLE``: frame starts
                                                  begin builds
0x008         ``FRAME_WORDS``   RW    38,880      bits 15:0
0x00C         ``DBRU_WORDS``    RW    2           bits 7:0
0x010         ``PLOAMU_WORDS``  RW    12          bits 7:0
0x014-0x020   ``OVERHEADn``     RW    64          bits 11:0, burst overhead of
                                                  profile ``n``
0x030         ``TBL_INDEX``     RW    0           bits 12:0, entry (config,
                                                  state, report) or
                                                  ``entry * 8 + slot`` (snapshot)
0x034-0x040   ``TBL_DATAn``     RW    0           Data words 0 to 3 of a table
                                                  entry
0x044         ``TBL_CMD``       RW    0           write: bit 0 write, bits 5:4
                                                  table, starts a command; read:
                                                  bit 31 busy, bit 30 error of
                                                  the last command
0x050         ``STATUS``        RO    0           bit 0 init done, bit 1 build
                                                  running, bit 2 a map has been
                                                  published, bits 15:8 sequence
                                                  number of the last published
                                                  map
0x054         ``BUILD_LAST``    RO    0           bits 16:0, cycles of the last
                                                  build
0x058         ``BUILD_WORST``   RO    0           bits 16:0, most cycles of a
                                                  build since reset
0x060         ``IRQ_STATUS``    W1C   0           Sticky causes, bit positions
                                                  below
0x064         ``IRQ_ENABLE``    RW    0           Cause enables
0x068         ``IRQ_TEST``      WO    0           Writing 1 sets the cause
0x080-0x0A4   ``COUNTERn``      RW    0           Saturating 32-bit event
                                                  counters; a write clears
============  ================  ====  ==========  ===============================

============  ===  ==============  ==========================================
Counter       n    Cause bit       Event
============  ===  ==============  ==========================================
maps          0    0 map           A map published
overruns      1    1 overrun       A frame start found a build running
reports       2    --              A report applied
stale         3    6 stale         A stale report dropped
shortfall     4    3 shortfall     An entry short of fixed or assured words
record cuts   5    4 record cut    A record refused by the record limit
order errors  6    5 order error   A record dropped for a second burst
skipped       7    2 skipped       A frame start found no free buffer
directed      8    --              A directed request placed
dropped       9    --              A directed request that can never fit
                                   dropped
--            --   7 table error   A table command was refused
============  ===  ==============  ==========================================

Indirect table access
~~~~~~~~~~~~~~~~~~~~~

Software writes ``TBL_INDEX`` and, for a write, ``TBL_DATA0`` to
``TBL_DATA3``, then ``TBL_CMD`` with byte 0 strobed (a write without it starts
nothing). ``TBL_CMD`` reads back only busy and error. ``TBL_CMD.BUSY`` stays set until the command
is done, and a read command leaves the entry in ``TBL_DATAn``. Commands run
only when the init walk is done and no build is running, so a command
written during a build waits for its end. Only the config table can be
written. A refused command sets ``TBL_CMD.ERROR``, raises ``IRQ_TABLE_ERROR``
and changes no table. A command is refused when it writes a table other than
config, its index is out of range, or it writes a config entry whose fixed
words exceed ``16,383 - DBRU_WORDS`` (the value when the command runs), whose
ONU is at or above ``NUM_ONU``, or whose class is above 5. A refused read
leaves ``TBL_DATAn`` as they were, and a command that is not refused clears
the error bit. A read fills all four data words, with zeros above the
entry's width. Reserved config bits are not stored and read as 0. The
new-configuration flag cannot be read.

Table words
~~~~~~~~~~~

=========  ======  ========================================================
Table      Word    Fields
=========  ======  ========================================================
config     0       bits 13:0 Alloc-ID, 23:16 ONU, 26:24 surplus class
                   (0 none, 1 non-assured, 2 to 5 best effort 0 to 3),
                   30 reporting, 31 enable
config     1       bits 13:0 fixed words, 19:16 service interval minus 1,
                   23:20 DBRu period (0 never), 31:24 weight
config     2       bits 15:0 assured rate, 31:16 maximum rate (words a
                   frame)
config     3       bits 15:0 assured bucket, 31:16 maximum bucket (words)
state      0 to 3  bits 119:96 ``G``, 95:80 assured credit, 79:64 maximum
                   credit, 63:48 share remainder, 47:44 service-interval
                   phase, 43:40 DBRu phase, 39:16 demand, 15:2 payload,
                   1 DBRu due, 0 has a record
report     0 to 1  bit 48 valid, bits 47:24 occupancy, 23:0 ``Gref``
snapshot   0 to 1  bit 32 valid, bits 31:24 tag, 23:0 ``G``
=========  ======  ========================================================

Requests that meet
------------------

================================  ===========================================
Meeting                           Outcome
================================  ===========================================
A transfer and a frame start in   The transfer counts as accepted before the
the same cycle                    frame start, and the build uses it.
A table command and a build       A command accepted before the frame start
                                  completes first and the build uses it. A
                                  command accepted later waits for the end
                                  of the build.
A register write and a build      The build uses the values of
                                  ``FRAME_WORDS``, ``DBRU_WORDS``,
                                  ``PLOAMU_WORDS`` and ``OVERHEADn`` written
                                  before its frame start. A write whose
                                  access cycle is the frame start cycle
                                  counts as written before it.
A report and pass 1 on one entry  A report accepted before the frame start
                                  is applied before pass 1 reads the entry.
                                  A later one waits until pass 1 ends.
An ONU event and a build          The event port is not ready while a build
                                  runs.
A counter write and its event     The write wins, and the event of that
in the same cycle                 cycle is lost.
An ``IRQ_STATUS`` clear and its   The cause stays set.
cause in the same cycle
A reset and a map being read      ``o_map_valid`` drops in the first cycle
                                  of reset. The framer discards the part it
                                  read.
================================  ===========================================
