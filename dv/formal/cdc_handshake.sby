[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 64
multiclock on

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS qph_pkg.sv two_clocks.sv qph_sync.sv qph_cdc_link.sv qph_cdc_handshake.sv cdc_handshake_prove.sv --top cdc_handshake_prove
prep -top cdc_handshake_prove

[files]
../../rtl/common/qph_assert.svh
../../rtl/pkg/qph_pkg.sv
../../rtl/common/qph_sync.sv
../../rtl/common/qph_cdc_link.sv
../../rtl/common/qph_cdc_handshake.sv
two_clocks.sv
cdc_handshake_prove.sv
