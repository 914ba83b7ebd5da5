// Proof harness of the release pointer of qph_async_fifo

module async_fifo_release_prove #(
    parameter int unsigned DEPTH  = 4,
    parameter int unsigned STAGES = 2,
    parameter bit          UP     = 1'b0,  // start with both sides up and empty
    parameter bit          STEADY = 1'b0,  // no reset after the start
    parameter bit          START  = 1'b0   // prove only the count at the start of a session
) (
    (* gclk *) input logic gclk,
               input logic wr_tick,
               input logic rd_tick,
               input logic wr_rst_req,
               input logic rd_rst_req,
               input logic wr_valid,
               input logic wr_data,
               input logic rd_take_req,
               input logic rd_release_req
);

  localparam int unsigned AW = $clog2(DEPTH);

  typedef logic [AW:0] ptr_t;
  typedef logic [AW+1:0] count_t;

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

  logic wr_ready, wr_flushed, rd_valid, rd_ready, rd_data, rd_release, rd_flushed;
  ptr_t wr_fill, wr_unreleased, rd_fill;

  qph_async_fifo #(
      .DEPTH  (DEPTH),
      .WIDTH  (1),
      .STAGES (STAGES),
      .RELEASE(1'b1)
  ) dut (
      .clk_wr_i       (clk_wr),
      .rst_wr_ni      (rst_wr_n),
      .wr_valid_i     (wr_valid),
      .wr_ready_o     (wr_ready),
      .wr_data_i      (wr_data),
      .wr_fill_o      (wr_fill),
      .wr_unreleased_o(wr_unreleased),
      .wr_flushed_o   (wr_flushed),
      .clk_rd_i       (clk_rd),
      .rst_rd_ni      (rst_rd_n),
      .rd_valid_o     (rd_valid),
      .rd_ready_i     (rd_ready),
      .rd_data_o      (rd_data),
      .rd_fill_o      (rd_fill),
      .rd_release_i   (rd_release),
      .rd_flushed_o   (rd_flushed)
  );

  // Clear the model in the first step, or start it empty with both sides up
  logic clear_model;

  assign clear_model = init && !UP;

  // Model a reader that keeps one read word until it releases it
  // It drops the word at a flush or its own reset, as the PCS adapter does,
  // and may release it in the flush cycle, which the FIFO then ignores.
  logic holding_q, wr_take, rd_take;

  assign rd_release = rst_rd_n && holding_q && rd_release_req;
  assign rd_ready   = rd_take_req && (!holding_q || rd_release);
  assign wr_take    = wr_valid && wr_ready;
  assign rd_take    = rd_valid && rd_ready;

  always @(posedge gclk) begin
    if (clear_model || !rst_rd_n) holding_q <= 1'b0;
    else if (rd_edge) holding_q <= !rd_flushed && (rd_take || holding_q && !rd_release);
  end

  // Count the words written and released in a session
  // Each count restarts where its side clears its pointers, which the link
  // does on both sides between two sessions, so a release made before a
  // flush is never part of the count after it.
  count_t written_q, released_q;

  always @(posedge gclk) begin
    if (clear_model || wr_edge && dut.wr_clr) written_q <= '0;
    else if (wr_edge && wr_take) written_q <= written_q + 1'b1;
    if (clear_model || rd_edge && dut.rd_clr) released_q <= '0;
    else if (rd_edge && rd_release) released_q <= released_q + 1'b1;
  end

  // Sample the release count at each write edge of the session
  // Counting the edge that first samples a release as the first, the write
  // side must show it from the STAGES-th edge and by the STAGES + 1-th.
  count_t seen_q[STAGES+1];

  always @(posedge gclk) begin
    for (int stage = 0; stage <= STAGES; stage++) begin
      if (clear_model || wr_edge && dut.wr_clr) seen_q[stage] <= '0;
      else if (wr_edge) seen_q[stage] <= stage == 0 ? released_q : seen_q[stage-1];
    end
  end

  // Count the write edges since the write side came up
  // A release of this session needs a write, a read and two crossings, so
  // it cannot show in the first STAGES write cycles.
  logic [1:0] up_edges_q;
  logic       starting;

  always @(posedge gclk) begin
    if (clear_model || !dut.wr_up) up_edges_q <= '0;
    else if (wr_edge && up_edges_q != '1) up_edges_q <= up_edges_q + 1'b1;
  end

  assign starting = up_edges_q <= 2'(STAGES);

  // Keep the write side of the step before
  logic   last_up_q, last_take_q;
  ptr_t   last_unreleased_q;
  count_t unreleased_min, unreleased_max;

  always @(posedge gclk) begin
    last_up_q         <= (UP || !init) && dut.wr_up;
    last_take_q       <= wr_edge && wr_take;
    last_unreleased_q <= wr_unreleased;
  end

  assign unreleased_min = written_q - seen_q[STAGES-1];
  assign unreleased_max = written_q - seen_q[STAGES];

  // Start as both sides are right after the reset rendezvous, if asked
  ptr_t rel_bin, rel_gray;

  assign rel_bin  = dut.g_release.rel_bin_q;
  assign rel_gray = dut.g_release.rel_gray_q;

  always @* begin
    if (UP && init) begin
      assume (dut.u_wr_link.state_q == 2'b11 && dut.u_rd_link.state_q == 2'b11);
      assume (dut.wr_bin_q == '0 && dut.wr_gray_q == '0 && dut.rd_bin_q == '0 && dut.rd_gray_q == '0);
      assume (rel_bin == '0 && rel_gray == '0);
      assume (dut.wr_up_q && dut.rd_up_q);
      assume (!holding_q && written_q == '0 && released_q == '0 && up_edges_q == '1);
      for (int stage = 0; stage <= STAGES; stage++) assume (seen_q[stage] == '0);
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
        assume (dut.g_release.g_rel_ptr_sync[i].u_sync.sync_q == '0);
      end
    end
  end

  // Hold both sides out of reset, if asked, and state what holds then
  // These invariants make the properties provable by induction and are
  // proved with them. Each pointer and its Gray code agree, the copies of a
  // pointer in the other domain lag it in order, the read and release
  // pointers are sampled together and differ by the word the reader holds,
  // and the harness counts and samples match the pointers.
  typedef logic [AW+3:0] sum_t;

  function automatic ptr_t to_bin(ptr_t gray);
    ptr_t bin;
    bin[AW] = gray[AW];
    for (int i = AW - 1; i >= 0; i--) bin[i] = bin[i+1] ^ gray[i];
    return bin;
  endfunction

  ptr_t rd_seen_new, rd_seen_old, wr_seen_new, wr_seen_old, rel_seen_new, rel_seen_old;

  for (genvar i = 0; i <= AW; i++) begin : g_view
    assign rd_seen_new[i]  = dut.g_rd_ptr_sync[i].u_sync.sync_q[0];
    assign rd_seen_old[i]  = dut.g_rd_ptr_sync[i].u_sync.sync_q[1];
    assign wr_seen_new[i]  = dut.g_wr_ptr_sync[i].u_sync.sync_q[0];
    assign wr_seen_old[i]  = dut.g_wr_ptr_sync[i].u_sync.sync_q[1];
    assign rel_seen_new[i] = dut.g_release.g_rel_ptr_sync[i].u_sync.sync_q[0];
    assign rel_seen_old[i] = dut.g_release.g_rel_ptr_sync[i].u_sync.sync_q[1];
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
        assert (rel_gray == (rel_bin ^ (rel_bin >> 1)));
        assert (sum_t'(held) + sum_t'(rd_lag_new) + sum_t'(rd_lag_old) <= sum_t'(DEPTH));
        assert (sum_t'(wr_lag_new) + sum_t'(wr_lag_old) + sum_t'(wr_lead) == sum_t'(held));
        assert (dut.rd_bin_q - rel_bin == ptr_t'(holding_q));
        assert (to_bin(rd_seen_new) - to_bin(rel_seen_new) <= ptr_t'(1));
        assert (to_bin(rd_seen_old) - to_bin(rel_seen_old) <= ptr_t'(1));
        assert (ptr_t'(written_q) == dut.wr_bin_q && ptr_t'(released_q) == rel_bin);
        assert (up_edges_q == '1);
        assert (ptr_t'(seen_q[0]) == to_bin(rel_seen_new));
        assert (ptr_t'(seen_q[1]) == to_bin(rel_seen_old));
        assert (sum_t'(count_t'(written_q - released_q)) + sum_t'(count_t'(released_q - seen_q[0]))
                + sum_t'(count_t'(seen_q[0] - seen_q[1])) + sum_t'(count_t'(seen_q[1] - seen_q[2]))
                <= sum_t'(DEPTH + STAGES + 2));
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

  // Properties
  always @* begin
    if (!init && dut.wr_up) begin
      // from zero at each start, and only the words of the session in the
      // first cycles, so no release of the session before is counted
      if (!last_up_q) assert (wr_unreleased == '0);
      if (starting) assert (count_t'(wr_unreleased) == written_q);

      if (!START) begin
        // bounds of the count
        assert (wr_unreleased >= wr_fill);
        assert (wr_unreleased <= ptr_t'(DEPTH + 2));

        // released words leave the count within the documented delay, and
        // releases of an earlier session never
        assert (count_t'(wr_unreleased) >= unreleased_min);
        assert (count_t'(wr_unreleased) <= unreleased_max);

        // up by one at most, and only after a write
        if (last_up_q) assert (wr_unreleased <= last_unreleased_q + ptr_t'(last_take_q));
      end
    end
  end

  // Covers
  always @* begin
    if (!init && STEADY) begin
      // a held word counted beyond the depth
      cover (dut.wr_up && wr_unreleased == ptr_t'(DEPTH + 1));
    end
  end

endmodule
