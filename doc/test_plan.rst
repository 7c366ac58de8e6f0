Sikasso-IOMMU test plan
=======================

The top-level tests drive ``sk_iommu`` through the root-complex model, the
memory model and the APB driver, and check every response, memory access,
event record and register against the reference model, which is written from
the interface specification alone. Each test is named as it is listed in
``dv/top/tests.txt``, ``dv/race/tests.txt`` or ``dv/sys/tests.txt`` and runs
from the fixed seeds listed there. Tests build their table images with the
table tasks, and the memory model gives 50 to 300 cycles of latency,
back-pressure and SLVERR on chosen addresses. Unless a test says
otherwise, the root complex releases each successful DMA 1 to 300 cycles
after its response and keeps the two link orders of the specification.

Every unit and top-level test starts the design under test from random
register and RAM contents drawn from its seed, in the simulator and in the
coverage build, and runs with the bound checkers of ``dv/sva``. The
top-level suites share one harness (``dv/top/sk_harness.sv``) with the block
and the root-complex and memory models.

Invariants
----------

Three invariants are checked in every test by the scoreboard, not by a test
of their own:

.. list-table::
   :header-rows: 1

   * - invariant
     - check
   * - Every request gets exactly one response, in stream order.
     - Each tag is matched to one outstanding request, no response comes for
       a tag that is not outstanding, and responses in each RID's posted and
       non-posted streams come in request order. At the end of the test no
       request is outstanding.
   * - After a completion wait finishes, no response uses a mapping
       invalidated before it, and no walk that overlapped an invalidation
       fills the TLB.
     - The scoreboard keeps the old and new mapping of every invalidated
       range. It accepts either until the completion wait's store or
       ``CW_STATUS`` update, requires that every DMA response with the old
       mapping was released before the store's AW handshake, and accepts
       only the new mapping for requests accepted afterwards.
   * - Every walk ends within 48 table reads plus its context reads.
     - The AXI monitor counts reads per walker ID between a walk's first read
       and its delivery, and context reads per request.

Translation
-----------

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - ``ref_selftest``
     - Hand-worked tables for the reference model alone, including a level
       skip, a leaf at level 5 and a nested walk.
     - The model's answers against the worked values.
   * - ``smoke_pass_through``
     - Pass-through and blocked devices, reads and writes, with and without
       device permissions, high address bits set.
     - Address, permissions, BLOCKED and HIGH_BITS faults.
   * - ``smoke_s2_walk``
     - One stage-2 device with a hand-checked walk, then random pages.
     - Translation, one walk per page, hits afterwards.
   * - ``random_s2``, ``random_s1``, ``random_nested``
     - Random tables of every depth from fixed seeds, one to four RIDs per
       domain, PASIDs, page sizes of 4 KiB to 512 GiB, devices that fault at
       once, random request kinds and lengths.
     - Every response and event against the model.
   * - ``level_skip_early_exit``
     - Directed walks with skipped levels, skipped bits set, leaves at every
       level, misaligned leaf addresses and high address bits.
     - SKIPPED_BITS, LEAF_LEVEL, RESERVED and HIGH_BITS, with and without
       the stage-2 flag.
   * - ``pde_next_level_not_lower``
     - PDEs whose NL equals or exceeds their level, NL = 7, table loops,
       and the longest nested walk (depth 6 at both stages).
     - NEXT_LEVEL faults, no hang, at most 48 table reads.
   * - ``nested_table_rules``
     - Nested walks where stage 2 maps a stage-1 table without read
       permission, faults in a table pointer's translation, and stage sizes
       that differ.
     - TABLE_NOT_READABLE with the stage-2 flag, smaller page size, AND of
       permissions.
   * - ``pasid_zero_without_pasid``
     - Stage-1 and nested devices sending DMA without a PASID and with PASID
       0, then an invalidation of PASID 0.
     - PASID-table entry 0 is used, both share TLB entries and walks, and
       the invalidation clears them.
   * - ``device_entry_checks``
     - Entries not valid, each reserved bit alone in modes 0 to 4, modes 5
       to 7, stage-2 depths 0, 1, 6 and 7 and PT_SIZE 20 to 31 in every
       mode, RIDs at and above ``DT_SIZE`` (also 0 and above 65,536),
       SLVERR and DECERR on either beat of a device-entry read, and PASID
       entries not valid, reserved, of depth 0 or 7, or read with an error.
     - Abort for every request kind, invalid-device-entry and hardware-error
       events with the reason of the first beat in error, no read for an
       out-of-range RID, errors not cached.
   * - ``request_checks_cached_and_fetched``
     - Each request check alone and ahead of the blocked, high-bit and
       access steps, every pair of failing checks and four larger sets,
       requests on the edge of each check, each first on a fetched and then
       on a cached device entry.
     - Reason of the highest-priority check, no PASID or table read after a
       failed check, the cached entry used the second time.
   * - ``translated_without_ats``
     - Translated and ATS requests from a device without ATS, cached and not
       cached, and from a device with ATS.
     - TRANSLATED_NO_ATS and ATS_NO_ATS aborts, translated success with the
       device permission check.
   * - ``translation_disable``
     - ``CTRL.TE`` cleared on an idle block with cached pages, then cleared
       and set six times under traffic of seven RIDs with ``m_rsp`` stalls.
     - Aborts without events while TE is 0, caches kept, normal answers
       before the clear and after the set, either outcome only for requests
       in flight at the write or within four cycles of it.
   * - ``shared_domain_permissions``
     - Two RIDs of one domain, read-only and read-write, in both orders,
       hitting and joining one walk.
     - Each request is checked against its own device entry.
   * - ``joined_read_write_read_only``
     - A read and a write joined on one read-only page, and an ATS request
       joined to a write that faults its access check.
     - Success for the read, ACCESS abort for the write, an ATS answer with
       read permission.
   * - ``ats_answers``
     - ATS requests on pages of every size, on faulting walks, on pages
       without permission, in pass-through and blocked modes, before and
       after the page is cached.
     - Page base and size (true or 2 MiB for large pages), the no-access
       answer with and without an event.
   * - ``axi_error_table_read``
     - SLVERR on a table read shared by three coalesced walks, and on device
       and PASID entry reads.
     - Every joined request aborted with its own page-table hardware error,
       no hang, later requests walk again.
   * - ``fault_containment``
     - A RID whose every walk faults with eight or more misses waiting, at
       several thresholds and with threshold 0, then invalidate device entry.
     - Never contained before the condition, CONTAINED faults, hits still
       served, joined RIDs of other requesters translated, ``CONTAIN_LAST``,
       containment ended by the invalidation.

Ordering and performance
------------------------

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - ``stream_order_random``
     - Random reads, writes, ATS and translated requests of 64 RIDs over
       stage-2, stage-1 and nested domains, faults, invalid entries and
       device-entry invalidations for fetch misses, ``m_rsp_ready`` low 40%
       of the time.
     - Stream order within each RID, every response and event against the
       model, answers that pass older misses of other RIDs and of the RID's
       other stream counted and required.
   * - ``hit_latency``
     - Single requests on an idle block after warming the micro-TLB, and
       after 32 fills of other pages.
     - Response in cycle 4 for a micro-TLB hit and cycle 6 for an IOTLB hit,
       against limits of 4 and 7.
   * - ``throughput_all_hit``
     - 64 RIDs of all-hit traffic, response port always ready, releases 1 to
       300 cycles late, and a run with 65 RIDs.
     - At least 0.95 responses per cycle over 10,000 cycles with 64 RIDs, in
       the top-level and the system run. Loaded latency and device-cache
       misses are reported, and the run with 65 RIDs is reported only.
   * - ``throughput_shared_iova``
     - 64 domains that use the same I/O virtual addresses, one page each and
       eight pages each.
     - At least 0.95 responses per cycle once warm, in the race and the
       system run.
   * - ``fault_isolation_one_read``, ``fault_isolation_two_read``,
       ``fault_isolation_hostile``
     - 64 RIDs of all-hit traffic and one RID whose every request faults,
       with one-read faults, two-read nested faults and 48-read hostile
       tables, event ring full, 300-cycle memory.
     - The other RIDs lose at most 10% of their hits over 30,000 cycles
       against a run without the faulting RID. The hostile run fails this
       check and is a listed known issue.
   * - ``walker_starvation``
     - A steady stream of misses to distinct pages with every walker busy.
     - Bound on the wait of the oldest miss, free walkers go oldest first.
   * - ``join_at_delivery``
     - Misses to a page at every cycle offset from 3 cycles before to 8
       cycles after its walk delivers.
     - Every miss answered with the right page, no second walk while the
       walker keeps its key.
   * - ``miss_in_close_cycle``
     - A miss to a page that reaches cycle 5 in the cycle its walker closes,
       with another walker free.
     - The miss takes the walk's result, only one walk reads the page's
       tables, and both responses carry the same translation.
   * - ``walker_free_at_wait``
     - All eight walkers busy. One frees, stale after an invalidation or
       ending in a fault, in the cycle a miss is answered WAIT, with a newer
       miss one cycle behind it.
     - The freed walker goes to the older miss, whose first table read comes
       before any read of the newer miss.
   * - ``miss_behind_fill``
     - A miss that enters the pipeline one cycle ahead of the IOTLB fill of
       its page, with the fill's entry cycle delayed by replays.
     - The miss takes the walk's result, and no second walk reads the page's
       tables.
   * - ``micro_tlb_rewrite_under_hit``
     - A micro-TLB hit on the entry that the rotating victim will replace
       next, one and two cycles before a fill or an IOTLB-hit copy of
       another page rewrites it.
     - The hit request gets the translation of its own page, never the new
       entry's.
   * - ``backpressure_all_ports``
     - Random traffic with back-pressure on ``m_rsp``, ``m_atsi`` and every
       AXI channel, late and lost ATS completions.
     - All checks of the random tests, no lost or doubled response.

Invalidation
------------

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - ``invalidate_during_walk``
     - An invalidate-pages command timed to land between a walk's last read
       and its fill, at each cycle offset, then a completion wait.
     - The walk's requests get the old mapping, nothing is filled, requests
       after the completion wait walk the new tables.
   * - ``invalidate_pages_scope``
     - Stage-1 invalidations for one PASID and for all, stage-2
       invalidations of stage-2-only and nested domains, ranges from 4 KiB to
       all addresses.
     - Entries inside the scope are gone, with the model's conservative
       allowance for entries outside it.
   * - ``invalidate_device_entry``
     - Device-entry changes of permissions, mode, roots and PASID tables,
       with fetches in flight.
     - New entry used after the completion wait, PASID contexts cleared.
   * - ``stage2_invalidate_pasid_context``
     - A nested PASID whose stage-1 root table is moved by the host, followed
       by a stage-2 invalidate-pages and a completion wait.
     - The next walk reads the root at its new place.
   * - ``splinter_invalidate``
     - A 1 GiB leaf used at two 2 MiB offsets, replaced by smaller pages with
       one 4 KiB page changed and invalidated, then requests to both offsets
       and ATS requests.
     - No response uses the old page, no ATS answer reports 1 GiB from a
       splinter.
   * - ``waiting_miss_invalidate``
     - A miss that waits for a walker while a device-entry change, its
       invalidations and a completion wait all complete.
     - The waiting request re-reads its entry, nothing from the old root is
       cached, later requests use the new root.
   * - ``completion_wait_release_order``
     - A write answered in the old epoch and held by ``m_rsp_ready`` across
       a completion wait, then released late.
     - The store's AW handshake comes after the release.
   * - ``ats_write_before_completion``
     - A translated write that the device sends before it completes an ATS
       invalidation, released late, with a completion wait after the
       invalidation.
     - The store's AW handshake comes after the release.
   * - ``invalidate_random_race``
     - Random table changes with invalidations and completion waits under
       random traffic.
     - The second invariant on every completion wait.

Commands
--------

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - ``cmd_ring_wrap``
     - Command rings of several sizes wrapping many times, with traffic.
     - Bursts never cross 64 bytes or the tail, head and ``CW_STATUS``.
   * - ``illegal_command_halt``
     - Each illegal opcode, reserved bit and bad range, fetch errors at each
       beat of a burst, a completion-wait store error, then restarts.
     - Event type, reason and offset, head left at the command, halt
       interrupt, restart.
   * - ``ats_invalidation_timeout``
     - A device that completes after the timeout, one that never completes,
       unmatched completions, and ITags wrapping with quarantined entries.
     - Timeout events, quarantine and its end, no newer invalidation
       completed by a late completion.
   * - ``ats_completion_timeout_race``
     - Completions at ``ATS_TIMEOUT`` - 1 to ``ATS_TIMEOUT`` + 3 cycles.
     - Exactly one of completion or timeout, and the outcome outside the
       window.
   * - ``ats_reset_outstanding``
     - A reset with ATS invalidations outstanding, late completions after it.
     - Late completions dropped, the first invalidation after reset waits one
       timeout period.
   * - ``register_access``
     - Every register read and written with every strobe pattern, unmapped
       and misaligned accesses, writes to ring registers while enabled.
     - Reset values, access types, side effects, PSLVERR.

Events and interrupts
---------------------

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - ``event_ring_wrap_overflow``
     - Fault bursts that wrap the event ring and then fill it, with a
       completion-wait interrupt due while it is full.
     - Records, tail, overflow, drop count, and the completion-wait
       interrupt delivered while the ring is full.
   * - ``event_merge`` (sys)
     - Repeated faults while event writing is stopped by a write error, in
       a row, alternating, differing in one field, filling the queue, then a
       ring with room for one record and a slowly drained ring.
     - Merging only into the youngest queued record, count saturating at
       255, first occurrence's fields kept, drops with ``DROP_COUNT`` and
       overflow, record order.
   * - ``event_write_error`` (sys)
     - SLVERR on an event write with the queue empty and with records in
       flight, events while stopped, a resume that fails again, with the
       wire interrupt and with MSI, and a command-ring halt while stopped.
     - ``EVT_ERROR``, no write after the error, tail at the failed record,
       queueing and drops while stopped, the failed record rewritten first,
       MSIs after their records, the halt MSI while stopped.
   * - ``msi_interrupts``
     - Every cause with MSI on and off, causes set together, clears in the
       same cycle as sets, ``MSI_EN`` cleared with MSIs pending.
     - One MSI per rising cause, MSI after its record, ``irq`` level.

Reset
-----

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - ``reset_mid_traffic``
     - Reset asserted with requests, walks, fetches, commands and event
       writes in flight, a request held valid across it, and an APB access
       and a release in the first cycle after it.
     - Outputs low during reset, ``s_req_ready`` low in the first cycle with
       ``rst_n`` high and high in the second, no response for earlier
       requests, held request answered, register reset values, release
       dropped. The gate-level start from X of ``make pnr`` checks the same
       ``s_req_ready`` cycle and that every control output is known.

Corner cases
------------

The five corner cases of the requirements are covered as follows:

.. list-table::
   :header-rows: 1

   * - corner case
     - test
   * - A PDE whose next level is not lower than its own.
     - ``pde_next_level_not_lower``
   * - An invalidation between a walk's last read and its fill.
     - ``invalidate_during_walk``
   * - A translated request from a device without ATS.
     - ``translated_without_ats``
   * - An event ring that is full when a completion-wait interrupt is due.
     - ``event_ring_wrap_overflow``
   * - An AXI error on a table read shared by three coalesced walks.
     - ``axi_error_table_read``

Further tests
-------------

Each test below checks exactly one response per request in stream order
and runs under a cycle watchdog like every other test.

.. list-table::
   :header-rows: 1

   * - test
     - suite
     - checks
   * - ``nested_random_tables``
     - race
     - Nested tables with skips, early exits and different page sizes in the
       two stages.
   * - ``axi_error_joined_walk``
     - race
     - A table read error on the last stage-2 read of a joined nested walk.
   * - ``containment_joined_walk``
     - race
     - Containment of a RID whose walk other RIDs have joined.
   * - ``fence_release_race``
     - race
     - Releases in the cycles around a fence's epoch advance.
   * - ``invalidate_during_fetch``, ``invalidate_during_nested_walk``
     - race
     - Invalidations around a device or PASID entry fetch and around the
       reads of a nested walk.
   * - ``ats_completion_at_timeout``, ``ats_completion_zero_timeout``
     - race
     - Completions swept around the end of ``ATS_TIMEOUT``, also with a
       timeout of 0 and 1.
   * - ``fence_epoch_full``
     - race
     - A fence that waits because the next epoch still has traffic.
   * - ``walker_rid_limit``
     - race
     - A freed walker goes to another RID's waiting miss while one RID holds
       four walkers.
   * - ``walker_two_rids_capped``
     - race
     - Two RIDs alone with six or seven misses each, so that both hold four
       walkers and a walker in its first free cycle is counted for both.
       Every miss is answered, and the walker-limit checker finds no fifth
       walker for a RID.
   * - ``reset_during_command``
     - race
     - Reset during a command fetch, its execution and a completion-wait
       store.
   * - ``cwait_interrupt_ring_full``
     - sys
     - The completion-wait interrupt with the event ring full.
   * - ``walker_contention_random``
     - race
     - Twenty RIDs on nested tables of four to six levels per stage, four of
       them in bursts of misses, with faults, read errors, invalidations and
       50 to 300 cycles of memory latency, on four seeds. Every response
       against the model, no walker given to a RID that holds four while
       another RID waits, and no walker given to a younger miss while an
       older eligible miss waits. Each walker read is assigned to the walk
       of an outstanding request from the model's table lines for that
       request, and limit windows that the ports cannot settle are skipped
       and counted.
   * - ``walker_reserved_release``
     - race
     - A RID is contained while its waiting misses hold reservations, then
       translation is switched off while reserved replays are in flight,
       each followed by misses of other RIDs. Every request is answered, the
       other RIDs' misses translate, and no walker is left reserved.
   * - ``walk_cache_domain_invalidate``
     - sys
     - Stage-1 and stage-2 invalidate pages of one of two nested domains
       with warm walk caches. The other domain makes no more table reads on
       fresh pages than before, and the invalidated one walks from its
       roots.
   * - ``ats_silent_device``
     - sys
     - One device never answers ATS invalidations and another answers in 8
       to 30 cycles, commands shuffled, ``ATS_TIMEOUT`` 200. The answering
       device's invalidations go out within one timeout period of when they
       could start, one timeout event per silent invalidation, ITags never
       reused while busy or quarantined.
   * - ``axi_unexpected_response``
     - sys
     - Read beats and write responses on idle IDs, quiet and under traffic,
       and in the wrong direction while the ID has a transfer outstanding the
       other way. They are dropped, set ``STATUS.AXI_UNEXPECTED``, which a
       write of one clears, and change nothing else, and the outstanding
       transfers complete.
   * - ``fill_backlog_invalidate``
     - race
     - Bursts of 120 misses from four RIDs of a stage-1, stage-2 or nested
       domain with 2 to 12 cycles of memory latency, so that IOTLB fills back
       up, each followed within 60 cycles by a table change, an invalidation
       of one 4 KiB page, a wider range, the domain or a device entry, and a
       completion wait, on three seeds. Every response against the model,
       and a fill withdrawn when an invalidation window opens.
   * - ``dt_base_halves``
     - race
     - A write of ``DT_BASE_LO`` alone, toward a table whose high half
       differs, then device-entry invalidations and requests that miss.
       Device-entry reads are at the old base + 32 × RID and responses follow
       the old entries, and ``DT_BASE_LO`` reads the value written. After
       ``DT_BASE_HI`` and invalidations with a completion wait, reads and
       responses follow the new table. Entries at the mixed base are never
       used.
   * - ``table_move``
     - unit ``ctx``
     - A device-entry read held on the memory port while ``DT_BASE`` and
       ``DT_SIZE`` change reads the old table at its base + 32 × RID, and the
       request is answered from that entry.

Cover points
------------

.. list-table::
   :header-rows: 1

   * - cover point
     - hit when
   * - ``cp_join_offset``
     - A miss joins or takes the result of a walker at each offset from 3
       cycles before to 8 cycles after delivery.
   * - ``cp_stale_delivery``
     - A stale walker delivers to slots and drops its fill.
   * - ``cp_stale_replay``
     - A replay from a stale fetch buffer starts a walker.
   * - ``cp_waiting_slot_window``
     - A slot waits for a walker through a whole invalidation window.
   * - ``cp_splinter_fill``
     - A micro-TLB fill from an IOTLB splinter of a 1 GiB or 512 GiB page.
   * - ``cp_scan_throttle``
     - A scan step waits a cycle because a request or replay waits.
   * - ``cp_park_full_queue``
     - A result parks because the response queue is full.
   * - ``cp_walker_wait``
     - A miss is answered WAIT because every walker is busy, and a walker is
       reserved past an older waiting slot whose RID holds four walkers.
   * - ``cp_walker_two_capped``
     - Slots of two RIDs that hold four walkers each wait, and no other slot
       waits, so no slot is eligible.
   * - ``cp_fetch_merge``
     - A device-entry miss merges into a fetch in flight.
   * - ``cp_no_fetch_buffer``
     - A device-entry miss finds no free fetch buffer.
   * - ``cp_containment``
     - A RID is contained while another RID's slot is joined to its walk.
   * - ``cp_check_reason``
     - Each request-check reason, on a cached and on a fetched entry.
   * - ``cp_fault_reason``
     - Each page-fault reason, with and without the stage-2 flag.
   * - ``cp_event_merge``
     - An event merges, and one merges in the cycle the record is issued.
   * - ``cp_event_drop``
     - An event is dropped on a full queue and on a full ring.
   * - ``cp_itag_skip``
     - ITag allocation skips a quarantined ITag.
   * - ``cp_ats_race``
     - A completion arrives in the cycle its timeout expires.
   * - ``cp_fence_release``
     - A release arrives in the cycle a fence advances the epoch.
   * - ``cp_epoch_full``
     - A fence waits because the next epoch has not drained.
   * - ``cp_reset_in_flight``
     - Reset asserts with a walk, a fetch, a command and an event write in
       flight.

Unit tests of the ATS trackers
------------------------------

The command unit bench (``make test``, unit ``cmd``) also runs these cases
against the tracker checker, which is bound in the unit bench and in every
top-level suite:

- ``ATS_TIMEOUT`` lowered by one a cycle while eight invalidations are
  handed over, so that all fall due together, with completions 3 to 10
  cycles after each timeout. All eight time out with their events, and each
  completion only ends a quarantine.
- A reset at an ``ATS_TIMEOUT`` of 65,536 with completions of the old ITag 0
  from 8,200 to 57,200 cycles after the fence. The first invalidation is
  presented at least ``ATS_TIMEOUT`` cycles after its fence and times out,
  and the completion wait waits for it.
- One device that never answers beside one that does, quarantine expiry and
  a dropped late completion.

Proofs
------

``make formal`` proves the properties below with SymbiYosys at the sizes
given, and the same properties run as concurrent SVA in the bound checkers
at full size in every test.

.. list-table::
   :header-rows: 1

   * - proof
     - size
     - properties
     - method
   * - ``sk_fifo``
     - as in the proof harness
     - Data leaves in order, the count matches the entries held and never
       exceeds the depth.
     - k-induction
   * - ``sk_rr_arb``
     - as in the proof harness
     - One grant at a time, only to a requester, none idle while one asks,
       and every requester waits fewer than N grants.
     - k-induction
   * - ``sk_req``
     - 4 slots, 2 walkers, 8 tags, 2 requesters
     - Responses of each stream leave in acceptance order, a response only
       for an outstanding tag, every outstanding tag held by exactly one slot
       until its response and every held slot by an outstanding tag, a
       request only into a free slot, and a fence done only when no request
       accepted before it is in flight and, for a DMA fence, no successful
       response accepted before it is unreleased.
     - k-induction, depth 2, context, TLB and walker channels as free inputs
   * - ``sk_cmd_ats``
     - eight trackers, one tracker and one ITag watched
     - No two outstanding trackers share an ITag, no outstanding ITag is
       quarantined, allocation order, at most one match per completion, a
       late completion is dropped, a timeout exactly ``ATS_TIMEOUT`` cycles
       after the handshake, the first invalidation after reset held for a
       whole timeout, and a quarantine of more than 4 T and at most
       4.125 T + 29 cycles (counted in cycles for T up to 4,095, by ticks
       for every T).
     - k-induction, depth 2, ``ATS_TIMEOUT`` constant
   * - ``sk_ptw_walk``
     - 2 walkers
     - At most one open, non-stale walker per walk key, joins only on open
       walkers before their delivery, exactly one answer per started or
       joined slot, no fill or join on a stale walker, at most 48 table
       reads, one context request and 88 engine steps per walk, and every
       walk delivers within 845 cycles when memory answers within 3.
     - k-induction, depth 6, walk cache and containment as free models
