// Elastic buffer reader and GMII serializer

`include "qph_assert.svh"

module qph_msd2_client
  import qph_pkg::*;
  import qph_msd2_pkg::*;
#(
    parameter int unsigned START_FILL = EBUF_START_FILL
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              stop_i,
    // Elastic buffer read side
    input  logic              rd_valid_i,
    output logic              rd_ready_o,
    input  ebuf_entry_t       rd_data_i,
    input  fill_t             rd_fill_i,
    input  logic              rd_flushed_i,
    // GMII receive
    output logic        [7:0] gmii_rxd_o,
    output logic              gmii_rx_dv_o,
    output logic              gmii_rx_er_o,
    // Reader running, and the phase generation it started on
    output logic              run_o,
    output logic              run_gen_o,
    // Status
    output count_t            idle_insert_count_o,
    output count_t            idle_delete_count_o,
    output count_t            ebuf_bad_frame_count_o
);

  localparam int unsigned POS_W = $clog2(LANES);
  localparam int unsigned GAP_W = 4;
  localparam logic [POS_W-1:0] LAST_LANE = POS_W'(LANES - 1);
  localparam logic [GAP_W-1:0] GAP_MAX = '1;

  reader_mode_e             mode_q;
  client_word_t             cur_q;
  logic                     cur_valid_q;
  logic                     cur_lost_q;
  client_word_t             nxt_q;
  logic                     nxt_valid_q;
  logic                     nxt_lost_q;
  logic         [POS_W-1:0] pos_q;
  pending_t                 pending_q;
  logic         [GAP_W-1:0] gap_q;
  gmii_byte_t               out_q;
  logic                     marked_q;
  logic                     run_q;
  logic                     run_gen_q;
  count_t                   insert_count_q;
  count_t                   delete_count_q;
  count_t                   bad_frame_count_q;

  gmii_byte_t               byte_here;
  gmii_byte_t               byte_after;
  logic                     after_ok;
  logic                     here_idle;
  logic                     running;
  logic                     insert;
  logic                     delete;
  logic         [  POS_W:0] pos_sum;
  logic                     wrap;
  logic                     pop;
  logic                     cut;
  logic                     stop_cut;
  logic                     last_lane;
  logic                     lost_mark;
  logic                     xrun_mark;
  gmii_byte_t               out_d;
  pending_t                 adj_bytes;
  logic                     gen_change;
  logic                     refill;
  logic                     start;

  // Bytes at the read position and behind it
  assign byte_here = cur_q.lane[pos_q];
  assign byte_after = pos_q == LAST_LANE ? nxt_q.lane[0] : cur_q.lane[pos_q+POS_W'(1)];
  assign after_ok = pos_q != LAST_LANE || nxt_valid_q;
  assign here_idle = cur_valid_q && !byte_here.en && !byte_here.er;

  // Insert or delete idle bytes only inside a gap, and delete only once the
  // gap already holds its minimum length
  assign running = mode_q == RD_RUN && !rd_flushed_i && !stop_i;
  assign insert = running && here_idle && pending_q < 0;
  assign delete = running && here_idle && pending_q > 0 &&
      gap_q >= GAP_W'(MIN_GAP_BYTES) && after_ok;

  // Advance through the two-entry window
  always_comb begin
    pos_sum = {1'b0, pos_q};
    if (cur_valid_q && !insert) begin
      pos_sum = pos_sum + (delete ? (POS_W + 1)'(2) : (POS_W + 1)'(1));
    end
  end

  assign wrap = cur_valid_q && pos_sum[POS_W];
  assign cut = mode_q == RD_RUN && rd_flushed_i && out_q.en;

  // End a frame with an error byte ahead of a client reset, unless its last
  // byte already carries the mark
  assign stop_cut = stop_i && out_q.en && !out_q.er;

  // Stop at the first entry of a new phase generation, and once the window
  // has run out refill to the start level as after a flush. The writer found
  // a new phase at a block start after a break, so the refill lands the fill
  // on the set point again without waiting for the rate command.
  assign gen_change = rd_valid_i && rd_data_i.gen != run_gen_q;
  assign refill = running && gen_change && !cur_valid_q;
  assign start = !rd_flushed_i && !stop_i && rd_fill_i >= FILL_W'(START_FILL);
  assign rd_ready_o = running && (!cur_valid_q || !nxt_valid_q) && !gen_change;
  assign pop = rd_ready_o && rd_valid_i;

  // Mark a frame that runs into or out of a lost entry
  assign last_lane = pos_q == LAST_LANE && !delete || pos_q == LAST_LANE - POS_W'(1) && delete;
  assign lost_mark = cur_valid_q && !insert &&
      (pos_q == '0 && !delete && cur_lost_q ||
       pos_q == LAST_LANE && delete && nxt_lost_q ||
       last_lane && nxt_valid_q && nxt_lost_q);

  // Choose the byte to send
  always_comb begin
    if (!running) begin
      out_d = cut || stop_cut ? FRAME_ERROR_BYTE : IDLE_BYTE;
    end else if (!cur_valid_q) begin
      out_d = out_q.en ? FRAME_ERROR_BYTE : IDLE_BYTE;
    end else if (insert) begin
      out_d = IDLE_BYTE;
    end else begin
      out_d = delete ? byte_after : byte_here;
      out_d.er = out_d.er || out_d.en && lost_mark;
    end
  end

  // Frame bytes marked because of an empty buffer or a lost entry
  assign xrun_mark = running && out_d.en && (!cur_valid_q || lost_mark);

  // Rate command of a new entry, in bytes
  assign adj_bytes = pending_t'(rd_data_i.adj) <<< 3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= RD_WAIT;
      cur_q <= '0;
      cur_valid_q <= 1'b0;
      cur_lost_q <= 1'b0;
      nxt_q <= '0;
      nxt_valid_q <= 1'b0;
      nxt_lost_q <= 1'b0;
      pos_q <= '0;
      pending_q <= '0;
      run_gen_q <= 1'b0;
    end else if (rd_flushed_i || stop_i || mode_q == RD_WAIT) begin
      cur_valid_q <= 1'b0;
      nxt_valid_q <= 1'b0;
      pos_q <= '0;
      pending_q <= '0;
      mode_q <= start ? RD_RUN : RD_WAIT;
      if (start) begin
        run_gen_q <= rd_data_i.gen;
      end
    end else if (refill) begin
      mode_q <= RD_WAIT;
    end else begin
      // Move the window
      if (!cur_valid_q) begin
        if (pop) begin
          cur_q <= rd_data_i.word;
          cur_lost_q <= rd_data_i.lost;
          cur_valid_q <= 1'b1;
          pos_q <= '0;
        end
      end else if (wrap && nxt_valid_q) begin
        cur_q <= nxt_q;
        cur_lost_q <= nxt_lost_q;
        nxt_valid_q <= 1'b0;
        pos_q <= pos_sum[POS_W-1:0];
      end else if (wrap) begin
        cur_q <= rd_data_i.word;
        cur_lost_q <= rd_data_i.lost;
        cur_valid_q <= pop;
        pos_q <= '0;
      end else begin
        pos_q <= pos_sum[POS_W-1:0];
        if (pop) begin
          nxt_q <= rd_data_i.word;
          nxt_lost_q <= rd_data_i.lost;
          nxt_valid_q <= 1'b1;
        end
      end

      // Follow the rate command, the newest one replacing any left over
      if (pop && rd_data_i.adj_valid) begin
        pending_q <= adj_bytes;
      end else if (insert) begin
        pending_q <= pending_q + pending_t'(1);
      end else if (delete) begin
        pending_q <= pending_q - pending_t'(1);
      end
    end
  end

  // Send the byte and measure the gap
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= IDLE_BYTE;
      gap_q <= '0;
      marked_q <= 1'b0;
      run_q <= 1'b0;
    end else begin
      out_q <= out_d;
      run_q <= running;
      if (out_d.en) begin
        gap_q <= '0;
      end else if (gap_q != GAP_MAX) begin
        gap_q <= gap_q + GAP_W'(1);
      end
      if (!out_d.en) begin
        marked_q <= 1'b0;
      end else if (xrun_mark) begin
        marked_q <= 1'b1;
      end
    end
  end

  assign gmii_rxd_o   = out_q.data;
  assign gmii_rx_dv_o = out_q.en;
  assign gmii_rx_er_o = out_q.er;
  assign run_o        = run_q;
  assign run_gen_o    = run_gen_q;

  // Count inserted and deleted idle bytes, and frames cut by a lost entry
  // or by an empty buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      insert_count_q <= '0;
      delete_count_q <= '0;
      bad_frame_count_q <= '0;
    end else begin
      if (insert) begin
        insert_count_q <= insert_count_q + count_t'(1);
      end
      if (delete) begin
        delete_count_q <= delete_count_q + count_t'(1);
      end
      if (xrun_mark && !marked_q) begin
        bad_frame_count_q <= bad_frame_count_q + count_t'(1);
      end
    end
  end

  assign idle_insert_count_o = insert_count_q;
  assign idle_delete_count_o = delete_count_q;
  assign ebuf_bad_frame_count_o = bad_frame_count_q;

  // Gaps keep their minimum length
  `QPH_ASSERT_NEVER(a_gap_floor, clk_i, rst_ni, delete && gap_q < GAP_W'(MIN_GAP_BYTES))
  `QPH_ASSERT_NEVER(a_insert_delete, clk_i, rst_ni, insert && delete)
  `QPH_ASSERT_NEVER(a_window_order, clk_i, rst_ni, nxt_valid_q && !cur_valid_q)
  `QPH_ASSERT(a_pop_valid, clk_i, rst_ni, pop |-> !$isunknown(rd_data_i))
  `QPH_ASSERT(a_cut_ends_frame, clk_i, rst_ni, cut |=> gmii_rx_dv_o && gmii_rx_er_o)
  `QPH_ASSERT(a_stop_ends_frame, clk_i, rst_ni, stop_i |=> !gmii_rx_dv_o || gmii_rx_er_o)
  `QPH_ASSERT_NEVER(a_stop_no_pop, clk_i, rst_ni, stop_i && pop)

  // Refill handshake: the generation changes only at a start, and no entry of
  // another generation is taken while running
  `QPH_ASSERT(a_gen_at_start, clk_i, rst_ni,
              !$stable(run_gen_q) |-> $past(mode_q == RD_WAIT && start))
  `QPH_ASSERT_NEVER(a_pop_same_gen, clk_i, rst_ni, pop && rd_data_i.gen != run_gen_q)
  `QPH_ASSERT(a_refill_waits, clk_i, rst_ni, refill |=> mode_q == RD_WAIT)

endmodule
