`verilator_config
// Lint waivers, each with its reason
// The package holds constants for every unit and both builds, so each
// compilation uses only some of them.
lint_off -rule UNUSEDPARAM -file "*clm_pkg.sv"
// The framer's FIFO levels and landing-FIFO ready are watched only by its
// bound checker, because credits already keep the landing FIFO from filling.
lint_off -rule UNUSEDSIGNAL -file "*clm_tx_framer.sv" -match "*_fifo_*"
// The receive deaggregator takes whole table entries and reads only the
// address, station and TID fields of them.
lint_off -rule UNUSEDSIGNAL -file "*clm_rx_deagg_tables.sv" -match "*station_entry*"
lint_off -rule UNUSEDSIGNAL -file "*clm_rx_deagg_tables.sv" -match "*session_entry*"
// The bound checker reads the decision FIFO status, and the staging stage
// uses only some fields of the delayed word.
lint_off -rule UNUSEDSIGNAL -file "*clm_rx_deagg_commit.sv" -match "*decision_*"
lint_off -rule UNUSEDSIGNAL -file "*clm_rx_deagg_commit.sv" -match "*stage_word*"
// The resync check reads only the type and protocol bits of frame control.
lint_off -rule UNUSEDSIGNAL -file "*clm_rx_deagg_scan.sv" -match "*frame_control*"
// Each unit takes the whole configuration and reads only its own fields.
lint_off -rule UNUSEDSIGNAL -file "*clm_rx_deagg.sv" -match "*reg_all_cfg*"
lint_off -rule UNUSEDSIGNAL -file "*clm_resp*.sv" -match "*reg_all_cfg*"

// Host DMA: FIFO levels and ready flags that only the bound checker reads,
// and packed structures of which each stage uses some fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/clm_dma*.sv"
// The register block ignores the AXI4-Lite protection bits.
lint_off -rule UNUSEDSIGNAL -file "*clm_regs.sv" -match "*host_reg_a?'*"

// Staging: FIFO ready flags and levels that cannot run out by construction,
// and the pool's held-block flags, are watched only by the bound checker. The
// pool takes block numbers wider than the small build needs, and the drain
// reads only the length and skip fields of a header word.
lint_off -rule UNUSEDSIGNAL -file "*rtl/stage/clm_stage_*.sv" -match "*_ready*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/stage/clm_stage_*.sv" -match "*_count*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/stage/clm_stage_pool.sv" -match "*agg_stg_free_block*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/stage/clm_stage_pool.sv" -match "*held_q*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/stage/clm_stage_rx.sv" -match "*hdr_s1*"
// The response generator reads only the Duration of an air-time result and
// only the fields of the receive-end summary that pick a response.
lint_off -rule UNUSEDSIGNAL -file "*clm_resp.sv" -match "*at_rsp_rsp*"
lint_off -rule UNUSEDSIGNAL -file "*clm_resp.sv" -match "*info*"
// The aggregator package holds constants for every stage of the unit, and the
// framer alone uses only some of them.
lint_off -rule UNUSEDPARAM -file "*clm_tx_agg_pkg.sv"
// Transmit aggregator stages take shared structures whole at their ports and
// each stage reads only the fields it needs.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx_agg/clm_tx_plan.sv" -match "Bits of signal are not used*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx_agg/clm_tx_plan_time.sv" -match "Bits of signal are not used*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx_agg/clm_tx_plan_tables.sv" -match "Bits of signal are not used*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx_agg/clm_tx_plan_store.sv" -match "Bits of signal are not used*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx_agg/clm_tx_build.sv" -match "Bits of signal are not used*"
// The descriptor owner FIFO level is watched only by the bound checker.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx_agg/clm_tx_agg.sv" -match "*owner_fifo_count*"
// Plan rebuild on a scoreboard merge is not built yet, so the merge port is
// accepted and ignored.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx_agg/clm_tx_agg.sv" -match "*tba_agg_merge_*"
// Receive reorder: FIFO status that only the bound checker reads, and event,
// session and step structures of which each stage reads some fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rx_reorder/clm_rx_reorder*.sv"
// Channel access and the aggregator only ask for rates taken from the
// station table, which the host must keep inside the build.
lint_off -rule UNUSEDSIGNAL -file "*clm_lmac.sv" -match "*at_ca_rsp_error*"
lint_off -rule UNUSEDSIGNAL -file "*clm_lmac.sv" -match "*at_agg_rsp_error*"
// The aggregator takes the session number only. Staging keeps each block's
// category itself, so the category of a freed block is not needed.
lint_off -rule UNUSEDSIGNAL -file "*clm_lmac.sv" -match "*tba_agg_merge*"
lint_off -rule UNUSEDSIGNAL -file "*clm_lmac.sv" -match "*agg_stg_free_ac*"
// The replay check that consumes the released PN is part of the crypto unit.
lint_off -rule UNUSEDSIGNAL -file "*clm_lmac.sv" -match "*ror_dma_release_key*"
// The first flop of the reset synchronizer is reset asynchronously and
// clocked, which is the purpose of the cell.
lint_off -rule SYNCASYNCNET -file "*clm_rst_sync.sv"
