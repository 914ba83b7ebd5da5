// Proof harness of the release of qph_pcs_tx_adapter

module pcs_tx_adapter_prove
  import qph_pkg::*;
  import qph_pcs_tx_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         fifo_valid,
    input client_word_t fifo_data,
    input fill_t        fifo_fill,
    input logic         fifo_flush,
    input logic         sample,
    input logic         group_ready
);

  logic init_q = 1'b1;

  always @(posedge clk) init_q <= 1'b0;

  logic         fifo_ready;
  logic         fifo_release;
  logic         group_valid;
  client_word_t group;

  qph_pcs_tx_adapter dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .fifo_valid_i  (fifo_valid),
      .fifo_ready_o  (fifo_ready),
      .fifo_data_i   (fifo_data),
      .fifo_fill_i   (fifo_fill),
      .fifo_flush_i  (fifo_flush),
      .fifo_release_o(fifo_release),
      .sample_i      (sample),
      .group_valid_o (group_valid),
      .group_ready_i (group_ready),
      .group_o       (group),
      .idle_insert_o (),
      .idle_delete_o (),
      .frame_cut_o   (),
      .fill_valid_o  (),
      .fill_o        ()
  );

  // Keep to the read protocol of the FIFO
  // The flush is a one-cycle pulse of a read side going down, so no word is
  // offered with it, and none in reset.
  logic flush_q;

  always @(posedge clk) flush_q <= fifo_flush;

  always @* begin
    if (init_q) assume (!rst_n);
    if (!rst_n) assume (!fifo_valid && !fifo_flush);
    if (fifo_flush) assume (!fifo_valid);
    if (!init_q && flush_q) assume (!fifo_flush);
  end

  // Count the frame starts of the word offered
  // A start is a byte with en set after a byte with en clear in the stream
  // read since the last flush or reset. The writer begins every session in a
  // gap, so the stream is taken to begin after a byte with en clear.
  logic       read;
  logic       last_read_en_q;
  logic [3:0] word_starts;

  assign read = fifo_valid && fifo_ready;

  always_comb begin
    logic previous_en;
    previous_en = last_read_en_q;
    word_starts = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (fifo_data.lane[lane].en && !previous_en) word_starts = word_starts + 1'b1;
      previous_en = fifo_data.lane[lane].en;
    end
  end

  // Find the starts sent into the group being assembled
  // The adapter does not show the bytes of an unfinished group on a port, so
  // the byte sent is read from its internal emit and emit_byte.
  logic sent_en_q, sent_start;

  assign sent_start = dut.emit && dut.emit_byte.en && !sent_en_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sent_en_q <= 1'b0;
    else if (dut.emit) sent_en_q <= dut.emit_byte.en;
  end

  // Follow the word read and not yet released, with its starts not yet sent
  // Bytes sent in the cycle of a read still come from the word held before.
  logic       pending_q;
  logic [3:0] owed_q;
  logic [3:0] read_starts_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q      <= 1'b0;
      owed_q         <= '0;
      read_starts_q  <= '0;
      last_read_en_q <= 1'b0;
    end else if (fifo_flush) begin
      pending_q      <= 1'b0;
      owed_q         <= '0;
      read_starts_q  <= '0;
      last_read_en_q <= 1'b0;
    end else if (read) begin
      pending_q      <= 1'b1;
      owed_q         <= word_starts;
      read_starts_q  <= word_starts;
      last_read_en_q <= fifo_data.lane[LANES-1].en;
    end else begin
      if (fifo_release) pending_q <= 1'b0;
      owed_q <= owed_q - 4'(sent_start);
    end
  end

  // State what holds between the adapter and the harness
  // These invariants make the properties provable by induction and are
  // proved with them. They name the hold register, its position, the release
  // flag, the mode and the frame flag of the adapter. The word held is
  // pending until released, its starts not yet passed are owed, and the
  // byte before the position has en set while the rest of a cut frame is
  // discarded, and otherwise matches the frame flag whenever the head has
  // en set.
  logic       held, head_en, previous_en;
  logic [3:0] starts_left;

  assign held    = dut.hold_valid_q;
  assign head_en = dut.hold_q.lane[dut.index_q].en;

  always_comb begin
    logic before_en;
    previous_en = dut.last_en_q;
    if (held && dut.index_q != '0) previous_en = dut.hold_q.lane[dut.index_q-1].en;
    starts_left = '0;
    before_en   = dut.last_en_q;
    for (int lane = 0; lane < LANES; lane++) begin
      if (dut.hold_q.lane[lane].en && !before_en && lane >= int'(dut.index_q)) begin
        starts_left = starts_left + 1'b1;
      end
      before_en = dut.hold_q.lane[lane].en;
    end
  end

  always @* begin
    if (!init_q && rst_n) begin
      assert (dut.mode_q != 2'd3);
      assert (pending_q == (held && !dut.released_q));
      assert (sent_en_q == dut.in_frame_q);
      assert (last_read_en_q == (held ? dut.hold_q.lane[LANES-1].en : dut.last_en_q));
      assert (owed_q == (pending_q ? starts_left : 4'd0));
      if (held && dut.released_q) assert (starts_left == '0);
      if (dut.mode_q == RD_DISCARD) assert (previous_en);
      if (dut.mode_q == RD_PRIME) assert (held ? !head_en : !dut.last_en_q);
      if (dut.mode_q == RD_RUN && held && head_en) assert (dut.in_frame_q == previous_en);
      if (dut.mode_q == RD_RUN && !held) assert (dut.in_frame_q == dut.last_en_q);
    end
  end

  // Properties
  always @* begin
    if (!init_q && rst_n) begin
      // a release only for a word read and not yet released
      if (fifo_release) assert (pending_q);

      // a release only once every start of the word has been sent
      if (fifo_release) assert (owed_q == '0 || owed_q == 4'd1 && sent_start);

      // the word held released by the next read at the latest
      if (read && pending_q) assert (fifo_release);

      // every start sent is a start read
      if (sent_start) assert (owed_q != '0);
    end
  end

  // Covers
  // The last one is the case of a flush that finds a start held back.
  always @* begin
    if (!init_q && rst_n) begin
      cover (fifo_release && sent_start && read);
      cover (fifo_release && read_starts_q == 4'd2);
      cover (fifo_flush && pending_q && owed_q != '0);
    end
  end

endmodule
