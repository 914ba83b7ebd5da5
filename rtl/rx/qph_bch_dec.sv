// Level-1 BCH decoder

`include "qph_assert.svh"

module qph_bch_dec
  import qph_pkg::*;
  import qph_bch_dec_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Hard bits from the detector
    input  logic                        hb_valid_i,
    input  logic       [   L1_BITS-1:0] hb_bits_i,
    input  logic                        hb_first_i,
    input  logic                        hb_last_i,
    input  cw_tag_t                     hb_tag_i,
    input  logic       [BCH_SLOT_W-1:0] hb_slot_i,
    input  logic                        hb_cut_i,
    // Decoded bits
    output logic                        dec_valid_o,
    output logic       [   L1_BITS-1:0] dec_bits_o,
    output logic                        dec_first_o,
    output logic                        dec_last_o,
    output logic                        dec_fail_o,
    output bch_count_t                  dec_count_o,
    output cw_tag_t                     dec_tag_o,
    output logic       [BCH_SLOT_W-1:0] dec_slot_o,
    output logic                        dec_cut_o
);

  localparam int unsigned SLOT_IDX_W = $clog2(BCH_BUF_SLOTS);
  localparam int unsigned OUT_STEPS = CW_POINTS + 2;
  localparam int unsigned STEP_W = $clog2(OUT_STEPS);
  localparam int unsigned READ_STEP_LAST = 2 * (BCH_CW_WORDS - 1);
  localparam int unsigned LATENCY_W = $clog2(BCH_LATENCY_MAX + 2);

  typedef logic [SLOT_IDX_W-1:0] slot_idx_t;
  typedef logic [STEP_W-1:0] step_t;
  typedef logic [L1_BITS-1:0] nibble_t;
  typedef logic [BCH_WORD_BITS-1:0] word_t;
  typedef nibble_t [CW_POINTS-1:0] mask_bank_t;

  function automatic slot_idx_t slot_next(slot_idx_t slot);
    return (slot == slot_idx_t'(BCH_BUF_SLOTS - 1)) ? '0 : slot + 1'b1;
  endfunction

  function automatic slot_idx_t slot_prev(slot_idx_t slot);
    return (slot == '0) ? slot_idx_t'(BCH_BUF_SLOTS - 1) : slot - 1'b1;
  endfunction

  function automatic bch_addr_t slot_base(slot_idx_t slot);
    return bch_addr_t'(slot) * bch_addr_t'(BCH_CW_WORDS);
  endfunction

  // Input register
  logic      in_valid_q;
  logic      in_cut_q;
  nibble_t   in_bits_q;
  logic      in_first_q;
  logic      in_last_q;
  bch_meta_t in_meta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_cut_q   <= 1'b0;
    end else begin
      in_valid_q <= hb_valid_i;
      in_cut_q   <= hb_cut_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hb_valid_i) begin
      in_bits_q  <= hb_bits_i;
      in_first_q <= hb_first_i;
      in_last_q  <= hb_last_i;
      in_meta_q  <= '{tag: hb_tag_i, slot: hb_slot_i};
    end
  end

  // Accept points from a first point on
  // Points outside a codeword, such as the rest of one cut by a reset, are dropped. A cut
  // closes the open codeword, which then never takes a slot and is never released.
  logic       open_q;
  bch_point_t point_q;
  bch_point_t point_index;
  logic       accept;
  logic       accept_first;
  logic       accept_last;

  assign accept       = in_valid_q && (in_first_q || open_q);
  assign accept_first = accept && in_first_q;
  assign accept_last  = accept && in_last_q;
  assign point_index  = in_first_q ? '0 : point_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q  <= 1'b0;
      point_q <= '0;
    end else if (in_cut_q) begin
      open_q <= 1'b0;
    end else if (accept) begin
      open_q  <= !in_last_q;
      point_q <= point_index + 1'b1;
    end
  end

  // Syndromes, key equation and root search
  logic         syn_done;
  bch_odd_syn_t syndrome;
  logic         bm_done;
  bch_poly_t    lambda;
  bch_len_t     lambda_len;
  logic         chien_valid;
  nibble_t      chien_mask;
  logic         chien_done;
  logic         chien_fail;
  bch_count_t   chien_count;

  qph_bch_syndrome u_syndrome (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (accept),
      .first_i   (in_first_q),
      .last_i    (in_last_q),
      .bits_i    (in_bits_q),
      .done_o    (syn_done),
      .syndrome_o(syndrome)
  );

  qph_bch_bm u_bm (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (syn_done),
      .syndrome_i(syndrome),
      .done_o    (bm_done),
      .lambda_o  (lambda),
      .length_o  (lambda_len)
  );

  qph_bch_chien u_chien (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (bm_done),
      .lambda_i(lambda),
      .length_i(lambda_len),
      .valid_o (chien_valid),
      .mask_o  (chien_mask),
      .done_o  (chien_done),
      .fail_o  (chien_fail),
      .count_o (chien_count)
  );

  // Track buffer slots and tags
  // A slot advances at the last input point, so a codeword restarted by a second first
  // point overwrites its own slot instead of taking a new one.
  slot_idx_t                     write_slot_q;
  slot_idx_t                     read_slot_q;
  bch_meta_t [BCH_BUF_SLOTS-1:0] meta_q;
  logic      [     SLOT_IDX_W:0] held_q;
  logic                          out_end;

  always_ff @(posedge clk_i) begin
    if (accept_first) meta_q[write_slot_q] <= in_meta_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_slot_q <= '0;
      held_q       <= '0;
    end else begin
      if (accept_last) write_slot_q <= slot_next(write_slot_q);
      if (accept_last && !out_end) begin
        held_q <= held_q + 1'b1;
      end else if (out_end && !accept_last) begin
        held_q <= held_q - 1'b1;
      end
    end
  end

  // Mark the break behind the last codeword that came in before it
  // The mark leaves with that codeword's last point, or alone once it has left. Breaks
  // with no whole codeword between them share one mark.
  logic [BCH_BUF_SLOTS-1:0] cut_after_q;
  logic                     fresh_q;
  logic                     cut_mark;
  logic                     cut_alone;
  logic                     cut_with_last;

  assign cut_mark = in_cut_q && fresh_q;
  assign cut_alone = cut_mark && (held_q == '0 || held_q == (SLOT_IDX_W + 1)'(1) && out_end);
  assign cut_with_last = out_end && cut_after_q[read_slot_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b0;
    end else if (accept_last) begin
      fresh_q <= 1'b1;
    end else if (in_cut_q) begin
      fresh_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_after_q <= '0;
    end else begin
      for (int s = 0; s < BCH_BUF_SLOTS; s++) begin
        if (cut_mark && !cut_alone && slot_prev(write_slot_q) == slot_idx_t'(s)) begin
          cut_after_q[s] <= 1'b1;
        end else if (out_end && read_slot_q == slot_idx_t'(s)) begin
          cut_after_q[s] <= 1'b0;
        end
      end
    end
  end

  // Pack two points into a buffer word
  nibble_t   pack_q;
  logic      wr_pend_q;
  word_t     wr_data_q;
  bch_addr_t wr_addr_q;
  bch_addr_t wr_next_q;
  logic      word_ready;
  logic      rd_en;

  assign word_ready = accept && point_index[0];

  always_ff @(posedge clk_i) begin
    if (accept && !point_index[0]) pack_q <= in_bits_q;
    if (accept_first) begin
      wr_next_q <= slot_base(write_slot_q);
    end else if (word_ready) begin
      wr_next_q <= wr_next_q + 1'b1;
    end
    if (word_ready) begin
      wr_data_q <= {in_bits_q, pack_q};
      wr_addr_q <= wr_next_q;
    end
  end

  // Hold a write while the output reads
  // Reads come at most every other cycle, so a write waits one cycle at most.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_pend_q <= 1'b0;
    end else if (word_ready) begin
      wr_pend_q <= 1'b1;
    end else if (!rd_en) begin
      wr_pend_q <= 1'b0;
    end
  end

  // Sequence the output
  // Word w is read at step 2w and point k leaves at step k + 2.
  logic       out_busy_q;
  step_t      out_step_q;
  logic       out_fail_q;
  bch_count_t out_count_q;
  bch_addr_t  rd_addr_q;
  word_t      hold_q;
  word_t      rd_data;
  logic       out_point;
  bch_point_t out_index;

  assign rd_en     = out_busy_q && !out_step_q[0] && out_step_q <= step_t'(READ_STEP_LAST);
  assign out_point = out_busy_q && out_step_q >= step_t'(2);
  assign out_index = BCH_POINT_W'(out_step_q - step_t'(2));
  assign out_end   = out_busy_q && out_step_q == step_t'(OUT_STEPS - 1);

  qph_ram_1p #(
      .DEPTH(BCH_BUF_DEPTH),
      .WIDTH(BCH_WORD_BITS)
  ) u_buffer (
      .clk_i  (clk_i),
      .en_i   (rd_en || wr_pend_q),
      .we_i   (!rd_en),
      .addr_i (rd_en ? rd_addr_q : wr_addr_q),
      .wdata_i(wr_data_q),
      .rdata_o(rd_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_busy_q  <= 1'b0;
      out_step_q  <= '0;
      read_slot_q <= '0;
    end else if (chien_done) begin
      out_busy_q <= 1'b1;
      out_step_q <= '0;
    end else if (out_busy_q) begin
      out_step_q <= out_step_q + 1'b1;
      if (out_end) begin
        out_busy_q  <= 1'b0;
        read_slot_q <= slot_next(read_slot_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (chien_done) begin
      out_fail_q  <= chien_fail;
      out_count_q <= chien_count;
      rd_addr_q   <= slot_base(read_slot_q);
    end else if (rd_en) begin
      rd_addr_q <= rd_addr_q + 1'b1;
    end
    if (out_busy_q && out_step_q[0]) hold_q <= rd_data;
  end

  // Shift the error mask in and out of two banks
  mask_bank_t [1:0] mask_q;
  logic             mask_write_bank_q;
  logic             mask_read_bank_q;
  nibble_t          mask_head;

  assign mask_head = mask_q[mask_read_bank_q][0];

  for (genvar b = 0; b < 2; b++) begin : g_mask_bank
    logic shift;
    assign shift = (chien_valid && mask_write_bank_q == 1'(b))
                 || (out_point && mask_read_bank_q == 1'(b));

    always_ff @(posedge clk_i) begin
      if (shift) mask_q[b] <= {chien_mask, mask_q[b][CW_POINTS-1:1]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_write_bank_q <= 1'b0;
      mask_read_bank_q  <= 1'b0;
    end else begin
      if (chien_done) mask_write_bank_q <= !mask_write_bank_q;
      if (out_end) mask_read_bank_q <= !mask_read_bank_q;
    end
  end

  // Apply the mask unless decoding failed
  nibble_t out_bits;

  assign out_bits = (out_index[0] ? hold_q[BCH_WORD_BITS-1:L1_BITS] : hold_q[L1_BITS-1:0])
                  ^ (out_fail_q ? '0 : mask_head);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_valid_o <= 1'b0;
      dec_first_o <= 1'b0;
      dec_last_o  <= 1'b0;
      dec_fail_o  <= 1'b0;
      dec_count_o <= '0;
      dec_tag_o   <= '0;
      dec_slot_o  <= '0;
      dec_cut_o   <= 1'b0;
    end else begin
      dec_valid_o <= out_point;
      dec_cut_o   <= cut_alone || cut_with_last;
      dec_first_o <= out_point && out_index == '0;
      dec_last_o  <= out_point && out_index == BCH_POINT_W'(CW_POINTS - 1);
      if (out_point && out_index == '0) begin
        dec_fail_o  <= out_fail_q;
        dec_count_o <= out_count_q;
        dec_tag_o   <= meta_q[read_slot_q].tag;
        dec_slot_o  <= meta_q[read_slot_q].slot;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_point) dec_bits_o <= out_bits;
  end

  // Track latency and output runs
`ifndef SYNTHESIS
  logic       [LATENCY_W-1:0] latency_q;
  logic                       latency_run_q;
  bch_point_t                 out_run_q;

  // Count from the last input point on the port, one cycle ahead of accept_last
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latency_run_q <= 1'b0;
      latency_q     <= '0;
    end else if (accept_last) begin
      latency_run_q <= 1'b1;
      latency_q     <= 2;
    end else if (dec_first_o) begin
      latency_run_q <= 1'b0;
    end else if (latency_run_q && latency_q <= LATENCY_W'(BCH_LATENCY_MAX)) begin
      latency_q <= latency_q + 1'b1;
    end
  end

  // Count output points
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_run_q <= '0;
    end else if (dec_valid_o) begin
      out_run_q <= dec_last_o ? '0 : out_run_q + 1'b1;
    end
  end
`endif

  `QPH_ASSERT(a_point_rate, clk_i, rst_ni, hb_valid_i |=> !hb_valid_i)
  `QPH_ASSERT_NEVER(a_cut_alone, clk_i, rst_ni, hb_cut_i && hb_valid_i)
  `QPH_ASSERT(a_cut_place, clk_i, rst_ni, !dec_cut_o || !dec_valid_o || dec_last_o)
  `QPH_ASSERT_NEVER(a_first_while_open, clk_i, rst_ni, accept_first && open_q)
  `QPH_ASSERT(a_last_position, clk_i, rst_ni,
              !accept || in_last_q == (point_index == BCH_POINT_W'(CW_POINTS - 1)))
  `QPH_ASSERT_NEVER(a_slot_overflow, clk_i, rst_ni,
                    held_q == (SLOT_IDX_W + 1)'(BCH_BUF_SLOTS) && accept && !out_end)
  `QPH_ASSERT_NEVER(a_write_overrun, clk_i, rst_ni, word_ready && wr_pend_q && rd_en)
  `QPH_ASSERT_NEVER(a_mask_conflict, clk_i, rst_ni,
                    chien_valid && out_point && mask_write_bank_q == mask_read_bank_q)
  `QPH_ASSERT_NEVER(a_output_overlap, clk_i, rst_ni, chien_done && out_busy_q)
  `QPH_ASSERT(a_out_first, clk_i, rst_ni, !dec_valid_o || dec_first_o == (out_run_q == '0))
  `QPH_ASSERT(a_out_last, clk_i, rst_ni,
              !dec_valid_o || dec_last_o == (out_run_q == BCH_POINT_W'(CW_POINTS - 1)))
  `QPH_ASSERT(a_out_continuous, clk_i, rst_ni, out_run_q == '0 || dec_valid_o)
  `QPH_ASSERT(a_latency_bound, clk_i, rst_ni,
              !latency_run_q || latency_q <= LATENCY_W'(BCH_LATENCY_MAX))
  `QPH_ASSERT(a_first_expected, clk_i, rst_ni, !dec_first_o || latency_run_q)
  `QPH_ASSERT(a_count_bound, clk_i, rst_ni,
              !dec_first_o || (dec_fail_o ? dec_count_o == '0 : dec_count_o <= bch_count_t'(BCH_T)))
  `QPH_ASSERT_KNOWN(a_valid_known, clk_i, rst_ni, {dec_valid_o, dec_cut_o})
  `QPH_COVER(c_cut_open, clk_i, rst_ni, in_cut_q && open_q)
  `QPH_COVER(c_cut_with_last, clk_i, rst_ni, cut_with_last)
  `QPH_COVER(c_cut_alone, clk_i, rst_ni, cut_alone)
  `QPH_ASSERT_KNOWN(a_bits_known, clk_i, rst_ni, dec_valid_o ? dec_bits_o : '0)

endmodule
