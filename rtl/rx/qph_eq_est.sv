// Channel estimate from the S2 pilots

module qph_eq_est
  import qph_pkg::*;
  import qph_eq_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      sym_valid_i,
    input  rx_tag_t                   tag_i,
    input  logic                      pilots_i,
    input  logic                      pilot_negative_i,
    input  adc_word_t  [NUM_TAPS-1:0] window_i,
    input  shift_t                    shift_i,
    output logic                      valid_o,
    output lag_value_t                main_lag_o,
    output est_regs_t                 taps_o
);

  `include "qph_assert.svh"

  localparam int unsigned FIRST_SYM = 20;
  localparam int unsigned LAST_SYM = GUARD_LEN + PILOT_LEN - 1;
  localparam int unsigned COUNT_W = $clog2(NUM_S2 + 1);
  localparam int unsigned INDEX_W = $clog2(NUM_TAPS);
  localparam int unsigned SCALED_W = EST_W + (1 << SHIFT_W) - 1;
  localparam int unsigned REG_SHIFT = EST_W - REG_W;

  typedef enum logic [1:0] {
    EST_IDLE  = 2'd0,
    EST_PEAK  = 2'd1,
    EST_FIRST = 2'd2
  } est_state_e;

  typedef logic [EST_W-1:0] magnitude_t;

  logic use_sym;
  logic s2_done;
  logic at_start;
  est_sum_t [NUM_TAPS-1:0] sum_q;
  logic [COUNT_W-1:0] count_q;

  est_state_e state_q;
  est_sum_t [NUM_TAPS-1:0] found_q;
  logic [INDEX_W-1:0] index_q;
  logic [INDEX_W-1:0] peak_q;
  magnitude_t best_q;
  magnitude_t magnitude;
  logic [SCALED_W-1:0] scaled;
  logic hit;
  logic [INDEX_W:0] span;

  logic valid_q;
  lag_value_t main_lag_q;
  est_regs_t taps_q;

  // Pick the pilots whose lags all stay in the S2 sub-block. Skip a sub-block
  // that the partner did not send, so that a block with one never completes.
  assign use_sym = sym_valid_i && pilots_i && tag_i.kind == SB_S2 && tag_i.sym >= sym_index_t'(FIRST_SYM)
      && tag_i.sym <= sym_index_t'(LAST_SYM);
  assign s2_done = sym_valid_i && pilots_i && tag_i.kind == SB_S2 && tag_i.sym == sym_index_t'(LAST_SYM);
  assign at_start = sym_valid_i && tag_i.blk_start;

  // Correlate at 16 lags
  // Start again when block timing breaks, because a block after a restart may
  // bring more S2 sub-blocks before its first block start.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q   <= '0;
      count_q <= '0;
    end else if (at_start || !sym_valid_i) begin
      sum_q   <= '0;
      count_q <= '0;
    end else begin
      if (use_sym) begin
        for (int k = 0; k < NUM_TAPS; k++) begin
          sum_q[k] <= pilot_negative_i ? sum_q[k] - est_sum_t'(window_i[k])
              : sum_q[k] + est_sum_t'(window_i[k]);
        end
      end
      if (s2_done) begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  // Find the peak, then the first tap above the threshold, one lag a cycle
  assign magnitude = found_q[index_q][EST_W-1] ? magnitude_t'(-found_q[index_q])
      : magnitude_t'(found_q[index_q]);
  assign scaled = SCALED_W'(magnitude) << shift_i;
  assign hit = scaled >= SCALED_W'(best_q);
  assign span = {1'b0, peak_q} - {1'b0, index_q} + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= EST_IDLE;
      index_q <= '0;
      peak_q <= '0;
      best_q <= '0;
      valid_q <= 1'b0;
      main_lag_q <= '0;
      taps_q <= '0;
    end else begin
      case (state_q)
        EST_IDLE: begin
          if (at_start && count_q == COUNT_W'(NUM_S2)) begin
            state_q <= EST_PEAK;
            index_q <= '0;
            peak_q  <= '0;
            best_q  <= '0;
          end
        end
        EST_PEAK: begin
          if (magnitude > best_q) begin
            best_q <= magnitude;
            peak_q <= index_q;
          end
          index_q <= index_q + 1'b1;
          if (index_q == INDEX_W'(NUM_TAPS - 1)) begin
            state_q <= EST_FIRST;
          end
        end
        EST_FIRST: begin
          index_q <= index_q + 1'b1;
          if (hit || index_q == peak_q) begin
            state_q <= EST_IDLE;
            valid_q <= 1'b1;
            main_lag_q <= span > (INDEX_W + 1)'(15) ? lag_value_t'(15) : lag_value_t'(span);
            for (int k = 0; k < NUM_TAPS; k++) begin
              taps_q[k] <= found_q[k][EST_W-1:REG_SHIFT];
            end
          end
        end
        default: state_q <= EST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == EST_IDLE && at_start) begin
      found_q <= sum_q;
    end
  end

  assign valid_o = valid_q;
  assign main_lag_o = main_lag_q;
  assign taps_o = taps_q;

  `QPH_ASSERT_NEVER(a_count_range, clk_i, rst_ni, count_q > COUNT_W'(NUM_S2))
  `QPH_ASSERT_NEVER(a_start_while_busy, clk_i, rst_ni, at_start && state_q != EST_IDLE)

endmodule
