// Header message builder

`include "qph_assert.svh"

module qph_hdr_builder #(
    // Message bits from here up to the CRC are always zero
    localparam int unsigned FIELD_BITS = qph_pkg::HDR_FIELD_BITS
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  blk_start_i,
    input  logic [FIELD_BITS-1:0] fields_i,
    input  logic                  phs_active_i,
    output logic                  hdr_bit_o
);

  import qph_pkg::*;

  localparam int unsigned CRC_BITS = 9;
  localparam int unsigned CRC_STEPS = HDR_CRC_LSB / CRC_BITS;
  localparam int unsigned FIELD_CHUNKS = (FIELD_BITS + CRC_BITS - 1) / CRC_BITS;
  localparam int unsigned CRC_STEP_W = $clog2(CRC_STEPS);
  localparam int unsigned MSG_BIT_W = $clog2(HDR_MSG_BITS + 1);
  localparam int unsigned CODE_BIT_W = $clog2(HDR_CW_BITS);
  localparam int unsigned PARITY_BITS = HDR_CW_BITS - 1 - HDR_INFO_BITS;
  localparam logic [PARITY_BITS-1:0] GEN_LOW = HDR_BCH_GEN[PARITY_BITS-1:0];
  localparam logic [HSCR_LFSR_LEN-1:0] SCR_LOAD = {<<{HSCR_LFSR_SEED}};

  if (HDR_CRC_LSB % CRC_BITS != 0) begin : g_crc_chunk_check
    $error("CRC chunk width must divide the CRC span");
  end

  // Advance the CRC register by one chunk, bit 0 first
  function automatic logic [15:0] crc_update(logic [15:0] crc, logic [CRC_BITS-1:0] bits);
    logic [15:0] value;
    value = crc;
    for (int i = 0; i < CRC_BITS; i++) begin
      value = {value[14:0], 1'b0} ^ ((bits[i] ^ value[15]) ? CRC16_POLY : 16'h0000);
    end
    return value;
  endfunction

  logic [FIELD_BITS-1:0] fields_q;
  logic [15:0] crc_q;
  logic crc_busy_q;
  logic [CRC_STEP_W-1:0] crc_step_q;
  logic [FIELD_CHUNKS*CRC_BITS-1:0] crc_feed;
  logic [CRC_BITS-1:0] crc_chunk;
  logic [MSG_BIT_W-1:0] msg_bit_q;
  logic [CODE_BIT_W-1:0] code_bit_q;
  logic [PARITY_BITS-1:0] parity_q;
  logic even_q;
  logic [HSCR_LFSR_LEN-1:0] scr_q;
  logic info_bit;
  logic in_crc;
  logic msg_bit;
  logic code_bit;
  logic parity_fb;

  // Select the chunk that the CRC takes this cycle
  assign crc_feed = {{(FIELD_CHUNKS * CRC_BITS - FIELD_BITS) {1'b0}}, fields_q};
  always_comb begin
    crc_chunk = '0;
    if (crc_step_q < CRC_STEP_W'(FIELD_CHUNKS)) begin
      crc_chunk = crc_feed[crc_step_q*CRC_BITS+:CRC_BITS];
    end
  end

  // Pick the code bit of the current header symbol
  assign info_bit = code_bit_q < CODE_BIT_W'(HDR_INFO_BITS);
  assign in_crc = msg_bit_q >= MSG_BIT_W'(HDR_CRC_LSB);
  assign msg_bit = in_crc ? crc_q[15] : fields_q[0];
  assign parity_fb = msg_bit ^ parity_q[PARITY_BITS-1];

  always_comb begin
    if (info_bit) begin
      code_bit = msg_bit;
    end else if (code_bit_q == CODE_BIT_W'(HDR_CW_BITS - 1)) begin
      code_bit = even_q;
    end else begin
      code_bit = parity_q[PARITY_BITS-1];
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
      crc_busy_q <= crc_step_q != CRC_STEP_W'(CRC_STEPS - 1);
    end else if (phs_active_i && info_bit) begin
      if (in_crc) begin
        crc_q <= {crc_q[14:0], 1'b0};
      end else begin
        fields_q <= {1'b0, fields_q[FIELD_BITS-1:1]};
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
      scr_q      <= SCR_LOAD;
    end else if (blk_start_i) begin
      msg_bit_q  <= '0;
      code_bit_q <= '0;
      parity_q   <= '0;
      even_q     <= 1'b0;
      scr_q      <= SCR_LOAD;
    end else if (phs_active_i) begin
      code_bit_q <= code_bit_q + 1'b1;
      scr_q      <= {scr_q[HSCR_LFSR_LEN-2:0], scr_q[HSCR_LFSR_TAP-1] ^ scr_q[HSCR_LFSR_LEN-1]};
      if (info_bit) begin
        msg_bit_q <= msg_bit_q + 1'b1;
        parity_q  <= {parity_q[PARITY_BITS-2:0], 1'b0} ^ (parity_fb ? GEN_LOW : '0);
      end else begin
        parity_q <= {parity_q[PARITY_BITS-2:0], 1'b0};
      end
      if (code_bit_q == CODE_BIT_W'(HDR_CW_BITS - 1)) begin
        even_q <= 1'b0;
      end else begin
        even_q <= even_q ^ code_bit;
      end
    end
  end

  `QPH_ASSERT_NEVER(a_crc_ready_before_header, clk_i, rst_ni, crc_busy_q && phs_active_i)
  `QPH_ASSERT_NEVER(a_message_overrun, clk_i, rst_ni,
                    phs_active_i && info_bit && msg_bit_q >= MSG_BIT_W'(HDR_MSG_BITS))
  `QPH_ASSERT_NEVER(a_start_mid_codeword, clk_i, rst_ni, blk_start_i && code_bit_q != '0)
  `QPH_ASSERT_KNOWN(a_header_bit_known, clk_i, rst_ni, phs_active_i ? hdr_bit_o : 1'b0)

endmodule
