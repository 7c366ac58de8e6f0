Sikasso-IOMMU known issues
==========================

Each entry gives the issue and its reason. Figures name the make target that
measured them.

Targets missed
--------------

- Fault isolation with 48-read hostile tables costs the other requesters
  18.3% of their hit throughput over the first 30,000 cycles after the faults
  start, against a limit of 10% (``make test``, sys ``fault_isolation_hostile``;
  19.7% in the Verilator build). The faulting requester's misses fill every
  slot within about 4,200 cycles, and it is contained only when its first
  walks end, about 9,300 cycles in. After containment the loss is 3.1%. The
  one-read and two-read runs lose 2.3% and 3.0%.

Failing tests
-------------

- Race ``walker_free_at_wait`` (seed 1, ``make test``) fails in one of its
  offsets. Older miss of RID 8 accepted in cycle 6645, newer miss of RID 9 in
  cycle 6646, and the faulting walk's response in cycle 6653. The freed walker
  read the newer miss's table in cycle 6659, and the older miss's first read
  came in cycle 6728, where the older miss must be served first. The variant
  with a walker made stale by an invalidation passes at every offset.

- Six tests of the test plan are not yet written: ``device_entry_checks``,
  ``event_merge``, ``event_write_error``,
  ``request_checks_cached_and_fetched``, ``stream_order_random`` and
  ``translation_disable``. Their checks run only inside the random and unit
  tests, with no directed test that forces each case.

Weaknesses
----------

- The limit of four walkers per requester can be exceeded while its state
  settles. A walker reserved for a waiting slot counts toward that slot's RID
  only once the replay starts the walk, and the marks of capped slots lag the
  walker count by two cycles, so reservations made within about eight cycles
  of each other can give one RID a fifth walker while another RID waits. Only
  one capped RID is named, so when two RIDs hold four walkers each, the other
  one's slots are not passed over.
- Containment counts consecutive faulted walks in a 64-entry table in
  ``sk_ptw`` and counts only the requester's own waiting slots, not slots of
  other requesters joined to its walks.
- Invalidate pages clears the whole walk cache rather than the domain's
  entries, and every stage-2 invalidation scans all 256 IOTLB sets, because
  nested entries can sit at any address.
- A quarantined ITag keeps its ATS invalidation tracker, so a device that
  never answers can occupy all eight trackers and delay ATS invalidations to
  other devices until the quarantine periods pass.
- Stage-1 root updates to the PASID-context cache are dropped when their
  four-entry queue is full, and PASID-entry fetches share the four context
  fetch buffers with device-entry fetches, so a burst of PASID misses makes
  device-entry misses retry.
- The PASID-context cache keeps its 128 tags in flops, which is a large share
  of the ``sk_ctx`` area.
- When a result from cycle 3, one from cycle 5 and a parked result meet at the
  response queue, the parked one goes first, then cycle 5, then cycle 3, which
  is not strictly oldest first.
- A read or write response whose ID has nothing outstanding would underflow
  that source's credit count in ``sk_csr``. The bound checker flags it, but
  the RTL does not guard against a slave that breaks the protocol.
- Only one MSI write is in flight at a time, and the ring-halted MSI can leave
  ahead of queued events while event logging is stopped.

Checks
------

- The ``rid_limit`` bin of cover point ``cp_walker_wait`` is not reached
  (``make coverage``). It samples a WAIT answer given because the RID holds
  four walkers, but the limit acts when a freed walker is reserved in
  ``sk_req``, and a new miss is answered WAIT only while another slot waits.
  The bin no longer matches the design and has not been moved to the
  reservation.

- Mutant 25 survives and is waived, because the field it changes is never
  read before it is written. Its equivalence is argued, not proved.
- The proof of the ATS invalidation trackers is bounded to 10 cycles from
  reset (``make formal``). Induction did not close.
