// Acquisition testbench helpers

package tb_acq_pkg;
  import qph_pkg::*;

  localparam int PILOT_AMP = 144;
  localparam real NOISELESS_DB = 300.0;
  localparam int ACQ_LAT = 11;
  localparam int TED_LAT = 17;
  localparam int DD_LAT = 4;
  localparam longint FREQ_LIMIT = (64'sd1 <<< 23) - 1;
  localparam int LOCK_LAT = 9;
  localparam int PHASE_LAT = 7;
  localparam int TED_ONE = 4096;
  localparam int TED_MAX = 8191;
  localparam int INT_F = 8;
  localparam longint INTEG_MAX = (64'sd1 <<< 31) - 1;
  localparam longint INTEG_MIN = -(64'sd1 <<< 31);
  localparam int S1_CHECK = 32'h223ACE19;

  // Output bits of a generator exactly as the specification words it
  function automatic void spec_lfsr(int len, int tap, int unsigned seed, int count, ref bit bits[]);
    bit r[];
    bit feedback;
    r = new[len];
    for (int i = 0; i < len; i++) r[i] = bit'((seed >> (len - 1 - i)) & 1);
    bits = new[count];
    for (int n = 0; n < count; n++) begin
      bits[n]  = r[0];
      feedback = r[tap-1] ^ r[len-1];
      for (int i = len - 1; i > 0; i--) r[i] = r[i-1];
      r[0] = feedback;
    end
  endfunction

  // Receive position tag of a block position
  function automatic rx_tag_t tag_at(int pos, int cw_per_sb);
    rx_tag_t tag;
    int sb_len;
    int sb;
    int offset;
    sb_len = int'(SMALL_LEN) + cw_per_sb * int'(CW_SYMS);
    sb = pos / sb_len;
    offset = pos % sb_len;
    tag = '0;
    tag.blk_start = pos == 0;
    tag.sb_index = 5'(sb);
    if (offset < int'(SMALL_LEN)) begin
      tag.sym = 13'(offset);
      if (sb == 0) begin
        tag.kind = SB_S1;
      end else if (sb % 2 == 1) begin
        tag.kind = SB_PHS;
        tag.small_index = 4'((sb - 1) / 2);
      end else begin
        tag.kind = SB_S2;
        tag.small_index = 4'((sb - 2) / 2);
      end
    end else begin
      tag.kind = SB_DATA;
      tag.sym = 13'(offset - int'(SMALL_LEN));
      tag.cw = 3'((offset - int'(SMALL_LEN)) / int'(CW_SYMS));
      tag.cw_sym = 10'((offset - int'(SMALL_LEN)) % int'(CW_SYMS));
    end
    return tag;
  endfunction

  function automatic string tag_text(rx_tag_t tag);
    return $sformatf(
        "start %0d kind %0d sb %0d small %0d sym %0d cw %0d cw_sym %0d",
        tag.blk_start,
        tag.kind,
        tag.sb_index,
        tag.small_index,
        tag.sym,
        tag.cw,
        tag.cw_sym
    );
  endfunction

  function automatic longint sat_integ(longint value);
    if (value > INTEG_MAX) return INTEG_MAX;
    if (value < INTEG_MIN) return INTEG_MIN;
    return value;
  endfunction

  function automatic int integ_to_freq(longint value);
    return int'(sat_integ(value) >>> INT_F);
  endfunction

  // Frequency word that cancels a transmit clock offset
  function automatic int ppm_word(real ppm);
    return int'($rtoi(ppm * 4294.967296 + (ppm >= 0 ? 0.5 : -0.5)));
  endfunction

endpackage
