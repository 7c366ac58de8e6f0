Sikasso interrupt remapper interface specification
==================================================

The interrupt remapper, ``sk_irm``, receives the message-signalled
interrupts (MSIs) that the root complex sees in the interrupt address window.
Each MSI names an interrupt handle. The handle selects a 16-byte entry in an
interrupt remapping table in memory, and the entry either remaps the
interrupt to a host CPU or posts it to a guest's virtual CPU. A remapped
interrupt leaves as one message on ``m_int``. A posted interrupt sets the
vector's bit in a posted-interrupt descriptor in memory with atomic
transactions, and a notification message is sent on ``m_int`` when the
descriptor asks for one. Software changes entries in memory and then
invalidates the cached copies through a command ring. Faults are written to
a fault log ring. This document specifies everything that can be seen at the
ports and registers. The block is usable alone and shares nothing with the
IOMMU at its ports.

The block has one clock, ``clk``, at 400 MHz and one synchronous active-low
reset, ``rst_n``. All ports are synchronous to ``clk``. Cycle numbers count
rising edges of ``clk``. Cycle 0 of an interrupt is the cycle at whose end
``s_msi_valid`` and ``s_msi_ready`` are both high, and "presented in cycle n"
means that the output valid is high during cycle n.

Memory is little-endian. Bit *i* of a field in memory is bit *i* mod 8 of the
byte at offset *i*/8 from the field's address. On the 128-bit AXI data bus,
byte *k* of a 16-byte aligned beat is carried on data bits 8\ *k*\ +7 to
8\ *k*.

Ports
-----

Every port except ``s_apb`` and ``irq`` is a valid/ready channel. A transfer
happens at a rising edge where both are high. A sender that raises valid
keeps it high, with its payload unchanged, until the transfer, and valid
never waits for ready. This holds for the block's outputs and is required of
its inputs. Reset is the only exception (see `Reset`_).

.. list-table:: Ports
   :header-rows: 1

   * - port
     - direction
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``s_msi_valid``, ``s_msi_ready``
     - in, out
     - 1, 1
     - MSI handshake
   * - ``s_msi_rid``
     - in
     - 16
     - requester ID of the device that wrote the MSI
   * - ``s_msi_addr``
     - in
     - 32
     - low half of the MSI address
   * - ``s_msi_data``
     - in
     - 32
     - MSI data
   * - ``m_int_valid``, ``m_int_ready``
     - out, in
     - 1, 1
     - interrupt message handshake
   * - ``m_int_dest``
     - out
     - 32
     - destination CPU
   * - ``m_int_vector``
     - out
     - 8
     - vector
   * - ``m_int_kind``
     - out
     - 2
     - delivery kind: 0 fixed, 1 lowest priority, 2 NMI
   * - ``m_axi_*``
     - master
     -
     - memory port (see `Memory port, m_axi`_)
   * - ``s_apb_*``
     - completer
     -
     - register port (see `Register port, s_apb`_)
   * - ``irq``
     - out
     - 1
     - level interrupt of the block's own events

MSI port, ``s_msi``
~~~~~~~~~~~~~~~~~~~

The root complex presents a 4-byte posted write in the interrupt window on
``s_msi`` only after every earlier posted write of the same requester is
visible in memory. The block does not check the window bits of the address.
``s_msi_ready`` is registered. It is low while all 32 interrupt slots are
taken, while the queues behind the lookup pipeline cannot take every result
that may still come out of it, and in a cycle in which the pipeline entry is
given to an internal operation (a fill, a replay, a re-lookup or a command).
It never depends on ``s_msi_valid``, on a fault or on the state of the fault
log.

Interrupts carry no order among themselves. Two accepted MSIs may complete in
either order, whatever their requesters and handles.

Interrupt port, ``m_int``
~~~~~~~~~~~~~~~~~~~~~~~~~

A handshake on ``m_int`` is a delivery. The interrupt fabric takes it and never
refuses it later. Three sources share the port under a round-robin
arbiter: remapped interrupts, notifications of posted interrupts, and the
block's own interrupt message. ``m_int_kind`` is never 3.

A remapped interrupt that hits in the entry cache, with ``m_int_ready`` high
and no other message waiting, is presented on ``m_int`` no later than cycle 5.

Memory port, ``m_axi``
~~~~~~~~~~~~~~~~~~~~~~

``m_axi`` is an AXI4 master with 5-bit IDs, 52-bit addresses and 128-bit
data, extended by the AXI5 signal ``awatop`` (6 bits) for atomic
transactions. The ports are ``awid``, ``awaddr``, ``awlen``, ``awsize``,
``awburst``, ``awatop``, ``awvalid``, ``awready``, ``wdata``, ``wstrb``,
``wlast``, ``wvalid``, ``wready``, ``bid``, ``bresp``, ``bvalid``,
``bready``, ``arid``, ``araddr``, ``arlen``, ``arsize``, ``arburst``,
``arvalid``, ``arready``, ``rid``, ``rdata``, ``rresp``, ``rlast``,
``rvalid`` and ``rready``, each with the prefix ``m_axi_``. AxLOCK, AxCACHE,
AxPROT, AxQOS and AxREGION are not driven, and the integrator ties them to a
normal, non-secure data access.

Every transaction is a single beat (``awlen`` and ``arlen`` 0, ``awburst``
and ``arburst`` INCR, ``wlast`` high). The write data of a transaction may be
presented before, with or after its address. ``m_axi_rready`` and
``m_axi_bready`` are high in every cycle outside reset.

.. list-table:: Transactions
   :header-rows: 1

   * - ID
     - source
     - kind
     - ``awsize`` or ``arsize``
   * - 0 to 15
     - posting engine 0 to 15
     - AtomicStore SET (``awatop`` 0x13) on a pending word, AtomicLoad SET
       (``awatop`` 0x23) on a control word
     - 3 (8 bytes)
   * - 16 to 23
     - entry fetch 0 to 7
     - read of one table entry
     - 4 (16 bytes)
   * - 24
     - command ring
     - read of one command
     - 4
   * - 25
     - completion wait
     - write of the 4-byte store
     - 2 (4 bytes)
   * - 26
     - fault log
     - write of one record
     - 4

All other transactions have ``awatop`` 0. An ID has at most one transaction
outstanding. An atomic transaction carries its 8-byte operand in the lanes of
its address (``wstrb`` set for bytes ``awaddr[3:0]`` to ``awaddr[3:0]`` + 7).
An AtomicStore ends with its write response. An AtomicLoad ends when both
its write response and its one read beat, under the same ID, have arrived,
in either order, and the read beat carries the old value of the word in the
same lanes. A 4-byte store has ``wstrb`` set for the four bytes at
``awaddr[3:0]``, and the data is repeated in all four 32-bit lanes.

A response with ``rresp`` or ``bresp`` SLVERR or DECERR is an error of its
transaction. For an AtomicLoad, an error on either response is an error of
the transaction. EXOKAY counts as OKAY.

A read beat or write response whose ID has no transaction outstanding of
that direction, or a second response of one direction to one transaction,
breaks the protocol. The block accepts it, drops it, changes no other state
and sets ``STATUS.AXI_UNEXPECTED``.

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

``irq`` is a level output. While ``CTRL.MSG_EN`` is 0 it is high when any bit
of ``IRQ_STATUS`` is set together with its bit in ``IRQ_ENABLE``, and it
follows a change of either register within two cycles. While
``CTRL.MSG_EN`` is 1 it is low.

MSI format
----------

.. list-table:: MSI address (``s_msi_addr``)
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 1:0
     -
     - must be 0, or the MSI faults with INVALID_MSI
   * - 2
     - R
     - 1 remappable format, 0 compatibility format
   * - 3
     - SHV
     - subhandle valid (remappable format)
   * - 19:4
     - HANDLE
     - interrupt handle (remappable format)
   * - 19:12
     - DEST
     - destination (compatibility format)
   * - 31:20
     -
     - window, ignored

In the remappable format the effective handle is HANDLE, plus
``s_msi_data[15:0]`` when SHV is 1, computed with 17 bits so that the sum does
not wrap. An effective handle at or beyond the table size
(2\ :sup:`TABLE_SIZE+1`) faults with HANDLE_RANGE. When SHV is 0 the data is
ignored.

In the compatibility format the MSI is blocked and faults with
COMPAT_BLOCKED unless ``CTRL.COMPAT_PASS`` is 1. With pass-through, the
interrupt is delivered as a message with destination DEST (zero-extended),
vector ``s_msi_data[7:0]`` and a kind taken from ``s_msi_data[10:8]`` (0
fixed, 1 lowest priority, 4 NMI). Any other value of ``s_msi_data[10:8]``
faults with INVALID_MSI. The remaining bits are ignored. A passed-through
interrupt uses no entry.

The checks of an MSI are made in this order, and the first that fails gives
the fault: address bits 1:0, format (compatibility blocked or its kind
invalid), handle range, then the entry checks below.

Interrupt remapping table
-------------------------

The table is an array of 2\ :sup:`TABLE_SIZE+1` entries of 16 bytes at
``TABLE_BASE``, which is 4 KiB aligned. The entry of handle *h* is at
``TABLE_BASE`` + 16 *h* and is read as one 16-byte beat.

.. list-table:: Table entry (128 bits)
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 0
     - P
     - present
   * - 1
     - MODE
     - 0 remapped, 1 posted
   * - 3:2
     - SQ
     - source check: 0 RID equal to SID, 1 RID[15:3] equal to SID[15:3],
       2 RID[15:8] equal to SID[15:8], 3 reserved
   * - 15:4
     -
     - reserved
   * - 31:16
     - SID
     - source ID
   * - 39:32
     - VECTOR
     - remapped: vector sent; posted: guest vector posted
   * - 41:40
     - KIND
     - remapped: delivery kind, 0 fixed, 1 lowest priority, 2 NMI, 3 reserved
   * - 40
     - U
     - posted: urgent
   * - 41
     -
     - posted: reserved
   * - 63:42
     -
     - reserved
   * - 95:64
     - DEST
     - remapped: destination
   * - 127:96
     -
     - remapped: reserved
   * - 69:64
     -
     - posted: reserved (descriptor alignment)
   * - 115:70
     - PDA
     - posted: descriptor address bits 51:6
   * - 127:116
     -
     - posted: reserved

An entry is checked in this order after its read: P clear faults with
NOT_PRESENT; a reserved bit set, SQ equal to 3, or a remapped KIND equal to 3
faults with RESERVED; a requester that fails the source check faults with
SOURCE. An entry that passes is used by its mode. A fault from the first two
checks belongs to the entry, and one from the third to the requester.

The block may cache any fetched entry, including one that faults, and may keep
it until an invalidation removes it. Every change to an entry, present or not,
therefore requires an invalidation and a completion wait before software may
rely on it (see `Commands`_). Until then an interrupt may use the old or the
new value.

Remapped interrupts
-------------------

A remapped entry sends one message on ``m_int`` with destination DEST,
vector VECTOR and kind KIND. The interrupt ends at that handshake.

Posted interrupts
-----------------

Descriptor
~~~~~~~~~~

The posted-interrupt descriptor is 64 bytes at the entry's PDA, owned by the
hypervisor.

.. list-table:: Posted-interrupt descriptor
   :header-rows: 1

   * - bytes
     - contents
   * - 0 to 31
     - pending bits: vector *v* is bit *v* mod 64 of the 8-byte pending word
       at offset 8 (*v* / 64)
   * - 32 to 39
     - control word: bit 0 ON (outstanding notification), bit 1 SN (suppress
       notification), bits 15:8 NV (notification vector), bits 63:32 NDST
       (notification destination); other bits are ignored
   * - 40 to 63
     - reserved, never accessed by the block

Posting
~~~~~~~

A posting is carried out with two atomic transactions, the second issued
only after both responses of the first:

1. AtomicStore SET on the pending word that holds the vector, with the
   operand bits of every vector of the posting in that word.
2. AtomicLoad SET on the control word, with operand bit 0 (ON), returning
   the old control word.

A notification is sent, as one ``m_int`` message with destination old NDST,
vector old NV and kind fixed, when either of these holds for the old control
word:

- old ON was 0 and old SN was 0;
- the posting is urgent and old SN was 1, whatever old ON.

Otherwise nothing is sent. The posting ends at the last response of its
AtomicLoad. A notification follows its posting and is not part of it.

An error response on the AtomicStore ends the posting with a DESC_ACCESS
fault, and its AtomicLoad is not issued. An error on the AtomicLoad ends the
posting with a DESC_ACCESS fault. Neither sends a notification. The memory
system must leave the word unchanged when an atomic returns an error, because
an ON set by a failed AtomicLoad would silence every later posting of the
descriptor. Bits set by an AtomicStore whose AtomicLoad then fails stay
pending without a notification, and software finds them at its next run.

A notification that has been decided is never dropped. It waits in the block
until its ``m_int`` handshake, however long ``m_int_ready`` stays low.

Merging and order of postings
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The descriptor word of a posted interrupt is the address of its pending word.
A posted interrupt whose descriptor word equals that of a posting that has not
issued its AtomicStore, and that was formed in the same epoch (see
`Completion wait`_), is merged into that posting: its vector bit and its
urgent bit are ORed into it, and it counts as posted when that posting ends. A
posting that has issued its AtomicStore takes no more merges.

Two postings of one descriptor word never overlap: the AtomicStore of the
later one is issued after the end of the earlier one. Postings of different
words proceed independently, and waiting postings start in age order among
those whose word has none in progress. Up to 16 postings run at once.

Software obligations
~~~~~~~~~~~~~~~~~~~~

The block's accesses to a descriptor are only the two atomics above. Software
must change a descriptor only with atomic operations (an atomic OR or AND, an
exchange or a compare-and-swap) so that a posting's update is never lost.
To consume posted interrupts, software clears ON and then exchanges each
pending word with zero, in that order, and handles the bits it got back.

Software that clears SN must then read ON. ON is also set by postings while SN
is set, and a notification was then suppressed, so a set ON found after
clearing SN means that pending bits may wait for a notification that will not
come, and software must handle them as if notified. The same holds after a
change of NDST or NV (a migration): a notification already sent, or decided
and still waiting in the block, carries the old values. Software therefore
moves the virtual CPU first, then changes NV and NDST with a
compare-and-swap of the whole control word, and then reads ON and, if it is
set, handles the pending words on behalf of the new destination. SN, NV and
NDST are changed only by compare-and-swap of the whole control word.

Faults
------

Every accepted MSI ends exactly once: as a message, as a posting, as a merge
into a posting that then ends, as a fault that is logged or merged into a
logged record, as a fault dropped and counted in ``LOG_DROPS``, or as an
interrupt of a contained requester dropped and counted in ``CONTAIN_DROPS``.

.. list-table:: Fault codes
   :header-rows: 1

   * - code
     - name
     - cause
   * - 1
     - INVALID_MSI
     - MSI address bits 1:0 not zero, or invalid compatibility kind
   * - 2
     - COMPAT_BLOCKED
     - compatibility format with ``CTRL.COMPAT_PASS`` 0
   * - 3
     - HANDLE_RANGE
     - effective handle at or beyond the table size
   * - 4
     - NOT_PRESENT
     - entry P is 0
   * - 5
     - RESERVED
     - entry reserved bit set or reserved value
   * - 6
     - SOURCE
     - requester fails the entry's source check
   * - 7
     - TABLE_READ
     - error response on the read of the entry
   * - 8
     - DESC_ACCESS
     - error response on an atomic of a posting
   * - 9
     - CONTAINED
     - the requester has just been contained
   * - 10
     - ILLEGAL_CMD
     - command with an unknown opcode or a reserved bit set
   * - 11
     - CMD_READ
     - error response on the read of a command
   * - 12
     - CMD_WRITE
     - error response on the store of a completion wait

A table-read error faults every interrupt that waited on that read and
caches nothing. A posting that ends with DESC_ACCESS faults once, for the
interrupt that formed it, and every interrupt merged into it ends with that
fault.

Fault log
~~~~~~~~~

The fault log is a ring of 2\ :sup:`LOG_SIZE+8` records of 16 bytes at
``LOG_BASE``, 4 KiB aligned. The block writes a record at ``LOG_BASE`` + 16
``LOG_TAIL`` as one 16-byte beat and moves ``LOG_TAIL`` forward by one,
modulo the ring size, after the write response. Software reads records from
``LOG_HEAD`` and moves ``LOG_HEAD``. The ring is full when ``LOG_TAIL`` + 1
equals ``LOG_HEAD`` modulo the ring size.

.. list-table:: Fault record (128 bits)
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 7:0
     - CODE
     - fault code
   * - 15:8
     - REPEAT
     - number of identical faults merged into this record, up to 255
   * - 31:16
     - RID
     - requester (0 for command faults)
   * - 47:32
     - HANDLE
     - bits 15:0 of the effective handle (0 where there is none), without
       bit 16 of a HANDLE_RANGE handle
   * - 63:48
     -
     - 0
   * - 127:64
     - INFO
     - interrupt faults: MSI address in bits 95:64, MSI data in bits 127:96;
       DESC_ACCESS: the 52-bit address of the word accessed; command faults:
       the index of the command; CONTAINED: 0

For a fault of an interrupt, HANDLE is the effective handle when the range
check was reached, and 0 for INVALID_MSI and COMPAT_BLOCKED. A DESC_ACCESS
record carries the RID and handle of the interrupt that formed the posting.

A fault with the same CODE, RID and HANDLE as the newest record that waits in
the block and has not yet been issued to memory is merged into it by
incrementing REPEAT. A record whose REPEAT is 255 takes no more merges.

A fault is dropped and counted in ``LOG_DROPS`` when ``CTRL.LOG_EN`` is 0,
when the ring is full at the time the record would be written, or when the
block's queue of records is full. A dropped record counts REPEAT + 1, once
for every fault merged into it. Records waiting when ``CTRL.LOG_EN`` is
cleared are dropped and counted. A drop for a full ring or a full queue
also sets ``STATUS.LOG_OVERFLOW`` and ``IRQ_STATUS.OVERFLOW``. A full log
never holds an interrupt, the lookup pipeline or a command. An error
response on a record write drops that record, counts it in ``LOG_DROPS``,
sets ``STATUS.LOG_ERROR`` and leaves ``LOG_TAIL`` unchanged. A written record
sets ``IRQ_STATUS.FAULT``.

Containment
~~~~~~~~~~~

An interrupt that missed in the entry cache, waited on a fetch, and then
faults with NOT_PRESENT, RESERVED, SOURCE or TABLE_READ counts one against its
requester. The block keeps counts in a table of 32 requesters. A requester
without an entry takes a free one. When none is free the requester is not
counted and ``STATUS.CONTAIN_FULL`` is set.

Time is divided into windows of ``CONTAIN_CTRL.WINDOW`` cycles, counted from
reset or from the last write of ``CONTAIN_CTRL``. At the end of each window
every entry that is not contained is freed. A requester whose count reaches
``CONTAIN_CTRL.THRESHOLD`` within one window is contained: its RID is
recorded in ``CONTAIN_STATUS``, ``IRQ_STATUS.CONTAIN`` is set, and the
interrupt that reached the threshold logs its own fault (NOT_PRESENT, for
example) and then one CONTAINED fault with its RID and handle. A THRESHOLD
of 0 stops counting and containing. A WINDOW of 0 means windows never end.

Every interrupt of a contained requester that reaches the pipeline's cycle 1
after the containment took effect (a new interrupt, a re-lookup or a replay
after a fetch) is dropped and counted in ``CONTAIN_DROPS``, without a lookup
and without a fault record. An interrupt of that requester which already
passed cycle 1 completes normally. A release-device command frees the
requester's entry, and its interrupts that reach cycle 1 after the release
has taken effect are served.

Completion bound
----------------

Every accepted interrupt ends within a number of cycles that depends on the
memory latency and on the other interrupts in the block. The bound holds
while ``m_int_ready`` is high in every cycle and ``rst_n`` stays high, and is
stated in the terms below, which a testbench measures over a run.

.. list-table::
   :header-rows: 1

   * - term
     - meaning
   * - *L*
     - the largest number of cycles from the address handshake of an
       ``m_axi`` transaction to its last response (the read beat, the write
       response, or the later of both for an AtomicLoad)
   * - *A*
     - the largest number of cycles that an address or write data presented
       on ``m_axi`` waits for its ready
   * - *N*
     - the interrupts accepted before this one that have not ended in its
       cycle 0
   * - *K*
     - the interrupts accepted after its cycle 0 and before it ends
   * - *C*
     - the commands in progress in its cycle 0 or read from the ring before it
       ends

An interrupt accepted in cycle 0 ends, as counted in `Faults`_, no later than
cycle

    *T* = 7\ *L* + 200\ *R* + 200 + (*N* + *K*)(⌈11\ *L*/24⌉ + 14\ *R* + 32)
    + *C* (2\ *L* + 16\ *R* + 30), with *R* = *A* + 2.

The first three terms cover the interrupt's own work: the lookup, at most one
park and one table read, its replay, and a posting that may wait for an
earlier posting of its word and for an engine before its two atomics. The
term in *N* + *K* bounds what every other interrupt can take from it at the
lookup pipeline, the fetch engines, the posting engines, the memory port and
``m_int``. Each command can make its fetch read again and takes memory-port
and pipeline cycles.

Commands
--------

Command ring
~~~~~~~~~~~~

The command ring holds 2\ :sup:`CMD_SIZE+8` commands of 16 bytes at
``CMD_BASE``, 4 KiB aligned, so the largest ring is 512 KiB. Software writes
commands at ``CMD_TAIL`` and then moves ``CMD_TAIL``. While ``CTRL.CMD_EN``
is 1 and ``CMD_HEAD`` differs from ``CMD_TAIL``, the block reads the command
at ``CMD_BASE`` + 16 ``CMD_HEAD`` and executes it. Commands run one at a time
in ring order, and ``CMD_HEAD`` moves past a command when it completes.

Clearing ``CTRL.CMD_EN`` stops the ring after the command in progress
completes. ``STATUS.CMD_BUSY`` is 1 while a command is read or in progress.
``CMD_HEAD`` can be written only while ``CTRL.CMD_EN`` and
``STATUS.CMD_BUSY`` are both 0.

.. list-table:: Commands (bits of the 128-bit command)
   :header-rows: 1

   * - opcode (bits 3:0)
     - command
     - fields
   * - 1
     - INVALIDATE_ENTRIES
     - bits 12:8 log2 of the count *c* (0 to 16), bits 31:16 handle base,
       which must be a multiple of 2\ :sup:`c`
   * - 2
     - INVALIDATE_ALL
     - none
   * - 3
     - RELEASE_DEVICE
     - bits 31:16 RID
   * - 4
     - COMPLETION_WAIT
     - bit 4 S (store), bit 5 I (interrupt), bits 63:32 store data, bits
       115:64 store address (4-byte aligned)

Every bit not named for the opcode must be 0. An opcode not in the table, a
reserved bit set, a count above 16, a misaligned handle base, or a misaligned
store address with S 1 makes the command illegal. The store address and data
of a completion wait with S 0 are ignored, alignment included.

An illegal command, or an error response on the read of a command, halts the
ring: ``CMD_HEAD`` stays at the command, ``STATUS.CMD_HALTED`` and
``IRQ_STATUS.HALTED`` are set and an ILLEGAL_CMD or CMD_READ fault is logged
with the command's index. Software restarts the ring by clearing
``CTRL.CMD_EN``, which clears ``STATUS.CMD_HALTED``, mending the ring or
``CMD_HEAD``, and setting ``CTRL.CMD_EN`` again.

Invalidation
~~~~~~~~~~~~

INVALIDATE_ENTRIES removes every cached entry whose handle *h* satisfies
*h* >> *c* = base >> *c*, and INVALIDATE_ALL removes every cached entry.
Either completes when it has taken effect in the cache. It also marks every
fetch in progress of a matching handle stale: a stale fetch caches nothing,
and the interrupts waiting on it that have not yet been replayed read the
entry from memory again. An interrupt that has already used the old entry
may still complete with it. Only a later completion wait tells software that
no interrupt uses the old entry any more.

An invalidation and a fetch of the same handle are ordered by the cycle in
which each reaches the cache. A fetch filled before the invalidation is
removed by it. A fetch that fills after it started its read after the
invalidation, and so read the new entry.

RELEASE_DEVICE completes when the requester's containment entry is freed. A
requester that is not in the table is ignored.

Completion wait
~~~~~~~~~~~~~~~

A completion wait completes when every interrupt that used an entry before
the wait reached the cache, and so before every invalidation ahead of it took
effect, has ended, as counted in `Faults`_. A completion wait with no
invalidation ahead of it waits the same way.
Interrupts that had not yet used an entry (waiting on a fetch, or parked) are
not waited for, because they will use the entry found after the
invalidations. The block then writes the store data to the store address if
S is 1, waits for its response, and sets ``IRQ_STATUS.CWAIT`` if I is 1. Only
then does ``CMD_HEAD`` move past it. An error response on the store halts the
ring with a CMD_WRITE fault, with the interrupt not raised.

After a completion wait completes, no message is delivered, and no posting
is formed, from an entry value removed by an invalidation ahead of it, and no
atomic to a descriptor named only by such values is issued or outstanding. The
hypervisor may then free or move that descriptor.

A completion-wait interrupt needs no space in the fault log, so a full log
never delays it.

Own interrupt
-------------

The bits of ``IRQ_STATUS`` are set by events and cleared by software. While
``CTRL.MSG_EN`` is 1, a bit of ``IRQ_STATUS`` that changes from 0 to 1 while
its bit in ``IRQ_ENABLE`` is 1 sends one message on ``m_int``, with
destination ``MSG_DEST``, vector ``MSG_VECTOR[7:0]`` and kind
``MSG_VECTOR[9:8]``. Several such changes before the message is sent send
one message. While ``CTRL.MSG_EN`` is 0, ``irq`` shows the status instead.

Registers
---------

.. list-table:: Register map
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - VERSION
     - RO
     - 0x00010000
     - version
   * - 0x004
     - CTRL
     - RW
     - 0
     - bit 0 CMD_EN, bit 1 LOG_EN, bit 2 COMPAT_PASS, bit 3 MSG_EN
   * - 0x008
     - STATUS
     - RO, W1C
     - 0
     - bit 0 CMD_HALTED (RO), bit 1 LOG_OVERFLOW, bit 2 LOG_ERROR, bit 3
       AXI_UNEXPECTED, bit 4 CONTAIN_FULL (all W1C), bit 5 CMD_BUSY (RO)
   * - 0x00C
     - IRQ_STATUS
     - W1C
     - 0
     - bit 0 FAULT, bit 1 OVERFLOW, bit 2 CWAIT, bit 3 HALTED, bit 4 CONTAIN
   * - 0x010
     - IRQ_ENABLE
     - RW
     - 0
     - one bit per bit of IRQ_STATUS
   * - 0x014
     - MSG_DEST
     - RW
     - 0
     - destination of the own message
   * - 0x018
     - MSG_VECTOR
     - RW
     - 0
     - bits 7:0 vector, bits 9:8 kind of the own message (a write whose
       bits 9:8 are 3 leaves the kind unchanged and still writes the vector,
       so the kind is never 3)
   * - 0x020
     - TABLE_BASE_LO
     - RW
     - 0
     - bits 31:12 of the table address, held until the next write of
       TABLE_BASE_HI and applied with it (a read returns the value written)
   * - 0x024
     - TABLE_BASE_HI
     - RW
     - 0
     - bits 19:0 hold address bits 51:32, and a write also applies the held
       TABLE_BASE_LO
   * - 0x028
     - TABLE_SIZE
     - RW
     - 0
     - bits 3:0, the table holds 2\ :sup:`TABLE_SIZE+1` entries
   * - 0x030
     - CMD_BASE_LO
     - RW
     - 0
     - bits 31:12 of the ring address
   * - 0x034
     - CMD_BASE_HI
     - RW
     - 0
     - bits 19:0 hold address bits 51:32
   * - 0x038
     - CMD_SIZE
     - RW
     - 0
     - bits 2:0, the ring holds 2\ :sup:`CMD_SIZE+8` commands
   * - 0x03C
     - CMD_HEAD
     - RW (see `Command ring`_)
     - 0
     - bits 14:0, index of the next command
   * - 0x040
     - CMD_TAIL
     - RW
     - 0
     - bits 14:0, index after the last command written
   * - 0x050
     - LOG_BASE_LO
     - RW
     - 0
     - bits 31:12 of the log address
   * - 0x054
     - LOG_BASE_HI
     - RW
     - 0
     - bits 19:0 hold address bits 51:32
   * - 0x058
     - LOG_SIZE
     - RW
     - 0
     - bits 2:0, the log holds 2\ :sup:`LOG_SIZE+8` records
   * - 0x05C
     - LOG_HEAD
     - RW
     - 0
     - bits 14:0, index of the next record for software
   * - 0x060
     - LOG_TAIL
     - RW while ``CTRL.LOG_EN`` is 0, else RO
     - 0
     - bits 14:0, index of the next record to write
   * - 0x064
     - LOG_DROPS
     - RO, a write with any ``pstrb`` bit set clears
     - 0
     - faults dropped, saturating at 0xFFFFFFFF
   * - 0x070
     - CONTAIN_CTRL
     - RW
     - 0x00400010
     - bits 7:0 THRESHOLD, bits 31:8 WINDOW in cycles
   * - 0x074
     - CONTAIN_STATUS
     - RO
     - 0
     - bits 15:0 RID last contained, bit 16 valid (set by the first
       containment, cleared only by reset), bits 29:24 number of requesters
       contained now
   * - 0x078
     - CONTAIN_DROPS
     - RO, a write with any ``pstrb`` bit set clears
     - 0
     - interrupts of contained requesters dropped, saturating

Index fields of ring registers are taken modulo the ring size. A read of
``CMD_TAIL`` or ``LOG_HEAD`` returns the value written (0x7FFF after a write
of 0x7FFF to a ring of 256 entries), and a write of ``CMD_HEAD`` or
``LOG_TAIL``, which the block moves, keeps only the bits below the ring
size (0xFF in that case). Bits of the base registers below the 4 KiB alignment, and bits
outside the listed fields, read as 0 and ignore writes. Each entry read,
the first of a fetch and each read again of a fetch that an invalidation
made stale, takes ``TABLE_BASE`` and ``TABLE_SIZE`` when it is issued, so a
change takes effect for every entry read issued after it, and software must
invalidate every entry after changing them. A read whose handle is beyond
the table at that time is not made, and every interrupt waiting on it, or
joining it before it ends, faults with HANDLE_RANGE. A move of the table
writes TABLE_BASE_LO and then TABLE_BASE_HI. When it also changes
TABLE_SIZE, software writes TABLE_SIZE with the smaller of the old and new
sizes before the base and with the new size after it, so that no read
falls beyond the table whose base it takes.

Reset
-----

The block has one clock domain and one reset. While ``rst_n`` is low,
``s_msi_ready``, ``m_int_valid``, ``m_axi_awvalid``, ``m_axi_wvalid``,
``m_axi_arvalid``, ``m_axi_bready``, ``m_axi_rready``, ``s_apb_pready`` and
``irq`` are low, so no port transfers. Reset empties every slot, cache entry,
fetch, posting, queue and containment entry, ends every command, and sets
every register to its reset value. Interrupts accepted before reset are lost
without a message, a posting or a record.

The memory interconnect is reset together with the block, so no AXI response
arrives for a transaction issued before reset. The block may accept an MSI,
an APB access or a response in the first cycle after ``rst_n`` returns high.

Outcomes where operations meet
------------------------------

.. list-table::
   :header-rows: 1

   * - operations
     - outcome
   * - two MSIs, any requesters and handles
     - order of completion is free
   * - two postings of one descriptor word
     - merged if the second arrives before the first issues its AtomicStore
       and both are of one epoch, otherwise serialized as in
       `Merging and order of postings`_
   * - postings of different words of one descriptor
     - independent, in either order
   * - posting and software's atomic on one word
     - ordered by memory; the rules of `Software obligations`_ apply
   * - invalidation and a fetch of the same handle in flight
     - the fetch is stale and its waiting interrupts read again
   * - invalidation and a replay of the same handle
     - a replay that reached the cache before the invalidation uses the
       fetched value, and a later one reads again
   * - fill and a later invalidation, with replays still to come
     - the invalidation removes the filled entry and the remaining replays
       read again
   * - completion wait and postings in flight
     - the wait completes after the last response of every posting formed
       before the invalidations ahead of it
   * - completion wait and interrupts waiting on fetches
     - not waited for
   * - containment and interrupts of the requester waiting on fetches
     - dropped and counted when they are replayed
   * - release-device and interrupts of the requester
     - served from the cycle-1 entry after the release
   * - two faults with equal code, RID and handle
     - merged into one record while the first is not yet written
   * - faults of the pipeline, of postings, of containment and of commands
     - a fault of the pipeline enters the queue of records in the cycle it
       arises; each other source holds one fault and enters it in a cycle
       with no fault of a source before it in the order pipeline, posting,
       containment, command; a fault that finds the held fault of its own
       source still waiting is dropped as if the queue were full
   * - notification, remapped message and own message
     - round robin on ``m_int``, order free
   * - reset and outstanding AXI transactions
     - no response arrives after reset
   * - APB write of a register and an operation that reads it
     - the operation sees the old or the new value, whichever the cycle gives
