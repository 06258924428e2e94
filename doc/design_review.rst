Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and had only the requirements and the plan. They worked concrete cases through
it and reported the faults they could show. A second reading of the plan and
the requirements added the cases marked R. Every fix below is part of the
architecture and the interface specification. The last column names the test
or run that covers the case, and says so where that test does not exist yet.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - DR-1
     - A plan holds PNs under key generation 3 while the host rekeys the same
       key ID. The old PNs go out under the new key, so the peer's replay
       counter jumps and nonces repeat. Held receive MPDUs of the old key are
       released after the rekey.
     - serious
     - The PN is taken when an MPDU is first built and recorded with its key
       slot and generation. A staged MPDU never on air is rebuilt with a fresh
       PN, one already on air is dropped with key-replaced status. Reorder
       slots keep the generation and an older one is released as dropped.
     - ``clm_crypto`` unit test (a key write steps the generation, a PN of an
       older generation is reported, a replay check of an older generation
       leaves the counter alone), ``tx_agg`` unit case ``protected_retries``,
       and the top-level tests ``crypto_key_replace`` and
       ``crypto_key_switch``. A receive rekey with MPDUs held in reorder has
       no top-level test.
   * - DR-2
     - A BlockAckReq moves SSN to 120 while the head waits at pending SN 111.
       SN 175 is committed to staging, then refused for slot 47, and the drain
       still writes it, so SN 111 is lost or the buffer leaks.
     - serious
     - A session MPDU is classified by the reorder engine, and only a good FCS
       with a store answer commits. Any other MPDU is skipped by the drain
       without taking a host buffer.
     - ``clm_rx_reorder`` unit test, slot conflict and duplicate cases, and
       the top-level test ``rx_bar``
   * - DR-3
     - The window straddles 4,095 and SN 4,070 fails. After the hole timeout
       its resend lands in an empty slot one lap late.
     - serious
     - Each slot keeps its 12-bit SN and a hole timeout moves WinStartR up to
       the head, so a flushed SN is never acknowledged later.
     - ``clm_rx_reorder`` unit test, wrap case, the ``clm_rx_deagg`` unit
       test, old single MPDU cases, and the top-level tests ``rx_hole`` and
       ``rx_old_single``
   * - DR-4
     - With fewer host buffers than one window and a hole, staging fills and
       the drain waits for a buffer behind the hole, which deadlocks.
     - serious
     - A host buffer is reserved at the delimiter together with staging space.
       Without one the MPDU is dropped and not acknowledged.
     - ``clm_rx_deagg`` unit test, no-buffer case, and the top-level test
       ``rx_few_buffers``
   * - DR-5
     - The timeout sweep ranks above session setup, so a session written while
       the block is idle is never applied.
     - serious
     - Session setup ranks above drain results and release steps, and the
       sweep takes idle cycles only.
     - ``clm_rx_reorder`` unit test, setup under traffic, the reorder
       pipeline model, and the top-level test ``rx_session_churn``
   * - DR-6
     - A management frame on a category ring has no owner for its ACK, retry,
       SN or completion, so its ring stops once full.
     - serious
     - Each category ring has a single-MPDU entry in the transmit scoreboard,
       with ACK merge, retry, SN counters and group completion at transmit end.
       The planner asks for a ring's failed frame before any new one.
     - ``clm_tx_ba`` unit test, category-ring cases, and the top-level test
       ``tx_mgmt``
   * - DR-7
     - The last MPDU's scoreboard update lands after the receive end, so the
       block ack omits it.
     - serious
     - The block-ack read is an event in the reorder pipeline issued at
       receive end, ordered after every earlier update.
     - ``clm_resp`` and ``clm_rx_reorder`` unit tests, the
       ``clm_rx_respond`` test of both units with the air-time unit, and the
       top-level test ``rx_ba_tail``
   * - DR-8
     - A continuation plan built before a block ack goes out without the
       MPDU that the block ack reports missing.
     - serious
     - A plan that has not started, offered or not, is rebuilt with the
       failed MPDUs first when a merge fails an MPDU of its session. A TXOP
       continuation waits for that merge and for the rebuilt plan, up to the
       SIFS start bound, and otherwise ends the TXOP.
     - ``tx_agg`` unit test, rebuild cases for a plan not yet offered and
       for an offered one, and the top-level tests ``tx_retry_next`` and
       ``tx_retry_cont``.
   * - DR-9
     - A TXOP-limited exchange with RTS runs past the limit, because the trim
       ignores RTS, CTS and the response.
     - minor
     - The trim uses the TXOP less SIFS and the response, and less RTS, CTS
       and two SIFS when RTS is needed.
     - ``clm_tx_agg`` unit test, trim cases
   * - DR-10
     - In the small build the builder's writes starve the framer's reads in
       the one transmit bank, and the PHY underruns.
     - serious
     - Framer reads come first and banks are interleaved by word.
     - ``clm_stage`` unit test, the transmit-underrun assertion of the
       framer, and the top-level test ``tx_underrun_fetch``
   * - DR-11
     - Fetch starts at the grant, so a non-HT frame is late and a VHT first
       MPDU that is always late stalls the window.
     - serious
     - Planned MPDUs are fetched before the grant into a block pool with a
       reserve per category, and a category contends only when its first MPDU,
       or the whole non-HT PSDU, is staged.
     - ``clm_tx_agg`` unit test, late MPDU case, and the top-level test
       ``tx_late_sweep``
   * - DR-12
     - The scrub writes back an old word over a newer write.
     - serious
     - The scrub writes in the cycle after its read and drops the write if
       another write reached the word in between.
     - ``clm_stage`` unit test, scrub collision case
   * - DR-13
     - After a reset in mid-traffic, stale read data and the rest of a cut
       write burst reach the new traffic.
     - serious
     - ``rst_n`` is applied with the interconnect's reset, as the
       specification says. The host-memory model drops transactions in flight
       on reset.
     - ``clm_dma`` unit test, reset in mid-traffic, and the top-level test
       ``reset_mid``
   * - DR-14
     - Transmit data held on R by slow crypto stalls descriptor and ring reads
       on other IDs.
     - minor
     - Transmit data lands in a FIFO ahead of crypto, and a read is issued only
       with its space reserved.
     - ``clm_dma`` assertion that RREADY is high whenever RVALID is, and the
       top-level test ``rready_heavy``
   * - DR-15
     - Three reads per small MSDU tolerate only 2 µs of host latency.
     - minor
     - Descriptors are read in bursts of up to eight, and the specification
       states the latency tolerated.
     - ``clm_dma`` unit test, burst reads
   * - DR-16
     - The first scrub pass after reset logs false errors on words never
       written.
     - minor
     - The reset sweep writes valid codewords into staging.
     - ``clm_stage`` unit test, scrub after reset
   * - DR-17
     - An uncorrectable word under a group frame forces a bad FCS that nobody
       retries or reports.
     - minor
     - The group frame is completed as dropped with an ECC status.
     - ``tx_group_ecc`` top-level test, ``clm_tx_ba`` unit test (group ECC)
   * - R-1
     - A corrupted SN offered before its FCS moves the receive window, and a
       store answer can go stale behind a hole timeout before the FCS commits.
     - serious
     - The offer is a read-only prediction. At a good FCS a commit event
       classifies the SN again and only then moves the window, takes the slot
       and sets the bitmap bit.
     - ``clm_rx_reorder`` unit test, bad-FCS and stale-answer cases
   * - R-2
     - A retry needs staging room that later MPDUs of its own plan hold, and
       they are freed only by sending, so the category never contends again.
     - serious
     - When a plan's first MPDU lacks room, staged copies are freed from the
       end of that category's plan until it fits. They keep SN and PN and are
       fetched again.
     - ``clm_tx_agg`` unit test, eviction case
   * - R-3
     - After a key change, MPDUs rebuilt for never-sent lower SNs take PNs
       above later SNs, and the receiver drops the later ones as replays.
     - serious
     - After a key write no MPDU of a session takes a new PN until every
       never-sent MPDU with a lower SN has taken its PN under the new key.
     - ``tx_agg`` unit case ``protected_gcmp`` and the top-level tests
       ``crypto_key_replace`` (SNs 8 to 15 take new PNs in SN order) and
       ``crypto_key_on_air`` (a key written under a started PPDU)
   * - R-4
     - Group frames under one key built in one category order but sent in
       another arrive with PNs out of order, and the receiver drops the older.
     - serious
     - Group replay counters are kept per slot and TID, and protected group
       frames without a TID go through one category ring only.
     - ``clm_crypto`` unit test, replay counters of group slots per TID, and
       the top-level tests ``crypto_group`` and ``crypto_rx_group``.
   * - R-5
     - A first MPDU longer than the TXOP limit is trimmed to an empty plan for
       ever, and a category with a long TXOP limit can exceed the PPDU limit.
     - serious
     - The PPDU limit always applies. A first MPDU may exceed the TXOP limit
       when sent alone, and one that exceeds the PPDU limit is dropped with
       ``TXS_TOO_LONG``.
     - ``clm_tx_agg`` unit test, trim cases
   * - R-6
     - SNs 100 to 109 are stored and still draining when the host sets the
       session up again at SSN 100. Their drain results then complete the
       slots of the new session, which releases the old data as new MPDUs.
     - serious
     - Each session counts its setups. The count travels with the commit
       answer through the staging header to the drain result, and a result of
       an earlier setup is completed as flushed without touching a slot.
     - ``clm_rx_reorder`` unit test, teardown with drain results in flight,
       and the top-level test ``rx_teardown_inflight``
   * - R-7
     - A 20 µs hole timeout and a 600 µs A-MPDU. The hole timer expires during
       the reception, the hole is flushed and WinStartR moves, so the block
       ack reports the window past the hole and the originator drops the MPDU.
     - minor
     - A hole is not flushed while a PPDU is received and for 4 cycles after,
       so the block-ack read of that reception comes first.
     - ``clm_rx_reorder`` unit test, hole timeout shorter than a reception

Category rings in bursts
------------------------

Sending a category ring's frames as TXOP continuations, with the next frames
fetched and staged while one waits for its ACK, changes the architecture, so
its plan was reviewed in the same way before it was built. The fix of the
drop race and the station of ring completions were reviewed with it. A
category ring now keeps a window of four frames in the scoreboard, numbered
apart from the flow SNs sent on air, and its frames are completed in ring
order as the window passes them.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - RB-1
     - An AC_BE ring frame is planned behind a too-long drop while session
       merges and the lifetime sweep keep the scoreboard busy, and the
       completion ring is full. The planner waits for the whole scoreboard to
       be idle, and no other category is planned meanwhile.
     - serious
     - None needed. The wait uses the condition on which the scoreboard
       serves every plan request (event queue and pipeline empty, completion
       sequencer idle), so it adds no stall that the next plan request of any
       queue would not have. The sweep leaves three idle cycles between
       visits, so the pipeline drains. Waiting on the drop alone would let the
       frame's record overwrite the drop's record slot and station before the
       drop's completion is read, when both map to one slot (a fetch error at
       SN 0 ahead of a frame at SN 0).
     - ``tx_agg`` unit test, every ring drop held for 3,000 cycles. The
       ``clm_tx_ba`` unit test, a drop with completions held. The top-level
       tests ``tx_ring_drop_full`` and ``ring_drop_cpl_full``, which pass in
       the small build since the builder's read of a planned frame is no
       longer held before the drop's completion write moves the consumer
       index
   * - RB-2
     - A protected non-HT ring frame is staged under key generation g and
       the host rewrites the slot before its turn. A non-HT PPDU has no
       delimiters to send in its place.
     - serious
     - The framer takes and checks the MPDU of a non-HT PPDU before it raises
       TXSTART. An MPDU staged under another slot state, or not staged whole,
       is not sent and its PPDU is not started, so no start reaches the PHY.
       The MPDU is charged one attempt against the short limit and is built
       again under the present slot state in its next plan. Channel access
       ends the exchange without a success or a failure, and charges no
       backoff, TXOP or deficit (RB-21). A write after the start request
       finds the PPDU started.
     - The ``tx_framer`` unit test, non-HT plans that fail their checks, and
       the ``clm_chan_access`` unit test, a non-HT PPDU that is not started.
       A plan that is not started sets no wait for an answer, since none of
       it merges, and the aggregator checker asserts this. Since RB-16 a key
       write plans a waiting plan again, so the top-level tests
       ``crypto_group_rekey_nonht`` and ``ring_nonht_rekey`` no longer reach
       a PPDU that is not started
   * - RB-3
     - A group frame is sent as zero-length delimiters (late, failed read or
       replaced key) and still completes with ``TXS_GROUP_SENT``.
     - serious
     - A frame that solicits no response completes with ``TXS_GROUP_SENT``
       only at the end of a PPDU that carried it whole. The scoreboard merges
       the end of a ring PPDU whose frame was not on air in it as an
       unanswered exchange, so the frame stays for retry with the one attempt
       its late report charged, is sent again without Retry, and completes
       with ``TXS_FETCH_ERROR`` or ``TXS_RETRY_LIMIT`` at the short limit. A
       single frame was already left for retry, because it had never been on
       air, but the rule no longer depends on that. The on-air record is kept
       per window place, and the end of the PPDU names the window SN of its
       own frame, taken from the plan. A planner report for another frame of
       the ring before that end (a failed descriptor refetch of a retry)
       leaves the record of the frame on air alone, so a frame sent whole is
       completed and not sent again.
     - the top-level test ``tx_group_empty`` and the ``clm_tx_ba`` unit test
       ``group void`` (group frames not on air in their PPDU, and a group
       frame sent whole while the planner reports the frame behind it, which
       completes with ``TXS_GROUP_SENT``)
   * - RB-4
     - Frames k+1 to k+3 are read ahead when the ACK of k is lost. The plan
       did not say how k is read again with the read pointer past it.
     - serious
     - A ring retry reads its first descriptor again by the record's
       descriptor index and takes no new descriptor, so the descriptors
       carried for later frames keep their order. A frame planned ahead of
       the lost ACK is discarded with its plan through the stale-plan path and
       comes back as an unsent retry behind the lost frame, read again by its
       own record in the same way.
     - ``tx_agg`` unit test, ring retry cases. The ``clm_tx_ba`` unit test
       ``ring burst`` (a lost ACK with a frame planned behind it returns
       both, in ring order). The top-level test ``ring_burst_lost_ack``
   * - RB-5
     - The completion ring halts on a write error while resolved ring frames
       wait in the window for their completions, and the host restarts it.
     - serious
     - The failed completion and those waiting behind it stay queued and are
       written from slot 0 after the restart, in ring order, as the
       specification gives for every transmit completion. The burst adds no other state that the halt
       touches. Resolved ring frames wait in the ring's window until the
       completion sequencer takes them, and the ring plans nothing new once
       its four places are full.
     - The top-level test ``ring_cpl_halt`` (completion slot 2 answers
       DECERR under an eight-frame AC_VO burst, the failed entry and the last
       five completions follow from slot 0 after the restart)
   * - RB-6
     - The host rewrites a category ring's table entry while one of its
       frames is in flight.
     - minor
     - The write restarts the ring. Frames of the old ring whose completion
       is not queued get none: the scoreboard clears the ring's window and
       moves its window SNs on by 64, so records and answers of frames
       planned before the write fall outside it, the planner forgets the
       descriptors it carried for the ring, and a waiting plan of the ring is
       discarded. Completions already queued are written but carry the ring's
       restart count, and the DMA moves the consumer index only for a
       completion of the current count.
     - The top-level test ``ring_rewrite`` (the AC_VO entry written at a new
       base with two frames while an eight-frame burst is on air)
   * - RB-7
     - A unicast QoS frame with the no-ack policy to station 3 counts for no
       station.
     - minor
     - None needed. The register guide counts a frame that solicits no
       response for no station, since no completion of it reflects delivery.
     - the top-level test ``cnt_category``
   * - RB-8
     - A VHT ring frame whose data ran late goes out as zero-length
       delimiters. The late report charges a retry, and the ACK timeout
       charges a second one and doubles CW.
     - minor
     - The late report charges the frame, and the ACK timeout of the same
       exchange finds it late and charges nothing more, as for a session MPDU.
       The timeout doubles CW once, as for every exchange without a response.
     - The ``clm_tx_ba`` unit test ``ring burst`` (a late ring frame and the
       ACK timeout of its PPDU count one retry)
   * - RB-9
     - A ring frame is dropped as too long while the frame before it waits
       for its ACK. Completed at once, it reaches the completion ring ahead of
       the earlier frame and moves the consumer index past it.
     - serious
     - A ring frame is completed only when the window moves past it, with
       the status kept for its window place, so ring completions leave in
       ring order.
     - The ``clm_tx_ba`` unit test ``ring burst`` (a drop behind the frame on
       air completes after it)
   * - RB-10
     - The host disables and enables a category ring while a completion of
       the old ring waits for room in the completion ring. A one-bit restart
       count comes back to the value the completion carries, and its write
       moves the new ring's hardware index.
     - serious
     - The restart count has eight bits, and the specification asks for fewer
       than 256 writes of one ring's entry while a completion of it waits.
     - The ``clm_dma`` unit test, a category ring disabled and enabled while
       its completion waits for room in a full completion ring (the
       completion is written and the new ring's consumer index stays at 0)
   * - RB-11
     - A ring restart lands after a ring plan has read its carried descriptors
       and before the scoreboard serves its request. The plan then refetches
       an old index from the new ring inside the new window.
     - serious
     - A plan of a ring restarted after its start records nothing, writes no
       header and no carry, and is planned again with its own request.
     - The ``tx_agg`` unit test, hazard case of a restart after a ring plan
       has taken descriptors carried from the old ring and before the
       scoreboard serves it (the new ring is planned from its slot 0)
   * - RB-12
     - Completions wait, so the answer to ring frame k merges late. The next
       frame starts before a lost ACK of k has failed it, or its report merges
       before the ACK of k and is charged by it.
     - serious
     - The plan store keeps a wait per category ring. It is set at the end of
       every ring PPDU that went on air, with or without a response, and ends
       only at the bitmap or timeout merge of that ring. While it is set the
       ring's next plan is not offered and its category is held. Starts and
       PPDUs of other queues, sweep and lifetime merges and a restart of the
       ring leave it alone. Every ring PPDU that ends on air gets exactly one
       answer from channel access (its ACK, its ACK timeout, the timeout of an
       aborted PPDU, or its transmit end when it solicits no response), and
       the scoreboard merges that answer for the ring's queue, after a restart
       too, so every wait ends. A non-HT PPDU that is not started gets no
       answer and sets no wait. A lifetime withdrawal or a key write acts on a
       plan before it starts, so it sets none either. A top-level checker
       asserts that a wait outlives at most 512 cycles in which channel access
       contends and the scoreboard is idle, which covers the answers, table
       accesses and new records queued ahead of it.
     - The ``tx_agg`` unit test, case ``ring_group`` (the answer to a group
       frame held for 300 cycles, with a merge of its ring that answers
       nothing and the answer to another ring in between, keeps the ring
       waiting and its category held). The top-level ``ring_burst`` tests,
       ``ring_cpl_halt``, ``ring_drop_cpl_full`` and ``ring_nonht_rekey`` pass
       in both builds with the checker bound. The top-level test
       ``ring_cpl_full_retry`` (a lost ACK and a no-ack frame while the
       completion ring is held full) passes, but no other category starts
       during its answer wait, so it does not reach the case of a start of
       another queue
   * - RB-13
     - A ring plan reads a burst holding a unicast and a group frame. The
       plan takes its response flags from the last first descriptor of the
       burst, not from its own frame.
     - serious
     - The flags are taken only from the first descriptor of the plan's own
       frame.
     - The top-level test ``ring_burst_group_mix``
   * - RB-14
     - Three drops fill a ring's window behind a frame waiting for its ACK.
       The next ring plan opens a frame anyway, whose record takes the place
       of the frame in flight.
     - serious
     - A ring plan opens a frame only while the window has room.
     - The ``tx_agg`` unit test, hazard case of three drops behind a frame
       that waits for its ACK (the frame behind the drops is recorded only
       once the window has moved past them)
   * - RB-15
     - An RTS of ring frame k gets no CTS while later frames of the ring wait
       in its window. Every waiting frame is charged, and a frame to another
       station can reach the limit without being sent.
     - serious
     - An RTS failure names the window SN of its plan's first frame, taken
       from the plan summary. A category ring charges only that frame against
       the short limit. A session still charges every MPDU waiting in its
       window.
     - The ``clm_tx_ba`` unit test ``rts fail`` (a ring frame dropped at the
       short limit by RTS failures while two frames to other stations wait
       behind it, which then complete with no retry counted). The top-level
       test ``ring_rts_fail`` (a station that never answers an RTS, with
       frames to another station behind it on the ring)
   * - RB-16
     - A station is rekeyed while the ring frame behind the one on air is
       staged under the old generation. A ring plan is not planned again on a
       key write, so the frame goes out as zero-length delimiters, or at a
       non-HT rate is not started, and is charged an attempt.
     - minor
     - A key write of its slot discards a waiting ring plan as it does a
       session plan, and a ring plan being made when a key is written is
       discarded once it is written. The frame returns to the scoreboard
       unsent and uncharged and is built again under the new key in the next
       plan of its ring.
     - the top-level tests ``crypto_group_rekey``,
       ``crypto_group_rekey_gcmp`` and ``crypto_group_rekey_nonht`` (the
       staged frame sent whole in the first PPDU after the write, one PPDU
       and one TXOP per frame, no attempt charged), ``ring_burst_key_write``
       and ``ring_nonht_rekey``, and the ``tx_agg`` unit cases
       ``rekey_ring`` and ``rekey_ring_sent``. The top-level test
       ``ring_rekey_staged`` (a ring frame staged behind the one on air when
       its slot is written)
   * - RB-17
     - The ring lifetime is a field of the ring's table entry, and every
       write of a category ring's entry restarts the ring, so a change of the
       lifetime gives up the ring's frames.
     - minor
     - Fixed. Each category ring's lifetime is a register of its own
       (RING_LIFETIME_BK to RING_LIFETIME_VO), written at any time without a
       restart, and the ring entry no longer has the field.
     - ``ring_lifetime``, ``tx_ring_lifetime``, ``clm_regs`` unit bench
   * - RB-18
     - A ring plan reads the station entry of its frame as the frame's first
       descriptor arrives and uses it after the last descriptor of the burst.
       A lookup for an RTS or BlockAckReq of another category takes the
       station read port in between, and the frame is built with the other
       station's address, rate, MPDU limit and key ID.
     - serious
     - The planner tables hold the planner's entry from the cycle after its
       read, so a later lookup on the same port leaves it alone. Lookups are
       not held off.
     - ``tx_agg`` unit test, hazard case of an RTS lookup of station 6 while
       a three-frame burst to station 5 arrives
   * - RB-19
     - A ring plan drops its first MSDU as too long or for a failed read and
       goes on to the next frame of the burst. That frame takes its key slot
       and its group and management flags from the dropped MSDU, so a group
       frame behind a unicast drop is sent under a pairwise key, and data
       behind a management drop is sent in plaintext.
     - serious
     - The key flags are taken with the station read of the first descriptor
       of the frame the plan sends.
     - ``tx_agg`` unit test, hazard cases of data behind a dropped management
       frame, a group frame behind a dropped unicast frame and a unicast frame
       behind a dropped group frame. The top-level test ``ring_drop_key_mix`` (group, unicast and
       management drops each followed by a frame of another kind, every sent
       frame decrypted by the reference under its own kind's key)
   * - RB-20
     - A ring restart marks a plan of the ring that waits for the scoreboard
       (the case of RB-11). The plan still asks for a new burst, which the DMA
       serves from the new ring, and records nothing. Its replan starts past
       those slots, so they are never sent or completed. The same happens
       when the plan's descriptor request already waits for the DMA at the
       restart.
     - serious
     - A marked plan ends without a further descriptor request. A request
       that already waits is not withdrawn, so a new burst taken after the
       restart is written as the ring's carry, and the replan starts with its
       slots.
     - ``tx_agg`` unit test, hazard cases of a restart while a plan waits for
       the scoreboard and while its descriptor request waits. The top-level
       test ``ring_restart_waiting`` checks the rule but passes without the
       fix too, so it does not reach the fault
   * - RB-21
     - A non-HT ring frame wins a slot boundary with the medium idle, and
       its request rises a few cycles later, after the MPDU check of RB-2.
       CCA rises in between, so the start meets a busy medium that the block
       has already seen. A frame that fails the check costs its category a
       backoff, a counted TXOP and its ring a deficit charge, though nothing
       is sent.
     - serious
     - The framer notes CCA, the NAV and receptions from the cycle it takes
       the plan, and raises the request only if all stayed idle up to that
       edge. Otherwise it gives the start back: the plan buffers offer the
       plan again unchanged, no MPDU is reported, and channel access contends
       again with the backoff and contention window as they were. Channel
       access counts the TXOP of a non-HT start and asks for its deficit
       charge only when the request rises, and holds the ring's deficit from
       the win until then. A frame that fails its check therefore contends
       again without a new backoff, a TXOP or a charge, unless it was to
       continue a TXOP, which then ends with a new backoff. The medium enters
       only the framer's own flops, behind one OR and one AND, so the MPDU
       check stays off the path from CCA.
     - The top-level test ``tx_cca_nonht``, CCA raised in each cycle from 8
       before the idle-medium request to the request itself. The
       ``tx_framer`` unit test, a busy medium before and at the MPDU check,
       and the ``clm_chan_access`` unit test, a start given back for a busy
       medium and checks of the TXOP count and deficit charge of starts not
       raised. The framer checker asserts that a plan's request never rises
       after a busy cycle since its win.

Fetch-ahead, output queue and session fence
-------------------------------------------

The builder's fetch stage, the framer's RAM output queue, the zero TXOP budget,
the session setup fence, the BlockAckReq SSN rule, the lifetime sweep's on-air
marks and the completion halt change the architecture, so the plan of these
changes was reviewed in the same way from the documents alone, without the RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - id
     - failing case
     - severity
     - fix, or the reason for none
     - covering test or run
   * - RC-1
     - A session entry is written while a plan of the session is being made.
       Records of that plan queued before the write but issued after it were
       taken as stale and dropped, so their MPDUs were never completed and the
       session ring's consumer index stopped at their slot. Reports of the
       old plan (unsent, late, drop) that arrive after a newer plan of the
       session was granted carry the newer setup count. An entry written
       between the planner's table read and its retry read does not mark the
       plan, which sends the new setup's SNs to the earlier entry's station.
     - serious
     - A new record of an earlier setup is completed at once with
       ``TXS_RETRY_LIMIT`` under its plan's station, in order with the events
       behind it. The scoreboard gives the setup count with the plan's retry
       stream, and the planner, plan buffer, discard and framer keep it with
       the plan and return it with every record and report. A plan whose
       entry write still waits at the planner when its retries are granted is
       marked, discarded and built again, and a waiting table write goes
       ahead of the next plan.
     - ``clm_tx_ba`` unit test, session reset record, plan and report. The
       ``tx_agg`` unit test, hazard case of a session write under a plan
   * - RC-2
     - The framer holds a session's BlockAckReq when the session entry is
       written. CCA rises before the PHY takes it, so the request is given
       back, contends again and is sent after the write with the earlier
       setup's SSN, and the peer's new window jumps past the new setup's SNs.
     - serious
     - Channel access marks a BlockAckReq the framer holds at a write of its
       session and drops it when it is given back. A request handed over in
       the cycle of the write is not held. One the PHY has already taken
       still goes on air, and its answer or timeout is flagged stale.
     - ``clm_chan_access`` unit test, bar fence held (no top-level test
       reaches it, because ``tx_session_reset_bar`` keeps the medium busy)
   * - RC-3
     - A CCMP-128 MPDU is sent once and its block ack is lost. The host then
       writes its key slot with ``valid`` clear. The retry is sized without
       protection and the builder's first table row sends it in plaintext,
       where the specification completes an MPDU that was on air with its PN
       with ``TXS_KEY_REPLACED``. The interface specification, the design
       guide and the builder's table give three rules for protected retries.
     - serious
     - The interface specification now gives one rule. An MPDU on air with
       its PN is sent again only under the slot state that gave it that PN
       and is otherwise completed with ``TXS_KEY_REPLACED``, and every other
       MPDU takes the slot state of its next plan. The RTL did not send the
       retry in plaintext, because the builder failed it, but it sized and
       planned it plain and sent it as zero-length delimiters. The planner now
       drops such a session retry before it is sized. A ring retry is still
       failed by the builder, as listed in the README's known issues.
     - ``tx_agg`` unit cases ``retry_key_cleared``,
       ``retry_key_valid_late`` and ``retry_key_two_lost``, top tests ``tx_key_invalid_retry`` and
       ``tx_key_valid_late`` (small build)
   * - RC-4
     - A completion write is answered SLVERR and its ring halts. After the
       host restarts the ring, the completions behind the failed one are
       written from slot 0, but the failed entry itself was never written
       again, so its MPDU and receive buffer, or its transmit status and
       cookie, were lost.
     - serious
     - A completion leaves the writer's queue only when its write is answered
       OKAY. A failed one stays at the head and is written first after the
       restart, at slot 0 with phase 1, followed by the rest in ring order.
       The host clears the ring before the restart, so each completion
       arrives exactly once.
     - ``clm_dma`` unit test, the top-level tests ``cpl_halt_inflight``,
       ``ring_cpl_halt`` and ``host_write_err``
   * - RC-5
     - A category ring frame with a 20 ms lifetime is carried for 70 ms while
       higher categories hold the medium. Its 16-bit read stamp makes it look
       4.5 ms old, so it is sent about 50 ms after its lifetime ended. A carry
       older than its lifetime plus 32.8 ms reads as fresh in the same way. A
       carried MSDU whose descriptors span three reads is timed from its
       first read for all of them, and a burst read from a ring restarted
       under a waiting request is carried with stamp 0.
     - serious
     - Fixed. A sweep of the queue table visits one entry per TSF microsecond
       and writes a stamp found 32,768 to 49,151 µs old back as exactly
       32,768 µs old, so no carried stamp wraps. An MPDU already past its
       lifetime when it is opened takes the present TSF as its expiry. The
       three-read case needs no change, because the later reads hold only
       descriptors of the MSDU that the first read starts. The restarted
       burst keeps the stamp of its own read.
     - ``tx_agg`` unit test, the carried ring frame past its lifetime and the
       ring restart under a waiting request, top-level test
       ``tx_life_carry_long``
   * - RC-6
     - A rebuilt TXOP continuation starts as soon as its first MPDU is
       staged. The framer may reach the next short MPDUs inside the first 32
       words before the builder has staged them, so they go out as
       zero-length delimiters and are charged an attempt.
     - minor
     - Fixed. During the framer's 30 µs fill hold the plan buffers hold back
       an MPDU of a continuation that the builder has not staged, so the
       framer waits for it. After the hold it goes out as zero-length
       delimiters as before. Outside continuations AIFS hides the gap.
     - ``tx_agg`` unit test, case ``continuation_short``
   * - RC-7
     - The transmit aggregator guide gives two orders for discarding a stale
       plan, one of which would wait for fetched MPDUs that wait for blocks
       only the discard frees.
     - minor
     - Fixed in the guide. The discard reports and returns the plan's MPDUs
       at once and frees the plan buffer only once the builder has left the
       category, as ``clm_tx_plan_discard`` does.
     - ``tx_agg`` unit test, eviction case
   * - RC-8
     - The register map names two stations for the drop counts of a session
       write that moves the entry to another station.
     - minor
     - Fixed in the register map. The drops of the write count for the
       station of the entry before the write, which the scoreboard takes from
       the session word it reads ahead of the write.
     - none yet (no test writes a session entry with a new station while it
       holds MPDUs, listed in the README's known issues)

Session hold of BlockAckReqs and ACKs of non-HT session MPDUs
--------------------------------------------------------------

The plans that take the session write hold to BlockAckReqs, let a non-HT
session MPDU solicit an ACK and count control-frame TXOPs at their request
were reviewed from the requirements, the plans and the RTL by a reviewer who
had no part in them.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - id
     - failing case
     - severity
     - fix, or the reason for none
     - covering test or run
   * - RD-1
     - After an unanswered BlockAckReq, the session sends an MPDU alone and
       the peer answers it with an ACK. The scoreboard clears every
       BlockAckReq flag on a bitmap event, also on the one-bit bitmap of an
       ACK, so the BlockAckReq is never sent again and the peer keeps later
       MPDUs behind the gap until its own hole timeout.
     - serious
     - An ACK leaves every BlockAckReq flag as it was, because it carries no
       SSN.
     - ``clm_tx_ba`` unit test, ACK inside the BlockAckReq wait at long
       limits 8 and 1
   * - RD-2
     - A ``TBL_CMD`` write refused because the window is busy still raises
       the session hold for one or two cycles, and no fence follows. A
       BlockAckReq dropped on the hold alone leaves the scoreboard's request
       queued for ever, and the session's plans stay held.
     - serious
     - Channel access only keeps a BlockAckReq of a held session out of
       contention. Only the scoreboard's fence drops one.
     - ``clm_chan_access`` unit test, BlockAckReq fence during its offer (a
       hold with no write)
   * - RD-3
     - The fence meets a BlockAckReq offer in the cycle the medium turns
       busy. The offer falls before the BlockAckReq is marked, so it would
       contend again still pending and go on air with the earlier setup's
       SSN.
     - serious
     - A BlockAckReq that returns to contention is dropped when it is marked
       or when the fence meets it in that cycle.
     - none for that cycle; the ``clm_chan_access`` unit test turns the
       medium busy ten cycles after the fence
