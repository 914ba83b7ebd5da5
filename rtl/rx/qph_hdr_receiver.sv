// Header receiver

`include "qph_assert.svh"

module qph_hdr_receiver (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    eq_valid_i,
    input  qph_pkg::ffe_out_t       eq_i,
    input  qph_pkg::rx_tag_t        eq_tag_i,
    input  logic                    locked_i,
    output logic                    hdr_valid_o,
    output qph_pkg::hdr_msg_t       hdr_msg_o,
    output logic                    hdr_fail_o,
    output logic                    phs_done_o,
    output qph_pkg::hdr_corrected_t phs_corrected_o
);

  import qph_pkg::*;

  // Message bits from here up to the CRC are reserved and not kept
  localparam int unsigned FIELD_BITS = HDR_FIELD_BITS;
  localparam int unsigned CODE_BIT_W = $clog2(HDR_CW_BITS);
  localparam int unsigned MSG_BIT_W = $clog2(HDR_MSG_BITS + 1);
  localparam int unsigned SYM_W = $bits(eq_tag_i.sym);
  localparam int unsigned PHS_W = $bits(eq_tag_i.small_index);
  localparam logic [HSCR_LFSR_LEN-1:0] SCR_LOAD = {<<{HSCR_LFSR_SEED}};

  // Header symbol position
  logic hdr_sym;
  logic [CODE_BIT_W-1:0] bit_index;
  logic is_first;
  logic expected;

  // Attempt state
  logic active_q;
  logic received_q;
  logic [PHS_W-1:0] exp_phs_q;
  logic [CODE_BIT_W-1:0] exp_bit_q;
  logic [PHS_W-1:0] decoded_q;
  logic bad_q;
  logic abort;
  logic take;
  logic conclude;

  // Descrambler
  logic [HSCR_LFSR_LEN-1:0] scr_q;
  logic scr_bit;
  logic code_bit;

  // Decoder
  logic dec_busy;
  logic dec_info_valid;
  logic dec_info_bit;
  logic dec_done;
  logic dec_ok;
  hdr_corrected_t dec_corrected;

  // Message assembly
  logic [MSG_BIT_W-1:0] msg_bit_q;
  logic [15:0] crc_q;
  logic [FIELD_BITS-1:0] fields_q;
  logic [15:0] crc_field_q;
  logic hdr_valid_q;
  logic hdr_fail_q;
  hdr_msg_t hdr_msg_q;
  hdr_msg_t hdr_msg_d;
  logic accept;

  // Locate header symbols by their tag
  assign hdr_sym = eq_valid_i && eq_tag_i.kind == SB_PHS && eq_tag_i.sym >= SYM_W'(GUARD_LEN) &&
      eq_tag_i.sym < SYM_W'(GUARD_LEN + PILOT_LEN);
  assign bit_index = eq_tag_i.sym[CODE_BIT_W-1:0] - CODE_BIT_W'(GUARD_LEN);
  assign is_first = hdr_sym && locked_i && eq_tag_i.small_index == '0 && bit_index == '0;
  assign expected = hdr_sym && !received_q && eq_tag_i.small_index == exp_phs_q &&
      bit_index == exp_bit_q && !(exp_bit_q == '0 && dec_busy);

  // Give up on a header when a symbol is missing or out of place
  always_comb begin
    abort = 1'b0;
    if (active_q) begin
      if (!locked_i || (eq_valid_i && eq_tag_i.blk_start)) begin
        abort = 1'b1;
      end else if (hdr_sym && !expected) begin
        abort = 1'b1;
      end else if (exp_bit_q != '0 && eq_valid_i && !expected) begin
        abort = 1'b1;
      end
    end
  end

  assign take = is_first || (active_q && !abort && expected);
  assign conclude = active_q && !abort && dec_done && decoded_q == PHS_W'(NUM_PHS - 1);

  // Track the position of the next header bit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q   <= 1'b0;
      received_q <= 1'b0;
      exp_phs_q  <= '0;
      exp_bit_q  <= '0;
      decoded_q  <= '0;
      bad_q      <= 1'b0;
    end else begin
      if (is_first) begin
        active_q   <= 1'b1;
        received_q <= 1'b0;
        exp_phs_q  <= '0;
        exp_bit_q  <= CODE_BIT_W'(1);
        decoded_q  <= '0;
        bad_q      <= 1'b0;
      end else if (abort || conclude) begin
        active_q <= 1'b0;
      end else begin
        if (take) begin
          exp_bit_q <= exp_bit_q + 1'b1;
          if (exp_bit_q == CODE_BIT_W'(HDR_CW_BITS - 1)) begin
            exp_phs_q  <= exp_phs_q + 1'b1;
            received_q <= exp_phs_q == PHS_W'(NUM_PHS - 1);
          end
        end
        if (active_q && dec_done) begin
          decoded_q <= decoded_q + 1'b1;
          bad_q     <= bad_q || !dec_ok;
        end
      end
    end
  end

  // Slice and descramble, restarting the scrambler at PHS0
  assign scr_bit  = is_first ? HSCR_LFSR_SEED[HSCR_LFSR_LEN-1] : scr_q[0];
  assign code_bit = eq_i[FFE_OUT_W-1] ^ scr_bit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scr_q <= SCR_LOAD;
    end else if (is_first) begin
      scr_q <= {SCR_LOAD[HSCR_LFSR_LEN-2:0], SCR_LOAD[HSCR_LFSR_TAP-1] ^ SCR_LOAD[HSCR_LFSR_LEN-1]};
    end else if (take) begin
      scr_q <= {scr_q[HSCR_LFSR_LEN-2:0], scr_q[HSCR_LFSR_TAP-1] ^ scr_q[HSCR_LFSR_LEN-1]};
    end
  end

  qph_hdr_bch_dec u_bch_dec (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (abort),
      .start_i     (take && (is_first || exp_bit_q == '0)),
      .bit_valid_i (take),
      .bit_i       (code_bit),
      .busy_o      (dec_busy),
      .info_valid_o(dec_info_valid),
      .info_bit_o  (dec_info_bit),
      .done_o      (dec_done),
      .ok_o        (dec_ok),
      .corrected_o (dec_corrected)
  );

  // Gather the corrected message bits and run the CRC over all of them. The decoder
  // releases a PHS before its decision, so a failed PHS only marks the message bad.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_bit_q   <= '0;
      crc_q       <= CRC16_INIT;
      fields_q    <= '0;
      crc_field_q <= '0;
    end else if (is_first) begin
      msg_bit_q <= '0;
      crc_q     <= CRC16_INIT;
    end else if (dec_info_valid && active_q) begin
      msg_bit_q <= msg_bit_q + 1'b1;
      crc_q <= {crc_q[14:0], 1'b0} ^ ((dec_info_bit ^ crc_q[15]) ? CRC16_POLY : 16'h0000);
      if (msg_bit_q < MSG_BIT_W'(FIELD_BITS)) begin
        fields_q <= {dec_info_bit, fields_q[FIELD_BITS-1:1]};
      end
      if (msg_bit_q >= MSG_BIT_W'(HDR_CRC_LSB)) begin
        crc_field_q <= {dec_info_bit, crc_field_q[15:1]};
      end
    end
  end

  // Report the outcome of each header
  assign accept = conclude && !bad_q && dec_ok && crc_q == '0;

  always_comb begin
    hdr_msg_d                 = '0;
    hdr_msg_d[FIELD_BITS-1:0] = fields_q;
    hdr_msg_d.crc             = crc_field_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_valid_q <= 1'b0;
      hdr_fail_q  <= 1'b0;
      hdr_msg_q   <= '0;
    end else begin
      hdr_valid_q <= accept;
      hdr_fail_q  <= abort || (conclude && !accept);
      if (accept) begin
        hdr_msg_q <= hdr_msg_d;
      end
    end
  end

  assign hdr_valid_o = hdr_valid_q;
  assign hdr_fail_o = hdr_fail_q;
  assign hdr_msg_o = hdr_msg_q;
  assign phs_done_o = dec_done && dec_ok && active_q;
  assign phs_corrected_o = dec_corrected;

  `QPH_ASSERT_NEVER(a_valid_and_fail, clk_i, rst_ni, hdr_valid_q && hdr_fail_q)
  `QPH_ASSERT_NEVER(a_message_overrun, clk_i, rst_ni,
                    dec_info_valid && active_q && msg_bit_q >= MSG_BIT_W'(HDR_MSG_BITS))
  `QPH_ASSERT(a_message_complete, clk_i, rst_ni, !conclude || msg_bit_q == MSG_BIT_W'(HDR_MSG_BITS))
  `QPH_ASSERT_KNOWN(a_slice_known, clk_i, rst_ni, take ? code_bit : 1'b0)

endmodule
