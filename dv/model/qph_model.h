/* Quince-PHY reference model */

#ifndef QPH_MODEL_H
#define QPH_MODEL_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Line geometry */
#define QPH_SMALL_LEN 160
#define QPH_GUARD_LEN 16
#define QPH_PILOT_LEN 128
#define QPH_NUM_SUBBLOCKS 28
#define QPH_NUM_PHS 14
#define QPH_NUM_S2 13
#define QPH_CW_SYMS 988
#define QPH_CW_POINTS 494
#define QPH_CW_PER_SB_FULL 8
#define QPH_CW_PAYLOAD_BITS 3150
#define QPH_INFO_POINTS 417
#define QPH_NUM_TAPS 16
#define QPH_S2_BITS (QPH_NUM_S2 * QPH_PILOT_LEN)

/* Sub-block kinds, as qph_pkg::sb_kind_e */
#define QPH_SB_S1 0
#define QPH_SB_PHS 1
#define QPH_SB_S2 2
#define QPH_SB_DATA 3

/* Level-1 code */
#define QPH_GF_M 11
#define QPH_GF_POLY 0x805
#define QPH_BCH_N_FULL 2047
#define QPH_BCH_N 1976
#define QPH_BCH_K 1668
#define QPH_BCH_T 28
#define QPH_BCH_PARITY 308

/* Header code and message */
#define QPH_HDR_GF_M 7
#define QPH_HDR_GF_POLY 0x89
#define QPH_HDR_BCH_GEN 0x4377
#define QPH_HDR_BCH_N 127
#define QPH_HDR_BCH_T 2
#define QPH_HDR_CW_BITS 128
#define QPH_HDR_INFO_BITS 113
#define QPH_HDR_MSG_BITS 1582
#define QPH_HDR_CRC_LSB 1566
#define QPH_HDR_SYMS (QPH_NUM_PHS * QPH_PILOT_LEN)
#define QPH_CRC16_POLY 0x1021
#define QPH_CRC16_INIT 0xFFFF

/* Generators: polynomial 1 + x^TAP + x^LEN */
#define QPH_S1_LEN 25
#define QPH_S1_TAP 22
#define QPH_S1_SEED 0x0AC2B4Bu
#define QPH_S2_LEN 25
#define QPH_S2_TAP 3
#define QPH_S2_SEED 0x1D3C2A5u
#define QPH_BSCR_LEN 23
#define QPH_BSCR_TAP 18
#define QPH_BSCR_SEED 0x2F4A1Du
#define QPH_HSCR_LEN 23
#define QPH_HSCR_TAP 18
#define QPH_HSCR_SEED 0x51C3A7u
#define QPH_SSCR_LEN 11
#define QPH_SSCR_TAP 9
#define QPH_SSCR_SEED 0x5A5u

/* Fixed-point formats */
#define QPH_ADC_W 9
#define QPH_DAC_W 9
#define QPH_DAC_F 4
#define QPH_DAC_MAX 255
#define QPH_DAC_MIN (-256)
#define QPH_THP_TAP_W 14
#define QPH_THP_TAP_F 11
#define QPH_FFE_TAP_W 16
#define QPH_FFE_TAP_F 13
#define QPH_FFE_OUT_W 14
#define QPH_FFE_OUT_F 7
#define QPH_L2_COORD_W 10
#define QPH_L2_COORD_F 5
#define QPH_SCALE_F 8
#define QPH_GAIN_W 8
#define QPH_FREQ_W 24

/* Defaults */
#define QPH_DATA_SCALE_UNIT 256
#define QPH_PILOT_AMP_DEFAULT 144
#define QPH_HDR_AMP_DEFAULT 144

/* 64B/65B */
#define QPH_CK_IDLE 0
#define QPH_CK_START 1
#define QPH_CK_TERM 2
#define QPH_CK_ERROR 3
#define QPH_GMII_PREAMBLE 0x55
#define QPH_GMII_FALSE_CARRIER 0x0E
#define QPH_MIN_GAP_BYTES 8

/* Startup state in the header */
#define QPH_LS_S1_ONLY 0
#define QPH_LS_TRAIN 1
#define QPH_LS_OFFER 2
#define QPH_LS_DATA 3

/* Signal power of the THP output at the slicer, in symbol units squared */
#define QPH_SIGNAL_POWER (256.0 / 3.0)

/* Geometry */
int qph_data_sb_len(int cw_per_sb);
int qph_block_len(int cw_per_sb);
int qph_block_payload_bits(int cw_per_sb);
int qph_phase65_step(int cw_per_sb);

typedef struct {
  int kind;
  int sb_index;
  int small_index;
  int sym;
  int cw;
  int cw_sym;
} qph_pos_t;

void qph_position(int cw_per_sb, int n, qph_pos_t *pos);

/* Fixed-point helpers */
int qph_sat(int64_t x, int width);
int64_t qph_sat64(int64_t x, int width);
int64_t qph_floor_div(int64_t num, int64_t den);
int qph_clip(int x, int lo, int hi);
double qph_clip_float(double x, double lo, double hi);
int qph_pam2_level(int bit, int amp);
int qph_wrap(int64_t x, int width);
int64_t qph_asr(int64_t x, int shift);
int qph_quantize(double x, int frac, int width);

/* Record FIFO */
typedef struct {
  unsigned char *data;
  size_t rec;
  size_t cap;
  size_t head;
  size_t count;
} qph_fifo_t;

void qph_fifo_init(qph_fifo_t *fifo, size_t rec);
void qph_fifo_free(qph_fifo_t *fifo);
void qph_fifo_clear(qph_fifo_t *fifo);
void qph_fifo_push(qph_fifo_t *fifo, const void *rec);
int qph_fifo_pop(qph_fifo_t *fifo, void *rec);
size_t qph_fifo_count(const qph_fifo_t *fifo);

/* Sequence generators */
typedef struct {
  uint32_t reg;
  int len;
  int tap;
} qph_lfsr_t;

void qph_lfsr_init(qph_lfsr_t *lfsr, int len, int tap, uint32_t seed);
int qph_lfsr_next(qph_lfsr_t *lfsr);
void qph_s1_bits(uint8_t bits[QPH_PILOT_LEN]);
void qph_s2_bits(uint8_t bits[QPH_S2_BITS]);
void qph_bscr_init(qph_lfsr_t *lfsr);
void qph_hscr_init(qph_lfsr_t *lfsr);
void qph_sscr_init(qph_lfsr_t *lfsr);

/* Level-1 and header BCH codes */
typedef struct {
  int fail;
  int count;
  int degree;
} qph_bch_result_t;

void qph_bch_init(void);
void qph_bch_generator(uint8_t gen[QPH_BCH_PARITY + 1]);
void qph_bch_encode(const uint8_t msg[QPH_BCH_K], uint8_t cw[QPH_BCH_N]);
void qph_bch_decode(const uint8_t rx[QPH_BCH_N], uint8_t out[QPH_BCH_N], qph_bch_result_t *res);

typedef struct {
  uint64_t reg[5];
} qph_bch_enc_t;

void qph_bch_enc_reset(qph_bch_enc_t *enc);
void qph_bch_enc_bit(qph_bch_enc_t *enc, int bit);
int qph_bch_enc_parity(const qph_bch_enc_t *enc, int index);

int qph_hdr_bch_generator(void);
void qph_hdr_cw_encode(const uint8_t msg[QPH_HDR_INFO_BITS], uint8_t cw[QPH_HDR_CW_BITS]);
void qph_hdr_cw_decode(const uint8_t rx[QPH_HDR_CW_BITS], uint8_t out[QPH_HDR_CW_BITS], qph_bch_result_t *res);

/* Header message */
typedef struct {
  int state;
  int blk_count;
  int phase65;
  int tx_set;
  int next_set;
  int countdown;
  int offer_set;
  int offer_taps[QPH_NUM_TAPS];
  int link_quality;
  int offer_valid;
  int fallback_req;
  int rx_up;
} qph_hdr_fields_t;

typedef struct {
  int valid;
  int crc_ok;
  int fail_mask;
  int corrected;
} qph_hdr_status_t;

uint16_t qph_crc16(const uint8_t *bits, int count);
void qph_hdr_pack(const qph_hdr_fields_t *fields, uint8_t msg[QPH_HDR_MSG_BITS]);
int qph_hdr_unpack(const uint8_t msg[QPH_HDR_MSG_BITS], qph_hdr_fields_t *fields);
void qph_hdr_phs_bits(int k, const uint8_t msg[QPH_HDR_MSG_BITS], uint8_t line[QPH_HDR_CW_BITS]);
void qph_hdr_encode(const uint8_t msg[QPH_HDR_MSG_BITS], int amp, int sym[QPH_HDR_SYMS]);
void qph_hdr_decode_phs(int k, const uint8_t line[QPH_HDR_CW_BITS], uint8_t msg[QPH_HDR_MSG_BITS],
                        qph_bch_result_t *res);
void qph_hdr_decode(const int sym[QPH_HDR_SYMS], uint8_t msg[QPH_HDR_MSG_BITS], qph_hdr_status_t *status);

/* MLCC */
void qph_l1_map(int c0, int c1, int c2, int c3, int u[2]);
void qph_l2_map(int l0, int l1, int l2, int w[2]);
int qph_l1_slice_fixed(int q);
int qph_l1_slice_float(double q);
int qph_l2_detect_fixed(const int q[2], const int u[2]);
int qph_l2_detect_float(const double q[2], const int u[2]);
void qph_mlcc_point(qph_bch_enc_t *enc, int k, int (*next_bit)(void *), void *source, int sym[2], int level1[4]);
void qph_mlcc_encode(const uint8_t payload[QPH_CW_PAYLOAD_BITS], int sym[QPH_CW_SYMS],
                     uint8_t cw_bits[QPH_BCH_N]);

typedef struct {
  int fail;
  int count;
  uint8_t hard[QPH_BCH_N];
  uint8_t corrected[QPH_BCH_N];
  uint8_t level2[QPH_CW_POINTS * 3];
} qph_cw_decode_t;

void qph_mlcc_decode_fixed(const int q[QPH_CW_SYMS], uint8_t payload[QPH_CW_PAYLOAD_BITS],
                           qph_cw_decode_t *dec);
void qph_mlcc_decode_float(const double q[QPH_CW_SYMS], uint8_t payload[QPH_CW_PAYLOAD_BITS],
                           qph_cw_decode_t *dec);

/* Precoder and transmit numerics */
int qph_thp_step_fixed(const int taps[QPH_NUM_TAPS], int hist[QPH_NUM_TAPS], int v);
double qph_thp_step_float(const double taps[QPH_NUM_TAPS], double hist[QPH_NUM_TAPS], int v);
void qph_thp_run_fixed(const int *v, int count, const int taps[QPH_NUM_TAPS], int *x);
void qph_thp_run_float(const int *v, int count, const double taps[QPH_NUM_TAPS], double *x);
int qph_data_scale(int x, int scale);
double qph_mod32(double x);

/* Receive numerics */
int qph_ffe_fixed(const int taps[QPH_NUM_TAPS], const int window[QPH_NUM_TAPS]);
double qph_ffe_float(const double taps[QPH_NUM_TAPS], const double window[QPH_NUM_TAPS]);
int qph_fbf_fixed(int z, const int taps[QPH_NUM_TAPS], const int past[QPH_NUM_TAPS]);
double qph_fbf_float(double z, const double taps[QPH_NUM_TAPS], const double past[QPH_NUM_TAPS]);
int qph_l2_coord_fixed(int z, int flip);
double qph_l2_coord_float(double z, int flip);

/* 64B/65B */
typedef struct {
  uint64_t payload;
  int ctrl;
} qph_blk65_t;

typedef struct {
  int data;
  int en;
  int er;
} qph_gmii_t;

typedef struct {
  qph_fifo_t queue;
  int prev_en;
  int gap;
  int blocks;
  int underruns;
  int short_frames;
  int pending_term;
  int pending_bad;
  int carry;
} qph_enc65_t;

/* Change to the last lane of the block decoded before, which the caller still holds */
#define QPH_DEC65_FIX_NONE 0
#define QPH_DEC65_FIX_MARK 1
#define QPH_DEC65_FIX_DROP 2

typedef struct {
  int in_frame;
  int hunt;
  int blocks;
  int errors;
  int starts_in_frame;
  int fix;
} qph_dec65_t;

int qph_type_byte(int kind, int lane, int bad);
void qph_enc65_init(qph_enc65_t *enc);
void qph_enc65_free(qph_enc65_t *enc);
void qph_enc65_push(qph_enc65_t *enc, int data, int en, int er);
size_t qph_enc65_queued(const qph_enc65_t *enc);
void qph_enc65_next(qph_enc65_t *enc, qph_blk65_t *blk);
void qph_dec65_init(qph_dec65_t *dec);
void qph_dec65_block(qph_dec65_t *dec, const qph_blk65_t *blk, int error, qph_gmii_t out[8]);
void qph_dec65_apply_fix(int fix, qph_gmii_t prev[8]);
int qph_blk65_bit(const qph_blk65_t *blk, int index);
void qph_blk65_set_bit(qph_blk65_t *blk, int index, int bit);
int qph_blk65_is_idle(const qph_blk65_t *blk);

/* Streaming transmitter */
typedef struct {
  int cw_per_sb;
  int fixed;
  int pilot_amp;
  int hdr_amp;
  int data_scale;
  int phase65;
  int blk_count;
  int tx_set;
  int thp_taps[QPH_NUM_TAPS];
  double thp_taps_float[QPH_NUM_TAPS];
  qph_hdr_fields_t header;
} qph_tx_config_t;

typedef struct {
  int64_t block;
  int index;
  qph_pos_t pos;
  double dac;
  int enc_sym;
  int scr_bit;
  int thp_x;
  double thp_x_float;
} qph_tx_sym_t;

typedef struct qph_tx qph_tx_t;

void qph_tx_default_config(qph_tx_config_t *cfg, int cw_per_sb, int fixed);
qph_tx_t *qph_tx_create(const qph_tx_config_t *cfg);
void qph_tx_free(qph_tx_t *tx);
void qph_tx_push_byte(qph_tx_t *tx, int data, int en, int er);
void qph_tx_push_block(qph_tx_t *tx, const qph_blk65_t *blk);
size_t qph_tx_queued(const qph_tx_t *tx);
double qph_tx_pull(qph_tx_t *tx, qph_tx_sym_t *info);
void qph_tx_announce(qph_tx_t *tx, int next_set, const int taps[QPH_NUM_TAPS],
                     const double *taps_float, int countdown);
void qph_tx_restart(qph_tx_t *tx);
void qph_tx_set_header(qph_tx_t *tx, const qph_hdr_fields_t *fields);
void qph_tx_trace_blocks(qph_tx_t *tx, int enable);
int qph_tx_pull_block(qph_tx_t *tx, qph_blk65_t *blk);
int64_t qph_tx_block_index(const qph_tx_t *tx);

/* Streaming receiver */
typedef struct {
  int cw_per_sb;
  int fixed;
  int pilot_amp;
  int hdr_amp;
  int start_offset;
  int phase65;
  int ffe_delay;
  int ffe_taps[QPH_NUM_TAPS];
  int fb_taps[QPH_NUM_TAPS];
  double ffe_taps_float[QPH_NUM_TAPS];
  double fb_taps_float[QPH_NUM_TAPS];
} qph_rx_config_t;

typedef struct {
  int64_t block;
  int cw_num;
  int fail;
  int count;
} qph_rx_cw_t;

typedef struct {
  int64_t block;
  int index;
  int kind;
  int z;
  int h;
  int q;
  double z_float;
  double h_float;
  double q_float;
} qph_rx_sym_t;

typedef struct {
  int64_t block;
  int cw_num;
  int point;
  int hard;
  int corrected;
  int level2;
  int fail;
} qph_rx_point_t;

typedef struct {
  qph_blk65_t blk;
  int error;
} qph_rx_blk_t;

typedef struct {
  int64_t block;
  qph_hdr_status_t status;
  qph_hdr_fields_t fields;
} qph_rx_hdr_t;

typedef struct {
  int64_t codewords;
  int64_t failed;
  int64_t corrected_bits;
  int64_t headers_good;
  int64_t headers_bad;
  int64_t phase_mismatch;
  int64_t blocks_decoded;
  int64_t blocks_marked;
  int64_t switches;
} qph_rx_stats_t;

#define QPH_TRACE_SYM 1
#define QPH_TRACE_POINT 2
#define QPH_TRACE_BLK 4
#define QPH_TRACE_HDR 8

typedef struct qph_rx qph_rx_t;

void qph_rx_default_config(qph_rx_config_t *cfg, int cw_per_sb, int fixed);
qph_rx_t *qph_rx_create(const qph_rx_config_t *cfg);
void qph_rx_free(qph_rx_t *rx);
void qph_rx_push(qph_rx_t *rx, double adc);
void qph_rx_arm(qph_rx_t *rx, int partner_set, int ffe_delay, const int ffe_taps[QPH_NUM_TAPS], const int fb_taps[QPH_NUM_TAPS],
                const double *ffe_taps_float, const double *fb_taps_float);
void qph_rx_trace(qph_rx_t *rx, int mask);
int qph_rx_pull_byte(qph_rx_t *rx, qph_gmii_t *byte);
int qph_rx_pull_cw(qph_rx_t *rx, qph_rx_cw_t *cw);
int qph_rx_pull_sym(qph_rx_t *rx, qph_rx_sym_t *sym);
int qph_rx_pull_point(qph_rx_t *rx, qph_rx_point_t *point);
int qph_rx_pull_blk(qph_rx_t *rx, qph_rx_blk_t *blk);
int qph_rx_pull_hdr(qph_rx_t *rx, qph_rx_hdr_t *hdr);
void qph_rx_stats(const qph_rx_t *rx, qph_rx_stats_t *stats);

/* Timing loop */
typedef struct {
  int gear_kp[3];
  int gear_ki[3];
  int gear_length[2];
  int dd_kp;
  int dd_ki;
  int dd_length;
  int dd_shift;
  int pilot_in_data;
  int pilot_s1;
  int ted_offset;
  int lock_thresh;
  int unlock_thresh;
  int lock_count;
  int unlock_count;
  int phase_load_enable;
  int phase_load_length;
  int phase_offset;
  int main_lag;
  int pilot_clip;
  int s1_kp;
  int s1_ki;
  int dd_mean;
  int dd_track;
  int dd_bias;
  int dd_limit;
} qph_timing_config_t;

typedef struct {
  int smp_valid;
  int smp;
  qph_pos_t smp_tag;
  int ffe_valid;
  int ffe;
  double ffe_float;
  qph_pos_t ffe_tag;
  int dd_enable;
  int dd_hold;
  int locked;
  int coarse_valid;
  int coarse_freq;
  int coarse_phase;
  int loop_hold;
  int freq_hold;
} qph_timing_in_t;

typedef struct {
  int freq_word;
  double freq_float;
  int lock;
  int lock_lost;
  int gear;
  int ted_valid;
  int ted;
  double ted_float;
  int dd_valid;
  int dd;
  double dd_float;
  int dd_offset;
  double dd_offset_float;
} qph_timing_out_t;

typedef struct qph_timing qph_timing_t;

void qph_timing_default_config(qph_timing_config_t *cfg);
void qph_timing_size_config(qph_timing_config_t *cfg, int cw_per_sb);
qph_timing_t *qph_timing_create(const qph_timing_config_t *cfg, int fixed);
void qph_timing_free(qph_timing_t *t);
void qph_timing_set_config(qph_timing_t *t, const qph_timing_config_t *cfg);
void qph_timing_reset(qph_timing_t *t);
void qph_timing_cycle(qph_timing_t *t, const qph_timing_in_t *in, qph_timing_out_t *out);

/* Acquisition */
#define QPH_ACQ_LAT 11
#define QPH_ACQ_LOCK_LAT 9
#define QPH_ACQ_PHASE_LAT 7
#define QPH_ACQ_GAIN_LAT 2

/* Inputs of one clk_rx cycle, sampled at its closing edge */
typedef struct {
  int reset;
  int adc;
  int restart;
  int thresh;
  int main_lag;
  int miss_limit;
  int agc_enable;
  int gain;
  int agc_target;
} qph_acq_in_t;

typedef struct {
  int smp_valid;
  int smp;
  qph_pos_t smp_tag;
  int blk_start;
  int pga_gain;
  double gain_float;
  int coarse_valid;
  int coarse_freq;
  double coarse_freq_float;
  int locked;
  int s1_hit;
  int s1_miss;
  int s1_lost;
  int peak;
  int coarse_phase;
  double coarse_phase_float;
} qph_acq_out_t;

typedef struct qph_acq qph_acq_t;

qph_acq_t *qph_acq_create(int cw_per_sb, int fixed);
void qph_acq_free(qph_acq_t *acq);
void qph_acq_reset(qph_acq_t *acq);
void qph_acq_cycle(qph_acq_t *acq, const qph_acq_in_t *in, qph_acq_out_t *out);
int qph_acq_window(int cw_per_sb);
int64_t qph_acq_freq_scale(int cw_per_sb);
int qph_acq_log16(int64_t x);
int qph_acq_agc_step(int64_t target_power, int64_t energy);
double qph_acq_agc_step_float(double target_power, double energy);
int qph_acq_phase(int c, int early, int late);
double qph_acq_phase_float(int c, int early, int late);
int qph_acq_coarse_freq(int cw_per_sb, int d, int p1, int p2);
double qph_acq_coarse_freq_float(int cw_per_sb, int d, double p1, double p2);

/* Equalizer and precoder design */
typedef struct {
  int delay;
  double ffe[QPH_NUM_TAPS];
  double fb[QPH_NUM_TAPS];
  double ffe_adc[QPH_NUM_TAPS];
  int ffe_fixed[QPH_NUM_TAPS];
  int fb_fixed[QPH_NUM_TAPS];
  double adc_gain;
  double mse;
  double residual_isi;
  double noise_gain;
  int saturated;
} qph_coef_t;

int qph_coef_design(const double *h, int len, double snr_db, qph_coef_t *coef);


/* Equalizer adaptation */
#define QPH_EQ_MODE_FIXED 0
#define QPH_EQ_MODE_TRAIN 1
#define QPH_EQ_MODE_DATA 2
#define QPH_EQ_MODE_FALLBACK 3
#define QPH_EQ_UPD_LAT 10
#define QPH_EQ_DECIDE_AGE 15
#define QPH_EQ_NUM_GEARS 4
#define QPH_EQ_NUM_LAGS 16

typedef struct {
  int freeze;
  int train_lead;
  int est_shift;
  int ffe_shift[QPH_EQ_NUM_GEARS];
  int fb_shift[QPH_EQ_NUM_GEARS];
  int length[QPH_EQ_NUM_GEARS];
  int track_shift;
  int conv_threshold;
  int conv_run;
} qph_eq_adapt_cfg_t;

/* Inputs sampled in the decision cycle of one position */
typedef struct {
  int mode;
  int restart;
  int lag;
  int psw_next;
  qph_eq_adapt_cfg_t cfg;
  int mgmt_delay;
  int mgmt_ffe[QPH_NUM_TAPS];
  int mgmt_fb[QPH_NUM_TAPS];
  double mgmt_ffe_float[QPH_NUM_TAPS];
  double mgmt_fb_float[QPH_NUM_TAPS];
} qph_eq_decide_t;

typedef struct {
  int64_t position;
  int valid;
  int kind;
  int sym;
  int y;
  double y_float;
  int delay;
  int training;
  int error;
  double error_float;
} qph_eq_out_t;

typedef struct {
  int mode;
  int lag;
  int gear;
  int converged;
  int offer_valid;
  int training;
  int offer_taps[QPH_NUM_TAPS];
  double offer_taps_float[QPH_NUM_TAPS];
  int est_valid;
  int est_main_lag;
  int est_taps[QPH_EQ_NUM_LAGS];
  double est_sums_float[QPH_EQ_NUM_LAGS];
  int err_power;
  double err_power_float;
  int live_ffe[QPH_NUM_TAPS];
  int live_fb[QPH_NUM_TAPS];
  double live_ffe_float[QPH_NUM_TAPS];
  double live_fb_float[QPH_NUM_TAPS];
  int live_delay;
  int64_t blocks_shown;
  int64_t estimates;
  int64_t switches;
} qph_eq_state_t;

typedef struct qph_eq_adapt qph_eq_adapt_t;

void qph_eq_adapt_default_cfg(qph_eq_adapt_cfg_t *cfg);
qph_eq_adapt_t *qph_eq_adapt_create(int fixed, int pilot_amp, int hdr_amp);
void qph_eq_adapt_free(qph_eq_adapt_t *eq);
void qph_eq_adapt_reset(qph_eq_adapt_t *eq);
void qph_eq_adapt_sample(qph_eq_adapt_t *eq, int valid, double adc, const qph_pos_t *pos, int blk_start);
void qph_eq_adapt_decide(qph_eq_adapt_t *eq, const qph_eq_decide_t *in);
int qph_eq_adapt_pull(qph_eq_adapt_t *eq, qph_eq_out_t *out);
void qph_eq_adapt_state(const qph_eq_adapt_t *eq, qph_eq_state_t *state);
int64_t qph_eq_adapt_decided(const qph_eq_adapt_t *eq);
int qph_eq_est_lag(const int64_t sums[QPH_EQ_NUM_LAGS], int shift);

/* Timing reference: pulse positions in symbol periods from the launch of a symbol */
double qph_timing_pilot_mean(int profile, double phase);
double qph_timing_reference(int profile, int ted_offset);
double qph_timing_pulse_max(int profile);

/* Closed-loop link run of qph_cli --link */
int qph_link_main(int argc, char **argv);

#ifdef __cplusplus
}
#endif

#endif
