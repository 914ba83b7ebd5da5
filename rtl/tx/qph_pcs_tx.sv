// PCS transmit path

`include "qph_assert.svh"

module qph_pcs_tx
  import qph_pkg::*;
  import qph_pcs_tx_pkg::*;
#(
    localparam int unsigned POINT_BITS = L1_BITS + L2_BITS
) (
    // Client side
    input  logic                         clk_client_i,
    input  logic                         rst_client_ni,
    input  logic        [           7:0] gmii_txd_i,
    input  logic                         gmii_tx_en_i,
    input  logic                         gmii_tx_er_i,
    input  logic                         link_up_i,
    input  logic                         client_stop_i,
    output drop_count_t                  client_frame_drop_o,
    output logic                         client_frame_cut_o,
    // Line side
    input  logic                         clk_tx_i,
    input  logic                         rst_tx_ni,
    output logic        [POINT_BITS-1:0] pay_bits_o,
    input  logic                         pay_take_i,
    input  logic                         pay_take7_i,
    input  logic                         pay_blk_first_i,
    input  logic                         pay_sb_first_i,
    output logic                         tx_idle_insert_o,
    output logic                         tx_idle_delete_o,
    output logic                         tx_frame_cut_o,
    output logic                         tx_fill_valid_o,
    output fill_t                        tx_fill_o
);

  logic         wr_valid;
  logic         wr_ready;
  client_word_t wr_data;
  fill_t        wr_fill;
  fill_t        wr_unreleased;
  logic         rd_valid;
  logic         rd_ready;
  client_word_t rd_data;
  fill_t        rd_fill;
  logic         rd_flush;
  logic         rd_release;
  logic         wr_flush;
  logic         group_valid;
  logic         group_ready;
  client_word_t group;
  logic         block_valid;
  logic         block_ready;
  blk65_t       block;

  // Client writer
  qph_pcs_tx_writer u_writer (
      .clk_i       (clk_client_i),
      .rst_ni      (rst_client_ni),
      .gmii_txd_i  (gmii_txd_i),
      .gmii_tx_en_i(gmii_tx_en_i),
      .gmii_tx_er_i(gmii_tx_er_i),
      .link_up_i   (link_up_i),
      .word_valid_o(wr_valid),
      .word_ready_i(wr_ready),
      .word_o      (wr_data),
      .fill_i      (wr_fill),
      .unreleased_i(wr_unreleased),
      .flush_i     (wr_flush),
      .stop_i      (client_stop_i),
      .frame_drop_o(client_frame_drop_o),
      .frame_cut_o (client_frame_cut_o)
  );

  // Client FIFO
  qph_async_fifo #(
      .DEPTH  (FIFO_DEPTH),
      .WIDTH  ($bits(client_word_t)),
      .RELEASE(1'b1)
  ) u_fifo (
      .clk_wr_i       (clk_client_i),
      .rst_wr_ni      (rst_client_ni),
      .wr_valid_i     (wr_valid),
      .wr_ready_o     (wr_ready),
      .wr_data_i      (wr_data),
      .wr_fill_o      (wr_fill),
      .wr_unreleased_o(wr_unreleased),
      .wr_flushed_o   (wr_flush),
      .clk_rd_i       (clk_tx_i),
      .rst_rd_ni      (rst_tx_ni),
      .rd_valid_o     (rd_valid),
      .rd_ready_i     (rd_ready),
      .rd_data_o      (rd_data),
      .rd_fill_o      (rd_fill),
      .rd_release_i   (rd_release),
      .rd_flushed_o   (rd_flush)
  );

  // Rate adapter
  qph_pcs_tx_adapter u_adapter (
      .clk_i         (clk_tx_i),
      .rst_ni        (rst_tx_ni),
      .fifo_valid_i  (rd_valid),
      .fifo_ready_o  (rd_ready),
      .fifo_data_i   (rd_data),
      .fifo_fill_i   (rd_fill),
      .fifo_flush_i  (rd_flush),
      .fifo_release_o(rd_release),
      .sample_i      (pay_take_i && pay_sb_first_i),
      .group_valid_o (group_valid),
      .group_ready_i (group_ready),
      .group_o       (group),
      .idle_insert_o (tx_idle_insert_o),
      .idle_delete_o (tx_idle_delete_o),
      .frame_cut_o   (tx_frame_cut_o),
      .fill_valid_o  (tx_fill_valid_o),
      .fill_o        (tx_fill_o)
  );

  // 64B/65B encoder
  qph_pcs_tx_enc u_enc (
      .clk_i        (clk_tx_i),
      .rst_ni       (rst_tx_ni),
      .group_valid_i(group_valid),
      .group_ready_o(group_ready),
      .group_i      (group),
      .block_valid_o(block_valid),
      .block_ready_i(block_ready),
      .block_o      (block)
  );

  // Scrambler and gearbox
  qph_pcs_tx_gearbox u_gearbox (
      .clk_i          (clk_tx_i),
      .rst_ni         (rst_tx_ni),
      .block_valid_i  (block_valid),
      .block_ready_o  (block_ready),
      .block_i        (block),
      .pay_bits_o     (pay_bits_o),
      .pay_take_i     (pay_take_i),
      .pay_take7_i    (pay_take7_i),
      .pay_blk_first_i(pay_blk_first_i)
  );

  // Pull flags and FIFO handshakes
  `QPH_ASSERT(a_sb_first_take, clk_tx_i, rst_tx_ni, pay_sb_first_i |-> pay_take_i)
  `QPH_ASSERT(a_wr_accept, clk_client_i, rst_client_ni, wr_valid |-> wr_ready)
  `QPH_ASSERT_NEVER(a_rd_underflow, clk_tx_i, rst_tx_ni, rd_valid && rd_fill == '0)

endmodule
