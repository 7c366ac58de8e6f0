Sikasso interrupt remapper architecture
=======================================

The remapper is built from seven units around one lookup pipeline.
``sk_irm_msi`` takes MSIs from the port into 32 interrupt slots and owns the
pipeline entry. ``sk_irm_cache`` carries cycles 1 to 4 of the pipeline, holds
the entry cache and fetches entries from memory. ``sk_irm_post`` carries out
postings and drives ``m_int``. ``sk_irm_cmd`` runs the command ring,
``sk_irm_log`` the fault log and the block's own interrupt, and ``sk_irm_csr``
the registers. ``sk_irm_csr_axi`` holds the AXI memory port with its read and
write arbiters and the guard of stray responses. The units share the
definitions of ``rtl/irm/sk_irm_defs.vh`` and the library modules of
``rtl/lib``.

.. code-block:: text

           s_msi                                         m_int
             |                                             ^
        +----v-----+  p1 ops   +-----------+  results  +---+--------+
        | sk_irm_  +---------->| sk_irm_   +---------->| sk_irm_    |
        | msi      |<----------+ cache     |           | post       |
        | slots,   | fill and  | tags, RAM,|           | buffer,    |
        | arbiter, | replay    | checks,   |           | engines,   |
        | contain  | requests  | fetches   |           | m_int arb  |
        +--^----+--+           +--+-----+--+           +--+------+--+
           |    |                 |     |                 |      |
           |    +---------+-------|-----+-----------------|------+
    inv,   |       faults |       | entry reads           | atomics
    flip   |              |       |                       |
        +--+-------+  +---v-----+ |                       |
        | sk_irm_  +->| sk_irm_ | |                       |
        | cmd      |  | log     | |                       |
        +--+-------+  +-+-----+-+ |                       |
           |            |     |   |                       |
           |  irq <-----+     |   |                       |
           |                  |   |                       |
        +--v------------------v---v-----------------------v--+
        |  sk_irm_csr_axi: AXI memory port, read and write   |
        |  arbiters, guard                                   |
        +------------------------+---------------------------+
                                 |
                               m_axi

               s_apb
                 |
        +--------v---------+
        |  sk_irm_csr:     |
        |  APB4 registers  |
        +------------------+

Lookup pipeline
---------------

Every operation on the entry cache passes through one pipeline with no stall
inside it. The entry arbiter in ``sk_irm_msi`` gives cycle 0 to one operation
a cycle. Its order is: command operations, fills, replays, re-lookups of
parked slots, and new MSIs from the port. ``s_msi_ready`` is registered and
promises cycle 0 to the port, so the arbiter lowers it for one cycle when an
internal operation waits, and that operation enters in the following cycle.

.. list-table:: Pipeline
   :header-rows: 1

   * - cycle
     - unit
     - work
   * - 0
     - msi
     - port handshake, format decode, handle add and range check, set index,
       slot taken, or an internal operation selected; stage-1 registers
       loaded
   * - 1
     - msi, cache
     - containment compare (msi), epoch taken or flipped (msi), tag compare
       over the four ways of the set, invalidation of valid bits and stale
       marking of fetches, tag and valid write of a fill, way choice
   * - 2
     - cache
     - RAM read of the hit way, or RAM write of a fill
   * - 3
     - cache
     - entry from the RAM or from the replay's fetch; present, reserved,
       source and mode checks; message, posting or fault formed
   * - 4
     - cache
     - results registered: message to the delivery queue, posting to the
       posting buffer, fault to the log, miss to the fetch engine, slot end
       to msi

.. list-table:: Operations
   :header-rows: 1

   * - operation
     - from
     - effect
   * - LOOKUP
     - port or parked slot
     - tag compare, then RAM read and checks, or miss
   * - PASS
     - port
     - compatibility pass-through, message from the decoded MSI
   * - FAULT
     - port
     - fault decided in cycle 0 (format or range), carried to cycle 4
   * - REPLAY
     - fetch engine
     - a waiting slot with its fetch's entry, no tag compare
   * - FILL
     - fetch engine
     - tag write in cycle 1, RAM write in cycle 2
   * - INV
     - command unit
     - clears matching valid bits and marks matching fetches stale
   * - FLIP
     - command unit
     - flips the epoch in cycle 1

The queues behind the pipeline are reserved by credit: an operation that can
produce a message or a posting enters only while ``sk_irm_post`` shows room
for six more of each (``post_space``). Faults never wait: the log drops what
it cannot take.

The set index depends on the handle alone. Handle bits 5:0 are taken as they
are, and each of bits 6 to 15 that is set XORs a fixed six-bit column into
them (table below). The 64 handles of any aligned block of 64 therefore fall
in 64 different sets, whatever their requesters. The columns are skewed, so
devices that own aligned blocks of 4 to 4,096 handles and use the low vectors
of their blocks do not pile onto the same few sets. For 2 to 64 such devices
with at most 256 handles in use, no set holds more than four of them. The
index is formed in cycle 0 and held in the stage-1 register ``p1_set``, so the
tag read of cycle 1 starts from a flop. Tags hold the whole handle, because the
index alone does not give it back, and tags and valid bits sit in flops, so an
invalidation compares every tag in one cycle. Each way carries a faulting bit
(entry not present or with a reserved bit). A fill that faults may take only an invalid
way or a faulting way, and is not cached when the set has neither. Other fills
take the lowest invalid way first and then the way of a per-set round-robin
pointer, which reset sets to way 0 and each such fill moves to the next way.

.. list-table::
   :header-rows: 1

   * - handle bit
     - 6
     - 7
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
   * - set column
     - 13
     - 35
     - 59
     - 56
     - 36
     - 15
     - 26
     - 33
     - 23
     - 61

Fetches
-------

A miss joins an open fetch of the same handle, or takes one of the eight
fetch engines and issues a 16-byte read, or, with every engine busy, parks its
slot. The choice is made in cycle 3 and takes effect with the registered
cycle-4 result. A parked slot is looked up again, round robin, when an engine
is free, and a new re-lookup waits until the previous one has left cycle 4, so
that parked slots cannot crowd the port while the free signal lags. An engine
holds the handle, the set index of its first miss, the entry read, a 32-bit
mask of waiting slots with the next slot to replay kept one-hot in a register,
a stale bit, and an error bit with its cause. It holds no address.

Every read of an engine, the first and each read again, is formed when the
read-address arbiter grants it. The granted engine's handle is added to the
current ``TABLE_BASE`` and the address is registered at the issue point, so a
read that is issued after a change of ``TABLE_BASE`` uses the new base. An
engine requests the read only while its handle is inside the current
``TABLE_SIZE``. An engine whose handle is beyond it issues no read, skips the
fill, and each of its replays faults with HANDLE_RANGE, as does a miss that
joins it afterwards. That decision is taken in the read state, which an
engine enters only with none of its operations between the request register
and cycle 1, and it clears the stale bit as a granted read does, so the
replays end the engine. The interrupts that end this way are not counted for
containment.

Free engines are kept for parked slots. ``sk_irm_msi`` drives ``alloc_ok``
low while a slot is parked, a re-lookup is in cycles 1 to 4, or a PARK result
is in cycle 4, except in the cycle in which its re-lookup is in cycle 3. While
``alloc_ok`` is low, a miss may join only a fetch that has not yet been
granted its FILL, and otherwise parks. A re-lookup is issued only when an
engine is free, and no other miss can take that engine before the re-lookup
reaches cycle 3, so a slot parks at most once. The rule is needed because
misses that enter from the port in the cycles before a re-lookup would
otherwise take every engine that frees, and a parked slot could then wait
forever.

When the read returns, the engine asks for a FILL, and then for one REPLAY per
waiting slot. Fills go ahead of replays, round robin within each, through one
request register. An engine replays its waiting slots round robin, starting
above the slot it replayed last, so a slot is replayed before any other slot
of its engine is replayed twice. A slot that joins before the last replay is
added to the mask. A fill first takes a way that already holds its handle, so
that a handle fetched again never sits twice in one set.

The stale bit is tested where an operation reaches cycle 1, not at the
request, because an invalidation can enter one cycle ahead of a granted fill
or replay. A FILL that finds its engine stale in cycle 1 writes nothing. A
REPLAY that finds it stale gives its slot a MISS result, and the slot goes
back into the engine's mask in cycle 2, after the containment compare, unless
the replay was killed. The engine stays open while such a replay is in cycle
1 and until its slot is back. A stale engine reads again only once none of its
operations is between the request register and cycle 1, keeping its mask, and
it is freed instead when the mask is empty. A beat that returns while the
engine is stale is discarded and the read issued again. A read error skips
the fill, and each replay carries the error and faults with TABLE_READ, as
does a miss that joins the engine afterwards.

Epochs and the completion-wait drain
------------------------------------

The epoch is one bit in ``sk_irm_msi``. An operation that uses an entry
(LOOKUP that hits, REPLAY, PASS) takes the epoch in cycle 1 and carries it
to its end. FLIP toggles it in cycle 1, after every invalidation that entered
ahead of it. Each unit shows a busy bit per epoch value: ``sk_irm_msi`` for
stage 1, ``sk_irm_cache`` for stages 2 to 4, and ``sk_irm_post`` for the
delivery queue, the posting buffer and the engines. Faults end at cycle 4 and
are not counted. A posting takes merges only of its own epoch, so one busy
bit per posting is exact. The command unit waits until the epoch has
changed and the busy bits of the old epoch are all clear.

Containment
-----------

The containment table in ``sk_irm_msi`` has 32 entries of RID, count and
contained bit in flops. Cycle 1 compares the operation's RID with every
contained entry and drops a hit: the slot is freed, ``CONTAIN_DROPS`` counts
it, and the cache sees the operation killed. A result at cycle 4 of a replay
with NOT_PRESENT, RESERVED, SOURCE or TABLE_READ updates the count of its RID,
and the entry that reaches the threshold is contained and reports one fault.

Posting
-------

``sk_irm_post`` holds a 16-entry posting buffer, 16 engines and the delivery
queue of eight messages. A posting from cycle 4 compares its word address and
epoch with every waiting posting and every engine that has not issued its
AtomicStore, and merges into the match, or takes a free buffer entry. A free
engine takes the oldest waiting posting whose word has no posting in an
engine. An engine issues the AtomicStore, waits for its response, issues the
AtomicLoad, waits for its read beat and write response, and then decides the
notification, which waits in a four-entry notification queue. The ``m_int``
arbiter takes the delivery queue, the notification queue and the own message
round robin.

Completion bound
----------------

The completion bound of the interface specification follows from the
arbitration order and the longest occupancy of each shared resource, with
``m_int`` always ready. *R* = *A* + 2 is the longest time a transaction holds
the read or write slot of the memory port.

.. list-table:: The interrupt's own work
   :header-rows: 1

   * - step
     - cycles
   * - lookup, re-lookup after its one park, and replay through the pipeline
     - 12
   * - table read: at most eight reads ahead on the read slot, then the
       memory
     - *L* + 8\ *R* + 4
   * - one posting in an engine (*T*\ :sub:`p`): each atomic waits behind at
       most 15 engines and one record write per engine on the write slot
     - 2\ *L* + 64\ *R* + 8
   * - engine occupancy (*T*\ :sub:`e`): *T*\ :sub:`p` and the push of its
       notification behind 19 others at three cycles each
     - 2\ *L* + 64\ *R* + 72
   * - posting: the earlier posting of its word, an engine, then its own
       atomics
     - 2\ *T*\ :sub:`e` + *T*\ :sub:`p`

Every other interrupt can take from it at most four pipeline entries at two
cycles each, one re-lookup gap of five cycles, an eighth of a table read, a
sixth of an engine occupancy, one read and one record write on the memory
port, and two turns of three cycles on ``m_int``.

The sixth of an engine occupancy comes from the posting buffer. When
``post_space`` is low for want of buffer room, at least 11 of the 16 entries
hold waiting postings. An entry is freed when an engine takes it, and while an
engine is idle a posting waits only because its word already has a posting in
an engine. A posting merges only into one of the same epoch, so a word can
have one waiting posting in each of the two epochs. Without an epoch flip at
least 11 engines are therefore busy, but after a completion wait has flipped
the epoch only 6 need be. For example, six words each have a posting in an
engine that has issued its AtomicStore, each gets a waiting posting in epoch
0, and after the flip each gets a waiting posting in epoch 1. The buffer then
holds 12 waiting postings with 6 engines busy and 10 idle. The bound
therefore charges each other interrupt a sixth of an engine occupancy.

A command can mark the interrupt's fetch stale during its read issue,
which costs two more reads, and takes pipeline and memory-port cycles of its
own.

Unit channels
-------------

All channels are point to point and registered at their source unless the
table says otherwise. Handshake channels use valid and ready.

.. list-table:: Stage 1, ``sk_irm_msi`` to ``sk_irm_cache``
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``p1_valid``
     - 1
     - an operation is in cycle 1
   * - ``p1_op``
     - 3
     - operation, ``IRM_OP_*``
   * - ``p1_slot``
     - 5
     - slot of LOOKUP, PASS, FAULT, REPLAY
   * - ``p1_fetch``
     - 3
     - engine of REPLAY and FILL
   * - ``p1_rid``, ``p1_handle``
     - 16, 16
     - requester and effective handle; INV base handle in ``p1_handle``
   * - ``p1_set``
     - 6
     - set index of ``p1_handle``, used by LOOKUP
   * - ``p1_addr``, ``p1_data``
     - 32, 32
     - the MSI, for PASS decoding and fault records
   * - ``p1_code``
     - 8
     - fault code of FAULT
   * - ``p1_count``
     - 5
     - INV: log2 of the count, 16 for every handle
   * - ``p1_kill``
     - 1
     - cycle-1 containment drop, combinational in cycle 1
   * - ``p1_epoch``
     - 1
     - epoch taken by the operation, combinational in cycle 1
   * - ``alloc_ok``
     - 1
     - a miss in cycle 3 may take a free engine or join a fetch that is
       replaying, combinational from flops

.. list-table:: ``sk_irm_cache`` to ``sk_irm_msi``
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``req_valid``, ``req_ready``
     - 1, 1
     - fill or replay request; ready is the grant, and the operation is in
       cycle 1 in the next cycle
   * - ``req_op``, ``req_fetch``, ``req_slot``
     - 3, 3, 5
     - FILL or REPLAY, engine, slot of a replay
   * - ``fetch_free``
     - 1
     - an engine is free, so a parked slot may be looked up again
   * - ``p4_valid``, ``p4_result``, ``p4_slot``
     - 1, 3, 5
     - result of an interrupt operation in cycle 4, ``IRM_RES_*``
   * - ``p4_replay``, ``p4_code``, ``p4_rid``, ``p4_handle``
     - 1, 8, 16, 16
     - for containment counting
   * - ``cache_busy``
     - 2
     - stages 2 to 4 hold an operation of epoch 0 or 1

.. list-table:: ``sk_irm_cache`` to ``sk_irm_post`` and ``sk_irm_log`` (cycle 4)
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``dq_valid``, ``dq_dest``, ``dq_vector``, ``dq_kind``, ``dq_epoch``
     - 1, 32, 8, 2, 1
     - message for the delivery queue, never refused
   * - ``pb_valid``, ``pb_word``, ``pb_bit``, ``pb_urgent``, ``pb_epoch``
     - 1, 49, 6, 1, 1
     - posting: word address bits 51:3, bit in the word, urgent, epoch;
       never refused
   * - ``pb_rid``, ``pb_handle``
     - 16, 16
     - for a DESC_ACCESS record
   * - ``pf_valid``, ``pf_code``, ``pf_rid``, ``pf_handle``, ``pf_info``
     - 1, 8, 16, 16, 64
     - fault of an interrupt, never refused

.. list-table:: Other unit channels
   :header-rows: 1

   * - signal
     - from, to
     - meaning
   * - ``post_space``
     - post, msi
     - room for six more messages and six more postings
   * - ``post_busy[1:0]``
     - post, cmd
     - the delivery queue, buffer or an engine holds an item of that epoch
   * - ``own_valid``, ``own_ready``, ``own_dest``, ``own_vector``,
       ``own_kind``
     - log, post
     - own interrupt message
   * - ``df_valid``, ``df_rid``, ``df_handle``, ``df_addr``
     - post, log
     - DESC_ACCESS fault, never refused
   * - ``cop_valid``, ``cop_ready``, ``cop_op``, ``cop_handle``,
       ``cop_count``
     - cmd, msi
     - INV or FLIP into the pipeline
   * - ``rel_valid``, ``rel_ready``, ``rel_rid``
     - cmd, msi
     - release-device
   * - ``epoch``, ``msi_busy[1:0]``
     - msi, cmd
     - current epoch, stage 1 holds an operation of that epoch
   * - ``xf_valid``, ``xf_rid``, ``xf_handle``
     - msi, log
     - CONTAINED fault, never refused
   * - ``cf_valid``, ``cf_code``, ``cf_index``
     - cmd, log
     - command fault, never refused
   * - ``ev_cwait``, ``ev_halted``, ``ev_contain``
     - cmd, cmd, msi to log
     - one-cycle events that set ``IRQ_STATUS`` bits
   * - ``fetch_ar_*``, ``fetch_r_*``
     - cache, csr_axi
     - entry reads: valid, ready, engine, address; read beat with engine,
       data and error
   * - ``cmd_ar_*``, ``cmd_r_*``, ``cmd_aw_*``, ``cmd_b_*``
     - cmd, csr_axi
     - command read and completion store (address and 32-bit data)
   * - ``eng_aw_*``, ``eng_r_*``, ``eng_b_*``
     - post, csr_axi
     - atomics: engine, address, ``awatop``, 64-bit operand; read beat with
       engine, 128-bit data and error; write response with engine and error
   * - ``log_aw_*``, ``log_b_*``
     - log, csr_axi
     - record write (address and 128-bit data), write response with error
   * - ``cfg_*``, ``st_*``
     - csr to units, units to csr
     - register fields, status and event pulses

The read arbiter of ``sk_irm_csr_axi`` takes the read sources (fetches and
command reads) round robin on the AR channel, and its write arbiter takes the
write sources (engines, completion store and log) round robin on AW and W,
issuing the address and data of one write together. Every source owns its AXI
IDs and has at most one transaction outstanding per ID, which is its credit,
so no source can take another's. The guard keeps one read and one write bit
per ID and drops a response that finds its bit clear.

Memory port timing
------------------

The memory-port slots of ``sk_irm_csr_axi`` take a new request only when they
are empty, so that no ready of the port reaches a unit through the arbiter.
This leaves one idle cycle between two requests of one channel, which is far
more than the rate at which the fetches, atomics, commands and log writes ask
for the port. Read beats and write responses are routed to their units one
cycle after they arrive.

Protocol models
---------------

Two Murphi models check the remapper's protocols at the smallest sizes at
which operations collide. ``make model`` translates each with ``--threads 2``
and stuck-state deadlock detection, and a model fails when it reports an
error or runs past five minutes.

.. list-table::
   :header-rows: 1

   * - model
     - size
   * - ``model/irm_posting.m``
     - two engines, a buffer of one or two, two vectors in one or two words,
       three interrupts, one SN change, one migration, one SLVERR
   * - ``model/irm_invalidation.m``
     - three slots, one fetch engine, two ways, two handles, two requesters,
       three interrupts, threshold 2, one entry change and one completion
       wait

The posting model checks that no posted vector is lost, that a stored
vector stays pending until software takes it, that at most one posting per
word is in progress and open to merges, that no merge enters a posting that
has issued its AtomicStore, that non-urgent postings send at most one
notification for each change of ON from clear to set, that an urgent posting
under SN notifies, that no response reaches an engine that does not wait for
it, and that every interrupt ends. It leaves out epochs, the guest's own runs
outside notifications, more than one descriptor, completion waits and reset,
and it treats each compare-and-swap retry loop as one step. Each of fourteen
faults planted alone in a copy of the model makes it report an error, among
them an urgent posting under SN that notifies only while ON is clear (design
review M3).

The invalidation model checks the completion-wait invariant at every atomic
issue and every delivery, that no replay or fill carries an entry removed by
an invalidation ahead of it, that every accepted interrupt is counted once,
that every waiting slot is on exactly the list of its fetch, one containment
fault per containment, that a slot parks at most once and only a re-lookup
takes an engine while a slot is parked, and that every slot, engine, posting
and delivery can drain. It has one fetch engine, never evicts from its two
ways, runs one completion wait, and has no credits, queue depths, fault log,
posting merges, reserved or range faults, or reset. Replays of a fetch take
any fair order and re-lookups any parked slot, which includes the design's
round-robin orders. Each of six faults planted alone in a copy of the model
makes it report an error, among them a stale mark that stops only fills
(design review M1), and so do a new miss taking a freed engine while a slot
is parked and a re-lookup without its gap.

The invalidation model contains the first five rules below and the posting
model the sixth, and the RTL follows all six. The seventh is a requirement
on the memory, which the posting model assumes.

- A fill or replay tests its fetch's stale bit in cycle 1. A stale replay is
  cancelled and its slot goes back on its fetch's list.
- A stale fetch reads again only once none of its operations is between the
  request and cycle 1, and never has two reads out.
- A fetch closes when its list is empty and no replay of it is on the way to
  cycle 1, and a join in its closing cycle keeps it open.
- Replays enter at least one cycle after their fill's cycle 1.
- A re-lookup waits until the one before it has left cycle 4, or a slot can
  park twice.
- A decided notification waits in the block until its ``m_int`` handshake,
  and issuing the AtomicStore closes merging in the same cycle.
- The memory must leave a word unchanged when an atomic returns an error.

The following races of the models are also directed tests: an
invalidation that meets the fill of its handle (C1), one that meets the first
granted replay of two coalesced interrupts (C2), the same with invalidate-all
and a second waiting slot (C3), a notification carried by a delayed
AtomicLoad response while a posting to the other word ends silently, and an
AtomicLoad error that must not set ON.

Reset
-----

Every control register of every unit is reset, and the top level holds the
port handshakes low while ``rst_n`` is low. The RAM of the entry cache is not
reset: a way is read only when its valid bit, which is reset, is set.
