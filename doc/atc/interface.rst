Sikasso address translation cache interface specification
=========================================================

The address translation cache, ``sk_atc``, sits in a PCIe endpoint with up
to 64 functions (a physical function and its virtual functions), between the
device's DMA engines and its transaction layer. Every DMA request of a
function with ATS enabled is translated from the cache and leaves as a
translated request. A request that misses makes the block send an ATS
translation request to the host and wait for its completion. When the host
denies the access and the function may use the page request interface
(PRI), the block sends a page request and asks for the translation again
after a successful response. The host removes cached translations with
invalidation requests, and the block answers each with an invalidation
completion once no request can still use what it removed. This document
specifies everything that can be seen at the ports and registers. The block
is usable alone and shares nothing with the IOMMU or the interrupt remapper
at its ports. Every encoding is the block's own.

The block has one clock, ``clk``, at 400 MHz and one synchronous active-low
reset, ``rst_n``. All ports are synchronous to ``clk``. Cycle numbers count
rising edges of ``clk``. Cycle 0 of a request is the cycle at whose end it
transfers on ``s_dma``, and "presented in cycle
n" means that the output valid is high during cycle n.

Addresses are byte addresses of 64 bits. A page is 4 KiB, and a page
address is an address with bits 11:0 dropped (52 bits). A function is named
by its 6-bit number, and a request's PASID fields are its PASID valid bit
and its 20-bit PASID. Two PASID fields are equal when both valid bits are 0,
or when both are 1 and the PASIDs are equal.

Ports
-----

Every port except ``dma_room``, ``s_cpl``, ``s_apb`` and ``irq`` is a
valid/ready channel. A transfer happens at a rising edge where both are
high, and on ``s_dma`` only where ``dma_room[s_dma_func]`` is high as well.
A sender that raises valid keeps it high, with its payload unchanged, until
the transfer, and valid never waits for ready. This holds for the block's
outputs and is required of its inputs. Reset is the only exception (see
`Reset`_).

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
   * - ``s_dma_valid``, ``s_dma_ready``
     - in, out
     - 1, 1
     - DMA request handshake
   * - ``s_dma_tag``
     - in
     - 8
     - tag of the request
   * - ``s_dma_func``
     - in
     - 6
     - function
   * - ``s_dma_pasid_valid``, ``s_dma_pasid``
     - in
     - 1, 20
     - PASID fields
   * - ``s_dma_priv``
     - in
     - 1
     - privileged access
   * - ``s_dma_exec``
     - in
     - 1
     - execute access
   * - ``s_dma_addr``
     - in
     - 64
     - untranslated address of the first byte
   * - ``s_dma_len``
     - in
     - 13
     - length in bytes, 1 to 4096
   * - ``s_dma_write``
     - in
     - 1
     - 1 write, 0 read
   * - ``dma_room``
     - out
     - 64
     - bit *f* is set while function *f* may present a request
   * - ``m_dma_valid``, ``m_dma_ready``
     - out, in
     - 1, 1
     - forwarded request handshake
   * - ``m_dma_tag``, ``m_dma_func``
     - out
     - 8, 6
     - tag and function of the request
   * - ``m_dma_pasid_valid``, ``m_dma_pasid``
     - out
     - 1, 20
     - PASID fields of the request, unchanged
   * - ``m_dma_priv``, ``m_dma_exec``
     - out
     - 1, 1
     - privileged and execute, unchanged
   * - ``m_dma_addr``
     - out
     - 64
     - translated or untranslated address
   * - ``m_dma_len``, ``m_dma_write``
     - out
     - 13, 1
     - length and direction, unchanged
   * - ``m_dma_translated``
     - out
     - 1
     - address type: 1 translated, 0 untranslated
   * - ``m_dma_nosnoop``
     - out
     - 1
     - no-snoop attribute
   * - ``m_abort_valid``, ``m_abort_ready``
     - out, in
     - 1, 1
     - aborted request handshake
   * - ``m_abort_tag``, ``m_abort_func``
     - out
     - 8, 6
     - tag and function of the request
   * - ``m_abort_code``
     - out
     - 4
     - fault code (see `Fault codes`_)
   * - ``s_cpl_valid``
     - in
     - 1
     - a forwarded read has ended
   * - ``s_cpl_tag``
     - in
     - 8
     - tag of that read
   * - ``m_ats_req_valid``, ``m_ats_req_ready``
     - out, in
     - 1, 1
     - translation request handshake
   * - ``m_ats_req_tag``
     - out
     - 10
     - translation tag
   * - ``m_ats_req_func``
     - out
     - 6
     - function
   * - ``m_ats_req_pasid_valid``, ``m_ats_req_pasid``
     - out
     - 1, 20
     - PASID fields
   * - ``m_ats_req_priv``, ``m_ats_req_exec``
     - out
     - 1, 1
     - privileged and execute requested
   * - ``m_ats_req_page``
     - out
     - 52
     - page address to translate
   * - ``m_ats_req_nw``
     - out
     - 1
     - no-write
   * - ``s_ats_cpl_valid``, ``s_ats_cpl_ready``
     - in, out
     - 1, 1
     - translation completion handshake
   * - ``s_ats_cpl_tag``, ``s_ats_cpl_func``
     - in
     - 10, 6
     - translation tag and function being completed
   * - ``s_ats_cpl_status``
     - in
     - 3
     - completion status
   * - ``s_ats_cpl_page``
     - in
     - 52
     - translated address, bits 63:12
   * - ``s_ats_cpl_size``
     - in
     - 6
     - size of the translation, log2 of bytes
   * - ``s_ats_cpl_r``, ``s_ats_cpl_w``
     - in
     - 1, 1
     - read and write permitted
   * - ``s_ats_cpl_u``
     - in
     - 1
     - untranslated access only
   * - ``s_ats_cpl_n``
     - in
     - 1
     - no-snoop
   * - ``s_ats_cpl_exec``
     - in
     - 1
     - execute permitted
   * - ``s_ats_cpl_priv``
     - in
     - 1
     - privileged only
   * - ``s_ats_cpl_rsvd``
     - in
     - 4
     - reserved bits of the completion, as received
   * - ``s_inv_valid``, ``s_inv_ready``
     - in, out
     - 1, 1
     - invalidation request handshake
   * - ``s_inv_func``
     - in
     - 6
     - function
   * - ``s_inv_itag``
     - in
     - 5
     - invalidation tag
   * - ``s_inv_pasid_valid``, ``s_inv_pasid``
     - in
     - 1, 20
     - PASID fields
   * - ``s_inv_all_pasids``
     - in
     - 1
     - invalidate every PASID of the function
   * - ``s_inv_page``
     - in
     - 52
     - base of the range, bits 63:12
   * - ``s_inv_size``
     - in
     - 6
     - size of the range, log2 of bytes
   * - ``m_inv_cpl_valid``, ``m_inv_cpl_ready``
     - out, in
     - 1, 1
     - invalidation completion handshake
   * - ``m_inv_cpl_func``
     - out
     - 6
     - function
   * - ``m_inv_cpl_itags``
     - out
     - 32
     - bit *i* completes invalidation tag *i*
   * - ``m_prq_valid``, ``m_prq_ready``
     - out, in
     - 1, 1
     - page request handshake
   * - ``m_prq_func``
     - out
     - 6
     - function
   * - ``m_prq_pasid_valid``, ``m_prq_pasid``
     - out
     - 1, 20
     - PASID fields
   * - ``m_prq_priv``, ``m_prq_exec``
     - out
     - 1, 1
     - privileged and execute access
   * - ``m_prq_page``
     - out
     - 52
     - page address
   * - ``m_prq_read``, ``m_prq_write``
     - out
     - 1, 1
     - access requested
   * - ``m_prq_index``
     - out
     - 9
     - page request group index
   * - ``m_prq_last``
     - out
     - 1
     - last request of the group, always 1
   * - ``s_prg_valid``, ``s_prg_ready``
     - in, out
     - 1, 1
     - page group response handshake
   * - ``s_prg_func``
     - in
     - 6
     - function
   * - ``s_prg_pasid_valid``, ``s_prg_pasid``
     - in
     - 1, 20
     - PASID fields
   * - ``s_prg_index``
     - in
     - 9
     - page request group index
   * - ``s_prg_code``
     - in
     - 4
     - response code
   * - ``s_apb_*``
     - completer
     -
     - register port (see `Register port, s_apb`_)
   * - ``irq``
     - out
     - 1
     - level interrupt of the block's own events

DMA request port, ``s_dma``
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The bytes of a request lie in one page: ``s_dma_addr[11:0]`` plus
``s_dma_len`` is at most 4096. The block does not check this, and it
translates the page of the first byte.

Each accepted request holds one of 64 request slots until it leaves. A
function may hold at most ``SLOT_LIMIT`` slots. ``dma_room`` is a registered
output. Bit *f* is set in a cycle when function *f* holds fewer slots than
its limit and a slot is free, counting every request accepted and every
request that left up to the cycle before. A request of function *f*
transfers at an edge where ``s_dma_valid``, ``s_dma_ready`` and
``dma_room[f]`` are all high. A request presented while its function has no
room therefore waits on the port, and every other function waits behind it,
so the DMA side presents a request only for a function whose bit is set.
Once that bit is set it stays set until the request transfers, unless
software lowers ``SLOT_LIMIT``.

``s_dma_ready`` is registered and depends on no input of the same cycle. It
says only that the pipeline entry is free for a request (see
`Lookup pipeline`_), and it is low only in a cycle whose entry is given to
an internal operation or left empty after a fill, and during reset. It never
depends on a fault or on the fault log.

A tag names one request of the whole DMA side, across functions. A tag is in
use from the handshake of its request on ``s_dma`` until the request's
``m_abort`` handshake, the ``m_dma`` handshake of a forwarded write, or the
``s_cpl`` of a forwarded read, and the DMA side never presents a request
with a tag in use. The tag may be presented again from the cycle after.

Forwarded requests, ``m_dma``, and aborts, ``m_abort``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every accepted request leaves exactly once, either forwarded on ``m_dma`` or
aborted on ``m_abort``, and its slot is free from the cycle after. Each port
carries at most one request a cycle, and the two ports may each carry one in
the same cycle. Each port serves the requests that are ready for it in round
robin over the request slots. A forwarded request carries every field it
came with except the address, the address type and the no-snoop attribute
(see `Translation`_). An aborted request carries its fault code, and its
fault is logged (see `Fault log`_).

The transaction layer sends posted requests and messages on the link in the
order of their handshakes on ``m_dma`` (writes), ``m_inv_cpl`` and
``m_prq``. An invalidation completion therefore pushes every write that was
forwarded before it.

Read completions, ``s_cpl``
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The DMA side reports every forwarded read, translated or not, exactly once on
``s_cpl`` after its completion has ended, with all its data or with an
error. The report comes in a cycle after the read's ``m_dma`` handshake. The
block takes ``s_cpl`` in every cycle, and it ignores a report whose tag has
no forwarded read waiting for one.

Host message ports
~~~~~~~~~~~~~~~~~~

Translation requests are non-posted, and the transaction layer ends every
one with exactly one completion on ``s_ats_cpl``. When the host does not
answer, that completion carries the transaction layer's own
completion-timeout status. The transaction layer gives a completion the tag
and function of the translation request it answers, routing it by
requester, because a completion that named another function whose slot has
the same tag outstanding would be taken as that slot's answer. The
transaction layer is reset together with the block.

``s_ats_cpl_ready``, ``s_inv_ready`` and ``s_prg_ready`` are high in every
cycle outside reset. In particular an invalidation request is never held
back by a drain, because a read's completion data may not pass a posted
request on the link and a drain may wait for such a read. Translation
requests and page requests that are ready to be sent may be sent in any
order.

Register port, ``s_apb``
~~~~~~~~~~~~~~~~~~~~~~~~

``s_apb`` is an APB4 completer with ``psel``, ``penable``, ``pwrite``,
``paddr`` (12 bits), ``pwdata`` (32), ``pstrb`` (4), ``pprot`` (3),
``pready``, ``prdata`` (32) and ``pslverr``, each with the prefix ``s_apb_``.
``pready`` is high in every cycle outside reset, so every transfer takes the
two cycles of its setup and access phases. A read returns the register as it
was in the setup phase. A write updates the register at the end of the
access phase, and only the bytes whose ``pstrb`` bit is set are written,
which for a W1C bit means that the bit is cleared only when its byte is
strobed. A write of ``FAULT_POP`` or ``FAULT_DROPS`` acts whatever ``pstrb``
holds. ``pprot`` is ignored. An access to an offset that is not in the
register map, or with ``paddr[1:0]`` not zero, completes with ``pslverr``
high, has no effect, and reads as 0. Other writes to read-only registers
and fields are ignored without an error.

A register written at the end of cycle *a* is seen by every operation from
cycle *a* + 1, and a request whose cycle 0 is *a* or earlier uses the old
value in its cycle 0.

Interrupt, ``irq``
~~~~~~~~~~~~~~~~~~

``irq`` is a level output. It is high while ``STATUS.FAULT_PENDING`` and
``IRQ_ENABLE.FAULT`` are both 1, or ``STATUS.OVERFLOW`` and
``IRQ_ENABLE.OVERFLOW`` are both 1. It follows a change of either register
within two cycles.

Requests and order
------------------

For two requests A and B of one function, with A accepted first, B leaves
(has its ``m_dma`` or ``m_abort`` handshake) in a later cycle than A when:

- both are writes,
- both are reads, or
- A is a write and B is a read.

A write may leave before an earlier read of its function. Requests of
different functions carry no order, so a hit of one function may leave
before a miss of another that was accepted earlier. An abort keeps the same
place in the order as a forward would, so the two ports together keep the
order above. A request is free to leave when no earlier request that it
must follow by these rules is still waiting.

Lookup pipeline
~~~~~~~~~~~~~~~

One pipeline carries the lookups of new requests and the block's internal
operations: fills of translations, replays of requests with a translation,
re-lookups of parked requests and of requests that gave up their
translation, and invalidation scans. One operation enters a cycle. Nothing
enters in the second cycle after a fill, whose entry is left empty for the
fill's write. The internal operations of one function enter at most once in
16 cycles while operations of other functions wait, and invalidation scans
enter at most every other cycle while lookups wait.

Translation
-----------

A request of a function whose ``FUNC_CFG.ATS_EN`` is 0 is forwarded with its
address unchanged, ``m_dma_translated`` 0 and ``m_dma_nosnoop`` 0, and uses
no translation. The other requests are translated from the cache.

A translation covers a naturally aligned range of 2\ :sup:`s` bytes, *s*
from 12 to 52, for one function and one set of PASID fields. It carries a
translated base and the bits R (read), W (write), X (execute), P
(privileged only), U (untranslated only) and N (no-snoop). The cache holds
translations of every size, and a request hits when a cached translation of
its function and PASID fields covers its page. The cache is finite, and a
fill may replace any cached translation, so a request may miss a page that
was filled before and not invalidated. When more than one cached
translation covers a page, any one of them may be used.

A translation allows a request when each of these holds:

- a read needs R and a write needs W,
- a request with ``s_dma_exec`` 1 needs X,
- a request with ``s_dma_priv`` 0 needs P to be 0.

A translation with R and W both 0 allows nothing and is called denied. A
request that a translation allows is forwarded. With U 0 its address is the
translated base with the low *s* bits of the request's address,
``m_dma_translated`` is 1 and ``m_dma_nosnoop`` is N. With U 1 the address
is unchanged, ``m_dma_translated`` is 0 and ``m_dma_nosnoop`` is 0, and the
host translates the request itself.

A request that hits, is allowed, and is free to leave is presented on
``m_dma`` no later than cycle 5 when ``m_dma`` carries nothing else. A
request of a function with ATS disabled meets the same limit.

Misses and translation requests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A request that misses needs a translation request, which asks for the
request's page with its function, PASID fields, privileged and execute
bits, and with no-write set for a read and clear for a write. The block has
32 translation slots. A slot is open from the request that takes it until
its last waiting request has been replayed or aborted, and a timed-out slot
stays open until its completion arrives. A slot waits for a completion from
each ``m_ats_req`` handshake until that completion arrives, and it counts
against its function's cap while it is open.

A request that needs a translation joins an open slot that is neither stale
(see `Invalidation`_) nor timed out and is still taking joins, when the
slot's function, PASID fields, page, privileged bit, execute bit and
no-write bit equal its own. A write therefore never joins a read's
translation request, and a read never joins a write's. Otherwise the request
takes a free slot when its function holds fewer open slots than
``XLATE_CAP`` and no parked request of a function under its cap is waiting
for a slot. If it cannot, it parks. Parked requests are looked up again in
round robin, and a parked request may then hit, join a slot or take one.

A translation tag holds the slot number in bits 4:0 and a generation in bits
9:5, which advances each time the slot sends a translation request. Which
free slot is taken, and the generation a slot starts from after reset, are
not specified. The only rule is that a translation request never carries
the tag of another that still waits for its completion. A completion matches the slot
that waits for a completion with the completion's ``s_ats_cpl_tag`` and
``s_ats_cpl_func``.

Translation completions
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Completion status (``s_ats_cpl_status``)
   :header-rows: 1

   * - value
     - status
     - outcome for the requests waiting on the slot
   * - 0
     - success
     - the translation is filled and the requests are replayed
   * - 1
     - unsupported request
     - abort with XLATE_UR
   * - 4
     - completer abort
     - abort with XLATE_CA
   * - 7
     - completion timeout, from the transaction layer
     - abort with XLATE_CT
   * - other
     - malformed
     - abort with XLATE_MALFORMED

The data fields of a completion are used only with status success. Such a
completion is malformed, and its requests abort with XLATE_MALFORMED, when
any of these holds:

- ``s_ats_cpl_size`` is below 12 or above 52,
- ``s_ats_cpl_page`` is not aligned to the size (bits *s*\ -13 to 0 not
  zero),
- ``s_ats_cpl_page`` bits 51:40 are not zero, because translated addresses
  have 52 bits,
- ``s_ats_cpl_rsvd`` is not zero.

A completion is handled in this order. A completion that matches no slot is
dropped and logged as CPL_UNEXPECTED. A completion for a slot that has timed
out (see `Translation timeout`_) is dropped without a record. A completion
for a slot that is stale is dropped whatever its status, and the slot asks
again (see `Invalidation`_). A completion for a slot of a function whose ATS
is disabled is dropped (see `ATS disable`_). Otherwise the status and the
checks above decide. A completion that aborts its requests fills nothing.

A successful completion describes the range of 2\ :sup:`s` bytes that
contains the slot's page, with translated base ``s_ats_cpl_page`` and the
permission bits of the completion. The translation is filled into the cache
unless it is denied, and each waiting request is then replayed with it. A
replay never misses. Fills are made in the order of their completions'
handshakes. A fill replaces every cached translation of the same function
and PASID fields that covers the slot's page, so a page is never cached
twice by fills. A denied translation is never cached, so the host need not
invalidate a page that it makes present.

A replayed request that the translation allows is forwarded. One that it does
not allow needs a page request when its function has PRI enabled
(``FUNC_CFG.PRI_EN`` 1 and ``FUNC_CFG.PRQ_ALLOC`` not 0) and it has not had
a page request before. Otherwise it aborts with PERMISSION.

Hits that are not allowed
~~~~~~~~~~~~~~~~~~~~~~~~~

A request whose lookup hits a translation which does not allow it needs a
translation request of its own, exactly as if it had missed (an upgrade).
The usual case is a write to a page cached read-only. Until the upgrade's
completion is filled, other requests keep using the cached translation, and
the fill of the upgrade then replaces it. Only replays decide between a page
request and an abort.

Translation timeout
~~~~~~~~~~~~~~~~~~~

A slot times out when it has waited for a completion ``XLATE_TIMEOUT`` cycles
after its ``m_ats_req`` handshake. The timeout fires no earlier than that and
at most 64 cycles later, or within 64 cycles of a write of
``XLATE_TIMEOUT`` that puts the limit in the past. Its waiting requests then
abort with XLATE_TIMEOUT. The slot stays open, and counted against its
function's cap, until its completion arrives, and that completion fills
nothing. An ``XLATE_TIMEOUT`` of 0 disables the timeout.

Page requests
~~~~~~~~~~~~~

A request that needs a page request joins an open page request group when the
group's function, PASID fields, page, privileged bit, execute bit and kind
(read or write) equal its own. Otherwise the request takes a free group when
its function has fewer open groups than ``FUNC_CFG.PRQ_ALLOC`` and no
request of a function under its allocation is waiting for a group. If it
cannot, it waits, and waiting requests take groups in round robin. The block
has 32 groups. Each group is one page request on ``m_prq`` with
``m_prq_last`` 1, ``m_prq_read`` 1 and ``m_prq_write`` set for a write, so
a write group asks for read and write access. The page request group index
holds the group number in bits 4:0 and a generation in bits 8:5, which
advances each time the group is taken. As with translation tags, which group
is taken is not specified.

A group waits for a response from its ``m_prq`` handshake. A response
matches the group that waits for a response with the response's
``s_prg_index`` and ``s_prg_func``. A response that matches no group, or
whose PASID fields differ from the group's, is dropped and logged as
PRG_UNEXPECTED, and the group goes on waiting. A matching response closes
the group and decides for every request that joined it:

.. list-table:: Page group response code (``s_prg_code``)
   :header-rows: 1

   * - value
     - response
     - outcome
   * - 0
     - success
     - each request is looked up again, and every open translation slot of
       the group's function, PASID fields and page takes no more joins
   * - 1
     - invalid request
     - each request aborts with PRQ_INVALID
   * - 15
     - response failure
     - each request aborts with PRQ_FAILURE, and the function's
       ``FUNC_CFG.PRI_STOPPED`` is set
   * - 2 to 14
     - reserved
     - as response failure

After a success, a request that hits a translation that allows it is
forwarded, and otherwise it sends a new translation request. The translation
requests sent before the response are not joined, because they may carry
the answer from before the page was made present. A request whose replay
after its page request does not allow it aborts with PERMISSION.

A group that has waited ``PRQ_TIMEOUT`` cycles for a response times out,
within the same window as a translation slot. Its requests abort with
PRQ_TIMEOUT, the group is freed, and the function's ``FUNC_CFG.PRI_STOPPED``
is set. A late response then finds no group with its index, because the
function can open no group until software clears the status. A
``PRQ_TIMEOUT`` of 0 disables the timeout.

PRI stopped and PRI disabled
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

While ``FUNC_CFG.PRI_STOPPED`` of a function is 1, every request of the
function that needs a page request aborts with PRI_STOPPED, including one
that waits for a free group, and the block sends no page request for it.
Groups that were already open stay open and end by their response or
timeout. Software clears the status by writing 1 to it, and must do so only
when the host holds no page request of the function and none of its
responses is on the link (a PRI reset), because a response that arrives
after its group's index has been taken again by the same function would be
matched to the new group.

When software disables a function's PRI (``PRI_EN`` 0 or ``PRQ_ALLOC`` 0),
its requests that wait for a free group abort with PERMISSION. Its open
groups end by their response or timeout as before.

Invalidation
------------

An invalidation request removes cached translations of one function. Its
range is the naturally aligned block of 2\ :sup:`size` bytes that contains
``s_inv_page``: address bits below the size are ignored, a size below 12 is
taken as 12, and a size of 63 covers every address. A cached translation is
removed when its range overlaps the request's range and its PASID fields
match:

.. list-table:: PASID match of an invalidation
   :header-rows: 1

   * - ``s_inv_all_pasids``
     - ``s_inv_pasid_valid``
     - translations removed
   * - 1
     - any
     - every translation of the function in the range, with or without a
       PASID
   * - 0
     - 1
     - translations whose PASID fields equal the request's
   * - 0
     - 0
     - translations without a PASID

The block may remove more than a request asks for.

Open translation slots
~~~~~~~~~~~~~~~~~~~~~~

An invalidation request also acts on every open translation slot of its
function whose PASID fields match:

- a slot whose page lies in the range is marked stale,
- any other such slot whose completion has not yet been filled is marked
  clipped.

A slot can be marked until its last replay has read it. A stale slot fills
nothing and takes no joins, and its completion is dropped whatever its
status. Once its completion has arrived, and no fill or replay of it is still
in the pipeline, a stale slot with requests still waiting on it sends a new
translation request for its page, with its generation advanced. It is then
no longer stale, takes joins again, and times out from the new handshake. It
never asks again before its completion has arrived, because that completion
would match the new request. A request whose replay read the slot before it
was marked keeps the translation it carries.

A clipped slot fills and replays only the 4 KiB page it asked for: a larger
translation is cut to that page, with the translated base moved by the
page's offset within the range. A translation of a page the invalidation
removed therefore never enters the cache from a completion that the
invalidation may have passed.

Queue and overflow
~~~~~~~~~~~~~~~~~~

The invalidation queue has 32 places. An accepted invalidation request keeps
its place until its completion has been sent. A request that finds every
place taken, by queued, applied or draining requests, is still accepted. Its
invalidation tag is recorded for its function, and it belongs to the first
batch taken after its acceptance (see below), which also removes every
translation of that function and marks every open translation slot of the
function stale. Overflow never loses an invalidation tag and never holds
``s_inv``.

Batches and the drain
~~~~~~~~~~~~~~~~~~~~~

The block takes every queued request into one batch. A batch applies its
requests to the cache and to the translation slots, and makes one pass over
the whole cache for all the functions that it removes whole (overflowed
functions and ATS disables). Its drain starts once it has been applied and
the drain of the batch before it has ended, and it waits until every request
that took its translation before the drain started has left, and every such
read that was forwarded has had its ``s_cpl``. The next batch is taken from
the queue once the drain of the batch before it has started, and it may be
applied during that drain.

A request that took its translation before a drain started, and is not free
to leave when the drain starts or when its lookup or replay ends after
that, gives up the translation. A request that gave up is looked up again
once it is free to leave, so the drain never waits for it. A request whose
translation does not allow it holds no translation once that is decided.
A drain therefore waits only for requests that are free to leave and will
be forwarded, and for forwarded reads. It never waits for a translation
completion or a page response, because the host may hold those back until
it has the invalidation completion.

Completion
~~~~~~~~~~

When a batch's drain has ended, the block sends one completion on
``m_inv_cpl`` for each function that has requests in the batch, with the
invalidation tag of each of those requests set in ``m_inv_cpl_itags``.
Completions of one function are sent in the order of their batches, and
completions of different functions in any order. A function that reuses an
invalidation tag before its completion gets both requests answered by one
completion that carries the bit once, or by two, one for each batch.

When the completion of an invalidation request I has its handshake on
``m_inv_cpl``, these hold for every request of I's function whose page lies
in I's range and whose PASID fields I matches, and for every translation of
that page that the host sent before I:

- no such request has its ``m_dma`` handshake with that translation in the
  same or a later cycle,
- every such read forwarded with it had its ``s_cpl`` in an earlier cycle.

This includes a translation whose completion I passed on the link, whether
that completion arrives before or after I is applied. A translation that the
host sent after I is not affected by I. A page request or a PERMISSION abort
decided on a translation that I removed may still follow I's completion,
because neither uses the translation.

A single-page invalidation request accepted while no batch is in progress,
with nothing to drain and ``m_inv_cpl_ready`` high, has its completion
presented on ``m_inv_cpl`` no later than 16 cycles after its handshake.

ATS disable
~~~~~~~~~~~

A write that changes ``FUNC_CFG.ATS_EN`` from 1 to 0 starts a flush of the
function: the first batch taken after the write removes every cached
translation of the function and marks every open translation slot of the
function stale, as for an overflowed request, but sends no completion for
it. ``FUNC_CFG.FLUSH_BUSY`` is 1 from the write until that batch has been
applied, and does not wait for its drain. A write that sets ``ATS_EN`` while
``FLUSH_BUSY`` is 1 leaves ``ATS_EN`` at 0.

The enable is read each time a request enters the lookup pipeline. A request
that enters after the write is forwarded untranslated. A request that already
holds a translation may still be forwarded with it. While the function's ATS
is disabled, its slots send no translation request, except one already
presented on ``m_ats_req``, which completes its handshake. A slot that waits
for no completion ends, and one that waits drops its completion when it
arrives and then ends, without asking again as a stale slot otherwise does.
The requests waiting on those slots, and those waiting for a free
page request group, are looked up again and forwarded untranslated. Groups
already open end by their response or timeout, and a success sends their
requests to be looked up again. Software that needs no translated request of
the function after the disable must stop the function's DMA first.

Faults
------

Every accepted request ends exactly once: forwarded on ``m_dma``, or aborted
on ``m_abort`` with a fault. Every abort, and every dropped completion or
response listed below, is one fault, which is recorded, merged into a
record, or dropped and counted (see `Fault log`_).

Fault codes
~~~~~~~~~~~

.. list-table:: Fault codes
   :header-rows: 1

   * - code
     - name
     - cause
   * - 1
     - XLATE_UR
     - translation completion with status unsupported request
   * - 2
     - XLATE_CA
     - translation completion with status completer abort
   * - 3
     - XLATE_CT
     - translation completion with the transaction layer's
       completion-timeout status
   * - 4
     - XLATE_MALFORMED
     - malformed translation completion
   * - 5
     - XLATE_TIMEOUT
     - no translation completion within ``XLATE_TIMEOUT``
   * - 6
     - PERMISSION
     - access not allowed, and no page request is possible or one was
       already made
   * - 7
     - PRQ_INVALID
     - page group response invalid request
   * - 8
     - PRQ_FAILURE
     - page group response failure
   * - 9
     - PRQ_TIMEOUT
     - no page group response within ``PRQ_TIMEOUT``
   * - 10
     - PRI_STOPPED
     - a page request is needed while the function's PRI is stopped
   * - 11
     - CPL_UNEXPECTED
     - translation completion that matches no slot
   * - 12
     - PRG_UNEXPECTED
     - page group response that matches no group, or whose PASID fields
       differ

Codes 1 to 10 are request faults and appear on ``m_abort_code``. Codes 11 and
12 are message faults and have no request.

Fault log
~~~~~~~~~

The block keeps a queue of 16 fault records. Software reads the oldest record
through ``FAULT_REC0`` to ``FAULT_REC3`` and removes it by writing
``FAULT_POP``. Record word *k* is bits 32\ *k*\ +31 to 32\ *k* of the
record.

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
     - faults merged into this record after the first, up to 255
   * - 21:16
     - FUNC
     - function
   * - 22
     - PASID_VALID
     - request's PASID valid bit, or the response's for PRG_UNEXPECTED
   * - 23
     - WRITE
     - the request was a write
   * - 24
     - PRIV
     - request's privileged bit
   * - 25
     - EXEC
     - request's execute bit
   * - 30:26
     -
     - 0
   * - 31
     - VALID
     - the window shows a record (reads of the window only)
   * - 51:32
     - PASID
     - request's PASID, or the response's for PRG_UNEXPECTED
   * - 63:52
     -
     - 0
   * - 73:64
     - TAG
     - request faults: the DMA tag; CPL_UNEXPECTED: the translation tag;
       PRG_UNEXPECTED: the group index
   * - 75:74
     -
     - 0
   * - 127:76
     - PAGE
     - request faults: the request's page address; message faults: 0

Record fields that do not apply to a fault are 0. A request fault arises in
the cycle of its ``m_abort`` handshake, and a message fault in the cycle its
completion or response is accepted. The log takes every fault of a cycle, in
the order request fault, CPL_UNEXPECTED, PRG_UNEXPECTED, and a ``FAULT_POP``
of the same cycle acts before them.

A fault with the same CODE, FUNC and PAGE as the newest record in the queue
is merged into it by incrementing REPEAT, and its other fields are not
recorded. A record whose REPEAT is 255 takes no more merges. A record is
closed to merges from the setup phase of a read of ``FAULT_REC0`` that shows
it, and a fault in that cycle takes a new record, so a record that software
has read never changes before it is removed. A fault that is not merged
takes a new record. When all 16 records are taken, the fault is dropped,
``FAULT_DROPS`` counts it and ``STATUS.OVERFLOW`` is set. A full log never
holds a port, a slot or the lookup pipeline.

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
     - STATUS
     - RO, W1C
     - 0
     - bit 0 OVERFLOW (W1C), bit 1 FAULT_PENDING (RO, the fault queue is
       not empty), bit 2 INV_BUSY (RO, an invalidation request is queued,
       applied or draining), bits 12:8 FAULT_COUNT (RO, records in the
       queue, 0 to 16)
   * - 0x008
     - IRQ_ENABLE
     - RW
     - 0
     - bit 0 FAULT, bit 1 OVERFLOW
   * - 0x00C
     - FAULT_DROPS
     - RO, any write clears
     - 0
     - faults dropped, saturating at 0xFFFFFFFF
   * - 0x010
     - SLOT_LIMIT
     - RW
     - 16
     - bits 6:0, request slots a function may hold; 0 acts as 1 and values
       above 64 as 64
   * - 0x014
     - XLATE_CAP
     - RW
     - 8
     - bits 5:0, translation slots a function may hold open; 0 acts as 1
       and values above 32 as 32
   * - 0x018
     - XLATE_TIMEOUT
     - RW
     - 0x00010000
     - translation timeout in cycles, 0 disables
   * - 0x01C
     - PRQ_TIMEOUT
     - RW
     - 0x00400000
     - page request timeout in cycles, 0 disables
   * - 0x020
     - FAULT_REC0
     - RO
     - 0
     - record bits 31:0 of the oldest record
   * - 0x024
     - FAULT_REC1
     - RO
     - 0
     - record bits 63:32
   * - 0x028
     - FAULT_REC2
     - RO
     - 0
     - record bits 95:64
   * - 0x02C
     - FAULT_REC3
     - RO
     - 0
     - record bits 127:96
   * - 0x030
     - FAULT_POP
     - WO
     - 0
     - any write removes the oldest record, none when the queue is empty
   * - 0x040
     - PRI_STOPPED_LO
     - RO
     - 0
     - bit *f* is ``FUNC_CFG[f].PRI_STOPPED`` for functions 0 to 31
   * - 0x044
     - PRI_STOPPED_HI
     - RO
     - 0
     - the same for functions 32 to 63
   * - 0x400 + 4\ *f*
     - FUNC_CFG[*f*]
     - RW, RO, W1C
     - 0
     - bit 0 ATS_EN, bit 1 PRI_EN, bits 13:8 PRQ_ALLOC (RW); bit 16
       PRI_STOPPED (W1C); bit 17 FLUSH_BUSY (RO)

The fault window reads as 0 while the queue is empty. Bits outside the
listed fields read as 0 and ignore writes. ``FUNC_CFG.PRQ_ALLOC`` is the
number of page request groups the function may hold open, and values above
32 act as 32. A write to ``SLOT_LIMIT``, ``XLATE_CAP`` or ``PRQ_ALLOC`` below
a function's present use takes nothing away, and the function takes no more
until its use falls below the new value. A change of a timeout register
applies to the slots and groups already open.

Reset
-----

The block has one clock domain and one reset. In every cycle in which
``rst_n`` is low, ``s_dma_ready``, every bit of ``dma_room``,
``m_dma_valid``, ``m_abort_valid``, ``m_ats_req_valid``,
``s_ats_cpl_ready``, ``s_inv_ready``, ``m_inv_cpl_valid``, ``m_prq_valid``,
``s_prg_ready``, ``s_apb_pready`` and ``irq`` are low, whatever their
registers hold, so no port transfers, and ``s_cpl`` is ignored. Reset empties
every request slot, translation slot, page request group, cache entry,
invalidation queue and batch and the fault queue, and sets every register to
its reset value, so ATS and PRI are disabled for every function. Requests
accepted before reset are lost without an ``m_dma`` or ``m_abort``
handshake and without a record. Invalidation requests accepted before reset
get no completion.

The transaction layer is reset together with the block, so no translation
completion or page group response arrives for a request sent before reset,
and the block keeps no record of them. In the first cycle with ``rst_n``
high, ``s_dma_ready``, every bit of ``dma_room``, ``s_ats_cpl_ready``,
``s_inv_ready``, ``s_prg_ready`` and ``s_apb_pready`` are 1, so a request,
an invalidation, a completion, a response and an APB access may all
transfer in that cycle.

Performance
-----------

.. list-table:: Targets
   :header-rows: 1

   * - figure
     - target
   * - forwarded requests per cycle, all hits (4 KiB and large pages), 64
       functions, ``m_dma`` always ready
     - at least 0.95
   * - translation completions per cycle, every request a miss to a
       distinct page, 64 functions, 500-cycle translation round trip
     - at least 0.05
   * - hit throughput of the other functions lost to one function whose
       every request is denied with PRI disabled, or whose page requests
       are never answered, or whose every request misses a distinct page,
       with the fault log full and a 100-cycle translation round trip
     - at most 10%
   * - hit throughput lost to single-page invalidations arriving one every
       32 cycles
     - at most 10%

The two loss figures are measured with 64 functions taking turns at
``s_dma`` in round robin, against the same run with the turns of the hostile
function, or the invalidations, left out. The hit and invalidation latencies
are given in `Translation`_ and `Completion`_.

Bounds
------

The bounds below hold in every run. They use these quantities, measured over
the run:

.. list-table::
   :header-rows: 1

   * - symbol
     - meaning
   * - *T*\ :sub:`x`
     - ``XLATE_TIMEOUT``, or *L* when it is 0
   * - *T*\ :sub:`p`
     - ``PRQ_TIMEOUT`` (the request bound does not hold while it is 0)
   * - *L*
     - longest time from an ``m_ats_req`` handshake to the ``s_ats_cpl``
       handshake with its tag and function
   * - *W*
     - longest run of cycles in which one of ``m_dma``, ``m_abort``,
       ``m_ats_req`` and ``m_prq`` has valid high and ready low
   * - *W*\ :sub:`d`
     - the same for ``m_dma`` and ``m_inv_cpl`` alone
   * - *R*
     - longest time from a read's ``m_dma`` handshake to its ``s_cpl``
   * - *S*, *C*, *G*
     - ``SLOT_LIMIT``, ``XLATE_CAP`` and the function's ``PRQ_ALLOC``, after
       the rules for 0 and large values (*G* at least 1 where a page
       request is made)
   * - *i*\ (Q)
     - number of events between Q's acceptance and its end that reach Q's
       page: invalidation requests whose range and PASID fields cover it,
       overflowed invalidation requests of Q's function, and clears of its
       ``ATS_EN``
   * - *n*\ :sub:`1`, *n*\ :sub:`2`
     - number of queued (not overflowed) invalidation requests in the batch
       that has been taken but has not started its drain when an
       invalidation request is accepted (0 if none), and in the request's
       own batch, each at most 32

Requests
~~~~~~~~

A request makes at most 3 + *i*\ (Q) translation requests of its own and at
most one page request. Without invalidations, a request makes at most one
translation request before its page request and one after it, and giving
up a translation at a drain, which happens at most once because the request
is then free to leave, adds at most one more.

A request Q accepted in cycle *t*\ :sub:`Q` ends, on ``m_dma`` or
``m_abort``, by cycle *E*\ (Q):

::

   P    = 32 S + 64
   A_x  = (ceil(S / C) + 2) * (L   + 2 W + 1024)
   A_p  = (ceil(S / G) + 2) * (T_p + 2 W + 1024)
   own  = (3 + i(Q)) * (T_x + A_x + P) + (T_p + A_p + P) + 2 P + 64 (W + 1)
   E(Q) = max(t_Q, E_prev(Q)) + own

where *E*\ :sub:`prev`\ (Q) is the latest end cycle of the requests of Q's
function that Q must follow (see `Requests and order`_), or 0 if there are
none. *P* bounds the wait for one pass through the lookup pipeline,
*A*\ :sub:`x` the wait for a translation slot and the send of its request,
*A*\ :sub:`p` the same for a page request group, and the last term the wait
on ``m_dma`` or ``m_abort``. For a function without PRI the page request
term is left out, and a request of a function with ATS disabled at its
lookup ends within *P* + 64 (*W* + 1) cycles of *max*\ (*t*\ :sub:`Q`,
*E*\ :sub:`prev`\ (Q)).

Invalidations
~~~~~~~~~~~~~

An invalidation request accepted in cycle *t* has the ``m_inv_cpl``
handshake that carries its tag by cycle *E*\ :sub:`inv`, and a flush started
by a write of ``ATS_EN`` in cycle *t* ends (``FLUSH_BUSY`` falls) by cycle
*E*\ :sub:`flush`:

::

   D       = 64 (W_d + 1) + R + 64
   E_inv   = t + 1024 (n_1 + n_2 + 2) + 3 D + 192 (W_d + 1) + 64
   E_flush = t + 1024 (n_1 + n_2 + 2) + 2 D + 64

with *n*\ :sub:`2` counting the batch that applies the flush. Both bounds
depend only on the stalls of ``m_dma`` and ``m_inv_cpl`` and on read
completions, and not on any translation completion or page response.

Outcomes where operations meet
------------------------------

.. list-table::
   :header-rows: 1

   * - operations
     - outcome
   * - two requests of different functions
     - order free
   * - a write and an earlier read of one function
     - order free
   * - a read and an earlier write, or two requests of one kind, of one
       function
     - the later one leaves in a later cycle
   * - lookup and an invalidation of its page
     - a lookup that reads the cache before the invalidation clears the
       entry may use it, and the completion then waits for that request as
       in `Completion`_; a later lookup misses
   * - lookup that reads the cache just before an invalidation clears the
       entry, behind an earlier request that waits on the host
     - the lookup uses the entry and gives up the translation when its
       result reaches its slot; the completion does not wait for it
   * - replay and an invalidation of its page
     - a replay that reads its slot before the slot is marked stale carries
       the translation and the completion waits for it; a later one waits
       for the slot to ask again
   * - fill and an invalidation of its page
     - an invalidation applied before the fill writes marks the slot stale
       and the fill writes nothing; one applied after removes the filled
       entry
   * - fill of a large translation and an invalidation of another page in
       its range
     - the slot is clipped and fills its own 4 KiB page only, or the
       invalidation removes the filled translation
   * - invalidation between a fill and the replays of its slot
     - the filled entry is removed; replays that read the slot after it is
       marked stale wait for it to ask again, and the completion waits for
       the earlier ones
   * - two fills of one page
     - made in the order of their completions; the later replaces the
       earlier
   * - completion and an invalidation that passed it on the link
     - if the invalidation was applied first, the slot is stale, the
       completion is dropped and the slot asks again; otherwise the
       completion fills and the invalidation's completion waits for the
       requests replayed with it; the testbench allows both
   * - completion of any status for a stale slot
     - dropped without an abort; the slot asks again with a new tag for the
       requests still waiting on it
   * - duplicate of a completion that a stale slot dropped
     - CPL_UNEXPECTED, because the slot asked again with a new tag
   * - completion and its slot's timeout
     - a completion accepted before the timeout fires is used; a later one
       ends the slot, fills nothing and is not logged; in the 64 cycles of
       the timeout window either may happen
   * - completion with a tag and function that no slot waits for,
       including one for a request not yet sent
     - dropped, CPL_UNEXPECTED
   * - page response and its group's timeout
     - a response accepted before the timeout fires is used; a later one is
       dropped as PRG_UNEXPECTED
   * - page response with an index that no group waits for, or another
       PASID
     - dropped, PRG_UNEXPECTED
   * - write that misses while a read's translation request for the page
       is open
     - the write does not join it and opens a slot with no-write 0
   * - read that misses while a write's translation request for the page
       is open
     - the read does not join it and opens a slot with no-write 1
   * - write that hits a read-only translation
     - upgrade: a new translation request with no-write 0, whose fill
       replaces the entry
   * - write that hits a read-only translation after its page request
       succeeded
     - a new translation request; an abort only if its replay does not
       allow it
   * - read and a write needing a page request for one page
     - two groups, one asking for read and one for read and write
   * - parked request and a new miss, a free slot
     - the parked request takes it while its function is under its cap
   * - invalidation and a request that waits behind an earlier request
       waiting on a page request or a translation
     - the request gives up its translation and is looked up again when it
       is free to leave; the completion does not wait for it
   * - invalidation and a request waiting on a page request
     - the request holds no translation and is not waited for
   * - invalidation and an open page request group of its page
     - the group is not affected
   * - invalidation and a forwarded read of its page without ``s_cpl``
     - the completion waits for the ``s_cpl``
   * - invalidation that finds the queue full
     - accepted; its function is removed whole by the first batch taken
       after it, which also completes it
   * - batch applied while the batch before it drains
     - its drain starts when that drain ends, and the requests that are not
       free to leave then give up their translations
   * - invalidation completions of different functions
     - order free
   * - two invalidation requests with one tag of one function
     - answered by one completion with the bit set once, or by two
   * - ATS disabled with requests in flight
     - as in `ATS disable`_
   * - ATS disabled while a translation request is presented on
       ``m_ats_req``
     - the request is sent, its completion is dropped, and its requests
       are forwarded untranslated
   * - ATS enabled again while ``FLUSH_BUSY`` is 1
     - the write leaves ``ATS_EN`` at 0
   * - ``FUNC_CFG`` write that leaves ``ATS_EN`` at 0
     - no flush
   * - request transfer in the cycle after an APB write of its function's
       ``ATS_EN``
     - uses the new value; a transfer in the write's own cycle uses the old
   * - PRI_STOPPED set with requests waiting for a free group
     - they abort with PRI_STOPPED
   * - PRI disabled with requests waiting for a free group
     - they abort with PERMISSION
   * - PRI_STOPPED cleared with groups of the function open
     - no effect on them
   * - timeout register lowered below the time a slot or group has waited
     - it times out within 64 cycles of the write
   * - fault and the newest record, equal CODE, FUNC and PAGE
     - merged, unless REPEAT is 255 or the record has been shown by a read
       of ``FAULT_REC0``
   * - fault with the queue full
     - merged if it can be, otherwise dropped and counted
   * - several faults in one cycle
     - all taken, in the order request fault, CPL_UNEXPECTED,
       PRG_UNEXPECTED
   * - ``FAULT_POP`` and a fault in the same cycle
     - the pop acts first
   * - write of ``FAULT_DROPS`` and a dropped fault in the same cycle
     - the counter becomes 1
   * - write of 1 to ``STATUS.OVERFLOW`` and a dropped fault in the same
       cycle
     - the bit stays set
   * - reset and outstanding translation requests, page requests or
       invalidations
     - forgotten; no completion or response comes for them, and no
       invalidation completion is sent
   * - reset and a request presented in the cycle ``rst_n`` falls
     - not accepted
   * - APB write of a register and an internal operation that reads it
     - the operation sees the old or the new value, whichever the cycle gives
