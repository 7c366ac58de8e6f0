Address translation cache design review
=======================================

Each row of the table is a case worked through the plan of the translation
cache. Rows A1 to A5 are faults of the design, and row A6 is a budget that did
not hold. Each is fixed in the architecture and
the interface specification.

The other budgets hold when recomputed from the architecture. All hits are
forwarded at one operation a cycle with about five slots busy, a hit is
presented in cycle 4 against a limit of 5, the block completes about 0.062
translations a cycle against 0.05, a single-page invalidation
completes in about 10 cycles against 16, and single-page invalidations every
32 cycles take about 3% of the pipeline. Cycle 0 is the tightest stage at
400 MHz because of the choice among 64 parked slots, so that choice is made a
cycle ahead.

Tests are named with their bench (``unit/req``, ``unit/inv``, ``top`` or
``sys`` under ``dv/atc``) and described in the test plan. The block has no
RTL, so none of these benches or tests exists and every name below is a
planned one.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - id
     - failing case
     - severity
     - fix, or reason for none
     - test or run
   * - A1
     - The last scan of a batch for page P clears valid bits at the end of
       its cycle 2. A lookup of P one cycle behind reads the old valid bits
       in its cycle 1 and, in the plan, took the epoch in cycle 2, which was
       already the new one. The drain found nothing to wait for, the
       completion was sent, and the request was later forwarded with P's
       invalidated translation. The last replay of P's translation slot one
       cycle behind failed the same way.
     - high
     - Every operation takes its epoch in cycle 1, where it reads the cache
       state and its slot's stale bit. A slot stays open to stale marking
       until its last replay has passed cycle 1, and a replay that finds it
       stale there asks again.
     - sys ``last_scan_lookup``, ``last_scan_replay``, the pipeline model
   * - A2
     - Fill F of P reads its set at *t* + 1 and writes at *t* + 3. Scan S of
       P enters at *t* + 1, reads the set at *t* + 2 before the write,
       clears nothing, and its stale mark lands with F's write, so P stays
       cached after the completion. A second fill of P entering at *t* + 1
       caches P twice.
     - high
     - No scan or fill enters in the cycle after a fill (lookups may), and
       nothing enters two cycles after it. A fill checks its slot's stale bit
       again in cycle 3 and writes nothing when it is set.
     - sys ``scan_behind_fill``, ``fill_behind_fill``, the pipeline model
   * - A3
     - A drain waits for the ``s_cpl`` of read R. More invalidations arrive
       than the queue holds, ``s_inv_ready`` falls, and the host's completion
       data for R, which may not pass the blocked posted invalidation on the
       link, never arrives. The block deadlocks until the link's completion
       timeout.
     - high
     - ``s_inv`` never waits on a drain. A request that finds the queue full
       is taken anyway, and its ITag goes into a per-function vector of the
       first batch taken after it. That batch removes every translation of
       the function and marks every open translation slot of the function
       stale. A queued request keeps its place until its completion has
       been sent.
     - the unit/inv bench, sys ``overflow_read_drain``
   * - A4
     - Function *f*'s write to a read-only page waits on a page request.
       *f*'s next read hits in the old epoch and waits behind the write. The
       host invalidates the page and waits for that completion before it
       answers the page request. The drain waits for the read, the read for
       the write, the write for the response, and the response for the
       completion, and every other function's completions wait too.
     - high
     - A batch's drain starts at its flip, in the cycle after the drain
       before it ends. At the flip, every request of the old epoch that is
       not free to leave gives up its translation, and so does a lookup or
       replay of the old epoch whose result lands after the flip. Such a
       request is looked up again once it is free to leave. The drain waits
       only for requests free to leave and for forwarded reads, never for a
       translation completion or a page response.
     - sys ``copy_on_write_drain``, ``silent_pri_inv_storm``
   * - A5
     - A translation slot times out and is taken again. The host answers the
       old request much later (a nested walk of 48 reads at 300 cycles takes
       14,400 cycles), after the 5-bit generation has wrapped, and the
       completion, which named no function, fills another function's page.
     - high
     - Completions carry the function and match by tag and function. A
       timed-out slot aborts its waiting requests but stays open until its
       completion, or the transaction layer's completion-timeout status,
       arrives. A page request group's timeout also stops the function's
       PRI, so a late response meets no open index. Software clears
       ``PRI_STOPPED`` only after a PRI reset, when the host holds no page
       request of the function and none of its responses is on the link.
     - sys ``cpl_after_timeout``, ``cpl_timeout_status``,
       ``prg_after_timeout``, the protocol model
   * - A6
     - A function that misses distinct pages at its cap of 8 translations
       costs about five pipeline operations per translation (lookup, fill
       and its hole, replay, re-lookup). At a 100-cycle round trip that is
       about 40% of the pipeline, against the 10% isolation target.
     - high
     - The entry arbiter limits each function's fills, replays and
       re-lookups to one in ``ATC_FAIR_INTERVAL`` (16) cycles while another
       function's operations wait. The isolation target compares 64
       functions taking turns at the port with the same run in which the
       hostile function's turns are left idle.
     - sys ``isolation_denied``, ``isolation_silent_pri``,
       ``isolation_distinct_miss`` (figures)
