Release notes
=============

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
