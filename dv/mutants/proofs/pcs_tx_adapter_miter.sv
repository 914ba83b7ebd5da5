// Rate adapter against its mutant

module pcs_tx_adapter_miter
  import qph_pkg::*;
  import qph_pcs_tx_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         fifo_valid_i,
    input client_word_t fifo_data_i,
    input fill_t        fifo_fill_i,
    input logic         fifo_flush_i,
    input logic         sample_i,
    input logic         group_ready_i
);

  typedef struct packed {
    logic         fifo_ready;
    logic         fifo_release;
    logic         group_valid;
    client_word_t group;
    logic         idle_insert;
    logic         idle_delete;
    logic         frame_cut;
    logic         fill_valid;
    fill_t        fill;
  } outputs_t;

  outputs_t gold;
  outputs_t gate;
  logic     started_q = 1'b0;

  qph_pcs_tx_adapter u_gold (
      .clk_i,
      .rst_ni,
      .fifo_valid_i,
      .fifo_ready_o  (gold.fifo_ready),
      .fifo_data_i,
      .fifo_fill_i,
      .fifo_flush_i,
      .fifo_release_o(gold.fifo_release),
      .sample_i,
      .group_valid_o (gold.group_valid),
      .group_ready_i,
      .group_o       (gold.group),
      .idle_insert_o (gold.idle_insert),
      .idle_delete_o (gold.idle_delete),
      .frame_cut_o   (gold.frame_cut),
      .fill_valid_o  (gold.fill_valid),
      .fill_o        (gold.fill)
  );

  qph_pcs_tx_adapter_mutant u_gate (
      .clk_i,
      .rst_ni,
      .fifo_valid_i,
      .fifo_ready_o  (gate.fifo_ready),
      .fifo_data_i,
      .fifo_fill_i,
      .fifo_flush_i,
      .fifo_release_o(gate.fifo_release),
      .sample_i,
      .group_valid_o (gate.group_valid),
      .group_ready_i,
      .group_o       (gate.group),
      .idle_insert_o (gate.idle_insert),
      .idle_delete_o (gate.idle_delete),
      .frame_cut_o   (gate.frame_cut),
      .fill_valid_o  (gate.fill_valid),
      .fill_o        (gate.fill)
  );

  // Start both copies from reset; registers without a reset start from any value
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Compare every output, the group only while it is valid
  always_comb begin
    if (started_q && rst_ni) begin
      assert (gold.fifo_ready == gate.fifo_ready);
      assert (gold.fifo_release == gate.fifo_release);
      assert (gold.group_valid == gate.group_valid);
      assert (!gold.group_valid || gold.group == gate.group);
      assert (gold.idle_insert == gate.idle_insert);
      assert (gold.idle_delete == gate.idle_delete);
      assert (gold.frame_cut == gate.frame_cut);
      assert (gold.fill_valid == gate.fill_valid);
      assert (gold.fill == gate.fill);
    end
  end

endmodule
