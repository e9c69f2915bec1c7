Nanded-NVMe microarchitecture
=============================

.. The overview sections are filled in as the units land; the unit
   interfaces below are fixed first and every unit is built against them.

Unit interfaces
---------------

Every unit runs on ``clk`` and the synchronized reset ``rst_n`` from
``nd_rst_sync``. Each channel between units is named after the unit that
starts it, and its ready signal carries the same prefix even though the
receiving unit drives it (``tags_rjob_ready`` is driven by nd_rdma). The
wiring is in ``rtl/top/nd_top.v``. Widths come from ``rtl/include/nd_defs.vh``
and ``rtl/include/nd_params.vh``.

Conventions
~~~~~~~~~~~

* A channel with ``_valid`` and ``_ready`` is a handshake with the AXI rules:
  valid never waits for ready, and the payload holds while valid is high and
  ready low. A ``_valid`` without a ``_ready`` is a one-cycle pulse that the
  receiver always takes.
* Queue sizes are 0's based as in NVMe (``size`` = entries - 1). Queue
  pointers are entry indices below 65,536.
* Tags inside the block are ``TAG_W`` bits. nd_tags, nd_rdma and nd_wdma
  widen or narrow them to ``BE_TAG_W`` at the back end ports.
* Data words are little-endian: byte 0 of a 256-bit beat is ``[7:0]``,
  and an SQE's dword n is ``[32n+31:32n]``.
* Event words are 64 bits with the code in ``[63:56]``. Payloads:

  ============== =========================================================
  Code           Payload
  ============== =========================================================
  EV_DB_REG      ``[7:0]`` QID, ``[8]`` 1 for a CQ head doorbell
  EV_DB_VALUE    ``[7:0]`` QID, ``[8]`` CQ, ``[31:16]`` written value
  EV_SQ_FETCH_ERR ``[7:0]`` SQID, ``[9:8]`` RRESP
  EV_CMD_ERR     ``[9:0]`` tag, ``[23:16]`` SQID, ``[39:24]`` CID,
                 ``[54:40]`` status
  EV_CQE_WR_ERR  ``[7:0]`` CQID, ``[25:16]`` tag
  EV_MSIX_WR_ERR ``[7:0]`` vector
  ============== =========================================================

Controller state and sequencing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``regs_cc``, ``regs_aqa``, ``regs_asq`` and ``regs_acq`` are the register
values as written by the host (CC in the NVMe bit layout). nd_ctl drives:

==================== ======= ==================================================
Signal               Kind    Meaning
==================== ======= ==================================================
ctl_csts_rdy         level   CSTS.RDY; doorbells are dropped while it is 0
ctl_csts_cfs         level   CSTS.CFS, set by ``*_cfs_set`` pulses and bad
                             enable settings, cleared only by ``rst_n``
ctl_csts_shst        level   CSTS.SHST
ctl_fw_shn_req       pulse   host wrote CC.SHN, firmware must acknowledge
                             with ``regs_shn_ack``
ctl_fw_rst_req       pulse   CC.EN cleared, firmware must post every tag it
                             holds (the completion is discarded)
ctl_stop_all         level   nd_sqarb grants nothing
ctl_stop_io          level   nd_sqarb grants the admin SQ only
ctl_abort_all        level   nd_tags marks every tag in use and every new one
ctl_discard          level   nd_cq frees tags without writing CQEs and drains
                             its holding lists the same way
ctl_clear            pulse   end of a controller reset: contexts, holding
                             lists, credits and vector state go back to their
                             reset values (AQA, ASQ, ACQ, MSI-X table and
                             firmware configuration are kept)
ctl_load_admin       pulse   load the admin pair from AQA, ASQ, ACQ
ctl_qdis_*           pulse   disable one queue (``cq`` selects SQ or CQ): its
                             doorbells are dropped and an SQ leaves the work
                             vector
ctl_sq_abort_valid   pulse   nd_tags marks every tag of the SQ, and every tag
                             it allocates for that SQ, with 08h
ctl_sq_abort_clear   pulse   stop marking new tags of that SQ
ctl_qdel_done_*      pulse   queue deletion finished
==================== ======= ==================================================

nd_ctl watches ``*_idle`` (no host transaction outstanding and nothing
buffered), ``tags_idle`` (no tag in use), ``tags_hw_idle`` (every tag in use
sits with firmware, dispatched to the mailbox and not yet posted),
``tags_qidle[q]`` (the per-queue count of SQ q is zero) and ``cq_busy[q]``
(CQ q has parked tags, a replay or a CQE write outstanding).

Doorbells and queue context
~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Lookup: ``regs_db_lk_valid`` in cycle t with ``regs_db_lk_cq`` and
  ``regs_db_lk_qid``. In cycle t+1 nd_qctx drives ``qctx_db_exists``,
  ``qctx_db_size``, ``qctx_db_cq_head`` and ``qctx_db_cq_tail``. The lookup
  never stalls.
* Commit: ``regs_db_sq_wr`` or ``regs_db_cq_wr`` pulse with
  ``regs_db_wr_qid`` and ``regs_db_wr_value``. nd_cq watches the CQ head
  commit too, for its live head and drain marks.
* Every context read port (doorbell, ``sqfetch_ctx_rd``, ``cq_ctx_rd``)
  answers one cycle after the request with every write committed up to and
  including the request cycle, from any client. A write committed in the
  answer cycle is not included; nd_cq follows head commits itself.
* ``qctx_sq_work[q]`` is registered: it reflects writes committed up to the
  previous cycle. ``qctx_sq_class`` holds each SQ's QPRIO (admin reads as
  urgent but is arbitrated on its own).
* ``regs_qc_*`` creates a queue: base (4 KiB aligned), 0's based size, and for
  an SQ its CQID and class, for a CQ its vector and IEN. Creation resets the
  queue's pointers (tail, heads 0, CQ phase 1).
* ``sqfetch_fhead_wr`` writes the fetch head, ``sqfetch_chead_wr`` the
  consumed head, ``cq_tail_wr`` a CQ tail with its phase.

Arbitration and fetch
~~~~~~~~~~~~~~~~~~~~~

* ``sqarb_gnt`` (handshake) grants one SQ with ``sqarb_gnt_burst`` (1 to 8
  SQEs) and its credit class (``CRD_ADMIN``, ``CRD_URGENT``, ``CRD_NORMAL``).
  A grant has already taken one fetch slot and ``sqarb_gnt_burst`` tag
  credits of that class. The queue stays masked in nd_sqarb until
  ``sqfetch_done_valid`` names it.
* ``sqfetch_done_valid`` pulses one cycle after the fetch head write of the
  grant commits (or after the grant is dropped), so the work bit that nd_sqarb
  sees when the mask lifts is already current.
* ``sqfetch_rfd`` returns tag credits a grant did not use (burst granted minus
  SQEs requested) and every credit of SQEs dropped after a failed read.
* ``sqfetch_slot_free`` returns one fetch slot: after the slot's last SQE has
  gone to nd_tags, after a failed read, or at once for a grant that fetched
  nothing.
* ``tags_free`` returns one tag credit of the given class when a tag is freed.
* ``sqfetch_sqe`` (handshake) delivers SQEs one at a time in retire order, with
  SQID, CQID and credit class.
* ``sqfetch_cnt_inc`` raises a queue's count by the SQEs of a read when it is
  issued, ``sqfetch_cnt_dec`` lowers it by the SQEs of a failed read.

Dispatch, data pointers and movers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``tags_pwl`` and ``regs_pwl`` (handshakes) load a tag's data pointer into
  nd_ptrwalk: the 128-bit DPTR of the SQE, ``sgl`` for PSDT 01b or 10b, and
  the transfer length in bytes. A load always precedes the first segment
  request of its tag.
* ``tags_rjob`` (handshake) queues a Write's H2D job; ``regs_rjob`` a firmware
  transfer into the firmware buffer at a 32-byte aligned offset. nd_rdma
  serves jobs in the order it accepts them.
* ``*_seg_req`` asks nd_ptrwalk for the next bytes of a tag, at most
  ``req_max`` (1 to 4,096). ``*_seg_rsp`` answers in request order with a host
  address and a length that never exceeds ``req_max`` or crosses a 4 KiB
  page, ``last`` on the segment that ends the transfer, ``bucket`` for bytes
  to be consumed without a host access, and ``err`` with ``sc`` once the walk
  has failed. An error segment is consumed like a bucket and every later
  segment of the tag is an error segment, so a mover always reaches
  ``last``. A tag whose abort mark is set gets bucket segments.
* ``tags_abort_vec[t]`` is tag t's abort mark. A mover issues no new host
  transaction for a marked tag.
* ``rdma_fin`` and ``wdma_fin`` pulse once per job (per command for
  nd_wdma) when its last byte has been consumed and every host transaction of
  it has finished, with ``fw`` for firmware transfers and ``err``/``sc`` for
  the first failure.
* ``regs_fws`` streams firmware-buffer data for a device-to-host transfer into
  nd_wdma as one packet (TID = tag). Bytes past the transfer length in its
  last beat are ignored.
* ``rdma_fwb_wr`` writes one 256-bit word of the firmware buffer with byte
  strobes and is always taken.
* ``regs_xfer_start`` tells nd_tags that a firmware transfer on a tag has
  started, so its completion also waits for that mover.

Completion
~~~~~~~~~~

* ``tags_rec`` (handshake) carries a finished command to nd_cq: tag, SQID,
  CQID, CID, final status, DW0 and DW1. ``tags_rec_replay`` marks the answer
  to a replay request, which nd_tags sends ahead of fresh records.
* ``cq_rpl`` (handshake) asks nd_tags to present a parked tag's record again.
* ``cq_free`` pulses when a tag's CQE write has its response, or the
  completion was discarded. nd_tags then frees the tag.
* ``cq_irq`` pulses with the CQ's vector when a CQE write of a CQ with IEN
  set has its response.
* ``irq_tbl_rd`` reads an MSI-X table entry. ``regs_tbl_rd_addr`` and
  ``regs_tbl_rd_data`` answer in the next cycle; the read never stalls.
* ``regs_msix_mask`` holds each vector's mask bit, ``irq_pba`` each pending
  bit.
* ``regs_coal_wr`` sets one vector's aggregation threshold (0's based), time
  (100 µs units) and coalescing disable.

Common library
~~~~~~~~~~~~~~

Every unit builds on the modules of ``rtl/common``. All take non-ANSI ports;
an index width written ``IW`` below is ``max(1, $clog2(N))``.

* ``nd_ram_1r1w #(WIDTH, DEPTH)``: ``clk``, ``wr_en``, ``wr_addr[AW-1:0]``,
  ``wr_data[WIDTH-1:0]``, ``wr_mask[WIDTH-1:0]`` (1 writes that bit),
  ``rd_en``, ``rd_addr[AW-1:0]``, ``rd_data[WIDTH-1:0]``, with
  ``AW = max(1, $clog2(DEPTH))``. Read data is registered. It appears the
  cycle after ``rd_en`` and holds while ``rd_en`` is low. A read of the
  address written in the same cycle returns the old data, so the caller
  bypasses. Contents are not reset. Arrays of 4,096 bits or less become
  flops, larger ones ASAP7 fakeregfile tiles.
* ``nd_ram_sp #(WIDTH, DEPTH)``: ``clk``, ``en``, ``we``, ``addr``,
  ``wr_data``, ``rd_data``, one port with a registered read.
* ``nd_fifo #(WIDTH, DEPTH)`` in flops: ``clk``, ``rst_n``, ``in_valid``, ``in_ready``, ``in_data``,
  ``out_valid``, ``out_ready``, ``out_data``, ``count[CW-1:0]`` with
  ``CW = $clog2(DEPTH+1)``. ``out_data`` is the head entry whenever
  ``out_valid`` is high, a push shows at the output the next cycle, and the
  FIFO runs at full throughput.
* ``nd_fifo_ram #(WIDTH, DEPTH)``: the same ports, held in ``nd_ram_1r1w``
  with an output prefetch stage, at full throughput.
* ``nd_skid #(WIDTH)``: ``clk``, ``rst_n``, ``in_valid``, ``in_ready``,
  ``in_data``, ``out_valid``, ``out_ready``, ``out_data``, registered in both
  directions.
* ``nd_rst_sync``: ``clk``, ``rst_n``, ``rst_sync_n``, asserted
  asynchronously and released through two flops.
* ``nd_ffs #(WIDTH)``: ``in_vec[WIDTH-1:0]``, ``found``, ``index[IW-1:0]``,
  the lowest set bit. ``nd_find_first`` gives the same with a one-hot
  output as well.
* ``nd_rr_pick #(WIDTH)``: ``req[WIDTH-1:0]``, ``ptr[IW-1:0]``, ``found``,
  ``index[IW-1:0]``, the first set bit at or above ``ptr``, wrapping.
  ``nd_rr_arb`` keeps its own pointer and moves it past the grant on
  ``advance``.
* ``nd_axi_rd_mux`` and ``nd_axi_wr_mux``: the host multiplexers, with the
  ports used in ``nd_top``. RREADY and BREADY are high outside reset, so a
  read master must have room for every beat it asks for and a write master
  takes every B response. R beats are routed by ARID[7:6] and B responses by
  BID. The write mux grants whole bursts in fixed priority (irq, cq, wdma)
  and W follows AW order. A master presents AW only with its whole burst
  buffered and then sends its W beats without gaps.
* ``nd_hs_chk #(WIDTH)`` (testbench side, ``dv/sva``): ``clk``, ``rst_n``,
  ``valid``, ``ready``, ``data``, a generic handshake checker that bound
  checkers instantiate.
