// Proof harness of qph_async_fifo

module async_fifo_prove #(
    parameter int unsigned DEPTH  = 4,
    parameter int unsigned WIDTH  = 2,
    parameter int unsigned STAGES = 2,
    parameter bit          DATA   = 1'b1,  // prove the data path, else the resets
    parameter bit          UP     = 1'b0,  // start with both sides up and empty
    parameter bit          STEADY = 1'b0   // no reset after the start
) (
    (* gclk *) input logic             gclk,
               input logic             wr_tick,
               input logic             rd_tick,
               input logic             wr_rst_req,
               input logic             rd_rst_req,
               input logic             wr_valid,
               input logic [WIDTH-1:0] wr_data,
               input logic             rd_ready,
               input logic             pick
);

  localparam int unsigned AW = $clog2(DEPTH);

  logic clk_wr, clk_rd, wr_edge, rd_edge, rst_wr_n, rst_rd_n, init;

  two_clocks #(
      .START_IN_RESET(!UP)
  ) u_clocks (
      .gclk_i     (gclk),
      .tick_a_i   (wr_tick),
      .tick_b_i   (rd_tick),
      .rst_a_req_i(wr_rst_req),
      .rst_b_req_i(rd_rst_req),
      .clk_a_o    (clk_wr),
      .clk_b_o    (clk_rd),
      .edge_a_o   (wr_edge),
      .edge_b_o   (rd_edge),
      .rst_a_no   (rst_wr_n),
      .rst_b_no   (rst_rd_n),
      .init_o     (init)
  );

  logic             wr_ready;
  logic [     AW:0] wr_fill;
  logic             wr_flushed;
  logic             rd_valid;
  logic [WIDTH-1:0] rd_data;
  logic [     AW:0] rd_fill;
  logic             rd_flushed;

  qph_async_fifo #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .STAGES(STAGES)
  ) dut (
      .clk_wr_i       (clk_wr),
      .rst_wr_ni      (rst_wr_n),
      .wr_valid_i     (wr_valid),
      .wr_ready_o     (wr_ready),
      .wr_data_i      (wr_data),
      .wr_fill_o      (wr_fill),
      .wr_unreleased_o(),
      .wr_flushed_o   (wr_flushed),
      .clk_rd_i       (clk_rd),
      .rst_rd_ni      (rst_rd_n),
      .rd_valid_o     (rd_valid),
      .rd_ready_i     (rd_ready),
      .rd_data_o      (rd_data),
      .rd_fill_o      (rd_fill),
      .rd_release_i   (1'b0),
      .rd_flushed_o   (rd_flushed)
  );

  logic wr_take, rd_take;

  assign wr_take = wr_valid && wr_ready;
  assign rd_take = rd_valid && rd_ready;

  // Clear the model in the first step, or start it empty with both sides up
  logic clear_model;

  assign clear_model = init && !UP;

  // Count the words held, as a model of the FIFO
  // A word written while the read side is already down stays counted until
  // the write side clears, which happens only once the read side is known to
  // be down, so the model is emptied there.
  logic [AW:0] held_q;

  always @(posedge gclk) begin
    if (clear_model || wr_edge && dut.wr_clr) held_q <= '0;
    else held_q <= held_q + (AW + 1)'(wr_edge && wr_take) - (AW + 1)'(rd_edge && rd_take);
  end

  // Follow one word picked at random among those written
  // The position counts the words ahead of it. It must be the next word
  // read once the position reaches zero, with the value written.
  logic             tracking_q;
  logic [     AW:0] ahead_q;
  logic [WIDTH-1:0] track_data_q;
  logic             track_read;

  assign track_read = tracking_q && rd_edge && rd_take && ahead_q == '0;

  always @(posedge gclk) begin
    if (clear_model || wr_edge && dut.wr_clr) begin
      tracking_q <= 1'b0;
    end else if (!tracking_q && wr_edge && wr_take && pick) begin
      tracking_q   <= 1'b1;
      ahead_q      <= held_q - (AW + 1)'(rd_edge && rd_take);
      track_data_q <= wr_data;
    end else if (tracking_q && rd_edge && rd_take) begin
      tracking_q <= ahead_q != '0;
      ahead_q    <= ahead_q - 1'b1;
    end
  end

  // Count the edges of each side while the other side is in reset
  logic [2:0] wr_edges_q, rd_edges_q;

  always @(posedge gclk) begin
    if (rst_rd_n) wr_edges_q <= '0;
    else if (wr_edge && wr_edges_q != '1) wr_edges_q <= wr_edges_q + 1'b1;
    if (rst_wr_n) rd_edges_q <= '0;
    else if (rd_edge && rd_edges_q != '1) rd_edges_q <= rd_edges_q + 1'b1;
  end

  // Count the words written in a session, for the covers
  logic [3:0] written_q;

  always @(posedge gclk) begin
    if (clear_model || wr_edge && dut.wr_clr) written_q <= '0;
    else if (wr_edge && wr_take && written_q != '1) written_q <= written_q + 1'b1;
  end

  // Start as both sides are right after the reset rendezvous, if asked
  // Both link sides are ready and see each other ready, both pointers and
  // their synchronized copies are zero, and the memory holds any values.
  always @* begin
    if (UP && init) begin
      assume (dut.u_wr_link.state_q == 2'b11 && dut.u_rd_link.state_q == 2'b11);
      assume (dut.wr_bin_q == '0 && dut.wr_gray_q == '0 && dut.rd_bin_q == '0 && dut.rd_gray_q == '0);
      assume (dut.wr_up_q && dut.rd_up_q);
      assume (held_q == '0 && !tracking_q && written_q == '0);
    end
  end

  for (genvar i = 0; i < 2; i++) begin : g_up_link
    always @* begin
      if (UP && init) begin
        assume (dut.u_wr_link.g_sync[i].u_seen.sync_q == '1);
        assume (dut.u_wr_link.g_sync[i].u_echo.sync_q == '1);
        assume (dut.u_rd_link.g_sync[i].u_seen.sync_q == '1);
        assume (dut.u_rd_link.g_sync[i].u_echo.sync_q == '1);
      end
    end
  end

  for (genvar i = 0; i <= AW; i++) begin : g_up_pointer
    always @* begin
      if (UP && init) begin
        assume (dut.g_rd_ptr_sync[i].u_sync.sync_q == '0);
        assume (dut.g_wr_ptr_sync[i].u_sync.sync_q == '0);
      end
    end
  end

  // Hold both sides out of reset, if asked, and state what holds then
  // The invariants below make the data properties provable by induction.
  // They are proved with them: the links stay up, each pointer and its Gray
  // code agree, the copies of a pointer in the other domain lag it in order,
  // the writer's view of the fill is at most DEPTH, and the picked word sits
  // where the reader will find it.
  typedef logic [AW:0] ptr_t;
  typedef logic [AW+2:0] sum_t;

  function automatic ptr_t to_bin(ptr_t gray);
    ptr_t bin;
    bin[AW] = gray[AW];
    for (int i = AW - 1; i >= 0; i--) bin[i] = bin[i+1] ^ gray[i];
    return bin;
  endfunction

  ptr_t rd_seen_new, rd_seen_old, wr_seen_new, wr_seen_old;

  for (genvar i = 0; i <= AW; i++) begin : g_view
    assign rd_seen_new[i] = dut.g_rd_ptr_sync[i].u_sync.sync_q[0];
    assign rd_seen_old[i] = dut.g_rd_ptr_sync[i].u_sync.sync_q[1];
    assign wr_seen_new[i] = dut.g_wr_ptr_sync[i].u_sync.sync_q[0];
    assign wr_seen_old[i] = dut.g_wr_ptr_sync[i].u_sync.sync_q[1];
  end

  ptr_t held, rd_lag_new, rd_lag_old, wr_lag_new, wr_lag_old, wr_lead;

  assign held       = dut.wr_bin_q - dut.rd_bin_q;
  assign rd_lag_new = dut.rd_bin_q - to_bin(rd_seen_new);
  assign rd_lag_old = to_bin(rd_seen_new) - to_bin(rd_seen_old);
  assign wr_lag_new = dut.wr_bin_q - to_bin(wr_seen_new);
  assign wr_lag_old = to_bin(wr_seen_new) - to_bin(wr_seen_old);
  assign wr_lead    = to_bin(wr_seen_old) - dut.rd_bin_q;

  always @* begin
    if (STEADY) begin
      assume (!wr_rst_req && !rd_rst_req);
      if (!init) begin
        assert (dut.u_wr_link.state_q == 2'b11 && dut.u_rd_link.state_q == 2'b11);
        assert (dut.wr_up && dut.rd_up && dut.wr_up_q && dut.rd_up_q);
        assert (dut.wr_gray_q == (dut.wr_bin_q ^ (dut.wr_bin_q >> 1)));
        assert (dut.rd_gray_q == (dut.rd_bin_q ^ (dut.rd_bin_q >> 1)));
        assert (held_q == held);
        assert (sum_t'(held) + sum_t'(rd_lag_new) + sum_t'(rd_lag_old) <= sum_t'(DEPTH));
        assert (sum_t'(wr_lag_new) + sum_t'(wr_lag_old) + sum_t'(wr_lead) == sum_t'(held));
        if (tracking_q) assert (ahead_q < held_q);
      end
    end
  end

  for (genvar i = 0; i < 2; i++) begin : g_steady_link
    always @* begin
      if (STEADY && !init) begin
        assert (dut.u_wr_link.g_sync[i].u_seen.sync_q == '1);
        assert (dut.u_wr_link.g_sync[i].u_echo.sync_q == '1);
        assert (dut.u_rd_link.g_sync[i].u_seen.sync_q == '1);
        assert (dut.u_rd_link.g_sync[i].u_echo.sync_q == '1);
      end
    end
  end

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_steady_entry
    always @* begin
      if (STEADY && !init && tracking_q && AW'(dut.rd_bin_q + ahead_q) == AW'(entry)) begin
        assert (dut.mem_q[entry] == track_data_q);
      end
    end
  end

  // Properties
  always @* begin
    if (!init) begin
      if (DATA) begin
        // the picked word is read in its place with its value
        if (track_read) assert (rd_data == track_data_q);

        // no accept while full, no read while empty
        if (wr_edge && wr_take) assert (held_q != (AW + 1)'(DEPTH));
        if (rd_edge && rd_take) assert (held_q != '0);

        // the picked word read behind two others, and with both sides up
        // from the start, read from a full FIFO
        cover (track_read && written_q > 4'(2));
        if (UP) cover (track_read && held_q == (AW + 1)'(DEPTH));
      end else begin
        // no accept or read in reset, and none once the other side's reset
        // has been seen
        if (wr_take) assert (rst_wr_n);
        if (rd_take) assert (rst_rd_n);
        if (wr_edges_q >= 3'(STAGES + 1)) assert (!wr_ready);
        if (rd_edges_q >= 3'(STAGES + 1)) assert (!rd_valid);
      end
    end
  end

endmodule
