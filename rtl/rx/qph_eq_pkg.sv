// Equalizer configuration

package qph_eq_pkg;

  localparam int unsigned COMMIT_SEQ_W = 8;
  localparam int unsigned SET_NUM_W = 4;
  localparam int unsigned MAIN_DELAY_W = 4;

  // Cycles from smp_valid_i to eq_valid_o, for every main-tap delay
  localparam int unsigned EQ_LAT = 21;

  typedef logic [COMMIT_SEQ_W-1:0] commit_seq_t;
  typedef logic [SET_NUM_W-1:0] set_num_t;
  typedef logic [MAIN_DELAY_W-1:0] main_delay_t;

  // Coefficient commit from management, ffe_taps in the least significant bits
  typedef struct packed {
    commit_seq_t       commit_seq;
    logic              apply_now;
    set_num_t          partner_set;
    qph_pkg::thp_set_t fb_taps;
    main_delay_t       main_delay;
    qph_pkg::ffe_set_t ffe_taps;
  } eq_cfg_t;

  // Adaptation formats
  localparam int unsigned FFE_ACC_W = 24;
  localparam int unsigned FFE_ACC_F = 21;
  localparam int unsigned FB_ACC_W = 22;
  localparam int unsigned FB_ACC_F = 19;
  localparam int unsigned ERR_W = 15;
  localparam int unsigned POWER_W = 40;
  localparam int unsigned EST_W = 20;
  localparam int unsigned NUM_GEARS = 4;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned LENGTH_W = 8;
  localparam int unsigned RUN_W = 4;
  localparam int unsigned LAG_W = 4;
  localparam int unsigned REG_W = 16;
  localparam int unsigned FFE_DELTA_W = 25;
  localparam int unsigned FB_DELTA_W = 26;

  // Positions from an error to the first FFE use of its update
  localparam int unsigned UPD_LAT = 10;

  typedef logic [SHIFT_W-1:0] shift_t;
  typedef logic [LAG_W-1:0] lag_value_t;
  typedef logic [1:0] gear_num_t;
  typedef logic signed [FFE_ACC_W-1:0] ffe_acc_t;
  typedef logic signed [FB_ACC_W-1:0] fb_acc_t;
  typedef logic signed [ERR_W-1:0] err_t;
  typedef logic signed [FFE_DELTA_W-1:0] ffe_delta_t;
  typedef logic signed [FB_DELTA_W-1:0] fb_delta_t;
  typedef logic signed [EST_W-1:0] est_sum_t;
  typedef ffe_acc_t [qph_pkg::NUM_TAPS-1:0] ffe_bank_t;
  typedef fb_acc_t [qph_pkg::NUM_TAPS-1:0] fb_bank_t;
  typedef logic [qph_pkg::NUM_TAPS-1:0][REG_W-1:0] est_regs_t;

  typedef struct packed {
    logic [LENGTH_W-1:0] length;
    shift_t              fb_shift;
    shift_t              ffe_shift;
  } gear_t;

  // Adaptation settings from management
  typedef struct packed {
    logic [RUN_W-1:0]      conv_run;
    logic [REG_W-1:0]      conv_threshold;
    shift_t                track_shift;
    gear_t [NUM_GEARS-1:0] gears;
    shift_t                est_shift;
    lag_value_t            train_lead;
    logic                  est_select;
    logic                  freeze;
  } eq_adapt_cfg_t;

  localparam eq_adapt_cfg_t ADAPT_CFG_RESET = '{
      conv_run: 4'd2,
      conv_threshold: 16'd336,
      track_shift: 4'd14,
      gears: '{
          '{length: 8'd0, fb_shift: 4'd8, ffe_shift: 4'd6},
          '{length: 8'd13, fb_shift: 4'd4, ffe_shift: 4'd5},
          '{length: 8'd13, fb_shift: 4'd3, ffe_shift: 4'd4},
          '{length: 8'd6, fb_shift: 4'd3, ffe_shift: 4'd6}
      },
      est_shift: 4'd3,
      train_lead: 4'd6,
      est_select: 1'b0,
      freeze: 1'b0
  };

  // Coefficients that serve a position
  typedef enum logic [1:0] {
    SEL_FIXED = 2'd0,
    SEL_LIVE  = 2'd1,
    SEL_TRAIN = 2'd2
  } bank_sel_e;

  // Adaptation control of a position, from its decision cycle
  typedef struct packed {
    logic       train;
    logic       track;
    logic       fb_on;
    logic       to_train_bank;
    lag_value_t anchor;
    shift_t     ffe_shift;
    shift_t     fb_shift;
  } pos_ctl_t;

  // Updates of a position after the tap window is known
  typedef struct packed {
    logic       train;
    logic       track;
    logic       measure;
    logic       fb_on;
    logic       to_train_bank;
    lag_value_t anchor;
    lag_value_t delay;
    shift_t     ffe_shift;
    shift_t     fb_shift;
  } upd_ctl_t;

  // Adaptation state for the registers
  typedef struct packed {
    qph_pkg::thp_set_t offer_taps;
    est_regs_t         est_taps;
    qph_pkg::thp_set_t live_fb;
    qph_pkg::ffe_set_t live_ffe;
    logic [REG_W-1:0]  err_power;
    lag_value_t        lag;
    lag_value_t        est_main_lag;
    logic              est_valid;
    logic              training;
    logic              offer_valid;
    logic              converged;
    gear_num_t         gear;
    qph_pkg::eq_mode_e mode;
  } eq_adapt_status_t;

endpackage
