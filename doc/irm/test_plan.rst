Interrupt remapper test plan
============================

The remapper is verified by two unit benches and two top-level suites. The
unit bench of the entry cache (``dv/irm/unit/cache``) drives ``sk_irm_cache``
at its pipeline ports, and the unit bench of the posting unit
(``dv/irm/unit/post``) drives ``sk_irm_post`` with results, memory responses
and ``m_int`` back-pressure. The top-level suite (``dv/irm/top``) drives
``sk_irm`` through the MSI, memory, APB and interrupt-port models, and checks
every message, posting, fault record and register against the reference model.
Every test runs from a fixed seed with the bound checkers of ``dv/sva``.
``make coverage BLOCK=irm`` builds every bench with line and branch coverage
and with the covergroups of ``dv/cov/sk_irm_cover.sv``, and must reach 90% of
the lines and of the branches, counted together over ``rtl/irm`` and the
modules of ``rtl/lib`` that the remapper instantiates. Lines excluded from
that figure are listed with their reasons in ``dv/cov/exclusions.txt``.

Unit benches
------------

.. list-table::
   :header-rows: 1

   * - bench
     - what it checks
   * - ``cache``
     - Hits and misses, three misses coalesced on one read, a read error
       faulting all three, invalidation of a range and of every handle,
       stale fetches (an invalidation while the read is out, between the
       fill and its replays, and one cycle ahead of a replay, also with that
       replay killed), the faulting-fill rule, parking with eight engines
       busy, the three source checks, reserved bits, pass-through and
       decoded faults, epochs on the busy bits, and a random phase with
       resets in mid-traffic. Lookups are checked against the window of
       entry values that the specification allows. The set index is checked
       against the bench's own model of the fold: aligned runs of 64 handles
       owned by requesters 0x0D00 + *k*, the 1,952 layouts of aligned blocks
       of 4 to 4,096 handles for 2 to 64 devices with at most 256 handles in
       use (no set above four), and the 8 x 8 and 16 x 16 layouts in blocks
       of 64 and 4,096 handles, filled by a first pass of lookups, after
       which every lookup of a second pass must hit. While a slot is parked,
       a new miss parks even with an engine free, so the parked slot takes
       the engine. A stale engine whose table base moved while its read was
       out reads again at the new base, after a stale beat and between its
       fill and its replays, and a table size cut below the handle of a read
       in flight ends it with no second read and a HANDLE_RANGE fault for
       every waiting slot.
   * - ``post``
     - Posting against a memory with real descriptors, both atomics, 1 to
       300 cycles of latency, responses out of order between engines and in
       either order within an AtomicLoad, SLVERR on chosen words, a CPU
       model that consumes and changes SN and NDST by compare-and-swap, the
       notification rule, urgent postings under SN alone and merged, merges
       only before the AtomicStore, no overlap of two postings of one word,
       oldest eligible first, DESC_ACCESS on either atomic, the credit and
       busy outputs, cycle-5 presentation of a message, a storm on one
       vector holding one engine and one buffer entry, and resets in
       mid-traffic.

Top-level suite
---------------

Every test of ``dv/irm/top`` runs the block with the memory model (50 to 300
cycles of latency and back-pressure unless the test sets a latency), the CPU
model, the APB driver and the interrupt sink, and checks every message,
posting, fault record and register against the reference model. At the end
of each phase the scoreboard accounts for every accepted MSI as a message, a
posting, a merge, a logged or merged record, or a counted drop. It takes an
interrupt as merged when a later AtomicStore of its word sets its vector, and
checks every interrupt that ended against the completion bound of the
interface, with the memory latency and address wait measured in that test.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``smoke``
     - Remapped hits and misses and the fields of each message.
   * - ``hit_latency``
     - Cycles from the MSI handshake to ``m_int_valid`` for a remapped hit
       (figure).
   * - ``remap_throughput``
     - Remapped interrupts per cycle at all hits from 64 devices with
       ``m_int`` always ready (figure).
   * - ``posted``
     - Notification with ON and SN clear, none with ON set, suppression
       under SN, an urgent posting under SN with ON set, a follower that
       collects an urgent merge while the first posting waits on the address
       channel, and software clearing SN and finding ON.
   * - ``posting_errors``
     - SLVERR on each atomic, DESC_ACCESS records, and the same descriptors
       working after the errors.
   * - ``post_throughput``
     - Postings per cycle at all hits, 64 descriptors, memory latency 100
       cycles (figure).
   * - ``subhandle_range``
     - Subhandle addition, the 17-bit sum and HANDLE_RANGE.
   * - ``compat``
     - Compatibility format blocked, passed through with each kind, and an
       invalid kind.
   * - ``entry_checks``
     - NOT_PRESENT, RESERVED for each reserved field and value, and each
       source-check kind passing and failing.
   * - ``table_read_error``
     - TABLE_READ on an entry read, and a later read of the same handle.
   * - ``invalidate``
     - Invalidate-entries over a range and invalidate-all with completion
       waits by store and by interrupt, and a posted entry moved to another
       descriptor behind 300-cycle atomics.
   * - ``containment``
     - Containment of a device faulting on uncached handles, the CONTAINED
       record, ``CONTAIN_DROPS``, release-device, counts that end with their
       window, and a full table.
   * - ``fault_log``
     - Record fields of every code, merging of repeats while the writes are
       held, a record write error, and a disabled log.
   * - ``log_overflow``
     - A full ring, ``LOG_DROPS``, overflow status, and a burst into the full
       log taken at the port rate.
   * - ``illegal_command``
     - Every illegal form halts the ring with its record, and the restart.
   * - ``command_read_error``
     - A read error on a command halts the ring with CMD_READ.
   * - ``registers``
     - Reset values, read and write fields, W1C bits, PSLVERR on unmapped and
       misaligned offsets, and the clearing writes.
   * - ``register_readback``
     - A read in the transfer after a write sees the written value, also for
       the registers held by units.
   * - ``own_interrupt``
     - ``irq`` as a level, and the own message, where several events before
       it is sent make one message.
   * - ``axi_unexpected``
     - Stray read beats and write responses are dropped and flagged.
   * - ``reset_mid_traffic``
     - Reset with interrupts, fetches, postings and commands in flight, and
       the block serving again after it.
   * - ``random``
     - Mixed traffic from many devices over remapped, posted and faulting
       entries, entry changes with invalidations and completion waits, CPU
       consumption, SN changes and migrations, and SLVERR, on seeds 1 to 6.
       Entries are rewritten with postings in flight, and every entry of a
       descriptor is moved to a new one, with the old one freed after the
       completion wait.
   * - ``table_move_stale_fetch``
     - An MSI misses and its entry read is held while the table base moves
       and an invalidate-all and a completion wait are issued, and the read
       returns after the invalidation has taken effect. The entry is read
       again from the new table, and every message of the handle, the one in
       flight included, carries the new entry.
   * - ``table_shrink_in_flight``
     - As ``table_move_stale_fetch``, with ``TABLE_SIZE`` cut so that the held
       handle lies beyond the new table. The old entry is never read again or
       used, and later MSIs of the handle fault with HANDLE_RANGE.
   * - ``table_move_random``
     - Eight table moves of random size under remapped traffic, a quarter of
       the entry reads held for up to 800 cycles, on seeds 1 to 3. Each old
       table is scribbled after its completion wait, and no read of it and
       no message from it may follow.
   * - ``own_message_kind``
     - Writes of kind 3 to ``MSG_VECTOR``, also with byte strobes and with a
       read in the next transfer, keep the stored kind and write the vector,
       and the own message carries the kept kind.
   * - ``table_base_halves``
     - A write of ``TABLE_BASE_LO`` alone, toward a table whose high half
       differs, then an invalidate-all and MSIs that miss. Every entry read
       goes to the old table, every message carries its entry, and
       ``TABLE_BASE_LO`` reads the value written. After ``TABLE_BASE_HI``, an
       invalidate-all and a completion wait, reads and messages come from the
       new table. Entries at the old high half and the new low half are never
       used.

System suite
------------

The tests of ``dv/irm/sys`` use the same harness and models as the top-level
suite and aim at hostile devices, races with software, resets and the targets.
Races that depend on internal timing sweep the software action over every
cycle offset of a window.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``fill_replay_invalidate``
     - Three MSIs coalesce on one fetch, and an invalidation and a completion
       wait come between the fill and the delayed replays. Nothing uses the
       old entry after the wait, and no atomic reaches the descriptor freed
       after it (design review M1).
   * - ``invalidation_between_read_and_fill``
     - The entry changes and is invalidated while its read is outstanding, and
       the interrupts use the new entry.
   * - ``inv_race_fill``
     - An invalidation swept over every cycle offset around the return of an
       outstanding read of its handle. The old entry is never cached behind it
       (invalidation model race C1).
   * - ``inv_race_replay``
     - Two coalesced MSIs on a handle made not present, with the invalidation
       swept around the first replay (invalidation model race C2).
   * - ``inv_race_all``
     - As ``inv_race_replay``, with invalidate-all and a second waiting slot
       (invalidation model race C3).
   * - ``table_read_error_coalesced``
     - An AXI error on an entry read shared by three coalesced interrupts
       faults all three and caches nothing.
   * - ``post_words_slow_load``
     - Two postings to two words of one descriptor, the first AtomicLoad
       answered 300 cycles late. Exactly one notification, and both vectors
       handled (a race of the posting model).
   * - ``post_load_error_other_word``
     - SLVERR on an AtomicLoad, then a posting to the other word notifies
       (a race of the posting model).
   * - ``atomic_error_pending``, ``atomic_error_control``
     - SLVERR on the AtomicStore (no AtomicLoad, no notification) and on the
       AtomicLoad, each with its DESC_ACCESS record.
   * - ``urgent_under_sn``
     - A non-urgent and then an urgent posting under SN, and an urgent
       interrupt merged into a waiting non-urgent posting. Both urgent cases
       notify (design review M3).
   * - ``migration_between_atomics``, ``sn_change_between_atomics``
     - NDST or SN changed by compare-and-swap between the two atomics of a
       posting. The notification follows the old control word, and no vector
       is lost.
   * - ``completion_wait_slow_postings``
     - A completion wait behind postings answered 300 cycles late completes
       only after their last responses.
   * - ``full_log_completion_interrupt``
     - A completion-wait interrupt with the fault log full is raised without
       delay.
   * - ``storm_not_present``, ``storm_beyond_table``, ``storm_other_device``
     - Storms on a not-present handle, on a handle beyond the table and on
       another device's handle, each with the log full, while the other
       devices are served.
   * - ``contain_cycling``, ``contain_below_threshold``
     - A device cycling through uncached bad handles is contained, and one
       cycling at the highest rate below the threshold is never contained
       (design review M4).
   * - ``reset_alone``, ``reset_mid_traffic_first_cycle``
     - Reset alone and in mid-traffic, then an MSI, an APB access and a
       command-ring doorbell from the first cycle after reset.
   * - ``reset_contained_device``
     - Reset with a contained device, then an MSI from it in the first cycle
       after reset is served (design review M5).
   * - ``remap_throughput_64``, ``hit_latency``, ``post_throughput_64``
     - The throughput and latency figures of record, each failing past its
       limit (0.95 per cycle, cycle 5, 0.06 per cycle). ``hit_latency`` uses
       handles 64 to 127, and a measured interrupt whose entry is read again
       fails as not a hit.
   * - ``remap_throughput_rid_handles``
     - Remapped interrupts per cycle at all hits for 64 requesters
       0x0D00 + *k* owning handle 256 + *k*, first on one bus, then spread
       over eight buses, then with each requester owning four handles 64
       apart. The figure is the worst phase, against 0.95.
   * - ``isolation_fault_single``, ``isolation_fault_cycling``,
       ``posted_storm_isolation``
     - Others' throughput lost to a faulting device (single bad handles,
       cycling uncached bad handles) and to a posted storm, with 64 devices
       round robin against the same run with the attacker's turns idle, each
       failing above 10% (design review M2 and M4).
   * - ``random``
     - Mixed traffic, commands, software actions and errors on seeds 1 to 6,
       with entries rewritten and descriptors moved while postings on them
       are in flight.

Proofs
------

``make formal`` proves four properties of the remapper with SymbiYosys by
k-induction, and runs each property again as concurrent SVA, the first three
in a simulation with random stimulus and the drain in every top-level and
system test.

.. list-table::
   :header-rows: 1

   * - proof
     - what it proves
   * - ``sk_irm_log``
     - Faults accepted equal the REPEAT + 1 of every record written with an
       OK response, plus the ``LOG_DROPS`` increments, plus what is held,
       queued or being written. ``LOG_TAIL`` moves by one only after an OK
       response. The write channel holds until ready, with one write
       outstanding. Full size.
   * - ``sk_irm_msi``
     - A slot is never given while owned, is freed only while owned, and
       every owned slot is in exactly one place. ``s_msi_ready`` is a
       register, and the epoch changes exactly on a FLIP in cycle 1. At 4
       and at 32 slots.
   * - ``sk_irm_post``
     - At most one posting of a word is in the engines at a time, no merge
       enters a posting whose AtomicStore is out, the store carries every
       merged bit, a posting merges or takes one entry, and the buffer's
       ages form an order. Full size, with postings to the four pending
       words of one descriptor.
   * - ``sk_irm_drain``
     - A completion wait reports its drain only after its FLIP has passed
       cycle 1, and no interrupt of the old epoch is then left in the block.
       Each LOOKUP, PASS or REPLAY that containment does not kill takes the
       current epoch in cycle 1 as a ghost value, kept through cycles 2 to 4
       and the delivery queue until the ``m_int`` handshake, and in the
       posting buffer and engines until the posting ends. A merge adds its
       epoch to the posting it joins, and a LOOKUP that misses is followed
       until its MISS or PARK result. The proof also shows that the busy bits
       of ``sk_irm_msi``, ``sk_irm_cache`` and ``sk_irm_post`` cover every
       interrupt that each unit holds, and that the delivery queue is never
       pushed when full. The whole block at 4 slots, 2 fetch engines, 2
       posting engines, 6 buffer entries (the least that the posting credit
       allows) and 64 sets, by k-induction at depth 8. The array of the
       entry RAM is cut, so a read returns any value that holds until the
       next read, and every port is free, the memory responses included. A
       notification is not counted, because it is not part of its posting.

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
