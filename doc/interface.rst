Curitiba-FTL interface specification
=====================================

Curitiba-FTL is a page-mapped flash translation layer that sits between the
transport layer of a UFS-class device controller and its NAND channel
sequencers. It owns the logical-to-physical (L2P) map, the superblock
allocator, garbage collection and the host-held map. It never moves user
data. Every data transfer is a flash descriptor that names external buffer
slots, and only map pages and P2L summaries pass through the block, on the
metadata stream pair. This document specifies what you see at the ports and
registers of ``cfl_top`` and what passes between its units. The Python
reference model and every test are written from it.

The block has one clock (``i_clk``, 360 MHz in ASAP7) and one synchronous
active-low reset (``i_rst_n``). Every handshake is valid/ready. A transfer
happens in a cycle where both are high. A valid, once asserted, stays
asserted with stable payload until the transfer.

Geometry
--------

Every size is a parameter of ``cfl_top``. The defaults are the product, and
the tests run the test geometry.

=================== ============================= ========== =======
Parameter           Meaning                       Full       Test
=================== ============================= ========== =======
``DIES``            NAND dies                     8          2
``PLANES``          planes per die                4          2
``PAGES``           pages per block               1,152      32
``SUPERBLOCKS``     superblocks                   1,024      64
``USER_LBAS``       user LBAs (4 KiB units)       2^27       24,576
``SEG_ENTRIES``     L2P entries per map segment   4,096      1,024
``SEGMENTS``        map segments                  32,768     24
``MAP_PAGE_UNITS``  units per map page            4          1
``HOST_MAP_EN``     host-held map present         1          1
``COLD_STREAM_EN``  cold stream present           1          1
=================== ============================= ========== =======

``SUPERBLOCKS`` is a power of two, and ``MAP_PAGE_UNITS`` is
``SEG_ENTRIES / 1024``, because one 4 KiB unit holds 1,024 L2P entries.

A page holds four 4 KiB units. A superblock is one block index on every
plane of every die. A die group is every plane page of one die at one page
index (16 units at full size, 8 at the test geometry). Within a superblock
the unit offset is::

    offset = ((page * DIES + die) * PLANES + plane) * 4 + unit

so consecutive placements fill one die group before moving to the next die,
and the dies of one page index are filled before the next page index. This
is the multi-plane order. A superblock has ``PAGES * DIES * PLANES * 4``
units (147,456 at full size, 512 at the test geometry).

A subregion of the host-held map is always 4,096 LBAs, so at the test
geometry it spans four segments and the user space is six subregions.

Encodings
---------

All structures are packed, most significant field first, exactly as declared
in ``cfl_pkg``. Widths are fixed at the full-size maxima, and smaller
geometries leave the upper values of a field unused.

Physical page address (``ppa_t``, 28 bits)

======== ====== ========================
Field    Bits   Meaning
======== ====== ========================
sb       27:18  superblock
page     17:7   page within the block
die      6:4    die
plane    3:2    plane
unit     1:0    4 KiB unit within page
======== ====== ========================

L2P entry (``l2p_t``, 32 bits)

======== ====== ====================================================
Field    Bits   Meaning
======== ====== ====================================================
kind     31:30  0 UNMAPPED, 1 MAPPED, 2 BUFFERED, 3 LOST
reserved 29:28  zero
value    27:0   PPA when MAPPED, write-buffer index when BUFFERED,
                zero otherwise
======== ====== ====================================================

An all-zero entry is UNMAPPED, so a cleared RAM holds a formatted map.

Out-of-band tag (``oob_t``, 29 bits), written with every unit and returned
with every read

======== ====== ==========================================================
Field    Bits   Meaning
======== ====== ==========================================================
kind     28:27  0 DATA, 1 MAP, 2 SUMMARY, 3 PAD
lba      26:0   LBA for DATA, segment for MAP, ``{sb, group}`` for
                SUMMARY (sb in bits 19:10, group in bits 9:0), zero for PAD
======== ====== ==========================================================

The flash model also stores the descriptor's 32-bit sequence number with
every unit and returns it with reads.

Buffer slot (``bslot_t``, 14 bits): ``pool`` (bits 13:12; 0 host, 1 GC,
2 metadata) and ``index`` (bits 11:0). A host slot index is the command's
slot base plus the unit number, modulo 4,096. A GC slot index is 0 to 15. A
metadata slot holds one map page or one summary. Its units are addressed as
``index = metadata_slot * 4 + unit``.

=============== ============================================================
Metadata slots  Use
=============== ============================================================
0 to 7          map page fill of MSHR 0 to 7
8 to 15         map page writeback of writeback table entry 0 to 7
16, 17, 18      summary of the host, GC and cold stream
19              pad data (content is never read back)
20, 21          summary reads of the garbage collector
22              summary of the map stream
23 to 31        unused
=============== ============================================================

Host interface
--------------

Ports
~~~~~

================== ===== ======= ===============================================
Port               Dir   Width   Meaning
================== ===== ======= ===============================================
``i_clk``          in    1       clock
``i_rst_n``        in    1       synchronous reset, active low
``i_cmd_valid``    in    1       host command valid
``o_cmd_ready``    out   1       host command ready
``i_cmd``          in    184     ``hcmd_t``
``o_rsp_valid``    out   1       response valid
``i_rsp_ready``    in    1       response ready
``o_rsp``          out   25      ``hrsp_t``
``o_fdesc_valid``  out   1       flash descriptor beat valid
``i_fdesc_ready``  in    1       flash descriptor beat ready
``o_fdesc``        out   246     ``fdesc_t``
``i_fcomp_valid``  in    1       flash completion beat valid
``o_fcomp_ready``  out   1       flash completion beat ready
``i_fcomp``        in    165     ``fcomp_t``
``i_flash_idle``   in    1       flash side holds no descriptor from the block
``o_exp_tvalid``   out   1       export stream (AXI4-Stream)
``i_exp_tready``   in    1
``o_exp_tdata``    out   128     one exported entry
``o_exp_tlast``    out   1       last entry of the subregion
``o_mout_tvalid``  out   1       metadata out stream (AXI4-Stream)
``i_mout_tready``  in    1
``o_mout_tdata``   out   128
``o_mout_tlast``   out   1       last beat of a map page or summary
``o_mout_tdest``   out   5       metadata slot
``i_min_tvalid``   in    1       metadata in stream (AXI4-Stream)
``o_min_tready``   out   1
``i_min_tdata``    in    128
``i_min_tlast``    in    1       last beat of a map page
``i_min_tid``      in    5       metadata slot
``i_psel``         in    1       APB4 slave
``i_penable``      in    1
``i_pwrite``       in    1
``i_paddr``        in    12
``i_pwdata``       in    32
``i_pstrb``        in    4
``i_pprot``        in    3       ignored
``o_pready``       out   1
``o_prdata``       out   32
``o_pslverr``      out   1
================== ===== ======= ===============================================

Host command (``hcmd_t``, 184 bits)

========= ======== ===========================================================
Field     Bits     Meaning
========= ======== ===========================================================
op        183:181  0 READ, 1 WRITE, 2 UNMAP, 3 FLUSH, 4 HMREAD, 5 EXPORT,
                   6 DEACTIVATE, 7 illegal
tag       180:176  command tag
lba       175:149  first LBA, or any LBA of the subregion for EXPORT and
                   DEACTIVATE
len       148:140  units, 1 to 256 (ignored by FLUSH, EXPORT, DEACTIVATE)
slot      139:128  host buffer slot base
entry     127:0    host-held map entry (``hmentry_t``), HMREAD only
========= ======== ===========================================================

Response (``hrsp_t``, 25 bits): ``tag`` (24:20), ``status`` (19:16),
``hint_valid`` (15), ``hint_subregion`` (14:0).

====== ================ ======================================================
Code   Status           Meaning
====== ================ ======================================================
0      OK
1      INVALID          illegal opcode, length 0 or over 256, range past the
                        user space, or HMREAD with a length other than 1
2      MEDIA_ERROR      a unit read failed or its entry is LOST
3      INTEGRITY        a plain read returned a unit whose OOB is not DATA of
                        the unit's LBA
4      READ_ONLY        WRITE or UNMAP while the block is read-only
5      NO_SLOT          EXPORT of a new subregion with every slot busy
6      ROTATE_KEY       EXPORT while no key is loaded, while the generation
                        counter is exhausted, or ended by a key rotation
7      UNSUPPORTED      EXPORT or DEACTIVATE without the host-held map
====== ================ ======================================================

A multi-unit READ reports INTEGRITY if any unit had an integrity error, else
MEDIA_ERROR if any unit failed, else OK. A WRITE, UNMAP or FLUSH that is
accepted always completes with OK or READ_ONLY.

Command acceptance
~~~~~~~~~~~~~~~~~~

``o_cmd_ready`` is low in reset and during the RAM sweep that follows it,
and high afterwards whenever the intake can take a command. A command whose
tag is still in flight is taken and dropped without a response, and the
busy-tag counter counts it. A tag is in flight until its response has been
accepted, so a command that arrives in the cycle its tag's response
transfers is dropped too. An illegal command takes its tag until its
INVALID response is accepted, and takes no hazard CAM entry. Legality is
decided at acceptance:

* op 7 is illegal,
* READ, WRITE and UNMAP need ``1 <= len <= 256`` and
  ``lba + len <= USER_LBAS``,
* HMREAD needs ``len == 1`` and ``lba < USER_LBAS``,
* EXPORT and DEACTIVATE need ``lba < USER_LBAS``. Their subregion is
  ``lba >> 12``.

Legality is checked first, so an illegal WRITE gets INVALID even while the
block is read-only. WRITE and UNMAP accepted while the block is read-only
complete at once with READ_ONLY and change nothing. READ, WRITE, UNMAP and HMREAD are split into
units, one per LBA, at one unit per cycle, in acceptance order. Unit ``i``
has LBA ``lba + i`` and host slot ``(slot + i) mod 4096``. The response of a
tag goes out once all its units have completed. Responses of different tags
leave in any order. A command that completes at once has its response
offered within 8 cycles of its acceptance, or for EXPORT of the end of the
EXPORT or DEACTIVATE ahead of it.

Ordering on one LBA
~~~~~~~~~~~~~~~~~~~

Units on one LBA are applied in acceptance order whenever either of them is
a WRITE or UNMAP unit. A unit starts only when every older conflicting unit
has completed. A WRITE or UNMAP unit completes when its L2P entry is
updated and the host-held map's dirty bit for its LBA is set. A READ unit
completes when its data is in its slot. READs and HMREADs never conflict
with each other, and units on different LBAs are unordered. A READ accepted
after a WRITE to the same LBA therefore returns that write's data even when
the write has not yet been acknowledged. A READ and a WRITE accepted in the
same order but on different tags are ordered the same way, because the order
is acceptance, not tag.

Writes and flush
~~~~~~~~~~~~~~~~

Writes are cached. A WRITE unit takes a write-buffer entry, which records
its LBA and host slot, and sets L2P to BUFFERED(entry). The response is sent
once every unit has done so, before any data is programmed. The host slot
belongs to the block from the command's acceptance until the program that
carries it reports done without failure. The integrator frees it then. The
data is read from the slot by the flash side between the program
descriptor and its data-taken completion. The host must not change the
slot's content before that.

FLUSH takes no CAM entry. It completes once every write-buffer entry
allocated before the FLUSH was accepted has been programmed and its CAS has
been answered. Every WRITE acknowledged before the FLUSH was accepted is
therefore durable when the FLUSH completes, unless a later WRITE or UNMAP
of its LBA has replaced it. Replaced data is dead, and GC may erase it once
L2P points elsewhere, so it has only been programmed. For a WRITE still in flight when
the FLUSH is accepted the outcome is free: some, all or none of its units
may be covered. A FLUSH with no such entry completes at once.

Reads
~~~~~

A READ unit looks up L2P once it is ordered:

========== ==================================================================
Entry      Action
========== ==================================================================
MAPPED     A host read descriptor for the PPA into the unit's slot. The
           completion's OOB must be DATA with the unit's LBA, else the unit
           has an integrity error. A failed unit read is a media error, and
           its OOB is not checked.
UNMAPPED   A zero-fill descriptor (``FOP_ZERO``) into the unit's slot. It
           bypasses the die queues, and the flash side zeroes the slot.
BUFFERED   The unit parks on the write-buffer entry, and the die group that
           holds the entry is padded, so the park lasts at most one program.
           When the entry's CAS has been answered the unit looks up again.
LOST       The unit completes with a media error and no flash access. It
           is not counted as a read failure.
========== ==================================================================

HMREAD follows the plain read path (counted as fallbacks of the disabled
reason) when ``HOST_MAP_EN`` is 0. With the host-held map the unit is
checked as section Host-held map describes.

Unmap
~~~~~

An UNMAP unit sets L2P to UNMAPPED and completes after the dirty bit is set,
like a WRITE unit. Later reads of the LBA return zeros.

Flash interface
---------------

Descriptors
~~~~~~~~~~~

Every flash operation leaves as one or more descriptor beats (``fdesc_t``),
one per plane page, sent back to back with one operation ID and ``last`` on
the final beat.

========== ======== ==========================================================
Field      Bits     Meaning
========== ======== ==========================================================
op         245:243  0 READ, 1 PROGRAM, 2 ERASE, 3 ZERO, 4 SLOT_READ
id         242:235  operation ID, unique among operations in flight
last       234      last beat of the operation
die        233:231
plane      230:229
sb         228:219  block index
page       218:208
unit_mask  207:204  units of the plane page that are read or programmed
seq        203:172  program sequence number, zero for other operations
slot       171:116  four ``bslot_t``, unit 3 in the top field
oob        115:0    four ``oob_t``, unit 3 in the top field, programs only
========== ======== ==========================================================

A PROGRAM is one multi-plane program of one whole die group, with every unit
in ``unit_mask``. An ERASE lists every plane of one die (``unit_mask`` and
``page`` zero). A READ lists one to ``PLANES`` plane pages of one die, superblock and page
index, each with the units it reads, in ascending plane order. Host reads
that wait together on one die are merged into one READ when they share its
superblock and page, and so are GC reads, but never reads of different
classes, and never map reads. A ZERO has one beat with ``unit_mask`` 1 and
the destination in slot 0.

A SLOT_READ copies a map page from one metadata slot to another. It has
one beat with ``last`` 1, and ``die``, ``plane``, ``sb``, ``page``,
``unit_mask``, ``seq``, ``oob`` and slots 2 and 3 zero. Slot 0 is the
destination, ``{POOL_META, mslot * 4}`` with the metadata slot of the MSHR
that fills, and slot 1 is the source, ``{POOL_META, mslot * 4}`` with the
metadata slot of the writeback in flight. The block offers a SLOT_READ only
after the last beat of the source slot's page has been accepted on the
metadata out stream, and sends nothing more into the source slot until the
SLOT_READ has completed.

Sequence numbers start at 1 after reset and rise by one per die group in
placement order. Programs of different dies can leave in another order, so
the numbers rise strictly only within one die.

The flash side executes the operations of one die in the order they were
issued, except ZERO and SLOT_READ, which it answers from its buffers without
a die access and without taking die time. They bypass the die queues of the
block as well. The block keeps at most two other operations outstanding per
die, so the next one is queued while the current one runs. Programs of one
die leave in placement order, and no program of a block leaves before the
erase of that block has completed.

Each die chooses its next operation by class: host read, map read, GC read,
program, erase. Every class keeps a skip count, which rises each time the die
issues another class while this one waits, and returns to zero when the
class issues or has nothing waiting. A waiting class whose count has
reached ``AGING_LIMIT`` is aged. The aged class with the largest count goes
first, with ties to the higher class. A count stops at 255, so classes that
have both waited that long tie. Without an aged class the fixed order
applies. The class is chosen in the cycle before the grant, so a class that
starts to wait in that cycle waits for the next choice.

Completions
~~~~~~~~~~~

=========== ===================================================================
Operation   Completion beats (``fcomp_t``)
=========== ===================================================================
READ        one ``FCK_READ`` beat per plane page of the descriptor, in its
            order, ``last`` on the final one, each with ``plane``, the four
            units' ``oob`` and ``fail`` bits, and ``seq``
ZERO        one ``FCK_READ`` beat, ``last`` 1, ``fail`` zero
SLOT_READ   the source slot's page on the metadata in stream with
            ``i_min_tid`` set to the destination slot, then one ``FCK_READ``
            beat, ``last`` 1, ``fail`` zero
PROGRAM     one ``FCK_TAKEN`` beat once the die has taken every slot's data,
            then one ``FCK_DONE`` beat with ``fail[0]``, both with ``last`` 1
ERASE       one ``FCK_DONE`` beat with ``fail[0]``, ``last`` 1
=========== ===================================================================

``fcomp_t`` fields: ``id`` (164:157), ``kind`` (156:155), ``last`` (154),
``plane`` (153:152), ``fail`` (151:148), ``seq`` (147:116), ``oob``
(115:0, unit 3 in the top field). Completion beats of different operations
can interleave.

``o_fcomp_ready`` is low in reset and can be high during the sweep
(section Flash idle and reset), because follow-up work is queued from the
operation table and never holds the completion stream. A completion whose ID is not outstanding, or whose
kind does not fit its operation (a TAKEN of a read, a second TAKEN, a READ
beat of a plane that is not in the operation or was already reported), is
dropped and counted as unknown. A READ operation ends with its beat that has
``last`` set, and a PROGRAM ends with its DONE even if no TAKEN came. Fail
bits of units outside a plane page's ``unit_mask`` are ignored.

Metadata streams
~~~~~~~~~~~~~~~~

Map pages and summaries leave on the metadata out stream, ``o_mout_tdest``
naming the metadata slot, and a slot's whole content is sent before the
program that reads it. A map page is ``SEG_ENTRIES / 4`` beats, with entry
``4k + j`` in ``tdata[32j+31:32j]`` of beat ``k``. Unit ``u`` of a metadata
slot is beats ``256u`` to ``256u + 255``. A summary is 256 beats of 32-bit
words in the same order:

============= ================================================================
Word          Content
============= ================================================================
0 to 1,022    the unit at group offset ``k``: kind in bits 31:30 (0 DATA,
              1 MAP, 3 PAD) and LBA or segment in bits 26:0. The summary's
              own position in a short last group holds the same word as
              1,023, and positions past the end of the superblock hold
              ``{2'd2, 30'd0}``
1,023         ``{2'd2, 10'd0, sb, group}``
============= ================================================================

The page of a map read or a SLOT_READ arrives on the metadata in stream,
``i_min_tid`` naming the destination slot, all of it before the
completion. A SLOT_READ's page has the layout of a map page
(``SEG_ENTRIES / 4`` beats). Pages of different slots may interleave their
beats. Beats of slots 20 and 21 (summary reads of the garbage collector)
are forwarded to ``cfl_gc`` through a two-beat buffer, and ``o_min_tready``
is low for such a beat while that buffer is full. Beats for a slot that has
no map read or SLOT_READ outstanding are dropped and counted as stale. A
map read or SLOT_READ that completes with a fail bit, or without failure
but with beats missing, is a failed map read.

Flash idle and reset
~~~~~~~~~~~~~~~~~~~~

``i_flash_idle`` is asserted while the flash side holds no descriptor from
the block and will send no completion or metadata beat. After reset the
block issues no descriptor until it has seen ``i_flash_idle`` high, which
can be during the sweep. From the cycle after reset is released until then
it takes and drops every completion and metadata beat and counts them as stale, so
``o_fcomp_ready`` and ``o_min_tready`` can be high during the sweep, unlike
the other readies. Host commands are accepted once the sweep has ended.

The flash model
~~~~~~~~~~~~~~~

The testbench's flash model runs either at zero latency or with the
following times, taken once from the typical TLC array figures of a 4 Tb
ONFI TLC NAND datasheet with 16 KiB pages and four planes (UT81NDQ512G8T,
B17A die):

============================ ============ ===============================
Operation                    Time         Cycles at 360 MHz
============================ ============ ===============================
single-plane page read       74 us        26,640
multi-plane page read        88 us        31,680
program (effective, page)    1,900 us     684,000
block erase                  15 ms        5,400,000
============================ ============ ===============================

Data taken follows a program descriptor after the transfer of its slots,
16 KiB per plane page at 667 MT/s on an 8-bit bus (24.6 us, or 8,844 cycles,
per plane page). ZERO and SLOT_READ are answered at once in both modes, from
the model's copy of the slots, and take no die time.

A test block has 32 pages instead of 1,152, so with the datasheet's erase
time an erase would take about a fifth of die time at the test geometry,
where the product spends under 1%. The write-target test therefore sets the
block erase time to 15 ms x ``PAGES`` / 1,152 (416.7 us, or 150,000
cycles, at the test geometry), so that an erase costs the same die time per
programmed page as in the product. Its read and program times are those of
the table. It also reports its figures with the unscaled erase time,
labelled as such. Every other test with timing uses the table as it stands.
A test may scale every time by one common factor and states it.

Host-held map
-------------

The host-held map lets the host hold signed L2P entries for active
subregions. Sixty-four subregion slots each carry a subregion, a generation
and a 4,096-bit dirty bitmap.

Exported entry (``hmentry_t``, 128 bits, one per export beat)

=========== ========= =========================================================
Field       Bits      Meaning
=========== ========= =========================================================
mac         127:64    first 8 bytes of the HMAC, byte 0 in bits 127:120
epoch       63:48     key epoch
generation  47:32     generation of the subregion slot at export
l2p         31:0      the L2P entry as stored (any kind)
=========== ========= =========================================================

The MAC is HMAC-SHA-256 with the 32-byte key over a 16-byte message, all
fields big-endian: the 4-byte key nonce, the LBA zero-extended to 4 bytes,
the epoch (2 bytes), the generation (2 bytes) and the L2P entry (4 bytes).
The nonce is loaded with the key. Software must never load the same nonce
twice, across resets too, because after a reset the map is formatted while
the flash still holds old data, and an entry signed before the reset must
fail its tag. Until a key has been loaded after reset, EXPORT completes with
ROTATE_KEY and every HMREAD falls back.

An HMREAD is checked in this order, and the first failing check names the
fallback reason:

1. the key is loaded, the entry's epoch is current and its MAC verifies
   (reason TAG),
2. the entry's kind is MAPPED (reason TYPE),
3. a slot holds the LBA's subregion with the entry's generation (reason
   SUBREGION),
4. the LBA's dirty bit is clear, and the slot still holds that subregion
   and generation in the cycle the dirty bit is read (reason DIRTY),
5. the read at the entry's PPA returns OOB DATA with the LBA (reason OOB).

A failed check sends the unit down the plain read path, and each reason has
its counter. Without the host-held map every HMREAD counts under the
disabled reason.

A host-mapped read that passes the first four checks reads the entry's PPA
into the unit's slot and joins the read epoch in the cycle its dirty bit is
read, like a plain read that resolves its PPA. A completion with a fail bit
completes the unit with MEDIA_ERROR and counts as a read failure. A
completion whose OOB is not DATA with the unit's LBA falls back with reason
OOB. A unit that falls back looks up L2P and continues exactly as a READ
unit, so it can still end with INTEGRITY or MEDIA_ERROR. Every HMREAD unit
counts once as a read unit, and at most once as a fallback.

EXPORT takes the slot that already holds the subregion, or else the
lowest-numbered free slot, and writes the next generation into it before
clearing its dirty bitmap and dirty count. It then reads the subregion's
4,096 L2P entries in LBA order, signs each under the current key and epoch
with the slot's new generation, and sends one beat per entry, ``tlast`` on
the last. The response (OK) follows the acceptance of the last beat. A
write, unmap or GC move of an LBA after its slot was cleared sets its dirty
bit, so an entry exported with an older value is never used. An entry that
is not MAPPED is exported as stored, and a host-mapped read of it falls
back with reason TYPE.

EXPORT and DEACTIVATE commands are carried out one at a time, in acceptance
order, so a DEACTIVATE accepted during an export is carried out after the
export's last beat, and their responses leave in any order, like those of
other tags. EXPORT completes at once, with no beat, and leaves every slot as
it was:

* with NO_SLOT if the subregion holds no slot and every slot is active,
* with ROTATE_KEY if no key is loaded or the generation counter is
  exhausted, which is checked first.

DEACTIVATE frees the subregion's slot and completes with OK, also when the
subregion holds no slot. A freed slot's entries fail the SUBREGION check
from then on.

The generation counter starts at 1 when a key is loaded (by each rotation).
Each EXPORT that takes a slot takes the counter's value and increments it.
Once generation 65,535 has been taken the counter is exhausted
(``STATUS`` bit 7) until the next rotation. ``GENERATION`` shows the value
the next EXPORT would take, and 0 while the counter is exhausted.

Key rotation starts when software writes ``CTRL.ROTATE``. The staged key and
nonce are copied when the rotation starts, so writes of the staging
registers during a rotation apply to the next one. No verify or sign starts,
every verify and sign already started finishes under the old key, an export
in progress ends with ROTATE_KEY, every slot is freed, the copied key and
nonce become current, the epoch rises by one and the generation counter
restarts at 1. An export cut short by a rotation sends no beat after the
rotation starts, except the entries already signed (at most nine beats after
the ``CTRL.ROTATE`` write), and its last beat sent carries ``tlast``. It
completes with ROTATE_KEY, or with OK if all 4,096 beats were sent. An
EXPORT that has been accepted but has not taken its slot when the rotation
starts completes with ROTATE_KEY and changes no slot. HMREAD units, EXPORT and DEACTIVATE that arrive during a
rotation wait for its end. ``STATUS`` shows the key state as rotating from the
``CTRL.ROTATE`` write until the new epoch is current, then as loaded.

Each slot counts its set dirty bits. A dirty-bit set that raises a slot's
count from ``HINT_THRESHOLD`` to ``HINT_THRESHOLD`` + 1 makes a reload hint
pending for that slot's subregion, before the response of the WRITE or
UNMAP whose unit raised it is offered. A pending hint leaves on the next
response that the block sends, whatever its tag, with ``hint_valid`` set and
the subregion in ``hint_subregion``. A response that is already offered on
``o_rsp_valid`` when the hint becomes pending leaves without it, because a
response does not change while it waits for ``i_rsp_ready``. One response
carries at most one hint, and pending hints leave lowest slot first. A
hint that is dropped while its response waits still leaves on that
response. A pending hint is dropped when
its slot is cleared by an export or freed. A set of a bit that is already
set changes nothing.

Registers
---------

The register file is an APB4 slave with 32-bit registers at word addresses.
Every access completes in two cycles (``o_pready`` is high in the access
phase). An address with bits 1:0 not zero is unmapped. An access to an
unmapped address, a write to a read-only register, a
read of a write-only register or a write with ``i_pstrb`` other than 4'hF
completes with ``o_pslverr`` and changes nothing. The effect of a register
write shows in ``STATUS`` and ``POOL`` within 8 cycles of the access.

======== ================= ====== ============ ===================================
Address  Name              Access Reset        Fields
======== ================= ====== ============ ===================================
0x000    ID                RO     0x43464C31   block identifier
0x004    GEOMETRY          RO     parameters   [3:0] DIES, [7:4] PLANES,
                                               [8] HOST_MAP_EN, [9] COLD_STREAM_EN,
                                               [10] MAP_PAGE_UNITS is 4,
                                               [31:16] SUPERBLOCKS
0x008    CTRL              WO     0            [0] ROTATE, [1] CLEAR_MAP_LOSS
0x00C    STATUS            RO     0            [0] sweep done, [1] flash live,
                                               [2] read-only, [3] GC active,
                                               [4] map loss, [6:5] key state
                                               (0 unset, 1 loaded, 2 rotating),
                                               [7] generation exhausted
0x010    POOL              RO     0            [10:0] free superblocks,
                                               [26:16] retired superblocks
0x014    GC_START          RW     see below    [9:0] free-pool level that
                                               starts GC
0x018    GC_STOP           RW     see below    [9:0] free-pool level that stops GC
0x01C    GC_RESERVE        RW     see below    [3:0] free superblocks that the
                                               host stream never takes
0x020    WL_LIMIT          RW     64           [15:0] erase-count spread that
                                               allows a wear-leveling move
0x024    WL_INTERVAL       RW     8            [7:0] greedy victims between two
                                               wear-leveling moves
0x028    AGING_LIMIT       RW     8            [7:0] higher-class issues before
                                               a waiting lower class goes
0x02C    HINT_THRESHOLD    RW     1024         [12:0] dirty count that raises
                                               a reload hint
0x030    EPOCH             RO     0            [15:0] current key epoch
0x034    GENERATION        RO     0            [15:0] next generation
0x038    GC_LOW            RW     see below    [9:0] free-pool level at or
                                               below which host placement
                                               waits while GC is active
0x040    KEY0 to KEY7      WO     0            staging key, KEY0 [31:24] is
                                               key byte 0
0x060    KEY_NONCE         WO     0            staging nonce
0x100    counters          RO     0            see below
======== ================= ====== ============ ===================================

The reset values of the pool thresholds follow ``MAP_PAGE_UNITS`` (written
``M`` below), so that the reserve holds one victim's relocations and the map
pages they can dirty.

============ ==================== ========== ==========
Register     Reset value          Full       Test
============ ==================== ========== ==========
GC_RESERVE   2 + M                6          3
GC_LOW       GC_RESERVE + 1 + M   11         5
GC_START     GC_LOW + 1           12         6
GC_STOP      GC_LOW + 3           14         8
============ ==================== ========== ==========

Each counter is 48 bits wide, so none wraps within a day at full rate, and
takes two words: the low word at ``0x100 + 8n`` and the high word at
``0x104 + 8n``. Reading the low word captures the whole counter, and the
next read of the high word returns the captured upper 16 bits, so a low-high
pair is coherent.

=== =========================== ===============================================
n   Counter                     Counts
=== =========================== ===============================================
0   HOST_WRITE_UNITS            units of WRITEs answered OK
1   HOST_READ_UNITS             READ and HMREAD units completed
2   PROG_HOST_UNITS             host data units programmed
3   PROG_GC_UNITS               relocated units programmed
4   PROG_MAP_UNITS              map page units programmed
5   PROG_SUMMARY_UNITS          summary units programmed
6   PROG_PAD_UNITS              pad units programmed
7   ERASES                      superblock erases in which every die's
                                erase succeeded
8   FALLBACK_TAG                HMREAD fallbacks, reason TAG
9   FALLBACK_SUBREGION          HMREAD fallbacks, reason SUBREGION
10  FALLBACK_DIRTY              HMREAD fallbacks, reason DIRTY
11  FALLBACK_OOB                HMREAD fallbacks, reason OOB
12  FALLBACK_TYPE               HMREAD fallbacks, reason TYPE
13  FALLBACK_DISABLED           HMREADs without the host-held map
14  GC_VICTIMS                  victims chosen
15  GC_RELOCATIONS              relocation CASes that succeeded
16  GC_CAS_FAILS                relocation CASes that failed
17  PROGRAM_FAILS               program operations that failed
18  ERASE_FAILS                 erase operations that failed
19  READ_FAILS                  host and GC units whose read failed (a
                                failed map page read sets map loss instead)
20  RETIRED                     superblocks retired
21  UNKNOWN_COMPLETIONS         completions with no such operation
22  STALE_DROPS                 completions and metadata beats dropped
                                before flash idle
23  BUSY_TAG_DROPS              commands dropped for a busy tag
24  INTEGRITY_ERRORS            units with an integrity error
25  MAP_LOSS_CLEARED            victims whose leftover count was cleared
                                after a failed map page read
26  MAP_READS                   map page READ descriptors issued (a
                                SLOT_READ is not counted)
27  MAP_WRITEBACKS              map pages streamed out for writeback
28  INVALID_COMMANDS            commands answered with INVALID
=== =========================== ===============================================

The PROG counters count the units of programs that completed without
failure.

Placement
---------

Four streams place units, each into its own open superblock in offset
order:

====== ====== ==============================================================
Index  Stream Units
====== ====== ==============================================================
0      host   host data, in write-buffer allocation order
1      GC     data relocated from greedy and retirement victims, and
              wear-leveling moves when ``COLD_STREAM_EN`` is 0
2      cold   wear-leveling moves (the stream is absent when
              ``COLD_STREAM_EN`` is 0)
3      map    every map page, written back on eviction or forced by GC
====== ====== ==============================================================

Each stream also places the summaries of its own superblocks and the pads
of its own die groups. Map pages have a stream of their own because they
die fast. Every segment is written back again and again, so map superblocks
become nearly empty and cost little to collect, while GC superblocks stay
dense with long-lived data.

Every superblock is cut into summary groups of 1,024 offsets. The last
offset of each group, and the last offset of the superblock, hold a summary
unit that lists the other units of its group. At the test geometry a
superblock is one group, and its summary sits at offset 511. A die group
that contains a summary offset is programmed once the summary has been
streamed out through the stream's summary slot (section Encodings).

A map page is placed whole in one plane page that holds no summary offset.
When ``MAP_PAGE_UNITS`` is 4, a map page fills one whole plane page. If the
write point is not at unit 0 of a plane page, the rest of that plane page
is padded first, and a plane page that holds a summary offset is padded
instead of being used for a map page. A map page is therefore never split
across plane pages or superblocks, and its directory entry and map page
count cover every unit of it.

Anything that waits on a placed but unprogrammed unit asks for its die group
to be padded, in whichever stream it is: a parked read, a flush, a
superblock waiting to close, a GC victim waiting on the programs of its
relocations or of a forced map writeback, and the map pipeline waiting for
a free writeback table entry once no writeback is left to stream out
(section Map pipeline). A miss to a segment whose writeback waits
for its program fills by SLOT_READ instead (section Map cache). A die group
asked to be padded takes the units that are ready to be placed in its
stream first, and pad units only while none is ready. In the host stream
pad units wait until no host unit has been placed for 512 cycles, because
host writes that wait on map misses arrive in bursts. How long a host die
group asked to be padded waits before it is full is free, within the one
program that section Reads promises a parked read. Pad units have OOB PAD
and point at metadata slot 19.

The free pool is a FIFO of superblocks. After reset it holds superblocks
0 to ``SUPERBLOCKS - 1`` in ascending order, every one unerased at erase
count zero. The block keeps the first two superblocks of the pool erased
ahead, head first and die 0 first, so that no stream waits for an erase. A
stream that needs a superblock takes the pool head once it is erased, in
the order map, GC, cold, host. The host stream never takes one while the
pool holds ``GC_RESERVE`` or fewer superblocks, which only the map, GC and
cold streams may use. A summary group's summary is streamed out while its
stream pauses, and a stream's next summary waits until the program of the
previous one is done, because both use the stream's own metadata slot.

A superblock is CLOSED once every offset of it is placed, every die group
of it has been programmed without failure, every host unit programmed in it
has had its commit CAS answered, and every map page programmed in it has
had its directory update. Relocation CASes are not waited for, because
``cfl_gc`` chooses no victim until every relocation CAS of the one before
has been answered. Only CLOSED superblocks are GC candidates.

Each superblock keeps two counts. Its 18-bit valid count equals the number
of L2P entries that point into it, and its map page count equals the number
of directory entries that point into it. Its V, the figure that ``cfl_gc``
receives and sorts by, is the valid count plus ``MAP_PAGE_UNITS`` times the
map page count.

The block becomes read-only when the usable superblocks times the data units
per superblock fall below ``USER_LBAS + SEGMENTS * MAP_PAGE_UNITS +
(GC_RESERVE + open streams + 1) * data units per superblock``, where the
open streams are four, or three without the cold stream, and a
superblock's data units exclude its summary units. At the test geometry
with the reset value of ``GC_RESERVE`` this happens when eight superblocks
have been retired, or nine without the cold stream. WRITE and UNMAP then
complete with READ_ONLY, and reads go on. The rule is evaluated again after
every change of its terms, so a write of ``GC_RESERVE`` can enter read-only
mode and a later, lower value can leave it.

Map cache
---------

The map cache holds 16 segments. A lookup that misses allocates one of
eight MSHRs, or merges into the MSHR for its segment. A dirty victim is
streamed out as a writeback, which takes a writeback table entry and its
metadata slot and is placed in the map stream. The cache slot is free as
soon as the copy is out. Each miss streams out its own dirty victim before
it fills, in one of three ways:

* a segment with a writeback in flight (an entry in the writeback table) is
  filled by a SLOT_READ from that writeback's metadata slot, without a die
  access,
* a segment whose directory entry has never been written is filled with
  UNMAPPED without a flash access,
* any other segment is filled by a map page READ at the directory's PPA.

A miss therefore never waits on a program and never asks for a pad, and the
map stream's die groups are programmed full, whatever the flash timing. A
fill whose read or SLOT_READ fails is a failed map read (section Failures).

A writeback is done when ``cfl_alloc`` reports its program done. The
directory entry is then set to the new PPA, the old superblock's map page
count loses one and the new superblock's gains one. The writeback table
entry, and with it its metadata slot, is freed once its program is done,
the directory is updated and no SLOT_READ of it is outstanding. At most one
writeback of a segment is in flight, so a segment filled by a SLOT_READ and
dirtied again is not chosen as a victim until its earlier writeback is
done.

A map page holds its segment as it was when it was streamed out, and it can
be programmed after the segment has changed again. If GC moved an LBA of the
segment in that time and erased the old superblock, the page is programmed
with an entry that points into an erased superblock, and the directory
points at it once it is done. Such a page is never read. The changed
segment stays resident and dirty until the page is done, because a dirty
slot is not a victim while its segment has a writeback in flight, and a
slot whose forced copy is in flight is not a victim at all. Its next
eviction writes the segment back again, and every later miss reads that
newer page, from its slot until it is done and from flash after that. A
map page READ or SLOT_READ therefore returns the segment's current entries,
and every MAPPED entry in it points at a unit that holds that LBA's data.

Replacement is exact LRU over the 16 cache slots. The recency order is
updated, in the map pipeline's order, by every request that enters stage B
(hits and replayed waiters). A fill makes no update of its own, because its
first replayed waiter does. The victim is the lowest-numbered invalid slot
that no MSHR holds, else the least recently used resident slot that no MSHR
holds, whose forced copy is not in flight (section Garbage collection
between units), and that is not dirty while a writeback of its segment is
in flight. A slot is held from its choice as a victim until its MSHR is
freed. Clean and dirty slots are otherwise treated alike. A slot filled
with LOST entries after a failed map read is dirty, so that its entries are
written back rather than lost on eviction.

Garbage collection and pacing
-----------------------------

GC starts when the free pool falls to ``GC_START`` and stops when it
reaches ``GC_STOP`` with no victim in progress. If the pool is at or below
``GC_START`` and at or above ``GC_STOP`` at once, GC is active. It takes one
victim at a time, chosen in this order:

1. a superblock marked for retirement,
2. the least-erased CLOSED superblock, lowest index on a tie (wear
   leveling), when the erase-count spread (the largest erase count that a
   superblock has had when it became CLOSED since reset, minus the least
   erase count of the CLOSED superblocks) is above ``WL_LIMIT``, the pool
   holds more than ``GC_LOW`` superblocks, and at least ``WL_INTERVAL``
   greedy victims have been taken since the last wear-leveling move,
3. the CLOSED superblock with the smallest V, lowest index on a tie
   (greedy).

A retirement victim is taken whenever one is queued, whether or not GC is
active, and no other victim is chosen while one is queued. A victim is
chosen only while none is in progress, and only after ``cfl_alloc`` has
reported the release of the previous victim as counted, so that the
wear-leveling gate and the stop level see the released superblock in the
free pool level. The greedy victims since the
last wear-leveling move are counted from zero after reset, up to 255. Because a fully live cold superblock frees no space,
wear leveling is limited this way so that it never holds host writes for
long.

Pacing runs on a placement credit. The credit is cleared when a victim is
chosen and when it is released. While a victim is in progress, every unit
placed in any stream adds to the credit or removes from it, by weights that
depend on the victim. For a greedy victim with V live units of U data
positions, the weights make GC free space as fast as the host uses it. A
wear-leveling move also removes 1 for every GC check (``gchk``) that
``cfl_map`` takes, so the host places half a unit for each unit checked and
half a unit for each unit moved, spread over both phases of the move. Its
credit is held at zero while the pool holds more than ``GC_LOW``
superblocks. A retirement victim leaves the credit at zero.

=================================================== ========== ============
Placed unit                                         Greedy     Wear leveling
=================================================== ========== ============
relocated data unit, in any stream                  ``-(U-V)`` -1
unit of a forced writeback (``wbk_beat_t.forced``)  ``-(U-V)`` -1
host data unit, map page unit written back on       +V         +2
eviction, summary, pad
=================================================== ========== ============

GC is active from the pool falling to ``GC_START`` until it rises to
``GC_STOP``, which includes the cycles between two victims. While GC is
active, host placement waits whenever the credit is positive, and also
whenever the pool holds ``GC_LOW`` or fewer superblocks, except during a
wear-leveling move. While GC is stopped, host placement never waits on
pacing.

The credit alone cannot keep the pool level, because a data victim whose
relocations dirty many segments causes more map writebacks than it frees,
and a retirement victim frees nothing. The pool term then holds the host
until the following victims, mostly nearly empty map superblocks, have
repaid the deficit. The pool term applies between victims too, because the
host stream could otherwise fill its open superblock in the gap and find the
pool at the reserve. Because the host places a unit only while the pool
holds more than ``GC_LOW`` superblocks, it takes a superblock with at least
``GC_LOW + 1 = GC_RESERVE + 2 + M`` in the pool, less what the other
streams take while the hold travels (a few cycles, at most one superblock
each).

A wear-leveling move starts only with more than ``GC_LOW`` superblocks in
the pool and frees nothing until its release. It does not hold the host
until the pool has fallen to ``GC_LOW``. From then on the host places at
most one unit for each unit of the victim, so it places at most about U units
in the rest of the move and takes at most one superblock, the cold stream
one and the map stream at most M, and the pool stays above the reserve
whenever the host takes a superblock. The pool term would instead stop host
writes for the rest of the move as soon as the host had filled one
superblock. Map writebacks, summaries, pads and host units
placed again after a program failure are never held. While the pool holds
more than ``GC_LOW`` superblocks, the credit does not hold host units that
fill a host die group asked to be padded, because pad units would take the
same room and the same credit in their place.

A live data unit is read, placed in the GC stream (the cold stream for a
wear-leveling move) and committed by CAS(LBA, old PPA -> new PPA). A live
map page is relocated by forcing its segment's writeback into the map
stream. ``cfl_gc`` commits a summary group's relocations once every one of
them has been programmed, segment by segment, in the reverse of the order
in which the group's liveness checks visited the segments, so that the
segments checked last are still resident for the first commits. The
pending table holds two groups. A failed CAS means the host overwrote the
LBA, and the copy is dead.

After its last CAS has been answered, ``cfl_gc`` asks ``cfl_alloc`` for the
victim's V (section Garbage collection between units) and then decides:

====================================================== ====================
Victim                                                 Release
====================================================== ====================
marked for retirement                                  retire
V is 0                                                 returned to the free
                                                       pool, where it is
                                                       erased ahead
V above 0, a unit of its walk could not be read        retire
V above 0, a map page read has failed since reset      leftover counts
                                                       cleared and counted
                                                       in
                                                       ``MAP_LOSS_CLEARED``,
                                                       returned to the free
                                                       pool
V above 0 otherwise                                    retire (a design
                                                       error, asserted)
====================================================== ====================

The first row that applies decides. ``cfl_gc`` keeps its own record of a
failed map page read until reset, so clearing the map-loss bit of
``STATUS`` changes no release. Before an erase release, ``cfl_gc``
flips the read epoch and waits until every read that resolved a PPA into
the victim has completed. A retired superblock is never erased. Its
unreadable units stay where they are, so later reads of their LBAs still
reach them and answer MEDIA_ERROR while they stay unreadable.

Failures
--------

============================ =================================================
Event                        Action
============================ =================================================
program failure              The superblock is closed and marked for
                             retirement. Once every issued program of it has
                             finished, the units of the failed die groups and
                             of die groups never issued are placed again in a
                             fresh superblock. Units of die groups that
                             completed keep their PPAs. The superblock is
                             then walked by reading its programmed die
                             groups, skipping the failed ones, and is never
                             erased.
erase failure                The superblock is retired and leaves the free
                             pool.
host read failure            The unit completes with MEDIA_ERROR.
GC read failure              CAS(LBA, old PPA -> LOST), counted.
unit unreadable in a walk    The unit counts as dead, because its LBA is
by OOB                       unknown, and the victim is retired (section
                             Garbage collection and pacing).
map page read failure        Every entry of the segment becomes LOST and the
(READ or SLOT_READ)          sticky map-loss flag is set.
illegal command              INVALID, no CAM entry.
busy tag                     Dropped without a response and counted.
generation exhausted         EXPORT completes with ROTATE_KEY until the next
                             key load.
============================ =================================================

A program failure reaches ``cfl_alloc`` a few cycles after its DONE has been
accepted. Die groups of the superblock that ``cfl_alloc`` has handed to
``cfl_fsch`` by then are still programmed in their die's order, and their
units keep their PPAs if the programs succeed. Such a program can wait
behind the reads of its die for as long as the class order of section
Descriptors lets them pass, so its delay after the DONE has no bound in
cycles. At most ``DIES + 4`` programs of the superblock are offered after
the DONE of its failed program: the die group queued in ``cfl_fsch`` for
each die, the one in transfer from ``cfl_alloc``, and up to three that
``cfl_alloc`` hands on before the failure reaches it.

Reset
-----

Every ready of the host, flash, metadata and export ports is low from the
first clock edge at which reset is sampled until the sweep has ended, except
the two that drop stale beats (section Flash idle and reset). The
APB port differs: ``o_pready`` is low only while reset is sampled, and the
register file answers during the sweep, so that you can poll the sweep-done
bit of ``STATUS``. An access held in its access phase across the end of
reset completes within two cycles after reset is released. An operation whose descriptor beats were
cut off by the reset is incomplete, and the flash side must discard it. A
map page, summary or export that the reset cuts off ends without
``tlast``, and its receiver must discard it.

Reset returns the block to the formatted state. Every LBA is UNMAPPED, every
superblock is free, unerased and at erase count zero, no subregion is
active, no key is loaded, the epoch and counters are zero and the registers
hold their reset values. RAM contents are cleared by a sweep after reset,
and every ready except the APB port's stays low until the sweep has ended. A command accepted in
the first cycle after that behaves normally. Descriptors, completions and
metadata beats follow the rule of section Flash idle and reset. No
descriptor, response, export beat or metadata beat from before the reset
is sent after it.

Units and their interfaces
--------------------------

``cfl_top`` holds only instances and wires. Every internal handshake is
valid/ready unless the table says the receiver accepts every cycle (no
ready). Payload types are in ``cfl_pkg``.

================================ ============== ============== ======================
Interface                        From           To             Payload
================================ ============== ============== ======================
unit request                     cfl_cmd        cfl_map        ``mreq_t``
unit response (no ready)         cfl_map        cfl_cmd        ``mrsp_t``
wake parked reads (no ready)     cfl_map        cfl_cmd        write-buffer index
epoch leave (no ready)           cfl_cmd        cfl_map        epoch bit
write-buffer allocate            cfl_cmd        cfl_alloc      LBA, host slot
write-buffer head, tail          cfl_alloc      cfl_cmd        index with wrap bit
write-buffer commit (no ready)   cfl_map        cfl_alloc      write-buffer index
pad by write-buffer entry        cfl_cmd        cfl_alloc      write-buffer index
pad by PPA                       cfl_map        cfl_alloc      ``ppa_t``
commit CAS                       cfl_alloc      cfl_map        ``cas_req_t``
commit CAS answer (no ready)     cfl_map        cfl_alloc      ``cas_rsp_t``
GC CAS                           cfl_gc         cfl_map        ``cas_req_t``
GC CAS answer (no ready)         cfl_map        cfl_gc         ``cas_rsp_t``
valid-count change               cfl_map        cfl_alloc      ``vdelta_t``
writeback beats                  cfl_map        cfl_alloc      ``wbk_beat_t``
writeback placed (no ready)      cfl_alloc      cfl_map        ``wbk_place_t``
writeback done (no ready)        cfl_alloc      cfl_map        ``wbk_done_t``
map read                         cfl_map        cfl_fsch       ``mrd_req_t``
map read done (no ready)         cfl_fsch       cfl_map        ``mrd_done_t``
host read                        cfl_cmd        cfl_fsch       ``hrd_req_t``
host read done (no ready)        cfl_fsch       cfl_cmd        ``hrd_done_t``
program                          cfl_alloc      cfl_fsch       ``prog_req_t``
program event (no ready)         cfl_fsch       cfl_alloc      ``prog_evt_t``
program credit (no ready)        cfl_fsch       cfl_alloc      one bit per die
erase                            cfl_alloc      cfl_fsch       ``erase_req_t``
erase done (no ready)            cfl_fsch       cfl_alloc      ``erase_done_t``
GC read                          cfl_gc         cfl_fsch       ``grd_req_t``
GC read done (no ready)          cfl_fsch       cfl_gc         ``grd_done_t``
dirty-bit set                    cfl_map        cfl_hmap       LBA
configuration                    cfl_csr        every unit     ``cfg_t`` (thresholds
                                                               with ``gc_low``)
sweep done                       each unit      cfl_csr        1 bit
block ready                      cfl_csr        cfl_cmd        1 bit
flash live                       cfl_fsch       cfl_map,       1 bit
                                                cfl_alloc
read-only                        cfl_alloc      cfl_cmd        1 bit
================================ ============== ============== ======================

Without ``cfl_hmap`` (``HOST_MAP_EN`` 0) its inputs to other units are tied
inactive in ``cfl_top`` and the dirty-bit set is always ready.

A ``vdelta_t`` moves one count from ``dec_sb`` (when ``dec_valid`` is set)
to ``inc_sb`` (when ``inc_valid`` is set), and ``amount`` is 1. With
``map_page`` set it moves a map page count, which ``cfl_map`` reports when a
writeback's directory update moves a segment. With ``map_page`` clear it
moves a valid count, for a WRITE, an UNMAP or a successful CAS.

Programs cross from ``cfl_alloc`` to ``cfl_fsch`` under one program credit
per die. After reset ``cfl_alloc`` holds every credit. It chooses a die group
to send only if it holds the credit of the group's die, and takes the credit
when it chooses the group. ``cfl_fsch`` asserts the die's bit of the program credit
for one cycle, one cycle after its queue for that die has handed the last
beat of the group to the descriptor output. A die therefore has at most one
die group in transfer or queued, every program beat is accepted in the cycle
it is offered, and a die that is busy with reads holds back only its own
programs. Die groups of one stream within a superblock still leave in
placement order, so a stream whose next group waits for a credit holds back
its own later groups. A die group that is dropped because its superblock is
marked for retirement takes no credit.

Every beat of a forced writeback has ``wbk_beat_t.forced`` set, and
``cfl_alloc`` counts the units of the placed page as relocations for the
credit. An ``mrd_req_t`` with ``slot_read`` clear is a map page READ at
``ppa`` into metadata slot ``mslot``. With ``slot_read`` set it is a
SLOT_READ from metadata slot ``src_mslot`` into ``mslot``, and ``ppa`` is
ignored. Both end with one map read done, whose ``fail`` is set for a fail
bit or a missing beat.

Garbage collection between units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=================================== ============== ============== ====================
Interface                           From           To             Payload
=================================== ============== ============== ====================
V after a change (no ready)         cfl_alloc      cfl_gc         superblock, V
superblock closed (no ready)        cfl_alloc      cfl_gc         superblock, erase
                                                                  count
superblock to retire (no ready)     cfl_alloc      cfl_gc         superblock, end,
                                                                  failed die groups
count query (``vquery``)            cfl_gc         cfl_alloc      superblock
count answer (``vanswer``,          cfl_alloc      cfl_gc         superblock, V
no ready)
free pool level (no ready)          cfl_alloc      cfl_gc         superblocks
release counted (no ready)          cfl_alloc      cfl_gc         1 bit
placement credit (no ready)         cfl_alloc      cfl_gc         units added and
                                                                  removed this cycle
host hold                           cfl_gc         cfl_alloc      1 bit
relocation                          cfl_gc         cfl_alloc      ``reloc_req_t``
relocation event (no ready)         cfl_alloc      cfl_gc         ``reloc_evt_t``
release                             cfl_gc         cfl_alloc      ``sb_release_t``
clear leftover count (no ready)     cfl_gc         cfl_alloc      superblock
summary read                        cfl_gc         cfl_fsch       ``srd_req_t``
summary read done (no ready)        cfl_fsch       cfl_gc         ``srd_done_t``
summary beats                       cfl_map        cfl_gc         beat, last, slot
GC check (``gchk``)                 cfl_gc         cfl_map        LBA, PPA, ID
GC check answer (no ready)          cfl_map        cfl_gc         ID, live
map page check (``gmchk``)          cfl_gc         cfl_map        segment, PPA
map page check answer (no ready)    cfl_map        cfl_gc         live
forced writeback                    cfl_gc         cfl_map        segment
epoch flip                          cfl_gc         cfl_map        1 bit
old epoch empty, map loss           cfl_map        cfl_gc         1 bit each
GC pad (no ready)                   cfl_gc         cfl_alloc      1 bit
=================================== ============== ============== ====================

The retire report carries ``sb_retire_end``, the unit offset at which the
first die group never issued begins, ``sb_retire_fail_valid``
(``RETIRE_FAILS`` bits) and ``sb_retire_fail_group`` (``RETIRE_FAILS``
indices of ``DGROUP_W`` bits, die group index ``page * DIES + die``). The
walk of the superblock reads every die group before the end except the
listed ones. If more than ``RETIRE_FAILS`` (4) die groups of one superblock
fail, only the first four are listed. A failed die group holds no unit that
L2P or the directory points to, so reading an unlisted one costs only die
time.

``cfl_gc`` sends a count query after the last CAS answer of a victim.
``cfl_alloc`` answers with the victim's V once it has applied every
valid-count and map page change that it accepted before the query, so the
answer includes the change of the last CAS. The answer decides the release
(section Garbage collection and pacing).

``cfl_alloc`` asserts release counted for one cycle once the free pool
level and the retired count include a release that it has taken. Only one
release is outstanding at a time, and ``cfl_gc`` chooses no victim between
the release handshake and the report, whatever the allocator's latency.

``cfl_gc`` mirrors every superblock's V from the reports of ``cfl_alloc``
and keeps its two tournament trees from them and from the closed reports. A victim's summaries are read one unit at a time into
metadata slot 20 or 21, with the summary read class of ``cfl_fsch`` (queued
as GC reads), and ``cfl_map`` forwards the metadata in beats of those slots
to ``cfl_gc``. Each live data unit gets a GC slot and a pending-table tag. It
is read in a full-page GC read, then handed to ``cfl_alloc`` as a
relocation, which reports PLACED with the new PPA, TAKEN once its die
group's data has been taken (the GC slot is then free) and DONE with the
program's status. After DONE without failure ``cfl_gc`` sends CAS(LBA, old
PPA -> new PPA). After a failed DONE it reads the unit again from its old
PPA. A live map page is relocated by a forced writeback of its segment, which
writes the segment's current content as a new map page in the map stream,
loading it first if it is not resident.

``cfl_alloc`` appends a released superblock to the free pool unerased, or
retires it for good when ``retire`` is set. A superblock closed by a
program failure is reported to retire once every host unit that was
programmed in it has had its CAS answered and every map page programmed in
it has had its directory update, and ``cfl_gc`` takes it ahead of any other
victim and walks it by reading its programmed die groups, as the retire
report lists them, and checking each unit's OOB instead of its summaries.

``cfl_gc`` asks for the open die groups of the GC and cold streams to be
padded (GC pad) once the victim can move on only when its relocations are
programmed: its reads wait for GC slots that only programs free, or nothing
is left to read or check. A read that waits for GC slots asks for
the pad only once no unit of the victim is still being read, checked or
handed to ``cfl_alloc``, because those units may still fill the group. The
map pads the die group of a placed forced copy itself once no further force
is pending.

A forced writeback is applied in stage A. It is dropped if a writeback of
its segment is in flight, because that writeback moves the directory entry.
Otherwise it joins the segment's MSHR, copies the resident slot, or loads
the segment as a miss with the force as its first waiter. A copy takes a
writeback table entry and leaves the slot resident and clean, and a later
write marks it dirty again. A force never changes the recency order, and a
slot whose copy is in flight is never a victim until its directory update.
At most four forces and forced copies are outstanding together.

Every relocation gets exactly one PLACED, then one TAKEN, then one DONE. A
DONE with a failure comes only after every issued program of the failed
superblock has finished, and nothing more comes for that tag until it is
relocated again. Answers of GC checks (``gchk``) may come back out of order
and carry their ID. Answers of map-page checks (``gmchk``) come back in
request order. A summary read is queued in its die's GC read class, ahead of
GC data reads, and is never merged. It leaves as one READ beat whose
``unit_mask`` holds its unit, into slot ``{POOL_META, mslot * 4}``. A
summary read that fails or misses beats is replaced by a walk of its group by
OOB. A unit that cannot be read during such a walk is counted dead because
its LBA is unknown, and if V is then above zero the victim is retired
rather than erased.

A failed map page program never reaches ``cfl_map``: ``cfl_alloc`` places the
page again from its metadata slot and sends a new placement, and the map
takes the latest placement of a segment as its PPA.

Write path between units
~~~~~~~~~~~~~~~~~~~~~~~~

The write-buffer table is a circular buffer of 256 entries. ``cfl_cmd``
allocates the entry at the head (the index it gets is the head value in the
handshake cycle) and then sends MREQ_WRITE with that index. ``cfl_map``
writes BUFFERED(entry), reports the old entry's valid-count decrement, sends
the LBA to the dirty-bit set, reports the commit of the entry to
``cfl_alloc`` and only then answers the unit. ``cfl_alloc`` places entries in
allocation order without waiting for their commit. After the program of an
entry's die group is done, ``cfl_alloc`` sends CAS(LBA, BUFFERED(entry) ->
MAPPED(PPA)), but not before the entry's commit has been reported, because
a CAS that overtook the write would fail and lose it. The answer frees the
entry. The tail advances over freed entries in order, and an index is
reused only after the tail has passed it. ``cfl_cmd`` implements FLUSH by
recording the head (with its wrap bit) at acceptance, asking for the newest
entry's die group to be padded, and waiting until the tail reaches the
recorded head.

Parked reads wake by write-buffer index on the wake interface, which
``cfl_map`` drives from the same pipeline stage as unit responses. A wake
therefore never arrives ahead of the unit response that parked the read,
and ``cfl_cmd`` must make a park visible to a wake in the following cycle.

Read epoch
~~~~~~~~~~

``cfl_map`` keeps two read-epoch counters and a current-epoch bit. A
MREQ_LOOKUP that returns MAPPED joins the current epoch in the stage that
resolves it (``joined`` and ``epoch`` in ``mrsp_t``), and ``cfl_cmd`` sends
an epoch leave with the same bit when the read completes. A GC victim flips
the bit after its last CAS and waits until the old epoch's counter is zero
before the erase.

Host-held map between units
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``cfl_hmap`` is present when ``HOST_MAP_EN`` is 1. Without it ``cfl_top``
ties the dirty-bit set ready high, never asserts the export stream, and
``cfl_cmd`` answers EXPORT and DEACTIVATE with UNSUPPORTED and sends every
HMREAD unit down the plain path.

==================================== ========== ========== =====================
Interface                            From       To         Payload
==================================== ========== ========== =====================
verify request (``hvr``)             cfl_cmd    cfl_hmap   ``hvr_req_t``
verify answer (no ready)             cfl_hmap   cfl_cmd    ``hvr_rsp_t``
host-map command (``hmc``)           cfl_cmd    cfl_hmap   ``hmc_req_t``
host-map response (``hmr``)          cfl_hmap   cfl_cmd    ``hmc_rsp_t``
reload hint                          cfl_hmap   cfl_cmd    subregion
dirty-bit set                        cfl_map    cfl_hmap   LBA
export read (``xrd``)                cfl_hmap   cfl_map    LBA
export read answer (no ready)        cfl_map    cfl_hmap   LBA, ``l2p_t``
epoch join (``hjoin``, no ready)     cfl_hmap   cfl_map    1 bit
current epoch (no ready)             cfl_map    cfl_hmap   1 bit
rotate request                       cfl_csr    cfl_hmap   staged key and nonce
key state, epoch, generation,        cfl_hmap   cfl_csr    2, 16, 16 and 1 bits
exhausted (no ready)
==================================== ========== ========== =====================

``cfl_cmd`` sends one verify request for an HMREAD unit once the unit is
ordered, with the unit's ID, its LBA and the command's entry. ``cfl_hmap``
answers every request exactly once, in any order, with the unit's ID,
``pass`` and, when ``pass`` is clear, the fallback reason (TAG, TYPE,
SUBREGION or DIRTY). With ``pass`` set the unit has joined the read epoch
given in the answer. ``cfl_hmap`` asserts the epoch join in the cycle it
reads the unit's dirty bit and takes the epoch bit from ``cfl_map`` in that
cycle, and ``cfl_map`` counts the join for that epoch as it does for its own
lookups. ``cfl_cmd`` then issues the host read at the entry's PPA, sends the
epoch leave when the read completes, falls back with reason OOB on a wrong
OOB, and counts every fallback reason. A verify request is not taken during
a rotation.

The dirty-bit set is acknowledged (ready) once the bit is written, or at
once when no active slot holds the LBA's subregion. A check that reads the
bit after the acknowledgement sees it set. ``cfl_map`` holds a WRITE or
UNMAP unit's response, and a GC CAS answer, until the set is acknowledged,
so a GC victim flips the read epoch only after its moves are visible to
every later check.

``cfl_cmd`` accepts EXPORT and DEACTIVATE as before (legality, tag table)
and hands them on as a host-map command with their tag and subregion. The
host-map response carries the tag and status, and ``cfl_cmd`` sends it as
the command's response. ``cfl_hmap`` takes the next command only after it
has sent the response of the one before.

The export reads L2P ahead through the export read port of ``cfl_map``.
Answers of one segment come back in request order, but answers of different
segments can pass each other, because a miss waits for its fill while a
later hit does not, so ``cfl_hmap`` puts them back into LBA order before
signing. An export read is a plain lookup. It joins no epoch and changes no
state.

The reload hint is offered while a hint is pending (valid, subregion).
``cfl_cmd`` attaches the hint offered in the cycle it loads a response into
its output register, and asserts the hint's ready in the cycle that response
is accepted, but only if the hint offered then is still the one the
response carries. Otherwise the offered hint stays pending. No response is
loaded in the cycle a hint is taken, so the next response sees the hint
that ``cfl_hmap`` offers after it.

``cfl_csr`` asserts the rotate request from the ``CTRL.ROTATE`` write until
``cfl_hmap`` takes it, and shows the key state as rotating meanwhile. While a
request is taken, ``cfl_hmap`` copies the staged key and nonce. ``cfl_hmap``
reports the key state (0 unset, 1 loaded, 2 rotating), the current epoch,
the next generation and the exhausted flag, which ``cfl_csr`` shows in
``STATUS``, ``EPOCH`` and ``GENERATION``.

Inside ``cfl_hmap`` the four HMAC pipes sit behind one job port. A job
carries a 16-byte message and an ID, and its 64-bit MAC returns a fixed
number of cycles after the job was taken, so results leave in job order, at
most one per cycle. Verifies are started ahead of signs. Each pipe runs one
SHA-256 round per cycle, an inner block from the stored ipad midstate and
an outer block from the stored opad midstate. A rotation forms the two
midstates of the new key on one pipe while the others are idle.

Map pipeline
~~~~~~~~~~~~

``cfl_map`` serializes every access to L2P in one pipeline that takes one
request per cycle. Requests to one segment are applied in the order they
enter stage A, and that is the order the specification means by "applied".

Stage A (select and tag). A round-robin arbiter picks among the external
sources (unit requests, commit CAS, GC CAS, GC checks, export reads). An
MSHR replaying its waiters has priority over all of them. A unit request
that the arbiter does not take in the cycle it is offered is held in a
one-entry buffer in front of it, and ``cfl_map`` accepts no other unit
request until the held one is taken, so the unit request ready comes from a
register. The request's
segment is compared with the 16 slot tags, the eight MSHRs and the eight
writeback table entries:

* an MSHR exists for the segment: the request is appended to that MSHR's
  waiter list,
* the segment is resident and no MSHR exists: hit, the request proceeds,
* otherwise a miss: the lowest-numbered free MSHR is allocated, with a victim slot chosen by
  the replacement rule, and the request is its first waiter. A dirty victim
  takes a writeback table entry in the same cycle, so a later miss to the
  evicted segment finds it there. With no free MSHR, no free waiter entry,
  no victim, or a dirty victim and a full writeback table, the request waits
  in stage A and the pipeline stalls behind it. While the table is full and
  no writeback is left to stream out, the die group of every placed
  writeback is padded once, so the wait ends after one program. A page
  still to stream out is placed in the same die group, and padding before it
  would give each writeback a die group of its own.

A replayed waiter always proceeds as a hit. A replay is decided ahead of a
request that waits in stage A, because that request may wait for the victim
slot or the waiter entry that only the end of the replay frees. A slot that
a request in stage B, C or D uses is never chosen as a victim. While an MSHR replays, from the
cycle after its replay starts until its last waiter leaves stage A, no
external request is decided, and MSHRs that are ready replay lowest index
first. The MSHR is freed in the cycle its last waiter leaves stage A, and a
new request for the segment that enters stage A after that cycle hits.

Stage B (read). The slot's bank is read at the word holding the entry. If
stage D writes the same bank in this cycle, stage B stalls one cycle.

Stage C (modify). The entry is selected. If stage D holds a write to the
same slot and word, its data is forwarded. LOOKUP returns the entry and
joins the epoch if it is MAPPED. WRITE stores BUFFERED(index), UNMAP stores
UNMAPPED, and a CAS stores its new entry if the whole entry equals its
expected value. Valid-count changes, commit reports, wakes (for a commit
CAS, on success or failure) and CAS answers are produced here, in pipeline
order, and leave from registers one cycle later. The valid-count change is
handed over in stage C, so it always reaches ``cfl_alloc`` before the CAS
answer. WRITE and UNMAP responses, and the answers of GC CASes, are queued
in order behind their dirty-bit set (a failed GC CAS sets no dirty bit).
Stage C holds while the valid-count port is not ready or is taken by a
directory update, and while the response queue is full. While stage C holds,
it takes stage D's word whenever stage D writes the same slot and word, so
that a held CAS never compares against a value that an older request has
already replaced.

Stage D (write). The word is written to the bank and the slot is marked
dirty by every WRITE, UNMAP and successful CAS, even when the value is
unchanged.

Fills and writebacks use the victim slot's own bank, which the pipeline
never touches while it is being filled or streamed out. A fill completes
when the map read's completion arrives (or at once for a never-written
segment, after the bank has been cleared), and the MSHR then replays its
waiters in list order. A miss looks its segment up in the writeback table
in stage A, in the cycle it allocates its MSHR, and the outcome decides
between a SLOT_READ and the directory (section Map cache). A table entry
outlives its directory update until its SLOT_READs have completed, and a
miss in that time still fills by SLOT_READ, which returns the same page. A
map read or SLOT_READ is issued only after flash live.

Map reads need no read epoch, because a segment's fill completes before its
directory entry can move off a victim. A join in the cycle of an epoch flip
counts for the epoch before the flip.
A map loss set in the same cycle as its clear stays set.

Test geometry and test plan
---------------------------

The top-level tests run the test geometry with the zero-latency flash model
unless a test says otherwise, with random backpressure on every output,
assertions on, a random initial state of every register and a cycle
watchdog. The required cases, the review findings and the protocol models'
counterexamples each have a named test in the test plan.
