// PCS transmit client writer

`include "qph_assert.svh"

module qph_pcs_tx_writer
  import qph_pkg::*;
  import qph_pcs_tx_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic         [7:0] gmii_txd_i,
    input  logic               gmii_tx_en_i,
    input  logic               gmii_tx_er_i,
    input  logic               link_up_i,
    output logic               word_valid_o,
    input  logic               word_ready_i,
    output client_word_t       word_o,
    input  fill_t              fill_i,
    input  logic               flush_i,
    output logic               frame_drop_o,
    output logic               frame_cut_o
);

  localparam int unsigned LANE_W = $clog2(LANES);
  localparam logic [LANE_W-1:0] LAST_LANE = LANE_W'(LANES - 1);

  writer_state_e              state_q;
  writer_state_e              state_d;
  logic          [LANE_W-1:0] lane_q;
  gmii_byte_t    [ LANES-2:0] held_q;
  logic                       down_q;
  logic                       abort_q;
  logic                       abort_d;
  logic                       word_cut_q;
  logic                       word_cut_d;
  logic                       drop_d;
  logic                       cut_d;
  logic                       drop_q;
  logic                       cut_q;
  gmii_byte_t                 lane_byte;
  gmii_byte_t                 client_byte;
  logic                       start_ok;
  logic                       word_end;
  logic                       word_lost;
  logic                       word_live;
  logic                       word_marked;
  client_word_t               word;

  assign client_byte = '{data: gmii_txd_i, en: 1'b1, er: gmii_tx_er_i};
  assign start_ok = link_up_i && word_ready_i && !abort_q;
  assign word_end = lane_q == LAST_LANE;

  // Follow the frame and choose the byte for this lane
  always_comb begin
    state_d = state_q;
    lane_byte = IDLE_BYTE;
    drop_d = 1'b0;
    cut_d = 1'b0;
    case (state_q)
      WR_GAP: begin
        if (gmii_tx_en_i) begin
          if (start_ok) begin
            state_d   = WR_PASS;
            lane_byte = client_byte;
          end else begin
            state_d = WR_DROP;
            drop_d  = 1'b1;
          end
        end
      end
      WR_PASS: begin
        if (!gmii_tx_en_i) begin
          state_d = WR_GAP;
        end else if (link_up_i) begin
          lane_byte = client_byte;
        end else begin
          state_d = WR_DROP;
          lane_byte = ABORT_BYTE;
          cut_d = 1'b1;
        end
      end
      default: begin
        if (!gmii_tx_en_i) begin
          state_d = WR_GAP;
        end
      end
    endcase
  end

  // Assemble the word, lane 0 carries a pending abort mark
  always_comb begin
    word.lane = {lane_byte, held_q};
    if (abort_q) begin
      word.lane[0] = ABORT_BYTE;
    end
  end

  always_comb begin
    word_live   = 1'b0;
    word_marked = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      word_live   = word_live | word.lane[lane].en;
      word_marked = word_marked | (!word.lane[lane].en && word.lane[lane].er);
    end
  end

  // Write only when the FIFO takes the word, a word refused is lost
  assign word_valid_o = word_end && word_ready_i;
  assign word_o = word;
  assign word_lost = word_end && !word_ready_i;

  // A word lost to a full FIFO cuts the frame, and the next word written
  // carries the abort mark so that the reader ends it on the line. A flush
  // needs no mark because it also empties the reader.
  always_comb begin
    abort_d = abort_q;
    word_cut_d = word_cut_q || cut_d;
    if (word_end) begin
      word_cut_d = 1'b0;
      abort_d = word_lost && !down_q && (abort_q || word_live || word_marked);
    end
    if (flush_i) begin
      abort_d = 1'b0;
    end
  end

  // Track a FIFO that is down rather than full
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      down_q <= 1'b1;
    end else if (flush_i) begin
      down_q <= 1'b1;
    end else if (word_ready_i) begin
      down_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= WR_GAP;
      lane_q     <= '0;
      abort_q    <= 1'b0;
      word_cut_q <= 1'b0;
      drop_q     <= 1'b0;
      cut_q      <= 1'b0;
    end else begin
      state_q    <= word_lost && state_d == WR_PASS ? WR_DROP : state_d;
      lane_q     <= lane_q + 1'b1;
      abort_q    <= abort_d;
      word_cut_q <= word_cut_d;
      drop_q     <= drop_d;
      cut_q      <= cut_d || (word_lost && word_live && !(word_cut_q || cut_d));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!word_end) begin
      held_q[lane_q] <= lane_byte;
    end
  end

  assign frame_drop_o = drop_q;
  assign frame_cut_o  = cut_q;

  // Handshake and level checks
  `QPH_ASSERT(a_word_ready, clk_i, rst_ni, word_valid_o |-> word_ready_i)
  `QPH_ASSERT(a_full_fill, clk_i, rst_ni,
              !word_ready_i && !down_q |-> fill_i == fill_t'(FIFO_DEPTH))
  `QPH_ASSERT_NEVER(a_abort_lane_idle, clk_i, rst_ni, abort_q && lane_q == '0 && lane_byte.en)
  `QPH_ASSERT_KNOWN(a_word_known, clk_i, rst_ni, word_valid_o ? word_o : '0)

endmodule
