[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS qph_pkg.sv qph_thp.sv thp_prove.sv --top thp_prove
prep -top thp_prove

[files]
../../rtl/common/qph_assert.svh
../../rtl/pkg/qph_pkg.sv
../../rtl/tx/qph_thp.sv
thp_prove.sv
