// Dual-clock FIFO

`include "qph_assert.svh"

module qph_async_fifo #(
    parameter int unsigned DEPTH  = 32,  // power of two, at least 4
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned STAGES = 2,
    parameter bit          RELEASE = 1'b0  // count read words as held until released
) (
    // Write side
    input  logic                   clk_wr_i,
    input  logic                   rst_wr_ni,
    input  logic                   wr_valid_i,
    output logic                   wr_ready_o,
    input  logic [      WIDTH-1:0] wr_data_i,
    output logic [$clog2(DEPTH):0] wr_fill_o,
    output logic [$clog2(DEPTH):0] wr_unreleased_o,
    output logic                   wr_flushed_o,
    // Read side
    input  logic                   clk_rd_i,
    input  logic                   rst_rd_ni,
    output logic                   rd_valid_o,
    input  logic                   rd_ready_i,
    output logic [      WIDTH-1:0] rd_data_o,
    output logic [$clog2(DEPTH):0] rd_fill_o,
    input  logic                   rd_release_i,
    output logic                   rd_flushed_o
);

  localparam int unsigned AW = $clog2(DEPTH);

  if (DEPTH < 4 || DEPTH != 2 ** AW) begin : g_param_check
    $error("qph_async_fifo: DEPTH must be a power of two, at least 4");
  end

  typedef logic [AW:0] ptr_t;

  function automatic ptr_t bin2gray(ptr_t b);
    return b ^ (b >> 1);
  endfunction

  function automatic ptr_t gray2bin(ptr_t g);
    ptr_t b;
    b[AW] = g[AW];
    for (int i = AW - 1; i >= 0; i--) b[i] = b[i+1] ^ g[i];
    return b;
  endfunction

  qph_pkg::cdc_state_t wr_state, wr_seen, rd_state, rd_seen;
  logic wr_up, wr_clr, rd_up, rd_clr;

  logic [WIDTH-1:0] mem_q[DEPTH];
  ptr_t wr_bin_q, wr_gray_q, rd_bin_q, rd_gray_q;

  // ---------------------------------------------------------------------------
  // Write side

  ptr_t rd_gray_w, wr_used;
  logic wr_up_q, wr_en, full;

  qph_cdc_link #(
      .STAGES(STAGES)
  ) u_wr_link (
      .clk_i       (clk_wr_i),
      .rst_ni      (rst_wr_ni),
      .peer_state_i(rd_state),
      .peer_seen_i (rd_seen),
      .state_o     (wr_state),
      .seen_o      (wr_seen),
      .up_o        (wr_up),
      .clr_o       (wr_clr)
  );

  for (genvar i = 0; i <= AW; i++) begin : g_rd_ptr_sync
    qph_sync #(
        .STAGES(STAGES)
    ) u_sync (
        .clk_i (clk_wr_i),
        .rst_ni(rst_wr_ni),
        .d_i   (rd_gray_q[i]),
        .q_o   (rd_gray_w[i])
    );
  end

  assign full       = wr_gray_q == (rd_gray_w ^ (ptr_t'(3) << (AW - 1)));
  assign wr_ready_o = wr_up && !full;
  assign wr_en      = wr_valid_i && wr_ready_o;
  assign wr_used    = wr_bin_q - gray2bin(rd_gray_w);
  assign wr_fill_o  = wr_up ? wr_used : ptr_t'(DEPTH);

  always_ff @(posedge clk_wr_i) begin
    if (wr_clr) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
    end else if (wr_en) begin
      wr_bin_q  <= wr_bin_q + 1'b1;
      wr_gray_q <= bin2gray(wr_bin_q + 1'b1);
    end
  end

  always_ff @(posedge clk_wr_i) begin
    if (wr_en) mem_q[wr_bin_q[AW-1:0]] <= wr_data_i;
  end

  always_ff @(posedge clk_wr_i or negedge rst_wr_ni) begin
    if (!rst_wr_ni) wr_up_q <= 1'b0;
    else wr_up_q <= wr_up;
  end

  assign wr_flushed_o = wr_up_q && !wr_up;

  // ---------------------------------------------------------------------------
  // Read side

  ptr_t wr_gray_r, rd_used;
  logic rd_up_q, rd_en, empty;

  qph_cdc_link #(
      .STAGES(STAGES)
  ) u_rd_link (
      .clk_i       (clk_rd_i),
      .rst_ni      (rst_rd_ni),
      .peer_state_i(wr_state),
      .peer_seen_i (wr_seen),
      .state_o     (rd_state),
      .seen_o      (rd_seen),
      .up_o        (rd_up),
      .clr_o       (rd_clr)
  );

  for (genvar i = 0; i <= AW; i++) begin : g_wr_ptr_sync
    qph_sync #(
        .STAGES(STAGES)
    ) u_sync (
        .clk_i (clk_rd_i),
        .rst_ni(rst_rd_ni),
        .d_i   (wr_gray_q[i]),
        .q_o   (wr_gray_r[i])
    );
  end

  assign empty      = rd_gray_q == wr_gray_r;
  assign rd_valid_o = rd_up && !empty;
  assign rd_en      = rd_valid_o && rd_ready_i;
  assign rd_data_o  = mem_q[rd_bin_q[AW-1:0]];
  assign rd_used    = gray2bin(wr_gray_r) - rd_bin_q;
  assign rd_fill_o  = rd_up ? rd_used : '0;

  always_ff @(posedge clk_rd_i) begin
    if (rd_clr) begin
      rd_bin_q  <= '0;
      rd_gray_q <= '0;
    end else if (rd_en) begin
      rd_bin_q  <= rd_bin_q + 1'b1;
      rd_gray_q <= bin2gray(rd_bin_q + 1'b1);
    end
  end

  always_ff @(posedge clk_rd_i or negedge rst_rd_ni) begin
    if (!rst_rd_ni) rd_up_q <= 1'b0;
    else rd_up_q <= rd_up;
  end

  assign rd_flushed_o = rd_up_q && !rd_up;

  // ---------------------------------------------------------------------------
  // Release pointer

  // A reader that keeps a copy of read words releases them one at a time. The
  // write side then also shows the words written and not yet released, which
  // can exceed the depth by the words the reader still holds.
  if (RELEASE) begin : g_release
    ptr_t rel_bin_q, rel_gray_q, rel_gray_w;

    always_ff @(posedge clk_rd_i) begin
      if (rd_clr) begin
        rel_bin_q  <= '0;
        rel_gray_q <= '0;
      end else if (rd_release_i) begin
        rel_bin_q  <= rel_bin_q + 1'b1;
        rel_gray_q <= bin2gray(rel_bin_q + 1'b1);
      end
    end

    for (genvar i = 0; i <= AW; i++) begin : g_rel_ptr_sync
      qph_sync #(
          .STAGES(STAGES)
      ) u_sync (
          .clk_i (clk_wr_i),
          .rst_ni(rst_wr_ni),
          .d_i   (rel_gray_q[i]),
          .q_o   (rel_gray_w[i])
      );
    end

    assign wr_unreleased_o = wr_up ? wr_bin_q - gray2bin(rel_gray_w) : ptr_t'(DEPTH);

    `QPH_ASSERT_NEVER(a_release_unread, clk_rd_i, rst_rd_ni,
                      rd_release_i && !rd_clr && rel_bin_q == rd_bin_q)
    `QPH_ASSERT(a_rel_gray_step, clk_rd_i, rst_rd_ni, $past(rd_clr) || $onehot0(rel_gray_q ^ $past
                                                                               (rel_gray_q)))
  end else begin : g_no_release
    assign wr_unreleased_o = wr_fill_o;
  end

  // ---------------------------------------------------------------------------
  // Checks

  `QPH_ASSERT_NEVER(a_wr_not_ready, clk_wr_i, rst_wr_ni, wr_en && !wr_up)
  `QPH_ASSERT_NEVER(a_wr_overflow, clk_wr_i, rst_wr_ni, wr_up && wr_used > ptr_t'(DEPTH))
  `QPH_ASSERT_NEVER(a_wr_past_full, clk_wr_i, rst_wr_ni, wr_en && wr_used == ptr_t'(DEPTH))
  `QPH_ASSERT(a_wr_gray_step, clk_wr_i, rst_wr_ni, $past(wr_clr) || $onehot0(wr_gray_q ^ $past
                                                                             (wr_gray_q)))
  `QPH_ASSERT_NEVER(a_rd_not_valid, clk_rd_i, rst_rd_ni, rd_en && !rd_up)
  `QPH_ASSERT_NEVER(a_rd_underflow, clk_rd_i, rst_rd_ni, rd_up && rd_used > ptr_t'(DEPTH))
  `QPH_ASSERT_NEVER(a_rd_past_empty, clk_rd_i, rst_rd_ni, rd_en && rd_used == 0)
  `QPH_ASSERT(a_rd_gray_step, clk_rd_i, rst_rd_ni, $past(rd_clr) || $onehot0(rd_gray_q ^ $past
                                                                             (rd_gray_q)))

endmodule
