[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS qph_pkg.sv qph_pcs_tx_pkg.sv qph_pcs_tx_adapter.sv pcs_tx_adapter_prove.sv --top pcs_tx_adapter_prove
prep -top pcs_tx_adapter_prove

[files]
../../rtl/common/qph_assert.svh
../../rtl/pkg/qph_pkg.sv
../../rtl/tx/qph_pcs_tx_pkg.sv
../../rtl/tx/qph_pcs_tx_adapter.sv
pcs_tx_adapter_prove.sv
