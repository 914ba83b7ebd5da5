// PCS transmit rate adapter

`include "qph_assert.svh"

module qph_pcs_tx_adapter
  import qph_pkg::*;
  import qph_pcs_tx_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         fifo_valid_i,
    output logic         fifo_ready_o,
    input  client_word_t fifo_data_i,
    input  fill_t        fifo_fill_i,
    input  logic         fifo_flush_i,
    output logic         fifo_release_o,
    input  logic         sample_i,
    output logic         group_valid_o,
    input  logic         group_ready_i,
    output client_word_t group_o,
    output logic         idle_insert_o,
    output logic         idle_delete_o,
    output logic         frame_cut_o,
    output logic         fill_valid_o,
    output fill_t        fill_o
);

  localparam int unsigned LANE_W = $clog2(LANES);
  localparam logic [LANE_W-1:0] LAST_LANE = LANE_W'(LANES - 1);
  localparam int unsigned RUN_W = $clog2(MIN_GAP_BYTES + 1);
  localparam logic [RUN_W-1:0] GAP_FLOOR = RUN_W'(MIN_GAP_BYTES);
  localparam logic [1:0] START_CLEAR = 2'd2;
  localparam fill_t HIGH_LIMIT = SET_POINT + DEADBAND;
  localparam fill_t LOW_LIMIT = SET_POINT - DEADBAND;

  reader_mode_e              mode_q;
  reader_mode_e              mode_now;
  reader_mode_e              mode_d;
  client_word_t              hold_q;
  logic                      hold_valid_q;
  logic         [LANE_W-1:0] index_q;
  gmii_byte_t                head;
  logic                      load_hold;
  logic                      released_q;
  logic                      last_en_q;
  logic         [ LANES-1:0] lane_start;
  logic         [ LANES-1:0] lane_left;
  logic                      start_left;

  logic                      in_frame_q;
  logic         [ RUN_W-1:0] idle_run_q;
  logic         [       1:0] start_age_q;
  logic                      deleted_q;
  budget_t                   insert_budget_q;
  budget_t                   delete_budget_q;
  budget_t                   adjust;

  logic                      step;
  logic                      emit;
  logic                      filler;
  logic                      consume;
  logic                      delete;
  logic                      start;
  gmii_byte_t                emit_byte;

  gmii_byte_t   [ LANES-2:0] asm_q;
  logic         [LANE_W-1:0] lane_q;
  client_word_t              out_q;
  logic                      out_valid_q;
  logic                      group_end;

  fill_t                     fill_q;
  logic                      fill_valid_q;
  logic                      insert_q;
  logic                      delete_q;
  logic                      cut_q;

  assign head = hold_q.lane[index_q];
  assign group_end = lane_q == LAST_LANE;

  // Hold the pipeline while the finished group cannot leave
  assign step = !group_end || !out_valid_q || group_ready_i;

  // Prime again while the FIFO is flushed
  assign mode_now = fifo_flush_i ? RD_PRIME : mode_q;

  // Choose one byte operation a cycle. A deletion never follows a deletion, so
  // the output keeps half a byte a cycle against the 0.43 the line takes at
  // peak. A start waits for the second group after the previous start, so the
  // lane 0 terminate behind a frame of under 8 bytes gets a block of its own.
  always_comb begin
    mode_d  = mode_now;
    emit    = 1'b0;
    filler  = 1'b0;
    consume = 1'b0;
    delete  = 1'b0;
    if (step) begin
      case (mode_now)
        RD_PRIME: begin
          emit   = 1'b1;
          filler = 1'b1;
          if (!fifo_flush_i && fifo_fill_i >= PRIME_LEVEL) begin
            mode_d = RD_RUN;
          end
        end
        RD_DISCARD: begin
          emit   = 1'b1;
          filler = 1'b1;
          if (hold_valid_q) begin
            if (head.en) begin
              consume = 1'b1;
            end else begin
              mode_d = RD_PRIME;
            end
          end
        end
        default: begin
          if (hold_valid_q) begin
            if (in_frame_q) begin
              emit    = 1'b1;
              consume = 1'b1;
            end else if (head.en) begin
              if (idle_run_q < GAP_FLOOR || start_age_q != START_CLEAR || insert_budget_q != '0)
              begin
                emit   = 1'b1;
                filler = 1'b1;
              end else begin
                emit    = 1'b1;
                consume = 1'b1;
              end
            end else if (insert_budget_q != '0) begin
              emit   = 1'b1;
              filler = 1'b1;
            end else if (delete_budget_q != '0 && idle_run_q == GAP_FLOOR && !deleted_q) begin
              consume = 1'b1;
              delete  = 1'b1;
            end else begin
              emit    = 1'b1;
              consume = 1'b1;
            end
          end else if (!fifo_valid_i) begin
            // Cut an open frame when the FIFO runs dry and prime again
            emit   = 1'b1;
            filler = 1'b1;
            mode_d = in_frame_q ? RD_DISCARD : RD_PRIME;
          end
        end
      endcase
    end
  end

  // Form the byte sent on
  always_comb begin
    if (filler) begin
      emit_byte = in_frame_q ? ABORT_BYTE : IDLE_BYTE;
    end else if (in_frame_q || head.en) begin
      emit_byte = head;
    end else begin
      emit_byte = IDLE_BYTE;
    end
  end

  assign start = emit && emit_byte.en && !in_frame_q;

  // Refill the hold register from the FIFO
  assign load_hold = mode_now != RD_PRIME && (!hold_valid_q || (consume && index_q == LAST_LANE));
  assign fifo_ready_o = load_hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      index_q      <= '0;
    end else if (fifo_flush_i) begin
      hold_valid_q <= 1'b0;
      index_q      <= '0;
    end else if (load_hold) begin
      hold_valid_q <= fifo_valid_i;
      index_q      <= '0;
    end else if (consume) begin
      index_q <= index_q + 1'b1;
    end
  end

  // Find the frame starts of the hold register not yet sent
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_start[lane] = hold_q.lane[lane].en && !(lane == 0 ? last_en_q : hold_q.lane[lane-1].en);
      lane_left[lane]  = LANE_W'(lane) > index_q || (LANE_W'(lane) == index_q && !consume);
    end
  end

  assign start_left = |(lane_start & lane_left);

  // Release the held word once every start in it has been sent. The writer
  // counts the frames of unreleased words as lost at a flush, so a start held
  // back by a line pause, gap padding or an idle insertion is counted there.
  assign fifo_release_o = hold_valid_q && !released_q && !start_left;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q <= 1'b0;
      last_en_q  <= 1'b0;
    end else if (fifo_flush_i) begin
      released_q <= 1'b0;
      last_en_q  <= 1'b0;
    end else begin
      if (load_hold) begin
        released_q <= 1'b0;
      end else if (fifo_release_o) begin
        released_q <= 1'b1;
      end
      if (consume && index_q == LAST_LANE) begin
        last_en_q <= head.en;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_hold && fifo_valid_i) begin
      hold_q <= fifo_data_i;
    end
  end

  // Track the frame and the gap on the output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q      <= RD_PRIME;
      in_frame_q  <= 1'b0;
      idle_run_q  <= GAP_FLOOR;
      start_age_q <= START_CLEAR;
      deleted_q   <= 1'b0;
    end else begin
      mode_q <= mode_d;
      if (step) begin
        deleted_q <= delete;
      end
      if (emit) begin
        in_frame_q <= emit_byte.en;
        if (emit_byte.en) begin
          idle_run_q <= '0;
        end else if (idle_run_q != GAP_FLOOR) begin
          idle_run_q <= idle_run_q + 1'b1;
        end
        if (start) begin
          start_age_q <= group_end ? 2'd1 : 2'd0;
        end else if (group_end && start_age_q != START_CLEAR) begin
          start_age_q <= start_age_q + 1'b1;
        end
      end
    end
  end

  // Assemble groups of eight bytes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_q      <= '0;
      out_valid_q <= 1'b0;
    end else begin
      if (emit) begin
        lane_q <= lane_q + 1'b1;
      end
      if (emit && group_end) begin
        out_valid_q <= 1'b1;
      end else if (group_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit && !group_end) begin
      asm_q[lane_q] <= emit_byte;
    end
    if (emit && group_end) begin
      out_q.lane <= {emit_byte, asm_q};
    end
  end

  assign group_valid_o = out_valid_q;
  assign group_o = out_q;

  // Sample the fill at the first point of a data sub-block
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q       <= '0;
      fill_valid_q <= 1'b0;
    end else begin
      fill_valid_q <= sample_i;
      if (sample_i) begin
        fill_q <= fifo_fill_i;
      end
    end
  end

  // Size the correction outside the dead band
  always_comb begin
    fill_t excess;
    if (fill_q > HIGH_LIMIT) begin
      excess = fill_q - HIGH_LIMIT;
    end else if (fill_q < LOW_LIMIT) begin
      excess = LOW_LIMIT - fill_q;
    end else begin
      excess = '0;
    end
    if (int'(excess) * LANES > MAX_ADJUST) begin
      adjust = budget_t'(MAX_ADJUST);
    end else begin
      adjust = budget_t'(int'(excess) * LANES);
    end
  end

  // Load the budget at each sample, spend it in gaps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      insert_budget_q <= '0;
      delete_budget_q <= '0;
    end else if (mode_now != RD_RUN) begin
      insert_budget_q <= '0;
      delete_budget_q <= '0;
    end else if (fill_valid_q) begin
      insert_budget_q <= fill_q < LOW_LIMIT ? adjust : '0;
      delete_budget_q <= fill_q > HIGH_LIMIT ? adjust : '0;
    end else begin
      if (emit && filler && insert_budget_q != '0) begin
        insert_budget_q <= insert_budget_q - 1'b1;
      end
      if (delete) begin
        delete_budget_q <= delete_budget_q - 1'b1;
      end
    end
  end

  // Report events one cycle late
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      insert_q <= 1'b0;
      delete_q <= 1'b0;
      cut_q    <= 1'b0;
    end else begin
      insert_q <= emit && filler;
      delete_q <= delete;
      cut_q    <= emit && filler && in_frame_q;
    end
  end

  assign idle_insert_o = insert_q;
  assign idle_delete_o = delete_q;
  assign frame_cut_o = cut_q;
  assign fill_valid_o = fill_valid_q;
  assign fill_o = fill_q;

  // Handshakes, gap floor and budgets
  `QPH_ASSERT(a_group_hold, clk_i, rst_ni,
              group_valid_o && !group_ready_i |=> group_valid_o && $stable(group_o))
  `QPH_ASSERT(a_fifo_pop, clk_i, rst_ni, fifo_ready_o |-> mode_now != RD_PRIME)
  `QPH_ASSERT(a_gap_floor, clk_i, rst_ni, start |-> idle_run_q == GAP_FLOOR)
  `QPH_ASSERT(a_delete_in_gap, clk_i, rst_ni,
              delete |-> !in_frame_q && !head.en && idle_run_q == GAP_FLOOR)
  `QPH_ASSERT_NEVER(a_budget_sign, clk_i, rst_ni, insert_budget_q != '0 && delete_budget_q != '0)
  `QPH_ASSERT_NEVER(a_consume_empty, clk_i, rst_ni, consume && !hold_valid_q)
  `QPH_ASSERT(a_release_before_load, clk_i, rst_ni,
              load_hold && hold_valid_q |-> released_q || fifo_release_o)
  `QPH_ASSERT_KNOWN(a_group_known, clk_i, rst_ni, group_valid_o ? group_o : '0)

endmodule
