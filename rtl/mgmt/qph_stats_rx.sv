// Receive domain status, counters and statistics

`include "qph_assert.svh"

module qph_stats_rx
  import qph_pkg::*;
  import qph_eq_pkg::*;
  import qph_mgmt_pkg::*;
  import qph_stats_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,       // rx datapath reset, shared with the units
    input logic rst_stats_ni, // management reset in this clock domain

    // Status
    input link_state_e         link_state_i,
    input logic                link_up_i,
    input logic                rx_up_i,
    input logic                locked_i,
    input logic                phase_locked_i,
    input link_state_e         partner_state_i,
    input logic                partner_rx_up_i,
    input thp_set_num_t        partner_tx_set_i,
    input thp_set_num_t        partner_next_set_i,
    input logic                partner_switch_pending_i,
    input logic                eq_armed_i,
    input logic                eq_live_i,
    input commit_seq_t         eq_active_seq_i,
    input ebuf_fill_t          ebuf_fill_i,
    input link_events_t        relink_count_i,
    input link_events_t        fallback_count_i,
    input logic          [7:0] link_quality_i,
    input relink_cause_e       relink_cause_i,
    input logic                fallback_i,

    // Running totals of the units
    input count_t hdr_fail_count_i,
    input count_t hdr_good_count_i,
    input count_t hdr_corrected_count_i,
    input count_t cw_fail_count_i,
    input count_t bits_corrected_count_i,
    input count_t blk_err_count_i,
    input count_t phase_mismatch_count_i,

    // Payload test
    input prbs_step_t prbs_bits_i,
    input prbs_step_t prbs_errors_i,
    input logic       prbs_locked_i,

    output rx_snap_t    snap_o,
    output rx_quality_t quality_o
);

  // Largest step of each total in one cycle fits in these bits: one event a
  // cycle, two header corrections per header codeword, 28 level-1 corrections
  // per codeword
  localparam int unsigned IncW[RX_COUNTERS] = '{2, 2, 2, 2, 5, 2, 2};

  count_t [RX_COUNTERS-1:0] totals;
  count_t [RX_COUNTERS-1:0] counts;
  rx_status_t status_q;
  logic [LINK_DROPS_W-1:0] drops_q;
  quality_t link_quality_q;
  logic prbs_locked_q;

  assign totals[CNT_HDR_FAIL] = hdr_fail_count_i;
  assign totals[CNT_HDR_GOOD] = hdr_good_count_i;
  assign totals[CNT_HDR_CORRECTED] = hdr_corrected_count_i;
  assign totals[CNT_CW_FAIL] = cw_fail_count_i;
  assign totals[CNT_CW_CORRECTED] = bits_corrected_count_i;
  assign totals[CNT_BLK_ERR] = blk_err_count_i;
  assign totals[CNT_PHASE_MISMATCH] = phase_mismatch_count_i;

  for (genvar i = 0; i < RX_COUNTERS; i++) begin : g_count
    qph_mgmt_counter #(
        .INC_W     (IncW[i]),
        .FROM_TOTAL(1'b1)
    ) u_count (
        .clk_i     (clk_i),
        .rst_ni    (rst_stats_ni),
        .rst_src_ni(rst_ni),
        .value_i   (totals[i][IncW[i]-1:0]),
        .count_o   (counts[i])
    );
  end

  // Count payload errors
  qph_mgmt_counter #(
      .INC_W(PRBS_STEP_W)
  ) u_prbs_errors (
      .clk_i     (clk_i),
      .rst_ni    (rst_stats_ni),
      .rst_src_ni(rst_ni),
      .value_i   (prbs_errors_i),
      .count_o   (quality_o.prbs_errors)
  );

  qph_mgmt_counter #(
      .INC_W(PRBS_STEP_W)
  ) u_prbs_bits (
      .clk_i     (clk_i),
      .rst_ni    (rst_stats_ni),
      .rst_src_ni(rst_ni),
      .value_i   (prbs_bits_i),
      .count_o   (quality_o.prbs_bits)
  );

  // Register the status and figures, which the rx reset clears asynchronously
  always_ff @(posedge clk_i or negedge rst_stats_ni) begin
    if (!rst_stats_ni) begin
      status_q <= '0;
      drops_q <= '0;
      link_quality_q <= '0;
      prbs_locked_q <= 1'b0;
    end else begin
      link_quality_q                  <= quality_t'(link_quality_i);
      prbs_locked_q                   <= prbs_locked_i;
      status_q.link_state             <= link_state_i;
      status_q.link_up                <= link_up_i;
      status_q.rx_up                  <= rx_up_i;
      status_q.locked                 <= locked_i;
      status_q.phase_locked           <= phase_locked_i;
      status_q.partner_state          <= partner_state_i;
      status_q.partner_rx_up          <= partner_rx_up_i;
      status_q.partner_tx_set         <= partner_tx_set_i;
      status_q.partner_next_set       <= partner_next_set_i;
      status_q.partner_switch_pending <= partner_switch_pending_i;
      status_q.eq_armed               <= eq_armed_i;
      status_q.eq_live                <= eq_live_i;
      status_q.eq_active_seq          <= eq_active_seq_i;
      status_q.ebuf_fill              <= ebuf_fill_i;
      status_q.link_drops             <= drops_q;
      status_q.relink_count           <= relink_count_i;
      status_q.fallback_count         <= fallback_count_i;
      status_q.link_quality           <= link_quality_i;
      status_q.relink_cause           <= relink_cause_i;
      status_q.fallback               <= fallback_i;
      if (status_q.link_up && !link_up_i) drops_q <= drops_q + 1'b1;
    end
  end

  assign snap_o = '{count: counts, status: status_q};
  assign quality_o.link_quality = link_quality_q;
  assign quality_o.prbs_locked = prbs_locked_q;

  `QPH_ASSERT_KNOWN(a_status_known, clk_i, rst_stats_ni, status_q)
  `QPH_ASSERT_NEVER(a_errors_bound, clk_i, rst_ni, prbs_errors_i > prbs_bits_i)

endmodule
