// Proof harness of the elastic buffer reader qph_msd2_client

module msd2_client_prove
  import qph_pkg::*;
  import qph_msd2_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        stop,
    input logic        rd_valid,
    input ebuf_entry_t rd_data,
    input fill_t       rd_fill,
    input logic        rd_flushed
);

  logic init_q = 1'b1;

  always @(posedge clk) init_q <= 1'b0;

  logic       rd_ready;
  logic [7:0] gmii_rxd;
  logic       gmii_rx_dv;
  logic       gmii_rx_er;
  count_t insert_count, delete_count, bad_frame_count;

  qph_msd2_client dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .stop_i                (stop),
      .rd_valid_i            (rd_valid),
      .rd_ready_o            (rd_ready),
      .rd_data_i             (rd_data),
      .rd_fill_i             (rd_fill),
      .rd_flushed_i          (rd_flushed),
      .gmii_rxd_o            (gmii_rxd),
      .gmii_rx_dv_o          (gmii_rx_dv),
      .gmii_rx_er_o          (gmii_rx_er),
      .run_o                 (),
      .run_gen_o             (),
      .idle_insert_count_o   (insert_count),
      .idle_delete_count_o   (delete_count),
      .ebuf_bad_frame_count_o(bad_frame_count)
  );

  // Mark two frame bytes by their values
  // The reader never looks at the data of a byte, so two values that reach
  // it once each, the first ahead of the second, stand for any two bytes,
  // and every other byte taken can be zero.
  localparam logic [7:0] FIRST = 8'h01;
  localparam logic [7:0] SECOND = 8'h02;

  logic pop;
  logic [3:0] first_lanes, second_lanes;
  logic first_ahead;

  assign pop = rd_valid && rd_ready;

  // Count the marked bytes of the entry offered, and see that the first comes
  // ahead of the second
  always_comb begin
    first_lanes  = '0;
    second_lanes = '0;
    first_ahead  = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (rd_data.word.lane[lane].en && rd_data.word.lane[lane].data == FIRST) begin
        first_lanes = first_lanes + 1'b1;
      end
      if (rd_data.word.lane[lane].en && rd_data.word.lane[lane].data == SECOND
          && first_lanes != '0) begin
        first_ahead = 1'b1;
      end
      if (rd_data.word.lane[lane].en && rd_data.word.lane[lane].data == SECOND) begin
        second_lanes = second_lanes + 1'b1;
      end
    end
  end

  // Note which marked bytes were taken and which were sent as frame data
  logic first_taken_q, second_taken_q, first_sent_q, second_sent_q;
  logic first_out, second_out;

  assign first_out  = gmii_rx_dv && !gmii_rx_er && gmii_rxd == FIRST;
  assign second_out = gmii_rx_dv && !gmii_rx_er && gmii_rxd == SECOND;

  always @(posedge clk) begin
    if (init_q) begin
      first_taken_q  <= 1'b0;
      second_taken_q <= 1'b0;
      first_sent_q   <= 1'b0;
      second_sent_q  <= 1'b0;
    end else begin
      if (pop && first_lanes != '0) first_taken_q <= 1'b1;
      if (pop && second_lanes != '0) second_taken_q <= 1'b1;
      if (first_out) first_sent_q <= 1'b1;
      if (second_out) second_sent_q <= 1'b1;
    end
  end

  // Environment
  always @* begin
    if (init_q) assume (!rst_n);
    if (pop) begin
      assume (first_lanes <= (first_taken_q ? 4'd0 : 4'd1));
      assume (second_lanes <= (second_taken_q ? 4'd0 : 4'd1));
      if (second_lanes != '0) assume (first_taken_q || first_ahead);
      for (int lane = 0; lane < LANES; lane++) begin
        assume (rd_data.word.lane[lane].data inside {8'h00, FIRST, SECOND});
      end
    end
  end

  // Note an empty window while running
  logic empty_q, ran_empty_q;

  always @(posedge clk) begin
    empty_q     <= !init_q && rst_n && dut.running && !dut.cur_valid_q;
    ran_empty_q <= !init_q && (ran_empty_q || gmii_rx_dv && gmii_rx_er && empty_q);
  end

  // Find the marked bytes still to be sent in the window
  // The invariants below make the properties provable by induction. They are
  // proved with them: a marked byte waits at most once, only once taken and
  // not yet sent, the first ahead of the second, and the byte being sent is
  // no longer waiting.
  logic [4:0] first_waiting, second_waiting;
  logic [4:0] first_rank, second_rank;

  always_comb begin
    first_waiting  = '0;
    second_waiting = '0;
    first_rank     = '0;
    second_rank    = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (dut.cur_valid_q && 3'(lane) >= dut.pos_q && dut.cur_q.lane[lane].en) begin
        if (dut.cur_q.lane[lane].data == FIRST) begin
          first_waiting = first_waiting + 1'b1;
          first_rank    = 5'(lane) - 5'(dut.pos_q);
        end
        if (dut.cur_q.lane[lane].data == SECOND) begin
          second_waiting = second_waiting + 1'b1;
          second_rank    = 5'(lane) - 5'(dut.pos_q);
        end
      end
      if (dut.nxt_valid_q && dut.nxt_q.lane[lane].en) begin
        if (dut.nxt_q.lane[lane].data == FIRST) begin
          first_waiting = first_waiting + 1'b1;
          first_rank    = 5'(LANES + lane) - 5'(dut.pos_q);
        end
        if (dut.nxt_q.lane[lane].data == SECOND) begin
          second_waiting = second_waiting + 1'b1;
          second_rank    = 5'(LANES + lane) - 5'(dut.pos_q);
        end
      end
    end
  end

  logic out_first, out_second;

  assign out_first  = dut.out_q.en && !dut.out_q.er && dut.out_q.data == FIRST;
  assign out_second = dut.out_q.en && !dut.out_q.er && dut.out_q.data == SECOND;

  always @* begin
    if (!init_q) begin
      assert (!dut.nxt_valid_q || dut.cur_valid_q);
      assert (dut.cur_valid_q || dut.pos_q == '0);
      if (first_sent_q) assert (first_taken_q);
      if (second_sent_q) assert (second_taken_q);
      assert (first_waiting <= 5'd1 && second_waiting <= 5'd1);
      if (first_waiting != '0)
        assert (first_taken_q && !first_sent_q && !second_sent_q && !out_first);
      if (second_waiting != '0) assert (second_taken_q && !second_sent_q && !out_second);
      if (first_waiting != '0 && second_waiting != '0) assert (first_rank < second_rank);
      if (second_waiting != '0 || second_taken_q) assert (first_taken_q);
      if (out_first) assert (first_taken_q && !first_sent_q && !second_sent_q);
      if (out_second) assert (second_taken_q && !second_sent_q);
    end
  end

  // Properties
  always @* begin
    if (!init_q && rst_n) begin
      // frame data only from an entry taken, each byte once, in order
      if (first_out) assert (first_taken_q && !first_sent_q && !second_sent_q);
      if (second_out) assert (second_taken_q && !second_sent_q);

      // an empty window sends no frame data
      if (empty_q) assert (!gmii_rx_dv || gmii_rx_er);

      // both bytes sent, and frame data again after an empty window inside a
      // frame
      cover (second_out && first_sent_q);
      cover (first_out && ran_empty_q);
    end
  end

endmodule
