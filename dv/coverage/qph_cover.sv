// Cover points of the test plan

// Startup states, fallback steps and relink causes
module qph_cover_link (
    input logic clk_i,
    input logic rst_ni,
    input logic auto_start_i,
    input logic link_up_i,
    input logic s1_only_i,
    input logic train_i,
    input logic offer_i,
    input logic data_i,
    input logic fallback_train_i,
    input logic fallback_offer_i,
    input logic relink_i,
    input logic cause_timing_i,
    input logic cause_s1_i,
    input logic cause_header_i,
    input logic cause_partner_i,
    input logic cause_timeout_i,
    input logic cause_failed_i,
    input logic partner_reset_i
);

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // Reach every state of the startup machine on its own
      cov_state_s1_only: cover (auto_start_i && s1_only_i);
      cov_state_train: cover (auto_start_i && train_i);
      cov_state_offer: cover (auto_start_i && offer_i);
      cov_state_data: cover (auto_start_i && data_i && link_up_i);
      cov_fallback_train: cover (data_i && fallback_train_i);
      cov_fallback_offer: cover (data_i && fallback_offer_i);

      // Relink on each cause
      cov_relink_timing: cover (relink_i && cause_timing_i);
      cov_relink_s1: cover (relink_i && cause_s1_i);
      cov_relink_header: cover (relink_i && cause_header_i);
      cov_relink_partner: cover (relink_i && cause_partner_i);
      cov_relink_timeout: cover (relink_i && cause_timeout_i);
      cov_relink_fail_blocks: cover (relink_i && cause_failed_i);

      // See the partner reset in Data
      cov_partner_reset_in_data: cover (partner_reset_i && data_i);
    end
  end

endmodule

// BCH decoder at and past its correction limit
module qph_cover_bch (
    input logic clk_i,
    input logic rst_ni,
    input logic done_i,
    input logic fail_i,
    input logic count_at_t_i,
    input logic length_past_t_i
);

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // Correct exactly t errors
      cov_bch_28_corrected: cover (done_i && !fail_i && count_at_t_i);

      // Fail on a locator of degree above t
      cov_bch_fail_degree: cover (done_i && fail_i && length_past_t_i);

      // Fail on a locator of degree t or less whose roots are not all found,
      // as for 29 errors or errors in shortened positions
      cov_bch_fail_roots: cover (done_i && fail_i && !length_past_t_i);
    end
  end

endmodule

// Decoded 64B/65B blocks
module qph_cover_blocks (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       valid_i,
    input logic       data_i,
    input logic       idle_i,
    input logic       start_i,
    input logic       term_i,
    input logic       error_i,
    input logic       lost_i,
    input logic       bad_i,
    input logic [2:0] lane_i
);

  logic start, term;

  assign start = valid_i && start_i;
  assign term  = valid_i && term_i;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // Cover data, idle, error and lost blocks
      cov_block_data: cover (valid_i && data_i);
      cov_block_idle: cover (valid_i && idle_i);
      cov_block_error: cover (valid_i && error_i);
      cov_block_lost: cover (valid_i && lost_i);
      cov_block_bad_term: cover (term && bad_i);

      // Cover start and terminate blocks in every lane. The points are written
      // out because those of a loop share one counter.
      cov_block_start_0: cover (start && lane_i == 3'd0);
      cov_block_start_1: cover (start && lane_i == 3'd1);
      cov_block_start_2: cover (start && lane_i == 3'd2);
      cov_block_start_3: cover (start && lane_i == 3'd3);
      cov_block_start_4: cover (start && lane_i == 3'd4);
      cov_block_start_5: cover (start && lane_i == 3'd5);
      cov_block_start_6: cover (start && lane_i == 3'd6);
      cov_block_start_7: cover (start && lane_i == 3'd7);
      cov_block_term_0: cover (term && lane_i == 3'd0);
      cov_block_term_1: cover (term && lane_i == 3'd1);
      cov_block_term_2: cover (term && lane_i == 3'd2);
      cov_block_term_3: cover (term && lane_i == 3'd3);
      cov_block_term_4: cover (term && lane_i == 3'd4);
      cov_block_term_5: cover (term && lane_i == 3'd5);
      cov_block_term_6: cover (term && lane_i == 3'd6);
      cov_block_term_7: cover (term && lane_i == 3'd7);
    end
  end

endmodule

// Client FIFO and elastic buffer at their limits with a transfer offered. The
// writer of the client FIFO offers a word at every word end and loses it when
// the FIFO is full, and its reader wants a word at each step of a running
// stream that finds none held, so those stand for the offered transfers.
// A cover point has one counter over every instance of its module, so each
// buffer has its own module.
module qph_cover_client_fifo (
    input logic clk_wr_i,
    input logic rst_wr_ni,
    input logic wr_valid_i,
    input logic full_i,
    input logic clk_rd_i,
    input logic rst_rd_ni,
    input logic rd_ready_i,
    input logic empty_i
);

  always @(posedge clk_wr_i) begin
    if (rst_wr_ni) begin
      cov_client_fifo_full: cover (wr_valid_i && full_i);
    end
  end

  always @(posedge clk_rd_i) begin
    if (rst_rd_ni) begin
      cov_client_fifo_empty: cover (rd_ready_i && empty_i);
    end
  end

endmodule

module qph_cover_ebuf (
    input logic clk_wr_i,
    input logic rst_wr_ni,
    input logic wr_valid_i,
    input logic full_i,
    input logic clk_rd_i,
    input logic rst_rd_ni,
    input logic rd_ready_i,
    input logic empty_i
);

  always @(posedge clk_wr_i) begin
    if (rst_wr_ni) begin
      cov_ebuf_full: cover (wr_valid_i && full_i);
    end
  end

  always @(posedge clk_rd_i) begin
    if (rst_rd_ni) begin
      cov_ebuf_empty: cover (rd_ready_i && empty_i);
    end
  end

endmodule

// Frames open across each kind of small sub-block
module qph_cover_straddle (
    input logic clk_i,
    input logic rst_ni,
    input logic chunk_sb_start_i,
    input logic chunk_blk_start_i,
    input logic blk_valid_i,
    input logic sb_start_i,
    input logic in_frame_i
);

  logic [4:0] sb_index_q;
  logic       straddle;

  // Count the data sub-blocks of the block. The decoder sees the first block
  // of a sub-block a few cycles after its first chunk, long before the next.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sb_index_q <= '0;
    end else if (chunk_sb_start_i) begin
      sb_index_q <= chunk_blk_start_i ? '0 : sb_index_q + 1'b1;
    end
  end

  assign straddle = blk_valid_i && sb_start_i && in_frame_i;

  // Small sub-block 0 is S1, odd ones are headers, even ones pilots
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cov_straddle_s1: cover (straddle && sb_index_q == '0);
      cov_straddle_phs: cover (straddle && sb_index_q[0]);
      cov_straddle_s2: cover (straddle && sb_index_q != '0 && !sb_index_q[0]);
    end
  end

endmodule

// Resets, THP change and traffic at one end
module qph_cover_core (
    input logic clk_tx_i,
    input logic clk_client_i,
    input logic rst_tx_n_i,
    input logic rst_rx_n_i,
    input logic rst_client_n_i,
    input logic rst_mgmt_n_i,
    input logic gmii_tx_en_i,
    input logic link_up_i,
    input logic taps_change_i
);

  logic [3:0] resets_n;
  logic [3:0] resets_n_q = '1;
  logic [3:0] released;

  assign resets_n = {rst_mgmt_n_i, rst_client_n_i, rst_rx_n_i, rst_tx_n_i};
  assign released = resets_n & ~resets_n_q;

  // Keep the resets of the last client edge
  always @(posedge clk_client_i) begin
    resets_n_q <= resets_n;
  end

  always @(posedge clk_client_i) begin
    // Hold one domain in reset alone while the client sends
    cov_reset_tx_alone: cover (resets_n == 4'b1110 && gmii_tx_en_i);
    cov_reset_rx_alone: cover (resets_n == 4'b1101 && gmii_tx_en_i);
    cov_reset_client_alone: cover (resets_n == 4'b1011 && gmii_tx_en_i);
    cov_reset_mgmt_alone: cover (resets_n == 4'b0111 && gmii_tx_en_i);
    cov_reset_all: cover (resets_n == 4'b0000 && gmii_tx_en_i);

    // Offer a frame byte on the first client edge after the release
    cov_reset_tx_first: cover (released[0] && resets_n == 4'b1111 && gmii_tx_en_i);
    cov_reset_rx_first: cover (released[1] && resets_n == 4'b1111 && gmii_tx_en_i);
    cov_reset_client_first: cover (released[2] && resets_n == 4'b1111 && gmii_tx_en_i);
    cov_reset_mgmt_first: cover (released[3] && resets_n == 4'b1111 && gmii_tx_en_i);
  end

  // Switch to other THP taps with the link up and a frame on the client port
  always @(posedge clk_tx_i) begin
    if (rst_tx_n_i) begin
      cov_thp_change_in_traffic: cover (taps_change_i && link_up_i && gmii_tx_en_i);
    end
  end

endmodule

// Stream adapters of variant B under backpressure
module qph_cover_axis_tx (
    input logic clk_i,
    input logic rst_ni,
    input logic tvalid_i,
    input logic tready_i,
    input logic line_ready_i,
    input logic packet_dry_i
);

  logic taken_q;
  logic gap_q;

  // Follow a beat taken, then a cycle without a beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= 1'b0;
      gap_q   <= 1'b0;
    end else begin
      taken_q <= tvalid_i && tready_i;
      gap_q   <= taken_q && !tvalid_i;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      cov_axis_tx_stall: cover (tvalid_i && !tready_i && line_ready_i);
      cov_axis_tx_line_stop: cover (tvalid_i && !line_ready_i);
      cov_axis_tx_source_gap: cover (gap_q && tvalid_i);
      cov_axis_tx_dry: cover (packet_dry_i);
    end
  end

endmodule

module qph_cover_axis_rx (
    input logic clk_i,
    input logic rst_ni,
    input logic tvalid_i,
    input logic tready_i,
    input logic tlast_i,
    input logic packet_cut_i,
    input logic packet_drop_i
);

  localparam int unsigned LONG_STALL = 64;

  logic       stall;
  logic [6:0] stall_run_q;

  assign stall = tvalid_i && !tready_i;

  // Count the cycles of the current stall, up to the long one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_run_q <= '0;
    end else if (!stall) begin
      stall_run_q <= '0;
    end else if (stall_run_q != 7'(LONG_STALL)) begin
      stall_run_q <= stall_run_q + 1'b1;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      cov_axis_rx_stall: cover (stall_run_q != '0 && tvalid_i && tready_i);
      cov_axis_rx_stall_last: cover (stall && tlast_i);
      cov_axis_rx_long_stall: cover (stall && stall_run_q >= 7'(LONG_STALL - 1));
      cov_axis_rx_cut: cover (packet_cut_i);
      cov_axis_rx_drop: cover (packet_drop_i);
    end
  end

endmodule

// Clock step of the testbench while both ends send
module qph_cover_clock_step (
    input logic clk_i,
    input real  period_i,
    input logic traffic_i
);

  real  period_q = 0.0;
  logic step_q = 1'b0;

  // Mark a change of the period after the first setting
  always @(posedge clk_i) begin
    step_q   <= period_q != 0.0 && period_i != period_q;
    period_q <= period_i;
  end

  always @(posedge clk_i) begin
    cov_clock_step_in_traffic: cover (step_q && traffic_i);
  end

endmodule

// Attach the cover points to the design and to the top-level testbench
bind qph_link_fsm qph_cover_link u_cover_link (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .auto_start_i    (auto_start_i),
    .link_up_i       (link_up_i),
    .s1_only_i       (state_q == LS_S1_ONLY),
    .train_i         (state_q == LS_TRAIN),
    .offer_i         (state_q == LS_OFFER),
    .data_i          (state_q == LS_DATA),
    .fallback_train_i(fallback_q == FB_TRAIN),
    .fallback_offer_i(fallback_q == FB_OFFER),
    .relink_i        (relink),
    .cause_timing_i  (cause == RELINK_TIMING),
    .cause_s1_i      (cause == RELINK_S1),
    .cause_header_i  (cause == RELINK_HEADER),
    .cause_partner_i (cause == RELINK_PARTNER),
    .cause_timeout_i (cause == RELINK_TIMEOUT),
    .cause_failed_i  (cause == RELINK_FAILED),
    .partner_reset_i (partner_reset_i)
);

bind qph_bch_chien qph_cover_bch u_cover_bch (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .done_i         (done_q),
    .fail_i         (fail_o),
    .count_at_t_i   (roots_q == BCH_T),
    .length_past_t_i(len_q > BCH_T)
);

bind qph_msd2_dec65 qph_cover_blocks u_cover_blocks (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(blk_valid_i),
    .data_i (class_d == BC_DATA),
    .idle_i (class_d == BC_IDLE),
    .start_i(class_d == BC_START),
    .term_i (class_d == BC_TERM),
    .error_i(class_d == BC_ERROR),
    .lost_i (class_d == BC_LOST),
    .bad_i  (type_byte.bad),
    .lane_i (type_byte.lane)
);

bind qph_pcs_tx qph_cover_client_fifo u_cover_client_fifo (
    .clk_wr_i  (clk_client_i),
    .rst_wr_ni (rst_client_ni),
    .wr_valid_i(u_writer.word_end),
    .full_i    (u_fifo.full),
    .clk_rd_i  (clk_tx_i),
    .rst_rd_ni (rst_tx_ni),
    .rd_ready_i(u_adapter.step && !u_adapter.hold_valid_q && u_adapter.mode_now == RD_RUN),
    .empty_i   (u_fifo.empty)
);

bind qph_msd2 qph_cover_ebuf u_cover_ebuf (
    .clk_wr_i  (clk_rx_i),
    .rst_wr_ni (rst_rx_ni),
    .wr_valid_i(u_ebuf.wr_valid_i),
    .full_i    (u_ebuf.full),
    .clk_rd_i  (clk_client_i),
    .rst_rd_ni (rst_client_ni),
    .rd_ready_i(u_ebuf.rd_ready_i),
    .empty_i   (u_ebuf.empty)
);

bind qph_msd2 qph_cover_straddle u_cover_straddle (
    .clk_i        (clk_rx_i),
    .rst_ni       (rst_rx_ni),
    .chunk_sb_start_i (chunk_valid && chunk.sb_start),
    .chunk_blk_start_i(chunk.blk_start),
    .blk_valid_i      (blk_valid),
    .sb_start_i       (align_sb_start),
    .in_frame_i       (u_dec65.in_frame_q)
);

bind qph_core qph_cover_core u_cover_core (
    .clk_tx_i      (clk_tx_i),
    .clk_client_i  (clk_client_i),
    .rst_tx_n_i    (rst_tx_n_i),
    .rst_rx_n_i    (rst_rx_n_i),
    .rst_client_n_i(rst_client_n_i),
    .rst_mgmt_n_i  (rst_mgmt_n_i),
    .gmii_tx_en_i  (gmii_tx_en_i),
    .link_up_i     (link_up),
    .taps_change_i (u_thp.load_taps && u_thp.taps_next_i != u_thp.taps_active_o)
);

bind qph_axis_tx_adapter qph_cover_axis_tx u_cover_axis_tx (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .tvalid_i    (s_axis_tvalid_i),
    .tready_i    (s_axis_tready_o),
    .line_ready_i(line_ready_i),
    .packet_dry_i(packet_dry_o)
);

bind qph_axis_rx_adapter qph_cover_axis_rx u_cover_axis_rx (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .tvalid_i     (m_axis_tvalid_o),
    .tready_i     (m_axis_tready_i),
    .tlast_i      (m_axis_tlast_o),
    .packet_cut_i (packet_cut_o),
    .packet_drop_i(packet_drop_o)
);

bind tb_top qph_cover_clock_step u_cover_clock_step (
    .clk_i    (clk_client[1]),
    .period_i (tx_half[1]),
    .traffic_i(tx_en[0] && tx_en[1])
);
