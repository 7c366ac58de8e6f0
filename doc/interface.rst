Sikasso-IOMMU interface specification
=====================================

Sikasso-IOMMU translates the inbound DMA of a PCIe root port. Each request
from the root complex names a requester ID (RID), an optional PASID and a
64-bit address, and receives exactly one response that carries the system
physical address or an abort. The block finds the RID's device entry in a
device table in memory, walks the guest's stage-1 tables, the host's stage-2
tables or both, checks permissions and caches the result. Software controls
the block through registers and a command ring, and the block reports faults
through an event ring, both in memory. This document specifies everything
that can be seen at the ports and registers. The structure follows the
reference talk *IO Memory Management Hardware Goes Mainstream* (sections
"Translation Data Structures" and "Software Interface"), and every encoding
is the block's own.

The block has one clock, ``clk``, at 400 MHz and one synchronous active-low
reset, ``rst_n``. All ports are synchronous to ``clk``. Cycle numbers in this
document count rising edges of ``clk``. Cycle 0 of a request is the cycle at
whose end ``s_req_valid`` and ``s_req_ready`` are both high, and "presented in
cycle n" means that the output valid is high during cycle n.

Structures in memory are little-endian. Bit *i* of a structure is bit
*i* mod 8 of the byte at offset *i*/8 from its address. On the 128-bit AXI
data bus, byte *k* of a 16-byte aligned beat is carried on data bits
[8k+7:8k].

Ports
-----

Every port except ``s_apb`` and ``irq`` is a valid/ready channel. A transfer
happens at a rising edge where both are high. A sender that raises valid
keeps it high, with its payload unchanged, until the transfer, and valid
never waits for ready. This holds for the block's outputs and is required of
its inputs. The block's ready outputs may rise and fall at any time, and the
only exception to these rules is reset (see `Reset`_).

Translation request, ``s_req``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - direction
     - meaning
   * - ``s_req_valid``, ``s_req_ready``
     - 1
     - in, out
     - Handshake. ``s_req_ready`` is a registered output. When it is high
       the block has a free request slot for the request.
   * - ``s_req_tag``
     - 10
     - in
     - Tag, returned on ``m_rsp`` and named on ``s_rel``.
   * - ``s_req_rid``
     - 16
     - in
     - Requester ID.
   * - ``s_req_pasid_valid``
     - 1
     - in
     - The request carries a PASID.
   * - ``s_req_pasid``
     - 20
     - in
     - PASID. Ignored when ``s_req_pasid_valid`` is 0.
   * - ``s_req_addr``
     - 64
     - in
     - Address of the first byte. For an untranslated request or an ATS
       translation request it is an I/O virtual address, for a translated
       request a system physical address.
   * - ``s_req_len``
     - 13
     - in
     - Length in bytes, 1 to 4096. The bytes must lie in one 4 KiB page.
   * - ``s_req_write``
     - 1
     - in
     - 1 for a write, 0 for a read. For an ATS translation request it is
       only recorded in events.
   * - ``s_req_kind``
     - 2
     - in
     - 0 untranslated, 1 translated, 2 ATS translation request, 3 reserved.

Response, ``m_rsp``
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - direction
     - meaning
   * - ``m_rsp_valid``, ``m_rsp_ready``
     - 1
     - out, in
     - Handshake. The root complex may hold ``m_rsp_ready`` low for any
       time. Results then wait inside the block and the request port
       continues to accept requests while slots are free.
   * - ``m_rsp_tag``
     - 10
     - out
     - Tag of the request.
   * - ``m_rsp_status``
     - 1
     - out
     - 0 success, 1 abort.
   * - ``m_rsp_addr``
     - 52
     - out
     - System physical address of the first byte for a successful read or
       write, base of the reported page for an ATS answer, and 0 in the
       no-access answer and in an abort.
   * - ``m_rsp_size``
     - 6
     - out
     - Page size as log2 of bytes for an ATS answer (12, 21, 30 or 39). It
       is 12 in every other response and in the no-access answer.
   * - ``m_rsp_read_ok``, ``m_rsp_write_ok``
     - 1
     - out
     - Permissions after the device entry's permissions are applied (see
       `Results`_). Both are 0 in an abort and in the no-access answer.

Release, ``s_rel``
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - direction
     - meaning
   * - ``s_rel_valid``, ``s_rel_ready``
     - 1
     - in, out
     - Handshake. ``s_rel_ready`` is high in every cycle outside reset.
   * - ``s_rel_tag``
     - 10
     - in
     - Tag of a translated transaction that is now visible in memory.

The root complex releases a tag after the data transfer of a successful
untranslated or translated read or write has become visible in memory (a read
has returned its data, a write is globally ordered). A release of a tag that
is not awaiting a release is dropped.

ATS invalidation, ``m_atsi``, and completion, ``s_atsc``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - direction
     - meaning
   * - ``m_atsi_valid``, ``m_atsi_ready``
     - 1
     - out, in
     - Handshake of an ATS invalidation request to a device.
   * - ``m_atsi_rid``
     - 16
     - out
     - Device to invalidate.
   * - ``m_atsi_pasid_valid``, ``m_atsi_pasid``
     - 1, 20
     - out
     - PASID of the invalidation, copied from the command.
       ``m_atsi_pasid`` has no meaning when ``m_atsi_pasid_valid`` is 0.
   * - ``m_atsi_addr``
     - 64
     - out
     - Base of the range, aligned to its size.
   * - ``m_atsi_size``
     - 6
     - out
     - Size of the range as log2 of bytes, 12 to 63. Address 0 with size 63
       also stands for the whole address space.
   * - ``m_atsi_itag``
     - 5
     - out
     - Invalidation tag.
   * - ``s_atsc_valid``, ``s_atsc_ready``
     - 1
     - in, out
     - Handshake of an ATS invalidation completion. ``s_atsc_ready`` is high
       in every cycle outside reset.
   * - ``s_atsc_rid``, ``s_atsc_itag``
     - 16, 5
     - in
     - Device and invalidation tag being completed.

Memory port, ``m_axi``
~~~~~~~~~~~~~~~~~~~~~~

``m_axi`` is an AXI4 master with 4-bit IDs, 52-bit addresses and 128-bit
data. The ports are ``awid``, ``awaddr``, ``awlen``, ``awsize``, ``awburst``,
``awvalid``, ``awready``, ``wdata``, ``wstrb``, ``wlast``, ``wvalid``,
``wready``, ``bid``, ``bresp``, ``bvalid``, ``bready``, ``arid``, ``araddr``,
``arlen``, ``arsize``, ``arburst``, ``arvalid``, ``arready``, ``rid``,
``rdata``, ``rresp``, ``rlast``, ``rvalid`` and ``rready``, each with the
prefix ``m_axi_``. AxLOCK, AxCACHE, AxPROT, AxQOS and AxREGION are not
driven, and the integrator ties them to a normal, non-secure data access.

Every burst is INCR with a beat size of 16 bytes (``arsize`` and ``awsize``
4). Reads have a 16-byte aligned address and 1 to 4 beats, and never cross a
64-byte boundary. Every write has one beat (``awlen`` 0, ``wlast`` 1), and
its data is presented only after its address has been accepted.
``m_axi_rready`` and ``m_axi_bready`` are high in every cycle outside reset.
Read data of different IDs may be interleaved, and each read ID has at most
one burst outstanding. The block issues no exclusive access and treats
EXOKAY as OKAY. SLVERR and DECERR are errors.

IDs 0 to 12 carry only reads and IDs 13 to 15 only writes. A read beat whose
ID has no read outstanding, or a write response whose ID has no write
outstanding, breaks the protocol. The block accepts it, drops it, changes no
other state and sets ``STATUS.AXI_UNEXPECTED``. A read beat on a write ID and
a write response on a read ID are therefore always dropped.

The block counts the beats of each read burst against its ``arlen``. A beat
with ``rlast`` low where the burst length puts the last beat, or with
``rlast`` high on an earlier beat, also breaks the protocol. That beat ends
the read as an error. It is passed on as the last beat with SLVERR, or with
DECERR if it carries DECERR, and it sets ``STATUS.AXI_UNEXPECTED``. Later
beats of that burst find no read outstanding and are dropped as above, unless
the ID has been issued again.

.. list-table::
   :header-rows: 1

   * - ID
     - user
     - accesses
   * - 0 to 7
     - walker 0 to 7
     - Page-table reads, one beat, one read outstanding per ID.
   * - 8 to 11
     - context fetch
     - Device entries (two beats) and PASID-table entries (one beat).
   * - 12
     - command fetch
     - Command ring reads, 1 to 4 beats.
   * - 13
     - completion-wait store
     - 4-byte store.
   * - 14
     - event write
     - One 16-byte event record, ``wstrb`` all ones.
   * - 15
     - MSI write
     - 4-byte store.

A 4-byte store (completion wait or MSI) has ``awaddr`` equal to the store
address, which is 4-byte aligned, and ``wstrb`` set for the four bytes at
offset address[3:0] of the beat. The data is repeated in all four 32-bit
lanes.

Register port, ``s_apb``
~~~~~~~~~~~~~~~~~~~~~~~~

``s_apb`` is an APB4 completer with ``psel``, ``penable``, ``pwrite``,
``paddr`` (12 bits), ``pwdata`` (32), ``pstrb`` (4), ``pprot`` (3),
``pready``, ``prdata`` (32) and ``pslverr``, each with the prefix ``s_apb_``.
``pready`` is high in every cycle outside reset, so every transfer takes the
two cycles of its setup and access phases. A read returns the register as it
was in the setup phase. A write updates the register at the end of the
access phase, and only the bytes whose ``pstrb`` bit is set are written.
``pprot`` is ignored. An access to an offset that is not in the register map,
or with ``paddr[1:0]`` not zero, completes with ``pslverr`` high, has no
effect, and reads as 0. Writes to read-only registers and fields are ignored
without an error.

Interrupt, ``irq``
~~~~~~~~~~~~~~~~~~

``irq`` is a level output. While ``CTRL.MSI_EN`` is 0 it is high when any bit
of ``IRQ_STATUS`` is set together with its bit in ``IRQ_ENABLE``, and it
follows a change of either register within two cycles. While
``CTRL.MSI_EN`` is 1 it is low.

Obligations of the root complex
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A tag belongs to the block from the request handshake until the response
handshake, and, when the response is a success for an untranslated or
translated read or write, until the release handshake. The root complex must
not present a request with a tag that the block owns. It may reuse the tag
from the cycle after ownership ends. A release must come after the response
handshake of its tag.

The root complex keeps two orders of the link:

- A response that it received on ``m_rsp`` before it accepted an ATS
  invalidation on ``m_atsi`` reaches the device before that invalidation.
- A translated request that the device sent before an ATS invalidation
  completion is presented on ``s_req`` before that completion is presented on
  ``s_atsc``.

These two orders are what let a completion wait cover translated requests
made from a device's own translation cache (see `Completion wait`_).

Translation structures
----------------------

Device table
~~~~~~~~~~~~

The device table is a contiguous array of 32-byte device entries at
``DT_BASE``, indexed by RID and covering RIDs 0 to ``DT_SIZE`` - 1. The entry
of RID *r* is at ``DT_BASE`` + 32 *r* and is read as one two-beat burst.

.. list-table:: Device entry (256 bits)
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 0
     - V
     - Entry valid.
   * - 3:1
     - MODE
     - 0 blocked, 1 pass-through, 2 stage 2 only, 3 stage 1 only,
       4 nested. 5 to 7 are illegal.
   * - 4
     - R
     - Device may read.
   * - 5
     - W
     - Device may write.
   * - 6
     - ATS
     - Device may send translated requests and ATS translation requests.
   * - 15:7
     - reserved
     - Must be 0.
   * - 31:16
     - DOMAIN
     - Domain ID. TLB and walk-cache entries are tagged with it.
   * - 34:32
     - S2_DEPTH
     - Level of the stage-2 root table, 1 to 6.
   * - 39:35
     - reserved
     - Must be 0.
   * - 44:40
     - PT_SIZE
     - The PASID table has 2^PT_SIZE entries. 0 to 20.
   * - 75:45
     - reserved
     - Must be 0.
   * - 115:76
     - S2_ROOT
     - System physical page number (address bits 51:12) of the stage-2
       root table.
   * - 139:116
     - reserved
     - Must be 0.
   * - 179:140
     - PT_PTR
     - System physical page number of the PASID table.
   * - 255:180
     - reserved
     - Must be 0.

An entry with V = 1 is illegal when a reserved bit is set, when MODE is 5 to
7, when MODE is 2 or 4 and S2_DEPTH is 0 or 7, or when MODE is 3 or 4 and
PT_SIZE is above 20. S2_DEPTH and PT_SIZE are not checked in the modes that
do not use them.

PASID table
~~~~~~~~~~~

In modes 3 and 4 the stage-1 tables come from the PASID table at
PT_PTR × 4096. The entry of PASID *p* is at PT_PTR × 4096 + 16 *p* and is
read as one beat. A request without a PASID in these modes uses entry 0 and
is treated as PASID 0 in every tag, join, walk-cache entry and invalidation.

.. list-table:: PASID-table entry (128 bits)
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 0
     - V
     - Entry valid.
   * - 3:1
     - S1_DEPTH
     - Level of the stage-1 root table, 1 to 6.
   * - 11:4
     - reserved
     - Must be 0.
   * - 51:12
     - S1_ROOT
     - Page number of the stage-1 root table. In mode 3 it is a system
       physical page, in mode 4 a guest physical page.
   * - 127:52
     - reserved
     - Must be 0.

An entry with V = 1 is illegal when a reserved bit is set or S1_DEPTH is 0 or
7.

Page tables
~~~~~~~~~~~

Tables are 4 KiB and hold 512 entries of 64 bits. Stage-1 and stage-2 tables
use the same format at every level, and the same entry is a PDE when it
points to a table and a PTE when it maps a page.

.. list-table:: Page-table entry (64 bits)
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 0
     - P
     - Present.
   * - 1
     - R
     - Read allowed for the range this entry covers.
   * - 2
     - W
     - Write allowed for the range this entry covers.
   * - 8:3
     - reserved
     - Must be 0.
   * - 11:9
     - NL
     - Next level. 0 marks a leaf (PTE). 1 to 5 give the level of the
       table that ADDR points to. 7 is illegal.
   * - 51:12
     - ADDR
     - Page number of the next table, or of the page for a leaf.
   * - 63:52
     - reserved
     - Must be 0.

Level *L* (1 to 6) is indexed by input address bits
[12 + 9(L-1) + 8 : 12 + 9(L-1)], except that level 6 uses bits [63:57]. A
table of depth *D* has its root at level *D*, and the input address bits
above bit 12 + 9D - 1 must be zero. Level skipping and early exit follow the
reference talk (section "Translation Data Structures, Advance
capabilities"). A leaf at level 1, 2, 3 or 4 maps a 4 KiB, 2 MiB, 1 GiB or
512 GiB page. A PDE at level *L* whose NL is below *L* - 1 skips the levels
in between, and the input address bits that index the skipped levels must be
zero.

A walk of one stage takes a root page number, a depth *D* and an input
address *A*, and proceeds as follows:

#. If *D* is below 6 and *A* has a one above bit 12 + 9D - 1, the walk
   faults with HIGH_BITS.
#. Set *L* = *D* and the table to the root. Read the entry at the table's
   address plus 8 × (index of *A* at level *L*).
#. If P is 0 the walk faults with NOT_PRESENT. Other bits of a non-present
   entry are ignored.
#. If a reserved bit is set, the walk faults with RESERVED.
#. If NL is 7, or NL is not 0 and not below *L*, the walk faults with
   NEXT_LEVEL.
#. If NL is 0 the entry is a leaf. At level 5 or 6 the walk faults with
   LEAF_LEVEL. Otherwise the page size is 2^(12 + 9(L-1)) bytes, ADDR bits
   below the page size must be zero (else RESERVED), and the output address
   is ADDR's bits at and above the page size followed by *A*'s bits below it.
#. Otherwise, if NL is below *L* - 1 and any index bits of *A* for levels
   NL + 1 to *L* - 1 are not zero, the walk faults with SKIPPED_BITS. Else
   the table becomes ADDR, *L* becomes NL, and the walk continues at step 2.

The read permission of the result is the AND of R over every entry read on
the path, PDEs and the leaf, and the same holds for W. A walk never tests the
request's direction. An entry without R or W still leads the walk on, and the
access check applies the result later.

Translation modes
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - MODE
     - translation of an untranslated request or an ATS request
   * - 0 blocked
     - None. The request faults with BLOCKED.
   * - 1 pass-through
     - The output address is ``s_req_addr[51:0]``, and bits [63:52] must be
       zero. The permissions are the device entry's R and W, and the page
       size is 4 KiB.
   * - 2 stage 2 only
     - One stage-2 walk of the request address from S2_ROOT with depth
       S2_DEPTH.
   * - 3 stage 1 only
     - One stage-1 walk of the request address from the PASID entry's
       S1_ROOT with depth S1_DEPTH. Table addresses are system physical.
   * - 4 nested
     - A stage-1 walk as in mode 3 whose table addresses are guest physical,
       then a stage-2 walk of the guest physical output address.

In a nested translation every stage-1 table address, the root included, is
translated by a stage-2 walk before the entry is read, and the final guest
physical address is translated last. The stage-2 result for a stage-1 table
must allow reads, else the walk faults with TABLE_NOT_READABLE. The result
page size is the smaller of the stage-1 and final stage-2 page sizes, and the
permissions are the AND of the stage-1 result and the final stage-2 result.
Stage-2 walks of table addresses contribute no permissions. A walk makes at
most 48 table reads (6 stage-1 reads, 6 stage-2 reads for each of the 6
stage-1 tables, and 6 for the final address), plus the device-entry read and
the PASID-entry read.

A fault found in a stage-2 walk, in mode 2 or in mode 4, carries the stage-2
flag (0x10) in its reason. The first fault met in walk order decides the
reason. The walk cache, PASID contexts and TLBs may skip reads, which makes
no difference while software keeps to `Software rules`_.

Request processing
------------------

Order of checks
~~~~~~~~~~~~~~~

Each request is taken through the following steps in order, and the first
step that ends it decides its response and event.

.. list-table::
   :header-rows: 1

   * - step
     - condition
     - response
     - event (reason)
   * - 1
     - ``CTRL.TE`` is 0
     - abort
     - none
   * - 2
     - RID is not below ``DT_SIZE`` (no read is made)
     - abort
     - invalid device entry (RID_RANGE)
   * - 3
     - error response on the device-entry read
     - abort
     - device-table hardware error (SLVERR or DECERR)
   * - 4
     - V is 0
     - abort
     - invalid device entry (NOT_VALID)
   * - 5
     - entry illegal
     - abort
     - invalid device entry (RESERVED)
   * - 6
     - request checks fail (next table)
     - abort
     - invalid device request (reason of the check)
   * - 7
     - MODE is blocked
     - abort, or the no-access ATS answer
     - I/O page fault (BLOCKED)
   * - 8
     - translated request, checked against the device entry's R and W
     - success with ``s_req_addr[51:0]``, or abort
     - I/O page fault (ACCESS) on abort
   * - 9
     - MODE is pass-through and ``s_req_addr[63:52]`` is not zero
     - abort, or the no-access ATS answer
     - I/O page fault (HIGH_BITS)
   * - 10
     - RID contained and the lookup misses both TLBs (see
       `Fault containment`_)
     - abort, or the no-access ATS answer
     - I/O page fault (CONTAINED)
   * - 11
     - error response on the PASID-entry read (modes 3 and 4)
     - abort
     - device-table hardware error (SLVERR or DECERR)
   * - 12
     - PASID entry V is 0, or the entry is illegal
     - abort
     - invalid device entry (PASID_NOT_VALID or PASID_RESERVED)
   * - 13
     - error response on a page-table read
     - abort
     - page-table hardware error (SLVERR or DECERR)
   * - 14
     - the translation faults
     - abort, or the no-access ATS answer
     - I/O page fault (reason of the fault)
   * - 15
     - access check or ATS answer
     - see `Results`_
     - I/O page fault (ACCESS) on an aborted untranslated request

A translated request needs only its device entry, and bits [63:52] of its
address are ignored. Pass-through and blocked requests never read a PASID
entry or a table. Steps 10 to 14 can be skipped by a TLB hit.

The request checks are one function of the request and the device entry,
applied whether the device entry was cached or fetched, and before any PASID
or table read. They are tested in this order:

.. list-table::
   :header-rows: 1

   * - priority
     - condition
     - reason
   * - 1
     - ``s_req_kind`` is 3
     - KIND
   * - 2
     - translated request and ATS is 0
     - TRANSLATED_NO_ATS
   * - 3
     - ATS translation request and ATS is 0
     - ATS_NO_ATS
   * - 4
     - ``s_req_len`` is 0 or above 4096, or ``s_req_addr[11:0]`` +
       ``s_req_len`` is above 4096
     - LENGTH
   * - 5
     - PASID valid and MODE is blocked, pass-through or stage 2 only
     - PASID_NO_S1
   * - 6
     - PASID valid and the PASID is not below 2^PT_SIZE
     - PASID_RANGE

Results
~~~~~~~

The access check of an untranslated read passes when R of the translation
and R of the device entry are both 1, and that of a write when both W are 1.
A translated request is checked against the device entry's R or W alone.
Device permission is never stored in a cache, so RIDs of one domain with
different permissions each get their own check.

.. list-table::
   :header-rows: 1

   * - kind
     - outcome
     - ``m_rsp`` fields
   * - untranslated
     - success
     - status 0, address of the first byte, size 12, ``read_ok`` = R and
       device R, ``write_ok`` = W and device W
   * - translated
     - success
     - status 0, ``s_req_addr[51:0]``, size 12, ``read_ok`` = device R,
       ``write_ok`` = device W
   * - ATS
     - answer
     - status 0, page base, page size, ``read_ok`` = R and device R,
       ``write_ok`` = W and device W
   * - ATS
     - no-access answer
     - status 0, address 0, size 12, ``read_ok`` and ``write_ok`` 0
   * - any
     - abort
     - status 1, address 0, size 12, ``read_ok`` and ``write_ok`` 0

An ATS translation request gets the no-access answer whenever its result is
an I/O page fault (steps 7, 9, 10 and 14), with the event logged, and when
the answer's ``read_ok`` and ``write_ok`` would both be 0, without an event.
Hardware errors, invalid device entries and failed request checks abort an
ATS request. In pass-through mode an ATS answer reports the 4 KiB page.

The page size of an ATS answer is the size found by the walk (the smaller of
the two stages in nested mode), except that a page above 2 MiB may be
reported as the 2 MiB page that holds the address. The large size is only
reported by the walk's own delivery or by a micro-TLB entry that it filled,
so a checker must accept either size for pages of 1 GiB and 512 GiB. The
base is the output address aligned to the reported size.

Each request that ends in a fault, error or failed check logs its own event
with its own RID, PASID, direction and address, even when several requests
shared one walk (see `Events`_).

Walkers
~~~~~~~

A request that misses both TLBs in a translating mode needs a walk. It joins
a walk in progress for the same domain, PASID and 4 KiB page while that walk
can still take it, and otherwise it needs one of the eight walkers. The walk
request of a lookup is made in its cycle 5 and answered in cycle 6, where
cycles count from the request handshake, or from the entry of a replay. A
request that finds no walker it may take waits for one. It waits from the
cycle after its answer, or from the cycle after the delivery that sends it
back to waiting, until a walker is reserved for it.

A walker counts against the RID of the request it was reserved or started
for, from the cycle after the reservation, or after the answer that starts
it, through the first cycle in which it is free again. A waiting request is
eligible when its RID holds fewer than four walkers, or when no request of
another RID waits for a walker. Walkers are given out by three rules:

- In every cycle in which a walker is free, an eligible request waits, and
  no walker was reserved, or started for a request without a reservation,
  in the cycle before, one free walker is reserved for the oldest eligible
  waiting request, and the request replays with it. Age is the order of
  acceptance on ``s_req``. A walker that frees is therefore reserved in the
  first cycle in which these hold, however its walk ended (translation,
  fault, hardware error, stale end, containment or reset), and walkers that
  free together are reserved one at a time, each for the oldest eligible
  request left at that point.
- A replay that holds a reservation starts that walker unless it joins a
  walk or takes a result. Whenever it does not start it, the walker is
  freed, whatever the outcome: a TLB hit, a join, a result, a CONTAINED
  answer, or an abort (translation off, a failed request check, or a
  device-entry fault or miss on the replay's re-read). The walker is free
  from the replay's cycle 6 when the replay makes no walk request, and from
  its cycle 7 otherwise. Any other lookup starts a free walker in cycle 6
  only when, in its cycle 5, no walker was reserved in the cycle before, no
  walker was started for its RID in the cycle before, no eligible request
  waits, no other request is answered WAIT or sent back to waiting, and its
  RID holds fewer than four walkers or no request waits. A walker being
  started in that cycle 5 for the same RID counts as held.
- No RID is given a walker beyond its fourth while a request of another RID
  waits for a walker. A RID holds more than four only with walkers it was
  given while no other RID waited.

When every waiting request belongs to a RID that holds four walkers and
requests of two or more RIDs wait, a free walker stays free until a walker of
one of those RIDs frees or a request of another RID arrives. A waiting
request is therefore given a walker before any younger request that takes
one after it started waiting, unless its RID was at its limit when that
walker was given, and its walk starts first.

Fault containment
~~~~~~~~~~~~~~~~~

A requester that faults on every request must not hold the request slots.
The block counts, per RID, the walks started for that RID that ended in a
page fault in a row. A walk that ends in a translation sets the count to
zero, and hardware errors and invalid entries leave it alone. When the count
reaches ``CONTAIN_THRESH`` while eight or more requests of the RID wait on
walks, the RID becomes contained and ``CONTAIN_LAST`` records it.

A contained RID is answered as follows:

- A lookup that misses both TLBs faults with CONTAINED, without a walk.
- Each walk started for it ends at its next read return with the same
  fault. Requests of other RIDs that had joined such a walk go back to
  waiting for a walker and are translated normally.
- TLB hits, translated requests and pass-through requests are served as
  usual.

Containment is kept in one bit per RID, so device-cache replacement cannot
lose it. It ends for a RID when an invalidate-device-entry command for that
RID is applied, and for every RID at reset. ``CONTAIN_THRESH`` = 0 disables
containment. The per-RID counts are kept for 64 RIDs at a time, and a count
can be lost when the RID has not faulted for a while. A RID is therefore
never contained before the condition above holds, and may be contained later
than that.

Caching and invalidation
~~~~~~~~~~~~~~~~~~~~~~~~

The block caches device entries, PASID-table entries with their translated
stage-1 roots (PASID contexts), intermediate table pointers (walk cache) and
translations (micro-TLB and IOTLB). Every cache holds copies of memory and
changes only by invalidation commands, replacement and reset. TLB entries are
tagged with domain, PASID (0 for requests without one), input page, page size
and a kind that depends on the mode.

.. list-table::
   :header-rows: 1

   * - mode
     - tag kind (s1, s2)
   * - stage 2 only
     - 0, 1
   * - stage 1 only
     - 1, 0
   * - nested
     - 1, 1
   * - blocked, pass-through, translated requests
     - never cached in a TLB

The IOTLB holds 4 KiB and 2 MiB pages. A page of 1 GiB or 512 GiB is stored
as the 2 MiB splinter that covers the request, and a splinter is a 2 MiB page
for lookup, invalidation, micro-TLB fills and ATS answers. Only the walk's
own delivery and the micro-TLB entry filled with it carry the true size.

.. list-table::
   :header-rows: 1

   * - command
     - clears
   * - invalidate device entry (RID)
     - The device entry of the RID, every PASID context of the RID, and the
       RID's containment and fault count.
   * - invalidate pages, stage 1 (domain, PASID or all, range)
     - TLB entries of the domain with s1 = 1 whose page overlaps the range,
       for the PASID or for all PASIDs, and every stage-1 walk-cache entry
       of the domain.
   * - invalidate pages, stage 2 (domain, range)
     - TLB entries of the domain with kind (0, 1) whose page overlaps the
       range, every TLB entry of the domain with kind (1, 1), every
       walk-cache entry of the domain, and every PASID context of the domain.

An invalidation may clear more TLB entries than the table lists, never
fewer. Walk-cache entries of other domains, and stage-2 walk-cache entries
of the domain after a stage-1 invalidation, are kept, so one guest's
invalidations do not add table reads to another guest's walks. A range of
all addresses overlaps every entry.

A walk, context fetch or TLB fill that is in progress at any time while an
invalidation is being applied delivers its result to the requests that were
waiting on it, because they were in flight during the invalidation, but fills
no cache and accepts no further requests. The mark that prevents the fill is
carried by every lookup that passes through the pipeline while the
invalidation is being applied and by every replay of a fetched device entry
that the invalidation overlapped, to the walk that the lookup starts. A
request that waits for a free walker re-reads its device entry when it gets
one. A walk started after the invalidation has been applied always uses the
new tables.

Responses
---------

Ordering
~~~~~~~~

Every accepted request receives exactly one response. Writes (untranslated,
translated or reserved kind with ``s_req_write`` 1) form the RID's posted
stream, and reads and ATS translation requests form its non-posted stream.
Responses within one stream are given in request order. Responses of
different streams, of one RID or of different RIDs, are in any order, so a
hit can pass a miss of another stream and misses of different streams can
complete in any order. Up to 64 requests are in flight, and
``s_req_ready`` is low while no slot is free.

Latency and throughput
~~~~~~~~~~~~~~~~~~~~~~

The hit latency is measured for a request whose stream has no older request
still in flight, whose response meets no older result waiting for the port,
and with ``m_rsp_ready`` high. For such a request with its device entry
cached, a micro-TLB hit is presented in cycle 4 and an IOTLB hit in cycle 6.
A result that meets an older one at the port waits its turn, and a cached
device entry with no TLB lookup (translated, pass-through, blocked, failed
checks) is presented no later than cycle 6. The micro-TLB holds 32 entries,
and 32 fills in a row with no hit between them replace every entry.

The block is held to three targets, measured by the top-level tests:

.. list-table::
   :header-rows: 1

   * - target
     - limit
     - measurement
   * - throughput
     - at least 0.95 responses per cycle
     - all-hit traffic from 64 RIDs, ``m_rsp_ready`` always high, releases
       1 to 300 cycles after the response, counted over 10,000 cycles after
       the caches are warm
   * - hit latency
     - at most 4 cycles (micro-TLB), 7 cycles (IOTLB)
     - on the definition above, with the loaded latency of the throughput
       run reported beside it
   * - fault isolation
     - the other RIDs lose at most 10% of their hit throughput
     - 64 RIDs of all-hit traffic plus one RID whose every request faults,
       with the event ring full, against the same run without the faulting
       RID

Memory accesses
---------------

The block reads the device table, PASID tables, page tables and the command
ring, and writes the event ring, completion-wait stores and MSIs. A
page-table read fetches the one beat that holds the entry, at the entry
address with bits [3:0] cleared. A device-entry read is two beats at
``DT_BASE`` + 32 × RID, and a PASID-entry read is one beat. The memory system
must give every read and write a response. An error response on any read
beat counts as an error of that read, and the reason of the event is the
response code of the first beat in error (0x02 SLVERR, 0x03 DECERR).

Commands
--------

Command ring
~~~~~~~~~~~~

The command ring is a circular buffer of 2^``CMD_SIZE`` 16-byte entries (16
to 32,768 entries, 256 bytes to 512 KiB) at ``CMD_BASE``. ``CMD_HEAD`` and
``CMD_TAIL`` are byte offsets into it. Software writes commands at the tail
and then advances ``CMD_TAIL``. The block executes commands from the head
while ``CTRL.CMD_EN`` is 1, ``STATUS.CMD_HALTED`` is 0 and ``CMD_HEAD`` is
not equal to ``CMD_TAIL``. The ring is empty when the two are equal, so it
holds at most 2^``CMD_SIZE`` - 1 commands. Offsets wrap at the ring size, and
software must not write an offset at or beyond it.

The block fetches ahead in bursts of 1 to 4 entries that stop at the tail,
at the end of the ring and at a 64-byte boundary. It executes commands
strictly in order and applies each one completely before it starts the next,
which gives the ordering interlocks of the reference talk (section "Software
Interface, Commands"). ``CMD_HEAD`` advances past a command when the command
has completed, so the head always points at the oldest command not yet
completed. Software must not change entries between head and tail.

Clearing ``CTRL.CMD_EN`` stops fetching. The command in progress completes,
commands fetched but not started are discarded, and ``CMD_HEAD`` is left at
the first of them. ``STATUS.CMD_BUSY`` is 1 while a fetch or a command is in
progress. Outstanding ATS invalidations keep their timers.

Command formats
~~~~~~~~~~~~~~~

A command is 16 bytes. Bits 3:0 hold the opcode in every command. Every bit
not listed for the opcode must be zero.

.. list-table:: Invalidate device entry (opcode 1)
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 3:0
     - OPCODE
     - 1
   * - 31:16
     - RID
     - Requester whose device entry, PASID contexts and containment are
       cleared.

.. list-table:: Invalidate pages (opcode 2)
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 3:0
     - OPCODE
     - 2
   * - 4
     - STAGE2
     - 1 invalidates stage-2 translations, 0 stage-1 translations.
   * - 5
     - ALL_PASID
     - Stage 1 only. 1 for every PASID, 0 for the PASID below.
   * - 6
     - ALL_ADDR
     - 1 for every address. SIZE and ADDR are then ignored.
   * - 31:16
     - DOMAIN
     - Domain ID.
   * - 51:32
     - PASID
     - PASID for a stage-1 invalidation with ALL_PASID 0. Requests without
       a PASID are PASID 0.
   * - 69:64
     - SIZE
     - Range size as log2 of bytes, 12 to 63.
   * - 127:76
     - ADDR
     - Page number (address bits 63:12) of the range base, aligned to
       SIZE.

With STAGE2 set, ALL_PASID and PASID are ignored and may hold any value.

.. list-table:: Invalidate IOTLB pages (opcode 3)
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 3:0
     - OPCODE
     - 3
   * - 6
     - ALL_ADDR
     - 1 for every address. SIZE and ADDR are then ignored.
   * - 7
     - PASID_V
     - The invalidation names a PASID.
   * - 31:16
     - RID
     - Device to invalidate.
   * - 51:32
     - PASID
     - PASID when PASID_V is 1. With PASID_V 0 it is not checked and is
       passed to ``m_atsi_pasid`` unchanged.
   * - 69:64
     - SIZE
     - As for invalidate pages.
   * - 127:76
     - ADDR
     - As for invalidate pages.

.. list-table:: Completion wait (opcode 4)
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 3:0
     - OPCODE
     - 4
   * - 4
     - STORE
     - Write DATA to ADDRESS at completion.
   * - 5
     - IRQ
     - Set the completion-wait interrupt cause at completion.
   * - 63:32
     - DATA
     - 32-bit store data.
   * - 115:66
     - ADDRESS
     - Address bits 51:2 of the store. Ignored when STORE is 0.

A command is illegal when its opcode is 0 or 5 to 15 (reason OPCODE), when a
bit that must be zero is set (RESERVED), or, with ALL_ADDR 0, when SIZE is
below 12 or ADDR is not aligned to SIZE (RANGE). The reasons are tested in
that order. An illegal command logs an illegal-command event, sets
``STATUS.CMD_HALTED`` and the ring-halted interrupt cause, and leaves
``CMD_HEAD`` at the command. An error response on a command fetch does the
same with a command hardware error (FETCH) at the first entry whose beat was
in error, and the entries before it in the burst execute normally. Writing 1
to ``STATUS.CMD_HALTED`` restarts fetching at ``CMD_HEAD``, so software fixes
the command or moves the head (with ``CTRL.CMD_EN`` 0) before it restarts.

Command execution
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - command
     - execution
     - completes when
   * - invalidate device entry
     - Clears what `Caching and invalidation`_ lists and marks walks and
       fetches of the RID.
     - applied in every cache
   * - invalidate pages
     - Clears what `Caching and invalidation`_ lists and marks every walk,
       fetch and fill in progress.
     - applied in every cache
   * - invalidate IOTLB pages
     - Waits until every request accepted before it has its response
       handshake (translation fence), then waits for a free ITag and hands
       the invalidation to a tracker, which presents it on ``m_atsi``.
     - a tracker takes it
   * - completion wait
     - See `Completion wait`_.
     - the status update

The invalidate-IOTLB-pages command takes ``m_atsi_addr`` from ADDR × 4096 and
``m_atsi_size`` from SIZE, or 0 and 63 with ALL_ADDR. ATS invalidations are
presented in command order. The block does not check whether the RID may use
ATS.

Completion wait
~~~~~~~~~~~~~~~

A completion wait runs in four steps:

#. It waits until every ATS invalidation presented before it has completed
   or timed out.
#. It waits until every request accepted before this point has its
   response handshake, and every one of them whose response was a success
   for an untranslated or translated read or write has its release (DMA
   fence).
#. With STORE set, it writes DATA to ADDRESS (AXI ID 13) and waits for the
   write response.
#. It increments ``CW_STATUS`` and, with IRQ set, sets the completion-wait
   interrupt cause.

Since every earlier invalidation was applied before the completion wait
starts, after step 4 no response uses a mapping removed by an invalidation
before it, every DMA that used such a mapping is visible in memory, and no
walk that overlapped such an invalidation has filled a cache. The wait holds
for a response that the root complex keeps waiting with ``m_rsp_ready`` low,
and for a release that is late, however long. With the two link orders of the
root complex, a translated request that a device made from its own
translation cache before completing an ATS invalidation is accepted before
the completion, and so it is covered too.

An error response on the store logs a command hardware error (STORE), halts
the ring with the head at the completion wait, and skips step 4. A restart
executes the completion wait again from step 1.

ATS invalidation
~~~~~~~~~~~~~~~~

ITags are allocated round robin over 32 values, skipping ITags that are
outstanding or quarantined, and at most eight ATS invalidations are
outstanding. A command that finds no free ITag or eight outstanding waits.
A completion on ``s_atsc`` completes the outstanding invalidation with the
same RID and ITag. A completion that matches none is dropped.

An invalidation that gets no completion within ``ATS_TIMEOUT`` cycles of its
``m_atsi`` handshake times out. It logs an IOTLB-invalidate-timeout event and
counts as complete, and its ITag is quarantined until a completion with its
RID and ITag arrives (which is then dropped), or otherwise for more than 4 ×
``ATS_TIMEOUT`` and at most 4.125 × ``ATS_TIMEOUT`` + 29 cycles after the
timeout. A timed-out invalidation is no longer outstanding, so it does not
count toward the eight, and only its ITag stays quarantined. A device that
never answers therefore delays another device's invalidations by at most one
``ATS_TIMEOUT`` period while a free ITag remains. A completion that arrives
within ``ATS_TIMEOUT`` cycles of the handshake always completes the
invalidation, and one that arrives more than ``ATS_TIMEOUT`` + 2 cycles after
it never does. In between, exactly one of the two outcomes happens. Once an
invalidation has timed out, a completion with its RID and ITag ends the
quarantine and is dropped, even when it arrives before the timeout event is
logged, and the event is still logged. ``ATS_TIMEOUT`` = 0 acts as 1, and
the bounds in this section use that effective value, so a quarantine after a
timeout of 0 lasts more than 4 cycles. An invalidation times out by the
value of ``ATS_TIMEOUT`` at its handshake. A change of ``ATS_TIMEOUT`` may
or may not apply to an ITag quarantined before it or in the two cycles after
it.

After reset no ATS invalidation is outstanding and every completion is
dropped. The first ATS invalidation after reset is presented no earlier than
``ATS_TIMEOUT`` cycles after its command starts, so that a late completion
of an ITag issued before the reset cannot match it.

Events
------

Event record
~~~~~~~~~~~~

.. list-table:: Event record (128 bits)
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 3:0
     - TYPE
     - Event type, 1 to 8.
   * - 7:4
     - reserved
     - 0
   * - 15:8
     - REASON
     - Reason code of the type.
   * - 31:16
     - RID
     - Requester, or 0 for command events.
   * - 51:32
     - PASID
     - The request's PASID, or 0 when it has none.
   * - 52
     - PASID_V
     - The request carried a PASID.
   * - 53
     - WRITE
     - ``s_req_write`` of the request.
   * - 55:54
     - reserved
     - 0
   * - 63:56
     - COUNT
     - Occurrences merged into this record, 1 for the first, saturating at
       255.
   * - 127:64
     - ADDRESS
     - Request address. For command events the byte offset of the command in
       the ring, and for a timeout the ATS invalidation's address.

.. list-table:: Event types
   :header-rows: 1

   * - type
     - name
     - cause
     - reason codes
   * - 1
     - invalid device entry
     - RID out of range, device or PASID entry not valid or illegal
     - IDE
   * - 2
     - I/O page fault
     - blocked, walk fault, access check, containment
     - PF
   * - 3
     - device-table hardware error
     - error response on a device-entry or PASID-entry read
     - HW
   * - 4
     - page-table hardware error
     - error response on a page-table read
     - HW
   * - 5
     - invalid device request
     - a request check failed
     - IDR
   * - 6
     - command hardware error
     - error response on a command fetch or completion-wait store
     - CHE
   * - 7
     - illegal command
     - see `Command formats`_
     - ILC
   * - 8
     - IOTLB invalidate timeout
     - an ATS invalidation timed out
     - 0

RID, PASID, PASID_V and WRITE are 0 in events of types 6, 7 and 8, except
that a timeout carries the RID, PASID and PASID_V of its invalidation as
they were presented on ``m_atsi``.

.. list-table:: Reason codes
   :header-rows: 1

   * - set
     - code
     - name
     - meaning
   * - PF
     - 0x01
     - NOT_PRESENT
     - Entry with P = 0.
   * - PF
     - 0x02
     - RESERVED
     - Reserved bit set, or leaf address not aligned to its page.
   * - PF
     - 0x03
     - NEXT_LEVEL
     - NL is 7, or not zero and not below the entry's level.
   * - PF
     - 0x04
     - SKIPPED_BITS
     - Address bits of a skipped level are not zero.
   * - PF
     - 0x05
     - HIGH_BITS
     - Address bits above the table depth, or above bit 51 in pass-through
       mode, are not zero.
   * - PF
     - 0x06
     - LEAF_LEVEL
     - Leaf at level 5 or 6.
   * - PF
     - 0x07
     - TABLE_NOT_READABLE
     - Stage 2 maps a stage-1 table without read permission. Always with
       the stage-2 flag.
   * - PF
     - 0x08
     - ACCESS
     - Access check failed.
   * - PF
     - 0x09
     - CONTAINED
     - The RID is contained.
   * - PF
     - 0x0A
     - BLOCKED
     - Device entry in blocked mode.
   * - PF
     - 0x10
     - stage-2 flag
     - Added to codes 0x01 to 0x07 found by a stage-2 walk.
   * - IDE
     - 0x01
     - NOT_VALID
     - Device entry V = 0.
   * - IDE
     - 0x02
     - RESERVED
     - Device entry illegal.
   * - IDE
     - 0x03
     - RID_RANGE
     - RID not below ``DT_SIZE``.
   * - IDE
     - 0x04
     - PASID_NOT_VALID
     - PASID-table entry V = 0.
   * - IDE
     - 0x05
     - PASID_RESERVED
     - PASID-table entry illegal.
   * - IDR
     - 0x01
     - TRANSLATED_NO_ATS
     - Translated request, ATS not allowed.
   * - IDR
     - 0x02
     - ATS_NO_ATS
     - ATS translation request, ATS not allowed.
   * - IDR
     - 0x03
     - LENGTH
     - Length 0, above 4096, or crossing a 4 KiB boundary.
   * - IDR
     - 0x04
     - PASID_NO_S1
     - PASID given in a mode without stage 1.
   * - IDR
     - 0x05
     - PASID_RANGE
     - PASID beyond the PASID table.
   * - IDR
     - 0x06
     - KIND
     - Reserved request kind.
   * - HW
     - 0x02
     - SLVERR
     - AXI slave error.
   * - HW
     - 0x03
     - DECERR
     - AXI decode error.
   * - CHE
     - 0x01
     - FETCH
     - Error response on a command fetch.
   * - CHE
     - 0x02
     - STORE
     - Error response on a completion-wait store.
   * - ILC
     - 0x01
     - OPCODE
     - Unknown opcode.
   * - ILC
     - 0x02
     - RESERVED
     - Bit that must be zero is set.
   * - ILC
     - 0x03
     - RANGE
     - SIZE below 12, or ADDR not aligned to SIZE.

Event ring
~~~~~~~~~~

The event ring is a circular buffer of 2^``EVT_SIZE`` 16-byte records at
``EVT_BASE``, with byte offsets ``EVT_HEAD`` (written by software) and
``EVT_TAIL`` (advanced by the block). The ring is full when ``EVT_TAIL`` + 16,
modulo the ring size, equals ``EVT_HEAD``, so it holds at most 2^``EVT_SIZE``
- 1 records. Software reads records from the head and then advances
``EVT_HEAD``.

Events wait in a queue of eight records. The block writes each record as one
beat at ``EVT_BASE`` + ``EVT_TAIL`` (AXI ID 14) and advances ``EVT_TAIL`` by 16
only after the write response is OKAY and every earlier record has been
written. Records are written in the order of their first occurrence. Events
of requests are logged in the order their results are decided, and events
of commands in command order. Events of requests and events of commands are
in any order relative to each other.

An event with the same TYPE, RID, PASID_V, PASID and ADDRESS[63:12] as the
youngest queued record that is not yet being written is merged into that
record by incrementing COUNT. The record keeps the REASON, WRITE and ADDRESS
of its first occurrence. Whether two occurrences merge depends on timing.

An event that is not merged and finds the queue full or the ring full is
dropped. The drop sets ``STATUS.EVT_OVERFLOW`` and the overflow interrupt
cause and increments ``DROP_COUNT``, which saturates at 0xFFFFFFFF. A record
already queued waits for room in the ring.

While ``CTRL.EVT_EN`` is 0 no record is written, new events are discarded
without any status, and queued records stay queued. An error response to an
event write sets ``STATUS.EVT_ERROR`` and stops writing, although the address
of the next record's write may still be presented up to three cycles after
the cycle of the error response's handshake, and that record is written
again when writing resumes. The failed record and the records after it stay
queued, and the tail does not move. Events keep queueing, merging and
dropping as above. Writing 1 to ``STATUS.EVT_ERROR`` resumes writing with
the failed record.

Interrupts
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bit
     - cause
     - set when
   * - 0
     - event written
     - ``EVT_TAIL`` advances
   * - 1
     - overflow
     - an event is dropped
   * - 2
     - completion wait
     - a completion wait with IRQ set completes
   * - 3
     - ring halted
     - the command ring halts

Each cause has a bit in ``IRQ_STATUS``, cleared by writing 1, and an enable
in ``IRQ_ENABLE``. A cause that is set in the same cycle as it is cleared
stays set. With ``CTRL.MSI_EN`` 1, each cause that becomes set while its
enable is 1 sends one MSI write of ``MSI_DATA`` to ``MSI_ADDR`` (AXI ID 15),
so two causes set together send two writes, one at a time. A cause that is
set again before its MSI has been issued sends only that one. A cause that
occurs again while its ``IRQ_STATUS`` bit is still 1, and not cleared in
that cycle, sends no MSI, even when the earlier one has already been issued.
An MSI caused by an event record is written after that record's write
response, and the ring-halted MSI after the record of the command event that
halted the ring, unless event writing is stopped or the event was dropped.
An error response to an MSI write is ignored. Clearing ``CTRL.MSI_EN``
cancels MSI writes not yet issued. Enabling a cause that is already set
sends no MSI but raises ``irq`` when MSI is off. The completion-wait cause
does not pass through the event queue, so it is delivered when the event
ring is full.

Registers
---------

Register map
~~~~~~~~~~~~

All registers are 32 bits. Bits not listed read as 0 and ignore writes.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
   * - 0x000
     - ``ID``
     - RO
     - 0x534B494F
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
   * - 0x008
     - ``CTRL``
     - RW
     - 0
   * - 0x00C
     - ``STATUS``
     - RO, W1C
     - 0
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
   * - 0x020
     - ``DT_BASE_LO``
     - RW
     - 0
   * - 0x024
     - ``DT_BASE_HI``
     - RW
     - 0
   * - 0x028
     - ``DT_SIZE``
     - RW
     - 0
   * - 0x030
     - ``CMD_BASE_LO``
     - RW
     - 0
   * - 0x034
     - ``CMD_BASE_HI``
     - RW
     - 0
   * - 0x038
     - ``CMD_SIZE``
     - RW
     - 4
   * - 0x03C
     - ``CMD_HEAD``
     - RW
     - 0
   * - 0x040
     - ``CMD_TAIL``
     - RW
     - 0
   * - 0x050
     - ``EVT_BASE_LO``
     - RW
     - 0
   * - 0x054
     - ``EVT_BASE_HI``
     - RW
     - 0
   * - 0x058
     - ``EVT_SIZE``
     - RW
     - 4
   * - 0x05C
     - ``EVT_HEAD``
     - RW
     - 0
   * - 0x060
     - ``EVT_TAIL``
     - RW
     - 0
   * - 0x064
     - ``DROP_COUNT``
     - RO, write clears
     - 0
   * - 0x070
     - ``CW_STATUS``
     - RO
     - 0
   * - 0x074
     - ``ATS_TIMEOUT``
     - RW
     - 0x00010000
   * - 0x078
     - ``CONTAIN_THRESH``
     - RW
     - 0x10
   * - 0x07C
     - ``CONTAIN_LAST``
     - RO
     - 0
   * - 0x080
     - ``MSI_ADDR_LO``
     - RW
     - 0
   * - 0x084
     - ``MSI_ADDR_HI``
     - RW
     - 0
   * - 0x088
     - ``MSI_DATA``
     - RW
     - 0

Register fields
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - register
     - bits
     - field
     - behaviour
   * - ``CTRL``
     - 0
     - TE
     - Translation enable. While TE is 0 every request is aborted without
       an event.
   * - ``CTRL``
     - 1
     - CMD_EN
     - Command ring enable.
   * - ``CTRL``
     - 2
     - EVT_EN
     - Event ring enable.
   * - ``CTRL``
     - 3
     - MSI_EN
     - Interrupts are sent as MSI writes, and ``irq`` stays low.
   * - ``STATUS``
     - 0
     - CMD_HALTED
     - Set when the command ring halts. Writing 1 clears it and restarts
       the ring.
   * - ``STATUS``
     - 1
     - EVT_OVERFLOW
     - Set when an event is dropped. Writing 1 clears it.
   * - ``STATUS``
     - 2
     - EVT_ERROR
     - Set on an error response to an event write. Writing 1 clears it and
       resumes writing.
   * - ``STATUS``
     - 3
     - CMD_BUSY
     - A command fetch or command is in progress. Read only.
   * - ``STATUS``
     - 4
     - AXI_UNEXPECTED
     - Set when ``m_axi`` returns a read beat on an ID with no read
       outstanding, a write response on an ID with no write outstanding, or
       a read beat whose ``rlast`` does not match the burst length. Writing
       1 clears it. A read whose setup phase is two or more cycles after the
       beat or response sees the bit set, and one that arrives during the
       setup or access phase of the clearing write leaves it set.
   * - ``IRQ_STATUS``
     - 3:0
     - causes
     - Pending causes (see `Interrupts`_). Writing 1 clears a bit.
   * - ``IRQ_ENABLE``
     - 3:0
     - enables
     - Enable of each cause.
   * - ``DT_BASE_LO``
     - 31:12
     - base
     - Device-table address bits 31:12. A write is held and takes effect
       with the next write of ``DT_BASE_HI``, and a read returns the value
       written.
   * - ``DT_BASE_HI``
     - 19:0
     - base
     - Device-table address bits 51:32. A write also applies the held
       ``DT_BASE_LO``.
   * - ``DT_SIZE``
     - 16:0
     - size
     - Number of RIDs the table covers, 0 to 65,536. A larger value is
       stored as 65,536.
   * - ``CMD_BASE_LO``, ``EVT_BASE_LO``
     - 31:12
     - base
     - Ring address bits 31:12. Ignored while the ring is enabled.
   * - ``CMD_BASE_HI``, ``EVT_BASE_HI``
     - 19:0
     - base
     - Ring address bits 51:32. Ignored while the ring is enabled.
   * - ``CMD_SIZE``, ``EVT_SIZE``
     - 4:0
     - log2 entries
     - 4 to 15. A value below 4 is stored as 4 and one above 15 as 15.
       Ignored while the ring is enabled.
   * - ``CMD_HEAD``
     - 18:4
     - offset
     - Byte offset of the oldest command not completed. Writes are ignored
       while ``CTRL.CMD_EN`` is 1.
   * - ``CMD_TAIL``
     - 18:4
     - offset
     - Byte offset one entry past the last command written by software.
   * - ``EVT_HEAD``
     - 18:4
     - offset
     - Byte offset of the oldest record not yet read by software.
   * - ``EVT_TAIL``
     - 18:4
     - offset
     - Byte offset one entry past the last record written. Writes are
       ignored while ``CTRL.EVT_EN`` is 1.
   * - ``DROP_COUNT``
     - 31:0
     - count
     - Dropped events, saturating. Any write, whatever ``pstrb``, sets it
       to 0.
   * - ``CW_STATUS``
     - 31:0
     - count
     - Completed completion waits, wrapping at 2^32.
   * - ``ATS_TIMEOUT``
     - 31:0
     - cycles
     - ATS invalidation timeout.
   * - ``CONTAIN_THRESH``
     - 7:0
     - faults
     - Faulted walks in a row that contain a RID. 0 disables containment.
   * - ``CONTAIN_LAST``
     - 15:0
     - RID
     - Last RID to become contained.
   * - ``CONTAIN_LAST``
     - 31
     - valid
     - A RID has been contained since reset.
   * - ``MSI_ADDR_LO``
     - 31:2
     - address
     - MSI address bits 31:2.
   * - ``MSI_ADDR_HI``
     - 19:0
     - address
     - MSI address bits 51:32.
   * - ``MSI_DATA``
     - 31:0
     - data
     - MSI data.

A register write takes effect at the end of its access phase. A register
read sees every earlier write, including what a write-one-to-clear or a
clearing write did to the status it reads. The units see the new value up to
four cycles later, so a request or command within four cycles of a register
write may see either value. A request in flight when
``CTRL.TE`` is cleared is either answered normally or aborted without an
event, and one accepted at least four cycles after the write is aborted.
Clearing TE does not clear any cache. A
device-entry fetch takes ``DT_BASE`` and ``DT_SIZE`` together when it
starts, and reads its entry at that base + 32 × RID however late its read
reaches the memory port. A change of ``DT_BASE`` or ``DT_SIZE``
therefore applies to device-entry fetches that start after it and not to
fetches in flight or cached entries.

Requests that meet
------------------

The table gives the outcome wherever two operations can meet on one address
or resource. "Either" means that the order is free and a checker must accept
both outcomes.

.. list-table::
   :header-rows: 1

   * - operations
     - outcome
   * - two misses on one page (same domain, PASID and 4 KiB page)
     - The later one may join the earlier one's walk or make its own, and
       both get the same translation. A walk delivers to every joined
       request, and each runs its own access check, so a read and a write
       on a read-only page give a success and an abort.
   * - a miss and a walk that is about to deliver on the same page
     - The miss takes the walk's result, joins, or starts a new walk.
       It never goes unanswered and never gets another page's translation.
   * - a lookup and a TLB fill of the same page
     - Either a hit or a miss. A miss walks again with the same result.
   * - a walk or fill and an invalidation
     - The requests waiting on the walk get its result, which may be the old
       mapping. No cache is filled from it.
   * - a request and an invalidation of its page, before the following
       completion wait has completed
     - Either the old or the new mapping. After the completion wait has
       completed, only the new one.
   * - a request that waits for a walker and an invalidation
     - The request re-reads its device entry when it gets a walker. Its
       translation may be old or new, and nothing old is cached.
   * - a device-entry fetch and invalidate device entry of its RID
     - Requests already waiting on the fetch may use the fetched entry. It
       is not cached.
   * - a release and a fence in the same cycle
     - The release counts for its own request. The fence waits for it
       exactly when that request was accepted before the fence began.
   * - a response held by ``m_rsp_ready`` and a completion wait
     - The completion wait waits for the response handshake and, for a
       successful read or write, its release.
   * - a request and the start of a completion wait
     - A request accepted before the completion wait command was made
       visible by the ``CMD_TAIL`` write is always covered. One accepted
       later may or may not be.
   * - an ATS completion and its timeout
     - Exactly one of the two (see `ATS invalidation`_).
   * - an ATS completion and a quarantined ITag
     - The quarantine ends and the completion is dropped.
   * - an ATS completion and a timeout whose event is not yet logged
     - The quarantine ends, the completion is dropped and the event is
       logged.
   * - two events with the same key
     - Either one record with COUNT 2 or two records in order.
   * - an event and an ``EVT_HEAD`` write that makes room
     - Either dropped or queued.
   * - an event and a full queue with the same key as the youngest record
     - Merged if that record is not yet being written, else dropped.
   * - a completion-wait interrupt and a full event ring
     - The interrupt is delivered.
   * - an interrupt cause and its ``IRQ_STATUS`` clear in the same cycle
     - The bit stays set, and an MSI is sent when MSI is on.
   * - a register write and a command in progress
     - ``CMD_TAIL`` writes are seen by the next fetch. ``CMD_HEAD``, base
       and size writes are ignored while the ring is enabled. Clearing
       ``CMD_EN`` lets the command in progress complete. Software must wait
       for ``CMD_BUSY`` 0 before it writes ``CMD_HEAD``.
   * - a register write and a request
     - Either value within four cycles of the write.
   * - an AXI error on a table read shared by joined requests
     - Every joined request is aborted and logs its own page-table hardware
       error.
   * - containment of a RID and a walk of that RID joined by another RID
     - The walk ends at its next read return. Requests of the contained RID
       fault with CONTAINED, and the others wait for a walker again.
   * - containment and device-cache replacement
     - Containment is kept.
   * - two RIDs of one domain with different device permissions
     - Each request is checked against its own device entry, whether it hit
       or joined.

Software rules
--------------

Software changes a table in memory, then issues the invalidation that covers
the change, then a completion wait. Only after the completion wait completes
may it rely on the change, for example by reusing a page that was unmapped.
The invalidation must cover every address whose translation changed.

.. list-table::
   :header-rows: 1

   * - change
     - invalidation
   * - device entry, including a change from not valid to valid
     - Invalidate device entry for the RID. When the domain, mode, root,
       depth or PASID table changes, also invalidate pages of the old domain
       for every address (stage 2 when it used stage 2, stage 1 with all
       PASIDs when it used stage 1).
   * - PASID-table entry
     - Invalidate device entry for every RID that uses the table, then
       invalidate pages, stage 1, for the PASID and every address.
   * - stage-1 table entry
     - Invalidate pages, stage 1, for the domain and PASID (or all PASIDs)
       over the changed addresses.
   * - stage-2 table entry
     - Invalidate pages, stage 2, for the domain over the changed guest
       physical addresses.
   * - translation that a device may hold in its ATS cache
     - After the above, invalidate IOTLB pages for the device, then the
       completion wait.

RIDs that share a domain ID must use the same mode, the same stage-2 root
and depth, and the same PASID table pointer and size, because TLB entries,
walk joins and the walk cache are tagged by domain and not by RID. The base
and size of a ring must only change while the ring is disabled. A change of
``DT_BASE`` or ``DT_SIZE`` must be followed by invalidate device entry for
every RID whose entry may be cached, whether or not ``CTRL.TE`` is 0. A move
of the table writes ``DT_BASE_LO`` and then ``DT_BASE_HI``. When it also
changes ``DT_SIZE``, software writes ``DT_SIZE`` with the smaller of the old
and new sizes before the base and with the new size after it, so that no
fetch reads beyond the table whose base it takes.
``ATS_TIMEOUT`` should change only while no ATS invalidation is outstanding.
Software must not change a command between ``CMD_HEAD`` and ``CMD_TAIL``.

Reset
-----

``rst_n`` resets the whole block, which is one clock and one reset domain. It
is sampled at the rising edge of ``clk``. While it is low, and in the first
cycle in which it is high, every valid and ready output is low, ``irq`` is
low, and no port accepts a transfer. This includes the cycle in which
``rst_n`` falls, before any edge has sampled it, because the handshake outputs
are gated with ``rst_n`` itself. Every register returns to its reset
value, both rings and translation are disabled, every cache, slot, walk,
count, containment bit, queued event and outstanding ATS invalidation is
cleared, and ``IRQ_STATUS`` is 0.

.. list-table::
   :header-rows: 1

   * - port
     - traffic in flight at reset
     - after reset
   * - ``s_req``
     - Requests accepted before the reset get no response. A request held
       valid across the reset is accepted after it.
     - ``s_req_ready`` rises in the second cycle. Containment bits are
       cleared in the background, and no RID counts as contained meanwhile.
   * - ``m_rsp``
     - A presented response is withdrawn.
     - No response until a new request.
   * - ``s_rel``
     - Releases of tags accepted before the reset are dropped.
     - ``s_rel_ready`` is high from the second cycle, and every release
       is dropped until its tag is owned again.
   * - ``m_atsi``
     - A presented invalidation is withdrawn.
     - The first invalidation waits one timeout period.
   * - ``s_atsc``
     - Completions of ITags issued before the reset are dropped.
     - ``s_atsc_ready`` is high from the second cycle.
   * - ``m_axi``
     - The memory system must reset its side of the port with the block,
       and gives no response to a transaction issued before the reset. A
       write in flight may or may not have reached memory.
     - No transaction until software enables a ring or a request needs a
       read.
   * - ``s_apb``
     - The APB requester is reset with the block, and an access in
       progress is abandoned.
     - An access whose setup phase is in the first cycle after reset
       completes normally in the second cycle and sees reset values.
   * - ``irq``
     - Low.
     - Follows ``IRQ_STATUS``.

The root complex side (``s_req``, ``m_rsp``, ``s_rel``, ``m_atsi``, ``s_atsc``)
is not reset with the block. The root complex must not rely on a response to a
request accepted before the reset, and it may reuse those tags at once.
