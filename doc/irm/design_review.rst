Interrupt remapper design review
================================

Each row of the table is a fault found by working concrete cases through the
plan of the remapper and through the changed design. Every fault is fixed in
the architecture and the interface specification, and the last column names
the test or run that covers it. Tests are named with their suite (``top`` or
``sys`` under ``dv/irm``) and described in the test plan.

Four budgets hold when recomputed from the design. A remapped hit presents
``m_int_valid`` in cycle 5, 16 engines give about 0.078 postings a cycle
against 0.06 at 100 cycles of memory latency, each pipeline stage fits a
2.5 ns cycle, and one AXI ID per engine meets the ID rule of atomic
transactions.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - id
     - failing case
     - severity
     - fix, or reason for none
     - test or run
   * - M1
     - Three MSIs coalesce on one fetch of handle H. The fill lands, fills of
       other fetches delay the replays, and invalidate-entries for H takes
       effect. The stale mark only stopped fills, so the replays, whose
       slots had moved to the new epoch, post with the old entry after the
       completion wait has finished and the descriptor has been freed.
     - high
     - A fill writes its tag in cycle 1, where invalidations apply. A fetch
       stays open to stale marking until its last replay has passed cycle 1,
       and replays of a stale fetch read the entry again.
     - sys ``fill_replay_invalidate``, ``inv_race_fill``, ``inv_race_replay``,
       ``inv_race_all``, the invalidation model
   * - M2
     - A device storms one valid posted vector. Each engine issues its first
       atomic a cycle after taking an interrupt, so nothing merges, all 16
       engines are held for about 205 cycles, the queue fills and every
       device drops to about 0.08 interrupts a cycle.
     - high
     - A 16-entry posting buffer, merging into any posting that has not
       issued its first atomic, at most one posting per descriptor word in
       progress, and the oldest eligible posting to a free engine.
     - sys ``posted_storm_isolation``, the posting model
   * - M3
     - With SN set, a non-urgent posting sets ON and sends nothing, and an
       urgent posting then sees ON set and sends nothing either. A merge
       that ORs in only the vector bit loses the urgent bit the same way.
     - medium
     - An urgent posting notifies whenever the old SN is set, and merges OR
       in the urgent bit.
     - sys ``urgent_under_sn``, top ``posted``, the posting model
   * - M4
     - A device sends an MSI every 15 cycles, each on a new not-present
       handle, below a containment limit counted in slots held, and aims the
       handles at one set at a time, so its faulting entries evict others'
       entries, their misses back up on the one free engine and the port
       stalls for everyone.
     - high
     - Containment counts faulting fetches per requester over a window, in a
       32-entry table in flops. A faulting entry takes only an invalid or a
       faulting way.
     - sys ``isolation_fault_single``, ``isolation_fault_cycling``,
       ``contain_cycling``, ``contain_below_threshold``
   * - M5
     - A contained device's bit in a 65,536-bit RAM survives a reset in
       mid-traffic, so after reset its MSIs are dropped with no logged cause,
       and from a random start any requester can read as contained.
     - medium
     - The containment table is 32 entries in flops, cleared by reset, and
       no RAM holds control state that reset must clear.
     - sys ``reset_contained_device``
   * - M6
     - Eight devices each own an aligned block of 64 handles at 64\ *d* and
       use vectors 0 to 7. The set index XORed handle bits 5:0, 11:6 and
       15:12 in the same bit order, so each handle fell in set *v* XOR *d*,
       eight handles shared each of sets 0 to 7 and every lookup missed.
       Sixteen devices with 16 vectors in blocks of 64 or 4,096 put 256
       handles in 16 sets the same way.
     - medium
     - Handle bits 5:0 are kept and each of bits 6 to 15 XORs in a skewed
       column of a fixed table. Over 2 to 64 devices with aligned blocks of
       4 to 4,096 handles and at most 256 in use, no set holds more than
       four handles.
     - tasks ``test_aligned_blocks`` and ``test_layout_family`` of the cache
       unit testbench
   * - M7
     - The derivation of the completion bound assumed at least 11 busy
       engines whenever ``post_space`` is low. Six words each with a posting
       past its AtomicStore, a waiting posting in epoch 0 and, after a
       completion wait, one in epoch 1 fill 12 buffer entries with only 6
       engines busy.
     - low
     - At least 6 engines are busy when ``post_space`` is low, and each
       other interrupt is charged a sixth of an engine occupancy, which
       raises its term in the bound to ⌈11\ *L*/24⌉ + 14\ *R* + 32.
     - the completion bound, checked by ``make test`` in every top-level and
       system test within the limits listed in ``doc/irm/known_issues.rst``
   * - M8
     - Eight fetch engines are busy and slot S parks. An engine frees, and
       before S's re-lookup reaches cycle 3 a new miss already in the
       pipeline takes it. Misses keep arriving, so S can lose every freed
       engine and its interrupt has no completion bound.
     - medium
     - While a slot is parked, a re-lookup is in the pipeline or a PARK
       result is in cycle 4, a new miss parks instead of taking an engine,
       and only the re-lookup in its cycle 3 may take one. A slot parks at
       most once.
     - task ``test_park_priority`` of the cache unit testbench, the bound
       checker of ``sk_irm_cache``, and the completion bound, checked by
       ``make test`` in every top-level and system test within the limits
       listed in ``doc/irm/known_issues.rst``
   * - M9
     - Slots waiting on one fetch were replayed lowest first. MSIs of the
       same handle that keep joining the fetch in lower slots are each
       replayed ahead of a waiting higher slot, without limit.
     - low
     - Replays of a fetch go round robin, from the lowest slot above the
       one replayed last.
     - the bound checker of ``sk_irm_cache`` and the completion bound,
       checked by ``make test`` in every top-level and system test within
       the limits listed in ``doc/irm/known_issues.rst``
   * - M10
     - An MSI misses and its entry read is held while software moves the
       table and publishes invalidate-all and a completion wait. The read
       returns after the invalidation, the engine is stale and reads again,
       but at the address it formed from the old table base, so the old
       entry is cached and delivered after the completion wait.
     - high
     - An engine holds no address. Every read, first or again, is formed
       from the engine's handle and the ``TABLE_BASE`` and ``TABLE_SIZE`` of
       its issue cycle, and a handle beyond the table reads nothing and
       faults with HANDLE_RANGE.
     - top ``table_move_stale_fetch``, ``table_shrink_in_flight``,
       ``table_move_random``, and the cache bench's base and size changes
   * - M11
     - ``MSG_VECTOR`` is written with kind 3, and the own message goes out
       with kind 3, which ``m_int`` never carries.
     - low
     - A write of kind 3 keeps the stored kind.
     - top ``own_message_kind``, ``registers``
   * - M12
     - The table moves across a 4 GiB boundary. Between the writes of
       ``TABLE_BASE_LO`` and ``TABLE_BASE_HI`` an entry read goes to a base
       made of the new low half and the old high half, and the entry read
       there can post to any address.
     - high
     - A write of ``TABLE_BASE_LO`` is held and applied with the next write
       of ``TABLE_BASE_HI``. A move that changes the size writes the smaller
       size first and the new size last.
     - top ``table_base_halves``
   * - M13
     - A fetch whose handle the new ``TABLE_SIZE`` puts beyond the table is
       stale when its beat is discarded. Unless the range decision clears
       the stale bit, the engine replays and asks to read again without end.
     - medium
     - The range decision is taken in the read state and clears the stale
       bit as a granted read does, so the replays end the engine.
     - cache bench, table size cut below a read in flight
