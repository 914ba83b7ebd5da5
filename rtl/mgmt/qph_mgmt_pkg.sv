// Management definitions

package qph_mgmt_pkg;

  import qph_pkg::*;

  localparam int unsigned COUNT_W = 32;
  localparam int unsigned LINK_DROPS_W = 4;

  // Length of the software reset request in clk_tx_i cycles, long enough for
  // two-flop synchronizers in the 125 MHz client domain
  localparam int unsigned SW_RESET_CYCLES = 32;

  // Cycles from a register read request to its data
  localparam int unsigned READ_LAT = 3;

  typedef logic [COUNT_W-1:0] count_t;

  // Number of the last statistics snapshot
  localparam int unsigned SNAPSHOT_SEQ_W = 8;

  typedef logic [SNAPSHOT_SEQ_W-1:0] snapshot_seq_t;

  // PHY identity, register words and addresses
  localparam int unsigned PHY_ID_W = 32;
  localparam int unsigned PHY_ADDR_W = 5;
  localparam int unsigned C22_ADDR_W = 5;
  localparam int unsigned EXT_ADDR_W = 16;
  localparam int unsigned REG_WORD_W = 16;

  typedef logic [PHY_ID_W-1:0] phy_id_t;
  typedef logic [PHY_ADDR_W-1:0] phy_addr_t;
  typedef logic [C22_ADDR_W-1:0] c22_addr_t;
  typedef logic [EXT_ADDR_W-1:0] ext_addr_t;
  typedef logic [REG_WORD_W-1:0] reg_word_t;

  // Tap registers, in blocks of NUM_TAPS addresses whose low bits pick the tap
  localparam int unsigned TAP_INDEX_W = $clog2(NUM_TAPS);
  localparam int unsigned TAP_BLOCK_W = EXT_ADDR_W - TAP_INDEX_W;

  typedef logic [TAP_INDEX_W-1:0] tap_index_t;
  typedef logic [TAP_BLOCK_W-1:0] tap_block_t;

  // Acquisition settings, as wide as the ports of qph_acq
  localparam int unsigned S1_MISS_LIMIT_W = 4;
  localparam int unsigned ACQ_THRESHOLD_W = 8;
  localparam int unsigned AGC_TARGET_W = 8;
  localparam int unsigned MAIN_LAG_W = 4;

  typedef logic [S1_MISS_LIMIT_W-1:0] s1_miss_limit_t;
  typedef logic [ACQ_THRESHOLD_W-1:0] acq_threshold_t;
  typedef logic [AGC_TARGET_W-1:0] agc_level_t;
  typedef logic [MAIN_LAG_W-1:0] main_lag_t;

  // Register blocks of the extended map, and one address range of the map
  typedef enum logic [3:0] {
    TGT_NONE     = 4'd0,
    TGT_SETTINGS = 4'd1,
    TGT_COEF     = 4'd2,
    TGT_COUNTERS = 4'd3,
    TGT_STATS    = 4'd4,
    TGT_STATUS   = 4'd5,
    TGT_ADAPT    = 4'd6,
    TGT_TIMING   = 4'd7,
    TGT_LINK     = 4'd8
  } ext_target_e;

  typedef struct packed {
    ext_addr_t   first;
    ext_addr_t   last;
    ext_target_e target;
  } ext_range_t;

  // Client frames dropped in one cycle, as the PCS writer reports them
  localparam int unsigned DROP_W = 6;

  typedef logic [DROP_W-1:0] drop_count_t;
  typedef qph_pcs_tx_pkg::fill_t tx_fill_t;
  typedef qph_msd2_pkg::fill_t ebuf_fill_t;

  // Part of a Clause 22 frame
  typedef enum logic [2:0] {
    MDIO_IDLE  = 3'd0,
    MDIO_START = 3'd1,
    MDIO_OP    = 3'd2,
    MDIO_ADDR  = 3'd3,
    MDIO_TURN  = 3'd4,
    MDIO_DATA  = 3'd5
  } mdio_state_e;

  // Register access from the MDIO frame engine
  typedef struct packed {
    logic      rd;
    logic      wr;
    c22_addr_t addr;
    reg_word_t wdata;
  } mdio_req_t;

  // Access to the extended map
  typedef struct packed {
    logic      rd;
    logic      wr;
    ext_addr_t addr;
    reg_word_t wdata;
  } ext_req_t;

  // Settings used in the rx domain
  typedef struct packed {
    logic           force_data;
    logic           loop_hold;
    logic           agc_hold;
    freq_word_t     freq_word;
    gain_t          gain;
    amp_t           pilot_amp;
    amp_t           hdr_amp;
    s1_miss_limit_t s1_miss_limit;
    link_limit_t    hdr_fail_limit;
    link_limit_t    fail_blocks;
    link_run_t      link_up_run;
    link_quality_t  quality_threshold;
    acq_threshold_t acq_threshold;
    agc_level_t     agc_target;
    main_lag_t      main_lag;
    logic           auto_start;
    logic           fallback_enable;
    link_blocks_t   train_timeout;
    link_blocks_t   offer_timeout;
    link_blocks_t   data_timeout;
  } rx_cfg_t;

  // Register settings, with the amplitudes used in both directions
  typedef struct packed {
    rx_cfg_t    rx;
    test_mode_e test_mode;
    countdown_t countdown_len;
    scale_t     data_scale;
  } settings_t;

  localparam rx_cfg_t RX_CFG_RESET = '{
      force_data: 1'b0,
      loop_hold: 1'b0,
      agc_hold: 1'b0,
      freq_word: '0,
      gain: gain_t'(128),
      pilot_amp: PILOT_AMP_DEFAULT,
      hdr_amp: HDR_AMP_DEFAULT,
      s1_miss_limit: 4'd4,
      hdr_fail_limit: 4'd8,
      fail_blocks: 4'd2,
      link_up_run: 8'd64,
      quality_threshold: 8'd64,
      acq_threshold: 8'd64,
      agc_target: 8'd64,
      main_lag: 4'd2,
      auto_start: 1'b1,
      fallback_enable: 1'b1,
      train_timeout: 8'd16,
      offer_timeout: 8'd8,
      data_timeout: 8'd16
  };

  localparam settings_t SETTINGS_RESET = '{
      rx: RX_CFG_RESET,
      test_mode: TM_NORMAL,
      countdown_len: 4'd4,
      data_scale: DATA_SCALE_UNIT
  };

  // Word sent to the rx domain: the equalizer commit and the rx settings
  typedef struct packed {
    qph_eq_pkg::eq_cfg_t eq;
    rx_cfg_t             cfg;
  } rx_word_t;

  localparam rx_word_t RX_WORD_RESET = '{eq: '0, cfg: RX_CFG_RESET};

  // Counters, one index each
  typedef enum logic [3:0] {
    CNT_HDR_FAIL         = 4'd0,
    CNT_HDR_GOOD         = 4'd1,
    CNT_HDR_CORRECTED    = 4'd2,
    CNT_CW_FAIL          = 4'd3,
    CNT_CW_CORRECTED     = 4'd4,
    CNT_BLK_ERR          = 4'd5,
    CNT_PHASE_MISMATCH   = 4'd6,
    CNT_FRAME_DROP       = 4'd7,
    CNT_CLIENT_FRAME_CUT = 4'd8,
    CNT_TX_FRAME_CUT     = 4'd9,
    CNT_TX_IDLE_INSERT   = 4'd10,
    CNT_TX_IDLE_DELETE   = 4'd11,
    CNT_RX_IDLE_INSERT   = 4'd12,
    CNT_RX_IDLE_DELETE   = 4'd13,
    CNT_EBUF_BAD_FRAME   = 4'd14
  } counter_e;

  localparam int unsigned NUM_COUNTERS = 15;

  typedef count_t [NUM_COUNTERS-1:0] counters_t;

  // rx domain snapshot
  localparam int unsigned RX_COUNTERS = 7;

  typedef struct packed {
    link_state_e             link_state;
    logic                    link_up;
    logic                    rx_up;
    logic [LINK_DROPS_W-1:0] link_drops;
    logic                    locked;
    logic                    phase_locked;
    link_state_e             partner_state;
    logic                    partner_rx_up;
    thp_set_num_t            partner_tx_set;
    thp_set_num_t            partner_next_set;
    logic                    partner_switch_pending;
    logic                    eq_armed;
    logic                    eq_live;
    qph_eq_pkg::commit_seq_t eq_active_seq;
    ebuf_fill_t              ebuf_fill;
    link_events_t            relink_count;
    link_events_t            fallback_count;
    link_quality_t           link_quality;
    relink_cause_e           relink_cause;
    logic                    fallback;
  } rx_status_t;

  typedef struct packed {
    count_t [RX_COUNTERS-1:0] count;   // CNT_HDR_FAIL to CNT_PHASE_MISMATCH
    rx_status_t               status;
  } rx_snap_t;

  // Client domain snapshot
  typedef struct packed {
    count_t frame_drop;
    count_t frame_cut;
    count_t idle_insert;
    count_t idle_delete;
    count_t ebuf_bad_frame;
  } client_snap_t;

  // tx domain status from the framer and the PCS
  typedef struct packed {
    blk_count_t   blk_count;
    thp_set_num_t tx_set;
    countdown_t   countdown;
    logic         switch_pending;
    logic         fill_valid;
    tx_fill_t     fill;
  } tx_status_t;

endpackage
