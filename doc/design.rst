Crestone-LMAC design guide
==========================

The block is built from eleven units around one package, ``clm_pkg``, which
holds the build sizes and every type that crosses a unit boundary. This guide
gives the connections between the units. The ports of the whole block are
specified in ``interface.rst``.

Naming
------

A signal is named ``source_destination_meaning``, with the units abbreviated
as below. A registered copy of a pipeline value carries the stage as a suffix
(``_s1``, ``_s2``). A transfer uses ``_valid`` and ``_ready`` where the
receiver can refuse it. A request without ``_ready`` must be taken in the cycle
it is offered.

======================  ===========  =========================================
unit                    short name   module
======================  ===========  =========================================
air time                ``at``       ``clm_airtime``
transmit aggregator     ``agg``      ``clm_tx_agg``
receive deaggregator    ``dag``      ``clm_rx_deagg``
response generator      ``rsp``      ``clm_resp``
transmit scoreboard     ``tba``      ``clm_tx_ba``
receive reorder         ``ror``      ``clm_rx_reorder``
channel access          ``ca``       ``clm_chan_access``
crypto                  ``cry``      ``clm_crypto``
host DMA                ``dma``      ``clm_dma``
staging                 ``stg``      ``clm_stage``
registers               ``reg``      ``clm_regs``
======================  ===========  =========================================

Unit connections
----------------

Every connection is listed once. The type column names a ``clm_pkg`` type.

Configuration and tables
^^^^^^^^^^^^^^^^^^^^^^^^
    
=================================  =================  ===========================================
signal                             type               meaning
=================================  =================  ===========================================
``reg_all_cfg``                    ``cfg_t``          global configuration, held steady between writes
``reg_<unit>_tbl_wr_valid/ready``  ``tbl_wr_t``       whole table entry for the owning unit
``reg_<unit>_tbl_rd_valid/ready``  index              entry read request
``<unit>_reg_tbl_rd_valid``        128 bits           entry read data, in request order
``reg_ca_tsf_wr_valid``            64 bits            TSF write
``ca_all_tsf``                     64 bits            TSF in microseconds
``reg_dma_doorbell_valid``         ring, index        producer index written by the host
``reg_agg_sess_hold``              ``sess_hold_t``    transmit session whose entry write is taken and not yet with every unit
``<unit>_reg_event``               bit vector         interrupt and counter events, one cycle each
``dag_reg_rx_event``               struct             ``dag_event_t``, receive events and each good MPDU's station and length
``ror_reg_event``                  struct             ``ror_event_t``, releases, hole timeouts, drain results of an earlier setup
``<unit>_reg_cnt_<source>``        ``cnt_*_t``        counter events of one source, one struct each
=================================  =================  ===========================================

The station table goes to ``agg`` (peer limits and rate) and to ``dag``
(address match). The transmit session table goes to ``tba``, ``agg`` and
``dma`` (the station and category of each session ring), the receive session
table to ``ror`` and to ``dag`` (its station and TID map), and the ring table
to ``dma``. The staging unit is reached through ``reg_stg_*`` and
``stg_reg_*`` (scrub rate, fault injection, error log and counts). A unit takes a table write only between two uses of
that entry and holds ``ready`` low until then.

Reset
^^^^^

``rst_n`` is synchronized once in the top. The staging unit leaves reset
first and sweeps both buffers with valid codewords. Every other unit is held
in reset until the sweep ends (``stg_all_init_done``), so no port opens before
the staging contents can be trusted.

Air time
^^^^^^^^

Each client (``rsp``, ``ca``, ``agg``, highest priority first) has its own
port ``<client>_at_req_valid``, ``<client>_at_req`` (``at_req_t``) and
``at_<client>_req_ready``. Results come back on ``at_<client>_rsp_valid`` and
``at_<client>_rsp`` (``at_rsp_t``) in request order, with the request's tag,
at most 40 cycles after the request is taken.

Transmit
^^^^^^^^

=========================================  ==================  ==============================================
signal                                     type                meaning
=========================================  ==================  ==============================================
``dma_ca_qevent_valid``                    ``queue_event_t``   a queue gained or lost descriptors
``tba_ca_qevent_valid``                    ``queue_event_t``   a session gained or lost retries or a due BlockAckReq
``ca_agg_plan_req_valid/ready``            ``plan_req_t``      build the head plan of a category
``agg_ca_plan_valid[4]``                   level               head plan ready and its first MPDU staged
``agg_ca_plan_info[4]``                    ``plan_info_t``     summary of each head plan
``agg_ca_plan_empty_valid``                ``ac_e``            the request found nothing to send
``agg_ca_plan_hold[4]``                    level               a plan of the category is on its way, wait for it
``ca_agg_start_valid``                     ``plan_start_t``    start the head plan of a category
``ca_agg_ctrl_valid/ready``                ``ctrl_frame_t``    RTS or BlockAckReq to send
``rsp_agg_ctrl_valid/ready``               ``ctrl_frame_t``    response to send, before anything else
``agg_ca_txend_valid``                     ``tx_end_t``        a PPDU has left the air
``agg_tba_plan_req_valid/ready``           ``queue_t``         retries and window room of a queue
``tba_agg_retry_valid/ready``              SN, ``mpdu_rec_t``  failed MPDUs in SN order, then a last beat, each with the setup count
``tba_agg_room``                           next SN, count      window room after the retries
``agg_tba_new_valid``                      SN, ``mpdu_rec_t``  record of a newly planned MPDU, with its plan's setup count and the station of a ring frame
``agg_tba_event_valid``                    ``tba_event_t``     MPDU sent, late, unsent or failed to fetch
``ca_tba_event_valid``                     ``tba_event_t``     ACK or block ack merged, response timeout or RTS failure
``ca_tba_event_stale``                     level               the event's exchange belongs to an earlier setup
``ca_tba_event_bar_clear``                 level               the block ack answered or withdrew the held BlockAckReq
``ca_tba_stale_valid``                     ``queue_t``         the data exchange running belongs to an earlier setup
``tba_ca_fence_valid``                     ``queue_t``         a session entry write is taken
``agg_tba_event_valid`` (also to ``ca``)   ``tba_event_t``     channel access takes the SN of a sent MPDU for its ACK
``tba_agg_event_ready``                    level               room for planner and plan-store events
``tba_agg_event_idle``                     level               every event merged and every completion taken
``agg_tba_air_valid``                      ``queue_t``, mask   MPDUs of the PPDU on air by window index, from its start to its transmit end
``tba_agg_merge_valid``                    session             a merge for the session
``tba_agg_merge_failed``                   level               the merge failed an MPDU, rebuild the waiting plan
``tba_agg_merge_answer``                   level               the merge is of a response or its timeout
``tba_dma_cpl_valid/ready``                ``tx_cpl_req_t``    acked or dropped MPDU to complete
``tba_ca_bar_valid/ready``                 ``bar_req_t``       a BlockAckReq is due for a session
``agg_dma_desc_req_valid/ready``           ``desc_req_t``      descriptor burst read
``dma_agg_desc_valid/ready``               ``desc_rsp_t``      descriptors in request order
``agg_dma_data_req_valid/ready``           ``data_req_t``      buffer read into the landing FIFO
``dma_agg_data_valid/ready``               ``data_rsp_t``      buffer data in request order
``agg_stg_alloc_valid/ready``              ``ac_e``            take one 256-octet block for a category
``stg_agg_alloc_block``                    block number        the block taken, with the ready
``agg_stg_wr_valid``                       address, 64 bits    builder write, may wait one cycle for the framer
``stg_agg_wr_ready``                       level               the write is taken
``agg_stg_rd_valid``                       ``stg_tx_addr_t``   framer read, always taken
``stg_agg_rd_valid``                       ``stg_rd_t``        read data, fixed latency
``agg_stg_free_valid``                     block number        return a block to its category
=========================================  ==================  ==============================================

Receive and respond
^^^^^^^^^^^^^^^^^^^

=========================================  ==================  ==============================================
signal                                     type                meaning
=========================================  ==================  ==============================================
``dag_stg_rsv_valid``                      length              reserve an entry at a delimiter
``dag_stg_ask_length``                     length              length of a delimiter found in this cycle
``stg_dag_rsv_ok``                         level               room for the asked length
``dag_stg_wr_valid``                       64 bits             next word of the open entry
``dag_stg_close_valid``                    ``rx_stage_hdr_t``  close the open entry, committed or skipped
``dag_stg_close_info``                     rate, TSF           ``rx_stage_info_t`` of the entry being closed
``dma_dag_buf_avail``                      level               a host receive buffer is free
``dag_dma_buf_take``                       pulse               one buffer reserved at a delimiter
``dag_dma_buf_return``                     pulse               a reserved buffer given back
``dag_ror_req_valid``                      ``ror_req_t``       offer, commit or BlockAckReq
``ror_dag_answer_valid``                   ``ror_answer_e``    answer, in request order, fixed latency
``ror_dag_answer_gen``                     setup count         session setup count with the answer, kept in the staging header
``rsp_ror_ba_req_valid``                   session             block-ack bitmap read at receive end
``ror_rsp_ba_valid``                       SSN, bitmap         the bitmap
``dag_rsp_rxend_valid``                    ``rx_end_info_t``   receive end summary
``dag_rsp_nav_valid``                      ``nav_update_t``    Duration of a frame addressed elsewhere
``rsp_ca_nav_busy``                        level               NAV is not zero
``rsp_ca_resp_busy``                       level               a response is pending or on air
``dag_ca_rx_busy``                         level               a PPDU is being received, also to ``ror`` to hold hole timeouts
``dag_ca_rxend_valid``                     error bit           receive end, error starts EIFS
``dag_ca_ctrl_valid``                      ``rx_ctrl_t``       CTS, ACK or block ack for this block
``stg_dma_rx_valid/ready``                 header and data     drain of committed entries
``stg_dma_rx_info``                        rate, TSF, keys     ``rx_stage_info_t``, valid with a header beat
``dma_ror_result_valid``                   ``ror_result_t``    drain result of a session MPDU, with its setup count, station, TID, rate, RSSI and TSF
``ror_dma_result_ready``                   level               room for one more drain result, sampled by the drain before it issues one
``ror_dma_release_valid/ready``            ``rx_cpl_t``        in-order release to the completion ring
``dma_ror_result_key``                     ``ror_key_t``       replay check due, key ID, PN and generation of a drained MPDU
=========================================  ==================  ==============================================

Crypto
^^^^^^

The types of these signals are in ``clm_crypto_pkg``, and ``crypto.rst``
describes the unit. The register block writes the key tables. The MPDU builder
takes PNs and passes protected MPDUs through the transmit engine on their way
to staging, and the planner and builder read the state of a slot from its
flops. The drain passes protected MPDUs through the receive engine between
its staging reads and its host writes. The reorder engine checks the PN of
each decrypted session MPDU as it releases it, and the drain checks the other
MPDUs as they drain. Both share the replay port through ``clm_rx_replay_mux``
in the top level, which routes each answer back by the lane that asked two
cycles before.

=========================================  ====================  ==============================================
signal                                     type                  meaning
=========================================  ====================  ==============================================
``reg_cry_tbl_wr_valid/ready``             ``tbl_wr_t``          ``TBL_KEY`` and ``TBL_KEY_CTRL`` writes
``reg_cry_tbl_rd_valid/ready``             key slot              ``TBL_KEY_CTRL`` read, ordered with PN takes
``cry_reg_tbl_rd_valid``                   ``key_read_t``        slot state, 2 cycles after the read is taken
``agg_cry_pn_req_valid/ready``             key slot              take the next PN of a slot
``cry_agg_pn_valid``                       ``pn_rsp_t``          PN and generation, 2 cycles after the take
``agg_cry_tx_valid/ready``                 ``cry_in_t``          MPDU beats from the builder
``cry_stg_tx_valid/ready``                 ``cry_out_t``         protected MPDU beats back to the builder
``agg_cry_key_slot``                       key slot              slot of the plan being planned
``cry_agg_key_state``                      ``key_state_t``       valid, cipher and generation of that slot
``agg_cry_bld_slot``                       key slot              slot of the MPDU being built
``cry_agg_bld_state``                      ``key_state_t``       valid, cipher and generation of that slot
``agg_cry_frm_slot``                       key slot              slot of the plan the framer sends
``cry_agg_frm_state``                      ``key_state_t``       valid, cipher and generation of that slot
``cry_agg_key_write_valid``                key slot              a slot written, its generation stepped
``agg_tba_key_valid/ready``                ``tba_key_t``         PN taken by the builder, into the record
``dma_cry_rx_valid/ready``                 ``cry_in_t``          drained MPDU beats, security header removed
``cry_dma_rx_valid/ready``                 ``cry_out_t``         decrypted MPDU beats with the MIC status
``dma_cry_key_station``                    station               station of the header the drain holds
``cry_dma_key_valid``                      2 bits                its pairwise slots valid, key IDs 0 and 1
``cry_dma_group_key_valid``                level                 any group slot valid
``ror_cry_replay_valid/ready``             ``replay_req_t``      replay check of a released MPDU
``dma_cry_replay_valid/ready``             ``replay_req_t``      replay check of a drained MPDU outside sessions
``cry_ror_replay_answer_valid``            ``replay_answer_e``   pass, replay or old key, 2 cycles later
=========================================  ====================  ==============================================

Transmit scoreboard pipeline
----------------------------

The scoreboard takes one event a cycle through four stages: issue, read,
merge and write. The issue stage picks, in this order, a session set-up, a
session read, a new MPDU record, an aggregator event, a channel access event,
a lifetime drop from the retry stream, a plan request, the sweep and a
lifetime drop from the record sweep. The read stage reads the session word.
The merge stage applies the event to the window entries and flags. The write
stage moves the window past the leading acked and dropped MPDUs, queues a due
BlockAckReq, offers retries and room, and writes the word back.

An event of a session that is still in the pipeline takes the newer state by
forwarding, without a stall. The read stage takes the word leaving the write
stage, or else the word written in the cycle before. The merge stage takes the
word of the write stage as the merge left it, before the window move, with the
SSN that event started from and the BlockAckReq flags after the move. This SSN
can trail the true one, but only over acked and dropped MPDUs, which no event
changes. The write stage moves the window from the SSN that the event before
wrote one cycle earlier, when that event was of the same session, so the move
stays out of the loop from one merge to the next.

Inside the merge, the window and the covered and flushed parts of a bitmap are
ranges of window indices. They are decoded from the low bits of the SSN, the
next SN and the event SN, and only the full-window and direction tests use the
12-bit differences. Each entry takes the result of the one operation that the
event carries, computed from the entry as read, so the loop from one merge to
the next is one range decode and one entry update deep.

The MPDU records and their PNs are kept in RAM without reset. After reset the
scoreboard writes every record once, one address per cycle, with
``no_expiry`` set and the PN fields zero, so the record sweep passes over a
record that never held an MPDU and never reads an unknown word. The clear
takes QUEUES × 64 cycles, where QUEUES is the number of sessions plus the four
category rings. That is 20 × 64 = 1,280 cycles in the small build and
260 × 64 = 16,640 in the large one. The readies of the scoreboard stay low
and the record sweep reads nothing until the clear is done. The readies rise
on the 1,281st clock edge after the core reset ends in the small build and on
the 16,641st in the large one, and the first event is taken on the next edge.
A session table write or read waiting at its port, and a PN write from the
aggregator, are held until then and not lost.

Because the merge can start from a trailing SSN, a block ack flushes the MPDUs
below its SSN (drops them as missing) only when that SSN lies after the
session's SSN and no further than its next SN. A block ack whose SSN is beyond
the next SN flushes nothing, and its MPDUs in flight count a retry.

``TBA_EV_UNSENT`` returns a queued MPDU of a discarded plan to the retry stream
in SN order with no retry charge and no merge. Its retry beat has ``on_air``
clear, and the aggregator sends it without the Retry bit. A failed MPDU stays
failed. ``tba_agg_merge_failed`` is set with a merge that failed or dropped at
least one MPDU.

A session entry write completes every MPDU the session holds as dropped with
``TXS_RETRY_LIMIT`` and waits for completion room like any other event that
completes. The scoreboard keeps a setup count of four bits per session, which
the write steps. Each event from channel access is tagged with the count when
it is queued, a BlockAckReq with the count of the event that pushed it, and a
lifetime drop of the sweep with the count when its record was read. A plan
takes the count when its retries are read, and the retry stream gives it with
every beat (``tba_agg_retry.gen``). The aggregator keeps it with the plan, and
every new record and every report of the planner, the discard and the framer
carries the count of its own plan (``agg_tba_new.gen``, ``agg_tba_event.gen``),
because a plan made before the write can report long after it, when a newer
plan of the session may already have been granted. An event whose tag differs
from the count at issue passes the pipeline without effect, and a stale
BlockAckReq at the head of its queue is dropped. A stale new record is the
exception. The write did not hold its MPDU, which is therefore completed at
once as dropped with ``TXS_RETRY_LIMIT`` from its record, under the station of
its plan and with no retry charge. It waits for completion room, and the
events behind it wait with it. Events produced after the write for an
exchange that began before it are flagged by channel access, which learns of
the write from ``tba_ca_fence_valid``. Channel access
flags the answer, timeout and RTS failure of an exchange of the session that
runs at the write or starts within eight cycles of it, and marks the framer's
reports of such a data exchange through ``ca_tba_stale_valid``. It also
withdraws a held BlockAckReq of the session that the framer has not taken,
and drops one handed over in the cycle of the write, which the scoreboard still
sees as current because its count steps a cycle later.
A request the framer holds at the write is marked, and it is dropped when the
framer gives it back, so it never contends again. If the PHY takes it, its
answer or timeout is flagged like that of any exchange running at the write.
The write's merge is reported with ``tba_agg_merge_failed``, so the planner
discards a plan of the earlier setup that has not started.

The merge comes some cycles after the register port takes the write, so the
register block also holds the session on ``reg_agg_sess_hold``. The hold is a
flop set in the cycle of the AXI take of the ``TBL_CMD`` write and kept until
every unit has taken the entry. A command refused when it is applied drops it.
While it is held, the plan buffers offer no plan of the session and mark each
one stale, a plan written during the hold included. The framer masks a data
request of the session, or that of an RTS or BlockAckReq of it, in the cycle it
would rise and gives the start back, so a start that channel access grants in
the cycle of the take never reaches the PHY. The plan is then discarded and
made again. Channel access keeps a BlockAckReq of a held session out of
contention, and drops one that the scoreboard's fence meets once the framer
gives it back or the medium turns busy during its offer. A BlockAckReq offer
stays up through the fence, because the framer withdraws it under the hold.

A block ack withdraws a due BlockAckReq only when its SSN is at or past the
session's SSN before the window move, modulo 4,096. Channel access withdraws a
held one only when the block ack's SSN is at or past the request's own SSN,
and flags the event with ``ca_tba_event_bar_clear`` when it did, or when the
block ack answers the request. Without that flag the scoreboard keeps a queued
request and its flags, because the request is still sent. An ACK of a single
MPDU reaches the scoreboard as a one-bit bitmap and leaves every BlockAckReq
flag as it was, because it carries no SSN.

The planner passes the expiry of each new record in its ``expiry_us`` field
(``no_expiry`` set for none), as TSF bits 15:0 of the first read of the
MPDU's descriptors plus its lifetime. The record sweep,
the retry stream and the lifetime drop treat ring records as they treat session
records. A ring frame dropped at its lifetime moves the ring's window past it,
so the ring's next record is taken. The record sweep passes over the MPDUs of
the PPDU on air, which the plan store names from the start of the PPDU to the
framer's transmit end, and over a zero-length MPDU until the answer to its
PPDU, because the framer reports each MPDU only as it reaches it. Such an MPDU
is dropped only after the answer fails it. The planner also records in
``sec_words`` the security header and MIC octets included in ``mpdu_len``, in
8-octet units. A session retry that has been on air with a PN of another slot
state than the plan finds is not planned. The planner completes it with
``TXS_KEY_REPLACED`` through its drop report before it is sized, as the
interface specification gives in its section on protected MPDUs. Every other
session retry is planned with ``mpdu_len`` less those octets plus the octets of
its slot as the plan finds it, so an MPDU whose slot was written before it was
ever sent with a PN is sized for its new protection, or for none. The scoreboard keeps both fields in a RAM of their own and writes
them again from each sent report (``size`` of ``tba_event_t``), so a
completion counts the MPDU as it was last sent and a later retry is sized from
that. A category ring
retry is corrected in the same way, but only after its refetched first
descriptor has named the slot and the planner has read it. Its plan record is
then written a second time, before the PPDU air time is asked for. A ring
retry that has been on air with a PN of another slot state is left to the
builder, which fails it with ``TXS_KEY_REPLACED``.
Each window entry keeps two counts: the attempts charged against the retry limit and the transmissions on air. The second gives the
completion's ``retries`` and the ``on_air`` flag of a retry beat, which sets
the Retry bit and lets the builder keep the recorded PN. The key fields of a
record are written with the whole SN, and a retry beat offers the PN only when
that SN is its own. A PN write for an MPDU that has left the window therefore
cannot hand its PN to the MPDU 64 SNs later that took over the record.

The aggregator's event queue holds eight events. ``tba_agg_event_ready`` falls
when fewer than three places are free, and the aggregator then holds its
planner and plan-store events. The framer's events never wait and use the
places kept free. Sent and unsent events are taken even while the completion
queue is full, because they complete nothing.

``tba_agg_event_idle`` is high while the aggregator's event queue and the
pipeline are empty and the completion sequencer has handed its last
completion to the DMA. The planner waits for it before it records a ring frame
planned behind a drop of the same plan, so that the drop has merged before the
frame's record arrives.

Category ring windows
^^^^^^^^^^^^^^^^^^^^^

A category ring has a window of ``RING_WIN`` (4) places in the scoreboard,
numbered like a session's from a window SN that starts at 0 after reset. The
window SN names the frame in every event, record and retry, and is never sent.
The frame goes on air with the SN of its flow (``air_sn`` of ``tba_new_t``,
``tba_retry_t`` and ``pln_rec_t``), which the builder writes into the header. A
session MPDU has one SN, which fills both fields.

The scoreboard keeps, per ring and window place, the frame's flow SN, station,
``station_known``, the uncorrectable-word mark of its last transmission and
its status once resolved. These are written with the record and read by the
completion sequencer and the retry stream. A place is taken again only by a
new record, and new records come only from a plan, which the scoreboard
serves once the completion sequencer is idle, so no place is overwritten
before its completion has been read.

A session MPDU is completed as soon as it resolves. A ring frame is completed
when the window moves past it, with the status kept for its place, so ring
completions leave in ring order also when a frame resolves behind one still
waiting for its ACK (a ring frame dropped as too long while the frame before
it is on air). The window gives the planner room as for a session, one frame
per plan, and an ACK acknowledges the single MPDU at its window SN. A ring
timeout charges the frame in flight only.

A merge of a category ring that fails or drops a frame marks a waiting plan of
that ring stale, as for a session, and the discarded frames return as unsent
retries. A frame planned ahead of a lost ACK is therefore planned again after
the retried frame, from its record. A key write of its slot discards a waiting
ring plan in the same way, so the frame is built again under the new key
without being charged an attempt.

A write of a category ring's table entry makes the DMA step the ring's restart
count and send ``dma_ring_restart_valid`` with the ring and the new count to
the scoreboard and the planner. The scoreboard then clears the ring's window
and moves its window SNs on by 64, so that the records, events and answers of
frames planned before the write fall outside the window and are ignored. It
reports the clear as a failed merge, which discards a waiting plan of the ring.
The planner marks the descriptors it carries for the ring as lost and starts
the ring's next plan from the new ring. Every transmit completion request
carries the ring's restart count as the scoreboard knew it when the frame was
completed (``ring_epoch``), and the DMA moves a category ring's consumer index
only for a completion of the current count.

A session ring keeps a window of 64 SNs from the SN at its consumer index. A
completion marks its SN there, and the consumer index moves past an MPDU once
it and every MPDU before it are done. A write of the session entry leaves the
window alone, because completions of the earlier setup are still written after
it. Every completion request of a session MPDU carries the setup count of its
MPDU (``session_gen``) and the session's window SN before the event that
resolved it (``window_sn``, the record's own SN for a stale new record). The
scoreboard queues every completion of a setup before the first one of a later
setup, because a plan of the new setup is granted only when its pipeline and
completion queue are empty, and the framer's and channel access events of the
earlier setup complete nothing. The first completion with another count
therefore finds the earlier MPDUs passed. The ring restarts its window at that
completion's ``window_sn``, which is the first SN of the new setup since none
of its MPDUs has resolved before. A ring whose table entry is written, or whose
every fetched descriptor is completed when the session entry is written, takes
its window from its next completion in the same way. The ring takes a
completion only when the steps of the one before it have ended, so a new window
never starts while MPDUs of the earlier one wait to be passed.

When the framer reads an uncorrectable staging word in a category-ring frame,
it reports the frame as sent a second time, with status ``TXS_ECC``, at the end
of the MPDU. A frame that solicits no response then completes with
``TXS_ECC`` at its transmit end instead of ``TXS_GROUP_SENT``. A frame that
solicits an ACK is retried as before.

A ring frame that solicits no response is completed with ``TXS_GROUP_SENT``
only when it went on air in the PPDU that ended. The scoreboard keeps, for
each ring, whether the last report of the ring's frame was a transmission
(``TBA_EV_SENT``). When it was not, because the frame went as zero-length
delimiters or its non-HT PPDU was not started, the end of that PPDU is merged
as an unanswered exchange. That returns the frame for retry without a second
charge, since its late report has charged the attempt already.

A data PPDU that the framer does not start ends with a transmit end flagged
``withdrawn`` and without ``ctrl``. Channel access then leaves its exchange
without a success or a failure, so the contention window stays as it was. When
the PPDU was to open a TXOP, the category goes back to contention with its
spent backoff and starts again at the next slot boundary. Inside a TXOP the
exchange ends and a new backoff is drawn. The backoff unit counts the medium as
idle from the win until the framer raises the start, so that backoff keeps the
slot grid of the idle medium. Channel access counts the TXOP of a data start,
and asks for the ring's deficit charge, only when the framer's request rises.
It holds the category's deficit from the win, and releases it a cycle after a
start that was not raised, once the plan buffers have offered the plan again or
dropped it. A start that the framer gives back because the medium turned busy
after the win ends the same way, but the plan buffers keep the plan and offer
it again. Channel access reports nothing to the scoreboard in either case. A
framer's report has already charged an MPDU that failed its check and returned
it for retry, and an MPDU given back is not charged.
