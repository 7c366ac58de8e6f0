Sikasso-IOMMU known issues
==========================

The following are not yet in the repository:

- The protocol models of the invalidation protocol and the lookup pipeline
  are not yet written, so no counterexample from them has become a test.
