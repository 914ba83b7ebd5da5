[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I{gold}/rtl/common {gold}/rtl/pkg/qph_pkg.sv {gold}/rtl/tx/qph_pcs_tx_pkg.sv {gold}/rtl/tx/qph_pcs_tx_adapter.sv {gate}/rtl/tx/qph_pcs_tx_adapter.sv {proofs}/pcs_tx_adapter_miter.sv --top pcs_tx_adapter_miter
prep -top pcs_tx_adapter_miter
