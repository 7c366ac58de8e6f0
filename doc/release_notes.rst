Release notes
=============

Release 1.3
-----------

Release 1.3 mends the full-size synthesis timing of the IOMMU and adds no
feature. Both blocks keep their ports and registers, and the remapper's RTL
is that of release 1.2.

IOMMU changes:

- The context fetch forms each buffer's read address when the buffer is
  taken, so the read issue only selects a stored address.
- The walker limit keeps which walkers share an owner in registers beside
  the owners, registers the walkers of the last reservation and start
  decoded, and tells two capped RIDs apart by each slot's match bit for
  walker 0.
- When a start and a reservation name the same walker, its match bits
  follow the start, as its owner does. ``sk_ptw`` never does this, and the
  assertion ``a_start_rsv_apart`` checks it in every test.
- The miss acknowledge, fetch done and buffer-available flag of the
  context unit no longer take ``rst_n`` through a gate, which carried the
  reset port into the request unit's slot state.
- The free-slot pick of the request entry and the first-hit pick of the
  micro-TLB form the lowest set bit in log depth, with the new library
  module ``sk_lowest_one``.
- The layout gives the unit inputs of the walker reservation, which runs
  from ``sk_req`` through ``sk_ptw`` back into ``sk_req`` in one cycle, a
  hold minimum of 200 ps instead of 50 ps, so the unit layouts no longer
  pad it with hold buffers.
- ``make synth`` fails when a block's worst setup slack is below its floor,
  which is zero, and ``make ci`` runs it.
- The race test ``walker_two_rids_capped`` and the cover point
  ``cp_walker_two_capped`` reach two capped RIDs waiting with no other slot
  waiting.

The release passed:

- ``make synth``: the IOMMU with no negative slack, +103.3 ps with wires by
  fan-out and +5 ps by the layout estimate, at 307,963 cells, and the
  remapper with +90.7 ps and +33 ps at 95,784 cells.
- ``make ci`` from a clean checkout with an empty home folder, in
  ``.ci/run``: lint, 175 test runs (103 of the IOMMU, of which
  ``fault_isolation_hostile`` fails as a listed known issue, and 72 of the
  remapper), elaboration, the full-size synthesis of both blocks, coverage
  (IOMMU 99.9% of lines and 99.8% of branches, remapper 99.6% and 99.5%,
  every cover point hit), every proof and the 60 mutant rows (56 killed, 1
  proved equivalent, 3 waived), in 1,653 s on eight cores.
- ``make pnr BLOCK=iommu``: every unit routed with no router DRC violation,
  no negative setup or hold slack at either corner and every equivalence
  proved, the block timed whole from its unit layouts with no negative
  slack (+41.0 ps setup at WC, +8.8 ps hold at BC), and the block's netlist
  passing its top-level test and a reset from an unknown start.

The fault-isolation target with 48-read hostile tables is still missed.
``make model`` and the remapper's layout were not run again, because no
protocol model and none of the remapper's RTL changed.

Release 1.2
-----------

Release 1.2 mends faults of the IOMMU and the interrupt remapper of release
1.1 and adds no feature. Both blocks keep their ports and registers.

IOMMU changes:

- A device-entry fetch takes ``DT_BASE`` and ``DT_SIZE`` together when it
  starts. The address used to be formed from ``DT_BASE`` when the read was
  issued, so a table moved while the read waited on the memory port was read
  beyond its new size.
- A write of ``DT_BASE_LO`` takes effect with the next write of
  ``DT_BASE_HI``, so a table move never exposes a base made of two writes.
- The invalidation valid of the command unit, the buffer release of the
  request unit and the PASID-context ready of the context unit no longer
  take ``rst_n`` through a gate. That gate carried the reset port through
  three units, and the block timed whole missed the clock by 688.7 ps.
- The fill-channel checker allows a fill to be withdrawn in an invalidation
  window, as the design does, and the race suite has a test of fill
  backlogs under invalidations.
- The layout run times the IOMMU whole from its unit layouts at both
  corners.

Remapper changes:

- A fetch engine forms every entry read, the first and each read again of a
  stale fetch, from the ``TABLE_BASE`` and ``TABLE_SIZE`` of its issue
  cycle. A stale fetch used to read again from the table it started with,
  so an entry of a moved and invalidated table could still be delivered
  after the completion wait. A handle beyond the current table reads nothing
  and faults with HANDLE_RANGE.
- A write of ``TABLE_BASE_LO`` takes effect with the next write of
  ``TABLE_BASE_HI``, so a table move never exposes a base made of two
  writes.
- A write of kind 3 to ``MSG_VECTOR`` keeps the stored kind, so the own
  message never carries kind 3.

Checks that only printed their figures now fail past them: fault isolation
at 10% and all-hit throughput with late releases at 0.95 in the IOMMU's
system runs, the throughput and isolation runs of the remapper's system
suite, and ``s_req_ready`` in the second cycle after reset at the top
level, in the system suite and in the gate-level start from X. The
specifications state several outcomes that they had left open.

The release passed:

- ``make ci`` from a clean checkout with an empty home folder, in
  ``.ci/run``: lint, 174 test runs (102 of the IOMMU, of which
  ``fault_isolation_hostile`` fails as a listed known issue, and 72 of the
  remapper), elaboration, coverage (IOMMU 99.9% of lines and 99.8% of
  branches, remapper 99.6% and 99.5%, every cover point hit), every proof
  and the 60 mutant rows (56 killed, 1 proved equivalent, 3 waived), in 62
  minutes on eight cores.
- ``make pnr`` for both blocks. Every unit routed with no router DRC
  violation and no negative setup or hold slack at either corner at
  400 MHz, every routed netlist proved equal to its RTL, each block timed
  whole from its unit layouts with no negative slack (IOMMU +16.6 ps setup
  at WC and +2.2 ps hold at BC, remapper +118.1 ps and +15.3 ps), and both
  blocks' netlists passing their top-level test and a reset from an unknown
  start.

``make model`` was not run again, because no protocol model changed.

Release 1.1
-----------

Release 1.1 adds the interrupt remapper ``sk_irm`` to the IOMMU of release
1.0. The two blocks share only the library modules of ``rtl/lib``, which
gained a one-hot encoder (``sk_onehot_index``) that only the remapper uses.
The IOMMU's RTL is that of release 1.0.

The release contains:

- The IOMMU ``sk_iommu``, unchanged, with every feature and figure of
  release 1.0.
- The interrupt remapper ``sk_irm``: remappable and compatibility MSIs, a
  256-entry entry cache with eight fetch engines, posted interrupts through
  16 atomic engines with the notification rule, the command ring with
  invalidation and completion wait behind an epoch drain, the fault log
  ring, containment of a faulting requester, APB4 registers and the AXI
  memory port. Its specification is ``doc/irm/interface.rst``, which also
  states the completion bound of every interrupt.
- The specification of the address translation cache ``sk_atc``
  (``doc/atc/interface.rst``), its architecture, design review, test plan,
  register header and two protocol models. The block has no RTL in this
  release.

Changes to the remapper since it first ran at the top level:

- The entry cache's set index depends on the handle alone, through a fixed
  skewed fold of its upper bits, so that handles numbered after requester
  IDs and aligned blocks of handles spread over the sets.
- A parked interrupt keeps the next free fetch engine, and replays of a fetch
  go round robin, so that every interrupt ends within the stated bound.

The release passed:

- ``make ci`` from a clean checkout with an empty home folder, in
  ``.ci/run``: lint, 163 test runs (98 of the IOMMU, 65 of the remapper),
  elaboration, coverage (remapper 99.6% of lines and 99.4% of branches),
  every proof and the 60 mutant rows (56 killed, 1 proved equivalent, 3
  waived). The run took 61 minutes on eight cores, past the hour aimed at,
  because the coverage build's tests take about 45 minutes of it.
- ``make pnr BLOCK=irm``: every unit of the remapper routed with no router
  DRC violation and no negative setup or hold slack at either corner at
  400 MHz, every routed netlist proved equal to its RTL, and the block's
  netlist passing ``smoke`` and a reset from an unknown start.
- ``make model``: the six protocol models without error.

The limits of each block are listed in ``doc/known_issues.rst``,
``doc/irm/known_issues.rst`` and ``doc/atc/known_issues.rst``. No test, proof
or model finds a data corruption or a hang in either released block.

Release 1.0
-----------

Release 1.0 is the IOMMU ``sk_iommu``. It passed ``make ci``, ``make pnr``
for every unit with the gate-level runs of the whole block, and ``make
model``. It did not meet the fault-isolation target with 48-read hostile
tables (17.8% against 10%) during the onset before containment, and its
full-size synthesis shows negative slack before repair that every routed
unit meets.
