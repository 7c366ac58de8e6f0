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

- The layout of the remapper (``make pnr BLOCK=irm``) has not been run. The
  block synthesizes to 91,557 cells (``make synth``), which is past the
  40,000 cells up to which a block is laid out whole, so it must be laid out
  at reduced sizes or unit by unit, and the layout settings for either do not
  exist yet. The equivalence check of a routed netlist, the gate-level test
  and the start from X in the simulator are not run for the remapper either.
- The protocol models run outside CI (``make model``).

Failing tests
-------------

None.

Weaknesses
----------

- Mutant rows 34 and 42 are waived with their reasons in
  ``dv/mutants/README.rst``. Row 42 cannot be decided by any test, because
  the fault makes one function evaluation take about 4e9 loop steps.
- The top-level scoreboard cannot always tell which of several pending
  interrupts of one handle produced an outcome. Where a merge makes this
  ambiguous, it allows one extra ``LOG_DROPS`` count for each such interrupt
  and prints that slack with each phase.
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
- A parked slot is looked up again at most once every few cycles, so a burst
  of parked interrupts drains more slowly than the port rate once an engine
  frees.
- The set index XORs the handle's low bits with RID bits 10:8 and 2:0. Where
  handles follow those RID bits, as with handle *k* owned by RID 0x0D00 + *k*,
  eight handles share one set of four ways, and remapped hits from 64 such
  devices fall to 0.137 per cycle in a system-suite probe. The figure of
  record spreads the devices over bus numbers. The specification allows any
  caching, so this costs throughput and never correctness.
- A wait for a fetch engine or a slot has no bound, so the random tests check
  that every interrupt ends within 8,000 cycles rather than within one table
  read and two atomics of its entry becoming available.
- The simulator reports a failure of a bound property of the form
  ``disable iff (!rst_n) a |=> b`` across a reset of one cycle that Verilator
  passes, so the suites hold reset for at least two cycles.
- The top-level scoreboard keeps an interrupt merged into a posting open
  until the end of a phase. If its entry then changes, it can claim a later
  interrupt's message, so the system suite's random test changes no entry
  while a posted interrupt on it is in flight.
- The posting model leaves out epochs, the guest's own runs outside
  notifications, more than one descriptor, completion waits and reset. The
  invalidation model has one fetch engine, never evicts, runs one completion
  wait and has no credits, queue depths or fault log. What each checks is in
  the architecture.
