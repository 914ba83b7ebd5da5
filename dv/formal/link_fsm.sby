[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS qph_pkg.sv qph_link_fsm.sv link_fsm_prove.sv --top link_fsm_prove
prep -top link_fsm_prove

[files]
../../rtl/common/qph_assert.svh
../../rtl/pkg/qph_pkg.sv
../../rtl/rx/qph_link_fsm.sv
link_fsm_prove.sv
