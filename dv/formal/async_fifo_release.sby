[tasks]
steady
steady_cover
start

[options]
steady: mode prove
steady: depth 4
steady_cover: mode cover
steady_cover: depth 30
start: mode prove
multiclock on

[engines]
steady: smtbmc yices
steady_cover: smtbmc yices
start: abc pdr

[script]
steady: read_slang -DSYNTHESIS -G UP=1 -G STEADY=1 qph_pkg.sv two_clocks.sv qph_sync.sv qph_cdc_link.sv qph_async_fifo.sv async_fifo_release_prove.sv --top async_fifo_release_prove
steady_cover: read_slang -DSYNTHESIS -G UP=1 -G STEADY=1 qph_pkg.sv two_clocks.sv qph_sync.sv qph_cdc_link.sv qph_async_fifo.sv async_fifo_release_prove.sv --top async_fifo_release_prove
start: read_slang -DSYNTHESIS -G START=1 qph_pkg.sv two_clocks.sv qph_sync.sv qph_cdc_link.sv qph_async_fifo.sv async_fifo_release_prove.sv --top async_fifo_release_prove
prep -top async_fifo_release_prove

[files]
../../rtl/common/qph_assert.svh
../../rtl/pkg/qph_pkg.sv
../../rtl/common/qph_sync.sv
../../rtl/common/qph_cdc_link.sv
../../rtl/common/qph_async_fifo.sv
two_clocks.sv
async_fifo_release_prove.sv
