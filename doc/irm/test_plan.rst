Interrupt remapper test plan
============================

The remapper is verified by two unit benches and a top-level suite. The
unit bench of the entry cache (``dv/irm/unit/cache``) drives ``sk_irm_cache``
at its pipeline ports, and the unit bench of the posting unit
(``dv/irm/unit/post``) drives ``sk_irm_post`` with results, memory responses
and ``m_int`` back-pressure. The top-level suite (``dv/irm/top``) drives
``sk_irm`` through the MSI, memory, APB and interrupt-port models, and checks
every message, posting, fault record and register against the reference
model. Every test runs from a fixed seed with the bound checkers of
``dv/sva``. The coverage run (``dv/cov/coverage.py --block=irm``) builds every
bench with line and branch coverage and with the covergroups of
``dv/cov/sk_irm_cover.sv``, and must reach 90% of the lines and of the
branches of ``rtl/irm``. Lines excluded from that figure are listed with their
reasons in ``dv/cov/exclusions.txt``.

Cover points
------------

Each cover point is a covergroup bound into the unit named in its
description. A cover point is hit when every one of its bins is hit in at
least one test.

.. list-table::
   :header-rows: 1

   * - cover point
     - hit when
   * - ``cp_fetch_join``
     - A miss joins an open fetch of its handle, and a third slot joins one
       fetch while the first two still wait on it (``sk_irm_cache_fetch``).
   * - ``cp_replay_bounce``
     - A replay finds its fetch stale in cycle 1 and its slot goes back to
       the fetch, and a bounced replay is killed by containment in the same
       cycle (``sk_irm_cache_fetch``).
   * - ``cp_stale_reread``
     - A fetch marked stale discards its read beat and reads again, reads
       again before its fill has been written, and reads again after its
       fill while replays remain (``sk_irm_cache_engine``).
   * - ``cp_faulting_fill``
     - A faulting entry is filled into an invalid way, into a faulting way,
       and is not cached because its set has neither
       (``sk_irm_cache_tags``).
   * - ``cp_park``
     - A miss parks its slot because all eight fetches are busy, and a
       parked slot is looked up again (``sk_irm_msi``).
   * - ``cp_containment``
     - A requester is contained, an interrupt of a contained requester is
       dropped in cycle 1, and a release-device command frees a contained
       requester (``sk_irm_msi_contain``).
   * - ``cp_post_merge``
     - A posting merges into a waiting posting in the buffer, into an engine
       that has not been granted its AtomicStore, and into an engine whose
       AtomicStore waits on the address channel (``sk_irm_post``).
   * - ``cp_word_busy``
     - A waiting posting is passed over by a free engine because its word
       is in progress, and a posting merges into such a follower
       (``sk_irm_post_buffer``).
   * - ``cp_notify``
     - The old control word gives each notification case: ON and SN clear
       (sent), urgent with SN set and ON clear (sent), urgent with SN and
       ON set (sent), ON set with SN clear (suppressed), and SN set on a
       posting that is not urgent (suppressed) (``sk_irm_post_engine``).
   * - ``cp_desc_access``
     - A posting ends with DESC_ACCESS after an error on its AtomicStore, and
       after an error on its AtomicLoad (``sk_irm_post_engine``).
   * - ``cp_drain_wait``
     - A completion wait has flipped the epoch and waits for an interrupt of
       the old epoch in cycles 2 to 4 of the pipeline, and for a posting or
       message of the old epoch (``sk_irm_cmd``).
   * - ``cp_log_merge``
     - A fault merges into the newest waiting record, a record is written
       with REPEAT above 0, and a fault is refused by a record whose REPEAT
       is 255 (``sk_irm_log``).
   * - ``cp_log_drop``
     - A record is dropped because the ring is full, a fault because the
       record queue is full, a fault or record because ``CTRL.LOG_EN`` is
       0, and a record because its write had an error response
       (``sk_irm_log``).
   * - ``cp_axi_unexpected``
     - A read beat and a write response arrive with an ID that has no
       transaction outstanding (``sk_irm_csr_axi``).
   * - ``cp_int_arbiter``
     - The ``m_int`` arbiter transfers a message of the delivery queue, a
       notification and the block's own message, each while another source
       waits (``sk_irm_post``).
