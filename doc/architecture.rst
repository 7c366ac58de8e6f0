Sikasso-IOMMU architecture
==========================

Sikasso-IOMMU is built as seven units below the top level ``sk_iommu``, on
one clock and one synchronous reset. One lookup pipeline, shared by the
request unit, the context unit and the TLB unit, takes one request, replay
or TLB maintenance operation a cycle and never stalls. Everything that cannot
finish in the pipeline waits in one of 64 request slots, for a device-entry
fetch or for one of eight table walkers, and comes back through the pipeline
or straight to the response queue. All memory traffic goes through one AXI4
port, shared by credit. The behaviour seen at the ports is specified in the
interface specification (``doc/interface.rst``), and this document describes
how the units produce it.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - work
     - state
   * - ``sk_req``
     - Entry arbiter, request slots, stream order, request checks, response
       and release ports, ATS answers, invalidation epochs and fences,
       walker reservation.
     - Slot table, stream links, per-tag release state, epoch counters,
       walker owners.
   * - ``sk_ctx``
     - Device-entry cache (64), PASID-context cache (128), context fetch
       engine with four buffers, entry checks.
     - Tags and hot fields in flops, cold fields in RAM.
   * - ``sk_tlb``
     - Micro-TLB (32), IOTLB (2,048), lookup, fill, range invalidation.
     - Micro-TLB in flops, IOTLB tags and data in eight RAMs, IOTLB valid
       bits in flops.
   * - ``sk_ptw``
     - Eight walkers on one step engine, walker starts and joins, nested
       walks, walk cache (256), fault classification, fault containment.
     - Walker registers, walk-cache RAM, fault counts, containment bits.
   * - ``sk_cmd``
     - Command fetch, decode and in-order execution, fences, eight ATS
       invalidation trackers, completion wait.
     - Command buffer, execution state, trackers.
   * - ``sk_evt``
     - Event capture and merge, event queue (8), ring writes, overflow,
       interrupt causes and MSI.
     - Event queue, ring pointers, interrupt state.
   * - ``sk_csr``
     - APB4 registers and the AXI4 arbiter with per-source credits.
     - Registers, credits, beats left per read ID, writes outstanding per
       write ID, skid buffers.

Shared widths, entry layouts, opcodes, event codes and register offsets are
defined once in ``rtl/sk_defs.vh``. Units talk through the valid/ready and
pulse channels listed under `Channels`_.

Lookup pipeline
---------------

The entry arbiter in ``sk_req`` chooses one operation for each cycle, in
this priority: TLB maintenance (an IOTLB fill or an invalidation scan step),
a replay of a waiting slot, a new request. While a replay or request waits,
a scan step is granted at most every second cycle, so that an invalidation
of the whole array cannot starve requests. ``s_req_ready`` is registered and
is high only when a slot is free and the arbiter can give the request an
entry cycle, so a request that is accepted never waits.

Maintenance enters the same pipeline as lookups and takes effect at a fixed
stage, so a lookup sees exactly the fills and invalidation steps that entered
before it. Cycle 0 is the request handshake.

.. list-table::
   :header-rows: 1

   * - cycle
     - ``sk_req``
     - ``sk_ctx``
     - ``sk_tlb``
   * - 1
     - slot written, search for the stream's youngest slot and link
     - device-cache tag compare
     - micro-TLB address and PASID compare
   * - 2
     -
     - hot fields (domain, mode, R, W, ATS, PT_SIZE)
     - micro-TLB domain and kind compare, IOTLB set index to the RAMs
   * - 3
     - request checks, response or park of micro-TLB hits and of results
       decided from the device entry
     - cold fields (roots, depth) from RAM or fetch buffer
     - micro-TLB data select, IOTLB RAM read
   * - 4
     - first response cycle of micro-TLB hits
     -
     - IOTLB tag compare over four ways of both granules
   * - 5
     - response or park of IOTLB hits, context fetch or walk requests for
       misses
     -
     - IOTLB data select, micro-TLB fill from an IOTLB hit

The micro-TLB compare is split so that its address part runs in cycle 1 beside
the device-cache lookup, and only the domain and tag-kind compare waits for
the device entry. A lookup whose hit entry is written or cleared while the
lookup is in cycle 1 or 2 loses the hit and goes on to the IOTLB, because its
data select in cycle 3 would read the new contents under the old tag. The
IOTLB set index is the low eight bits of the virtual page number XORed with
the low eight bits of the domain in reverse order, sent to the RAMs in cycle 2
once the domain is known. Guests that use the same I/O virtual addresses then
fall in different sets, and because small domain numbers land in the high set
bits, the neighbouring pages of one guest do not collide with those of the
next domain. With the plain low bits, 64 domains of eight pages each at one
address would share 64 sets and miss on nearly every request. Scan steps use
the same hash. The access check combines the entry's R and W with the device
entry's R and W and the request's direction. Device permission never enters a
TLB entry, so requesters of one domain with different permissions share
entries safely.

Slots and ordering
------------------

A slot is taken at the request handshake and freed at the response
handshake. When it is written, the slot records its predecessor, the
youngest slot of the same RID and stream, found by a search over all 64
slots. A result may enter the response queue at once only if its
predecessor has already entered it. Otherwise it is parked in the slot, and
a selector moves parked results whose predecessor has left, one per cycle,
oldest first. Hits therefore pass misses of other streams, and misses of
different streams finish in any order. A full response queue parks results
and never stalls the pipeline. The response fields are formed as the result
leaves, with the page offset taken from the request address, and aborts and
no-access answers carry address 0 and size 12.

Releases are tracked per tag, not per slot, so a late release never holds a
slot. With 10-bit tags and 64 requesters the tag space covers a release
delay of about 1,000 cycles at the target rate.

The request checks are one function (``sk_req_check``) of the request and
the device entry. They run in cycle 3 on a device-cache hit, and on every
replay that carries a fetched entry, before any PASID or table read.

Context fetch
-------------

A device-cache miss parks the request and asks the context fetch engine in
``sk_ctx`` for the entry, one two-beat read at ``DT_BASE`` + 32 × RID. A
fetch for a RID already being fetched merges into the same buffer. There are
four buffers, one AXI ID each. The RID is checked against ``DT_SIZE`` and
the read address formed when the buffer is taken, from the ``DT_BASE`` and
``DT_SIZE`` that ``sk_ctx`` sees in that cycle, which come from the same
register stage. A RID out of range completes the buffer at once with
RID_RANGE and presents no read. A PASID-table read is one beat at
PT_PTR × 4096 + 16 × PASID, formed the same way, so the read issue only
selects a stored address and beat count. The engine checks the entry and
fills the device cache, and each waiting slot replays through the pipeline carrying
the buffer number, so the replay cannot miss the device cache again and a
TLB hit still answers it. When no buffer is free the slot waits for one and
replays as a plain lookup. A buffer is freed when no slot waits on it or
will replay from it.

The device cache replaces entries in rotation, so a round robin over 65
requesters misses about once per round rather than on every request, as LRU
would. Hot fields sit in flops for the cycle-2 select, and the roots and
depth sit in a RAM read in cycle 3.

Walkers ask the same engine for PASID-table entries on a PASID-context miss.
A PASID context holds the stage-1 root and depth and, once a walk has
translated it, the root's system physical page, which saves the stage-2 walk
of the root on later walks. PASID contexts are tagged with RID, domain and
PASID.

Walks
-----

A lookup in a translating mode that misses both TLBs sends a walk request to
``sk_ptw`` in cycle 5, and gets one of five answers a cycle later:

.. list-table::
   :header-rows: 1

   * - answer
     - meaning
   * - START
     - The replay's reserved walker, or a free walker that the request may
       take (see below), starts on the request.
   * - JOIN
     - A walker that is open, not stale and working on the same domain,
       PASID and 4 KiB page takes the slot.
   * - RESULT
     - A walker that has closed and still keeps its key answers at once.
   * - WAIT
     - No walker can be given, and the slot waits from the next cycle.
   * - CONTAINED
     - The RID is contained, and the slot faults without a walk.

Reservations are made in ``sk_req_walker``, part of ``sk_req``. In a cycle in
which ``sk_ptw`` has a free walker, an eligible slot waits and no walker was
reserved or started for a new miss in the cycle before, ``sk_ptw`` reserves
its lowest free walker (``wf_valid``) and the oldest eligible waiting slot
takes it in the same cycle. That slot replays through the pipeline with the
reservation, and the replay re-reads the device entry, so an invalidation that
completed while the slot waited is seen.

``sk_req_walker`` keeps the owner RID of each walker, and one bit per slot and
walker that is set when the walker's owner is the slot's RID. A walker's bits
are written for every slot when it gets an owner, and a slot's bits for every
walker when the slot is taken, compared with the owners as they are after
the reservation and start of that cycle. Which walkers share an owner is
kept in registers beside the owners. A reservation and a start can reach
the owners in the same cycle, on different walkers, and both are put in.
The pairs they change are taken from compares of the registered reservation
and start RIDs with the other owners and with each other, so no compare
waits on a selected owner. ``sk_ptw`` sends which walkers it holds
(``walker_held``). From these, the walkers of each owner are counted over
the eight walkers, with the reservation and start of the cycle put in, and
the capped marks of the next cycle are registered, one per slot. At most two
RIDs can hold four of eight walkers, and two such RIDs hold every walker
between them, so a slot's bit for walker 0 tells them apart. The waiting
slots that are not capped are eligible. When every waiting slot is capped,
they are all eligible if they are of one RID and none if they are of two.
The eligible slots then go to a 64-way oldest-first select, the same as the
parking select, so the cycle of the choice holds only registered marks.

The marks are registered at the end of each cycle from three inputs: the
owner registers with the reservation and the start of the cycle before put
in, the match bits formed the same way, and ``walker_held`` of the cycle.
The owner of a reservation is the RID of the chosen slot, and the owner of a
start comes with its answer, so both are registered at the end of their cycle
and reach the owner registers a cycle later. The marks formed in the next
cycle already count them. For a reservation in cycle R, ``walker_held`` shows
the walker from R+1, its owner is put in during R+1, and the marks used in
R+2 count it. A start answered in cycle 6 is counted the same way by the
marks used in cycle 8. Only the marks used in the cycle right after a
reservation or a start (R+1, or cycle 7) leave that walker out. ``sk_ptw``
makes no reservation in that cycle, and ``sk_req`` allows no start in it
after a reservation, nor for the RID of the start, so these marks are never
used where they are behind.

``walker_held`` is high for a walker in every state but free: reserved,
fetching its PASID context, stepping, reading, done, and holding its result
until its IOTLB fill has passed or is dropped. A walker is therefore counted
from the cycle after its reservation or start through its first free cycle,
as the interface specification defines it. Along with the capped marks, a
second set of marks registered in the same way is set for the walkers of
every RID that holds three or more. ``wr_start_ok`` uses the capped marks of
the miss's RID and ``wr_start_ok_extra`` uses these, so that the walker
being started in the answer cycle is counted as one more.

A new miss may start a free walker only when ``sk_req`` allows it
(``wr_start_ok``) and no slot is answered WAIT or sent back to waiting by a
delivery in the same cycle, because such a slot waits only from the next
cycle. ``sk_req`` allows a start when no reservation was made and no start of
the miss's RID was answered in the cycle before, no eligible slot waits, and
the miss's RID holds fewer than four walkers or no slot waits. A walker
started in the answer cycle counts in ``sk_req`` only from the next cycle, so
a miss of the same RID in that cycle uses ``wr_start_ok_extra``, which counts
one walker more. A reservation and a start are never decided in the same
cycle, because a reservation needs an eligible waiting slot and a start needs
none.

A walker closes to joins one cycle before it delivers, so a join cannot land
after the delivery list was taken. Its result is known from the closing cycle
on, and from then until its IOTLB fill has passed cycle 4 a miss for the same
page takes the result (RESULT) instead of starting a second walk. The walker
keeps its key and result at least to the end of the cycle in which its fill is
in cycle 4, because a lookup that entered one cycle ahead of the fill read the
IOTLB before the fill wrote it and makes its walk request in that cycle. A
stale walker gives no result. It frees after delivery, as does a walker whose
walk ended in a fault.

The eight walker contexts share one step engine that performs one step a
cycle, a walk-cache probe, a read issue or an entry decode. Each walker has
at most one read outstanding, on its own AXI ID. The walk cache holds 256
entries tagged by stage, level, domain and, for stage 1, PASID. A stage-1
entry holds the system physical page of the next table, already translated
through stage 2, so a hit skips the nested translation as well. A walk probes
the deepest cached level first.

The walk checks each entry in the order the interface specification gives.
Because levels fall strictly within each stage, a walk makes at most 6
stage-1 reads, 6 stage-2 reads for each of 6 stage-1 tables, and 6 for the
final address, 48 in all. An AXI error on a table read ends the walk for
every joined slot with a page-table hardware error. A walk never tests the
request's direction. It returns the combined permissions, fills the caches,
and each joined slot runs its own access check.

A walker that is not stale fills the walk cache and the PASID context as it
goes, and sends one TLB fill when it ends in a translation. The fill carries
the true page size, and ``sk_tlb`` writes the micro-TLB with it and the
IOTLB with the 4 KiB entry or the 2 MiB entry that covers the request.

Fault containment
~~~~~~~~~~~~~~~~~

``sk_ptw`` counts consecutive faulted walks per RID in a table of 64 counters
(8 bits each), replaced by age. When a count reaches ``CONTAIN_THRESH`` while
the RID owns eight or more slots waiting on walks, the RID's bit is set in
the containment array, 65,536 bits held as two banks of 256 × 128 bits. The
bit is read with each walk request, so it survives device-cache and counter
replacement. Further misses of the RID are answered CONTAINED in cycle 6,
and each walk that the RID started ends at its next read return. Slots of
other RIDs joined to such a walk are sent back to wait for a walker. The bit
is cleared by invalidate-device-entry of the RID. After reset a sweep of 256
cycles clears the whole array in the background, and no RID counts as
contained while it runs.

Cutting the walks short matters because a contained RID's later aborts answer
in stream order behind its older misses.

Caches and invalidation
-----------------------

The micro-TLB holds 32 entries in flops, each with its own power-of-two page
size, and replaces them in rotation. The IOTLB is two arrays, one of 4 KiB
pages and one of 2 MiB pages, each of 256 sets of four ways, and each way is
a 256 × 128 single-port RAM, so one lookup reads both granules in the same
cycle and a fill writes one way without a mask. The IOTLB valid bits are
flops, so a scan step reads the tags of one set and clears valid bits
without writing the RAM. A 1 GiB or 512 GiB page is stored as the 2 MiB
splinter that covers the request. A splinter is a 2 MiB page for lookup and
invalidation, and a micro-TLB fill from an IOTLB hit caps the size at 2 MiB,
so an invalidation that misses one splinter cannot bring the whole large page
back. Only the walker's own fill carries the true size into the micro-TLB.

TLB tags hold domain, PASID (0 for requests without one), virtual page, size
and the kind (s1, s2) given by the mode. Invalidations are exact where that
is cheap and conservative elsewhere:

- Invalidate pages for stage 1 clears entries of the domain with s1 = 1 that
  overlap the range, for one PASID or all, and the stage-1 walk-cache
  entries of the domain.
- Invalidate pages for stage 2 clears stage-2-only entries that overlap the
  range and every nested entry of the domain, because a nested entry does not
  keep its guest physical address. It also clears every PASID context and
  every walk-cache entry of the domain, because those hold stage-1 roots and
  next-table addresses translated through stage 2.
- Invalidate device entry clears the device entry, every PASID context of
  the RID and its containment bit.

Walk-cache entries of other domains are never cleared, so one guest's
invalidations cost the other guests no table reads.

The micro-TLB clears every matching entry in one cycle. The IOTLB is scanned
set by set, only the sets that the range can touch for the domain, or every
set when the range is larger than the array.

The walk cache keeps the domain and stage of each entry in flops beside its
valid bit, 17 bits for each of the 256 entries, written with the entry. In
the cycle in which a window of invalidate pages opens, ``sk_ptw`` registers
the command's domain and stage. In each of the next four cycles it compares
one group of 64 entries with them and clears the valid bits that match, and
it reports done in the cycle after the fourth group. The groups keep the
logic of a cycle to 64 comparators behind a four-way select. The clear uses
neither the walk-cache RAM nor a step of the engine, so walks go on at one
step a cycle while it runs. A walker that probes during the window is stale,
so a hit on an entry not yet cleared reaches only requests that were in
flight during the invalidation. Walk-cache fills are not written while the
window is open, and a fill that waits for a free RAM cycle when the window
opens is dropped, because it could land in a group that has already been
compared.

Stale marks
~~~~~~~~~~~

An invalidation window opens when ``sk_cmd`` starts applying an invalidation
(``inv_valid`` rises) and closes when every unit has reported done, which for
``sk_tlb`` is when its last scan step has left the pipeline and for
``sk_ptw`` when its walk-cache clear has finished. A fill carrier
that is active in any cycle of the window becomes stale. The carriers are:

- each walker, including one that has delivered and still waits for its
  IOTLB fill to pass the read stage
- each context fetch buffer
- each lookup in the pipeline, which could fill the micro-TLB from an IOTLB
  hit or start a walker
- each replay that carries fields from a stale fetch buffer

A stale lookup passes its mark on, through ``wr_stale``, to the walker it
starts. A stale carrier still delivers its result to its own slots, because
those requests were in flight during the invalidation, but fills no cache and
accepts no joins. A slot that waits for a walker holds no walker to mark, so
it replays through the pipeline when a walker is reserved for it and
re-reads its device entry then, and a lookup during a window carries the
mark to the walker it starts.

Epochs and fences
-----------------

``sk_req`` keeps a 2-bit invalidation epoch and two counters for each epoch,
translations in flight and successful DMA responses not yet released. A slot
records the current epoch at its handshake. At its response handshake the
slot's own epoch, not the current one, moves from the first counter to the
second in the same cycle if the response was a successful untranslated or
translated read or write, and the tag keeps that epoch until its release.

A fence advances the epoch and completes when every older epoch has drained.
A translation fence waits for the in-flight counters only, and a DMA fence
waits for the unreleased counters as well. The epoch never advances into an
epoch whose counters are not zero, so the next fence waits until that epoch
has drained.

``sk_cmd`` uses a translation fence before each ATS invalidation, so that
every ATS answer given with an old translation is at the port before the
invalidation is presented. A completion wait first waits for every
outstanding ATS invalidation to complete or time out, so that translated
requests the device sent before completing are counted in older epochs, and
then runs a DMA fence, its store and its status update.

Commands
--------

``sk_cmd`` fetches from the ring between head and tail in bursts of up to
four entries into a four-entry buffer, and executes one command at a time.
The head moves when a command completes, and a halt leaves it at the failing
command. An invalidation drives the invalidation bus until ``sk_ctx``,
``sk_tlb`` and ``sk_ptw`` have each reported done, which gives the ordering
interlocks of the reference talk *IO Memory Management Hardware Goes
Mainstream* (section "Software Interface, Commands").

The eight ATS trackers each hold one invalidation from its hand-over until
its completion, or after a timeout until its event has been passed on. A
tracker loads its timer at the ``m_atsi`` handshake and times out in the
cycle its timer is found at zero, together with any other tracker due then,
so a timeout is never late, even when a change of ``ATS_TIMEOUT`` makes
several trackers due at once. Due trackers hold different ITags, and each
one writes the quarantine entry of its own ITag. Timed-out trackers pass
their events on one a cycle, lowest tracker first, after any ring halt
event. A timed-out tracker matches no completion, so a completion that
arrives while its event waits only ends the quarantine and is dropped. Only
the ITag of a timed-out invalidation stays taken. It is quarantined in a
32-entry table indexed by ITag.

.. list-table:: Quarantine state per ITag
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - quarantined
     - 1
     - Set at the timeout, reset to 0.
   * - RID
     - 16
     - RID of the timed-out invalidation, compared with a completion of the
       ITag.
   * - ticks
     - 6
     - Ticks of the shared timer still to come, 33 at the timeout, or
       4\ *T* + 1 for an effective timeout *T* below 8, where *T* is
       ``ATS_TIMEOUT``, or 1 when it is 0.

One timer, shared by all ITags, ticks once every eighth of the effective
timeout period, rounded up, and so every cycle for a timeout below 9. When
``ATS_TIMEOUT`` is lowered, the running tick is cut short two cycles later,
so that a quarantine that starts after the change is not held by a tick of
the old length. A quarantine ends at its last tick, or at a completion with
its RID and ITag, which is then dropped. Because the first tick can come in
the cycle after the timeout, the extra tick makes the quarantine longer than
four periods, and it ends at most an eighth of a period and 29 cycles later.
A completion is compared with the eight trackers and with the one table entry
of its ITag, so no search is needed. ITags are allocated round robin,
skipping those that a tracker holds or that are quarantined, and a new
invalidation waits while every ITag is taken. After reset the first
invalidation loads the shared timer with the whole effective period instead
of an eighth, and it is accepted only after that count has run out, more than
``ATS_TIMEOUT`` cycles after it reached the trackers and so after its command
started. Nothing is quarantined at that time, so the long first tick delays
no quarantine.

Events and interrupts
---------------------

``sk_req`` (source 0) and ``sk_cmd`` (source 1) post events as pulses, at
most one a cycle each, and never wait. ``sk_evt`` registers both, merges an
event into the youngest queued record that has not yet been issued when the
key matches, and pushes it otherwise, source 0 first. An event that finds
the queue of eight full or the ring full is dropped and counted. Records are
issued in order, up to two writes in flight, and the tail moves on each OKAY
response. After an error response nothing more is issued, and once the writes
in flight have returned the issue pointer rewinds to the oldest record not
acknowledged, which is written again when software clears the error.

Interrupt causes set ``IRQ_STATUS`` bits. With MSI on, each cause that rises
while enabled marks an MSI as pending, and the pending MSIs go out one at a
time. The ring-halted MSI waits until the records queued before the halt
have been written, so software finds the illegal-command record when the
interrupt arrives.

Memory port
-----------

``sk_csr`` arbitrates reads among ``sk_ptw``, ``sk_ctx`` and ``sk_cmd`` and
writes among ``sk_cmd`` and ``sk_evt``, round robin among sources that hold a
credit. Credits cap the outstanding transactions of each source:

.. list-table::
   :header-rows: 1

   * - source
     - AXI IDs
     - credits
   * - walkers
     - 0 to 7
     - 8 reads
   * - context fetch
     - 8 to 11
     - 4 reads
   * - command fetch
     - 12
     - 1 read
   * - completion-wait store
     - 13
     - 1 write
   * - event and MSI writes
     - 14, 15
     - 2 writes

A fault storm in the walkers therefore cannot delay a context fetch, a
command fetch or an event write by more than one arbitration round. Read data
and write responses are registered and broadcast by ID, and each source takes
the beats of its own IDs without back-pressure, so ``rready`` and ``bready``
are always high. Write data is offered only after its address has been
accepted. Address and data channels pass through skid buffers so that every
AXI output is a flop.

``sk_csr`` also tracks each AXI ID from the address handshake on ``m_axi``.
A read ID holds the beats left of its one burst, and a write ID counts its
writes outstanding, as wide as its source's credits need. A read beat on an
ID with no read outstanding, or a write response on an ID with no write
outstanding, is unexpected. Each ID serves one direction, so a response in
the other direction is always unexpected. Such a beat or response is taken,
since ``rready`` and ``bready`` stay high, but it is not broadcast and
returns no credit. No source sees it and no credit count can underflow.

A read beat whose ``rlast`` disagrees with the beats left is broadcast as the
last beat of its read with SLVERR, or with DECERR when it carries DECERR.
The source ends the read as an error and its credit returns, even when the
memory leaves ``rlast`` low. ``sk_cmd`` counts command beats itself, so it
holds its next read request until the last beat of the one before and then
releases whatever buffer space a short burst left reserved. The port's single
command-fetch credit already serializes these reads, so this costs no
throughput.

Unexpected responses and misplaced ``rlast`` set ``STATUS.AXI_UNEXPECTED``
through a registered pulse. The check selects the state of the incoming ID
ahead of the response registers, so the broadcast keeps its one-cycle delay.

Flow control and errors
-----------------------

The pipeline never stalls. Results that cannot leave park in their slots,
misses wait in their slots for a fetch buffer or a walker, and maintenance
waits in ``sk_tlb`` for an entry grant. Event sources never wait on
``sk_evt``, and a full queue or ring drops events with a count.

.. list-table::
   :header-rows: 1

   * - condition
     - response
     - event
     - other effect
   * - device entry not valid or illegal, PASID entry illegal
     - abort
     - invalid device entry
     - none
   * - device-table or PASID-table read error
     - abort
     - device-table hardware error
     - none
   * - page fault in either stage, blocked, access check, containment
     - abort, or the no-access ATS answer
     - I/O page fault
     - fault count of the RID for walk faults
   * - table read error
     - abort for every joined slot
     - page-table hardware error
     - none
   * - failed request check
     - abort
     - invalid device request
     - none
   * - illegal command, fetch or store error
     - none
     - illegal command, command hardware error
     - ring halted
   * - ATS invalidation timeout
     - none
     - IOTLB invalidate timeout
     - counted complete, ITag quarantined
   * - event queue or ring full
     - none
     - dropped
     - overflow bit, drop count

No error stalls the pipeline, holds a walker past its last read, or blocks
another requester.

RAMs
----

.. list-table::
   :header-rows: 1

   * - array
     - size
     - RAM
   * - IOTLB ways
     - 8 × 256 × 128
     - single port, one per way
   * - walk cache
     - 256 × up to 128
     - single port
   * - device-entry cold fields
     - 64 × up to 128
     - single port
   * - PASID-context cache
     - 128 × up to 128
     - single port
   * - containment bits
     - 2 × 256 × 128
     - single port

Every RAM sits behind one wrapper per port type with a simulation model, and
arrays above 4,096 bits map to the platform's macros in synthesis.

Budgets
-------

All-hit traffic needs one entry cycle, one IOTLB read and one response a
cycle, and at a hit latency of 6 cycles holds about 6 of the 64 slots, so the
0.95 responses per cycle target is limited only by maintenance cycles.

A fault found from cached state costs one pipeline cycle. A fault found by a
walk costs 1 to 48 reads, up to 14,400 cycles at 300 cycles a read. A
faulting requester with one turn in 65 holds a few slots while its walks keep
up. When they do not, it reaches eight waiting walks, is contained, and
within one read time holds only the slots of requests still in the pipeline.
The containment bit outlives device-cache replacement, so the stall before
containment happens once per RID and not once per eviction. In steady state
the other 64 requesters keep over 98% of the entry cycles.

Channels
--------

Every channel below is wired in ``sk_iommu`` by name. Widths are those of
``rtl/sk_defs.vh``. A channel with ``valid`` and ``ready`` transfers when both
are high at a rising edge. A channel without ``ready`` is a pulse that the
receiver must take in the cycle it is presented. A signal named ``c2_*``,
``t3_*`` and so on is valid during that cycle of the lookup pipeline, counted
from the request handshake in cycle 0, and is a function of the sender's
registers of that stage (and RAM outputs where stated).

Lookup pipeline channels
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signals
     - from, to
     - cycle
     - meaning
   * - ``p1_op``, ``p1_slot``, ``p1_cbuf_valid``, ``p1_cbuf``, ``p1_rid``,
       ``p1_pasid_valid``, ``p1_pasid``, ``p1_addr``, ``p1_write``, ``p1_kind``
     - ``sk_req`` to ``sk_ctx``, ``sk_tlb``
     - 1
     - Registered outputs of the entry arbiter. ``p1_op`` is NONE, LOOKUP,
       FILL or SCAN. A LOOKUP is a new request or a replay of a slot. A replay
       that carries a fetched device entry has ``p1_cbuf_valid`` set and names
       the context buffer that holds the entry. FILL and SCAN carry no fields
       on this bus, and ``sk_tlb`` takes them from its own maintenance
       register.
   * - ``mnt_valid``, ``mnt_scan``
     - ``sk_tlb`` to ``sk_req``
     - any
     - ``sk_tlb`` holds one maintenance operation. ``mnt_valid`` asks for an
       entry cycle, ``mnt_scan`` says it is a scan step. The grant is
       ``p1_op`` equal to FILL or SCAN in a later cycle, and ``sk_tlb`` drops
       ``mnt_valid`` or presents its next operation in the cycle after the
       grant. Maintenance has priority over replays and new requests, except
       that a scan step is granted at most every second cycle while a request
       or replay waits.
   * - ``c2_hit``, ``c2_stale``, ``c2_status``, ``c2_reason``, ``c2_domain``,
       ``c2_mode``, ``c2_r``, ``c2_w``, ``c2_ats``, ``c2_pt_size``
     - ``sk_ctx`` to ``sk_req``, ``sk_tlb``
     - 2
     - Device entry of the LOOKUP in cycle 2. ``c2_hit`` is set on a
       device-cache hit and on every replay with ``p1_cbuf_valid``.
       ``c2_status`` is OK, INVALID_DTE (with ``c2_reason``) or DT_HW_ERROR.
       The last two come only from a fetch buffer. ``c2_stale`` is set when
       the fields come from a fetch that overlapped an invalidation window.
   * - ``c3_s2_root``, ``c3_s2_depth``, ``c3_pt_ptr``
     - ``sk_ctx`` to ``sk_req``
     - 3
     - Cold fields of the same entry, from RAM or the fetch buffer.
   * - ``t3_hit``, ``t3_ppn``, ``t3_size``, ``t3_r``, ``t3_w``
     - ``sk_tlb`` to ``sk_req``
     - 3
     - Micro-TLB hit with the output page number, page size as log2 of bytes
       and the entry's permissions. Device permission is not applied.
   * - ``t5_hit``, ``t5_ppn``, ``t5_size``, ``t5_r``, ``t5_w``
     - ``sk_tlb`` to ``sk_req``
     - 5
     - IOTLB hit. The size is at most 2 MiB, because larger pages are stored
       as splinters.

``sk_tlb`` derives the tag kind of a lookup from ``c2_mode``. A request
without a PASID uses PASID 0 in every tag. Pass-through, blocked and
translated requests never hit and never fill. ``sk_tlb`` fills the micro-TLB
in cycle 5 from an IOTLB hit of a LOOKUP that is not stale, with the size
capped at 2 MiB.

Context fetch channels
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signals
     - from, to
     - meaning
   * - ``cm_valid``, ``cm_slot``, ``cm_rid``
     - ``sk_req`` to ``sk_ctx``
     - Pulse in cycle 5 for a LOOKUP whose device entry missed.
   * - ``cm_ack_valid``, ``cm_ack_slot``, ``cm_ack_accept``, ``cm_ack_buf``,
       ``cm_ack_done``
     - ``sk_ctx`` to ``sk_req``
     - Pulse one cycle after ``cm_valid``. With ``cm_ack_accept`` the slot
       waits on buffer ``cm_ack_buf``, merged with any device-entry fetch of
       the same RID that is not stale and has not completed with an error.
       PASID-entry fetches take no such merge.
       With ``cm_ack_done`` as well, that fetch has already completed and the
       slot may replay at once. Without ``cm_ack_accept`` no buffer was free,
       and the slot waits until ``cbuf_avail`` and then replays as a plain
       lookup.
   * - ``cd_valid``, ``cd_buf``
     - ``sk_ctx`` to ``sk_req``
     - Pulse when buffer ``cd_buf`` holds its checked entry or error. Every
       slot waiting on it becomes ready to replay with ``p1_cbuf_valid``.
   * - ``crel_valid``, ``crel_buf``
     - ``sk_req`` to ``sk_ctx``
     - Pulse when no slot waits on or will replay from the buffer. The buffer
       accepts no merge after ``cd_valid`` unless it is still held, and is
       free the cycle after ``crel_valid``.
   * - ``cbuf_avail``
     - ``sk_ctx`` to ``sk_req``
     - At least one fetch buffer is free.

Walk channels
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signals
     - from, to
     - meaning
   * - ``wr_valid``, ``wr_slot``, ``wr_rid``, ``wr_domain``, ``wr_mode``,
       ``wr_pasid``, ``wr_vpn``, ``wr_s2_root``, ``wr_s2_depth``,
       ``wr_pt_ptr``, ``wr_stale``, ``wr_rsv_valid``, ``wr_rsv_walker``
     - ``sk_req`` to ``sk_ptw``
     - Pulse in cycle 5 for a LOOKUP that missed both TLBs in a translating
       mode. ``wr_pasid`` is 0 for a request without a PASID. ``wr_stale``
       marks a lookup that overlapped an invalidation window or used stale
       context fields, and a walker started for it is stale. With
       ``wr_rsv_valid`` the slot is the replay that holds the reservation of
       ``wr_rsv_walker``.
   * - ``wr_start_ok``, ``wr_start_ok_extra``
     - ``sk_req`` to ``sk_ptw``
     - With ``wr_valid``. No reservation was made and no start of the
       request's RID was answered in the cycle before, no eligible slot
       waits, and the request's RID holds fewer than four walkers, or fewer
       than three for ``wr_start_ok_extra``, or no slot waits. A request without a
       reservation may start a free walker only with this signal, and with
       ``wr_start_ok_extra`` when a START for its RID is being answered.
   * - ``wr_rsv_release``, ``wr_rsv_walker``
     - ``sk_req`` to ``sk_ptw``
     - Pulse in cycle 5 when a replay that holds a reservation makes no walk
       request. This covers a TLB hit, a device-entry miss, and every abort
       in cycle 3 or 5 (translation off, a failed request check, a
       device-entry fault). The walker is free from cycle 6. A replay that
       makes its walk request and is not answered START has its walker freed
       by ``sk_ptw`` in the answer cycle (JOIN, RESULT or CONTAINED), and the
       walker is free from cycle 7.
   * - ``wa_valid``, ``wa_slot``, ``wa_kind``, ``wa_walker``, ``wa_status``,
       ``wa_reason``, ``wa_ppn``, ``wa_size``, ``wa_r``, ``wa_w``
     - ``sk_ptw`` to ``sk_req``
     - Pulse one cycle after ``wr_valid`` with the answer of `Walks`_.
       START or JOIN, the slot waits on ``wa_walker``. WAIT, the slot waits
       for ``wf_valid``. RESULT carries the result fields. CONTAINED aborts
       the slot as an I/O page fault with the containment reason.
   * - ``ww_any``
     - ``sk_req`` to ``sk_ptw``
     - At least one eligible slot waits for a walker.
   * - ``walker_held``
     - ``sk_ptw`` to ``sk_req``
     - One bit per walker, from its state register. High in every state
       but free, including the hold of the result until the IOTLB fill
       passes. In ``sk_req`` it feeds only the registered marks.
   * - ``wf_valid``, ``wf_walker``
     - ``sk_ptw`` to ``sk_req``
     - Pulse in every cycle in which ``ww_any`` is high, a walker is free and
       not being started, and no walker was reserved or started for a new
       miss in the cycle before. The lowest such walker is reserved for the
       oldest eligible waiting slot, which ``sk_req`` replays with
       ``wr_rsv_valid``.
   * - ``dl_valid``, ``dl_walker``, ``dl_status``, ``dl_reason``, ``dl_ppn``,
       ``dl_size``, ``dl_r``, ``dl_w``, ``dl_rewait_others``, ``dl_rid``
     - ``sk_ptw`` to ``sk_req``
     - Pulse when the walker delivers to every slot waiting on it. The size is
       the true combined page size. With ``dl_rewait_others`` the walk was cut
       by containment of ``dl_rid``, so slots of that RID take the result and
       the others wait for a walker again.
   * - ``fl_valid``, ``fl_ready``, ``fl_walker``, ``fl_domain``, ``fl_pasid``,
       ``fl_s1``, ``fl_s2``, ``fl_vpn``, ``fl_size``, ``fl_ppn``, ``fl_r``,
       ``fl_w``
     - ``sk_ptw`` to ``sk_tlb``
     - TLB fill from a walk that is not stale and ended in a translation.
       ``fl_vpn`` is the 4 KiB page of the walked request. A fill not taken
       in a cycle with ``inv_valid`` high is withdrawn (``fl_valid`` falls
       without ``fl_ready``) and its walker frees, because a walk active in
       a window is stale and fills nothing.
   * - ``fp_valid``, ``fp_walker``
     - ``sk_tlb`` to ``sk_ptw``
     - Pulse when the fill has passed cycle 4 of the pipeline or was dropped.
       The walker keeps its key and result for RESULT answers until then.
   * - ``pc_req_*``, ``pc_rsp_*``
     - ``sk_ptw`` to ``sk_ctx`` and back
     - PASID context request (valid, ready) and response (pulse) for a
       walker. The response gives the stage-1 root and depth and, when
       cached, the root's system physical page.
   * - ``pc_upd_*``
     - ``sk_ptw`` to ``sk_ctx``
     - Pulse when a walker that is not stale has translated the stage-1 root,
       which the PASID context stores.

Invalidation and fence channels
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signals
     - from, to
     - meaning
   * - ``inv_valid``, ``inv_type``, ``inv_rid``, ``inv_domain``,
       ``inv_pasid``, ``inv_all_pasid``, ``inv_stage2``, ``inv_all_addr``,
       ``inv_vpn``, ``inv_size``
     - ``sk_cmd`` to ``sk_ctx``, ``sk_tlb``, ``sk_ptw``, ``sk_req``
     - Held from the start of an invalidation until all three units have
       pulsed done, then low for at least one cycle. ``inv_valid`` high is the
       invalidation window, and every fill carrier active in any cycle of it
       becomes stale.
   * - ``inv_done_ctx``, ``inv_done_tlb``, ``inv_done_ptw``
     - units to ``sk_cmd``
     - One pulse per invalidation when the unit's part is complete. For
       ``sk_tlb`` that is when the last scan step has left the pipeline, and
       for ``sk_ptw`` when its walk-cache clear has finished.
   * - ``fn_valid``, ``fn_ready``, ``fn_dma``
     - ``sk_cmd`` to ``sk_req``
     - Fence request. ``fn_dma`` selects a DMA fence, otherwise a
       translation fence.
   * - ``fn_done``
     - ``sk_req`` to ``sk_cmd``
     - Pulse when the accepted fence has completed.

Event, memory and register channels
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signals
     - from, to
     - meaning
   * - ``ev_valid``, ``ev_type``, ``ev_reason``, ``ev_rid``,
       ``ev_pasid_valid``, ``ev_pasid``, ``ev_write``, ``ev_addr``
     - ``sk_req`` (source 0) and ``sk_cmd`` (source 1) to ``sk_evt``
     - Event pulse, at most one a cycle from each source. ``sk_evt`` never
       stalls a source.
   * - ``cw_irq``, ``halt_irq``
     - ``sk_cmd`` to ``sk_evt``
     - Pulses that set the completion-wait and ring-halted interrupt causes.
   * - ``<src>_ar_valid``, ``_ready``, ``_id``, ``_addr``, ``_len``
     - ``sk_ptw``, ``sk_ctx``, ``sk_cmd`` to ``sk_csr``
     - Read request. ``_len`` is beats minus one (at most four beats). The
       address is 16-byte aligned.
   * - ``mr_valid``, ``mr_id``, ``mr_data``, ``mr_resp``, ``mr_last``
     - ``sk_csr`` to all readers
     - Read data beat, broadcast. Each source takes the beats of its own IDs
       and must always accept them.
   * - ``<src>_aw_valid``, ``_ready``, ``_id``, ``_addr``, ``_data``,
       ``_strb``
     - ``sk_cmd``, ``sk_evt`` to ``sk_csr``
     - Single-beat write with its data.
   * - ``mb_valid``, ``mb_id``, ``mb_resp``
     - ``sk_csr`` to writers
     - Write response, broadcast by ID.
   * - ``cfg_*``, ``st_*``
     - ``sk_csr`` to units and back
     - Register fields and status. ``cfg_*_clr``, ``cfg_*_wr`` and
       ``cfg_halt_clr`` are one-cycle pulses on the APB write.

Protocol models
---------------

Two Murphi models check the ordering and invalidation protocols at the
smallest sizes at which requests collide. ``make model`` translates each with
Rumur, compiles it with ``-O2 -mcx16`` and runs it on two threads, outside CI.
A model fails when it reports an error, leaves a cover point unhit or runs
for more than five minutes.

.. list-table::
   :header-rows: 1

   * - model
     - result
   * - ``model/invalidation.m``
     - No error.
   * - ``model/pipeline.m``
     - No error, all 15 cover points hit.

Invalidation model
~~~~~~~~~~~~~~~~~~

The invalidation model works at the level of messages. It contains walks with
one table read, delivery and fill, joins and waiting misses, the invalidation
window with its stale marks, the 2-bit epoch with both counters per epoch,
translation and DMA fences, completion waits with their store, releases,
translated requests from the device's ATS cache, and ATS invalidations with
round-robin ITags, completions, timeouts and quarantine. The device may
complete an ATS invalidation, complete it late or never. Its sizes are three
slots, two walkers, two pages of one domain, two ITags, four epochs and three
requests in all, and software makes one table change followed by invalidate pages,
invalidate IOTLB pages, a completion wait, a second invalidate IOTLB pages
and a second completion wait. After a completion wait has finished, a
response that uses the old mapping, a DMA to the old frame that is not
released before the store, and a TLB entry holding the old mapping are
errors. The epoch counters must stay within the number of slots.

The design follows these rules, and the model contains them:

- A lookup is stale when it is accepted during a window or is in flight when
  a window opens, and a stale lookup neither fills the micro-TLB nor starts a
  walker that is not stale.
- A miss that finds a walker of its page that has finished its read but not
  yet filled takes the result at once.
- After an ATS invalidation has timed out, translated requests served from
  the device's cache are not held to the completion-wait check, because the
  device did not confirm the invalidation.
- A quarantined ITag is released by its late completion or, for a device
  that never answers, after four more timeout periods.

It leaves out cycle timing, stream order, invalidate device entry and context
fetches, reset, page sizes and more than one table change.

The scenario ends in a state where every request is answered and released,
every walker is idle and the command ring is done. A rule keeps that state
from counting as a deadlock, and any other state with no enabled rule is one.
The model runs with three requests because with four the search does not
finish within five minutes. At that size it reports an error for each of
these faults planted alone: no stale mark on walkers when a window opens,
none on a walker started by a stale lookup, a micro-TLB fill that ignores
staleness, a completion wait that does not wait for ATS invalidations, and a
DMA fence that does not wait for releases.

Pipeline model
~~~~~~~~~~~~~~

The pipeline model follows the lookup pipeline cycle by cycle as the stage
table gives it. Each step of the model is one clock cycle, in which the
environment chooses whether a request is presented and for which stream and
page, whether ``m_rsp_ready`` is high, which walker's table read returns and
whether an invalidation starts. Software may change the table between
cycles. The model contains the entry arbiter with the registered
``s_req_ready`` and the scan-step throttle, the micro-TLB and the IOTLB,
fills and scan steps as pipeline operations, stale marks per stage and per
walker, the walk request with the START, JOIN, RESULT and WAIT answers,
reservation of a freed walker for the oldest waiting miss, the closing cycle
and the hold of key and result after delivery, the fill holding register,
stream links, parking, the oldest-first selector and a response queue that
can be full.

.. list-table::
   :header-rows: 1

   * - item
     - size
   * - slots, streams
     - 3, 2
   * - domains, pages
     - 1, 2
   * - micro-TLB, IOTLB
     - one entry each, page *n* in IOTLB set *n*
   * - walkers
     - 2 in the first start state, 1 in the second
   * - table reads per walk
     - 1
   * - response queue
     - 1 entry
   * - invalidation
     - one change of page 0, then invalidate pages for every page in two
       scan steps, after which the model drains and starts again

A waiting miss meets a newer miss only when every walker is busy, which at
three slots needs a single walker that frees right after it delivers. The
second start state therefore parks one walker, makes every walk of page 1
end in a fault and changes no table. Four slots with two walkers would cover
both cases but run past five minutes.

The model checks the following:

- Every request gets exactly one response, in stream order, and the response
  carries a translation of its own page.
- A walker's result reaches exactly the slots that joined it.
- No TLB fill or micro-TLB copy that was in flight during an invalidation
  window lands after the window has closed, and once it has closed every TLB
  entry agrees with the table.
- A hit returns the translation that the fills and scan steps that entered
  the pipeline before the lookup leave in the TLB.
- No second walk of a page starts while a walker of the page that is not
  stale can be joined or give its result, or while the page's fill has not
  passed cycle 4.
- A freed walker never goes to a newer miss while an older one waits.
- From every state all requests can be answered, and no state is a deadlock.

Faults planted one at a time in a copy of the model each fail one of these
checks, among them a walker that does not close, a micro-TLB hit that is not
cancelled, lookups without stale marks, a held fill that is not dropped, a
result that ignores its stream link, a walker freed a cycle early and a freed
walker that is not reserved.

The model holds these rules of `Lookup pipeline`_ and `Walks`_, which keep a
second walk of a page or a hit on rewritten data from happening, and each
has a test:

- A walker gives RESULT from its closing cycle on, so a miss in that cycle
  takes the result and does not start a second walk of the page (test
  ``miss_in_close_cycle``).
- A miss starts no walker in a cycle in which another miss is answered WAIT,
  so a walker that frees in that cycle stays for the waiting slot (test
  ``walker_free_at_wait``).
- A walker keeps its key and result through the cycle in which its fill is
  in cycle 4, so a lookup that entered one cycle ahead of the fill takes the
  result and does not start a second walk (test ``miss_behind_fill``).
- A lookup whose micro-TLB hit entry is rewritten between the compare and
  the data select loses its hit, so it never returns the new data under the
  old tag (test ``micro_tlb_rewrite_under_hit``).

The model also follows these rules, which the sections above leave open:

- A lookup compares the micro-TLB in cycle 1, selects its data in cycle 3,
  reads the IOTLB RAM in cycle 3 and the IOTLB valid bits in cycle 4. A fill
  writes the micro-TLB in cycle 1 and the IOTLB RAM and valid bit in cycle
  3. A scan step clears the micro-TLB in cycle 1, reads the set in cycle 3
  and clears valid bits in cycle 4. When a fill sets a valid bit that an
  older scan step clears in the same cycle, the fill wins. With these stages
  each lookup sees exactly the changes that entered before it.
- The micro-TLB copy from an IOTLB hit lands in cycle 5, after younger
  lookups have compared, and is the only write out of pipeline order. A stale
  lookup makes no copy, and a copy never overwrites a newer fill of its page,
  because a page has at most one walker that is not stale.
- A fill already granted when a window opens is not dropped, because every
  scan step enters behind it. A fill still in the holding register is
  dropped, and its walker frees.
- The stale mark that counts in a cycle is the registered mark or
  ``inv_valid`` of that cycle, for a lookup in cycle 5, for a walker and for
  the held fill. The window closes in the cycle after the last scan step was
  in cycle 5.
- ``s_req_ready`` is high for the next cycle when a slot will be free and no
  fill, replay or scan step claims that cycle. A scan step that would
  directly follow another does not claim it, so a waiting request takes the
  cycle.
  An accepted request takes its promised entry cycle ahead of maintenance.
- The response queue takes one result a cycle: the oldest parked result
  whose predecessor has entered the queue, then a cycle-5 result, then a
  cycle-3 result. Walk results and RESULT answers are parked and leave
  through the selector.
- The stream link is made in cycle 1 to the youngest older slot of the
  stream and is cleared when that slot's result enters the queue, so a slot
  that is freed and taken again is never mistaken for a predecessor. A
  predecessor already in the queue gives no link.
- The walk answer reaches the slot one cycle after the walk request, which
  is why a walker must close one cycle before it delivers.
- A replay that holds a reservation and then hits, joins or takes a result
  releases the reserved walker no later than its walk answer.

It leaves out the device-entry cache, context fetches and their replays
(every device entry hits), request checks, PASID contexts, multi-level and
nested walks, the walk cache, fault containment and the CONTAINED answer,
the limit of four walkers for one RID, epochs, fences and releases, page
sizes, splinters and permissions, invalidate device entry, reset, TLBs of
more than one entry and a response queue deeper than one. A request that is
presented but not accepted may be withdrawn.
