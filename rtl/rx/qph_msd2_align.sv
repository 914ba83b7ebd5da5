// Payload descrambler and 65-bit aligner

`include "qph_assert.svh"

module qph_msd2_align
  import qph_pkg::*;
  import qph_msd2_pkg::*;
(
    input  logic   clk_i,
    input  logic   rst_ni,
    // Merged bits
    input  logic   chunk_valid_i,
    input  chunk_t chunk_i,
    input  logic   chunk_cut_i,
    // Phase from the header
    input  logic   phase_valid_i,
    input  phase_t phase65_i,
    // Aligned blocks
    output logic   blk_valid_o,
    output blk65_t blk_o,
    output logic   blk_err_o,
    output logic   blk_lost_o,
    output logic   blk_cut_o,
    // Schedule marks, once the phase is known
    output logic   sb_start_o,
    output logic   sb_end_o,
    // Status
    output logic   phase_locked_o,
    output count_t phase_mismatch_count_o
);

  localparam int unsigned ACC_W = BLK_BITS + CHUNK_BITS - 1;
  localparam int unsigned COUNT_W = $clog2(ACC_W + 1);
  localparam int unsigned OFFSET_W = $clog2(CHUNK_BITS);
  localparam int unsigned SHORT_BITS = L2_BITS;
  localparam chunk_bits_t SHORT_MASK = CHUNK_BITS'((1 << SHORT_BITS) - 1);

  typedef logic [BSCR_LFSR_LEN-1:0] scr_state_t;
  typedef logic [COUNT_W-1:0] count_bits_t;
  typedef logic [ACC_W-1:0] acc_t;
  typedef logic [OFFSET_W-1:0] offset_t;

  // Descrambler stage
  scr_state_t  scr_q;
  scr_state_t  scr_base;
  scr_state_t  scr_next;
  chunk_bits_t scr_mask;
  chunk_t      dsc_d;
  logic        dsc_valid_q;
  logic        dsc_cut_q;
  chunk_t      dsc_q;

  // Aligner stage
  logic        locked_q;
  logic        pending_q;
  phase_t      pending_phase_q;
  logic        take;
  logic        mismatch;
  acc_t        acc_q;
  count_bits_t blk_bits_q;
  count_bits_t blk_bits_base;
  count_bits_t blk_bits_sum;
  logic        full;
  logic        err_acc_q;
  logic        err_now;
  logic        lost_acc_q;
  logic        lost_now;
  logic        emit_lost_q;
  logic        skip_q;
  logic        emit_q;
  logic        emit_err_q;
  offset_t     offset_q;
  logic        mark_start_q;
  logic        mark_end_q;
  logic        cut_q;
  count_t      mismatch_count_q;

  // Output stage
  logic        blk_valid_q;
  blk65_t      blk_q;
  logic        blk_err_q;
  logic        blk_lost_q;
  logic        sb_start_q;
  logic        sb_end_q;
  logic        cut_out_q;
  logic        blk_cut_q;

  // Register form of the generator: the seed's most significant bit in r[0]
  function automatic scr_state_t scr_seed();
    scr_state_t state;
    for (int i = 0; i < BSCR_LFSR_LEN; i++) begin
      state[i] = BSCR_LFSR_SEED[BSCR_LFSR_LEN-1-i];
    end
    return state;
  endfunction

  // Next CHUNK_BITS generator outputs, first in bit 0
  function automatic chunk_bits_t scr_bits(input scr_state_t state);
    chunk_bits_t bits;
    scr_state_t  r;
    r = state;
    for (int i = 0; i < CHUNK_BITS; i++) begin
      bits[i] = r[0];
      r = {r[BSCR_LFSR_LEN-2:0], r[BSCR_LFSR_TAP-1] ^ r[BSCR_LFSR_LEN-1]};
    end
    return bits;
  endfunction

  // Generator state after a number of steps
  function automatic scr_state_t scr_advance(input scr_state_t state, input int unsigned steps);
    scr_state_t r;
    r = state;
    for (int i = 0; i < steps; i++) begin
      r = {r[BSCR_LFSR_LEN-2:0], r[BSCR_LFSR_TAP-1] ^ r[BSCR_LFSR_LEN-1]};
    end
    return r;
  endfunction

  // Restart the descrambler at the first payload bit of a block
  assign scr_base = chunk_i.blk_start ? scr_seed() : scr_q;

  // Step the generator by three or seven bits and descramble
  always_comb begin
    if (chunk_i.long_chunk) begin
      scr_next = scr_advance(scr_base, CHUNK_BITS);
      scr_mask = '1;
    end else begin
      scr_next = scr_advance(scr_base, SHORT_BITS);
      scr_mask = SHORT_MASK;
    end
    dsc_d = chunk_i;
    dsc_d.bits = chunk_i.bits ^ (scr_bits(scr_base) & scr_mask);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scr_q <= scr_seed();
      dsc_valid_q <= 1'b0;
      dsc_cut_q <= 1'b0;
      dsc_q <= '0;
    end else begin
      dsc_valid_q <= chunk_valid_i;
      dsc_cut_q   <= chunk_cut_i;
      if (chunk_valid_i) begin
        scr_q <= scr_next;
        dsc_q <= dsc_d;
      end
    end
  end

  // Take the header phase at the first payload bit of a block
  assign take = dsc_valid_q && dsc_q.blk_start && pending_q;
  assign mismatch = take && locked_q && blk_bits_q != count_bits_t'(pending_phase_q);
  assign blk_bits_base = take ? count_bits_t'(pending_phase_q) : blk_bits_q;
  assign blk_bits_sum = blk_bits_base + (dsc_q.long_chunk ? count_bits_t'(CHUNK_BITS) :
      count_bits_t'(SHORT_BITS));
  assign full = (locked_q || take) && blk_bits_sum >= count_bits_t'(BLK_BITS);

  // A block cut by a new phase is an error block, and so is any block that
  // takes bits from a failed codeword
  assign err_now = (mismatch || err_acc_q) || dsc_q.fail;

  // A block that takes bits of a failed codeword or bits released while the
  // link was down is lost to the client
  assign lost_now = (lost_acc_q || dsc_q.down) || dsc_q.fail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      pending_phase_q <= '0;
    end else if (phase_valid_i) begin
      pending_q <= 1'b1;
      pending_phase_q <= phase65_i;
    end else if (take || dsc_cut_q) begin
      pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q <= 1'b0;
      acc_q <= '0;
      blk_bits_q <= '0;
      err_acc_q <= 1'b0;
      lost_acc_q <= 1'b0;
      skip_q <= 1'b0;
      emit_q <= 1'b0;
      emit_err_q <= 1'b0;
      emit_lost_q <= 1'b0;
      offset_q <= '0;
      mark_start_q <= 1'b0;
      mark_end_q <= 1'b0;
      cut_q <= 1'b0;
      mismatch_count_q <= '0;
    end else begin
      cut_q <= dsc_cut_q;
      emit_q <= 1'b0;
      mark_start_q <= 1'b0;
      mark_end_q <= 1'b0;
      if (dsc_valid_q) begin
        acc_q <= dsc_q.long_chunk ? {dsc_q.bits, acc_q[ACC_W-1:CHUNK_BITS]} :
            {dsc_q.bits[SHORT_BITS-1:0], acc_q[ACC_W-1:SHORT_BITS]};
        mark_start_q <= (locked_q || take) && dsc_q.sb_start;
        mark_end_q <= locked_q && dsc_q.sb_end;
        if (take) begin
          locked_q <= 1'b1;
        end
        if (take && !locked_q) begin
          skip_q <= 1'b1;
        end
        if (mismatch) begin
          mismatch_count_q <= mismatch_count_q + count_t'(1);
        end
        if (full) begin
          emit_q <= 1'b1;
          emit_err_q <= err_now;
          emit_lost_q <= lost_now;
          offset_q <= OFFSET_W'(count_bits_t'(ACC_W) - blk_bits_sum);
          blk_bits_q <= blk_bits_sum - count_bits_t'(BLK_BITS);
          err_acc_q <= blk_bits_sum != count_bits_t'(BLK_BITS) && dsc_q.fail;
          lost_acc_q <= blk_bits_sum != count_bits_t'(BLK_BITS) && (dsc_q.down || dsc_q.fail);
        end else if (locked_q || take) begin
          blk_bits_q <= blk_bits_sum;
          err_acc_q  <= err_now;
          lost_acc_q <= lost_now;
        end
      end
      if (emit_q) begin
        skip_q <= 1'b0;
      end

      // Drop the partial block at a break and wait for the next header phase
      if (dsc_cut_q) begin
        locked_q   <= 1'b0;
        blk_bits_q <= '0;
        err_acc_q  <= 1'b0;
        lost_acc_q <= 1'b0;
      end
    end
  end

  assign phase_locked_o = locked_q;
  assign phase_mismatch_count_o = mismatch_count_q;

  // Extract the block, oldest bit first, and drop the first partial block
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_valid_q <= 1'b0;
      blk_q <= '0;
      blk_err_q <= 1'b0;
      blk_lost_q <= 1'b0;
      sb_start_q <= 1'b0;
      sb_end_q <= 1'b0;
      cut_out_q <= 1'b0;
      blk_cut_q <= 1'b0;
    end else begin
      blk_valid_q <= emit_q && !skip_q;
      cut_out_q <= cut_q;
      blk_cut_q <= cut_out_q;
      sb_start_q <= mark_start_q;
      sb_end_q <= mark_end_q;
      if (emit_q) begin
        blk_q <= blk65_t'(BLK_BITS'(acc_q >> offset_q));
        blk_err_q <= emit_err_q;
        blk_lost_q <= emit_lost_q;
      end
    end
  end

  assign blk_valid_o = blk_valid_q;
  assign blk_o = blk_q;
  assign blk_err_o = blk_err_q;
  assign blk_lost_o = blk_lost_q;
  assign blk_cut_o = blk_cut_q;
  assign sb_start_o = sb_start_q;
  assign sb_end_o = sb_end_q;

  `QPH_ASSERT(a_phase_range, clk_i, rst_ni, phase_valid_i |-> phase65_i < phase_t'(BLK_BITS))
  `QPH_ASSERT_NEVER(a_blk_bits_range, clk_i, rst_ni, blk_bits_q >= count_bits_t'(BLK_BITS))
  `QPH_ASSERT_NEVER(a_emit_back_to_back, clk_i, rst_ni, emit_q && full && dsc_valid_q)
  `QPH_ASSERT_NEVER(a_cut_with_block, clk_i, rst_ni, blk_cut_o && blk_valid_o)

endmodule
