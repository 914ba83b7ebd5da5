// Equalizer commits in the rx domain

`include "qph_assert.svh"

module qph_mgmt_eq_cfg
  import qph_eq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,       // rx datapath reset
    input logic rst_track_ni, // management reset in this clock domain

    // Word from the configuration handshake
    input logic    updated_i,
    input eq_cfg_t cfg_i,

    // Equalizer
    input  logic        eq_armed_i,
    input  commit_seq_t eq_active_seq_i,
    output logic        cfg_valid_o,
    output eq_cfg_t     cfg_o,
    output logic        live_o
);

  logic send;
  logic new_commit;
  commit_seq_t last_seq_q;
  commit_seq_t track_seq_q;
  logic wait_q;
  logic live_q;

  // Pass a commit on once per number. After an rx reset last_seq_q is zero,
  // so the word sent again on leaving reset arms the equalizer again.
  assign send = updated_i && cfg_i.commit_seq != '0 && cfg_i.commit_seq != last_seq_q;
  assign new_commit = send && cfg_i.commit_seq != track_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) last_seq_q <= '0;
    else if (updated_i) last_seq_q <= cfg_i.commit_seq;
  end

  // Track whether the equalizer runs the last commit, across rx resets. The
  // equalizer arms in the cycle after each send, so a disarmed equalizer that
  // shows the tracked number has applied that commit.
  always_ff @(posedge clk_i or negedge rst_track_ni) begin
    if (!rst_track_ni) begin
      track_seq_q <= '0;
      wait_q      <= 1'b0;
      live_q      <= 1'b0;
    end else if (new_commit) begin
      track_seq_q <= cfg_i.commit_seq;
      wait_q      <= 1'b1;
      live_q      <= 1'b0;
    end else if (wait_q && !eq_armed_i && eq_active_seq_i == track_seq_q) begin
      wait_q <= 1'b0;
      live_q <= 1'b1;
    end
  end

  // A commit that was live before an rx reset is applied again at once. A new
  // commit keeps its own mode.
  always_comb begin
    cfg_o           = cfg_i;
    cfg_o.apply_now = cfg_i.apply_now || (live_q && cfg_i.commit_seq == track_seq_q);
  end

  assign cfg_valid_o = send;
  assign live_o = live_q;

  `QPH_ASSERT_NEVER(a_wait_and_live, clk_i, rst_track_ni, wait_q && live_q)
  `QPH_ASSERT(a_armed_after_send, clk_i, rst_ni, !$past(send) || eq_armed_i)

endmodule
