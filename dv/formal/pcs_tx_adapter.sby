[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS qph_pkg.sv qph_pcs_tx_pkg.sv qph_pcs_tx_adapter.sv pcs_tx_adapter_prove.sv --top pcs_tx_adapter_prove
hierarchy -top pcs_tx_adapter_prove
# Free the gap and budget counters, so the proof covers every choice of
# byte operation and pdr closes in about a minute
prove: cutpoint qph_pcs_tx_adapter/w:idle_run_q qph_pcs_tx_adapter/w:start_age_q qph_pcs_tx_adapter/w:deleted_q qph_pcs_tx_adapter/w:insert_budget_q qph_pcs_tx_adapter/w:delete_budget_q
prep -top pcs_tx_adapter_prove

[files]
../../rtl/common/qph_assert.svh
../../rtl/pkg/qph_pkg.sv
../../rtl/tx/qph_pcs_tx_pkg.sv
../../rtl/tx/qph_pcs_tx_adapter.sv
pcs_tx_adapter_prove.sv
