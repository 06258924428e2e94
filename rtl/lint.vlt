`verilator_config
// Lint waivers, each with its reason
// The framer's FIFOs are paced by their ready flags and credits, so their
// levels are not used. The landing-FIFO ready is watched only by the bound
// checker, because credits keep that FIFO from filling.
lint_off -rule UNUSEDSIGNAL -file "*clm_tx_framer.sv" -match "*_fifo_*"
// The RAM FIFO output buffer ready is watched only by the bound checker, because reads are
// issued only while the buffer has room.
lint_off -rule UNUSEDSIGNAL -file "*clm_fifo_ram.sv" -match "*buffer_in_ready*"
// The receive deaggregator takes whole table entries. It reads the valid flag,
// address and MPDU limit of a station entry and the valid flag, station and
// TID of a session entry.
lint_off -rule UNUSEDSIGNAL -file "*clm_rx_deagg_tables.sv" -match "*station_entry*"
lint_off -rule UNUSEDSIGNAL -file "*clm_rx_deagg_tables.sv" -match "*session_entry*"
// The bound checker reads the decision FIFO handshake, the FIFO's level is
// not used, and the staging stage uses only some fields of the delayed word.
lint_off -rule UNUSEDSIGNAL -file "*clm_rx_deagg_commit.sv" -match "*decision_*"
lint_off -rule UNUSEDSIGNAL -file "*clm_rx_deagg_commit.sv" -match "*stage_word*"
// The duplicate cache reads only the address, TID, frame and sequence fields
// of the MPDU it checks.
lint_off -rule UNUSEDSIGNAL -file "*clm_rx_deagg_commit.sv" -match "*dup_mpdu*"
// The resync check reads only the protocol, type and subtype bits of frame
// control.
lint_off -rule UNUSEDSIGNAL -file "*clm_rx_deagg_scan.sv" -match "*frame_control*"
// Each unit takes the whole configuration and reads only its own fields.
lint_off -rule UNUSEDSIGNAL -file "*clm_rx_deagg.sv" -match "*reg_all_cfg*"
lint_off -rule UNUSEDSIGNAL -file "*clm_resp*.sv" -match "*reg_all_cfg*"

// Host DMA: FIFO levels, which the ready flags make unneeded, ready flags that
// only the bound checker reads, packed structures of which each stage uses
// some fields, and completion-writer done reports. The transmit consumer
// index moves whether or not its completion write failed, so the error bit of
// a done report is not used, and the receive writer's reports are not needed.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/clm_dma*.sv"
// The register block ignores the AXI4-Lite protection bits.
lint_off -rule UNUSEDSIGNAL -file "*clm_regs.sv" -match "*host_reg_a?'*"
// The counter queues cannot fill, because the pipeline takes one event a
// cycle. Their levels are not used, and the block-ack queue's ready flag is
// watched only by the bound checker.
lint_off -rule UNUSEDSIGNAL -file "*clm_regs_count.sv" -match "*_in_ready*"
lint_off -rule UNUSEDSIGNAL -file "*clm_regs_count.sv" -match "*_level*"
// The counters take only the station of a transmit session entry written
// through the table window.
lint_off -rule UNUSEDSIGNAL -file "*clm_regs_window.sv" -match "*function variable*"

// Staging: FIFO ready flags that cannot fall by construction, one FIFO level
// and the pool's held-block flags are watched only by the bound checker, and
// the other levels are not used. The pool takes block numbers of the staging
// width, which is wider than the transmit pool of either build needs.
lint_off -rule UNUSEDSIGNAL -file "*rtl/stage/clm_stage_*.sv" -match "*_ready*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/stage/clm_stage_*.sv" -match "*_count*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/stage/clm_stage_pool.sv" -match "*agg_stg_free_block*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/stage/clm_stage_pool.sv" -match "*held_q*"
// The response generator reads only the Duration of an air-time result and
// only the fields of the receive-end summary that pick a response.
lint_off -rule UNUSEDSIGNAL -file "*clm_resp.sv" -match "*at_rsp_rsp*"
lint_off -rule UNUSEDSIGNAL -file "*clm_resp.sv" -match "*info*"
// Transmit aggregator stages take shared structures whole at their ports and
// each stage reads only the fields it needs.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx_agg/clm_tx_plan.sv" -match "Bits of signal are not used*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx_agg/clm_tx_plan_record.sv" -match "Bits of signal are not used*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx_agg/clm_tx_plan_desc.sv" -match "Bits of signal are not used*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx_agg/clm_tx_plan_station.sv" -match "Bits of signal are not used*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx_agg/clm_tx_plan_mpdu.sv" -match "Bits of signal are not used*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx_agg/clm_tx_plan_time.sv" -match "Bits of signal are not used*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx_agg/clm_tx_plan_tables.sv" -match "Bits of signal are not used*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx_agg/clm_tx_plan_store.sv" -match "Bits of signal are not used*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx_agg/clm_tx_plan_discard.sv" -match "Bits of signal are not used*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx_agg/clm_tx_build.sv" -match "Bits of signal are not used*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx_agg/clm_tx_build_key.sv" -match "Bits of signal are not used*"
// The descriptor owner FIFO is paced by its ready flag, so its level is not
// used.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx_agg/clm_tx_agg.sv" -match "*owner_fifo_count*"
// The plan store's chain return queue level is watched only by the bound checker.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx_agg/clm_tx_plan_store.sv" -match "*return_count*"
// A control frame's station index is used for its RA lookup before the framer,
// which builds the frame from the RA alone.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx_agg/clm_tx_framer_seq.sv" -match "*'ctrl_sel'*"
// The receive event structures of the deaggregator and the reorder engine
// are exposed for the per-station and error counters, which do not take them yet.
lint_off -rule UNUSEDSIGNAL -file "*clm_lmac.sv" -match "*dag_reg_rx_event*"
lint_off -rule UNUSEDSIGNAL -file "*clm_lmac.sv" -match "*ror_reg_event*"
// Receive reorder: FIFO status that only the bound checker reads, event,
// session and step structures of which each stage reads some fields, and a
// session number wider than the small build needs.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rx_reorder/clm_rx_reorder*.sv"
// The reorder package keeps its window-sized types in a parameterized class,
// because a package takes no parameter.
lint_off -rule DECLFILENAME -file "*clm_rx_reorder_pkg.sv" -match "*ror_types*"
// The air-time error flags mark a rate outside the build or a VHT combination
// that the standard leaves out. Channel access and the aggregator ask only for
// non-HT control rates and the rates of the station table, and the host must
// not write a station rate outside the build. A station rate that the standard
// leaves out is answered with zero fields, which these units do not check.
lint_off -rule UNUSEDSIGNAL -file "*clm_lmac.sv" -match "*at_ca_rsp_error*"
lint_off -rule UNUSEDSIGNAL -file "*clm_lmac.sv" -match "*at_agg_rsp_error*"
// Staging keeps each block's category itself, so the category of a freed
// block is not needed.
lint_off -rule UNUSEDSIGNAL -file "*clm_lmac.sv" -match "*agg_stg_free_ac*"
// The first flop of the reset synchronizer is reset asynchronously and
// clocked, which is the purpose of the cell.
lint_off -rule SYNCASYNCNET -file "*clm_rst_sync.sv"
// Crypto: credits keep the engine FIFOs from filling, so their levels are not
// used and the counter stage's input-ready flags are watched only by its
// bound checker. The MAC pipeline steps on the busy flag of its AES unit, and
// the replay counter index already holds the request's TID.
lint_off -rule UNUSEDSIGNAL -file "*rtl/crypto/clm_crypto_*.sv" -match "*_count'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/crypto/clm_crypto_ctr.sv" -match "*_in_ready'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/crypto/clm_crypto_mac.sv" -match "*aes_done'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/crypto/clm_crypto_keys.sv" -match "*rp_req_q'*"

// Receive crypto: the parse reads the PN and key ID of the security header
// and not its reserved bits or ExtIV flag, and the replay lane's output FIFO has room
// reserved before each completion enters, which its bound checker watches.
lint_off -rule UNUSEDSIGNAL -file "*clm_rx_deagg_parse.sv" -match "*sec_header*"
lint_off -rule UNUSEDSIGNAL -file "*clm_rx_replay_lane.sv" -match "*out_in_ready*"
// The per-category counters take the channel-access events whole, and the
// late-start event among them is counted with the response counters.
lint_off -rule UNUSEDSIGNAL -file "*clm_regs_count.sv" -match "*ca_reg_cnt_ac*"
