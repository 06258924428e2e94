[tasks]
store
release

[options]
mode bmc
store: depth 10
release: depth 15

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL rtl/pkg/clm_pkg.sv rtl/crypto/clm_crypto_pkg.sv -F rtl/lib/lib.f -F rtl/rx_reorder/rx_reorder.f clm_rx_reorder_prf.sv --top clm_rx_reorder -G SESSIONS=2 -G WINDOW=8
store: chformal -assert -remove c:*release_of_stored* c:*release_in_order* c:*release_past_hole*
release: chformal -assert -remove c:*store_over_free_slot*
prep -top clm_rx_reorder

[files]
rtl
dv/formal/clm_rx_reorder_prf.sv
