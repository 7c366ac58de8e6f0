Address translation cache test plan
===================================

The translation cache is to be verified by two unit benches, a top-level
suite and a system suite, all under ``dv/atc``. None of them exists yet,
because the block has no RTL, and every bench, test, cover point and proof
below is planned. The tests and the reference model are written from the
interface specification, and where they and the RTL disagree the
specification decides which is fixed.

The unit bench of the request tracker (``unit/req``) drives ``sk_atc_req`` at
its ports and unit channels, with the pipeline results, translation slot and
page request outcomes, scans and epochs played by the bench. The unit bench
of the invalidation unit (``unit/inv``) drives ``sk_atc_inv`` with ``s_inv``,
``m_inv_cpl`` back-pressure, scan grants and the busy inputs of the drain. The
other units are checked only through the block.

The suites (``top`` and ``sys``) drive ``sk_atc`` through these models:

- A DMA model that issues requests from 64 functions, obeys ``dma_room``,
  uses every tag at most once at a time, checks stream order and exactly-once
  endings, and reports each forwarded read on ``s_cpl`` 50 to 500 cycles
  after its ``m_dma`` handshake.
- A host model that answers translation requests from a page-table image
  with 100 to 1,000 cycles of latency and out of order. It can deny, fail,
  and send malformed, late, duplicate and unexpected completions, send
  invalidations that pass its own earlier completions, and answer page
  requests late, never, or with failure. Every translation it sends gets its
  own translated page, so the address of each forwarded request names the
  translation it used.
- An APB driver, and the reference model package, a set of functions that
  give the expected outcome of every request, completion, response and
  register access from the specification.

A scoreboard checks every forwarded and aborted request, translation request,
page request, invalidation completion and fault record against the reference
model. These invariants are checked in every test:

- Every accepted request ends exactly once, on ``m_dma`` or ``m_abort``, in
  stream order.
- At each ``m_inv_cpl`` handshake, no later ``m_dma`` uses a translation that
  the completed invalidations removed, every read forwarded with one has had
  its ``s_cpl``, and no completion that they passed on the link fills the
  cache or carries a request forwarded later.
- Every request ends and every invalidation completes within the bounds of
  the specification, computed from the run's own measured stalls and
  latencies.

Every test runs from a fixed seed, from a random initial state, with the
bound checkers of ``dv/sva`` and the block's own assertions, on the simulator
and under Verilator. The coverage run is to build every bench with line and
branch coverage and with the covergroups of ``dv/cov/sk_atc_cover.sv``, and
to reach 90% of the lines and branches of ``rtl/atc`` and every cover point
below.

Unit benches
------------

.. list-table::
   :header-rows: 1

   * - bench
     - what it checks
   * - ``req``
     - Slot taking and ``dma_room`` at the slot limit and with every slot
       busy, a request presented without room, stream links with slot numbers
       reused, writes passing reads and reads held behind writes, aborts and
       forwards interleaved within a function, the entry order (fills and
       scans, replays, re-lookups, the port), a scan at most every second
       cycle while others wait, the two cycles after a fill, the
       ``ATC_FAIR_INTERVAL`` limit per function, the parked slot chosen a
       cycle ahead, ``park_wait``, waiting slots offered a free group first,
       ``m_dma`` and ``m_abort`` round robin over waiting slots, the give-up
       of translations at a flip and of old results that land after it, the
       epoch and count bit of each tag and the read counters, abort and
       refresh masks, PRI_STOPPED aborts of slots in PAGE, outputs low during
       reset with ``s_dma_ready`` and every ``dma_room`` bit high in the
       first cycle after it, and resets in mid-traffic. Order
       and endings are checked against a model of the streams, not against
       the unit.
   * - ``inv``
     - ``s_inv_ready`` high in every cycle outside reset, the queue of 32 and
       the overflow vectors of three batches, the SCAN operations of a page
       range, of a range above 256 pages, of all PASIDs and of a function
       sweep, the flip at cycle 2 of the last SCAN, a drain that waits on
       each busy input, the next batch scanning during a drain and flipping
       in the cycle after that drain ends, queue places held until their
       completion is sent, an overflowed request placed in the first batch
       taken after it, completions merged by function and sent in batch
       order for each function, a reused ITag, ``ATS_EN`` cleared with its
       ``flush_done``, ``inv_busy``, and resets in mid-batch.

Top-level suite
---------------

Every test of ``top`` runs the block with the DMA model, the host model and
the APB driver, with back-pressure on every output unless the test measures
a figure.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``smoke``
     - Misses, fills, replays and hits of 4 KiB pages for a few functions,
       and the fields of each forwarded request.
   * - ``stream_order``
     - Reads and writes of several functions with hits, misses and aborts
       mixed. Writes keep their order, reads keep theirs, a read never passes
       an earlier write, and a write may pass an earlier read. Requests of
       different functions leave in any order.
   * - ``large_pages``
     - Translations of every size from 8 KiB to 2\ :sup:`52` bytes, hits
       under the size mask, a 4 KiB fill that replaces a covering large
       entry, and a lookup that hits in both arrays.
   * - ``permissions``
     - R, W, X and P against reads, writes, execute and privileged
       requests, U (untranslated, no-snoop clear) and N.
   * - ``ats_disabled``
     - Requests of a function with ``ATS_EN`` clear are forwarded untranslated
       and never ask the host.
   * - ``miss_join``
     - Requests with an equal key (function, PASID fields, page, privileged,
       execute and no-write) join one translation request. A read and a write
       of one page open a slot each, and requests that differ in any other
       field of the key do not join.
   * - ``write_upgrade``
     - A write to a page cached read-only asks with no-write clear, other
       requests keep using the entry meanwhile, and the fill replaces it.
   * - ``translation_cap``
     - A function at ``XLATE_CAP`` parks its misses, parked requests are
       looked up again, a freed slot goes to a parked request of a function
       under its cap before a new miss, and the clamping of 0 and large
       values.
   * - ``completion_errors``
     - Status 1, 4 and 7 abort the waiting requests with XLATE_UR, XLATE_CA
       and XLATE_CT. Every malformed form (size, alignment, reserved bits,
       address above bit 51, status 2, 3, 5 and 6) aborts them with
       XLATE_MALFORMED, and none of them fills. A denied success is replayed
       and never cached.
   * - ``completion_unexpected``
     - Completions with an unknown tag, a known tag and another function, a
       second completion for a tag, and one for a request presented on
       ``m_ats_req`` that has not had its handshake, each logged as
       CPL_UNEXPECTED.
   * - ``translation_timeout``
     - XLATE_TIMEOUT within its 64-cycle window, the slot held until its
       completion, a timeout of 0, and a timeout lowered below the time a
       slot has waited, which fires within 64 cycles of the write.
   * - ``page_requests``
     - A denied replay sends a page request, joins into one group, a read
       and a write of one page in two groups with the write's asking for read
       and write, a response code of each value from 0 to 15, success with a
       new translation, a write that hits a read-only entry after its page
       request succeeded and sends a new translation request, a second
       denial aborting with PERMISSION, ``PRQ_ALLOC`` of 0 and at its limit,
       a freed group taken by a waiting request before a new one, requests
       waiting for a group when PRI_STOPPED is set (PRI_STOPPED) and when PRI
       is disabled (PERMISSION), and PRI_STOPPED cleared after a PRI reset
       with groups open, which are not affected.
   * - ``page_response_unexpected``
     - Responses with an unknown index, another function, other PASID fields,
       and one for a page request presented on ``m_prq`` that has not had
       its handshake are logged as PRG_UNEXPECTED.
   * - ``page_request_timeout``
     - PRQ_TIMEOUT, PRI_STOPPED set, a timeout of 0, and a timeout lowered
       below the time a group has waited.
   * - ``invalidate``
     - Single pages, ranges up to 256 pages and above, all PASIDs, requests
       without a PASID, size 63, and sizes below 12, each followed by misses
       on exactly the removed translations.
   * - ``inv_completion``
     - Completions merged by function within a batch, in batch order for
       each function, and a completion presented no earlier than its drain.
   * - ``ats_disable``
     - ``ATS_EN`` cleared and ``FLUSH_BUSY`` until the flush batch has been
       applied, no completion for the flush, a write that sets ``ATS_EN``
       while ``FLUSH_BUSY`` is 1 and leaves it at 0, a ``FUNC_CFG`` write
       that leaves ``ATS_EN`` at 0 and starts no flush, and a request that
       transfers in the cycle of the write (old value) and in the cycle after
       it (new value).
   * - ``fault_log``
     - The record fields of every code, merging into the newest record,
       REPEAT at 255, no merge into a record read through ``FAULT_REC0``,
       a request fault, a CPL_UNEXPECTED and a PRG_UNEXPECTED in one cycle,
       taken in that order, ``FAULT_POP`` in the cycle of a fault, a full
       queue that merges or drops, a write of ``FAULT_DROPS`` and a write of
       1 to ``STATUS.OVERFLOW`` in the cycle of a drop.
   * - ``registers``
     - Reset values, read and write fields, W1C bits, PSLVERR on unmapped
       and misaligned offsets, the clamping of the limits, and writes of the
       limits and timeouts while internal operations read them, where the
       scoreboard accepts the old or the new value.
   * - ``irq``
     - ``irq`` as a level for each cause and enable, within two cycles of a
       change.
   * - ``reset_mid_traffic``
     - Reset with requests, translation requests, page requests and
       invalidations in flight, none of which gets an ending, response or
       completion, every output low while ``rst_n`` is low, and the block
       serving again after it.
   * - ``random``
     - Mixed traffic from 64 functions with hits, misses, denials, page
       requests, invalidations and every host error, on seeds 1 to 6.

System suite
------------

The tests of ``sys`` use the same models and aim at races, hostile functions
and hosts, resets and the target figures. A race that depends on internal
timing sweeps the second operation over every cycle offset of a window around
the first.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``inv_passes_cpl``
     - The host answers a translation request for page P, then changes P and
       sends an invalidation that passes the completion on the link. The
       slot is stale, the completion is dropped, a new translation request
       with a new tag follows it, and the invalidation completion waits for
       neither.
   * - ``inv_fill_replay``
     - Two requests wait on one slot, the completion fills, the first replay
       is forwarded, and an invalidation of P arrives, swept over the
       replays. The second request asks again, no replay carries the old
       translation after the completion, and the completion waits only for
       the first request to leave and, for a read, its ``s_cpl``.
   * - ``clipped_fill``
     - A miss of page P asks for a translation that the host answers with a
       2 MiB range, and an invalidation of another page of that range is
       applied before the fill and, swept over the same window, after it.
       Applied before, the slot fills and replays only P. Applied after, the
       filled translation is removed.
   * - ``last_scan_lookup``, ``last_scan_replay``
     - A lookup, and the last replay of a slot, one cycle behind the last
       scan of a batch for its page. The request takes the old epoch, and
       ``m_inv_cpl_valid`` stays low until its ``m_dma`` handshake and, for
       a read, its ``s_cpl`` (review A1).
   * - ``scan_behind_fill``, ``fill_behind_fill``
     - A scan one cycle behind a fill of the same page, and a read and a
       write of one page missing into two slots whose completions arrive
       together, so that the fills enter at *t* and *t* + 3. The page is not
       cached after the completion, is never cached twice, and ends with the
       later translation (review A2).
   * - ``cpl_after_timeout``, ``cpl_timeout_status``
     - A slot times out, its requests abort with XLATE_TIMEOUT, and a new
       miss of the same page takes another slot. The late completion frees
       the old slot and fills nothing, also after the generation has wrapped
       with other functions using the slot, and the same holds for the
       transaction layer's completion-timeout status (review A5).
   * - ``cpl_unknown_malformed``
     - Completions with an unknown tag and malformed ones among normal
       traffic.
   * - ``write_upgrade_race``, ``write_after_read_miss``,
       ``read_after_write_miss``
     - A write to a page cached read-only while reads hit it, a write that
       misses two cycles after a read of the page, which takes its own slot
       with no-write clear, and a read that misses two cycles after a write,
       which takes its own slot with no-write set.
   * - ``parked_first``
     - Functions at their caps park misses while another function's slot
       and group are freed in the same cycle as a new miss and a new page
       request of a third function. The parked request and the waiting
       request take them.
   * - ``prg_after_timeout``, ``prg_unknown``, ``prg_failure_waiting``
     - A page response after its group's timeout, one for an unknown group,
       and response failure with several requests waiting (review A5).
   * - ``copy_on_write_drain``
     - A function's write waits on a page request that the host answers only
       after the invalidation completion it is waiting for, with the
       function's later requests waiting behind it. The completion is sent,
       the write's group stays open, and the write then completes (review
       A4).
   * - ``silent_pri_inv_storm``
     - A function whose page requests are never answered during a storm of
       invalidations. Every completion is sent within its bound (review A4).
   * - ``overflow_read_drain``
     - 32 invalidations of one function in a batch whose drain waits for a
       read completion, then more, with the read's ``s_cpl`` released only
       after ``s_inv`` has taken them all. The extra ones go to the overflow
       vector, the next batch sweeps the function, and the completions carry
       the 32 ITags and then the rest (review A3).
   * - ``inv_read_outstanding``
     - A read forwarded with a translation whose ``s_cpl`` is outstanding
       when an invalidation of its page arrives. The completion waits for the
       ``s_cpl``.
   * - ``itag_reuse``
     - A function that reuses an ITag before its completion, within one
       batch and across two.
   * - ``ats_disable_in_flight``
     - ``ATS_EN`` cleared with the function's requests in the pipeline,
       waiting on translation slots, waiting for a free group and on open
       groups, and with a translation request presented on ``m_ats_req``
       and held. The request is sent, its completion is dropped, and its
       requests are forwarded untranslated. ``FLUSH_BUSY`` falls within its
       bound.
   * - ``reset_alone``, ``reset_mid_traffic_first_cycle``
     - Reset alone and in mid-traffic, with a request presented in the cycle
       ``rst_n`` falls, which is not accepted, then a request, an
       invalidation, a completion, a response and an APB access in the first
       cycle after reset.
   * - ``request_bound``
     - Requests driven to the largest number of translation requests and
       the latest end that the specification allows (see `Bounds`_).
   * - ``hit_throughput_64``, ``hit_latency``, ``miss_throughput_64``,
       ``inv_latency``
     - The throughput and latency figures of record.
   * - ``isolation_denied``, ``isolation_silent_pri``,
       ``isolation_distinct_miss``
     - Others' hit throughput lost to a function whose every request is
       denied with PRI disabled, whose page requests are never answered, and
       whose every request misses a distinct page (figures, review A6).
   * - ``isolation_inv_stream``
     - Others' hit throughput lost to single-page invalidations every 32
       cycles (figure).
   * - ``random``
     - Mixed traffic with a hostile host and hostile functions, invalidation
       storms and resets, on seeds 1 to 6.

Model tests
-----------

The pipeline model's counterexample, the rules its writing settled and the
sequences of the message protocol model become directed tests of ``sys``, each
with the model's sequence of grants and messages. Cycle *t* is the grant of
the first operation named. Expected grants are checked through a probe of the
entry arbiter, and each test also checks the completion invariant and that the
completion is sent while the host holds back every translation completion and
page response of the batch's function, unless the row says otherwise.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``flip_giveup_in_flight``
     - The counterexample. Page A is cached and read R0 of page B misses,
       with the host answering nothing until it sees the completion. The
       only scan of an invalidation of A is granted at *t*, and read R1 of A
       at *t* + 1 hits the old entry and reaches its slot behind R0 in cycle
       3, after the flip. R1 gives up there, the completion is sent with
       R0's translation request still open, and R1 is forwarded after R0 with
       a new translation.
   * - ``lookup_at_flip_cycle``
     - As ``last_scan_lookup`` with R granted two cycles after the scan. R
       misses, asks for A, and the completion does not wait for it.
   * - ``giveup_relookup_at_head``
     - Read R1 of A hits behind write W0 of B, whose completion the host
       holds, and an invalidation of A follows. R1 gives up at the flip and
       is not looked up again while W0 waits. After W0's completion R1 misses
       A and asks again.
   * - ``fill_hole``
     - A completion of A with two waiting requests and a request on
       ``s_dma``. Grants are the fill at *t*, a replay at *t* + 1, nothing at
       *t* + 2, the second replay at *t* + 3 and the new request at *t* + 4,
       and again with the fill made stale so that it writes nothing.
   * - ``fill_before_scan``
     - A fill and a scan ready in the same cycle. The fill enters at *t*
       and the scan at *t* + 3.
   * - ``scan_spacing``
     - A batch of two single-page invalidations with a stream of requests on
       ``s_dma`` gives scans at *t* and *t* + 2 and requests between them,
       and without requests scans at *t* and *t* + 1.
   * - ``slot_close_join``
     - A slot with one waiting request, its fill at *t* and replay at
       *t* + 1, is free after *t* + 3 and not before, and a miss of A whose
       cycle 3 is *t* + 3 joins it without a second translation request.
   * - ``stale_fill_reask``
     - The last scan of an invalidation of A at *t* - 1 and the fill of A at
       *t*. The replay finds the slot stale, the fill writes nothing, and the
       new translation request goes out after *t* + 3.
   * - ``stale_completer_abort``
     - A is invalidated while its translation request is open, and the
       completion carries completer abort, and again with every other status
       and a malformed success. Nothing is aborted, A is asked for again with
       the generation advanced, and the request is forwarded with the second
       answer. A duplicate of the dropped completion is logged as
       CPL_UNEXPECTED.
   * - ``cpl_before_handshake``
     - A slot presents its request on ``m_ats_req`` with ready held low, and
       a completion with its tag and function arrives. It is logged as
       CPL_UNEXPECTED, and the slot waits for its own completion after the
       handshake.
   * - ``cpl_misrouted``
     - A slot waits for function 0 and a completion with its tag arrives for
       function 1, and later a second completion arrives for a slot that has
       filled. Each is dropped and logged as CPL_UNEXPECTED, and the slot
       still waits for its own.
   * - ``prg_other_pasid``
     - A response names an open group with other PASID fields. It is dropped
       and logged as PRG_UNEXPECTED, and the group stays open for its own
       response.
   * - ``flip_after_drain``
     - Batch 1 drains on a read's ``s_cpl`` while batch 2 scans, and read Q
       of a cached page waits behind write W whose translation the host
       holds. After the ``s_cpl``, the drain of batch 1 ends, batch 2 flips in
       the next cycle, and completion 1, Q's give-up and completion 2 follow
       without W's completion.

The tests ``last_scan_lookup``, ``fill_behind_fill``,
``write_after_read_miss`` and ``overflow_read_drain`` of the system suite
follow the pipeline model's sequences as well, and ``inv_passes_cpl``,
``inv_fill_replay``, ``cpl_after_timeout``, ``cpl_timeout_status``,
``cpl_before_handshake`` and ``prg_after_timeout`` those of the message
protocol model. The message
protocol model found no counterexample in the plan.

Target figures
--------------

Each figure is measured by the named test and printed as a ``FIGURE`` line,
and the test fails when the figure misses its target.

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - test
     - measurement
   * - forwarded requests per cycle, all hits, 64 functions, ``m_dma``
       always ready
     - 0.95
     - ``hit_throughput_64``
     - ``m_dma`` handshakes over 20,000 cycles after every page has been
       filled, once with 4 KiB pages and once with large pages, the DMA
       model presenting a request whenever ``dma_room`` allows
   * - hit latency
     - 5 cycles
     - ``hit_latency``
     - the largest number of cycles from the ``s_dma`` handshake to
       ``m_dma_valid`` over hits with no earlier request of their function
       waiting
   * - translation completions per cycle
     - 0.05
     - ``miss_throughput_64``
     - ``s_ats_cpl`` handshakes per cycle in steady state, every request a
       miss to a distinct page, 64 functions, a fixed 500-cycle round trip
   * - single-page invalidation latency
     - 16 cycles
     - ``inv_latency``
     - the largest number of cycles from the ``s_inv`` handshake to
       ``m_inv_cpl_valid`` over 100 single-page invalidations with nothing
       to drain
   * - others' hit throughput lost to a hostile function
     - 10%
     - ``isolation_denied``, ``isolation_silent_pri``,
       ``isolation_distinct_miss``
     - 64 functions take turns at the port round robin, the fault log is
       full, the round trip is 100 cycles; the other functions' ``m_dma``
       handshakes are compared with those of the same run with the hostile
       function's turns left idle
   * - others' hit throughput lost to invalidations
     - 10%
     - ``isolation_inv_stream``
     - the same comparison, with single-page invalidations one every 32
       cycles against none
   * - clock
     - 400 MHz, routed
     - ``make synth``, ``make pnr``
     - worst setup and hold slack at the slow and fast corners

Bounds
------

The bound checker evaluates every bound of the specification in every test,
from the run's own *L*, *W*, *W*\ :sub:`d`, *R*, limits and invalidation
counts. The test named for each bound drives it hardest and prints the
largest share of the bound used as a ``BOUND`` line.

.. list-table::
   :header-rows: 1

   * - bound
     - test
     - how it is driven
   * - translation requests of one request, at most 3 + *i*\ (Q), and at
       most one page request
     - ``request_bound``
     - a request that is denied, sends a page request, gives up its
       translation at a flip and has its page invalidated while it waits,
       with the count also checked for every request of ``random``
   * - end of a request, *E*\ (Q)
     - ``request_bound``
     - functions at their slot limit, translation cap and group allocation,
       the host at ``XLATE_TIMEOUT`` and ``PRQ_TIMEOUT``, and ``m_dma`` and
       ``m_abort`` stalled
   * - end of a request of a function with ATS disabled,
       *P* + 64 (*W* + 1)
     - ``ats_disabled``
     - every slot of the function busy, with ``m_dma`` stalled
   * - hit latency, cycle 5
     - ``hit_latency``
     - as in `Target figures`_
   * - invalidation completion, *E*\ :sub:`inv`
     - ``silent_pri_inv_storm``, ``overflow_read_drain``
     - full batches behind a draining one, reads held by the DMA model, and
       ``m_inv_cpl`` stalled
   * - flush end, *E*\ :sub:`flush`
     - ``ats_disable_in_flight``
     - a flush taken into a batch behind a full, draining one
   * - single-page invalidation latency, 16 cycles
     - ``inv_latency``
     - as in `Target figures`_
   * - timeout window, 64 cycles after the limit or after a write that puts
       it in the past
     - ``translation_timeout``, ``page_request_timeout``
     - timeouts swept over the 64 phases of the window
   * - entry of one function's internal operations, once in
       ``ATC_FAIR_INTERVAL`` cycles, and scans every other cycle
     - ``isolation_distinct_miss``, ``scan_spacing``
     - grants seen through the probe of the entry arbiter
   * - ``irq`` within two cycles of a change
     - ``irq``
     - each cause and enable changed alone and together

Outcomes
--------

Every row of the specification's table of outcomes where operations meet is
driven by the tests below, and the scoreboard accepts each outcome that the
row allows and no other.

.. list-table::
   :header-rows: 1

   * - operations
     - tests
   * - two requests of different functions, a write and an earlier read,
       a read and an earlier write, two requests of one kind
     - ``stream_order``
   * - lookup and an invalidation of its page
     - ``last_scan_lookup``, ``lookup_at_flip_cycle``
   * - lookup just before the clear, behind a request that waits on the host
     - ``flip_giveup_in_flight``
   * - replay and an invalidation of its page
     - ``last_scan_replay``, ``inv_fill_replay``
   * - fill and an invalidation of its page
     - ``scan_behind_fill``, ``stale_fill_reask``
   * - fill of a large translation and an invalidation of another page in
       its range
     - ``clipped_fill``
   * - invalidation between a fill and the replays of its slot
     - ``inv_fill_replay``
   * - two fills of one page
     - ``fill_behind_fill``
   * - completion and an invalidation that passed it
     - ``inv_passes_cpl``
   * - completion of any status for a stale slot, and a duplicate of it
     - ``stale_completer_abort``
   * - completion and its slot's timeout
     - ``cpl_after_timeout``, ``cpl_timeout_status``
   * - completion that no slot waits for, including one before its
       request's handshake
     - ``completion_unexpected``, ``cpl_misrouted``, ``cpl_before_handshake``
   * - page response and its group's timeout
     - ``prg_after_timeout``
   * - page response that no group waits for, or with another PASID
     - ``page_response_unexpected``, ``prg_unknown``, ``prg_other_pasid``
   * - write that misses while a read's translation request is open, and
       the reverse
     - ``write_after_read_miss``, ``read_after_write_miss``
   * - write that hits a read-only translation
     - ``write_upgrade``, ``write_upgrade_race``
   * - write that hits a read-only translation after its page request
       succeeded
     - ``page_requests``
   * - read and write needing a page request for one page
     - ``page_requests``
   * - parked request and a new miss, a free slot
     - ``translation_cap``, ``parked_first``
   * - invalidation and a request behind one that waits on a page request
       or a translation
     - ``copy_on_write_drain``, ``giveup_relookup_at_head``
   * - invalidation and a request waiting on a page request, and an open
       group of its page
     - ``copy_on_write_drain``, ``silent_pri_inv_storm``
   * - invalidation and a forwarded read without ``s_cpl``
     - ``inv_read_outstanding``
   * - invalidation that finds the queue full
     - ``overflow_read_drain``
   * - batch applied while the batch before it drains
     - ``flip_after_drain``
   * - invalidation completions of different functions
     - ``inv_completion``
   * - two invalidation requests with one tag of one function
     - ``itag_reuse``
   * - ATS disabled with requests in flight, and while a translation request
       is presented
     - ``ats_disable_in_flight``
   * - ATS enabled again while ``FLUSH_BUSY`` is 1, a ``FUNC_CFG`` write that
       leaves ``ATS_EN`` at 0, and a transfer after a write of ``ATS_EN``
     - ``ats_disable``
   * - PRI_STOPPED set or PRI disabled with requests waiting for a group,
       and PRI_STOPPED cleared with groups open
     - ``page_requests``
   * - timeout register lowered below the time waited
     - ``translation_timeout``, ``page_request_timeout``
   * - fault merging, a full queue, several faults in one cycle, and
       ``FAULT_POP``, ``FAULT_DROPS`` or ``STATUS.OVERFLOW`` written in the
       cycle of a fault
     - ``fault_log``
   * - reset and outstanding translation requests, page requests or
       invalidations
     - ``reset_mid_traffic``
   * - reset and a request presented in the cycle ``rst_n`` falls
     - ``reset_mid_traffic_first_cycle``
   * - APB write of a register and an internal operation that reads it
     - ``registers``

Proofs
------

``make formal`` is to prove these properties with SymbiYosys by k-induction
at reduced sizes, and to run each again as concurrent SVA in a simulation with
random stimulus. None of them is written yet.

.. list-table::
   :header-rows: 1

   * - proof
     - what it proves
   * - ``sk_atc_req``
     - Stream order: a slot never leaves while a slot of its function that
       it must follow is still held. Exactly-once endings: a slot is never
       taken while held, is freed only by one handshake on ``m_dma`` or
       ``m_abort``, and is in exactly one state. At 4 slots and 2 functions.
   * - ``sk_atc_trq``
     - Translation-slot ownership and matching: a slot is never taken while
       open, a request slot waits on at most one translation slot, a
       completion matches at most one slot, only after its request's
       handshake and only with its generation and function, a slot in TIMED or stale never fills, and every matching
       completion ends its slot's wait. At 4 translation slots and 4 request
       slots.
   * - ``sk_atc_inv``
     - The drain: the epoch flips only at cycle 2 of a batch's last SCAN and
       never while a drain waits, a completion is presented only after the
       busy inputs of the old epoch have been clear, and every ITag taken is
       completed exactly once, in batch order for its function. At a queue of
       4 entries and 4 functions.

Cover points
------------

Each cover point is a covergroup bound into the unit named in its
description. A cover point is hit when every one of its bins is hit in at
least one test.

.. list-table::
   :header-rows: 1

   * - cover point
     - hit when
   * - ``cp_order``
     - A write leaves before an earlier read of its function, a read waits
       behind an earlier write, and an abort leaves between two forwards of
       one stream (``sk_atc_req``).
   * - ``cp_room``
     - A function reaches its slot limit, every slot is busy, and a request
       is presented without room (``sk_atc_req``).
   * - ``cp_arbiter``
     - A scan is held back by the every-second-cycle rule, a fill is followed
       by a lookup in the next cycle and by an empty cycle, and a function's
       operation is held by the 16-cycle limit (``sk_atc_req``).
   * - ``cp_flip_giveup``
     - A slot gives up its translation at a flip, a result of the old epoch
       is given up after it, and a slot that gave one up is looked up again
       at the head of its streams (``sk_atc_req``).
   * - ``cp_drain_wait``
     - A drain waits for a slot at the head, for an operation in cycles 2 or
       3, and for a read's ``s_cpl`` (``sk_atc_inv``).
   * - ``cp_join``
     - A miss joins a slot in WAIT and in DONE, a read and a write of one
       page open a slot each, a miss passes over a stale and a closed slot,
       a miss parks at the cap, and a miss parks because a free slot is held
       for a parked request (``sk_atc_trq``).
   * - ``cp_stale``
     - A slot is marked stale in ASK, WAIT and DONE, a fill finds it stale in
       cycle 1 and in cycle 3, a replay returns to the waiting mask, a stale
       slot asks again, and a clipped slot fills a large translation as its
       own page (``sk_atc_trq``).
   * - ``cp_completion``
     - A completion of each status, each malformed form, one in TIMED, and
       one that matches nothing (``sk_atc_trq``).
   * - ``cp_fill_place``
     - A 4 KiB fill takes the way of its page, an invalid way and the pointer
       way, a large fill takes a covering, an invalid and the pointer entry,
       and a fill clears a covering entry of the other array
       (``sk_atc_cache``).
   * - ``cp_permission``
     - A hit is refused for R, W, X and P each, and U sends a request
       untranslated (``sk_atc_cache``).
   * - ``cp_inv_batch``
     - A batch has page SCANs, a sweep, a function sweep from overflow and
       one from an ATS disable, and the next batch scans during a drain
       (``sk_atc_inv``).
   * - ``cp_inv_overflow``
     - An invalidation finds the queue full, a function's overflow vector
       gets a second ITag, and a completion merges queued and overflow ITags
       (``sk_atc_inv``).
   * - ``cp_page_group``
     - An offer joins a group, takes a group, is refused, a read is refused
       a write's group, a waiting slot takes a freed group ahead of a new
       one, and each response code and a timeout end a group with requests
       waiting (``sk_atc_prq``).
   * - ``cp_fault_log``
     - A fault merges, is refused at REPEAT 255 and by a read record, is
       dropped by a full queue, and two and three faults arrive in one
       cycle, merging into each other (``sk_atc_csr``).
