/* DPI layer of the reference model */

#include <stdlib.h>
#include <string.h>

#include "qph_model.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define MAX_INSTANCES 64

/* Instance tables, handle 0 means none */
static void *tx_table[MAX_INSTANCES];
static void *rx_table[MAX_INSTANCES];
static void *enc_table[MAX_INSTANCES];
static void *dec_table[MAX_INSTANCES];
static void *timing_table[MAX_INSTANCES];
static void *acq_table[MAX_INSTANCES];

static int free_slot(void *const *table) {
  int i;
  for (i = 1; i < MAX_INSTANCES; i++)
    if (!table[i]) return i;
  return 0;
}

static void *lookup(void *const *table, int handle) {
  if (handle <= 0 || handle >= MAX_INSTANCES) return NULL;
  return table[handle];
}

static void fields_from_ints(const int *in, qph_hdr_fields_t *fields) {
  int i;
  memset(fields, 0, sizeof(*fields));
  fields->state = in[0];
  fields->blk_count = in[1];
  fields->phase65 = in[2];
  fields->tx_set = in[3];
  fields->next_set = in[4];
  fields->countdown = in[5];
  fields->offer_set = in[6];
  for (i = 0; i < QPH_NUM_TAPS; i++) fields->offer_taps[i] = in[7 + i];
  fields->link_quality = in[23];
  fields->offer_valid = in[24];
  fields->fallback_req = in[25];
  fields->rx_up = in[26];
}

static void fields_to_ints(const qph_hdr_fields_t *fields, int *out) {
  int i;
  out[0] = fields->state;
  out[1] = fields->blk_count;
  out[2] = fields->phase65;
  out[3] = fields->tx_set;
  out[4] = fields->next_set;
  out[5] = fields->countdown;
  out[6] = fields->offer_set;
  for (i = 0; i < QPH_NUM_TAPS; i++) out[7 + i] = fields->offer_taps[i];
  out[23] = fields->link_quality;
  out[24] = fields->offer_valid;
  out[25] = fields->fallback_req;
  out[26] = fields->rx_up;
}

static void blk_from_ints(const int *in, qph_blk65_t *blk) {
  blk->payload = (uint64_t)(uint32_t)in[0] | ((uint64_t)(uint32_t)in[1] << 32);
  blk->ctrl = in[2] & 1;
}

static void blk_to_ints(const qph_blk65_t *blk, int *out) {
  out[0] = (int)(uint32_t)blk->payload;
  out[1] = (int)(uint32_t)(blk->payload >> 32);
  out[2] = blk->ctrl;
}

/* Sequences */
void qph_dpi_lfsr(int len, int tap, int seed, const svOpenArrayHandle bits) {
  int *out = (int *)svGetArrayPtr(bits);
  int count = svSize(bits, 1);
  qph_lfsr_t lfsr;
  int i;
  qph_lfsr_init(&lfsr, len, tap, (uint32_t)seed);
  for (i = 0; i < count; i++) out[i] = qph_lfsr_next(&lfsr);
}

void qph_dpi_s1(int *bits) {
  uint8_t raw[QPH_PILOT_LEN];
  int i;
  qph_s1_bits(raw);
  for (i = 0; i < QPH_PILOT_LEN; i++) bits[i] = raw[i];
}

void qph_dpi_s2(int *bits) {
  uint8_t raw[QPH_S2_BITS];
  int i;
  qph_s2_bits(raw);
  for (i = 0; i < QPH_S2_BITS; i++) bits[i] = raw[i];
}

/* Level-1 code */
void qph_dpi_bch_encode(const int *msg, int *cw) {
  uint8_t in[QPH_BCH_K], out[QPH_BCH_N];
  int i;
  for (i = 0; i < QPH_BCH_K; i++) in[i] = (uint8_t)(msg[i] & 1);
  qph_bch_encode(in, out);
  for (i = 0; i < QPH_BCH_N; i++) cw[i] = out[i];
}

int qph_dpi_bch_decode(const int *rx, int *out, int *fail, int *count) {
  uint8_t in[QPH_BCH_N], result[QPH_BCH_N];
  qph_bch_result_t res;
  int i;
  for (i = 0; i < QPH_BCH_N; i++) in[i] = (uint8_t)(rx[i] & 1);
  qph_bch_decode(in, result, &res);
  for (i = 0; i < QPH_BCH_N; i++) out[i] = result[i];
  *fail = res.fail;
  *count = res.count;
  return res.degree;
}

/* MLCC */
void qph_dpi_mlcc_encode(const int *payload, int *sym) {
  uint8_t bits[QPH_CW_PAYLOAD_BITS];
  int i;
  for (i = 0; i < QPH_CW_PAYLOAD_BITS; i++) bits[i] = (uint8_t)(payload[i] & 1);
  qph_mlcc_encode(bits, sym, NULL);
}

int qph_dpi_mlcc_decode(const int *q, int *payload, int *hard, int *corrected, int *count) {
  qph_cw_decode_t dec;
  uint8_t bits[QPH_CW_PAYLOAD_BITS];
  int i;
  qph_mlcc_decode_fixed(q, bits, &dec);
  for (i = 0; i < QPH_CW_PAYLOAD_BITS; i++) payload[i] = bits[i];
  for (i = 0; i < QPH_BCH_N; i++) {
    hard[i] = dec.hard[i];
    corrected[i] = dec.corrected[i];
  }
  *count = dec.count;
  return dec.fail;
}

int qph_dpi_l1_slice(int q) { return qph_l1_slice_fixed(q); }

int qph_dpi_l2_detect(int q0, int q1, int u0, int u1) {
  int q[2], u[2];
  q[0] = q0;
  q[1] = q1;
  u[0] = u0;
  u[1] = u1;
  return qph_l2_detect_fixed(q, u);
}

/* Precoder and receive numerics */
void qph_dpi_thp(const svOpenArrayHandle v, const int *taps, const svOpenArrayHandle x) {
  int count = svSize(v, 1);
  if (svSize(x, 1) < count) count = svSize(x, 1);
  qph_thp_run_fixed((const int *)svGetArrayPtr(v), count, taps, (int *)svGetArrayPtr(x));
}

int qph_dpi_data_scale(int x, int scale) { return qph_data_scale(x, scale); }

int qph_dpi_ffe(const int *taps, const int *window) { return qph_ffe_fixed(taps, window); }

int qph_dpi_fbf(int z, const int *taps, const int *past) { return qph_fbf_fixed(z, taps, past); }

int qph_dpi_l2_coord(int z, int flip) { return qph_l2_coord_fixed(z, flip); }

/* Coefficient design */
int qph_dpi_coef_design(const svOpenArrayHandle h, double snr_db, int *delay, int *ffe, int *fb, double *adc_gain) {
  qph_coef_t coef;
  int status = qph_coef_design((const double *)svGetArrayPtr(h), svSize(h, 1), snr_db, &coef);
  if (status < 0) return status;
  *delay = coef.delay;
  memcpy(ffe, coef.ffe_fixed, sizeof(coef.ffe_fixed));
  memcpy(fb, coef.fb_fixed, sizeof(coef.fb_fixed));
  *adc_gain = coef.adc_gain;
  return status;
}

/* Header */
int qph_dpi_crc16(const svOpenArrayHandle bits) {
  const int *in = (const int *)svGetArrayPtr(bits);
  int count = svSize(bits, 1);
  uint8_t raw[QPH_HDR_MSG_BITS];
  int i;
  if (count > QPH_HDR_MSG_BITS) count = QPH_HDR_MSG_BITS;
  for (i = 0; i < count; i++) raw[i] = (uint8_t)(in[i] & 1);
  return qph_crc16(raw, count);
}

void qph_dpi_hdr_cw_encode(const int *msg, int *cw) {
  uint8_t in[QPH_HDR_INFO_BITS], out[QPH_HDR_CW_BITS];
  int i;
  for (i = 0; i < QPH_HDR_INFO_BITS; i++) in[i] = (uint8_t)(msg[i] & 1);
  qph_hdr_cw_encode(in, out);
  for (i = 0; i < QPH_HDR_CW_BITS; i++) cw[i] = out[i];
}

int qph_dpi_hdr_cw_decode(const int *rx, int *out, int *count) {
  uint8_t in[QPH_HDR_CW_BITS], result[QPH_HDR_CW_BITS];
  qph_bch_result_t res;
  int i;
  for (i = 0; i < QPH_HDR_CW_BITS; i++) in[i] = (uint8_t)(rx[i] & 1);
  qph_hdr_cw_decode(in, result, &res);
  for (i = 0; i < QPH_HDR_CW_BITS; i++) out[i] = result[i];
  *count = res.count;
  return res.fail;
}

void qph_dpi_hdr_encode(const int *fields, int amp, int *msg, int *sym) {
  qph_hdr_fields_t f;
  uint8_t bits[QPH_HDR_MSG_BITS];
  int i;
  fields_from_ints(fields, &f);
  qph_hdr_pack(&f, bits);
  for (i = 0; i < QPH_HDR_MSG_BITS; i++) msg[i] = bits[i];
  qph_hdr_encode(bits, amp, sym);
}

int qph_dpi_hdr_decode(const int *sym, int *fields, int *msg, int *fail_mask, int *corrected) {
  qph_hdr_fields_t f;
  qph_hdr_status_t status;
  uint8_t bits[QPH_HDR_MSG_BITS];
  int i;
  qph_hdr_decode(sym, bits, &status);
  qph_hdr_unpack(bits, &f);
  fields_to_ints(&f, fields);
  for (i = 0; i < QPH_HDR_MSG_BITS; i++) msg[i] = bits[i];
  *fail_mask = status.fail_mask;
  *corrected = status.corrected;
  return status.valid;
}

/* 64B/65B */
int qph_dpi_enc65_create(void) {
  int slot = free_slot(enc_table);
  qph_enc65_t *enc;
  if (!slot) return 0;
  enc = (qph_enc65_t *)malloc(sizeof(qph_enc65_t));
  if (!enc) return 0;
  qph_enc65_init(enc);
  enc_table[slot] = enc;
  return slot;
}

void qph_dpi_enc65_free(int handle) {
  qph_enc65_t *enc = (qph_enc65_t *)lookup(enc_table, handle);
  if (!enc) return;
  qph_enc65_free(enc);
  free(enc);
  enc_table[handle] = NULL;
}

void qph_dpi_enc65_push(int handle, int data, int en, int er) {
  qph_enc65_t *enc = (qph_enc65_t *)lookup(enc_table, handle);
  if (enc) qph_enc65_push(enc, data, en, er);
}

int qph_dpi_enc65_queued(int handle) {
  qph_enc65_t *enc = (qph_enc65_t *)lookup(enc_table, handle);
  return enc ? (int)qph_enc65_queued(enc) : 0;
}

void qph_dpi_enc65_next(int handle, int *blk) {
  qph_enc65_t *enc = (qph_enc65_t *)lookup(enc_table, handle);
  qph_blk65_t out;
  memset(&out, 0, sizeof(out));
  if (enc) qph_enc65_next(enc, &out);
  blk_to_ints(&out, blk);
}

int qph_dpi_dec65_create(void) {
  int slot = free_slot(dec_table);
  qph_dec65_t *dec;
  if (!slot) return 0;
  dec = (qph_dec65_t *)malloc(sizeof(qph_dec65_t));
  if (!dec) return 0;
  qph_dec65_init(dec);
  dec_table[slot] = dec;
  return slot;
}

void qph_dpi_dec65_free(int handle) {
  void *dec = lookup(dec_table, handle);
  if (!dec) return;
  free(dec);
  dec_table[handle] = NULL;
}

void qph_dpi_dec65_block(int handle, const int *blk, int error, int *bytes) {
  qph_dec65_t *dec = (qph_dec65_t *)lookup(dec_table, handle);
  qph_blk65_t in;
  qph_gmii_t out[8];
  int lane;
  if (!dec) return;
  blk_from_ints(blk, &in);
  qph_dec65_block(dec, &in, error, out);
  for (lane = 0; lane < 8; lane++) {
    bytes[3 * lane] = out[lane].data;
    bytes[3 * lane + 1] = out[lane].en;
    bytes[3 * lane + 2] = out[lane].er;
  }
}

int qph_dpi_dec65_fix(int handle) {
  qph_dec65_t *dec = (qph_dec65_t *)lookup(dec_table, handle);
  return dec ? dec->fix : 0;
}

int qph_dpi_dec65_starts_in_frame(int handle) {
  qph_dec65_t *dec = (qph_dec65_t *)lookup(dec_table, handle);
  return dec ? dec->starts_in_frame : 0;
}

/* Streaming transmitter */
int qph_dpi_tx_create(int cw_per_sb, int pilot_amp, int hdr_amp, int data_scale, int phase65, int tx_set,
                      const int *taps) {
  int slot = free_slot(tx_table);
  qph_tx_config_t cfg;
  if (!slot) return 0;
  qph_tx_default_config(&cfg, cw_per_sb, 1);
  cfg.pilot_amp = pilot_amp;
  cfg.hdr_amp = hdr_amp;
  cfg.data_scale = data_scale;
  cfg.phase65 = phase65;
  cfg.tx_set = tx_set;
  memcpy(cfg.thp_taps, taps, sizeof(cfg.thp_taps));
  tx_table[slot] = qph_tx_create(&cfg);
  return slot;
}

void qph_dpi_tx_free(int handle) {
  qph_tx_t *tx = (qph_tx_t *)lookup(tx_table, handle);
  if (!tx) return;
  qph_tx_free(tx);
  tx_table[handle] = NULL;
}

void qph_dpi_tx_push_byte(int handle, int data, int en, int er) {
  qph_tx_t *tx = (qph_tx_t *)lookup(tx_table, handle);
  if (tx) qph_tx_push_byte(tx, data, en, er);
}

void qph_dpi_tx_push_block(int handle, const int *blk) {
  qph_tx_t *tx = (qph_tx_t *)lookup(tx_table, handle);
  qph_blk65_t in;
  if (!tx) return;
  blk_from_ints(blk, &in);
  qph_tx_push_block(tx, &in);
}

int qph_dpi_tx_queued(int handle) {
  qph_tx_t *tx = (qph_tx_t *)lookup(tx_table, handle);
  return tx ? (int)qph_tx_queued(tx) : 0;
}

int qph_dpi_tx_pull(int handle, int *info) {
  qph_tx_t *tx = (qph_tx_t *)lookup(tx_table, handle);
  qph_tx_sym_t sym;
  int dac;
  if (!tx) return 0;
  dac = (int)qph_tx_pull(tx, &sym);
  info[0] = (int)sym.block;
  info[1] = sym.index;
  info[2] = sym.pos.kind;
  info[3] = sym.pos.sb_index;
  info[4] = sym.pos.sym;
  info[5] = sym.enc_sym;
  info[6] = sym.scr_bit;
  info[7] = sym.thp_x;
  return dac;
}

void qph_dpi_tx_announce(int handle, int next_set, const int *taps, int countdown) {
  qph_tx_t *tx = (qph_tx_t *)lookup(tx_table, handle);
  if (tx) qph_tx_announce(tx, next_set, taps, NULL, countdown);
}

void qph_dpi_tx_restart(int handle) {
  qph_tx_t *tx = (qph_tx_t *)lookup(tx_table, handle);
  if (tx) qph_tx_restart(tx);
}

void qph_dpi_tx_header(int handle, const int *fields) {
  qph_tx_t *tx = (qph_tx_t *)lookup(tx_table, handle);
  qph_hdr_fields_t f;
  if (!tx) return;
  fields_from_ints(fields, &f);
  qph_tx_set_header(tx, &f);
}

void qph_dpi_tx_trace_blocks(int handle, int enable) {
  qph_tx_t *tx = (qph_tx_t *)lookup(tx_table, handle);
  if (tx) qph_tx_trace_blocks(tx, enable);
}

int qph_dpi_tx_pull_block(int handle, int *blk) {
  qph_tx_t *tx = (qph_tx_t *)lookup(tx_table, handle);
  qph_blk65_t out;
  if (!tx || !qph_tx_pull_block(tx, &out)) return 0;
  blk_to_ints(&out, blk);
  return 1;
}

/* Streaming receiver */
int qph_dpi_rx_create(int cw_per_sb, int pilot_amp, int hdr_amp, int start_offset, int phase65, int delay,
                      const int *ffe, const int *fb) {
  int slot = free_slot(rx_table);
  qph_rx_config_t cfg;
  if (!slot) return 0;
  qph_rx_default_config(&cfg, cw_per_sb, 1);
  cfg.pilot_amp = pilot_amp;
  cfg.hdr_amp = hdr_amp;
  cfg.start_offset = start_offset;
  cfg.phase65 = phase65;
  cfg.ffe_delay = delay;
  memcpy(cfg.ffe_taps, ffe, sizeof(cfg.ffe_taps));
  memcpy(cfg.fb_taps, fb, sizeof(cfg.fb_taps));
  rx_table[slot] = qph_rx_create(&cfg);
  return slot;
}

void qph_dpi_rx_free(int handle) {
  qph_rx_t *rx = (qph_rx_t *)lookup(rx_table, handle);
  if (!rx) return;
  qph_rx_free(rx);
  rx_table[handle] = NULL;
}

void qph_dpi_rx_push(int handle, int adc) {
  qph_rx_t *rx = (qph_rx_t *)lookup(rx_table, handle);
  if (rx) qph_rx_push(rx, adc);
}

void qph_dpi_rx_arm(int handle, int set, int delay, const int *ffe, const int *fb) {
  qph_rx_t *rx = (qph_rx_t *)lookup(rx_table, handle);
  if (rx) qph_rx_arm(rx, set, delay, ffe, fb, NULL, NULL);
}

void qph_dpi_rx_trace(int handle, int mask) {
  qph_rx_t *rx = (qph_rx_t *)lookup(rx_table, handle);
  if (rx) qph_rx_trace(rx, mask);
}

int qph_dpi_rx_pull_byte(int handle, int *data, int *dv, int *er) {
  qph_rx_t *rx = (qph_rx_t *)lookup(rx_table, handle);
  qph_gmii_t byte;
  if (!rx || !qph_rx_pull_byte(rx, &byte)) return 0;
  *data = byte.data;
  *dv = byte.en;
  *er = byte.er;
  return 1;
}

int qph_dpi_rx_pull_cw(int handle, int *block, int *cw_num, int *fail, int *count) {
  qph_rx_t *rx = (qph_rx_t *)lookup(rx_table, handle);
  qph_rx_cw_t cw;
  if (!rx || !qph_rx_pull_cw(rx, &cw)) return 0;
  *block = (int)cw.block;
  *cw_num = cw.cw_num;
  *fail = cw.fail;
  *count = cw.count;
  return 1;
}

int qph_dpi_rx_pull_sym(int handle, int *rec) {
  qph_rx_t *rx = (qph_rx_t *)lookup(rx_table, handle);
  qph_rx_sym_t sym;
  if (!rx || !qph_rx_pull_sym(rx, &sym)) return 0;
  rec[0] = (int)sym.block;
  rec[1] = sym.index;
  rec[2] = sym.kind;
  rec[3] = sym.z;
  rec[4] = sym.h;
  rec[5] = sym.q;
  return 1;
}

int qph_dpi_rx_pull_point(int handle, int *rec) {
  qph_rx_t *rx = (qph_rx_t *)lookup(rx_table, handle);
  qph_rx_point_t point;
  if (!rx || !qph_rx_pull_point(rx, &point)) return 0;
  rec[0] = (int)point.block;
  rec[1] = point.cw_num;
  rec[2] = point.point;
  rec[3] = point.hard;
  rec[4] = point.corrected;
  rec[5] = point.level2;
  rec[6] = point.fail;
  return 1;
}

int qph_dpi_rx_pull_blk(int handle, int *blk, int *error) {
  qph_rx_t *rx = (qph_rx_t *)lookup(rx_table, handle);
  qph_rx_blk_t rec;
  if (!rx || !qph_rx_pull_blk(rx, &rec)) return 0;
  blk_to_ints(&rec.blk, blk);
  *error = rec.error;
  return 1;
}

int qph_dpi_rx_pull_hdr(int handle, int *block, int *valid, int *fields) {
  qph_rx_t *rx = (qph_rx_t *)lookup(rx_table, handle);
  qph_rx_hdr_t rec;
  if (!rx || !qph_rx_pull_hdr(rx, &rec)) return 0;
  *block = (int)rec.block;
  *valid = rec.status.valid;
  fields_to_ints(&rec.fields, fields);
  return 1;
}

void qph_dpi_rx_stats(int handle, int *stats) {
  qph_rx_t *rx = (qph_rx_t *)lookup(rx_table, handle);
  qph_rx_stats_t st;
  if (!rx) return;
  qph_rx_stats(rx, &st);
  stats[0] = (int)st.codewords;
  stats[1] = (int)st.failed;
  stats[2] = (int)st.corrected_bits;
  stats[3] = (int)st.headers_good;
  stats[4] = (int)st.headers_bad;
  stats[5] = (int)st.phase_mismatch;
  stats[6] = (int)st.blocks_decoded;
  stats[7] = (int)st.blocks_marked;
  stats[8] = (int)st.switches;
}

/* Equalizer adaptation */
static void *eqa_table[MAX_INSTANCES];

int qph_dpi_eqa_create(int pilot_amp, int hdr_amp) {
  int slot = free_slot(eqa_table);
  if (!slot) return 0;
  eqa_table[slot] = qph_eq_adapt_create(1, pilot_amp, hdr_amp);
  return slot;
}

void qph_dpi_eqa_free(int handle) {
  qph_eq_adapt_t *eq = (qph_eq_adapt_t *)lookup(eqa_table, handle);
  if (!eq) return;
  qph_eq_adapt_free(eq);
  eqa_table[handle] = NULL;
}

void qph_dpi_eqa_reset(int handle) {
  qph_eq_adapt_t *eq = (qph_eq_adapt_t *)lookup(eqa_table, handle);
  if (eq) qph_eq_adapt_reset(eq);
}

void qph_dpi_eqa_sample(int handle, int valid, int adc, int blk_start, int kind, int small_index, int sym) {
  qph_eq_adapt_t *eq = (qph_eq_adapt_t *)lookup(eqa_table, handle);
  qph_pos_t pos;
  if (!eq) return;
  memset(&pos, 0, sizeof(pos));
  pos.kind = kind;
  pos.small_index = small_index;
  pos.sym = sym;
  qph_eq_adapt_sample(eq, valid, adc, &pos, blk_start);
}

/* cfg: freeze, train_lead, est_shift, 4 x (ffe_shift, fb_shift, length), track_shift, threshold, run */
void qph_dpi_eqa_decide(int handle, int mode, int restart, int lag, int psw_next, const int *cfg, int mgmt_delay,
                        const int *mgmt_ffe, const int *mgmt_fb) {
  qph_eq_adapt_t *eq = (qph_eq_adapt_t *)lookup(eqa_table, handle);
  qph_eq_decide_t in;
  int g;
  if (!eq) return;
  memset(&in, 0, sizeof(in));
  in.mode = mode;
  in.restart = restart;
  in.lag = lag;
  in.psw_next = psw_next;
  in.cfg.freeze = cfg[0];
  in.cfg.train_lead = cfg[1];
  in.cfg.est_shift = cfg[2];
  for (g = 0; g < QPH_EQ_NUM_GEARS; g++) {
    in.cfg.ffe_shift[g] = cfg[3 + 3 * g];
    in.cfg.fb_shift[g] = cfg[4 + 3 * g];
    in.cfg.length[g] = cfg[5 + 3 * g];
  }
  in.cfg.track_shift = cfg[15];
  in.cfg.conv_threshold = cfg[16];
  in.cfg.conv_run = cfg[17];
  in.mgmt_delay = mgmt_delay;
  memcpy(in.mgmt_ffe, mgmt_ffe, sizeof(in.mgmt_ffe));
  memcpy(in.mgmt_fb, mgmt_fb, sizeof(in.mgmt_fb));
  qph_eq_adapt_decide(eq, &in);
}

/* rec: position, valid, y, training, error, delay */
int qph_dpi_eqa_pull(int handle, int *rec) {
  qph_eq_adapt_t *eq = (qph_eq_adapt_t *)lookup(eqa_table, handle);
  qph_eq_out_t out;
  if (!eq || !qph_eq_adapt_pull(eq, &out)) return 0;
  rec[0] = (int)out.position;
  rec[1] = out.valid;
  rec[2] = out.y;
  rec[3] = out.training;
  rec[4] = out.error;
  rec[5] = out.delay;
  return 1;
}

/* state: mode, lag, gear, converged, offer_valid, training, est_valid, est_main_lag, err_power,
   then offer, estimate, live FFE and live feedback taps, 16 each */
void qph_dpi_eqa_state(int handle, int *st) {
  qph_eq_adapt_t *eq = (qph_eq_adapt_t *)lookup(eqa_table, handle);
  qph_eq_state_t state;
  int i;
  if (!eq) return;
  qph_eq_adapt_state(eq, &state);
  st[0] = state.mode;
  st[1] = state.lag;
  st[2] = state.gear;
  st[3] = state.converged;
  st[4] = state.offer_valid;
  st[5] = state.training;
  st[6] = state.est_valid;
  st[7] = state.est_main_lag;
  st[8] = state.err_power;
  for (i = 0; i < QPH_NUM_TAPS; i++) {
    st[9 + i] = state.offer_taps[i];
    st[25 + i] = state.est_taps[i];
    st[41 + i] = state.live_ffe[i];
    st[57 + i] = state.live_fb[i];
  }
}

/* Timing loop, settings and ports as qph_model_dpi */
static void timing_config_from_ints(const int *in, qph_timing_config_t *cfg) {
  int g;
  for (g = 0; g < 3; g++) {
    cfg->gear_kp[g] = in[g];
    cfg->gear_ki[g] = in[3 + g];
  }
  cfg->gear_length[0] = in[6];
  cfg->gear_length[1] = in[7];
  cfg->dd_kp = in[8];
  cfg->dd_ki = in[9];
  cfg->dd_length = in[10];
  cfg->dd_shift = in[11];
  cfg->pilot_in_data = in[12];
  cfg->lock_thresh = in[13];
  cfg->unlock_thresh = in[14];
  cfg->lock_count = in[15];
  cfg->unlock_count = in[16];
  cfg->phase_load_enable = in[17];
  cfg->phase_load_length = in[18];
  cfg->phase_offset = in[19];
  cfg->main_lag = in[20];
  cfg->pilot_s1 = in[21];
  cfg->ted_offset = in[22];
  cfg->pilot_clip = in[23];
  cfg->s1_kp = in[24];
  cfg->s1_ki = in[25];
  cfg->dd_mean = in[26];
  cfg->dd_track = in[27];
  cfg->dd_bias = in[28];
  cfg->dd_limit = in[29];
}

static void tag_from_ints(const int *in, qph_pos_t *tag) {
  memset(tag, 0, sizeof(*tag));
  tag->kind = in[0];
  tag->sb_index = in[1];
  tag->small_index = in[2];
  tag->sym = in[3];
}

int qph_dpi_timing_create(int fixed, const int *cfg_ints) {
  qph_timing_config_t cfg;
  int slot = free_slot(timing_table);
  if (!slot) return 0;
  qph_timing_default_config(&cfg);
  timing_config_from_ints(cfg_ints, &cfg);
  timing_table[slot] = qph_timing_create(&cfg, fixed);
  return timing_table[slot] ? slot : 0;
}

void qph_dpi_timing_free(int handle) {
  qph_timing_t *t = (qph_timing_t *)lookup(timing_table, handle);
  if (!t) return;
  qph_timing_free(t);
  timing_table[handle] = NULL;
}

void qph_dpi_timing_config(int handle, const int *cfg_ints) {
  qph_timing_t *t = (qph_timing_t *)lookup(timing_table, handle);
  qph_timing_config_t cfg;
  if (!t) return;
  qph_timing_default_config(&cfg);
  timing_config_from_ints(cfg_ints, &cfg);
  qph_timing_set_config(t, &cfg);
}

void qph_dpi_timing_reset(int handle) {
  qph_timing_t *t = (qph_timing_t *)lookup(timing_table, handle);
  if (t) qph_timing_reset(t);
}

int qph_dpi_timing_cycle(int handle, const int *in_ints, int *out_ints, double *freq_float) {
  qph_timing_t *t = (qph_timing_t *)lookup(timing_table, handle);
  qph_timing_in_t in;
  qph_timing_out_t out;
  if (!t) return 0;
  in.smp_valid = in_ints[0];
  in.smp = in_ints[1];
  tag_from_ints(&in_ints[2], &in.smp_tag);
  in.ffe_valid = in_ints[6];
  in.ffe = in_ints[7];
  in.ffe_float = in_ints[7];
  tag_from_ints(&in_ints[8], &in.ffe_tag);
  in.dd_enable = in_ints[12];
  in.locked = in_ints[13];
  in.coarse_valid = in_ints[14];
  in.coarse_freq = in_ints[15];
  in.coarse_phase = in_ints[16];
  in.loop_hold = in_ints[17];
  in.freq_hold = in_ints[18];
  in.dd_hold = in_ints[19];
  qph_timing_cycle(t, &in, &out);
  out_ints[0] = out.freq_word;
  out_ints[1] = out.lock;
  out_ints[2] = out.lock_lost;
  out_ints[3] = out.gear;
  out_ints[4] = out.ted_valid;
  out_ints[5] = out.ted;
  out_ints[6] = out.dd_valid;
  out_ints[7] = out.dd;
  out_ints[8] = out.dd_offset;
  *freq_float = out.freq_float;
  return 1;
}

/* Acquisition, ports as qph_model_dpi */
int qph_dpi_acq_create(int cw_per_sb, int fixed) {
  int slot = free_slot(acq_table);
  if (!slot) return 0;
  acq_table[slot] = qph_acq_create(cw_per_sb, fixed);
  return acq_table[slot] ? slot : 0;
}

void qph_dpi_acq_free(int handle) {
  qph_acq_t *acq = (qph_acq_t *)lookup(acq_table, handle);
  if (!acq) return;
  qph_acq_free(acq);
  acq_table[handle] = NULL;
}

int qph_dpi_acq_cycle(int handle, const int *in_ints, int *out_ints, double *out_float) {
  qph_acq_t *acq = (qph_acq_t *)lookup(acq_table, handle);
  qph_acq_in_t in;
  qph_acq_out_t out;
  if (!acq) return 0;
  in.reset = in_ints[0];
  in.adc = in_ints[1];
  in.restart = in_ints[2];
  in.thresh = in_ints[3];
  in.main_lag = in_ints[4];
  in.miss_limit = in_ints[5];
  in.agc_enable = in_ints[6];
  in.gain = in_ints[7];
  in.agc_target = in_ints[8];
  qph_acq_cycle(acq, &in, &out);
  out_ints[0] = out.smp_valid;
  out_ints[1] = out.smp;
  out_ints[2] = out.blk_start;
  out_ints[3] = out.smp_tag.kind;
  out_ints[4] = out.smp_tag.sb_index;
  out_ints[5] = out.smp_tag.small_index;
  out_ints[6] = out.smp_tag.sym;
  out_ints[7] = out.smp_tag.cw;
  out_ints[8] = out.smp_tag.cw_sym;
  out_ints[9] = out.pga_gain;
  out_ints[10] = out.coarse_valid;
  out_ints[11] = out.coarse_freq;
  out_ints[12] = out.locked;
  out_ints[13] = out.s1_hit;
  out_ints[14] = out.s1_miss;
  out_ints[15] = out.s1_lost;
  out_ints[16] = out.peak;
  out_ints[17] = out.coarse_phase;
  out_float[0] = out.gain_float;
  out_float[1] = out.coarse_phase_float;
  out_float[2] = out.coarse_freq_float;
  return 1;
}

/* Timing reference of a channel profile, NaN where the mean error never reaches the offset */
double qph_dpi_timing_reference(int profile, int ted_offset) { return qph_timing_reference(profile, ted_offset); }

double qph_dpi_timing_pilot_mean(int profile, double phase) { return qph_timing_pilot_mean(profile, phase); }

double qph_dpi_timing_pulse_max(int profile) { return qph_timing_pulse_max(profile); }

#ifdef __cplusplus
}
#endif
