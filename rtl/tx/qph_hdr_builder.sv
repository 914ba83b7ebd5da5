// Header message builder

`include "qph_assert.svh"

module qph_hdr_builder #(
    // Message bits from here up to the CRC are always zero
    localparam int unsigned FieldBits = 276
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 blk_start_i,
    input  logic [FieldBits-1:0] fields_i,
    input  logic                 phs_active_i,
    output logic                 hdr_bit_o
);

  import qph_pkg::*;

  localparam int unsigned CrcBits = 9;
  localparam int unsigned CrcSteps = HDR_CRC_LSB / CrcBits;
  localparam int unsigned FieldChunks = (FieldBits + CrcBits - 1) / CrcBits;
  localparam int unsigned CrcStepW = $clog2(CrcSteps);
  localparam int unsigned MsgBitW = $clog2(HDR_MSG_BITS + 1);
  localparam int unsigned CodeBitW = $clog2(HDR_CW_BITS);
  localparam int unsigned ParityBits = HDR_CW_BITS - 1 - HDR_INFO_BITS;
  localparam logic [ParityBits-1:0] GenLow = HDR_BCH_GEN[ParityBits-1:0];
  localparam logic [HSCR_LFSR_LEN-1:0] ScrLoad = {<<{HSCR_LFSR_SEED}};

  if (HDR_CRC_LSB % CrcBits != 0) begin : g_crc_chunk_check
    $error("CRC chunk width must divide the CRC span");
  end

  // Advance the CRC register by one chunk, bit 0 first
  function automatic logic [15:0] crc_update(logic [15:0] crc, logic [CrcBits-1:0] bits);
    logic [15:0] value;
    value = crc;
    for (int i = 0; i < CrcBits; i++) begin
      value = {value[14:0], 1'b0} ^ ((bits[i] ^ value[15]) ? CRC16_POLY : 16'h0000);
    end
    return value;
  endfunction

  logic [FieldBits-1:0] fields_q;
  logic [15:0] crc_q;
  logic crc_busy_q;
  logic [CrcStepW-1:0] crc_step_q;
  logic [FieldChunks*CrcBits-1:0] crc_feed;
  logic [CrcBits-1:0] crc_chunk;
  logic [MsgBitW-1:0] msg_bit_q;
  logic [CodeBitW-1:0] code_bit_q;
  logic [ParityBits-1:0] parity_q;
  logic even_q;
  logic [HSCR_LFSR_LEN-1:0] scr_q;
  logic info_bit;
  logic in_crc;
  logic msg_bit;
  logic code_bit;
  logic parity_fb;

  // Select the chunk that the CRC takes this cycle
  assign crc_feed = {{(FieldChunks * CrcBits - FieldBits) {1'b0}}, fields_q};
  always_comb begin
    crc_chunk = '0;
    if (crc_step_q < CrcStepW'(FieldChunks)) begin
      crc_chunk = crc_feed[crc_step_q*CrcBits+:CrcBits];
    end
  end

  // Pick the code bit of the current header symbol
  assign info_bit = code_bit_q < CodeBitW'(HDR_INFO_BITS);
  assign in_crc = msg_bit_q >= MsgBitW'(HDR_CRC_LSB);
  assign msg_bit = in_crc ? crc_q[15] : fields_q[0];
  assign parity_fb = msg_bit ^ parity_q[ParityBits-1];

  always_comb begin
    if (info_bit) begin
      code_bit = msg_bit;
    end else if (code_bit_q == CodeBitW'(HDR_CW_BITS - 1)) begin
      code_bit = even_q;
    end else begin
      code_bit = parity_q[ParityBits-1];
    end
  end

  assign hdr_bit_o = code_bit ^ scr_q[0];

  // Sample the fields, then run the CRC over the whole message span
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fields_q   <= '0;
      crc_q      <= CRC16_INIT;
      crc_busy_q <= 1'b0;
      crc_step_q <= '0;
    end else if (blk_start_i) begin
      fields_q   <= fields_i;
      crc_q      <= CRC16_INIT;
      crc_busy_q <= 1'b1;
      crc_step_q <= '0;
    end else if (crc_busy_q) begin
      crc_q      <= crc_update(crc_q, crc_chunk);
      crc_step_q <= crc_step_q + 1'b1;
      crc_busy_q <= crc_step_q != CrcStepW'(CrcSteps - 1);
    end else if (phs_active_i && info_bit) begin
      if (in_crc) begin
        crc_q <= {crc_q[14:0], 1'b0};
      end else begin
        fields_q <= {1'b0, fields_q[FieldBits-1:1]};
      end
    end
  end

  // Encode each PHS as it is sent
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_bit_q  <= '0;
      code_bit_q <= '0;
      parity_q   <= '0;
      even_q     <= 1'b0;
      scr_q      <= ScrLoad;
    end else if (blk_start_i) begin
      msg_bit_q  <= '0;
      code_bit_q <= '0;
      parity_q   <= '0;
      even_q     <= 1'b0;
      scr_q      <= ScrLoad;
    end else if (phs_active_i) begin
      code_bit_q <= code_bit_q + 1'b1;
      scr_q      <= {scr_q[HSCR_LFSR_LEN-2:0], scr_q[HSCR_LFSR_TAP-1] ^ scr_q[HSCR_LFSR_LEN-1]};
      if (info_bit) begin
        msg_bit_q <= msg_bit_q + 1'b1;
        parity_q  <= {parity_q[ParityBits-2:0], 1'b0} ^ (parity_fb ? GenLow : '0);
      end else begin
        parity_q <= {parity_q[ParityBits-2:0], 1'b0};
      end
      if (code_bit_q == CodeBitW'(HDR_CW_BITS - 1)) begin
        even_q <= 1'b0;
      end else begin
        even_q <= even_q ^ code_bit;
      end
    end
  end

  `QPH_ASSERT_NEVER(CrcReadyBeforeHeader, clk_i, rst_ni, crc_busy_q && phs_active_i)
  `QPH_ASSERT_NEVER(MessageOverrun, clk_i, rst_ni,
                    phs_active_i && info_bit && msg_bit_q >= MsgBitW'(HDR_MSG_BITS))
  `QPH_ASSERT_NEVER(StartMidCodeword, clk_i, rst_ni, blk_start_i && code_bit_q != '0)
  `QPH_ASSERT_KNOWN(HeaderBitKnown, clk_i, rst_ni, phs_active_i ? hdr_bit_o : 1'b0)

endmodule
