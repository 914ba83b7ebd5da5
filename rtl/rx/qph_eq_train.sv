// Equalizer training control

module qph_eq_train
  import qph_pkg::*;
  import qph_eq_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input eq_mode_e      mode_i,
    input logic          restart_i,
    input logic          pilots_i,
    input logic          psw_next_i,
    input eq_adapt_cfg_t cfg_i,
    input lag_value_t    lag_i,

    // Position in its decision cycle
    input logic            sym_valid_i,
    input logic            blk_start_i,
    input sb_kind_e        kind_i,
    input logic     [12:0] sym_i,

    // Error power of training positions
    input logic               measure_i,
    input logic [2*ERR_W-1:0] square_i,

    // Feedback accumulators of the bank that trains
    input fb_bank_t train_fb_i,

    // Position control and bank events
    output bank_sel_e  sel_o,
    output lag_value_t delay_o,
    output pos_ctl_t   ctl_o,
    output logic       kill_o,
    output logic       clear_live_o,
    output logic       copy_to_train_o,
    output logic       copy_to_live_o,
    output logic       offer_live_o,
    output logic       offer_train_o,
    output thp_set_t   offer_taps_o,

    // Report and status
    output eq_report_t             report_o,
    output gear_num_t              gear_o,
    output logic                   training_o,
    output logic       [REG_W-1:0] err_power_o
);

  `include "qph_assert.svh"

  localparam int unsigned LAST_SYM = SMALL_LEN - 1;
  localparam int unsigned ROUND_W = FB_ACC_W + 1;
  localparam int unsigned POWER_SHIFT = 2 * FFE_OUT_F;
  localparam int unsigned MAX_RUN = (1 << RUN_W) - 1;

  typedef logic signed [ROUND_W-1:0] round_t;

  logic trains_mode;
  logic at_start;
  logic s2_end;
  logic [LAG_W:0] lead_sum;
  lag_value_t delay;

  logic [POWER_W-1:0] power_q;
  logic measured_q;
  logic [POWER_W-POWER_SHIFT-1:0] power_units;
  logic [REG_W-1:0] power_shown;
  logic [REG_W-1:0] err_power_q;

  gear_num_t gear_q;
  logic [LENGTH_W-1:0] gear_count_q;
  logic [LENGTH_W-1:0] gear_length;
  logic [RUN_W-1:0] run_q;
  logic [RUN_W-1:0] run_next;
  logic [RUN_W-1:0] run_target;
  logic converged_q;
  logic offer_valid_q;
  logic training_q;
  thp_set_t offer_taps_q;
  thp_set_t offer_taps;

  logic evaluate;
  logic converge_now;
  logic offer;
  logic switch_banks;
  logic counts_gear;
  logic training_next;
  gear_num_t gear_now;
  logic offer_valid_next;

  function automatic thp_tap_t round_offer(fb_acc_t value);
    round_t rounded;
    rounded = (round_t'(value) + round_t'(1 << (FB_ACC_W - THP_TAP_W - 1))) >>> (FB_ACC_W - THP_TAP_W);
    if (rounded > round_t'({1'b0, {(THP_TAP_W - 1) {1'b1}}})) begin
      return {1'b0, {(THP_TAP_W - 1) {1'b1}}};
    end
    return rounded[THP_TAP_W-1:0];
  endfunction

  // Classify the mode and the position
  assign trains_mode = mode_i == EQ_MODE_TRAIN || mode_i == EQ_MODE_FALLBACK;
  assign at_start = sym_valid_i && blk_start_i;
  assign s2_end = sym_valid_i && kind_i == SB_S2 && sym_i == sym_index_t'(LAST_SYM);

  // Place the main tap after the lag in use
  assign lead_sum = {1'b0, lag_i} + {1'b0, cfg_i.train_lead};
  assign delay = lead_sum[LAG_W] ? '1 : lead_sum[LAG_W-1:0];

  // Measure the error power of every block
  assign power_units = power_q[POWER_W-1:POWER_SHIFT];
  assign power_shown = power_units > (POWER_W - POWER_SHIFT)'({REG_W{1'b1}}) ? '1
      : power_units[REG_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_q <= '0;
      measured_q <= 1'b0;
      err_power_q <= '0;
    end else begin
      if (at_start || restart_i) begin
        power_q <= measure_i ? POWER_W'(square_i) : '0;
      end else if (measure_i) begin
        power_q <= power_q + POWER_W'(square_i);
      end
      if (at_start && measured_q && !restart_i) begin
        err_power_q <= power_shown;
      end

      // Count a block that begins at a restart
      if (at_start) begin
        measured_q <= 1'b1;
      end else if (restart_i) begin
        measured_q <= 1'b0;
      end
    end
  end

  // Decide convergence, the offer and the switch at a block start
  assign evaluate = at_start && measured_q && trains_mode && training_q;
  assign run_next = power_shown < cfg_i.conv_threshold ? (run_q == RUN_W'(MAX_RUN) ? run_q : run_q + 1'b1) : '0;
  assign run_target = cfg_i.conv_run == '0 ? RUN_W'(1) : cfg_i.conv_run;
  assign converge_now = evaluate && !converged_q && run_next >= run_target;
  assign offer = converge_now && !restart_i;
  // After a switch the training bank holds the set that was live, so a
  // later countdown in fallback switches back to it
  assign switch_banks = at_start && mode_i == EQ_MODE_FALLBACK && (offer_valid_q || !training_q) &&
      psw_next_i && !restart_i;

  always_comb begin
    for (int i = 0; i < NUM_TAPS; i++) begin
      offer_taps[i] = round_offer(train_fb_i[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
      converged_q <= 1'b0;
      offer_valid_q <= 1'b0;
      offer_taps_q <= '0;
      training_q <= 1'b1;
    end else if (restart_i) begin
      run_q <= '0;
      converged_q <= 1'b0;
      offer_valid_q <= 1'b0;
      offer_taps_q <= '0;
      training_q <= 1'b1;
    end else if (switch_banks) begin
      run_q <= '0;
      converged_q <= 1'b0;
      offer_valid_q <= 1'b0;
      training_q <= 1'b0;
    end else if (evaluate) begin
      run_q <= run_next;
      if (offer) begin
        converged_q   <= 1'b1;
        offer_valid_q <= 1'b1;
        offer_taps_q  <= offer_taps;
      end
    end
  end

  // Shift the gears on whole S2 sub-blocks
  assign counts_gear = s2_end && trains_mode && training_q && !cfg_i.freeze && pilots_i && !restart_i;
  assign gear_length = cfg_i.gears[gear_q].length == '0 ? LENGTH_W'(1) : cfg_i.gears[gear_q].length;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gear_q <= '0;
      gear_count_q <= '0;
    end else if (restart_i) begin
      gear_q <= '0;
      gear_count_q <= '0;
    end else if (counts_gear && gear_q != gear_num_t'(NUM_GEARS - 1)) begin
      if (gear_count_q + 1'b1 >= gear_length) begin
        gear_q <= gear_q + 1'b1;
        gear_count_q <= '0;
      end else begin
        gear_count_q <= gear_count_q + 1'b1;
      end
    end
  end

  // Control of the position, with the state as the events leave it
  assign training_next = restart_i || (training_q && !switch_banks);
  assign gear_now = restart_i ? '0 : gear_q;
  assign offer_valid_next = !restart_i && !switch_banks && (offer_valid_q || offer);

  always_comb begin
    if (mode_i == EQ_MODE_FIXED) begin
      sel_o = SEL_FIXED;
    end else if (mode_i == EQ_MODE_FALLBACK && kind_i == SB_S2) begin
      sel_o = SEL_TRAIN;
    end else begin
      sel_o = SEL_LIVE;
    end
  end

  assign delay_o = delay;
  assign ctl_o = '{
          train: trains_mode && training_next && !cfg_i.freeze && pilots_i,
          track: (mode_i == EQ_MODE_DATA || mode_i == EQ_MODE_FALLBACK) && !cfg_i.freeze,
          fb_on: !offer_valid_next,
          to_train_bank: mode_i == EQ_MODE_FALLBACK,
          anchor: delay - lag_i,
          ffe_shift: kind_i == SB_DATA ? cfg_i.track_shift : cfg_i.gears[gear_now].ffe_shift,
          fb_shift: cfg_i.gears[gear_now].fb_shift
      };

  // Bank events
  assign kill_o = restart_i || offer || switch_banks;
  assign clear_live_o = restart_i && mode_i == EQ_MODE_TRAIN;
  assign copy_to_train_o = restart_i && mode_i == EQ_MODE_FALLBACK;
  assign copy_to_live_o = switch_banks;
  assign offer_live_o = offer && mode_i == EQ_MODE_TRAIN;
  assign offer_train_o = offer && mode_i == EQ_MODE_FALLBACK;
  assign offer_taps_o = offer_taps;

  assign report_o = '{
          converged: converged_q,
          offer_valid: offer_valid_q,
          offer_taps: offer_taps_q
      };
  assign gear_o = gear_q;
  assign training_o = training_q;
  assign err_power_o = err_power_q;

  `QPH_ASSERT_KNOWN(a_mode_known, clk_i, rst_ni, {mode_i, restart_i})
  `QPH_ASSERT_NEVER(a_offer_and_switch, clk_i, rst_ni, offer && switch_banks)
  `QPH_ASSERT_NEVER(a_offer_without_converged, clk_i, rst_ni, offer_valid_q && !converged_q)
  `QPH_COVER(c_offer, clk_i, rst_ni, offer)
  `QPH_COVER(c_switch, clk_i, rst_ni, switch_banks)

endmodule
