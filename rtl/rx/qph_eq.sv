// Receive equalizer

module qph_eq
  import qph_pkg::*;
  import qph_eq_pkg::*;
#(
    parameter int unsigned CW_PER_SB = CW_PER_SB_FULL
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        smp_valid_i,
    input  adc_word_t   smp_i,
    input  rx_tag_t     smp_tag_i,
    input  logic        cfg_valid_i,
    input  eq_cfg_t     cfg_i,
    input  logic        psw_next_i,
    input  set_num_t    psw_set_i,
    input  amp_t        pilot_amp_i,
    input  amp_t        hdr_amp_i,
    output logic        eq_valid_o,
    output ffe_out_t    eq_o,
    output rx_tag_t     eq_tag_o,
    output commit_seq_t active_commit_seq_o,
    output logic        armed_o
);

  `include "qph_assert.svh"

  // Tag stage k belongs to the sample that entered k + 1 cycles ago
  localparam int unsigned TAP_STAGE = NUM_TAPS - 1;
  localparam int unsigned APPLY_STAGE = TAP_STAGE - 1;
  localparam int unsigned FEEDBACK_STAGE = EQ_LAT - 4;

  logic [EQ_LAT-1:0] valid_q;
  rx_tag_t tag_q[EQ_LAT];
  ffe_set_t ffe_taps;
  main_delay_t main_delay;
  thp_set_t fb_taps;
  ffe_out_t z;

  // Delay the tags with the samples
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[EQ_LAT-2:0], smp_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q[0] <= smp_tag_i;
    for (int k = 1; k < EQ_LAT; k++) begin
      tag_q[k] <= tag_q[k-1];
    end
  end

  qph_eq_coef #(
      .CW_PER_SB(CW_PER_SB)
  ) u_coef (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_valid_i        (cfg_valid_i),
      .cfg_i              (cfg_i),
      .psw_next_i         (psw_next_i),
      .psw_set_i          (psw_set_i),
      .sym_valid_i        (valid_q[APPLY_STAGE]),
      .blk_start_i        (tag_q[APPLY_STAGE].blk_start),
      .ffe_taps_o         (ffe_taps),
      .main_delay_o       (main_delay),
      .fb_taps_o          (fb_taps),
      .active_commit_seq_o(active_commit_seq_o),
      .armed_o            (armed_o)
  );

  qph_eq_ffe u_ffe (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .smp_valid_i (smp_valid_i),
      .smp_i       (smp_i),
      .taps_i      (ffe_taps),
      .main_delay_i(main_delay),
      .z_o         (z)
  );

  qph_eq_fbf u_fbf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .sym_valid_i  (valid_q[FEEDBACK_STAGE]),
      .kind_i       (tag_q[FEEDBACK_STAGE].kind),
      .small_index_i(tag_q[FEEDBACK_STAGE].small_index),
      .sym_i        (tag_q[FEEDBACK_STAGE].sym),
      .pilot_amp_i  (pilot_amp_i),
      .hdr_amp_i    (hdr_amp_i),
      .taps_i       (fb_taps),
      .z_i          (z),
      .out_o        (eq_o)
  );

  assign eq_valid_o = valid_q[EQ_LAT-1];
  assign eq_tag_o   = tag_q[EQ_LAT-1];

  `QPH_ASSERT_KNOWN(smp_valid_known_a, clk_i, rst_ni, smp_valid_i)
  `QPH_ASSERT(smp_known_a, clk_i, rst_ni, !smp_valid_i || !$isunknown({smp_i, smp_tag_i}))
  `QPH_ASSERT(eq_known_a, clk_i, rst_ni, !eq_valid_o || !$isunknown({eq_o, eq_tag_o}))

endmodule
