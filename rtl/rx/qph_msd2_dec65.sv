// 64B/65B block decoder

`include "qph_assert.svh"

module qph_msd2_dec65
  import qph_pkg::*;
  import qph_msd2_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    // Aligned blocks
    input  logic         blk_valid_i,
    input  blk65_t       blk_i,
    input  logic         blk_err_i,
    input  logic         blk_lost_i,
    input  logic         blk_cut_i,
    input  logic         sb_start_i,
    input  logic         sb_end_i,
    // Decoded groups
    output logic         word_valid_o,
    output client_word_t word_o,
    output logic         word_start_o,
    output logic         sb_start_o,
    output logic         sb_end_o,
    // Status
    output count_t       blk_err_count_o
);

  // Classify stage
  ctrl_type_t   type_byte;
  logic         parity_ok;
  blk_class_e   class_d;
  logic         class_valid_q;
  blk_class_e   class_q;
  lane_idx_t    lane_q;
  logic         bad_q;
  lane_bytes_t  data_q;
  lane_bytes_t  start_data_q;
  sb_marks_t    class_marks_q;
  logic         class_cut_q;
  logic         close_q;

  // Group stage
  logic         in_frame_q;
  logic         in_frame_d;
  logic         hunt_q;
  logic         hunt_d;
  client_word_t word_d;
  logic         mark_prev;
  logic         cut_prev;
  logic         blk_bad;
  client_word_t held_q;
  client_word_t held_marked;
  logic         held_valid_q;
  logic         held_start_q;
  logic         word_valid_q;
  client_word_t word_q;
  logic         word_start_q;
  sb_marks_t    word_marks_q;
  count_t       blk_err_count_q;

  // Check the control flag and the type byte
  assign type_byte = ctrl_type_t'(blk_i.payload[7:0]);
  assign parity_ok = ~^type_byte;

  always_comb begin
    if (blk_lost_i) begin
      class_d = BC_LOST;
    end else if (blk_err_i) begin
      class_d = BC_ERROR;
    end else if (!blk_i.ctrl) begin
      class_d = BC_DATA;
    end else if (!parity_ok) begin
      class_d = BC_ERROR;
    end else begin
      case (type_byte.kind)
        CK_IDLE:  class_d = BC_IDLE;
        CK_START: class_d = BC_START;
        CK_TERM:  class_d = BC_TERM;
        default:  class_d = BC_ERROR;
      endcase
    end
  end

  // Line the payload bytes up with their lanes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      class_valid_q <= 1'b0;
      class_q <= BC_IDLE;
      lane_q <= '0;
      bad_q <= 1'b0;
      data_q <= '0;
      start_data_q <= '0;
      class_marks_q <= '0;
      class_cut_q <= 1'b0;
    end else begin
      class_valid_q <= blk_valid_i;
      class_cut_q   <= blk_cut_i;
      class_marks_q <= '{sb_end: sb_end_i, sb_start: sb_start_i};
      if (blk_valid_i) begin
        class_q <= class_d;
        lane_q <= type_byte.lane;
        bad_q <= type_byte.bad;
        data_q <= blk_i.ctrl ? {8'h00, blk_i.payload[LANES*8-1:8]} : blk_i.payload;
        start_data_q <= {blk_i.payload[LANES*8-1:8], 8'h00} << (8 * type_byte.lane);
      end
    end
  end

  // Build the group and follow the frame
  always_comb begin
    word_d = '0;
    in_frame_d = in_frame_q;
    hunt_d = hunt_q;
    mark_prev = 1'b0;
    cut_prev = 1'b0;
    blk_bad = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      word_d.lane[lane] = IDLE_BYTE;
    end
    case (class_q)
      BC_DATA: begin
        if (in_frame_q) begin
          for (int lane = 0; lane < LANES; lane++) begin
            word_d.lane[lane] = '{data: data_q[8*lane+:8], en: 1'b1, er: 1'b0};
          end
        end else begin
          blk_bad = 1'b1;
          for (int lane = 0; lane < LANES; lane++) begin
            word_d.lane[lane] = FALSE_CARRIER_BYTE;
          end
        end
      end
      BC_IDLE: begin
        // An idle block inside a frame ends the frame with an error
        mark_prev = in_frame_q;
        blk_bad = in_frame_q;
        in_frame_d = 1'b0;
      end
      BC_LOST: begin
        // End the frame at the first lost block and hunt for the next start
        mark_prev = in_frame_q;
        blk_bad = 1'b1;
        in_frame_d = 1'b0;
        hunt_d = 1'b1;
      end
      BC_START: begin
        mark_prev = in_frame_q;
        hunt_d = 1'b0;
        cut_prev = in_frame_q && lane_q == '0;
        blk_bad = in_frame_q;
        in_frame_d = 1'b1;
        for (int lane = 0; lane < LANES; lane++) begin
          if (LANE_W'(lane) == lane_q) begin
            word_d.lane[lane] = '{data: GMII_PREAMBLE, en: 1'b1, er: bad_q};
          end else if (LANE_W'(lane) > lane_q) begin
            word_d.lane[lane] = '{data: start_data_q[8*lane+:8], en: 1'b1, er: bad_q};
          end
        end
      end
      BC_TERM: begin
        if (in_frame_q) begin
          mark_prev  = bad_q && lane_q == '0;
          in_frame_d = 1'b0;
          for (int lane = 0; lane < LANES; lane++) begin
            if (LANE_W'(lane) < lane_q) begin
              word_d.lane[lane] = '{data: data_q[8*lane+:8], en: 1'b1, er: bad_q};
            end
          end
        end else begin
          blk_bad = 1'b1;
          for (int lane = 0; lane < LANES; lane++) begin
            word_d.lane[lane] = FALSE_CARRIER_BYTE;
          end
        end
      end
      default: begin
        blk_bad = 1'b1;
        for (int lane = 0; lane < LANES; lane++) begin
          word_d.lane[lane] = in_frame_q ? FRAME_ERROR_BYTE : FALSE_CARRIER_BYTE;
        end
      end
    endcase

    // Send idle bytes instead of the rest of a lost frame or false carrier
    if (hunt_q && class_q != BC_START) begin
      for (int lane = 0; lane < LANES; lane++) begin
        word_d.lane[lane] = IDLE_BYTE;
      end
    end
  end

  // A start in lane 0 inside a frame leaves no idle byte between the frames,
  // so the last byte of the old frame is dropped and the one before it marked
  always_comb begin
    held_marked = held_q;
    held_marked.lane[LANES-1].er = held_q.lane[LANES-1].er || mark_prev;
    if (cut_prev) begin
      held_marked.lane[LANES-1] = IDLE_BYTE;
      held_marked.lane[LANES-2].er = held_q.lane[LANES-2].er || held_q.lane[LANES-2].en;
    end
  end

  // Hold each group for one block, so that a later block can still mark the
  // end of its frame bad
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q <= 1'b0;
      hunt_q <= 1'b0;
      held_q <= '0;
      held_valid_q <= 1'b0;
      held_start_q <= 1'b0;
      word_valid_q <= 1'b0;
      word_q <= '0;
      word_start_q <= 1'b0;
      word_marks_q <= '0;
      close_q <= 1'b0;
      blk_err_count_q <= '0;
    end else begin
      word_valid_q <= class_valid_q && held_valid_q;
      word_marks_q <= class_marks_q;
      if (class_valid_q) begin
        in_frame_q <= in_frame_d;
        hunt_q <= hunt_d;
        held_q <= word_d;
        held_valid_q <= 1'b1;
        held_start_q <= class_q == BC_START;
        word_q <= held_marked;
        word_start_q <= held_start_q;
        if (blk_bad) begin
          blk_err_count_q <= blk_err_count_q + count_t'(1);
        end
      end else if (class_cut_q) begin
        // Close the stream at a break: the held group leaves at once, and a
        // frame still open gets an error on its last byte and an idle group
        // after it, so that the client port ends the frame
        in_frame_q <= 1'b0;
        held_valid_q <= 1'b0;
        close_q <= in_frame_q;
        word_valid_q <= held_valid_q;
        word_q <= held_q;
        word_q.lane[LANES-1].er <= held_q.lane[LANES-1].er || in_frame_q;
        word_start_q <= held_start_q;
      end else if (close_q) begin
        close_q <= 1'b0;
        word_valid_q <= 1'b1;
        word_start_q <= 1'b0;
        for (int lane = 0; lane < LANES; lane++) begin
          word_q.lane[lane] <= IDLE_BYTE;
        end
      end
    end
  end

  assign word_valid_o = word_valid_q;
  assign word_o = word_q;
  assign word_start_o = word_start_q;
  assign sb_start_o = word_marks_q.sb_start;
  assign sb_end_o = word_marks_q.sb_end;
  assign blk_err_count_o = blk_err_count_q;

  // A frame still open after the held group ends in its last lane
  `QPH_ASSERT(a_mark_in_frame, clk_i, rst_ni,
              class_valid_q && mark_prev |-> held_valid_q && held_q.lane[LANES-1].en)
  `QPH_ASSERT(a_frame_tail, clk_i, rst_ni,
              class_valid_q && in_frame_q && held_valid_q |-> held_q.lane[LANES-1].en)
  `QPH_ASSERT_KNOWN(a_blk_known, clk_i, rst_ni, blk_valid_i ? blk_i : '0)
  `QPH_ASSERT_NEVER(a_hunt_out_of_frame, clk_i, rst_ni, hunt_q && in_frame_q)
  `QPH_ASSERT_NEVER(a_cut_with_block, clk_i, rst_ni, (class_cut_q || close_q) && class_valid_q)

endmodule
