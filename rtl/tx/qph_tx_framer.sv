// Transmit block framer

`include "qph_assert.svh"

module qph_tx_framer #(
    parameter int unsigned CW_PER_SB = qph_pkg::CW_PER_SB_FULL
) (
    input logic clk_i,
    input logic rst_ni,

    // Block content
    input qph_pkg::link_state_e   state_i,
    input qph_pkg::test_mode_e    test_mode_i,
    input qph_pkg::amp_t          pilot_amp_i,
    input qph_pkg::amp_t          hdr_amp_i,
    input logic                   offer_valid_i,
    input qph_pkg::thp_set_num_t  offer_set_i,
    input qph_pkg::thp_set_t      offer_taps_i,
    input qph_pkg::link_quality_t link_quality_i,
    input logic                   fallback_req_i,
    input logic                   rx_up_i,

    // THP set switch
    input logic                  thp_commit_i,
    input qph_pkg::thp_set_num_t thp_commit_set_i,
    input qph_pkg::countdown_t   countdown_len_i,
    input qph_pkg::thp_set_num_t restart_set_i,

    // Data-symbol requests and the THP return
    output logic               req_valid_o,
    output qph_pkg::tx_req_t   req_o,
    input  logic               thp_valid_i,
    input  qph_pkg::dac_word_t thp_dac_i,

    // Line
    output qph_pkg::dac_word_t dac_o,

    // Status
    output logic                  blk_start_o,
    output qph_pkg::blk_count_t   blk_count_o,
    output qph_pkg::thp_set_num_t tx_set_o,
    output logic                  switch_pending_o,
    output qph_pkg::countdown_t   countdown_o,
    output logic                  commit_refused_o,
    input  logic                  commit_refused_clr_i
);

  import qph_pkg::*;

  localparam int unsigned SYM_W = $clog2(SMALL_LEN);
  localparam int unsigned CW_SYM_W = CW_SYM_INDEX_W;
  localparam int unsigned SB_W = SB_INDEX_W;
  localparam int unsigned CW_W = CW_INDEX_W;
  localparam int unsigned REQ_START = SMALL_LEN - TX_DATA_LEAD;
  localparam int unsigned PHASE_STEP = phase65_step(CW_PER_SB);
  localparam int unsigned FIELD_BITS = HDR_FIELD_BITS;

  if (CW_PER_SB < 1 || CW_PER_SB > (1 << CW_W)) begin : g_cw_check
    $error("CW_PER_SB must be 1 to 8");
  end
  if (TX_DATA_LEAD < 1 || TX_DATA_LEAD >= SMALL_LEN) begin : g_lead_check
    $error("TX_DATA_LEAD must fit inside a small sub-block");
  end

  // Map a bit to plus or minus the amplitude, saturated to the DAC range
  localparam amp_t AMP_POS_MAX = amp_t'(2 ** (DAC_W - 1) - 1);
  localparam amp_t AMP_NEG_MAX = amp_t'(2 ** (DAC_W - 1));

  function automatic dac_word_t pam2(logic bit_value, amp_t amp);
    amp_t level;
    if (bit_value) begin
      level = (amp > AMP_NEG_MAX) ? AMP_NEG_MAX : amp;
      return dac_word_t'(amp_t'(0) - level);
    end
    level = (amp > AMP_POS_MAX) ? AMP_POS_MAX : amp;
    return dac_word_t'(level);
  endfunction

  // Advance the 65-bit phase by one block
  typedef logic [PHASE65_W:0] phase_sum_t;

  localparam phase_sum_t PHASE_LIMIT = phase_sum_t'(65);

  function automatic phase65_t phase_add(phase65_t phase);
    phase_sum_t sum;
    sum = {1'b0, phase} + phase_sum_t'(PHASE_STEP);
    return (sum >= PHASE_LIMIT) ? phase65_t'(sum - PHASE_LIMIT) : phase65_t'(sum);
  endfunction

  // Block position
  logic in_data_q;
  sb_index_t sb_q;
  logic [SYM_W-1:0] sym_q;
  cw_index_t cw_q;
  cw_sym_t cw_sym_q;
  logic blk_start;
  logic small_active;
  logic is_s1;
  logic is_phs;
  logic is_s2;
  logic last_cw_sym;
  logic last_data_sym;

  // Per-block settings and header fields
  logic first_blk_q;
  link_state_e state_q;
  test_mode_e mode_q;
  amp_t pilot_amp_q;
  amp_t hdr_amp_q;
  link_state_e state_now;
  test_mode_e mode_now;
  amp_t pilot_amp_now;
  amp_t hdr_amp_now;
  blk_count_t blk_count_q;
  blk_count_t blk_count_d;
  phase65_t phase_q;
  phase65_t phase_d;
  hdr_msg_t hdr_fields;

  // Switch countdown
  logic armed_q;
  thp_set_num_t armed_set_q;
  countdown_t armed_len_q;
  countdown_t countdown_q;
  countdown_t countdown_d;
  thp_set_num_t next_set_q;
  thp_set_num_t next_set_d;
  thp_set_num_t tx_set_q;
  thp_set_num_t tx_set_d;
  logic switch_blk_q;
  logic switch_blk_d;
  logic pending;
  logic commit_busy;
  logic refused_q;

  // Requests
  logic req_valid_q;
  tx_req_t req_q;

  // Symbol sources
  logic s1_bit;
  logic s2_bit;
  logic hdr_bit;
  logic s1_restart;
  logic s1_step;
  logic send_small;
  logic send_data;
  dac_word_t dac_d;
  dac_word_t dac_q;
  logic blk_start_q;

  // Decode the position
  assign blk_start = !in_data_q && sb_q == '0 && sym_q == '0;
  assign small_active = !in_data_q && sym_q >= SYM_W'(GUARD_LEN) &&
      sym_q < SYM_W'(GUARD_LEN + PILOT_LEN);
  assign is_s1 = small_active && sb_q == '0;
  assign is_phs = small_active && sb_q[0];
  assign is_s2 = small_active && !sb_q[0] && sb_q != '0;
  assign last_cw_sym = cw_sym_q == CW_SYM_W'(CW_SYMS - 1);
  assign last_data_sym = in_data_q && last_cw_sym && cw_q == CW_W'(CW_PER_SB - 1);

  // Step through small and data sub-blocks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_data_q <= 1'b0;
      sb_q      <= '0;
      sym_q     <= '0;
      cw_q      <= '0;
      cw_sym_q  <= '0;
    end else if (!in_data_q) begin
      if (sym_q == SYM_W'(SMALL_LEN - 1)) begin
        in_data_q <= 1'b1;
        sym_q     <= '0;
        cw_q      <= '0;
        cw_sym_q  <= '0;
      end else begin
        sym_q <= sym_q + 1'b1;
      end
    end else if (last_data_sym) begin
      in_data_q <= 1'b0;
      sb_q      <= (sb_q == SB_W'(NUM_SUBBLOCKS - 1)) ? '0 : sb_q + 1'b1;
    end else if (last_cw_sym) begin
      cw_q     <= cw_q + 1'b1;
      cw_sym_q <= '0;
    end else begin
      cw_sym_q <= cw_sym_q + 1'b1;
    end
  end

  // Take the per-block settings at the block start
  assign state_now = blk_start ? state_i : state_q;
  assign mode_now = blk_start ? test_mode_i : mode_q;
  assign pilot_amp_now = blk_start ? pilot_amp_i : pilot_amp_q;
  assign hdr_amp_now = blk_start ? hdr_amp_i : hdr_amp_q;

  assign blk_count_d = first_blk_q ? '0 : blk_count_q + 1'b1;
  assign phase_d = first_blk_q ? '0 : phase_add(phase_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_blk_q <= 1'b1;
      state_q     <= LS_S1_ONLY;
      mode_q      <= TM_NORMAL;
      pilot_amp_q <= '0;
      hdr_amp_q   <= '0;
      blk_count_q <= '0;
      phase_q     <= '0;
    end else if (blk_start) begin
      first_blk_q <= 1'b0;
      state_q     <= state_i;
      mode_q      <= test_mode_i;
      pilot_amp_q <= pilot_amp_i;
      hdr_amp_q   <= hdr_amp_i;
      blk_count_q <= blk_count_d;
      phase_q     <= phase_d;
    end
  end

  // Run the switch countdown, one header at a time. The first block after a
  // reset switches to the restart set, so THP reloads the taps that the
  // partner still expects.
  assign pending = armed_q || countdown_q != '0;

  // A commit in the block start cycle counts as made just after the block start
  assign commit_busy = blk_start ? countdown_d != '0 : pending;

  always_comb begin
    countdown_d  = countdown_q;
    next_set_d   = next_set_q;
    tx_set_d     = tx_set_q;
    switch_blk_d = 1'b0;
    if (first_blk_q) begin
      next_set_d   = restart_set_i;
      tx_set_d     = restart_set_i;
      switch_blk_d = 1'b1;
    end else if (countdown_q == countdown_t'(1)) begin
      countdown_d  = '0;
      tx_set_d     = next_set_q;
      switch_blk_d = 1'b1;
    end else if (countdown_q != '0) begin
      countdown_d = countdown_q - 1'b1;
    end else if (armed_q) begin
      countdown_d = armed_len_q;
      next_set_d  = armed_set_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      countdown_q  <= '0;
      next_set_q   <= '0;
      tx_set_q     <= '0;
      switch_blk_q <= 1'b0;
    end else if (blk_start) begin
      countdown_q  <= countdown_d;
      next_set_q   <= next_set_d;
      tx_set_q     <= tx_set_d;
      switch_blk_q <= switch_blk_d;
    end
  end

  // Arm a commit for the next header, or refuse it while one is pending
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q     <= 1'b0;
      armed_set_q <= '0;
      armed_len_q <= '0;
    end else if (thp_commit_i && !commit_busy) begin
      armed_q     <= 1'b1;
      armed_set_q <= thp_commit_set_i;
      armed_len_q <= (countdown_len_i == '0) ? countdown_t'(1) : countdown_len_i;
    end else if (blk_start && countdown_q == '0) begin
      armed_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q <= 1'b0;
    end else if (thp_commit_i && commit_busy) begin
      refused_q <= 1'b1;
    end else if (commit_refused_clr_i) begin
      refused_q <= 1'b0;
    end
  end

  // Collect the header fields of this block
  always_comb begin
    hdr_fields              = '0;
    hdr_fields.state        = state_i;
    hdr_fields.blk_count    = blk_count_d;
    hdr_fields.phase65      = phase_add(phase_d);
    hdr_fields.tx_set       = tx_set_d;
    hdr_fields.next_set     = next_set_d;
    hdr_fields.countdown    = countdown_d;
    hdr_fields.offer_set    = offer_set_i;
    hdr_fields.offer_taps   = offer_taps_i;
    hdr_fields.link_quality = link_quality_i;
    hdr_fields.offer_valid  = offer_valid_i;
    hdr_fields.fallback_req = fallback_req_i;
    hdr_fields.rx_up        = rx_up_i;
  end

  qph_hdr_builder u_hdr_builder (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .blk_start_i (blk_start),
      .fields_i    (hdr_fields[FIELD_BITS-1:0]),
      .phs_active_i(is_phs),
      .hdr_bit_o   (hdr_bit)
  );

  // Run S1 on every symbol in the PAM2 test mode, restarting only on entry
  assign s1_restart = blk_start && !(mode_q == TM_PAM2 && mode_now == TM_PAM2);
  assign s1_step = (mode_now == TM_PAM2) || is_s1;

  qph_pilot_gen u_pilot_gen (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .s1_restart_i(s1_restart),
      .s1_step_i   (s1_step),
      .s2_restart_i(blk_start),
      .s2_step_i   (is_s2),
      .s1_bit_o    (s1_bit),
      .s2_bit_o    (s2_bit)
  );

  // Issue each data-symbol request TX_DATA_LEAD cycles ahead of its slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
    end else if (!in_data_q && sym_q == SYM_W'(REQ_START - 1)) begin
      req_valid_q      <= 1'b1;
      req_q.blk_first  <= sb_q == '0;
      req_q.sb_first   <= 1'b1;
      req_q.cw_first   <= 1'b1;
      req_q.tap_switch <= sb_q == '0 && switch_blk_q;
      req_q.sb_index   <= sb_q;
      req_q.cw         <= '0;
      req_q.cw_sym     <= '0;
    end else if (req_valid_q) begin
      req_q.blk_first  <= 1'b0;
      req_q.sb_first   <= 1'b0;
      req_q.tap_switch <= 1'b0;
      if (req_q.cw_sym != CW_SYM_W'(CW_SYMS - 1)) begin
        req_q.cw_first <= 1'b0;
        req_q.cw_sym   <= req_q.cw_sym + 1'b1;
      end else if (req_q.cw != CW_W'(CW_PER_SB - 1)) begin
        req_q.cw_first <= 1'b1;
        req_q.cw       <= req_q.cw + 1'b1;
        req_q.cw_sym   <= '0;
      end else begin
        req_valid_q <= 1'b0;
      end
    end
  end

  // Choose the symbol for the DAC
  assign send_small = mode_now != TM_S1_ONLY &&
      (state_now == LS_TRAIN || state_now == LS_OFFER || state_now == LS_DATA);
  assign send_data = mode_now == TM_PAM16 || (mode_now != TM_S1_ONLY && state_now == LS_DATA);

  always_comb begin
    dac_d = '0;
    if (mode_now == TM_ZEROS) begin
      dac_d = '0;
    end else if (mode_now == TM_PAM2) begin
      dac_d = pam2(s1_bit, pilot_amp_now);
    end else if (in_data_q) begin
      dac_d = send_data ? thp_dac_i : '0;
    end else if (is_s1) begin
      dac_d = pam2(s1_bit, pilot_amp_now);
    end else if (is_phs && send_small) begin
      dac_d = pam2(hdr_bit, hdr_amp_now);
    end else if (is_s2 && send_small) begin
      dac_d = pam2(s2_bit, pilot_amp_now);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dac_q       <= '0;
      blk_start_q <= 1'b0;
    end else begin
      dac_q       <= dac_d;
      blk_start_q <= blk_start;
    end
  end

  assign dac_o = dac_q;
  assign blk_start_o = blk_start_q;
  assign req_valid_o = req_valid_q;
  assign req_o = req_q;
  assign blk_count_o = blk_count_q;
  assign tx_set_o = tx_set_q;
  assign switch_pending_o = pending;
  assign countdown_o = countdown_q;
  assign commit_refused_o = refused_q;

  // Assertions
`ifndef SYNTHESIS
  logic [TX_DATA_LEAD-1:0] req_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_pipe_q <= '0;
    end else begin
      req_pipe_q <= {req_pipe_q[TX_DATA_LEAD-2:0], req_valid_q};
    end
  end

  `QPH_ASSERT(a_thp_return_timing, clk_i, rst_ni, thp_valid_i == req_pipe_q[TX_DATA_LEAD-1])
  `QPH_ASSERT(a_request_per_data_slot, clk_i, rst_ni, in_data_q == req_pipe_q[TX_DATA_LEAD-1])
`endif

  `QPH_ASSERT_NEVER(a_sym_in_range, clk_i, rst_ni, !in_data_q && sym_q >= SYM_W'(SMALL_LEN))
  `QPH_ASSERT_NEVER(a_sb_in_range, clk_i, rst_ni, sb_q >= SB_W'(NUM_SUBBLOCKS))
  `QPH_ASSERT_NEVER(a_cw_sym_in_range, clk_i, rst_ni, in_data_q && cw_sym_q >= CW_SYM_W'(CW_SYMS))
  `QPH_ASSERT_NEVER(
      a_request_in_range, clk_i, rst_ni,
      req_valid_q && (req_q.cw_sym >= CW_SYM_W'(CW_SYMS) || req_q.sb_index >= SB_W'(NUM_SUBBLOCKS)))
  `QPH_ASSERT_NEVER(a_switch_only_first, clk_i, rst_ni,
                    req_valid_q && req_q.tap_switch && !req_q.blk_first)
  `QPH_ASSERT_NEVER(a_armed_while_counting, clk_i, rst_ni, armed_q && countdown_q != '0)
  if (CW_PER_SB < (1 << CW_W)) begin : g_cw_range
    `QPH_ASSERT_NEVER(a_cw_in_range, clk_i, rst_ni, in_data_q && cw_q >= CW_W'(CW_PER_SB))
    `QPH_ASSERT_NEVER(a_request_cw_in_range, clk_i, rst_ni,
                      req_valid_q && req_q.cw >= CW_W'(CW_PER_SB))
  end

  `QPH_ASSERT_KNOWN(a_dac_known, clk_i, rst_ni, dac_q)
  `QPH_ASSERT_KNOWN(a_req_valid_known, clk_i, rst_ni, req_valid_q)
  `QPH_ASSERT_KNOWN(a_thp_dac_known, clk_i, rst_ni, in_data_q && send_data ? thp_dac_i : '0)

endmodule
