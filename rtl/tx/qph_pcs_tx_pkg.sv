// PCS transmit definitions

package qph_pcs_tx_pkg;

  import qph_pkg::*;

  // Client FIFO
  localparam int unsigned FIFO_DEPTH = 32;
  localparam int unsigned FILL_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned LANES = 8;

  typedef logic [FILL_W-1:0] fill_t;

  // Frame marks of the writer. The words not yet released are those in the
  // FIFO, the one the reader holds and one more while the release crosses, so
  // the marks cover twice the depth.
  localparam int unsigned MARKS = 2 * FIFO_DEPTH;
  localparam int unsigned INDEX_W = $clog2(MARKS);

  // Frames dropped in one client cycle, one per unreleased word and a few more
  localparam int unsigned DROP_W = $clog2(FIFO_DEPTH + 6);

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [DROP_W-1:0] drop_count_t;

  // Rate adaptation in FIFO entries of eight bytes, as the reader sees them at
  // the first point of a data sub-block
  localparam fill_t SET_POINT = fill_t'(22);
  localparam fill_t DEADBAND = fill_t'(1);
  localparam fill_t PRIME_LEVEL = fill_t'(16);
  localparam int unsigned MAX_ADJUST = 64;
  localparam int unsigned BUDGET_W = $clog2(MAX_ADJUST + 1);

  typedef logic [BUDGET_W-1:0] budget_t;

  // Client-side frame state
  typedef enum logic [1:0] {
    WR_GAP  = 2'd0,
    WR_PASS = 2'd1,
    WR_DROP = 2'd2
  } writer_state_e;

  // Reader mode
  typedef enum logic [1:0] {
    RD_PRIME   = 2'd0,
    RD_RUN     = 2'd1,
    RD_DISCARD = 2'd2
  } reader_mode_e;

  // Byte codes inside the PCS. A byte with en clear and er set marks the end of
  // a cut frame and reads as idle in a gap.
  localparam gmii_byte_t IDLE_BYTE = '{data: 8'h00, en: 1'b0, er: 1'b0};
  localparam gmii_byte_t ABORT_BYTE = '{data: 8'h00, en: 1'b0, er: 1'b1};

endpackage
