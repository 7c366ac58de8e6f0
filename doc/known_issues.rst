Sikasso-IOMMU known issues
==========================

Each entry gives the issue and its reason. Figures name the make target that
measured them.

Targets missed
--------------

- Fault isolation with 48-read hostile tables costs the other requesters
  17.8% of their hit throughput over the first 30,000 cycles after the faults
  start, against a limit of 10% (``make test``, sys ``fault_isolation_hostile``;
  19.0% in the Verilator build of ``make coverage``). The faulting requester's
  misses can hold all 64 slots of the one in-order request port until its
  first walks end, and it is contained about 9,100 cycles in. After
  containment the loss is 3.0%. The one-read and two-read runs lose 2.3% and
  3.1%. Containment kept in one RAM bit per RID and the limit of four
  walkers per requester serve this target, and the onset before containment
  is what remains of the miss.

Not run
-------

- The layout (``make pnr``) and the protocol models (``make model``) run
  outside CI.

Failing tests
-------------

- sys ``fault_isolation_hostile`` (seed 1) fails its check of at most 10%
  with 17.8%, the miss listed above. It is marked known in
  ``dv/sys/tests.txt``, so ``make test`` reports it without failing.

Weaknesses
----------

- Walkers are reserved at most every second cycle, and none in the cycle
  after a walker is started for a new miss, so walkers that free together
  wait a cycle or more each. A new miss starts no walker in a cycle in which
  another miss is answered WAIT, in the cycle after a reservation or in the
  cycle after a start of its own RID. It waits and replays instead, so a
  burst of misses from one RID starts at most two walks directly.
- The walker limit tells two capped RIDs apart by the owner of walker 0,
  which holds only for eight walkers or fewer (``SK_WALKERS``), because then
  two RIDs at four walkers each hold every walker. It also rests on the
  match bits of waiting slots following the walker owners exactly, which
  the assertion ``a_capped_exact`` checks in every test and no proof at
  full size shows.
- The walk cache keeps the domain and stage of each of its 256 entries in
  flops for the clear by domain, which adds about 4,400 registers to
  ``sk_ptw``.
- Containment counts consecutive faulted walks in a 64-entry table in
  ``sk_ptw`` and counts only the requester's own waiting slots, not slots of
  other requesters joined to its walks.
- Every stage-2 invalidation scans all 256 IOTLB sets, because nested
  entries can sit at any address.
- Stage-1 root updates to the PASID-context cache are dropped when their
  four-entry queue is full, and PASID-entry fetches share the four context
  fetch buffers with device-entry fetches, so a burst of PASID misses makes
  device-entry misses retry.
- The PASID-context cache keeps its 128 tags in flops, which is a large share
  of the ``sk_ctx`` area.
- When a result from cycle 3, one from cycle 5 and a parked result meet at the
  response queue, the parked one goes first, then cycle 5, then cycle 3, which
  is not strictly oldest first.
- ITags come from one pool of 32, so a device that never answers can still
  take every free ITag, and the bound of one timeout period on another
  device's invalidations holds only while a free ITag remains. With 60 of
  its invalidations among 30 answered ones at an ``ATS_TIMEOUT`` of 200, the
  answering device waited up to 259 cycles (``make test``, unit ``cmd``).
- After a missing rlast, the memory's further beats of that burst are
  dropped only until the source issues a new read on the ID, and after that
  they are taken as beats of the new read. ``STATUS.AXI_UNEXPECTED`` is
  already set by then.
- After timeouts that fall due together, the trackers hand over their
  events one a cycle, so a timed-out tracker can stay taken for up to eight
  cycles, longer if a ring-halt event goes first.
- Only one MSI write is in flight at a time, and the ring-halted MSI can leave
  ahead of queued events while event logging is stopped.

Checks
------

- The proofs of ``sk_req`` (4 slots, 8 tags, 2 requesters, 2 walkers) and
  ``sk_ptw`` (2 walkers) show safety at small sizes (``make formal``). That
  every accepted tag is answered depends on the other units answering and
  is checked only in simulation. The walker proof replaces the walk cache and
  containment with free models, assumes that RIDs of one domain share a
  mode, counts as key owners only walkers that take joins (a walker cut by
  containment is not one), and proves its 845-cycle walk bound only with
  memory answering within 3 cycles. At full size these properties run as
  assertions in every test.
- The proof of the ATS invalidation trackers checks the quarantine length
  in cycles only for ``ATS_TIMEOUT`` up to 4,095 (``make formal``, task
  ``quarantine_cycles``), because a proof for every timeout did not end
  within 15 minutes. For every timeout it proves the tick count and the
  tick period, from which the bounds follow.
- The library proofs (``make formal``) run the round-robin arbiter at 4 and
  5 requesters and the FIFO at depths 3 and 4. ``sk_ptw`` uses the arbiter
  at 8 requesters, where simulation checks it.
- The protocol models (``make model``) run at the small sizes given in the
  architecture's Protocol models section.
- Line coverage (``make coverage``) counts Verilator's line points, which
  leave out continuous assignments.
- The 65-RID run of ``throughput_all_hit`` is reported and not checked
  against a limit, and ``walker_contention_random`` skips and counts the
  limit windows that the ports cannot settle.
- The assertion ``a_reset_quiet`` of the request-unit checker sits under the
  checker's ``disable iff (!rst_n)`` and so checks nothing. The port
  handshakes in reset are checked by the top-level checker instead.
- The bound checkers misreport the first two cycles of a power-up reset that
  holds ``rst_n`` low for a single rising edge, because the disable
  condition already sees the release while the sampled state is still the
  random start. Every test holds its first reset for ten cycles.
- The same holds for a reset in mid-traffic: a reset that holds ``rst_n`` low
  for a single rising edge makes the hold checks ``a_req_hold`` of
  ``dv/sva/sk_ctx_sva.sv`` and ``a_pc_hold`` of ``dv/sva/sk_ptw_sva.sv`` fire
  on a request withdrawn by the reset. No test of the suites makes such a
  reset.
- The block is timed whole (``make pnr``) from the unit layouts linked under
  its top, without the wires between units and without a clock tree above
  the units, whose own trees reach their registers 40 to 305 ps after the
  clock port. Each unit is laid out with 50 ps of minimum input delay on
  every port, so its inputs carry hold buffers that a path from another
  unit would not need, and these buffers count against setup when the block
  is timed whole. Only the inputs of the walker reservation (``ww_any`` of
  ``sk_ptw``, ``wf_valid`` and ``wf_walker`` of ``sk_req``) are given a
  200 ps minimum instead.
- ``make test`` runs the RAMs through their behavioural wrappers. The macro
  configuration (``SK_ASAP7_MACROS``) runs only in the gate-level runs of
  ``make pnr``, with the testbench's macro models in ``dv/gate``, because the
  platform's own models are placeholders that do not hold data.
- ``make test`` runs the RTL from a random two-state start, not from an
  unknown (X) start. A register left unreset whose X would spread is seen
  only in the gate-level reset run of ``make pnr``.
- The proof of the ATS trackers holds ``ATS_TIMEOUT`` constant. Timeouts
  that fall due together after a change, and the tick cut short by a lowered
  timeout, are checked only in simulation (unit ``cmd`` and the tracker
  checker).
