// Level-2 detection, receive PCS and elastic buffer

`include "qph_assert.svh"

module qph_msd2
  import qph_pkg::*;
  import qph_msd2_pkg::*;
#(
    parameter int unsigned CW_PER_SB  = CW_PER_SB_FULL,
    parameter int unsigned SET_FILL   = EBUF_SET_FILL,
    parameter int unsigned START_FILL = EBUF_START_FILL
) (
    input  logic       clk_rx_i,
    input  logic       rst_rx_ni,
    input  logic       clk_client_i,
    input  logic       rst_client_ni,
    input  logic       client_stop_i,
    // Corrected level-1 bits from the BCH decoder
    input  logic       dec_valid_i,
    input  l1_bits_t   dec_bits_i,
    input  logic       dec_first_i,
    input  logic       dec_last_i,
    input  logic       dec_fail_i,
    input  logic       dec_ignore_i,
    input  fix_count_t dec_count_i,
    input  cw_tag_t    dec_tag_i,
    input  slot_t      dec_slot_i,
    input  logic       dec_cut_i,
    // Level-2 point buffer
    output logic       l2_rd_en_o,
    output slot_t      l2_rd_slot_o,
    output point_idx_t l2_rd_point_o,
    input  l2_point_t  l2_rd_data_i,
    // 65-bit phase from the header
    input  logic       phase_valid_i,
    input  phase_t     phase65_i,
    // GMII receive, client domain
    output octet_t     gmii_rxd_o,
    output logic       gmii_rx_dv_o,
    output logic       gmii_rx_er_o,
    // Status, rx domain
    output logic       phase_locked_o,
    output logic       ready_o,
    output count_t     cw_fail_count_o,
    output count_t     bits_corrected_count_o,
    output count_t     blk_err_count_o,
    output count_t     phase_mismatch_count_o,
    output fill_t      ebuf_fill_sample_o,
    // Status, client domain
    output count_t     idle_insert_count_o,
    output count_t     idle_delete_count_o,
    output count_t     ebuf_bad_frame_count_o,

    // Merged payload for the test checker
    output logic   chunk_valid_o,
    output chunk_t chunk_o
);

  localparam int unsigned ENTRY_W = $bits(ebuf_entry_t);
  localparam int unsigned ERROR_W = FILL_W + 1;

  typedef logic signed [ERROR_W-1:0] fill_error_t;

  if (SET_FILL >= EBUF_DEPTH || START_FILL >= SET_FILL) begin : g_param_check
    $error("qph_msd2: START_FILL < SET_FILL < EBUF_DEPTH is required");
  end

  logic         chunk_valid;
  chunk_t       chunk;
  logic         chunk_cut;
  logic         blk_valid;
  blk65_t       blk;
  logic         blk_err;
  logic         blk_lost;
  logic         blk_cut;
  logic         align_sb_start;
  logic         align_sb_end;
  logic         word_valid;
  client_word_t word;
  logic         word_start;
  client_word_t word_shown;
  logic         sb_start;
  logic         sb_end;

  logic         armed_q;
  logic         hunt_q;
  logic         lost_q;
  logic         adj_valid_q;
  adj_t         adj_q;
  adj_t         adj_d;
  fill_error_t  fill_error;
  fill_t        fill_sample_q;
  logic         wr_valid;
  logic         wr_ready;
  ebuf_entry_t  wr_entry;
  fill_t        wr_fill;
  logic         wr_flushed;
  logic         overflow;

  logic         rd_valid;
  logic         rd_ready;
  ebuf_entry_t  rd_entry;
  fill_t        rd_fill;
  logic         rd_flushed;

  logic         phase_locked;
  logic         locked_prev_q;
  logic         gen_q;
  logic         ready_q;
  logic         run;
  logic         run_gen;
  logic         run_rx;
  logic         run_gen_rx;

  qph_msd2_detect #(
      .CW_PER_SB(CW_PER_SB)
  ) u_detect (
      .clk_i                 (clk_rx_i),
      .rst_ni                (rst_rx_ni),
      .dec_valid_i           (dec_valid_i),
      .dec_bits_i            (dec_bits_i),
      .dec_first_i           (dec_first_i),
      .dec_last_i            (dec_last_i),
      .dec_fail_i            (dec_fail_i),
      .dec_ignore_i          (dec_ignore_i),
      .dec_count_i           (dec_count_i),
      .dec_tag_i             (dec_tag_i),
      .dec_slot_i            (dec_slot_i),
      .dec_cut_i             (dec_cut_i),
      .l2_rd_en_o            (l2_rd_en_o),
      .l2_rd_slot_o          (l2_rd_slot_o),
      .l2_rd_point_o         (l2_rd_point_o),
      .l2_rd_data_i          (l2_rd_data_i),
      .chunk_valid_o         (chunk_valid),
      .chunk_o               (chunk),
      .chunk_cut_o           (chunk_cut),
      .cw_fail_count_o       (cw_fail_count_o),
      .bits_corrected_count_o(bits_corrected_count_o)
  );

  assign chunk_valid_o = chunk_valid;
  assign chunk_o       = chunk;

  qph_msd2_align u_align (
      .clk_i                 (clk_rx_i),
      .rst_ni                (rst_rx_ni),
      .chunk_valid_i         (chunk_valid),
      .chunk_i               (chunk),
      .chunk_cut_i           (chunk_cut),
      .phase_valid_i         (phase_valid_i),
      .phase65_i             (phase65_i),
      .blk_valid_o           (blk_valid),
      .blk_o                 (blk),
      .blk_err_o             (blk_err),
      .blk_lost_o            (blk_lost),
      .blk_cut_o             (blk_cut),
      .sb_start_o            (align_sb_start),
      .sb_end_o              (align_sb_end),
      .phase_locked_o        (phase_locked),
      .phase_mismatch_count_o(phase_mismatch_count_o)
  );

  qph_msd2_dec65 u_dec65 (
      .clk_i          (clk_rx_i),
      .rst_ni         (rst_rx_ni),
      .blk_valid_i    (blk_valid),
      .blk_i          (blk),
      .blk_err_i      (blk_err),
      .blk_lost_i     (blk_lost),
      .blk_cut_i      (blk_cut),
      .sb_start_i     (align_sb_start),
      .sb_end_i       (align_sb_end),
      .word_valid_o   (word_valid),
      .word_o         (word),
      .word_start_o   (word_start),
      .sb_start_o     (sb_start),
      .sb_end_o       (sb_end),
      .blk_err_count_o(blk_err_count_o)
  );

  // Rate command from the fill at the start of the long gap, in entries,
  // with a dead band around the set point
  assign fill_error = fill_error_t'(wr_fill) - fill_error_t'(SET_FILL);

  always_comb begin
    if (fill_error >= -fill_error_t'(EBUF_DEADBAND) && fill_error <= fill_error_t'(EBUF_DEADBAND)) begin
      adj_d = '0;
    end else if (fill_error > fill_error_t'(ADJ_MAX)) begin
      adj_d = adj_t'(ADJ_MAX);
    end else if (fill_error < fill_error_t'(ADJ_MIN)) begin
      adj_d = adj_t'(ADJ_MIN);
    end else begin
      adj_d = adj_t'(fill_error);
    end
  end

  // Start writing at the first point of a data sub-block, so that the reader
  // start level falls at a fixed point of the schedule
  assign wr_valid = armed_q && word_valid;
  assign overflow = wr_valid && !wr_ready && !wr_flushed;

  always_ff @(posedge clk_rx_i or negedge rst_rx_ni) begin
    if (!rst_rx_ni) begin
      armed_q <= 1'b0;
      hunt_q <= 1'b1;
      lost_q <= 1'b0;
      adj_valid_q <= 1'b0;
      adj_q <= '0;
      fill_sample_q <= '0;
    end else if (wr_flushed) begin
      armed_q <= 1'b0;
      hunt_q <= 1'b1;
      lost_q <= 1'b0;
      adj_valid_q <= 1'b0;
    end else begin
      if (sb_start && wr_ready) begin
        armed_q <= 1'b1;
      end
      if (wr_valid && word_start) begin
        hunt_q <= 1'b0;
      end
      if (overflow) begin
        lost_q <= 1'b1;
      end else if (wr_valid) begin
        lost_q <= 1'b0;
      end
      if (armed_q && sb_end) begin
        adj_valid_q <= 1'b1;
        adj_q <= adj_d;
        fill_sample_q <= wr_fill;
      end else if (wr_valid && wr_ready) begin
        adj_valid_q <= 1'b0;
      end
    end
  end

  assign ebuf_fill_sample_o = fill_sample_q;

  // Hide the frame that the writer starts in, up to the first group with a
  // start, because the start of that frame was never written
  always_comb begin
    word_shown = word;
    if (hunt_q && !word_start) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (word.lane[lane].en) begin
          word_shown.lane[lane] = IDLE_BYTE;
        end
      end
    end
  end

  // Start a new generation of entries with every phase taken after reset or a
  // break, so that the reader refills from the first of them
  always_ff @(posedge clk_rx_i or negedge rst_rx_ni) begin
    if (!rst_rx_ni) begin
      locked_prev_q <= 1'b0;
      gen_q <= 1'b0;
    end else begin
      locked_prev_q <= phase_locked;
      if (phase_locked && !locked_prev_q) begin
        gen_q <= !gen_q;
      end
    end
  end

  always_comb begin
    wr_entry.gen = gen_q;
    wr_entry.lost = lost_q;
    wr_entry.adj_valid = adj_valid_q;
    wr_entry.adj = adj_q;
    wr_entry.word = word_shown;
  end

  qph_async_fifo #(
      .DEPTH(EBUF_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_ebuf (
      .clk_wr_i       (clk_rx_i),
      .rst_wr_ni      (rst_rx_ni),
      .wr_valid_i     (wr_valid),
      .wr_ready_o     (wr_ready),
      .wr_data_i      (wr_entry),
      .wr_fill_o      (wr_fill),
      .wr_unreleased_o(),
      .wr_flushed_o   (wr_flushed),
      .clk_rd_i       (clk_client_i),
      .rst_rd_ni      (rst_client_ni),
      .rd_valid_o     (rd_valid),
      .rd_ready_i     (rd_ready),
      .rd_data_o      (rd_entry),
      .rd_fill_o      (rd_fill),
      .rd_release_i   (1'b0),
      .rd_flushed_o   (rd_flushed)
  );

  qph_msd2_client #(
      .START_FILL(START_FILL)
  ) u_client (
      .clk_i                 (clk_client_i),
      .rst_ni                (rst_client_ni),
      .stop_i                (client_stop_i),
      .rd_valid_i            (rd_valid),
      .rd_ready_o            (rd_ready),
      .rd_data_i             (rd_entry),
      .rd_fill_i             (rd_fill),
      .rd_flushed_i          (rd_flushed),
      .gmii_rxd_o            (gmii_rxd_o),
      .gmii_rx_dv_o          (gmii_rx_dv_o),
      .gmii_rx_er_o          (gmii_rx_er_o),
      .run_o                 (run),
      .run_gen_o             (run_gen),
      .idle_insert_count_o   (idle_insert_count_o),
      .idle_delete_count_o   (idle_delete_count_o),
      .ebuf_bad_frame_count_o(ebuf_bad_frame_count_o)
  );

  // Bring the reader state to the rx domain
  qph_sync u_run_to_rx (
      .clk_i (clk_rx_i),
      .rst_ni(rst_rx_ni),
      .d_i   (run),
      .q_o   (run_rx)
  );

  qph_sync u_run_gen_to_rx (
      .clk_i (clk_rx_i),
      .rst_ni(rst_rx_ni),
      .d_i   (run_gen),
      .q_o   (run_gen_rx)
  );

  // Report the PCS ready once the phase is taken and the reader runs on the
  // entries written since. The reader sets its generation a cycle before it
  // reports running, so a skew between the two synchronizers shows a stale
  // generation only while running still reads low.
  always_ff @(posedge clk_rx_i or negedge rst_rx_ni) begin
    if (!rst_rx_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= phase_locked && locked_prev_q && run_rx && run_gen_rx == gen_q;
    end
  end

  assign phase_locked_o = phase_locked;
  assign ready_o = ready_q;

  `QPH_ASSERT(a_ready_needs_phase, clk_rx_i, rst_rx_ni, ready_q |-> $past(phase_locked))
  `QPH_ASSERT(a_no_ready_at_take, clk_rx_i, rst_rx_ni, phase_locked && !locked_prev_q |=> !ready_q)

  // The elastic buffer never overflows while both sides run
  `QPH_ASSERT_NEVER(a_ebuf_overflow, clk_rx_i, rst_rx_ni, overflow)

endmodule
