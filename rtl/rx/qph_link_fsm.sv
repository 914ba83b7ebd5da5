// Startup machine

`include "qph_assert.svh"

module qph_link_fsm (
    input logic clk_i,
    input logic rst_ni,

    // Settings
    input logic                  auto_start_i,
    input logic                  force_data_i,
    input logic                  fallback_enable_i,
    input qph_pkg::link_blocks_t train_timeout_i,
    input qph_pkg::link_blocks_t offer_timeout_i,
    input qph_pkg::link_blocks_t data_timeout_i,

    // Receive side
    input logic                  blk_start_i,
    input logic                  locked_i,
    input logic                  timing_lock_i,
    input logic                  lock_lost_i,
    input logic                  hdr_good_i,
    input logic                  pilots_return_i,
    input qph_pkg::link_state_e  partner_state_i,
    input logic                  hdr_lost_i,
    input logic                  blocks_failed_i,
    input logic                  partner_reset_i,
    input logic                  hdr_valid_i,
    input qph_pkg::link_state_e  hdr_state_i,
    input logic                  hdr_offer_valid_i,
    input qph_pkg::thp_set_num_t hdr_offer_set_i,
    input qph_pkg::thp_set_t     hdr_offer_taps_i,
    input qph_pkg::thp_set_num_t partner_tx_set_i,
    input logic                  psw_pending_i,
    input qph_pkg::thp_set_num_t psw_set_i,
    input logic                  link_up_i,
    input logic                  quality_low_i,
    input logic                  cw_valid_i,
    input logic                  cw_failed_i,
    input qph_pkg::eq_report_t   eq_report_i,

    // Equalizer and timing loop
    output qph_pkg::eq_mode_e eq_mode_o,
    output logic              train_restart_o,
    output logic              dd_enable_o,
    output logic              dd_hold_o,
    output logic              acq_restart_o,

    // Header offer and THP load for the transmitter
    output logic                  offer_valid_o,
    output qph_pkg::thp_set_num_t offer_set_o,
    output qph_pkg::thp_set_t     offer_taps_o,
    output logic                  fallback_req_o,
    output logic                  load_valid_o,
    output qph_pkg::thp_set_num_t load_seq_o,
    output qph_pkg::thp_set_num_t load_set_o,
    output qph_pkg::thp_set_t     load_taps_o,

    // Status
    output qph_pkg::link_state_e   state_o,
    output logic                   fallback_o,
    output qph_pkg::link_events_t  relink_count_o,
    output qph_pkg::link_events_t  fallback_count_o,
    output qph_pkg::relink_cause_e relink_cause_o
);

  import qph_pkg::*;

  // Receive blocks for which a withdrawn offer is kept. The partner's
  // countdown to an offer can start up to three blocks after the last header
  // that carried it.
  localparam link_blocks_t HOLD_BLOCKS = link_blocks_t'(4);

  // Failed codewords in a row that hold the decision-directed path. One or two
  // come from a bad pilot or a clock step, where the path must stay on.
  localparam int unsigned HOLD_FAILS = 3;
  localparam int unsigned HOLD_RUN_W = $clog2(HOLD_FAILS + 1);

  // Machine state
  link_state_e state_q;
  link_state_e state_d;
  logic auto_q;
  logic start;
  relink_cause_e cause;
  logic relink;
  logic retrain;
  link_blocks_t blocks_q;
  link_blocks_t limit;
  logic timeout;
  logic partner_abreast;
  logic train_start;
  logic timing_lock_q;
  logic lock_rise;
  logic partner_back;
  logic partner_return;
  logic report_stale_q;

  // Offer and load
  logic offer_ready;
  thp_set_num_t offer_set_q;
  thp_set_t offer_taps_q;
  thp_set_num_t live_set_q;
  thp_set_t live_taps_q;
  logic offer_withdraw;
  logic partner_offer;
  logic load;
  logic loaded_q;
  thp_set_num_t load_seq_q;
  thp_set_num_t load_set_q;
  thp_set_t load_taps_q;

  // Fallback
  fallback_e fallback_q;
  fallback_e fallback_d;
  link_blocks_t fallback_blocks_q;
  link_blocks_t fallback_limit;
  logic fallback_timeout;
  logic hold_done;
  logic fallback_counts;
  logic fallback_start;
  logic fallback_offer;
  logic fallback_done;

  // Status
  relink_cause_e cause_q;
  link_events_t relink_count_q;
  link_events_t fallback_count_q;

  // Decision-directed hold
  logic [HOLD_RUN_W-1:0] fail_run_q;
  logic hold_start;
  logic hold_end;
  logic dd_hold_q;

  // Restart from S1-only when the machine is switched on
  assign start = auto_start_i && !auto_q;

  // Pick the first relink trigger that holds. Train is entered before timing
  // lock, so there only a loss of lock counts.
  always_comb begin
    cause = RELINK_NONE;
    if ((!timing_lock_i && state_q != LS_TRAIN) || lock_lost_i) begin
      cause = RELINK_TIMING;
    end else if (!locked_i) begin
      cause = RELINK_S1;
    end else if (hdr_lost_i) begin
      cause = RELINK_HEADER;
    end else if (partner_reset_i && !partner_back) begin
      cause = RELINK_PARTNER;
    end else if (timeout) begin
      cause = RELINK_TIMEOUT;
    end else if (blocks_failed_i) begin
      cause = RELINK_FAILED;
    end
  end

  assign relink  = auto_start_i && !start && state_q != LS_S1_ONLY && cause != RELINK_NONE;

  // A partner reset leaves the own block timing and timing lock intact, so it
  // sends the machine back to Train only. S1-only blocks here would take the
  // pilots from the partner while it trains.
  assign retrain = relink && cause == RELINK_PARTNER;

  // Time each state in receive blocks
  always_comb begin
    case (state_q)
      LS_TRAIN: limit = train_timeout_i;
      LS_OFFER: limit = offer_timeout_i;
      LS_DATA:  limit = data_timeout_i;
      default:  limit = '0;
    endcase
  end

  assign timeout = limit != '0 && blocks_q >= limit;

  // Take a report only once it shows the last training restart. The
  // equalizer clears its report two cycles after the restart pulse, and a
  // report left over from earlier training would otherwise be taken as new.
  assign offer_ready = eq_report_i.converged && eq_report_i.offer_valid && !report_stale_q &&
      !lock_rise;

  // Take the partner's offer once it differs from the set last loaded
  assign partner_offer = hdr_valid_i && hdr_offer_valid_i &&
      (hdr_state_i == LS_OFFER || hdr_state_i == LS_DATA) &&
      (!loaded_q || hdr_offer_set_i != load_set_q);
  assign load = auto_start_i && !relink && !start &&
      (state_q == LS_OFFER || state_q == LS_DATA) && partner_offer;

  always_comb begin
    state_d = state_q;
    if (!auto_start_i) begin
      state_d = (force_data_i && locked_i) ? LS_DATA : LS_S1_ONLY;
    end else if (start || (relink && !retrain)) begin
      state_d = LS_S1_ONLY;
    end else if (retrain) begin
      state_d = LS_TRAIN;
    end else begin
      case (state_q)
        LS_S1_ONLY: begin
          if (locked_i) state_d = LS_TRAIN;
        end
        LS_TRAIN: begin
          if (offer_ready && hdr_good_i && timing_lock_i) state_d = LS_OFFER;
        end
        LS_OFFER: begin
          if (load) state_d = LS_DATA;
        end
        default: ;
      endcase
    end
  end

  // Train again once timing locks, because the partner's S2 pilots are what
  // lock the loop and training before that adapts on a moving phase. Train
  // again also when the partner resets or its pilots return, so training
  // starts from the partner's first S2 sub-block rather than from the gear
  // it had reached before the gap.
  assign lock_rise = timing_lock_i && !timing_lock_q;
  assign partner_back = partner_reset_i && state_q == LS_TRAIN;
  assign partner_return = pilots_return_i;
  assign train_start = auto_start_i && state_d == LS_TRAIN &&
      (state_q != LS_TRAIN || lock_rise || partner_back || partner_return);

  // Hold off the report from a restart until the equalizer has cleared it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_stale_q <= 1'b0;
    end else if (train_restart_o) begin
      report_stale_q <= 1'b1;
    end else if (!eq_report_i.converged) begin
      report_stale_q <= 1'b0;
    end
  end

  // Count only blocks that find the partner abreast. A partner that is behind
  // is waited for, because its own timeout restarts it if it cannot progress,
  // and a restart here would only set it back further.
  assign partner_abreast = hdr_good_i && partner_state_i >= state_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= LS_S1_ONLY;
      auto_q        <= 1'b0;
      blocks_q      <= '0;
      timing_lock_q <= 1'b0;
    end else begin
      state_q       <= state_d;
      auto_q        <= auto_start_i;
      timing_lock_q <= timing_lock_i;
      if (state_d != state_q || (state_q == LS_DATA && link_up_i)) begin
        blocks_q <= '0;
      end else if (blk_start_i && partner_abreast && blocks_q != '1) begin
        blocks_q <= blocks_q + 1'b1;
      end
    end
  end

  // Keep the set offered to the partner, numbered one past the partner's live
  // set, and the offer it replaces for a fallback that is abandoned
  assign fallback_offer = fallback_q == FB_TRAIN && offer_ready;
  assign offer_withdraw = fallback_q == FB_OFFER && fallback_timeout && !fallback_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_set_q  <= '0;
      offer_taps_q <= '0;
      live_set_q   <= '0;
      live_taps_q  <= '0;
    end else if ((state_q == LS_TRAIN && state_d == LS_OFFER) || (fallback_offer && !relink)) begin
      offer_set_q  <= partner_tx_set_i + 1'b1;
      offer_taps_q <= eq_report_i.offer_taps;
      live_set_q   <= offer_set_q;
      live_taps_q  <= offer_taps_q;
    end else if (offer_withdraw) begin
      offer_set_q  <= live_set_q;
      offer_taps_q <= live_taps_q;
    end
  end

  // Load the partner's offer into the own transmitter
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q    <= 1'b0;
      load_seq_q  <= '0;
      load_set_q  <= '0;
      load_taps_q <= '0;
    end else if (load) begin
      loaded_q    <= 1'b1;
      load_seq_q  <= load_seq_q + 1'b1;
      load_set_q  <= hdr_offer_set_i;
      load_taps_q <= hdr_offer_taps_i;
    end else if (state_d == LS_S1_ONLY || retrain) begin
      loaded_q <= 1'b0;
    end
  end

  // Fall back on low link quality, retrain, offer and wait for the partner's
  // switch. An offer taken back is held until no countdown to it can arrive,
  // and a switch that the partner makes to it late is followed, and so is the
  // switch back to the live set that comes after it.
  always_comb begin
    case (fallback_q)
      FB_TRAIN: fallback_limit = train_timeout_i;
      FB_OFFER: fallback_limit = offer_timeout_i;
      default:  fallback_limit = '0;
    endcase
  end

  assign fallback_timeout = fallback_limit != '0 && fallback_blocks_q >= fallback_limit;

  // The offer step waits while the partner counts down to the offered set
  assign fallback_counts = !(fallback_q == FB_OFFER && psw_pending_i && psw_set_i == offer_set_q);
  assign fallback_start = fallback_q == FB_IDLE && state_q == LS_DATA && state_d == LS_DATA &&
      link_up_i && fallback_enable_i && quality_low_i;
  assign fallback_done = fallback_q == FB_OFFER && partner_tx_set_i == offer_set_q;
  assign hold_done = fallback_q == FB_HOLD && fallback_blocks_q >= HOLD_BLOCKS &&
      partner_tx_set_i == offer_set_q && !psw_pending_i;

  always_comb begin
    fallback_d = fallback_q;
    if (state_d != LS_DATA || !auto_start_i) begin
      fallback_d = FB_IDLE;
    end else begin
      case (fallback_q)
        FB_IDLE: begin
          if (fallback_start) fallback_d = FB_TRAIN;
        end
        FB_TRAIN: begin
          if (fallback_timeout) fallback_d = FB_IDLE;
          else if (offer_ready) fallback_d = FB_OFFER;
        end
        FB_OFFER: begin
          if (fallback_done) fallback_d = FB_IDLE;
          else if (fallback_timeout) fallback_d = FB_HOLD;
        end
        FB_HOLD: begin
          if (hold_done) fallback_d = FB_IDLE;
        end
        default: fallback_d = FB_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fallback_q        <= FB_IDLE;
      fallback_blocks_q <= '0;
    end else begin
      fallback_q <= fallback_d;
      if (fallback_d != fallback_q) begin
        fallback_blocks_q <= '0;
      end else if (blk_start_i && fallback_counts && fallback_blocks_q != '1) begin
        fallback_blocks_q <= fallback_blocks_q + 1'b1;
      end
    end
  end

  // Count relinks and completed fallbacks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cause_q          <= RELINK_NONE;
      relink_count_q   <= '0;
      fallback_count_q <= '0;
    end else begin
      if (relink) begin
        cause_q        <= cause;
        relink_count_q <= relink_count_q + 1'b1;
      end
      if (fallback_done) begin
        fallback_count_q <= fallback_count_q + 1'b1;
      end
    end
  end

  // Hold the decision-directed path from a run of failed codewords to the next
  // good codeword, or to the end of a fallback that starts meanwhile. A live
  // bank that no longer fits the channel gives mostly wrong decisions, and a
  // single error taken from them can move the phase by a symbol.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_run_q <= '0;
    end else if (cw_valid_i && !cw_failed_i) begin
      fail_run_q <= '0;
    end else if (cw_failed_i && fail_run_q != HOLD_RUN_W'(HOLD_FAILS)) begin
      fail_run_q <= fail_run_q + 1'b1;
    end
  end

  assign hold_start = cw_failed_i && fail_run_q >= HOLD_RUN_W'(HOLD_FAILS - 1) && auto_start_i &&
      fallback_enable_i && link_up_i;
  assign hold_end = (cw_valid_i && !cw_failed_i && fallback_q == FB_IDLE && fallback_d == FB_IDLE) ||
      (fallback_q != FB_IDLE && fallback_d == FB_IDLE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dd_hold_q <= 1'b0;
    end else if (state_q != LS_DATA || state_d != LS_DATA) begin
      dd_hold_q <= 1'b0;
    end else if (hold_start) begin
      dd_hold_q <= 1'b1;
    end else if (hold_end) begin
      dd_hold_q <= 1'b0;
    end
  end

  // Drive the equalizer
  always_comb begin
    eq_mode_o = EQ_MODE_FIXED;
    if (auto_start_i) begin
      case (state_q)
        LS_TRAIN, LS_OFFER: eq_mode_o = EQ_MODE_TRAIN;
        LS_DATA: begin
          if (fallback_q != FB_IDLE) eq_mode_o = EQ_MODE_FALLBACK;
          else if (partner_tx_set_i == offer_set_q) eq_mode_o = EQ_MODE_DATA;
          else eq_mode_o = EQ_MODE_TRAIN;
        end
        default: eq_mode_o = EQ_MODE_FIXED;
      endcase
    end
  end

  assign train_restart_o = train_start || (fallback_q == FB_IDLE && fallback_d == FB_TRAIN);
  // Start the decision-directed detector with the partner's precoded data
  assign dd_enable_o = state_q == LS_DATA && eq_mode_o != EQ_MODE_TRAIN;
  assign dd_hold_o = dd_hold_q && dd_enable_o;
  assign acq_restart_o = relink && !retrain;

  assign offer_valid_o = auto_start_i && (state_q == LS_OFFER || state_q == LS_DATA);
  assign offer_set_o = offer_set_q;
  assign offer_taps_o = offer_taps_q;
  assign fallback_req_o = fallback_q == FB_TRAIN || fallback_q == FB_OFFER;
  assign load_valid_o = loaded_q;
  assign load_seq_o = load_seq_q;
  assign load_set_o = load_set_q;
  assign load_taps_o = load_taps_q;

  assign state_o = state_q;
  assign fallback_o = fallback_q == FB_TRAIN || fallback_q == FB_OFFER;
  assign relink_count_o = relink_count_q;
  assign fallback_count_o = fallback_count_q;
  assign relink_cause_o = cause_q;

  `QPH_ASSERT_NEVER(a_fallback_outside_data, clk_i, rst_ni,
                    fallback_q != FB_IDLE && state_q != LS_DATA)
  `QPH_ASSERT_NEVER(a_load_outside_offer, clk_i, rst_ni,
                    load && !(state_q == LS_OFFER || state_q == LS_DATA))
  `QPH_ASSERT(
      a_no_skip_from_s1_only, clk_i, rst_ni,
      !(auto_start_i && state_q == LS_S1_ONLY) || state_d == LS_S1_ONLY || state_d == LS_TRAIN)
  `QPH_ASSERT_NEVER(a_hold_keeps_training_bank, clk_i, rst_ni,
                    fallback_q == FB_HOLD && state_d == LS_DATA && train_restart_o)
  `QPH_ASSERT_NEVER(a_hold_outside_data, clk_i, rst_ni, dd_hold_o && !dd_enable_o)
  `QPH_ASSERT_KNOWN(a_state_known, clk_i, rst_ni, {state_q, fallback_q, eq_mode_o})

endmodule
