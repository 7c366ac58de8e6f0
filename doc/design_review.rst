Sikasso-IOMMU design review
===========================

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and who worked concrete cases through it. A
second review of the plan added cases 1 to 5. Every finding below held for
the plan and is fixed in the architecture and the interface specification,
except R11, which needed none. Tests marked "not yet written" are listed in
the test plan.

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
     - ``ats_write_before_completion`` (not yet written)
   * - R2
     - Two RIDs of one domain with different device permissions, or with
       different PASID tables, shared TLB entries and got each other's
       permission or translation.
     - high
     - Device permission is applied per request and never cached, and RIDs
       of one domain must share mode, stage-2 root and PASID table.
     - ``shared_domain_permissions`` (not yet written)
   * - R3
     - A miss that waited for a walker lost it every time to a newer miss,
       because its replay reached cycle 5 too late.
     - high
     - A freed walker is reserved for the oldest waiting miss in the cycle
       it frees.
     - ``walker_starvation`` (not yet written)
   * - R4
     - A miss that joined in a walker's last cycle got no response or another
       page's translation, and misses before the fill walked twice.
     - high
     - A walker closes to joins one cycle before delivery and keeps its key
       and result until its fill has passed the IOTLB read stage.
     - ``join_at_delivery`` (not yet written) and the pipeline model
   * - R5
     - A write accepted in one epoch and answered after a completion wait
       advanced the epoch was counted in the new epoch, so the wait finished
       before the write was visible.
     - high
     - At the response the slot's own epoch moves to the unreleased count,
       and the tag keeps it until the release.
     - ``completion_wait_release_order`` (not yet written)
   * - R6
     - A translated write from a RID without ATS whose device entry was not
       cached skipped the request checks, and a PASID beyond the table was
       read.
     - high
     - The request checks are one function applied on a hit and after a
       fetch, before any PASID or table read.
     - ``request_checks_cached_and_fetched`` (not yet written)
   * - R7
     - A late completion of a timed-out ITag completed the next invalidation
       that reused the ITag, also after a reset.
     - high
     - ITags go round robin, a timed-out ITag is quarantined, and the first
       invalidation after reset waits one timeout period.
     - ``ats_invalidation_timeout``, ``ats_reset_outstanding`` (not yet
       written)
   * - R8
     - A read and a write joined on a read-only page were both aborted
       because the walk checked the write's access.
     - medium
     - A walk never checks direction, and each joined slot runs its own
       access check.
     - ``joined_read_write_read_only`` (not yet written)
   * - R9
     - A RID that faulted on every request held nearly every slot and cut
       the port to about 0.04 responses per cycle.
     - high
     - Fault containment, a cap of four walkers per RID while others wait,
       oldest-first walkers, and the translated stage-1 root in the PASID
       context. A hold output naming requesters was not taken, because
       containment bounds the slots without changing the request port.
     - ``fault_isolation`` (not yet written)
   * - R10
     - Sixty-five requesters thrashed a 64-entry LRU device cache, and every
       device-cache miss became a full walk.
     - high
     - A context fetch engine with its own credits, replays that carry the
       fetched entry, and rotating replacement.
     - ``throughput_all_hit`` and ``fault_isolation`` with 65 RIDs (not yet
       written)
   * - R11
     - A micro-TLB hit and an IOTLB hit due in the same cycle cannot both
       leave one response port.
     - high
     - None. The latency limits apply to a request with nothing older in
       its stream and no older result at the port, and the loaded latency is
       reported beside them.
     - ``hit_latency``, ``throughput_all_hit`` (not yet written)
   * - R12
     - With 256 tags held until release, throughput fell below target once
       releases came more than about 263 cycles late.
     - medium
     - Tags of 10 bits, which cover about 1,000 cycles.
     - ``throughput_all_hit`` with releases up to 300 cycles late (not yet
       written)
   * - R13
     - Sixty-four guests that used the same I/O virtual address all fell in
       one IOTLB set.
     - medium
     - The set index is XORed with the low domain bits, also for scan steps.
     - ``throughput_shared_iova`` (not yet written)
   * - case 1
     - A stage-2 invalidate-pages left the translated stage-1 root in the
       PASID context, so the next walk read the old host page.
     - high
     - A stage-2 invalidate-pages clears every PASID context of the domain.
     - ``stage2_invalidate_pasid_context`` (not yet written)
   * - case 2
     - A surviving 2 MiB splinter of a 1 GiB page filled the micro-TLB with
       the true size and brought an invalidated page back, and could report
       1 GiB to ATS.
     - high
     - Splinters are 2 MiB pages for lookup, invalidation, micro-TLB fills
       and ATS answers, and only a walk's own delivery carries the true size.
     - ``splinter_invalidate`` (not yet written)
   * - case 3
     - A miss that waited for a walker through a device-entry change and its
       invalidations started an unmarked walk from the old root and filled
       the TLB.
     - high
     - Lookups carry the stale mark to the walker they start, and a waiting
       slot replays and re-reads its device entry when it gets a walker.
     - ``waiting_miss_invalidate`` (not yet written)
   * - case 4
     - The stage-1 root of a request without a PASID was undefined in
       stage-1 and nested modes, so DMA could bypass the guest's tables.
     - medium
     - Such a request uses PASID-table entry 0 and is PASID 0 in every tag,
       join, walk-cache entry and invalidation.
     - ``pasid_zero_without_pasid`` (not yet written)
   * - case 5
     - Device-cache replacement dropped a faulting RID's containment every
       21,000 cycles, and the repeated stalls cost the others about 33% of
       their throughput.
     - high
     - Containment is one bit per RID in a RAM that replacement cannot
       touch, cleared only by invalidate-device-entry and reset.
     - ``fault_isolation`` with 48-read faults (not yet written)
