// Quince-PHY shared definitions

package qph_pkg;

  // Line geometry
  localparam int unsigned SMALL_LEN = 160;
  localparam int unsigned GUARD_LEN = 16;
  localparam int unsigned PILOT_LEN = 128;
  localparam int unsigned NUM_SUBBLOCKS = 28;
  localparam int unsigned NUM_PHS = 14;
  localparam int unsigned NUM_S2 = 13;
  localparam int unsigned CW_SYMS = 988;
  localparam int unsigned CW_POINTS = 494;
  localparam int unsigned CW_PER_SB_FULL = 8;
  localparam int unsigned CW_PAYLOAD_BITS = 3150;

  function automatic int unsigned data_sb_len(int unsigned cw_per_sb);
    return cw_per_sb * CW_SYMS;
  endfunction

  function automatic int unsigned block_len(int unsigned cw_per_sb);
    return NUM_SUBBLOCKS * (SMALL_LEN + data_sb_len(cw_per_sb));
  endfunction

  function automatic int unsigned block_payload_bits(int unsigned cw_per_sb);
    return NUM_SUBBLOCKS * cw_per_sb * CW_PAYLOAD_BITS;
  endfunction

  // Advance of the 65-bit phase from one block to the next
  function automatic int unsigned phase65_step(int unsigned cw_per_sb);
    return block_payload_bits(cw_per_sb) % 65;
  endfunction

  // Generators, all in the register form of the S1 generator: the register
  // r[0..LEN-1] loads SEED with its most significant bit in r[0], r[0] is the
  // output, and each step shifts r[i] to r[i+1] and loads r[0] with
  // r[TAP-1] ^ r[LEN-1] for the polynomial 1 + x^TAP + x^LEN.
  localparam int unsigned S1_LFSR_LEN = 25;
  localparam int unsigned S1_LFSR_TAP = 22;
  localparam logic [24:0] S1_LFSR_SEED = 25'h0AC2B4B;

  localparam int unsigned S2_LFSR_LEN = 25;
  localparam int unsigned S2_LFSR_TAP = 3;
  localparam logic [24:0] S2_LFSR_SEED = 25'h1D3C2A5;

  localparam int unsigned BSCR_LFSR_LEN = 23;
  localparam int unsigned BSCR_LFSR_TAP = 18;
  localparam logic [22:0] BSCR_LFSR_SEED = 23'h2F4A1D;

  localparam int unsigned HSCR_LFSR_LEN = 23;
  localparam int unsigned HSCR_LFSR_TAP = 18;
  localparam logic [22:0] HSCR_LFSR_SEED = 23'h51C3A7;

  localparam int unsigned SSCR_LFSR_LEN = 11;
  localparam int unsigned SSCR_LFSR_TAP = 9;
  localparam logic [10:0] SSCR_LFSR_SEED = 11'h5A5;

  // Level-1 code: shortened narrow-sense BCH over GF(2^11)
  localparam int unsigned GF_M = 11;
  localparam logic [11:0] GF_POLY = 12'h805;
  localparam int unsigned BCH_N_FULL = 2047;
  localparam int unsigned BCH_N = 1976;
  localparam int unsigned BCH_K = 1668;
  localparam int unsigned BCH_T = 28;
  localparam int unsigned BCH_PARITY = 308;
  localparam int unsigned INFO_POINTS = 417;
  localparam int unsigned L1_BITS = 4;
  localparam int unsigned L2_BITS = 3;

  typedef logic [L1_BITS+L2_BITS-1:0] point_bits_t;

  // g(x), coefficient of x^i in bit i; built by dv/model/gen_bch_tables.py
  localparam logic [308:0] BCH_GEN = 309'h14b62490df07814d8899e9b9db626700d37a9049dbc0c4484ad6c549abae7e6f58a406cf86c0bd;

  typedef logic [GF_M-1:0] gf_t;

  // Header code: BCH(127, 113, t=2) over GF(2^7) with x^7 + x^3 + 1, plus an
  // overall even parity bit
  localparam int unsigned HDR_GF_M = 7;
  localparam logic [7:0] HDR_GF_POLY = 8'h89;
  localparam logic [14:0] HDR_BCH_GEN = 15'h4377;
  localparam int unsigned HDR_CW_BITS = 128;
  localparam int unsigned HDR_INFO_BITS = 113;
  localparam int unsigned HDR_MSG_BITS = NUM_PHS * HDR_INFO_BITS;

  // CRC-16 over the header message (x^16 + x^12 + x^5 + 1, preset to ones)
  localparam logic [15:0] CRC16_POLY = 16'h1021;
  localparam logic [15:0] CRC16_INIT = 16'hFFFF;

  // Fixed-point formats (W total bits, F fractional bits, two's complement)
  localparam int unsigned ADC_W = 9;
  localparam int unsigned DAC_W = 9;
  localparam int unsigned DAC_F = 4;
  localparam int unsigned PAM_W = 5;
  localparam int unsigned THP_TAP_W = 14;
  localparam int unsigned THP_TAP_F = 11;
  localparam int unsigned THP_X_W = 9;
  localparam int unsigned THP_X_F = 4;
  localparam int unsigned FFE_TAP_W = 16;
  localparam int unsigned FFE_TAP_F = 13;
  localparam int unsigned FFE_OUT_W = 14;
  localparam int unsigned FFE_OUT_F = 7;
  localparam int unsigned L2_COORD_W = 10;
  localparam int unsigned L2_COORD_F = 5;
  localparam int unsigned SCALE_W = 10;
  localparam int unsigned SCALE_F = 8;
  localparam int unsigned AMP_W = 9;
  localparam int unsigned GAIN_W = 8;
  localparam int unsigned FREQ_W = 24;
  localparam int unsigned NUM_TAPS = 16;

  typedef logic signed [ADC_W-1:0] adc_word_t;
  typedef logic signed [DAC_W-1:0] dac_word_t;
  typedef logic signed [PAM_W-1:0] pam_sym_t;
  typedef logic signed [THP_TAP_W-1:0] thp_tap_t;
  typedef logic signed [THP_X_W-1:0] thp_x_t;
  typedef logic signed [FFE_TAP_W-1:0] ffe_tap_t;
  typedef logic signed [FFE_OUT_W-1:0] ffe_out_t;
  typedef logic signed [L2_COORD_W-1:0] l2_coord_t;
  typedef logic [SCALE_W-1:0] scale_t;
  typedef logic [AMP_W-1:0] amp_t;
  typedef logic [GAIN_W-1:0] gain_t;
  typedef logic signed [FREQ_W-1:0] freq_word_t;

  // Tap sets, element 0 is the first tap (b1 for THP and feedback sets)
  typedef thp_tap_t [NUM_TAPS-1:0] thp_set_t;
  typedef ffe_tap_t [NUM_TAPS-1:0] ffe_set_t;

  typedef struct packed {
    l2_coord_t c1;
    l2_coord_t c0;
  } l2_point_t;

  // Default power of each stream
  localparam scale_t DATA_SCALE_UNIT = scale_t'(1 << SCALE_F);
  localparam amp_t PILOT_AMP_DEFAULT = amp_t'(144);
  localparam amp_t HDR_AMP_DEFAULT = amp_t'(144);

  // Pipeline latencies of the transmit path, request to output
  localparam int unsigned ENC_LAT = 8;
  localparam int unsigned THP_LAT = 6;
  localparam int unsigned TX_DATA_LEAD = ENC_LAT + THP_LAT;

  // Positions inside a block, a sub-block and a codeword
  localparam int unsigned SB_INDEX_W = $clog2(NUM_SUBBLOCKS);
  localparam int unsigned SYM_INDEX_W = 13;
  localparam int unsigned CW_INDEX_W = 3;
  localparam int unsigned CW_SYM_INDEX_W = 10;
  localparam int unsigned POINT_INDEX_W = $clog2(CW_POINTS);

  typedef logic [SB_INDEX_W-1:0] sb_index_t;
  typedef logic [SYM_INDEX_W-1:0] sym_index_t;
  typedef logic [CW_INDEX_W-1:0] cw_index_t;
  typedef logic [CW_SYM_INDEX_W-1:0] cw_sym_t;
  typedef logic [POINT_INDEX_W-1:0] point_index_t;

  // Codeword number in a block, and the decoder buffer slot of a codeword
  localparam int unsigned CW_NUM_W = 8;
  localparam int unsigned CW_SLOT_W = 2;

  typedef logic [CW_NUM_W-1:0] cw_num_t;
  typedef logic [CW_SLOT_W-1:0] cw_slot_t;

  // Sub-block kinds and receive position tag
  typedef enum logic [1:0] {
    SB_S1   = 2'd0,
    SB_PHS  = 2'd1,
    SB_S2   = 2'd2,
    SB_DATA = 2'd3
  } sb_kind_e;

  typedef struct packed {
    logic       blk_start;
    sb_kind_e   kind;
    sb_index_t  sb_index;
    logic [3:0] small_index;
    sym_index_t sym;
    cw_index_t  cw;
    cw_sym_t    cw_sym;
  } rx_tag_t;

  // Transmit data-symbol request from the framer
  typedef struct packed {
    logic      blk_first;
    logic      sb_first;
    logic      cw_first;
    logic      tap_switch;
    sb_index_t sb_index;
    cw_index_t cw;
    cw_sym_t   cw_sym;
  } tx_req_t;

  // Codeword tag carried through the decoder
  typedef struct packed {
    logic    blk_first;
    cw_num_t cw_num;
  } cw_tag_t;

  // 64B/65B block: bit 0 of the stream is the control flag
  typedef struct packed {
    logic [63:0] payload;
    logic        ctrl;
  } blk65_t;

  typedef enum logic [2:0] {
    CK_IDLE  = 3'd0,
    CK_START = 3'd1,
    CK_TERM  = 3'd2,
    CK_ERROR = 3'd3
  } ctrl_kind_e;

  // Control type byte: {parity, bad, kind, lane}, even parity over bits 6:0
  typedef struct packed {
    logic       parity;
    logic       bad;
    ctrl_kind_e kind;
    logic [2:0] lane;
  } ctrl_type_t;

  // Client byte
  typedef logic [7:0] gmii_data_t;

  localparam gmii_data_t GMII_PREAMBLE = 8'h55;
  localparam gmii_data_t GMII_SFD = 8'hD5;
  localparam gmii_data_t GMII_FALSE_CARRIER = 8'h0E;
  localparam int unsigned MIN_GAP_BYTES = 8;

  typedef struct packed {
    gmii_data_t data;
    logic       en;
    logic       er;
  } gmii_byte_t;

  // Client buffer entry: eight lanes, lane 0 first on the wire
  typedef struct packed {
    gmii_byte_t [7:0] lane;
  } client_word_t;

  // Startup state as reported in the header
  typedef enum logic [2:0] {
    LS_S1_ONLY = 3'd0,
    LS_TRAIN   = 3'd1,
    LS_OFFER   = 3'd2,
    LS_DATA    = 3'd3
  } link_state_e;

  // Timing loop settings from the registers
  localparam int unsigned TIM_GEARS = 3;
  localparam int unsigned TIM_SHIFT_W = 5;
  localparam int unsigned TIM_LENGTH_W = 8;
  localparam int unsigned TIM_THRESH_W = 13;
  localparam int unsigned TIM_COUNT_W = 8;
  localparam int unsigned TIM_DD_LENGTH_W = 4;
  localparam int unsigned TIM_LOAD_LENGTH_W = 4;
  localparam int unsigned TIM_OFFSET_W = 6;
  localparam int unsigned TIM_TED_W = 14;
  localparam int unsigned TIM_GEAR_W = 2;
  localparam int unsigned TIM_CLIP_W = 13;
  localparam int unsigned TIM_FILTER_W = 4;

  typedef struct packed {
    logic [TIM_SHIFT_W-1:0] kp;
    logic [TIM_SHIFT_W-1:0] ki;
  } loop_gain_t;

  typedef struct packed {
    loop_gain_t [TIM_GEARS-1:0] gear;
    logic [1:0][TIM_LENGTH_W-1:0] gear_length;
    loop_gain_t dd_gain;
    logic [TIM_DD_LENGTH_W-1:0] dd_length;
    logic [TIM_SHIFT_W-1:0] dd_shift;
    logic pilot_in_data;
    logic pilot_s1;
    logic signed [TIM_TED_W-1:0] ted_offset;
    logic [TIM_THRESH_W-1:0] lock_thresh;
    logic [TIM_THRESH_W-1:0] unlock_thresh;
    logic [TIM_COUNT_W-1:0] lock_count;
    logic [TIM_COUNT_W-1:0] unlock_count;
    logic phase_load_enable;
    logic [TIM_LOAD_LENGTH_W-1:0] phase_load_length;
    logic signed [TIM_OFFSET_W-1:0] phase_offset;
    logic [TIM_CLIP_W-1:0] pilot_clip;
    loop_gain_t s1_gain;
    logic [TIM_FILTER_W-1:0] dd_mean;
    logic [TIM_FILTER_W-1:0] dd_track;
    logic signed [TIM_TED_W-1:0] dd_bias;
    logic [TIM_CLIP_W-1:0] dd_limit;
  } timing_cfg_t;

  // Gears 0 and 1 pull in, gear 2 tracks
  localparam loop_gain_t [TIM_GEARS-1:0] LOOP_GAIN_RESET = {
    loop_gain_t'{kp: 5'd9, ki: 5'd13},
    loop_gain_t'{kp: 5'd8, ki: 5'd11},
    loop_gain_t'{kp: 5'd7, ki: 5'd10}
  };
  localparam loop_gain_t [TIM_GEARS-1:0] LOOP_GAIN_SHORT_RESET = {
    loop_gain_t'{kp: 5'd6, ki: 5'd10},
    loop_gain_t'{kp: 5'd5, ki: 5'd8},
    loop_gain_t'{kp: 5'd4, ki: 5'd7}
  };
  localparam loop_gain_t DD_GAIN_RESET = '{kp: 5'd1, ki: 5'd6};
  localparam loop_gain_t S1_GAIN_RESET = '{kp: 5'd11, ki: 5'd12};
  localparam loop_gain_t S1_GAIN_SHORT_RESET = '{kp: 5'd8, ki: 5'd9};

  localparam timing_cfg_t TIMING_CFG_RESET = '{
      gear: LOOP_GAIN_RESET,
      gear_length: {8'd13, 8'd8},
      dd_gain: DD_GAIN_RESET,
      dd_length: 4'd8,
      dd_shift: 5'd10,
      pilot_in_data: 1'b0,
      pilot_s1: 1'b0,
      ted_offset: -14'sd1638,
      lock_thresh: 13'd409,
      unlock_thresh: 13'd1228,
      lock_count: 8'd4,
      unlock_count: 8'd1,
      phase_load_enable: 1'b1,
      phase_load_length: 4'd12,
      phase_offset: 6'sd0,
      pilot_clip: 13'd1024,
      s1_gain: S1_GAIN_RESET,
      dd_mean: 4'd4,
      dd_track: 4'd4,
      dd_bias: '0,
      dd_limit: 13'd96
  };

  // Shortened blocks carry their pilots seven times closer, so they start with
  // the larger gains that the acquisition guide gives for that size. Their
  // coarse frequency error is larger too, and the phase load made pull-in
  // worse there, so it stays off at that size.
  function automatic timing_cfg_t timing_cfg_reset(int unsigned cw_per_sb);
    timing_cfg_t cfg = TIMING_CFG_RESET;
    if (cw_per_sb == 1) begin
      cfg.gear              = LOOP_GAIN_SHORT_RESET;
      cfg.s1_gain           = S1_GAIN_SHORT_RESET;
      cfg.phase_load_enable = 1'b0;
      cfg.phase_offset      = 6'sd9;
    end
    return cfg;
  endfunction

  // Timing loop status for the registers
  typedef struct packed {
    logic                        lock;
    logic [TIM_GEAR_W-1:0]       gear;
    logic                        dd;
    freq_word_t                  freq_word;
    logic signed [TIM_TED_W-1:0] dd_offset;
  } timing_status_t;

  // Equalizer adaptation mode, set by the startup machine
  typedef enum logic [1:0] {
    EQ_MODE_FIXED    = 2'd0,
    EQ_MODE_TRAIN    = 2'd1,
    EQ_MODE_DATA     = 2'd2,
    EQ_MODE_FALLBACK = 2'd3
  } eq_mode_e;

  // Equalizer report to the startup machine
  typedef struct packed {
    logic     converged;
    logic     offer_valid;
    thp_set_t offer_taps;
  } eq_report_t;

  // Link controller numbers and settings
  localparam int unsigned THP_SET_NUM_W = 4;
  localparam int unsigned LINK_LIMIT_W = 4;
  localparam int unsigned LINK_RUN_W = 8;
  localparam int unsigned LINK_BLOCKS_W = 8;
  localparam int unsigned LINK_QUALITY_W = 8;
  localparam int unsigned LINK_EVENTS_W = 16;
  localparam int unsigned LINK_COUNT_W = 32;
  localparam int unsigned PHASE65_W = 7;
  localparam int unsigned BLK_COUNT_W = 16;
  localparam int unsigned COUNTDOWN_W = 4;

  typedef logic [THP_SET_NUM_W-1:0] thp_set_num_t;
  typedef logic [LINK_LIMIT_W-1:0] link_limit_t;
  typedef logic [LINK_RUN_W-1:0] link_run_t;
  typedef logic [LINK_BLOCKS_W-1:0] link_blocks_t;
  typedef logic [LINK_QUALITY_W-1:0] link_quality_t;
  typedef logic [LINK_EVENTS_W-1:0] link_events_t;
  typedef logic [LINK_COUNT_W-1:0] link_count_t;
  typedef logic [PHASE65_W-1:0] phase65_t;
  typedef logic [BLK_COUNT_W-1:0] blk_count_t;
  typedef logic [COUNTDOWN_W-1:0] countdown_t;

  // Bits corrected in one header codeword
  localparam int unsigned HDR_CORRECTED_W = 2;
  typedef logic [HDR_CORRECTED_W-1:0] hdr_corrected_t;

  // Header fields and THP load from the link controller to its own transmitter
  typedef struct packed {
    logic          offer_valid;
    thp_set_num_t  offer_set;
    thp_set_t      offer_taps;
    link_quality_t link_quality;
    logic          fallback_req;
    logic          rx_up;
    logic          load_valid;
    thp_set_num_t  load_seq;
    thp_set_num_t  load_set;
    thp_set_t      load_taps;
  } link_tx_t;

  // Cause of the last relink of the startup machine
  typedef enum logic [2:0] {
    RELINK_NONE    = 3'd0,
    RELINK_TIMING  = 3'd1,
    RELINK_S1      = 3'd2,
    RELINK_HEADER  = 3'd3,
    RELINK_PARTNER = 3'd4,
    RELINK_TIMEOUT = 3'd5,
    RELINK_FAILED  = 3'd6
  } relink_cause_e;

  // Step of a fallback inside Data
  typedef enum logic [1:0] {
    FB_IDLE  = 2'd0,
    FB_TRAIN = 2'd1,
    FB_OFFER = 2'd2,
    FB_HOLD  = 2'd3
  } fallback_e;

  // Reset rendezvous state of a clock-domain crossing, in Gray order
  typedef logic [1:0] cdc_state_t;

  // Header message, bit 0 first on the line
  typedef struct packed {
    logic [15:0]   crc;
    logic [1123:0] spare;
    logic [31:0]   lpi_rsvd;
    logic [127:0]  rra_rsvd;
    logic [4:0]    flags_rsvd;
    logic          rx_up;
    logic          fallback_req;
    logic          offer_valid;
    link_quality_t link_quality;
    thp_set_t      offer_taps;
    thp_set_num_t  offer_set;
    countdown_t    countdown;
    thp_set_num_t  next_set;
    thp_set_num_t  tx_set;
    phase65_t      phase65;
    blk_count_t    blk_count;
    link_state_e   state;
  } hdr_msg_t;

  localparam int unsigned HDR_CRC_LSB = HDR_MSG_BITS - 16;

  // Message bits 0 to HDR_FIELD_BITS - 1 carry fields, the rest up to the CRC are zero
  localparam int unsigned HDR_FIELD_BITS = 277;

  // Outcome of a header message at the receiver
  typedef struct packed {
    logic     valid;
    hdr_msg_t msg;
  } hdr_rx_t;

  // Test patterns of the framer
  typedef enum logic [2:0] {
    TM_NORMAL   = 3'd0,
    TM_S1_ONLY  = 3'd1,
    TM_PAM16    = 3'd2,
    TM_PAM2     = 3'd3,
    TM_ZEROS    = 3'd4
  } test_mode_e;

endpackage
