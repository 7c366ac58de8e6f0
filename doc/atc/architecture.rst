Sikasso address translation cache architecture
==============================================

The translation cache ``sk_atc`` is built from six units around one lookup
pipeline, on one 400 MHz clock with one synchronous active-low reset.
``sk_atc_req`` takes DMA requests from the port into 64 request slots, keeps
their stream order, owns the entry of the pipeline and sends every request out
on ``m_dma`` or ``m_abort``. ``sk_atc_cache`` carries cycles 1 to 3 of the
pipeline and holds the cached translations. ``sk_atc_trq`` asks the host for
missing translations, ``sk_atc_prq`` sends page requests, ``sk_atc_inv``
applies the host's invalidations and answers them after the drain, and
``sk_atc_csr`` holds the registers and the fault log. The units share the
definitions of ``rtl/atc/sk_atc_defs.vh`` and the library modules of
``rtl/lib``, and nothing of the IOMMU or the remapper. What is seen at the
ports and registers is given by the interface specification, and this
document describes how the units produce it.

.. code-block:: text

        s_dma  dma_room  s_cpl                                  m_dma   m_abort
          |       ^        |                                      ^        ^
   +------v-------+--------v--------------------------------------+--------+--+
   |  sk_atc_req: slots, stream order, entry arbiter, epochs, forwarding       |
   +---+-----------^-------------^-------------------^-----------------^-------+
       | p1 ops    | results     | fills, replays,   | page requests,  | scans,
       |           |             | aborts            | aborts          | epoch
   +---v-----------+---+ misses+-+-------------+   +-+-------------+ +-+-------------+
   |  sk_atc_cache:    +------>|  sk_atc_trq:  |   |  sk_atc_prq:  | |  sk_atc_inv:  |
   |  way RAMs, large  | fills |  32 slots,    |<--+  32 groups,   | |  queue,       |
   |  pages, checks    |<------+  tags, timers |   |  timers       | |  batches,     |
   +-------------------+       +---+-------^---+   +---+-------^---+ |  drain        |
                                   |       |           |       |     +---+-------^---+
                                   v       |           v       |         v       |
                             m_ats_req  s_ats_cpl    m_prq   s_prg  m_inv_cpl  s_inv

   +---------------------------------------------------------------------------+
   |  sk_atc_csr: APB4 registers, function configuration, fault queue          +--> irq
   +-------------------------------------+-------------------------------------+
                                         |
                                       s_apb

The registers reach every unit, and ``sk_atc_req``, ``sk_atc_trq`` and
``sk_atc_prq`` report faults to ``sk_atc_csr``.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - work
     - state
   * - ``sk_atc_req``
     - DMA port and ``dma_room``, request slots, stream links, entry arbiter,
       choice of the next parked slot, result handling, ``m_dma`` and
       ``m_abort``, epoch of every slot and forwarded read, read completions
       on ``s_cpl``.
     - Slot table, stream links, per-function slot counts, per-function
       arbiter timers, epoch bit and count flag per tag, two read counters.
   * - ``sk_atc_cache``
     - Cycles 1 to 3 of the pipeline: way RAM reads, large-page compare, tag
       compare, permission check, address composition, fills, invalidation
       scans.
     - Four way RAMs behind the wrapper, valid bits and round-robin pointers
       of the 256 sets, 32 large-page entries, stage registers.
   * - ``sk_atc_trq``
     - Translation slots, joins, per-function cap, ``m_ats_req``,
       ``s_ats_cpl`` checks, timeouts, stale marks, fill and replay requests.
     - 32 slot registers with their waiting masks and translations,
       per-function slot counts.
   * - ``sk_atc_prq``
     - Page request groups, per-function allocation, ``m_prq``, ``s_prg``
       checks, timeouts, PRI stop.
     - 32 group registers with their waiting masks, per-function group
       counts.
   * - ``sk_atc_inv``
     - ``s_inv`` queue and overflow, batches, scan operations, epoch flip,
       drain, ``m_inv_cpl`` merged by function.
     - 32-entry queue, overflow vectors, batch state, the epoch bit.
   * - ``sk_atc_csr``
     - APB4 registers, per-function configuration and status, fault queue
       with merging, overflow and drop counter, ``irq``.
     - Registers, 16-entry fault queue.

Lookup pipeline
---------------

Every operation on the cached translations passes through one pipeline of
fixed length with no stall inside it. The entry arbiter in ``sk_atc_req``
gives cycle 0 to one operation a cycle. A result reaches its request slot at
the end of cycle 3, and a hit whose slot is at the head of its streams
presents ``m_dma_valid`` in cycle 4.

.. list-table::
   :header-rows: 1
   :widths: 6 30 34 30

   * - cycle
     - ``sk_atc_req``
     - ``sk_atc_cache``
     - ``sk_atc_trq``, ``sk_atc_inv``
   * - 0
     - ``s_dma`` transfer, slot taken and linked, ATS enable of the function
       read, set index hashed; or the granted internal operation selected;
       stage-1 registers loaded
     - fill or scan operands taken from their source
     - fill, replay and scan requests held in their request registers
   * - 1
     - epoch sampled into the operation
     - four way RAMs read at the set, 32 large-page entries compared, valid
       bits of the set read
     - stale bit of the operation's translation slot read; key of a lookup
       registered for the join compare
   * - 2
     -
     - tag compare and hit select; a scan's clears of valid bits and
       large-page entries land at the end of the cycle; a fill's way chosen
     - a scan's stale marks land at the end of the cycle; a lookup's key
       compared with every open translation slot; the epoch flips at the end
       of the last scan of a batch
   * - 3
     - result written to the slot; ``m_dma`` and ``m_abort`` choice for
       cycle 4
     - permission check, U and N, address composed; a fill checks its stale
       bit again and writes its way or large-page entry
     - a miss joins, takes a slot or parks
   * - 4
     - ``m_dma_valid`` or ``m_abort_valid`` from the output register
     -
     - a new translation slot may present ``m_ats_req_valid``

The operations are:

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - operation
     - source
     - reads and writes
   * - LOOKUP
     - port
     - Reads the function's ATS enable in cycle 0. Reads the set and the
       large-page entries in cycle 1 and takes the epoch there. A hit that
       the entry allows is forwarded. A hit that the entry does not allow,
       and a miss, go to ``sk_atc_trq`` in cycle 3.
   * - RELOOKUP
     - parked slot
     - As LOOKUP, for a request that parked, gave up its translation or was
       sent back by a page response. A refreshed RELOOKUP forwards a hit that
       allows it, and otherwise asks the host again without joining a slot
       that was asked before the response.
   * - REPLAY
     - ``sk_atc_trq``
     - Reads the function's ATS enable in cycle 0. Reads its translation
       slot's stale bit and takes the epoch in cycle 1, and is checked in
       cycle 3 against the translation that the slot holds. Never reads the
       RAMs and never misses. A stale replay returns its request to the
       slot's waiting mask at the end of cycle 1.
   * - FILL
     - ``sk_atc_trq``
     - Reads the set of its slot's page, the large-page entries and the
       slot's stale bit in cycle 1. Chooses a way or large-page entry in
       cycle 2 and finds every other entry of its function and PASID fields
       that covers the page. Reads the stale bit again in cycle 3 and, if it
       is clear, writes its entry, sets its valid bit and clears the valid
       bits of the others at the end of cycle 3.
   * - SCAN
     - ``sk_atc_inv``
     - Reads one set in cycle 1 and compares its four tags, every large-page
       entry and every open translation slot with one invalidation (or with
       a function mask) in cycle 2. The clears and stale marks land at the
       end of cycle 2. Writes no RAM.

The operation codes are the ``ATC_OP_*`` values of the defines. A LOOKUP,
RELOOKUP or REPLAY that finds its function's ATS enable clear in cycle 0
passes: it reads nothing and is forwarded untranslated, with no-snoop clear,
from cycle 3.

Entry arbiter
~~~~~~~~~~~~~

The arbiter decides in cycle *t* which operation owns cycle 0 at *t* + 1, and
registers the decision, so every request it chooses from is a register and
cycle 0 holds no wide choice. The order is:

1. FILL
2. SCAN
3. REPLAY
4. RELOOKUP
5. the port

``s_dma_ready`` is the registered decision that cycle *t* + 1 belongs to the
port, and it depends on no input of the same cycle. It is low only when that
cycle goes to an internal operation or is the hole after a fill, and a full
slot table shows only in ``dma_room``.
``dma_room`` is a register computed from the slot counts of the next cycle. A
request transfers in a cycle in which ``s_dma_valid``, ``s_dma_ready`` and the
``dma_room`` bit of its function are all high, so a request presented without
room stays on the port and no function ever holds more slots than its limit.
Only the 64-to-1 select of ``dma_room`` by ``s_dma_func`` lies between the
port and the slot table in cycle 0.

The arbiter applies these rules on top of the order:

- A SCAN enters at most every second cycle while a REPLAY, a RELOOKUP or a
  port request waits, so that a sweep of 256 sets cannot hold off lookups.
- A FILL that enters at *t* reads its set at *t* + 1 and writes it at
  *t* + 3. No FILL or SCAN enters at *t* + 1, because it would read the set
  before the write lands, and nothing enters at *t* + 2, because its cycle-1
  read would meet the write on the RAM port. The hole is kept even when the
  fill finds its slot stale in cycle 1. A LOOKUP or REPLAY may enter at
  *t* + 1. The rule applies to large-page fills as well, whose entry write
  also lands at the end of cycle 3.
- A function's own FILL, REPLAY and RELOOKUP operations enter at most once
  in ``ATC_FAIR_INTERVAL`` (16) cycles while an operation of another
  function waits, inside the block or on ``s_dma``. Each function has a
  4-bit timer that starts at each such grant. The limit bounds the share of the pipeline that one
  function's misses can take.

The parked slot for the next RELOOKUP is chosen one cycle ahead, round robin,
and kept in a register. A slot parked for a translation slot is eligible when
its function shows room in ``sk_atc_trq`` (``trq_room``). A slot that gave up
its translation is eligible once it is at the head of its streams, and a
refreshed slot at once.
``sk_atc_trq`` likewise keeps one fill request and one replay request in
registers, each chosen round robin over its slots.

Set index and entries
~~~~~~~~~~~~~~~~~~~~~

The set index is page address bits 19:12 XORed with the function in reverse
bit order in bits 7:2 and with the PASID folded to eight bits (PASID bits
7:0, 15:8 and 19:16, XORed). Functions that use the same I/O virtual
addresses therefore fall into different sets, and small function numbers move
the high set bits, so neighbouring pages of one function do not meet those of
the next. A request without a PASID hashes PASID 0. Because the index can be
undone from the function and PASID, tags hold only page bits 63:20.

.. list-table:: Way RAM entry (256 × 128 per way)
   :header-rows: 1

   * - bits
     - field
   * - 5:0
     - function
   * - 6
     - PASID valid
   * - 26:7
     - PASID
   * - 70:27
     - page address bits 63:20
   * - 110:71
     - translated address bits 51:12
   * - 116:111
     - R, W, U, N, execute, privileged
   * - 127:117
     - zero

A large-page entry holds the same fields in flops, with page bits 63:12, a
size of 13 to 52 (log2 of bytes) and a valid bit, and compares the address
under its own size mask. A 4 KiB translation goes to the way RAMs and a
larger one to the large-page cache. A lookup hits in either, and when both
hit the large-page entry is used.

A fill replaces every entry of its function and PASID fields that covers its
slot's page, in both arrays, so that fills never cache a page twice. A 4 KiB
fill writes the way that already holds its page, or otherwise the lowest
invalid way, or otherwise the way of the set's round-robin pointer, which
then moves on. A large-page fill writes the lowest large-page entry that
covers its page, or otherwise the lowest invalid entry, or otherwise the entry
of one round-robin pointer. Every success is filled except a denied
translation (R and W clear), which is never cached, so that the host need
not invalidate a page that it makes present.

Address and permission
~~~~~~~~~~~~~~~~~~~~~~

Cycle 3 checks the request against the translation: a read needs R, a write
needs W, an execute request needs X, and a request that is not privileged
needs P (privileged only) clear. U set sends the request untranslated, with
no-snoop clear, for the host to translate. Otherwise the translated address is
the translation's base above its size and the request's address below it, and
N is the no-snoop attribute.

RAMs
----

.. list-table::
   :header-rows: 1

   * - array
     - size
     - RAM
   * - way RAMs
     - 4 × 256 × 128
     - ``sk_ram_sp``, one single-port macro ``fakeram_256x128`` per way

The way RAMs are the only RAMs of the block. Valid bits, round-robin
pointers, the large-page entries, the slot table and every queue are flops, so
an invalidation never writes a RAM and reset clears every piece of control
state. A way is read only when its valid bit is set, so the RAMs are not
reset. Each way RAM is read by every LOOKUP, FILL and SCAN in its cycle 1 and
written only by a FILL in its cycle 3.

Requests and stream order
-------------------------

A request takes a free slot in cycle 0, the lowest one, and the slot holds it
until it leaves on ``m_dma`` or ``m_abort``. Each function may hold at most
the programmed slot limit (16 at reset), which ``sk_atc_req`` tracks with one
counter per function.

When it takes a slot, a request records the youngest earlier write of its
function, and a read also the youngest earlier read. A write may leave once
its recorded write has left, and a read once both recorded slots have left, so
writes keep their order, reads keep theirs, a read never passes an earlier
write, and a write may pass earlier reads. Each function keeps its youngest
read slot and youngest write slot in registers, and a leaving slot clears the
wait bits of every slot linked to it and its own entry in those registers, so
a reused slot number is never mistaken for the old one. A slot with neither
wait bit set is at the head of its streams.

A slot with a result at the head of its streams competes for ``m_dma`` or
``m_abort``. Each port takes one slot a cycle, round robin over the slot
numbers, and the result of cycle 3 may go straight to the output register when
its slot is at the head. A slot leaves at its handshake, and only then may a
slot linked to it compete, so the two ports together keep stream order.

.. list-table:: Slot states
   :header-rows: 1

   * - state
     - meaning
   * - FREE
     - no request
   * - PIPE
     - an operation of the slot is in cycles 0 to 3
   * - PARKED
     - waits for a RELOOKUP: its function was at its translation cap, every
       translation slot was busy or a free one was held for an earlier
       parked request, it gave up its translation at a flip,
       or a page response sent it back (refresh)
   * - TRANS
     - in the waiting mask of a translation slot
   * - PAGE
     - wants a page request, offered to ``sk_atc_prq``
   * - GROUP
     - in the waiting mask of a page request group
   * - DONE
     - holds its result (forward or abort) and waits for the head of its
       streams and its port

Each slot also keeps its request fields, the result (translated address,
address type, no-snoop, or fault code), a flag that it has had a page
request, the epoch of the translation it holds and a flag that it holds one.

Translations
------------

A LOOKUP that misses, or hits an entry that does not allow its access, needs a
translation slot. Its key (function, PASID fields, privileged, execute, page
and no-write) is compared in cycle 2 with every open slot, through a bypass
from an allocation one cycle ahead, so that two misses of one page one cycle
apart share a slot. A read asks with no-write set and a write with it clear,
so a write never joins a read's request and a read never joins a write's.
Stale slots, slots in TIMED and closed slots take no joins. In cycle 3 the
miss joins a matching open slot, or takes the lowest free slot if its function
holds fewer open slots than ``XLATE_CAP`` (8 at reset), or parks. A free slot
goes to a parked request before a new miss: while ``park_wait`` shows a slot
parked for a translation slot whose function has room, a new miss that does
not join parks as well, and the parked slots take the free slots in their
RELOOKUP turns.

.. list-table:: Translation slot states
   :header-rows: 1

   * - state
     - meaning
   * - FREE
     - not open
   * - ASK
     - waits to send its request on ``m_ats_req``
   * - WAIT
     - request sent, open to joins, timeout counter running
   * - TIMED
     - timed out and its waiting requests aborted, still open and counted
       against the cap until its completion arrives
   * - DONE
     - successful completion taken, fill and replays in progress, open to
       joins until its last REPLAY is granted

A slot also holds a closed bit, set by a successful page response for its
page, which keeps further requests from joining it while it serves those
already waiting, a stale bit and a clipped bit.

Each slot holds a 5-bit generation, which advances each time the slot sends a
translation request, and the tag on ``m_ats_req`` is the generation in bits
9:5 above the slot number in bits 4:0. A slot moves from ASK to WAIT at its
``m_ats_req`` handshake, so a completion that arrives while the request is
only presented matches nothing. A completion matches the slot named by its
tag's low bits when that slot is in WAIT or TIMED and its generation and
function equal the completion's. A completion that matches nothing is dropped
and reported as CPL_UNEXPECTED. No
completion can match a slot twice, because a matching completion either frees
the slot or moves it to DONE. A completion for a slot in TIMED frees it, fills
nothing and is not logged.

A matching completion is taken in this order. A slot in TIMED drops it
without a record. A stale slot drops it whatever its status. A slot of a
function whose ATS is disabled drops it. Otherwise the status decides, with
success 0, unsupported request 1, completer abort 4 and completion timeout 7,
and every other value malformed.

A success completion is malformed when its size is outside 12 to 52, its
translated page is not aligned to its size, a reserved bit is set, or its
translated address has a bit set above bit 51. The way RAMs therefore hold 40
bits of translated page. A completion with status UR, CA or CT, or one that is
malformed, aborts every waiting request with XLATE_UR, XLATE_CA, XLATE_CT or
XLATE_MALFORMED and frees the slot. A success goes to DONE and asks the
arbiter for a FILL and then one REPLAY for each waiting request, the lowest
request slot first. A denied success (R and W clear) asks for no FILL and
only for its REPLAY operations. A request that joins in DONE is
replayed as well. The slot stays in DONE, and open to stale marking, until no
request waits on it, its FILL has passed cycle 3 and no REPLAY of it is
between cycle 0 and cycle 1, and is then freed. A miss that joins in the
cycle in which the slot would be freed keeps it open.

The timeout runs in WAIT and counts ticks of ``ATC_TIMEOUT_SLACK`` (64)
cycles, so it fires between ``XLATE_TIMEOUT`` and ``XLATE_TIMEOUT`` + 64
cycles after the ``m_ats_req`` handshake, or within 64 cycles of a write that
puts the limit in the past. It aborts every waiting request with XLATE_TIMEOUT, and the slot
goes to TIMED.

A scan marks stale, at the end of its cycle 2, every slot in ASK, WAIT or
DONE that the invalidation matches by function, PASID fields and page. A
stale slot fills nothing: a FILL that reads the stale bit set in cycle 1 or in
cycle 3 writes nothing. A REPLAY that reads it set in cycle 1 ends as RETRY,
and its request goes back into the waiting mask at the end of cycle 1. A
stale slot drops its completion when it arrives, whatever its status. Once
its completion has arrived, no FILL of it is between cycle 0 and cycle 3 and
no REPLAY of it is between cycle 0 and cycle 1, a stale slot with requests
still waiting goes back to ASK with its stale bit clear, and its request
goes out with the generation advanced. It then takes joins again and times out
from the new handshake. Asking earlier would clear the stale bit
that a FILL in flight checks in cycle 3. With no request waiting
it is freed. A replay therefore never carries a translation that an
invalidation ahead of it removed, and a completion that the invalidation
passed on the link is never used.

The same scan marks clipped every other slot of the invalidation's function
and PASID fields whose completion has not yet been filled, because a large
translation returned for its page may cover the invalidated range. A clipped
slot fills and replays only its own 4 KiB page, with the translated base
moved by the page's offset within the returned range, so the FILL writes the
way RAMs and never the large-page cache.

While a function's ATS is disabled, its slots in ASK that have not presented
``m_ats_req_valid`` are freed, a slot that has presented it completes its
handshake, and a slot in WAIT drops its completion when it arrives. The
requests waiting on those slots, and the function's slots in PAGE, go back to
PARKED, and their RELOOKUP passes untranslated.

A REPLAY whose translation does not allow its access ends as DENIED.
``sk_atc_req`` then moves the request to PAGE if its function has ``PRI_EN``
set and ``PRQ_ALLOC`` above 0 and the request has not had a page request. A
request that has had one aborts with PERMISSION, and so does a request of a
function without PRI. A request that has been denied by its own replay never
sends an upgrade.

Page requests
-------------

``sk_atc_req`` offers one slot in PAGE a cycle to ``sk_atc_prq``, round robin.
The offer joins an open group when the group's function, PASID fields,
privileged and execute bits, page and kind (read or write) equal the
request's, so a read never joins a write's group. Otherwise it takes a free
group if its function holds fewer open groups than its ``PRQ_ALLOC``. An offer
that is not taken is withdrawn and the slot is marked waiting, and the next
cycle offers another slot, so a function without room blocks no other
function. A free group goes to a waiting slot before a new one: while a
waiting slot of a function under its allocation exists, only waiting slots
are offered a free group. While a function's ``PRI_STOPPED`` is set, ``sk_atc_req``
aborts its slots in PAGE with PRI_STOPPED instead of offering them, and once
its PRI is disabled it aborts them with PERMISSION.

.. list-table:: Page request group states
   :header-rows: 1

   * - state
     - meaning
   * - FREE
     - not open
   * - SEND
     - waits for ``m_prq``
   * - WAIT
     - sent, waits for its response or its timeout

A group sends one page request with the last bit set, asking for read, and for
write as well when it was opened by a write. Its index is a 4-bit generation
above the 5-bit group number, and the generation advances each time the group
is taken. A response matches the group named by its index when the group is in
WAIT, which it enters at its ``m_prq`` handshake, and its generation and
function equal the response's. A response that
matches nothing, or whose PASID fields differ from the group's, is dropped and
reported as PRG_UNEXPECTED. A matching response frees the group and ends its
waiting requests:

- Success (0) sends them back to PARKED with the refresh flag and closes to
  joins every open translation slot of the same function, PASID fields and
  page, so that no refreshed request joins a translation asked before the
  response.
- Invalid request (1) aborts them with PRQ_INVALID.
- Response failure (15), and every code from 2 to 14,
  aborts them with PRQ_FAILURE and sets the function's ``PRI_STOPPED``.

The timeout runs in WAIT in ticks of 64 cycles, as for translations. A group
that times out aborts its requests with PRQ_TIMEOUT, is freed and sets the
function's ``PRI_STOPPED``, so a late response finds no open group with its
index. Software clears the status only after a PRI reset, when the host holds
no page request of the function and none of its responses is on the link.
Groups that are open when the status is set or cleared end by their response
or timeout.

Invalidation, epochs and drain
------------------------------

``s_inv_ready`` is high outside reset, and ``s_inv`` never waits on a drain. A
request takes one of the 32 places of the queue. A request keeps its place until
its completion has been sent. When every place is taken, by queued, applied or
draining requests, its ITag is set in the function's overflow vector of the
first batch taken after it, and that batch sweeps every entry of the function
and marks every open translation slot of the function stale. Clearing a
function's ``ATS_EN`` sets the function in the overflow mask of the same
batch with no ITag, so its entries are swept with no completion. Its
``FLUSH_BUSY`` is set by the write and clears when that sweep has passed every
set, without waiting for the drain. ``sk_atc_csr`` ignores a write that sets
``ATS_EN`` while ``FLUSH_BUSY`` is 1, and a write that leaves ``ATS_EN`` at 0
starts no flush.

A batch takes every queued request and the overflow of the batch, once the
batch before it has flipped, which is when its drain starts. The range of a request is the aligned block of
its size, 12 for any smaller size and every address for size 63. A request of
at most 256 pages that names one PASID becomes one SCAN per page, each at the
set of that page. A larger one, or one for all PASIDs, becomes a sweep of 256
SCAN operations, one per set. The overflow functions become one sweep that
compares each entry's function with the 64-bit mask. Each SCAN also compares
all 32 large-page entries and every open translation slot. An entry is cleared
when its range overlaps the request's and its PASID fields match as the
specification's table of the PASID match gives.

The epoch is one bit in ``sk_atc_inv``. An operation samples it in cycle 1,
the cycle in which it reads the cache state and its translation slot's stale
bit, and a request keeps the epoch of the translation it holds. When no
earlier batch is draining, the epoch flips at the end of cycle 2 of the
batch's last SCAN, together with that SCAN's clears, and the batch's drain
starts there, so an operation one cycle
behind reads the state before the clear and carries the old epoch, and one two
cycles behind reads the state after it and carries the new one.

From the flip on, every slot holding a translation of the old epoch that is
not at the head of its streams gives up the translation and goes to PARKED, to
be looked up again when it reaches the head. A LOOKUP hit or REPLAY of the old
epoch whose result reaches its slot after the flip gives up the same way when
the slot is not free to leave. Giving up only at the flip deadlocks when such
a hit waits behind a request that the host answers only after the completion.
Because the next flip waits for the drain, a slot whose epoch differs from the
current one is always of the draining epoch, and the rule needs no other
state. The drain then waits only for:

- slots at the head of their streams with a translation of the old epoch,
  whose wait is bounded by ``m_dma``
- operations of the old epoch in cycles 2 and 3
- forwarded translated reads of the old epoch whose ``s_cpl`` has not arrived

``sk_atc_req`` keeps an epoch bit and a counted bit for each of the 256 tags
and a counter of outstanding translated reads for each epoch value. When the
drain ends, ``sk_atc_inv`` sends one completion for each function of the
batch, one a cycle, with the ITags of all that function's requests in the
batch, including its overflow vector, so a function that reused an ITag gets
the bit once. Completions of one function go out in batch order. The next
batch may scan while a drain waits, and flips in the cycle after the drain
ends, so one epoch bit is enough.

Queue entries stay in the queue until their batch's completions have been
sent, and each completion ORs the ITags of the batch's entries of its function
with the function's overflow vector of the batch. Up to four batches hold
overflow vectors at once (one sending its completions, one draining, one
scanning and one still taking requests), so there are four sets of 64 vectors
of 32 bits.

Fault log and registers
-----------------------

A request fault enters the log in the cycle of its ``m_abort`` handshake, from
``sk_atc_req``, with the fields of the record. ``sk_atc_trq`` reports
CPL_UNEXPECTED and ``sk_atc_prq`` PRG_UNEXPECTED when they accept the message.
``sk_atc_csr`` takes up to three faults a cycle into the 16-entry queue, in the
order request fault, CPL_UNEXPECTED, PRG_UNEXPECTED, after a ``FAULT_POP`` of
the same cycle. Each fault may merge into the record that the one before it
wrote in the same cycle, so the merge and write logic is chained three deep.
Merging, the repeat count, the drop counter and ``irq`` are as the
specification gives them, and no fault ever holds a port, a slot or the
pipeline.

The per-function fields (``ATS_EN``, ``PRI_EN``, ``PRQ_ALLOC``,
``PRI_STOPPED``, ``FLUSH_BUSY``) are flops in ``sk_atc_csr`` and go to the
units as 64-bit vectors, and ``PRQ_ALLOC`` as 64 fields of six bits.
``SLOT_LIMIT``, ``XLATE_CAP``, ``XLATE_TIMEOUT`` and ``PRQ_TIMEOUT`` go to
their units after the clamping that the specification gives.

Unit channels
-------------

Each port belongs to one unit: ``s_dma``, ``dma_room``, ``m_dma``,
``m_abort`` and ``s_cpl`` to ``sk_atc_req``, ``m_ats_req`` and ``s_ats_cpl``
to ``sk_atc_trq``, ``m_prq`` and ``s_prg`` to ``sk_atc_prq``, ``s_inv`` and
``m_inv_cpl`` to ``sk_atc_inv``, and ``s_apb`` and ``irq`` to ``sk_atc_csr``.
Every output port is driven from a register of its unit.

Every channel is wired in ``sk_atc`` by name, is point to point and is
registered at its source unless its row says otherwise. A channel with
``valid`` and ``ready`` transfers when both are high at a rising edge. A
channel without ``ready`` is taken in the cycle it is presented. A signal
named ``p1_*`` or ``r3_*`` is valid in that cycle of the pipeline. Widths are
those of ``rtl/atc/sk_atc_defs.vh``, and the request slot is 6 bits, the
translation slot and the group 5 bits, the function 6 bits.

.. list-table:: Stage 1, ``sk_atc_req`` to ``sk_atc_cache`` and ``sk_atc_trq``
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``p1_valid``, ``p1_op``
     - 1, 3
     - an operation is in cycle 1, ``ATC_OP_*``: LOOKUP, RELOOKUP, REPLAY,
       FILL or SCAN
   * - ``p1_pass``
     - 1
     - the function's ATS enable was clear in cycle 0
   * - ``p1_slot``
     - 6
     - request slot of LOOKUP, RELOOKUP and REPLAY
   * - ``p1_tslot``
     - 5
     - translation slot of REPLAY and FILL
   * - ``p1_function``, ``p1_pasid_valid``, ``p1_pasid``
     - 6, 1, 20
     - request's function and PASID
   * - ``p1_priv``, ``p1_exec``, ``p1_write``
     - 1, 1, 1
     - privileged, execute, write
   * - ``p1_page``, ``p1_set``
     - 52, 8
     - page address bits 63:12 and the hashed set (a SCAN's own set)
   * - ``p1_refresh``
     - 1
     - the RELOOKUP follows a successful page response
   * - ``p1_epoch``
     - 1
     - the epoch sampled in cycle 1, combinational in cycle 1

.. list-table:: ``sk_atc_cache`` to ``sk_atc_req`` and ``sk_atc_trq`` (cycle 3)
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``r3_valid``, ``r3_slot``, ``r3_result``
     - 1, 6, 2
     - result of a LOOKUP, RELOOKUP or REPLAY: FORWARD, MISS (a lookup that
       missed or whose hit does not allow the access), DENIED (a REPLAY that
       its translation does not allow) or RETRY (a stale REPLAY, whose slot
       goes back to TRANS)
   * - ``r3_addr``, ``r3_translated``, ``r3_no_snoop``
     - 64, 1, 1
     - the request's address after composition, its address type and N
   * - ``r3_epoch``, ``r3_holds``
     - 1, 1
     - the epoch of the result and whether it carries a cached translation
       (a translated FORWARD)
   * - ``pipe_busy``
     - 2
     - cycle 2 or 3 holds a LOOKUP hit or REPLAY of epoch 0 or 1, to
       ``sk_atc_inv``

.. list-table:: ``sk_atc_trq`` channels
   :header-rows: 1

   * - signal
     - from, to
     - meaning
   * - ``fill_valid``, ``fill_grant``, ``fill_tslot``, ``fill_function``,
       ``fill_pasid_valid``, ``fill_pasid``, ``fill_page``
     - trq, req
     - FILL request with what the set index needs, and its grant in cycle 0;
       ``fill_valid`` falls or changes in the cycle after the grant
   * - ``fill_size``, ``fill_addr``, ``fill_perm``
     - trq, cache
     - translation of the FILL, registered by the cache at the grant: size
       (6), translated address bits 51:12, R, W, U, N, execute, privileged
   * - ``replay_valid``, ``replay_grant``, ``replay_tslot``, ``replay_slot``,
       ``replay_function``
     - trq, req
     - REPLAY request and its grant
   * - ``t2_size``, ``t2_addr``, ``t2_perm``, ``t2_stale``
     - trq, cache
     - translation and stale bit of the slot named by ``p1_tslot``, read in
       cycle 1 and registered for cycle 2
   * - ``t3_stale``
     - trq, cache
     - the stale bit of a FILL's slot as it stands in cycle 3, so that a mark
       landing at the end of cycle 2 is seen; combinational
   * - ``t3_outcome``
     - trq, req
     - for a LOOKUP whose result is MISS in cycle 3: JOINED, TAKEN or
       PARKED, combinational in cycle 3
   * - ``trq_room``
     - trq, req
     - 64 bits, the function is below its translation cap and a slot is free
   * - ``park_wait``
     - req, trq
     - a slot parked for a translation slot has a function with room, so a
       new miss takes no free slot
   * - ``tab_valid``, ``tab_mask``, ``tab_code``
     - trq, req
     - abort of the requests in the 64-bit mask with the fault code, taken in
       the cycle presented

.. list-table:: ``sk_atc_prq`` channels
   :header-rows: 1

   * - signal
     - from, to
     - meaning
   * - ``pq_valid``, ``pq_take``, ``pq_slot``, ``pq_function``,
       ``pq_pasid_valid``, ``pq_pasid``, ``pq_priv``, ``pq_exec``,
       ``pq_page``, ``pq_write``
     - req, prq
     - offer of a slot in PAGE; taken when ``pq_take`` is high in the same
       cycle (combinational), and may be withdrawn otherwise
   * - ``pq_waiting``
     - req, prq
     - the offered slot has been refused before
   * - ``pab_valid``, ``pab_mask``, ``pab_code``
     - prq, req
     - abort of the requests in the mask with the fault code
   * - ``pback_valid``, ``pback_mask``
     - prq, req
     - a successful response sends the requests in the mask back to PARKED
       with the refresh flag
   * - ``pclose_valid``, ``pclose_function``, ``pclose_pasid_valid``,
       ``pclose_pasid``, ``pclose_page``
     - prq, trq
     - close to joins the open translation slots of that page

.. list-table:: ``sk_atc_inv`` channels
   :header-rows: 1

   * - signal
     - from, to
     - meaning
   * - ``scan_valid``, ``scan_grant``, ``scan_set``, ``scan_last``
     - inv, req
     - SCAN request at a set, the batch's last one, and its grant in cycle 0
   * - ``sc_function``, ``sc_mask``, ``sc_sweep``, ``sc_pasid_valid``,
       ``sc_pasid``, ``sc_all_pasids``, ``sc_page``, ``sc_size``
     - inv, cache, trq
     - what the granted SCAN invalidates: one request (function, PASID
       fields, address and size) or the 64-bit function mask of a sweep;
       registered at the grant for cycle 1 and carried down the pipeline by
       the receivers
   * - ``epoch``
     - inv, req, cache
     - the current epoch
   * - ``req_busy``
     - req, inv
     - 2 bits: a slot holds a translation of that epoch, or a forwarded
       translated read of that epoch is outstanding
   * - ``ats_off_valid``, ``ats_off_function``
     - csr, inv
     - software cleared a function's ``ATS_EN``
   * - ``flush_done``
     - inv, csr
     - 64 bits, pulse: the sweep of these functions has passed every set,
       and their ``FLUSH_BUSY`` clears
   * - ``inv_busy``
     - inv, csr
     - an invalidation is queued, being applied or draining
       (``STATUS.INV_BUSY``)

.. list-table:: Configuration and faults
   :header-rows: 1

   * - signal
     - from, to
     - meaning
   * - ``cfg_ats_en``, ``cfg_pri_en``, ``cfg_pri_stopped``
     - csr, units
     - 64 bits each, one per function
   * - ``cfg_prq_alloc``
     - csr, req, prq
     - 64 fields of six bits, clamped to 32
   * - ``cfg_slot_limit``, ``cfg_xlate_cap``
     - csr, req, trq
     - clamped limits, 1 to 64 and 1 to 32
   * - ``cfg_xlate_timeout``, ``cfg_prq_timeout``
     - csr, trq, prq
     - timeouts in cycles, 0 disables
   * - ``pstop_valid``, ``pstop_function``
     - prq, csr
     - set the function's ``PRI_STOPPED``
   * - ``rf_valid``, ``rf_code``, ``rf_function``, ``rf_pasid_valid``,
       ``rf_pasid``, ``rf_write``, ``rf_priv``, ``rf_exec``, ``rf_tag``,
       ``rf_page``
     - req, csr
     - request fault, in the cycle of its ``m_abort`` handshake
   * - ``cf_valid``, ``cf_function``, ``cf_tag``
     - trq, csr
     - CPL_UNEXPECTED with the completion's translation tag
   * - ``gf_valid``, ``gf_function``, ``gf_pasid_valid``, ``gf_pasid``,
       ``gf_index``
     - prq, csr
     - PRG_UNEXPECTED with the response's fields

Reset
-----

Every control register of every unit is reset: slots, links, counters,
translation slots, groups, the queue and overflow vectors, the epoch and read
counters, valid bits, round-robin pointers and large-page entries. The top
level gates every ready and valid output, every bit of ``dma_room``,
``s_apb_pready`` and ``irq`` low while ``rst_n`` is low, whatever their
registers hold, and ``s_cpl`` is ignored. The registers behind
``s_dma_ready``, ``dma_room``, ``s_ats_cpl_ready``, ``s_inv_ready``,
``s_prg_ready`` and ``pready`` reset to 1, so all of them are high in the
first cycle after reset. Because
the transaction layer is reset with the block, no completion or response of a
request made before reset can arrive, and generations restart at 0.

Budgets
-------

All-hit traffic uses one pipeline cycle and one ``m_dma`` transfer per
request and holds about five slots, so forwarding is limited only by scans
and by ``s_dma``. A hit presents ``m_dma_valid`` in cycle 4.

A translation costs a LOOKUP, a FILL with its two following cycles and one
REPLAY per request. With 32 translation slots and a 500-cycle round trip the
block completes about 0.062 translations a cycle, against 0.05.

A single-page invalidation with nothing to drain takes the queue write, one
SCAN granted within two cycles, the three pipeline cycles to the flip, the
drain check and the completion register, about 10 cycles against 16.
Single-page invalidations every 32 cycles take about 3% of the entry cycles.

A function that misses distinct pages at its cap of 8 translations costs
about five pipeline cycles per translation (LOOKUP, FILL and its hole,
REPLAY, re-lookup). Three of those are its own internal operations, which the
16-cycle limit spreads over at least 48 cycles while others wait, and its
LOOKUP operations from the port take its turns there and no more.

Protocol models
---------------

Two Murphi models check the block's protocols at the smallest sizes at which
requests collide, and ``make model BLOCK=atc`` runs them.
``model/atc_protocol.m`` models the messages: translation requests and
completions, invalidations that pass completions, page requests and responses,
timeouts and generations. It checks that no invalidated translation is used
after the invalidation's completion and that no completion or response is
matched to the wrong request, with one function issuing requests and a second
named only by misrouted completions, two request slots, two translation
slots, one page request group, two ITags, a link that holds two messages and
two page-table changes. ``model/atc_pipeline.m`` models the lookup
pipeline cycle by cycle with its fills, replays, stale marks, scans and the
epoch drain, with only the stalls and holes stated above, at two request
slots, two translation slots, two pages, two ways, one queue entry, three
requests and two invalidations. It checks the completion invariant of the
specification and that the block cannot deadlock.

The pipeline model contains these rules, which are stated above, and the RTL
must follow them:

- A hit or replay of the old epoch gives up its translation in cycle 3 when
  its slot is not free to leave, as at the flip.
- A request that gave up its translation is looked up again only once it is
  free to leave.
- Nothing enters two cycles after a fill, a stale fill included, and a fill
  goes ahead of a scan.
- A translation slot is freed only when no request waits on it, its fill has
  passed cycle 3 and no replay of it is between cycle 0 and cycle 1, and a
  stale slot asks again only under the same condition.
- A completion that reaches a stale slot is dropped whatever its status.
- Queue entries are held until their batch's completion, and a batch that has
  scanned while the previous one drains flips in the cycle after that drain
  ends.
