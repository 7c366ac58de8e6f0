Channels between units
======================

Every channel below is wired in ``sk_iommu`` by name. Widths are those of
``rtl/sk_defs.vh``. A channel with ``valid`` and ``ready`` transfers when both
are high at a rising edge. A channel without ``ready`` is a pulse that the
receiver must take in the cycle it is presented. A signal named ``c2_*``,
``t3_*`` and so on is valid during that cycle of the lookup pipeline, counted
from the request handshake in cycle 0, and is a function of the sender's
registers of that stage (and RAM outputs where stated).

Lookup pipeline
---------------

.. list-table::
   :header-rows: 1

   * - signals
     - from, to
     - cycle
     - meaning
   * - ``p1_op``, ``p1_slot``, ``p1_cbuf_valid``, ``p1_cbuf``, ``p1_rid``,
       ``p1_pasid_valid``, ``p1_pasid``, ``p1_addr``, ``p1_write``, ``p1_kind``
     - ``sk_req`` to ``sk_ctx``, ``sk_tlb``
     - 1
     - Registered outputs of the entry arbiter. ``p1_op`` is NONE, LOOKUP,
       FILL or SCAN. A LOOKUP is a new request or a replay of a slot. A replay
       that carries a fetched device entry has ``p1_cbuf_valid`` set and names
       the context buffer that holds the entry. FILL and SCAN carry no fields
       on this bus: ``sk_tlb`` takes them from its own maintenance register.
   * - ``mnt_valid``, ``mnt_scan``
     - ``sk_tlb`` to ``sk_req``
     - any
     - ``sk_tlb`` holds one maintenance operation. ``mnt_valid`` asks for an
       entry cycle, ``mnt_scan`` says it is a scan step. The grant is
       ``p1_op`` equal to FILL or SCAN in a later cycle, and ``sk_tlb`` drops
       ``mnt_valid`` or presents its next operation in the cycle after the
       grant. Maintenance has priority over replays and new requests, except
       that a scan step is granted at most every second cycle while a request
       or replay waits.
   * - ``c2_hit``, ``c2_stale``, ``c2_status``, ``c2_reason``, ``c2_domain``,
       ``c2_mode``, ``c2_r``, ``c2_w``, ``c2_ats``, ``c2_pt_size``
     - ``sk_ctx`` to ``sk_req``, ``sk_tlb``
     - 2
     - Device entry of the LOOKUP in cycle 2. ``c2_hit`` is set on a
       device-cache hit and on every replay with ``p1_cbuf_valid``.
       ``c2_status`` is OK, INVALID_DTE (with ``c2_reason``) or DT_HW_ERROR.
       The last two come only from a fetch buffer. ``c2_stale`` is set when
       the fields come from a fetch that overlapped an invalidation window.
   * - ``c3_s2_root``, ``c3_s2_depth``, ``c3_pt_ptr``
     - ``sk_ctx`` to ``sk_req``
     - 3
     - Cold fields of the same entry, from RAM or the fetch buffer.
   * - ``t3_hit``, ``t3_ppn``, ``t3_size``, ``t3_r``, ``t3_w``
     - ``sk_tlb`` to ``sk_req``
     - 3
     - Micro-TLB hit with the output page number, page size as log2 of bytes
       and the entry's permissions. Device permission is not applied.
   * - ``t5_hit``, ``t5_ppn``, ``t5_size``, ``t5_r``, ``t5_w``
     - ``sk_tlb`` to ``sk_req``
     - 5
     - IOTLB hit. The size is at most 2 MiB, because larger pages are stored
       as splinters.

``sk_tlb`` derives the tag kind of a lookup from ``c2_mode``: stage-2-only
entries have s1 = 0 and s2 = 1, stage-1-only entries s1 = 1 and s2 = 0, and
nested entries both. A request without a PASID uses PASID 0 in every tag.
Pass-through, blocked and translated requests never hit and never fill.
``sk_tlb`` fills the micro-TLB in cycle 5 from an IOTLB hit of a LOOKUP that is
not stale, with the size capped at 2 MiB.

Context fetch
-------------

.. list-table::
   :header-rows: 1

   * - signals
     - from, to
     - meaning
   * - ``cm_valid``, ``cm_slot``, ``cm_rid``
     - ``sk_req`` to ``sk_ctx``
     - Pulse in cycle 5 for a LOOKUP whose device entry missed.
   * - ``cm_ack_valid``, ``cm_ack_slot``, ``cm_ack_accept``, ``cm_ack_buf``,
       ``cm_ack_done``
     - ``sk_ctx`` to ``sk_req``
     - Pulse one cycle after ``cm_valid``. With ``cm_ack_accept`` the slot
       waits on buffer ``cm_ack_buf``, merged with any fetch of the same RID.
       With ``cm_ack_done`` as well, that fetch has already completed and the
       slot may replay at once. Without ``cm_ack_accept`` no buffer was free,
       and the slot waits until ``cbuf_avail`` and then replays as a plain
       lookup.
   * - ``cd_valid``, ``cd_buf``
     - ``sk_ctx`` to ``sk_req``
     - Pulse when buffer ``cd_buf`` holds its checked entry or error. Every
       slot waiting on it becomes ready to replay with ``p1_cbuf_valid``.
   * - ``crel_valid``, ``crel_buf``
     - ``sk_req`` to ``sk_ctx``
     - Pulse when no slot waits on or will replay from the buffer. The buffer
       accepts no merge after ``cd_valid`` unless it is still held, and is
       free the cycle after ``crel_valid``.
   * - ``cbuf_avail``
     - ``sk_ctx`` to ``sk_req``
     - At least one fetch buffer is free.

Walks
-----

.. list-table::
   :header-rows: 1

   * - signals
     - from, to
     - meaning
   * - ``wr_valid``, ``wr_slot``, ``wr_rid``, ``wr_domain``, ``wr_mode``,
       ``wr_pasid``, ``wr_vpn``, ``wr_s2_root``, ``wr_s2_depth``,
       ``wr_pt_ptr``, ``wr_stale``, ``wr_rsv_valid``, ``wr_rsv_walker``
     - ``sk_req`` to ``sk_ptw``
     - Pulse in cycle 5 for a LOOKUP that missed both TLBs in a translating
       mode. ``wr_pasid`` is 0 for a request without a PASID. ``wr_stale``
       marks a lookup that overlapped an invalidation window or used stale
       context fields. A walker started for it is stale. With
       ``wr_rsv_valid`` the slot is the replay that holds the reservation of
       ``wr_rsv_walker``.
   * - ``wr_rsv_release``, ``wr_rsv_walker``
     - ``sk_req`` to ``sk_ptw``
     - Pulse in cycle 5 when a replay that holds a reservation needs no walk
       (it hit, or its device entry missed). The walker is free again.
   * - ``wa_valid``, ``wa_slot``, ``wa_kind``, ``wa_walker``, ``wa_status``,
       ``wa_reason``, ``wa_ppn``, ``wa_size``, ``wa_r``, ``wa_w``
     - ``sk_ptw`` to ``sk_req``
     - Pulse one cycle after ``wr_valid``. START or JOIN: the slot waits on
       ``wa_walker``. WAIT: no walker could be given and the slot waits for
       ``wf_valid``. RESULT: a closed walker with the same key answered at
       once with the result fields. CONTAINED: the RID is contained and the
       slot is aborted as an I/O page fault with the containment reason.
   * - ``ww_any``
     - ``sk_req`` to ``sk_ptw``
     - At least one slot waits for a walker.
   * - ``wf_valid``, ``wf_walker``
     - ``sk_ptw`` to ``sk_req``
     - Pulse: the walker is free and reserved for the oldest waiting slot,
       which ``sk_req`` replays with ``wr_rsv_valid``. Sent only while
       ``ww_any`` is high.
   * - ``dl_valid``, ``dl_walker``, ``dl_status``, ``dl_reason``, ``dl_ppn``,
       ``dl_size``, ``dl_r``, ``dl_w``, ``dl_rewait_others``, ``dl_rid``
     - ``sk_ptw`` to ``sk_req``
     - Pulse: the walker delivers to every slot waiting on it. The size is
       the true combined page size. With ``dl_rewait_others`` the walk was cut
       by containment of ``dl_rid``: slots of that RID take the result and the
       others wait for a walker again.
   * - ``fl_valid``, ``fl_ready``, ``fl_walker``, ``fl_domain``, ``fl_pasid``,
       ``fl_s1``, ``fl_s2``, ``fl_vpn``, ``fl_size``, ``fl_ppn``, ``fl_r``,
       ``fl_w``
     - ``sk_ptw`` to ``sk_tlb``
     - TLB fill from a walk that is not stale and ended in a translation.
       ``fl_vpn`` is the 4 KiB page of the walked request.
   * - ``fp_valid``, ``fp_walker``
     - ``sk_tlb`` to ``sk_ptw``
     - Pulse when the fill has passed the IOTLB read stage or was dropped.
       The walker keeps its key and result for joins until then.
   * - ``pc_req_*``, ``pc_rsp_*``
     - ``sk_ptw`` to ``sk_ctx`` and back
     - PASID context request (valid, ready) and response (pulse) for a walker.
       The response gives the stage-1 root and depth and, when cached, the
       root's system physical page.
   * - ``pc_upd_*``
     - ``sk_ptw`` to ``sk_ctx``
     - Pulse: a walker that is not stale translated the stage-1 root, which
       the PASID context stores.

Invalidations and fences
------------------------

.. list-table::
   :header-rows: 1

   * - signals
     - from, to
     - meaning
   * - ``inv_valid``, ``inv_type``, ``inv_rid``, ``inv_domain``,
       ``inv_pasid``, ``inv_all_pasid``, ``inv_stage2``, ``inv_all_addr``,
       ``inv_vpn``, ``inv_size``
     - ``sk_cmd`` to ``sk_ctx``, ``sk_tlb``, ``sk_ptw``, ``sk_req``
     - Held from the start of an invalidation until all three units have
       pulsed done, then low for at least one cycle. ``inv_valid`` high is the
       invalidation window: every fill carrier active in any cycle of it
       becomes stale.
   * - ``inv_done_ctx``, ``inv_done_tlb``, ``inv_done_ptw``
     - units to ``sk_cmd``
     - One pulse per invalidation when the unit's part is complete. For
       ``sk_tlb`` that is when the last scan step has left the pipeline.
   * - ``fn_valid``, ``fn_ready``, ``fn_dma``
     - ``sk_cmd`` to ``sk_req``
     - Fence request. ``fn_dma`` selects a DMA fence, otherwise a
       translation fence.
   * - ``fn_done``
     - ``sk_req`` to ``sk_cmd``
     - Pulse when the accepted fence has completed.

Events, memory and registers
----------------------------

.. list-table::
   :header-rows: 1

   * - signals
     - from, to
     - meaning
   * - ``ev_valid``, ``ev_type``, ``ev_reason``, ``ev_rid``,
       ``ev_pasid_valid``, ``ev_pasid``, ``ev_write``, ``ev_addr``
     - ``sk_req`` (source 0) and ``sk_cmd`` (source 1) to ``sk_evt``
     - Event pulse, at most one a cycle from each source. ``sk_evt`` never
       stalls a source.
   * - ``cw_irq``, ``halt_irq``
     - ``sk_cmd`` to ``sk_evt``
     - Pulses that set the completion-wait and ring-halted interrupt causes.
   * - ``<src>_ar_valid``, ``_ready``, ``_id``, ``_addr``, ``_len``
     - ``sk_ptw``, ``sk_ctx``, ``sk_cmd`` to ``sk_csr``
     - Read request. ``_len`` is beats minus one (at most four beats). The
       address is 16-byte aligned.
   * - ``mr_valid``, ``mr_id``, ``mr_data``, ``mr_resp``, ``mr_last``
     - ``sk_csr`` to all readers
     - Read data beat, broadcast. Each source takes the beats of its own IDs
       and must always accept them.
   * - ``<src>_aw_valid``, ``_ready``, ``_id``, ``_addr``, ``_data``,
       ``_strb``
     - ``sk_cmd``, ``sk_evt`` to ``sk_csr``
     - Single-beat write with its data.
   * - ``mb_valid``, ``mb_id``, ``mb_resp``
     - ``sk_csr`` to writers
     - Write response, broadcast by ID.
   * - ``cfg_*``, ``st_*``
     - ``sk_csr`` to units and back
     - Register fields and status. ``cfg_*_clr``, ``cfg_*_wr`` and
       ``cfg_halt_clr`` are one-cycle pulses on the APB write.
