Interrupt remapper known issues
===============================

Each entry gives the issue and its reason. Figures name the make target that
measured them.

Targets missed
--------------

None. The remapped hit latency of ``make test`` is 5 cycles, exactly the
limit.

Not run
-------

- The layout (``make pnr BLOCK=irm``) and the protocol models
  (``make model``) run outside CI.

Failing tests
-------------

None.

Weaknesses
----------

- Mutant row 42 is waived (``make mutants``). Its fault makes the input
  loop of the library encoder count down, so the generate loop never ends
  and elaboration stops at the memory limit, and no test can run it.
- Mutant row 34 is proved equivalent (``make mutants``) at 4 slots, 2 fetch
  engines, 2 posting engines and 6 buffer entries with the released cache,
  not at the released sizes. A miter of the cache alone at 32 slots and 8
  fetch engines did not end within ten minutes, and the whole block was not
  tried at the released sizes.
- A dropped fault of a posted interrupt cannot be told from a merge at the
  ports, so the random tests never let one interrupt be able both to post
  and to fault. An interrupt that the block lost would be taken as merged
  when a later posting sets its vector in its word.
- The posting bench checks the posting buffer's occupancy only through upper
  and lower bounds of ``post_space``, and checks oldest-first only in a
  directed test. The cache bench checks a hit against the window of entry
  values that the specification allows, not against an exact model of the
  cache.
- Some cover-point bins are reached only by a unit bench: a replay bounced by
  a stale fetch and killed in the same cycle, a fetch re-read after its fill,
  a merge into an engine whose AtomicStore waits on the address channel, and
  the own message granted while other messages wait.
- A ``LOG_TAIL`` write while a record write is outstanding, a
  ``CONTAIN_DROPS`` write in the cycle of a drop, and the saturation of
  ``LOG_DROPS`` and ``CONTAIN_DROPS`` are not simulated.
- A fault dropped in the cycle before a write that clears ``LOG_DROPS`` is
  counted one cycle later, so the clear erases it with the rest of the count.
  ``CONTAIN_DROPS`` keeps a drop that lands in the clearing cycle. Software
  that reads the counter and then clears it loses every drop between the two
  transfers in either case.
- The proofs (``make formal``) show that no slot is given twice or freed
  twice, not that every slot is freed, which needs the cache's replays. The
  posting proof sends postings to the four pending words of one descriptor.
- The memory-port slots take a new request only when empty, so each channel
  carries at most one request every second cycle. The measured posting rate
  meets its target with this limit.
- A parked slot is looked up again at most once every few cycles, and while
  a slot is parked a new miss parks too, even with an engine free, so a
  burst of parked interrupts drains at about one re-lookup every five cycles
  once an engine frees.
- The set index folds handle bits 15:6 into bits 5:0 through a fixed skewed
  table. No layout of aligned blocks checked by the cache bench puts more
  than four handles in one set, but other handle patterns can, and then
  their lookups miss. The specification allows any caching, so this costs
  throughput and never correctness.
- The completion bound of the interface is derived from the design and
  checked in every test, but not proved. It is loose, because its term *K*
  grows with the interrupt's own lifetime. The scoreboard checks it only for
  interrupts that saw no refused ``m_int`` presentation, and holds the
  others to 2,200 cycles (8,000 in the random tests and 20,000 in
  ``table_move_random``). Dropped faults and containment drops have no end
  seen at the ports and are not checked.
  Among identical faults the oldest interrupt is credited, so measured waits
  are upper estimates.
- ``sk_irm_post`` and ``sk_irm_cache`` synthesize under 40,000 cells but
  grow to 48,012 and 56,470 in layout (``make pnr BLOCK=irm``), mostly from
  hold buffers, because every input of a unit is given only 50 ps after the
  clock edge. The whole-block timing of the linked unit layouts leaves out
  the wires between units.
- The random table-move test (``table_move_random``) lets an interrupt in
  flight across a table move use either table until the completion wait
  ends. That a read outstanding across the invalidation delivers the new
  entry is checked only by the directed test ``table_move_stale_fetch`` and
  the cache bench. A first read whose handle falls beyond a table size cut
  between its lookup and its issue is checked only by the cache's bound
  assertions, not by a directed test.
- The drain proof (``make formal``) cuts the entry RAM's array and leaves
  every port free. It runs at 4 slots, 2 fetch engines, 2 posting engines
  and 6 buffer entries, by k-induction at depth 8.
- The simulator reports a failure of a bound property of the form
  ``disable iff (!rst_n) a |=> b`` across a reset of one cycle that Verilator
  passes, so the suites hold reset for at least two cycles.
- The posting model leaves out epochs, the guest's own runs outside
  notifications, more than one descriptor, completion waits and reset, and
  takes each compare-and-swap retry loop as one step. The invalidation
  model has one fetch engine, never evicts, runs one completion wait and has
  no credits, queue depths, fault log, posting merges, reserved or range
  faults, or reset. What each checks and its sizes are in the architecture.
- The library proofs (``make formal``) run the round-robin arbiter at 4 and
  5 requesters and the FIFO at depths 3 and 4. The posting unit uses the
  arbiter at 16 engines, where simulation checks it.
