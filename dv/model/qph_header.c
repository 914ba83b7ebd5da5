/* Header message, CRC and PHS symbols */

#include <string.h>

#include "qph_model.h"

#define FIELD_STATE 0
#define FIELD_BLK_COUNT 3
#define FIELD_PHASE65 19
#define FIELD_TX_SET 26
#define FIELD_NEXT_SET 30
#define FIELD_COUNTDOWN 34
#define FIELD_OFFER_SET 38
#define FIELD_OFFER_TAPS 42
#define FIELD_LINK_QUALITY 266
#define FIELD_OFFER_VALID 274
#define FIELD_FALLBACK_REQ 275
#define FIELD_RX_UP 276

static uint8_t hscr_bits[QPH_HDR_SYMS];
static int hscr_ready;

static const uint8_t *header_scrambler(void) {
  if (!hscr_ready) {
    qph_lfsr_t lfsr;
    int i;
    qph_hscr_init(&lfsr);
    for (i = 0; i < QPH_HDR_SYMS; i++) hscr_bits[i] = (uint8_t)qph_lfsr_next(&lfsr);
    hscr_ready = 1;
  }
  return hscr_bits;
}

static void put_field(uint8_t *msg, int lsb, int width, int value) {
  int i;
  for (i = 0; i < width; i++) msg[lsb + i] = (uint8_t)((value >> i) & 1);
}

static int get_field(const uint8_t *msg, int lsb, int width) {
  int value = 0;
  int i;
  for (i = 0; i < width; i++) value |= (msg[lsb + i] & 1) << i;
  return value;
}

uint16_t qph_crc16(const uint8_t *bits, int count) {
  unsigned reg = QPH_CRC16_INIT;
  int i;

  for (i = 0; i < count; i++) {
    unsigned feedback = (bits[i] & 1u) ^ ((reg >> 15) & 1u);
    reg = (reg << 1) & 0xFFFFu;
    if (feedback) reg ^= QPH_CRC16_POLY;
  }
  return (uint16_t)reg;
}

void qph_hdr_pack(const qph_hdr_fields_t *fields, uint8_t msg[QPH_HDR_MSG_BITS]) {
  uint16_t crc;
  int i;

  /* Place the fields */
  memset(msg, 0, QPH_HDR_MSG_BITS);
  put_field(msg, FIELD_STATE, 3, fields->state);
  put_field(msg, FIELD_BLK_COUNT, 16, fields->blk_count);
  put_field(msg, FIELD_PHASE65, 7, fields->phase65);
  put_field(msg, FIELD_TX_SET, 4, fields->tx_set);
  put_field(msg, FIELD_NEXT_SET, 4, fields->next_set);
  put_field(msg, FIELD_COUNTDOWN, 4, fields->countdown);
  put_field(msg, FIELD_OFFER_SET, 4, fields->offer_set);
  for (i = 0; i < QPH_NUM_TAPS; i++)
    put_field(msg, FIELD_OFFER_TAPS + QPH_THP_TAP_W * i, QPH_THP_TAP_W, fields->offer_taps[i]);
  put_field(msg, FIELD_LINK_QUALITY, 8, fields->link_quality);
  put_field(msg, FIELD_OFFER_VALID, 1, fields->offer_valid);
  put_field(msg, FIELD_FALLBACK_REQ, 1, fields->fallback_req);
  put_field(msg, FIELD_RX_UP, 1, fields->rx_up);

  /* Append the CRC, register MSB first */
  crc = qph_crc16(msg, QPH_HDR_CRC_LSB);
  for (i = 0; i < 16; i++) msg[QPH_HDR_CRC_LSB + i] = (uint8_t)((crc >> (15 - i)) & 1);
}

int qph_hdr_unpack(const uint8_t msg[QPH_HDR_MSG_BITS], qph_hdr_fields_t *fields) {
  int i;

  memset(fields, 0, sizeof(*fields));
  fields->state = get_field(msg, FIELD_STATE, 3);
  fields->blk_count = get_field(msg, FIELD_BLK_COUNT, 16);
  fields->phase65 = get_field(msg, FIELD_PHASE65, 7);
  fields->tx_set = get_field(msg, FIELD_TX_SET, 4);
  fields->next_set = get_field(msg, FIELD_NEXT_SET, 4);
  fields->countdown = get_field(msg, FIELD_COUNTDOWN, 4);
  fields->offer_set = get_field(msg, FIELD_OFFER_SET, 4);
  for (i = 0; i < QPH_NUM_TAPS; i++)
    fields->offer_taps[i] = qph_wrap(get_field(msg, FIELD_OFFER_TAPS + QPH_THP_TAP_W * i, QPH_THP_TAP_W),
                                     QPH_THP_TAP_W);
  fields->link_quality = get_field(msg, FIELD_LINK_QUALITY, 8);
  fields->offer_valid = get_field(msg, FIELD_OFFER_VALID, 1);
  fields->fallback_req = get_field(msg, FIELD_FALLBACK_REQ, 1);
  fields->rx_up = get_field(msg, FIELD_RX_UP, 1);
  return qph_crc16(msg, QPH_HDR_MSG_BITS) == 0;
}

void qph_hdr_phs_bits(int k, const uint8_t msg[QPH_HDR_MSG_BITS], uint8_t line[QPH_HDR_CW_BITS]) {
  const uint8_t *scrambler = header_scrambler();
  uint8_t cw[QPH_HDR_CW_BITS];
  int i;

  qph_hdr_cw_encode(msg + QPH_HDR_INFO_BITS * k, cw);
  for (i = 0; i < QPH_HDR_CW_BITS; i++) line[i] = cw[i] ^ scrambler[QPH_HDR_CW_BITS * k + i];
}

void qph_hdr_encode(const uint8_t msg[QPH_HDR_MSG_BITS], int amp, int sym[QPH_HDR_SYMS]) {
  uint8_t line[QPH_HDR_CW_BITS];
  int k, i;

  for (k = 0; k < QPH_NUM_PHS; k++) {
    qph_hdr_phs_bits(k, msg, line);
    for (i = 0; i < QPH_HDR_CW_BITS; i++) sym[QPH_HDR_CW_BITS * k + i] = qph_pam2_level(line[i], amp);
  }
}

void qph_hdr_decode_phs(int k, const uint8_t line[QPH_HDR_CW_BITS], uint8_t msg[QPH_HDR_MSG_BITS],
                        qph_bch_result_t *res) {
  const uint8_t *scrambler = header_scrambler();
  uint8_t cw[QPH_HDR_CW_BITS];
  uint8_t out[QPH_HDR_CW_BITS];
  int i;

  for (i = 0; i < QPH_HDR_CW_BITS; i++) cw[i] = (line[i] & 1) ^ scrambler[QPH_HDR_CW_BITS * k + i];
  qph_hdr_cw_decode(cw, out, res);
  memcpy(msg + QPH_HDR_INFO_BITS * k, out, QPH_HDR_INFO_BITS);
}

void qph_hdr_decode(const int sym[QPH_HDR_SYMS], uint8_t msg[QPH_HDR_MSG_BITS], qph_hdr_status_t *status) {
  uint8_t line[QPH_HDR_CW_BITS];
  int k, i;

  memset(status, 0, sizeof(*status));
  for (k = 0; k < QPH_NUM_PHS; k++) {
    qph_bch_result_t res;
    for (i = 0; i < QPH_HDR_CW_BITS; i++) line[i] = sym[QPH_HDR_CW_BITS * k + i] < 0;
    qph_hdr_decode_phs(k, line, msg, &res);
    if (res.fail) status->fail_mask |= 1 << k;
    status->corrected += res.count;
  }
  status->crc_ok = qph_crc16(msg, QPH_HDR_MSG_BITS) == 0;
  status->valid = status->crc_ok && !status->fail_mask;
}
