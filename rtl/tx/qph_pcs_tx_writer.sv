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
    input  fill_t              unreleased_i,
    input  logic               flush_i,
    input  logic               stop_i,
    output drop_count_t        frame_drop_o,
    output logic               frame_cut_o
);

  localparam int unsigned LANE_W = $clog2(LANES);
  localparam logic [LANE_W-1:0] LAST_LANE = LANE_W'(LANES - 1);

  writer_state_e                  state_q;
  writer_state_e                  state_d;
  logic          [    LANE_W-1:0] lane_q;
  gmii_byte_t    [     LANES-2:0] held_q;
  logic                           down_q;
  logic                           abort_q;
  logic                           abort_d;
  logic                           word_cut_q;
  logic                           word_cut_d;
  logic                           drop_d;
  logic                           cut_d;
  drop_count_t                    drop_q;
  logic                           cut_q;
  gmii_byte_t                     lane_byte;
  gmii_byte_t                     client_byte;
  logic                           start_ok;
  logic                           word_end;
  logic                           word_lost;
  logic                           word_live;
  logic                           word_marked;
  client_word_t                   word;

  // Frames wholly in the FIFO and not yet read
  logic          [     MARKS-1:0] start_q;
  logic          [     MARKS-1:0] whole_q;
  logic          [     MARKS-1:0] unread;
  index_t                         wr_index_q;
  index_t                         open_index_q;
  logic                           open_written_q;
  logic                           start_acc_q;
  logic                           end_old_acc_q;
  logic                           runt_acc_q;
  logic                           start_here;
  logic                           end_here;
  logic                           start_now;
  logic                           end_old_now;
  logic                           runt_now;
  logic                           open_after;
  drop_count_t                    whole_count_d;
  drop_count_t                    whole_count_q;
  drop_count_t                    flush_count;
  logic                           stop_q;
  logic                           stop_first;
  logic                           stop_last;
  logic                           open_unread;
  logic                           done_unread;
  logic                           whole_unread_q;
  logic                           open_cut;
  logic                           late_cut;
  logic                           late_drop;
  logic                           en_q;

  assign client_byte = '{data: gmii_txd_i, en: 1'b1, er: gmii_tx_er_i};
  assign start_ok = link_up_i && word_ready_i && !abort_q;
  assign word_end = lane_q == LAST_LANE;

  // Sample the enable in reset too, because a frame starts where it rises.
  // The rest of a run that is open when the reset ends is then neither written
  // nor counted as dropped.
  always_ff @(posedge clk_i) begin
    en_q <= gmii_tx_en_i;
  end

  // Follow the frame and choose the byte for this lane
  always_comb begin
    state_d = state_q;
    lane_byte = IDLE_BYTE;
    drop_d = 1'b0;
    cut_d = 1'b0;
    case (state_q)
      WR_GAP: begin
        if (gmii_tx_en_i && en_q) begin
          state_d = WR_DROP;
        end else if (gmii_tx_en_i) begin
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

  // Follow frame starts and ends through the word being assembled
  assign start_here = state_q == WR_GAP && gmii_tx_en_i && !en_q && start_ok;
  assign end_here = state_q == WR_PASS && !gmii_tx_en_i;
  assign start_now = start_acc_q || start_here;
  assign end_old_now = end_old_acc_q || (end_here && !start_acc_q);
  assign runt_now = runt_acc_q || (end_here && start_acc_q);
  assign open_after = state_d == WR_PASS && !word_lost;

  // Count the frames whose first word and end are written and unread. A word
  // stays unread until the reader releases it, which it does only once every
  // frame start in it has been sent, so the marks reach past the FIFO depth.
  always_comb begin
    index_t distance;
    for (int i = 0; i < MARKS; i++) begin
      distance  = wr_index_q - index_t'(1) - index_t'(i);
      unread[i] = FILL_W'(distance) < unreleased_i;
    end
    whole_count_d = '0;
    if (!down_q && !flush_i) begin
      for (int i = 0; i < MARKS; i++) begin
        whole_count_d = whole_count_d + drop_count_t'(start_q[i] && whole_q[i] && unread[i]);
      end
    end
  end

  // Find the frames of this word that the reader has not taken
  assign open_unread = open_written_q && unread[open_index_q];
  assign done_unread = (end_old_now && open_unread) || runt_now;
  assign open_cut = open_after && (start_now || open_unread);

  // Settle every frame at the first cycle of a client reset request, because
  // counts made in the last cycle before the reset are cleared with it. Whole
  // frames are dropped, even with their last word still unwritten, and the
  // frame still being written is cut. A frame that starts in the last cycle
  // is counted at once on the outputs.
  assign stop_first = stop_i && !stop_q;
  assign stop_last = stop_i && stop_q;
  assign late_cut = stop_last && start_here;
  assign late_drop = stop_last && drop_d;

  always_comb begin
    flush_count = '0;
    if (stop_first) begin
      flush_count = whole_count_q + drop_count_t'(whole_unread_q) + drop_count_t'(done_unread);
    end else if (flush_i) begin
      flush_count = whole_count_q + drop_count_t'(whole_unread_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
      whole_q <= '0;
      wr_index_q <= '0;
      open_index_q <= '0;
      open_written_q <= 1'b0;
      start_acc_q <= 1'b0;
      end_old_acc_q <= 1'b0;
      runt_acc_q <= 1'b0;
      whole_count_q <= '0;
      whole_unread_q <= 1'b0;
      stop_q <= 1'b0;
    end else begin
      whole_count_q <= whole_count_d;
      whole_unread_q <= word_valid_o && done_unread && !down_q && !flush_i;
      stop_q <= stop_i;
      if (word_end) begin
        start_acc_q   <= 1'b0;
        end_old_acc_q <= 1'b0;
        runt_acc_q    <= 1'b0;
      end else begin
        start_acc_q   <= start_now;
        end_old_acc_q <= end_old_now;
        runt_acc_q    <= runt_now;
      end

      if (flush_i || down_q) begin
        start_q <= '0;
        whole_q <= '0;
        wr_index_q <= '0;
        open_written_q <= 1'b0;
      end else if (word_valid_o) begin
        start_q[wr_index_q] <= start_now;
        whole_q[wr_index_q] <= runt_now && !open_after;
        if (end_old_now && open_written_q) begin
          whole_q[open_index_q] <= 1'b1;
        end
        wr_index_q <= wr_index_q + index_t'(1);
        if (start_now && open_after) begin
          open_index_q   <= wr_index_q;
          open_written_q <= 1'b1;
        end else if (!open_after) begin
          open_written_q <= 1'b0;
        end
      end else if (cut_d || (word_lost && state_d == WR_PASS)) begin
        open_written_q <= 1'b0;
      end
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
      drop_q     <= '0;
      cut_q      <= 1'b0;
    end else begin
      state_q    <= word_lost && state_d == WR_PASS ? WR_DROP : state_d;
      lane_q     <= lane_q + 1'b1;
      abort_q    <= abort_d;
      word_cut_q <= word_cut_d;
      drop_q     <= drop_count_t'(drop_d && !stop_last) + flush_count;
      cut_q      <= !stop_last && (cut_d || (word_lost && word_live && !(word_cut_q || cut_d))
                                   || (stop_first && open_cut));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!word_end) begin
      held_q[lane_q] <= lane_byte;
    end
  end

  assign frame_drop_o = drop_q + drop_count_t'(late_drop);
  assign frame_cut_o  = cut_q || late_cut;

  // Handshake and level checks
  `QPH_ASSERT(a_word_ready, clk_i, rst_ni, word_valid_o |-> word_ready_i)
  `QPH_ASSERT(a_full_fill, clk_i, rst_ni,
              !word_ready_i && !down_q |-> fill_i == fill_t'(FIFO_DEPTH))
  `QPH_ASSERT_NEVER(a_abort_lane_idle, clk_i, rst_ni, abort_q && lane_q == '0 && lane_byte.en)
  `QPH_ASSERT_KNOWN(a_word_known, clk_i, rst_ni, word_valid_o ? word_o : '0)
  `QPH_ASSERT_NEVER(a_whole_count_range, clk_i, rst_ni,
                    whole_count_q > drop_count_t'(FIFO_DEPTH + 2))

endmodule
