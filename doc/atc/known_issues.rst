Address translation cache known issues
======================================

Each entry gives the issue and its reason. The translation cache is specified
and its architecture and test plan are written, but no RTL exists yet.

Features not built
------------------

Every feature of the block is unbuilt. The six units (``sk_atc_req``,
``sk_atc_cache``, ``sk_atc_trq``, ``sk_atc_prq``, ``sk_atc_inv`` and
``sk_atc_csr``) and the top level ``sk_atc`` have no RTL, so the block
translates, forwards, aborts, invalidates and logs nothing yet.
``rtl/atc/sk_atc.f`` lists only the include folder, and ``syn/sk_atc.sdc``
holds the 400 MHz constraints that the block will be synthesized with.

Nothing of the verification exists either: the unit benches of the request
tracker and the invalidation unit, the ``top`` and ``sys`` suites, the DMA and
host models, the reference model package, the covergroups, the proofs and the
block's mutant rows are all planned in the test plan and not written.

Make targets
------------

A block whose file list names no source is reported as not built. Every
target except ``make model`` prints one line for it and checks nothing, and
runs the other two blocks in full.

.. list-table::
   :header-rows: 1

   * - target
     - what it does for ``atc``
   * - ``make lint``
     - prints ``atc: no RTL yet, nothing to lint``
   * - ``make test``
     - prints ``atc: no RTL yet, no tests to run``
   * - ``make elab``
     - prints ``atc: no RTL yet, nothing to elaborate``
   * - ``make coverage``
     - prints ``atc: no RTL yet, no coverage to measure``
   * - ``make formal``
     - prints ``atc: no RTL yet, no proofs to run``
   * - ``make mutants``
     - prints ``atc: no RTL yet, no mutants to run``
   * - ``make synth``
     - prints ``atc: no RTL yet, nothing to synthesize``
   * - ``make pnr``
     - prints ``atc: no RTL yet, nothing to lay out``
   * - ``make model``
     - runs ``model/atc_protocol.m`` and ``model/atc_pipeline.m``, and fails
       while either is missing

Once the file list names a source, every target treats the block as built.
``make test``, ``make coverage`` and ``make mutants`` then fail while the
block has no benches, cover points or mutant rows, as they do for the other
blocks. ``make formal`` prints ``atc: no proofs listed`` and passes without
running anything for the block while the ``Makefile`` lists no proof in
``PROOFS_atc`` or ``PROOF_SIMS_atc``.

Targets missed
--------------

None is measured. The system suite that measures the target figures of the
architecture is not written.

Not run
-------

- No test, coverage run, proof, mutant, synthesis or layout of the block has
  been run, because there is no RTL.
- The protocol models run outside CI (``make model``). Neither model covers
  the clipping of a large translation by an invalidation of another page in
  its range, or the fairness rules of the entry arbiter and of free
  translation slots and groups.

Failing tests
-------------

None exist.

Weaknesses
----------

These follow from the architecture and are expected, not measured.

- The 16-cycle limit per function holds a function's own fills, replays and
  re-lookups while other functions wait, so 16 requests joined on one
  translation take at least 256 cycles to be replayed under load.
- A parked request is looked up again only when its function has room for a
  translation slot, so a request parked at the cap waits for one of its
  function's translations to end even when another request has meanwhile
  filled its page.
- Three sets of overflow vectors of 64 × 32 bits (6,144 flops) are kept so
  that the queue never refuses an invalidation, and a function that
  overflows is swept whole, which costs 256 scan operations.
- If software clears PRI-stopped before the host has ended its page
  requests and responses of the function, a late page response can match a
  new group after 16 reuses of its index. The interface makes this a
  software obligation that the block does not check.
- The transaction layer must route translation completions by requester.
  A completion misrouted to another function cannot be told from that
  function's own answer.
- A DMA request presented without room holds the port for every function
  until its own function has room.
- A DMA request that crosses a 4 KiB boundary is not checked.
- The request bound of the interface grows along a chain of up to 64
  requests of one function, because each may give up its translation at a
  drain and ask again in turn.
- The constants of the bounds (the pipeline pass *P* = 32 *S* + 64, 1,024
  cycles per wait round, four cycles per scan operation) are estimates from
  the architecture and are not measured.
- The fault log takes up to three faults a cycle, which costs area.
- The two protocol models run at the small sizes given in the Protocol
  models section of the architecture.
