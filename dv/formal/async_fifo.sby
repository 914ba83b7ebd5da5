[tasks]
data
data_cover
up
up_cover
steady
steady_cover
resets

[options]
data: mode bmc
data: depth 60
data_cover: mode cover
data_cover: depth 60
up: mode bmc
up: depth 20
up_cover: mode cover
up_cover: depth 20
steady: mode prove
steady: depth 4
steady_cover: mode cover
steady_cover: depth 20
resets: mode prove
multiclock on

[engines]
data: abc bmc3
up: abc bmc3
data_cover: smtbmc yices
up_cover: smtbmc yices
steady: smtbmc yices
steady_cover: smtbmc yices
resets: abc pdr

[script]
data: read_slang -DSYNTHESIS -G DATA=1 -G UP=0 qph_pkg.sv two_clocks.sv qph_sync.sv qph_cdc_link.sv qph_async_fifo.sv async_fifo_prove.sv --top async_fifo_prove
data_cover: read_slang -DSYNTHESIS -G DATA=1 -G UP=0 qph_pkg.sv two_clocks.sv qph_sync.sv qph_cdc_link.sv qph_async_fifo.sv async_fifo_prove.sv --top async_fifo_prove
up: read_slang -DSYNTHESIS -G DATA=1 -G UP=1 qph_pkg.sv two_clocks.sv qph_sync.sv qph_cdc_link.sv qph_async_fifo.sv async_fifo_prove.sv --top async_fifo_prove
up_cover: read_slang -DSYNTHESIS -G DATA=1 -G UP=1 qph_pkg.sv two_clocks.sv qph_sync.sv qph_cdc_link.sv qph_async_fifo.sv async_fifo_prove.sv --top async_fifo_prove
steady: read_slang -DSYNTHESIS -G DATA=1 -G UP=1 -G STEADY=1 qph_pkg.sv two_clocks.sv qph_sync.sv qph_cdc_link.sv qph_async_fifo.sv async_fifo_prove.sv --top async_fifo_prove
steady_cover: read_slang -DSYNTHESIS -G DATA=1 -G UP=1 -G STEADY=1 qph_pkg.sv two_clocks.sv qph_sync.sv qph_cdc_link.sv qph_async_fifo.sv async_fifo_prove.sv --top async_fifo_prove
resets: read_slang -DSYNTHESIS -G DATA=0 -G UP=0 qph_pkg.sv two_clocks.sv qph_sync.sv qph_cdc_link.sv qph_async_fifo.sv async_fifo_prove.sv --top async_fifo_prove
prep -top async_fifo_prove

[files]
../../rtl/common/qph_assert.svh
../../rtl/pkg/qph_pkg.sv
../../rtl/common/qph_sync.sv
../../rtl/common/qph_cdc_link.sv
../../rtl/common/qph_async_fifo.sv
two_clocks.sv
async_fifo_prove.sv
