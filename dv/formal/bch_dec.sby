[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS qph_pkg.sv qph_bch_dec_pkg.sv qph_ram_1p.sv fakeram7_128x64.sv fakeram7_256x32.sv qph_bch_syndrome.sv qph_bch_bm.sv qph_bch_chien.sv qph_bch_dec.sv bch_dec_prove.sv --top bch_dec_prove
hierarchy -top bch_dec_prove
cutpoint qph_bch_dec/w:syndrome qph_bch_dec/w:lambda qph_bch_dec/w:lambda_len qph_bch_dec/w:chien_mask qph_bch_dec/w:chien_fail qph_bch_dec/w:chien_count qph_bch_dec/w:rd_data
prep -top bch_dec_prove

[files]
../../rtl/common/qph_assert.svh
../../rtl/pkg/qph_pkg.sv
../../rtl/rx/qph_bch_dec_pkg.sv
../../rtl/common/qph_ram_1p.sv
../../rtl/macro/fakeram7_128x64.sv
../../rtl/macro/fakeram7_256x32.sv
../../rtl/rx/qph_bch_syndrome.sv
../../rtl/rx/qph_bch_bm.sv
../../rtl/rx/qph_bch_chien.sv
../../rtl/rx/qph_bch_dec.sv
bch_dec_prove.sv
