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

endpackage
