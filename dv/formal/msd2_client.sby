[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS qph_pkg.sv qph_msd2_pkg.sv qph_msd2_client.sv msd2_client_prove.sv --top msd2_client_prove
prep -top msd2_client_prove

[files]
../../rtl/common/qph_assert.svh
../../rtl/pkg/qph_pkg.sv
../../rtl/rx/qph_msd2_pkg.sv
../../rtl/rx/qph_msd2_client.sv
msd2_client_prove.sv
