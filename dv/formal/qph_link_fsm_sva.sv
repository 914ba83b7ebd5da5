// Concurrent checks of the startup machine qph_link_fsm

`include "qph_assert.svh"

module qph_link_fsm_sva
  import qph_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         auto_start_i,
    input logic         force_data_i,
    input logic         locked_i,
    input logic         timing_lock_i,
    input logic         hdr_good_i,
    input eq_report_t   eq_report_i,
    input link_state_e  state_o,
    input link_events_t relink_count_o,
    input thp_set_num_t load_seq_o
);

  // Keep the state and the inputs of the cycle before
  logic        run_q;
  link_state_e state_q;
  logic auto_q, auto_before_q, force_q;
  logic locked_q, lock_q, lock_before_q, hdr_good_q, converged_q, offered_q;
  link_events_t relink_count_q;
  thp_set_num_t load_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    state_q        <= state_o;
    auto_q         <= auto_start_i;
    auto_before_q  <= auto_q;
    force_q        <= force_data_i;
    locked_q       <= locked_i;
    lock_q         <= timing_lock_i;
    lock_before_q  <= lock_q;
    hdr_good_q     <= hdr_good_i;
    converged_q    <= eq_report_i.converged;
    offered_q      <= eq_report_i.offer_valid;
    relink_count_q <= relink_count_o;
    load_seq_q     <= load_seq_o;
  end

  // Decide whether the step from the cycle before is one of the table
  logic restart, relinked, loaded, stay, step, legal;

  assign restart  = auto_q && !auto_before_q;
  assign relinked = relink_count_o != relink_count_q;
  assign loaded   = load_seq_o != load_seq_q;
  assign stay     = state_o == state_q && !relinked;

  always_comb begin
    case (state_q)
      LS_S1_ONLY: step = state_o == LS_TRAIN && locked_q;
      LS_TRAIN:
      step = state_o == LS_OFFER && converged_q && offered_q && lock_q && lock_before_q && hdr_good_q;
      LS_OFFER: step = state_o == LS_DATA && loaded;
      default: step = 1'b0;
    endcase
  end

  always_comb begin
    if (!auto_q) begin
      legal = state_o == (force_q && locked_q ? LS_DATA : LS_S1_ONLY);
    end else if (restart) begin
      legal = state_o == LS_S1_ONLY && !relinked;
    end else begin
      legal = stay || step && !relinked
            || relinked && state_q != LS_S1_ONLY && state_o == LS_S1_ONLY
            || relinked && (state_q == LS_OFFER || state_q == LS_DATA) && state_o == LS_TRAIN;
    end
  end

  // Only the steps of the table, at most one a cycle, S1-only only after a
  // relink or a restart, Data only from Offer
  `QPH_ASSERT(a_link_step, clk_i, rst_ni, run_q |-> legal)
  `QPH_ASSERT(
      a_link_s1_only, clk_i, rst_ni,
      run_q && state_o == LS_S1_ONLY && state_q != LS_S1_ONLY |-> !auto_q || restart || relinked)
  `QPH_ASSERT(a_link_data, clk_i, rst_ni,
              run_q && state_o == LS_DATA && state_q != LS_DATA |-> !auto_q || state_q == LS_OFFER)

endmodule

bind qph_link_fsm qph_link_fsm_sva u_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .auto_start_i  (auto_start_i),
    .force_data_i  (force_data_i),
    .locked_i      (locked_i),
    .timing_lock_i (timing_lock_i),
    .hdr_good_i    (hdr_good_i),
    .eq_report_i   (eq_report_i),
    .state_o       (state_o),
    .relink_count_o(relink_count_o),
    .load_seq_o    (load_seq_o)
);
