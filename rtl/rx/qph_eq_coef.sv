// Equalizer coefficient sets

module qph_eq_coef
  import qph_pkg::*;
  import qph_eq_pkg::*;
#(
    parameter int unsigned CW_PER_SB = CW_PER_SB_FULL
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        cfg_valid_i,
    input  eq_cfg_t     cfg_i,
    input  logic        psw_next_i,
    input  set_num_t    psw_set_i,
    input  logic        partner_valid_i,
    input  set_num_t    partner_set_i,
    input  logic        psw_pending_i,
    input  logic        sym_valid_i,
    input  logic        blk_start_i,
    output ffe_set_t    ffe_taps_o,
    output main_delay_t main_delay_o,
    output thp_set_t    fb_taps_o,
    output commit_seq_t active_commit_seq_o,
    output logic        armed_o
);

  `include "qph_assert.svh"

  // Block timing is dropped when a block start is a guard interval overdue
  localparam int unsigned TIMEOUT = block_len(CW_PER_SB) + GUARD_LEN;
  localparam int unsigned SINCE_W = $clog2(TIMEOUT + 1);

  logic at_start;
  logic named;
  logic running;
  logic apply;
  logic timing_q;
  logic [SINCE_W-1:0] since_q;
  logic armed_q;
  eq_cfg_t armed_cfg_q;
  ffe_set_t ffe_taps_q;
  main_delay_t main_delay_q;
  thp_set_t fb_taps_q;
  commit_seq_t active_seq_q;

  // Track whether block timing exists
  assign at_start = sym_valid_i && blk_start_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timing_q <= 1'b0;
      since_q  <= '0;
    end else if (at_start) begin
      timing_q <= 1'b1;
      since_q  <= '0;
    end else if (timing_q) begin
      if (since_q == SINCE_W'(TIMEOUT - 1)) begin
        timing_q <= 1'b0;
      end
      since_q <= since_q + 1'b1;
    end
  end

  // Decide whether the armed set goes live for the symbol now entering the taps
  assign named   = psw_next_i && psw_set_i == armed_cfg_q.partner_set;

  // A set for the partner's running set needs no announcement
  assign running = partner_valid_i && !psw_pending_i && partner_set_i == armed_cfg_q.partner_set;

  always_comb begin
    apply = 1'b0;
    if (armed_q) begin
      if (at_start) begin
        apply = armed_cfg_q.apply_now || named || running;
      end else begin
        apply = armed_cfg_q.apply_now && !timing_q;
      end
    end
  end

  // Arm on every commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
    end else if (cfg_valid_i) begin
      armed_q <= 1'b1;
    end else if (apply) begin
      armed_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cfg_valid_i) begin
      armed_cfg_q <= cfg_i;
    end
  end

  // Switch the FFE and the feedback set together
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ffe_taps_q <= '0;
      main_delay_q <= '0;
      fb_taps_q <= '0;
      active_seq_q <= '0;
    end else if (apply) begin
      ffe_taps_q <= armed_cfg_q.ffe_taps;
      main_delay_q <= armed_cfg_q.main_delay;
      fb_taps_q <= armed_cfg_q.fb_taps;
      active_seq_q <= armed_cfg_q.commit_seq;
    end
  end

  assign ffe_taps_o = ffe_taps_q;
  assign main_delay_o = main_delay_q;
  assign fb_taps_o = fb_taps_q;
  assign active_commit_seq_o = active_seq_q;
  assign armed_o = armed_q;

  `QPH_ASSERT_KNOWN(a_cfg_valid_known, clk_i, rst_ni, cfg_valid_i)
  `QPH_ASSERT(a_cfg_known, clk_i, rst_ni, !cfg_valid_i || !$isunknown(cfg_i))
  `QPH_ASSERT_KNOWN(a_psw_known, clk_i, rst_ni, {psw_next_i, psw_set_i, psw_pending_i})
  `QPH_ASSERT_KNOWN(a_partner_known, clk_i, rst_ni, {partner_valid_i, partner_set_i})
  `QPH_ASSERT_KNOWN(a_blk_start_known, clk_i, rst_ni, at_start)
  `QPH_COVER(c_apply_named, clk_i, rst_ni, apply && at_start && !armed_cfg_q.apply_now)
  `QPH_COVER(c_apply_running, clk_i, rst_ni, apply && at_start && running && !named)
  `QPH_COVER(c_apply_untimed, clk_i, rst_ni, apply && !at_start)

endmodule
