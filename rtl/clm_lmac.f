-F pkg/pkg.f
-F lib/lib.f
-F crypto/clm_crypto.f
-F airtime/airtime.f
-F chan_access/chan_access.f
-F tx_agg/tx_agg.f
-F tx_ba/tx_ba.f
-F rx_deagg/rx_deagg.f
-F resp/resp.f
-F rx_reorder/rx_reorder.f
-F dma/dma.f
-F stage/stage.f
-F regs/regs.f
-F top/top.f
