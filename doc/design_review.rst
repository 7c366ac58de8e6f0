Sikasso-IOMMU design review
===========================

Each row of the table is a case worked through the plan or the design of the
IOMMU. Every fault found is fixed in the architecture and the interface
specification, except R11, which needs no fix. A row whose fix begins with
"No fault" records a reading of the documents that the design excludes, and
the documents state the rule. Each test is named with its suite (top, race or
sys under ``dv/``) and described in the test plan.

Rows R1 to R13 and cases 1 to 5 concern the plan. Rows B1 and B2 concern the
four-walker limit per requester. Rows C1 to C10 concern the walker reservation
that fixes B1 and B2, the walk-cache clear by domain, the ATS trackers freed
at timeout and the guard against unexpected memory responses. Rows D1 to D9
concern the device-entry fetch, the fetch address formed when a buffer is
taken, the internal handshakes and the walker marks that the full-size
synthesis needs (same-owner registers, and walker 0 telling two capped RIDs
apart). No case breaks the walk-cache clear by domain, the withdrawal of
fills, or the reversed domain bits of the IOTLB set hash (per-domain mapping,
range scans, splinters, cost). A device-entry miss joins neither a PASID-entry
fetch nor a fetch that ended with an error, as the channel table states.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - id
     - failing case
     - severity
     - fix, or reason for none
     - test or run
   * - R1
     - A completion wait advanced the epoch before ATS completions arrived,
       so a translated write that the device sent before completing could
       still be unreleased when the wait finished.
     - high
     - The completion wait waits for every ATS invalidation first, and the
       root complex presents earlier translated requests before the
       completion.
     - sys and race ``ats_write_before_completion``
   * - R2
     - Two RIDs of one domain with different device permissions, or with
       different PASID tables, shared TLB entries and got each other's
       permission or translation.
     - high
     - Device permission is applied per request and never cached, and RIDs
       of one domain must share mode, stage-2 root and PASID table.
     - race ``shared_domain_permissions``
   * - R3
     - A miss that waited for a walker lost it every time to a newer miss,
       because its replay reached cycle 5 too late.
     - high
     - A freed walker is reserved for the oldest waiting miss in the cycle
       it frees.
     - race ``walker_starvation``
   * - R4
     - A miss that joined in a walker's last cycle got no response or another
       page's translation, and misses before the fill walked twice.
     - high
     - A walker closes to joins one cycle before delivery and keeps its key
       and result until its fill has passed the IOTLB read stage.
     - race ``join_at_delivery``, ``miss_in_close_cycle``,
       ``miss_behind_fill`` and the pipeline model
   * - R5
     - A write accepted in one epoch and answered after a completion wait
       advanced the epoch was counted in the new epoch, so the wait finished
       before the write was visible.
     - high
     - At the response the slot's own epoch moves to the unreleased count,
       and the tag keeps it until the release.
     - sys and race ``completion_wait_release_order``, race
       ``fence_release_race`` and the invalidation model
   * - R6
     - A translated write from a RID without ATS whose device entry was not
       cached skipped the request checks, and a PASID beyond the table was
       read.
     - high
     - The request checks are one function applied on a hit and after a
       fetch, before any PASID or table read.
     - sys ``translated_without_ats`` (translated and ATS requests, entry
       cached and fetched). The length and PASID checks run in top
       ``random_s2``, ``random_s1`` and ``random_nested`` only, with no
       directed test that forces both paths.
   * - R7
     - A late completion of a timed-out ITag completed the next invalidation
       that reused the ITag, also after a reset.
     - high
     - ITags go round robin, a timed-out ITag is quarantined, and the first
       invalidation after reset waits one timeout period.
     - sys ``ats_invalidation_timeout``, ``ats_completion_timeout_race``,
       ``ats_reset_outstanding`` and the invalidation model
   * - R8
     - A read and a write joined on a read-only page were both aborted
       because the walk checked the write's access.
     - medium
     - A walk never checks direction, and each joined slot runs its own
       access check.
     - race ``joined_read_write_read_only``
   * - R9
     - A RID that faulted on every request held nearly every slot and cut
       the port to about 0.04 responses per cycle.
     - high
     - Fault containment, a cap of four walkers per RID while others wait,
       oldest-first walkers, and the translated stage-1 root in the PASID
       context. A hold output naming requesters was not taken, because
       containment bounds the slots without changing the request port.
     - sys ``fault_containment``, ``fault_isolation_one_read``,
       ``fault_isolation_two_read``, ``fault_isolation_hostile``, race
       ``containment_joined_walk``
   * - R10
     - Sixty-five requesters thrashed a 64-entry LRU device cache, and every
       device-cache miss became a full walk.
     - high
     - A context fetch engine with its own credits, replays that carry the
       fetched entry, and rotating replacement.
     - sys ``throughput_all_hit`` and the ``fault_isolation`` tests, each
       with 65 RIDs and the device-cache misses reported
   * - R11
     - A micro-TLB hit and an IOTLB hit due in the same cycle cannot both
       leave one response port.
     - high
     - None. The latency limits apply to a request with nothing older in
       its stream and no older result at the port, and the loaded latency is
       reported beside them.
     - top ``hit_latency``, top and sys ``throughput_all_hit`` (loaded
       latency reported)
   * - R12
     - With 256 tags held until release, throughput fell below target once
       releases came more than about 263 cycles late.
     - medium
     - Tags of 10 bits, which cover about 1,000 cycles.
     - sys ``throughput_all_hit``, releases up to 300 cycles late
   * - R13
     - Sixty-four guests that used the same I/O virtual address all fell in
       one IOTLB set.
     - medium
     - The set index is XORed with the low domain bits, also for scan steps.
     - race and sys ``throughput_shared_iova``
   * - case 1
     - A stage-2 invalidate-pages left the translated stage-1 root in the
       PASID context, so the next walk read the old host page.
     - high
     - A stage-2 invalidate-pages clears every PASID context of the domain.
     - race ``stage2_invalidate_pasid_context``
   * - case 2
     - A surviving 2 MiB splinter of a 1 GiB page filled the micro-TLB with
       the true size and brought an invalidated page back, and could report
       1 GiB to ATS.
     - high
     - Splinters are 2 MiB pages for lookup, invalidation, micro-TLB fills
       and ATS answers, and only a walk's own delivery carries the true size.
     - race ``splinter_invalidate``
   * - case 3
     - A miss that waited for a walker through a device-entry change and its
       invalidations started an unmarked walk from the old root and filled
       the TLB.
     - high
     - Lookups carry the stale mark to the walker they start, and a waiting
       slot replays and re-reads its device entry when it gets a walker.
     - race ``waiting_miss_invalidate``
   * - case 4
     - The stage-1 root of a request without a PASID was undefined in
       stage-1 and nested modes, so DMA could bypass the guest's tables.
     - medium
     - Such a request uses PASID-table entry 0 and is PASID 0 in every tag,
       join, walk-cache entry and invalidation.
     - race ``pasid_zero_without_pasid``
   * - case 5
     - Device-cache replacement dropped a faulting RID's containment every
       21,000 cycles, and the repeated stalls cost the others about 33% of
       their throughput.
     - high
     - Containment is one bit per RID in a RAM that replacement cannot
       touch, cleared only by invalidate-device-entry and reset.
     - sys ``fault_isolation_hostile`` (48-read faults)
   * - B1
     - Four-walker limit: a walker reserved for a slot counts toward the
       slot's RID only once the walk starts, and the marks of capped slots
       lag by two cycles, so two reservations within about eight cycles give
       one RID a fifth walker while another RID waits.
     - medium
     - A walker counts against its RID from the cycle after its reservation
       or start, per-slot capped marks are kept exactly and registered a
       cycle ahead, and reservations and starts are spaced so that no mark
       is used before it has settled.
     - race ``walker_rid_limit``, ``walker_contention_random``, assertion
       ``a_walker_limit``
   * - B2
     - Four-walker limit: with two RIDs at four walkers each, only one is
       named, so a slot of the other takes a freed walker while a third RID
       waits.
     - medium
     - Every slot carries its own capped mark, so every RID at its limit is
       passed over.
     - race ``walker_contention_random``, assertion ``a_walker_limit``
   * - C1
     - Walker limit: after a reservation in cycle R, the capped marks used
       in R+2 could be read as built from owner bits written only at the
       end of R+1, which would give a RID a fifth walker while another RID
       waits.
     - medium
     - No fault. The marks built in R+1 take the owners with R's reservation
       already folded in, and a start answered in cycle 6 is counted from
       cycle 8. The architecture states both.
     - unit ``req`` assertion ``a_capped_exact``, race ``walker_rid_limit``
   * - C2
     - A reserved walker whose replay is answered CONTAINED or aborted in
       cycle 3 would never be freed, and eight such replays would leave
       every later miss waiting.
     - low
     - No fault. A replay that makes no walk request releases the walker in
       cycle 5, and the walker unit frees it on any answer but START. The
       interface specification states the rule.
     - race ``walker_reserved_release``, assertions ``a_rsv_answer_ends``
       and ``a_rsv_bounded``
   * - C3
     - The inputs of the walker count were unclear: the hold after delivery,
       and the source of the three-walker mark of a start.
     - low
     - No fault. ``walker_held`` is high in every state but free, and a
       second set of registered marks flags RIDs at three walkers. The
       architecture states both.
     - assertions ``a_held`` and ``a_start_ok_extra``
   * - C4
     - A read beat on a write ID, or a write response on a read ID, could
       use up the count of a real transfer on that ID and hang the
       completion wait or a walker.
     - high
     - No fault. Every ID has one direction and its own count, so such a
       response is always dropped. The interface names the direction in
       each case.
     - unit ``csr``, sys ``axi_unexpected_response``
   * - C5
     - Bursts were counted, not beats, so a beat with rlast missing kept its
       credit and eight of them used up every walker credit. An early rlast
       left the command fetch's reservation stuck.
     - low
     - Each read ID keeps the beats left of its one burst. A missing or
       early rlast ends the read as SLVERR (DECERR kept), returns the credit
       and sets ``STATUS.AXI_UNEXPECTED``. The command fetch ends a burst at
       its last beat.
     - unit ``csr``, assertions ``a_read_misplaced`` and
       ``a_read_one_burst``
   * - C6
     - The first ATS invalidation after reset seemed to be presented after
       one tick of an eighth of the timeout, so a late completion of an old
       ITag could match it.
     - high
     - No fault. The first invalidation loads the whole effective timeout
       into the shared timer and is presented at least ``ATS_TIMEOUT`` + 3
       cycles after it reaches the trackers. The architecture states that
       it waits out the whole effective period.
     - sys ``ats_reset_outstanding``, unit ``cmd`` (reset at a timeout of
       65,536), proof ``sk_cmd_ats`` task ``wait``
   * - C7
     - A completion arriving while a timed-out tracker waits to hand over
       its event could match both the tracker and the quarantine entry.
     - low
     - No fault. Only a waiting tracker matches, so the completion ends the
       quarantine and is dropped, and the event stays until taken. The
       interface states the rule.
     - unit ``cmd``, assertions ``a_timed_out_no_match``, ``a_event_kept``
       and ``a_late_ends_quarantine``
   * - C8
     - ``ATS_TIMEOUT`` = 0 might set the quarantine from the programmed 0
       rather than the effective 1.
     - low
     - No fault. The ticks come from the effective timeout, which gives 5
       cycles for 0. The documents say so.
     - proof ``sk_cmd_ats`` assertion ``a_ticks_enough``, race
       ``ats_completion_zero_timeout``
   * - C9
     - After ``ATS_TIMEOUT`` was lowered, up to eight trackers fell due
       together and the last timed out up to 7 cycles late, so a completion
       up to T + 7 cycles after its handshake could still complete it.
     - low
     - Every due tracker times out in the same cycle.
     - unit ``cmd`` (eight trackers due together), assertion
       ``a_due_times_out``
   * - C10
     - After ``ATS_TIMEOUT`` was lowered, a new quarantine waited out a
       tick of the old length and lasted longer than 4.125 T + 29 cycles.
     - low
     - A lowered timeout cuts the running tick short.
     - unit ``cmd``
   * - D1
     - A miss of RID 20 takes a fetch buffer while ``DT_SIZE`` is 64, and its
       read waits on the memory port. Software moves the table to a new
       ``DT_BASE`` with ``DT_SIZE`` 16. The read is issued at the new base +
       640, beyond the new table, and the request is answered from that
       memory.
     - high
     - A fetch buffer takes ``DT_BASE`` with the size check when it is
       allocated and reads at that base.
     - unit ``ctx`` (``table_move``), assertion ``a_dte_read_in_table``
   * - D2
     - Timed whole from its unit layouts, the block misses 2.5 ns by
       688.7 ps from ``rst_n``, which the command unit's invalidation valid
       carried through the request unit into the walkers. The release valid
       of the request unit and the PASID-context ready were two more such
       paths.
     - high
     - The three internal handshakes do not pass through a gate with
       ``rst_n``. Their valids follow registers clear from the second cycle
       of reset, and the ready may be high in reset, where no walker asks.
     - ``make pnr``, the block timed whole
   * - D3
     - The device table moves across a 4 GiB boundary. Between the writes of
       ``DT_BASE_LO`` and ``DT_BASE_HI`` a device-entry fetch takes a base
       made of the new low half and the old high half, and a pass-through
       entry read there sends DMA to any address.
     - high
     - A write of ``DT_BASE_LO`` is held and applied with the next write of
       ``DT_BASE_HI``. A move that changes the size writes the smaller size
       first and the new size last.
     - race ``dt_base_halves``, unit ``csr``
   * - D4
     - RID A holds walkers 0 to 2 and RID B walkers 4 to 6. Walker 3, last
       owned by RID C, is reserved for a slot of A in cycle R. In R+1 the
       count reads the same-owner registers without that reservation, so A
       counts three, and in R+2 walker 7 is reserved for A's next slot while
       a slot of B waits. A holds five walkers.
     - high
     - The count of each cycle takes the same-owner pairs with that cycle's
       reservation and start put in, from compares of their registered RIDs
       with the other owners. The architecture states it.
     - race ``walker_rid_limit``, ``walker_two_rids_capped`` and
       ``walker_contention_random``, assertions ``a_capped_exact`` and
       ``a_walker_limit``
   * - D5
     - A start for RID A on walker 0, last owned by RID C, reaches the
       owners in the cycle in which a request of C takes slot s. The slot's
       bits compared with the old owner mark s as owning walker 0, so s is
       capped through a walker that C does not hold, and the slots of A and
       C read as one RID. A fifth walker goes to A while C waits.
     - high
     - A slot taken in a cycle is compared with the owners as they are after
       that cycle's reservation and start. The architecture states it.
     - as D4
   * - D6
     - A start for a new miss and a reservation for a waiting slot reach the
       owners in the same cycle on two walkers. A design that puts in one
       of them per cycle undercounts a RID, which can then take a fifth
       walker.
     - high
     - Both are put in, and the pair of the two walkers is the compare of
       the two registered RIDs. The architecture states it.
     - as D4
   * - D7
     - The table moves from 256 to 1,024 entries. A miss of RID 700 takes a
       buffer while the old base and size are seen, and a design that checks
       the range when the read issues reads beyond the old table.
     - high
     - The range is checked against the ``DT_SIZE`` of the cycle the buffer
       is taken, which comes from the same register stage as ``DT_BASE``, and
       a RID out of range presents no read. The architecture states it.
     - unit ``ctx`` (``table_move``), race ``dt_base_halves``
   * - D8
     - A reservation and a start name the same walker in one cycle. The
       owner takes the start's RID, but the walker's bits were set for the
       slots of both RIDs, so a slot of the reservation's RID reads as a
       second capped RID and a free walker is withheld. ``sk_ptw`` never
       reserves a walker that is being started, so no test reaches it.
     - low
     - The walker's bits follow the start, as the owner does, and an
       assertion holds ``sk_ptw`` to never naming one walker twice.
     - assertion ``a_start_rsv_apart`` in every test
   * - D9
     - Timed whole from its unit layouts, the block misses 2.5 ns by
       160.1 ps from ``rst_n``, which the context unit's miss acknowledge,
       fetch done and buffer-available flag carried into the slot state of
       the request unit.
     - high
     - These three do not pass through a gate with ``rst_n``. The
       acknowledge and done follow registers clear from the second cycle of
       reset, and the flag may be high in reset, where no miss comes.
     - ``make pnr``, the block timed whole, assertion
       ``a_reset_miss_clear``, unit ``ctx``
