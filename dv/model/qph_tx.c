/* Transmit block model */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "qph_model.h"

struct qph_tx {
  qph_tx_config_t cfg;
  int block_len;
  int64_t block;
  int index;
  int64_t next_start;
  int phase;

  qph_hdr_fields_t header;
  int hdr_sym[QPH_HDR_SYMS];
  uint8_t s1[QPH_PILOT_LEN];
  uint8_t s2[QPH_S2_BITS];

  int tx_set;
  int taps[QPH_NUM_TAPS];
  double taps_float[QPH_NUM_TAPS];
  int pending;
  int next_set;
  int next_taps[QPH_NUM_TAPS];
  double next_taps_float[QPH_NUM_TAPS];
  int64_t switch_block;
  int s1_only_blocks;
  int s1_only;

  qph_lfsr_t bscr;
  qph_lfsr_t sscr;
  qph_bch_enc_t bch;
  int point[2];
  int hist[QPH_NUM_TAPS];
  double hist_float[QPH_NUM_TAPS];

  qph_enc65_t enc;
  qph_fifo_t blocks_in;
  qph_blk65_t current;
  int current_bit;
  int trace_blocks;
  qph_fifo_t blocks_out;
};

void qph_tx_default_config(qph_tx_config_t *cfg, int cw_per_sb, int fixed) {
  memset(cfg, 0, sizeof(*cfg));
  cfg->cw_per_sb = cw_per_sb;
  cfg->fixed = fixed;
  cfg->pilot_amp = QPH_PILOT_AMP_DEFAULT;
  cfg->hdr_amp = QPH_HDR_AMP_DEFAULT;
  cfg->data_scale = QPH_DATA_SCALE_UNIT;
  cfg->header.state = QPH_LS_DATA;
}

qph_tx_t *qph_tx_create(const qph_tx_config_t *cfg) {
  qph_tx_t *tx = (qph_tx_t *)calloc(1, sizeof(qph_tx_t));

  if (!tx) abort();
  tx->cfg = *cfg;
  tx->block_len = qph_block_len(cfg->cw_per_sb);
  tx->header = cfg->header;
  tx->tx_set = cfg->tx_set & 15;
  memcpy(tx->taps, cfg->thp_taps, sizeof(tx->taps));
  memcpy(tx->taps_float, cfg->thp_taps_float, sizeof(tx->taps_float));
  qph_s1_bits(tx->s1);
  qph_s2_bits(tx->s2);
  qph_bch_init();
  qph_enc65_init(&tx->enc);
  qph_fifo_init(&tx->blocks_in, sizeof(qph_blk65_t));
  qph_fifo_init(&tx->blocks_out, sizeof(qph_blk65_t));

  /* Start the bit stream at the configured phase */
  tx->phase = cfg->phase65 % 65;
  tx->current_bit = tx->phase ? tx->phase : 65;
  tx->current.ctrl = -1;
  return tx;
}

void qph_tx_free(qph_tx_t *tx) {
  if (!tx) return;
  qph_enc65_free(&tx->enc);
  qph_fifo_free(&tx->blocks_in);
  qph_fifo_free(&tx->blocks_out);
  free(tx);
}

void qph_tx_push_byte(qph_tx_t *tx, int data, int en, int er) { qph_enc65_push(&tx->enc, data, en, er); }

void qph_tx_push_block(qph_tx_t *tx, const qph_blk65_t *blk) { qph_fifo_push(&tx->blocks_in, blk); }

size_t qph_tx_queued(const qph_tx_t *tx) { return qph_enc65_queued(&tx->enc) + 8 * qph_fifo_count(&tx->blocks_in); }

void qph_tx_announce(qph_tx_t *tx, int next_set, const int taps[QPH_NUM_TAPS], const double *taps_float,
                     int countdown) {
  tx->pending = 1;
  tx->next_set = next_set & 15;
  memcpy(tx->next_taps, taps, sizeof(tx->next_taps));
  if (taps_float)
    memcpy(tx->next_taps_float, taps_float, sizeof(tx->next_taps_float));
  else
    memset(tx->next_taps_float, 0, sizeof(tx->next_taps_float));
  tx->switch_block = tx->next_start + (countdown & 15);
}

/* Restart after a reset of the transmit domain alone. The first block is sent as in S1-only, the live THP set
   stays and a pending switch is dropped. The client bytes and the partial 65-bit block are flushed, and the
   block counter and the phase start again at 0. The S1-only block sends no payload but advances the phase, so
   block n after the restart starts at n times the phase step. */
void qph_tx_restart(qph_tx_t *tx) {
  qph_enc65_free(&tx->enc);
  qph_enc65_init(&tx->enc);
  qph_fifo_free(&tx->blocks_in);
  qph_fifo_init(&tx->blocks_in, sizeof(qph_blk65_t));
  tx->pending = 0;
  tx->index = 0;
  tx->block = 0;
  tx->next_start = 0;
  tx->cfg.blk_count = 0;
  tx->phase = 0;
  tx->current_bit = 65;
  tx->current.ctrl = -1;
  tx->s1_only_blocks = 1;
}

void qph_tx_set_header(qph_tx_t *tx, const qph_hdr_fields_t *fields) { tx->header = *fields; }

void qph_tx_trace_blocks(qph_tx_t *tx, int enable) { tx->trace_blocks = enable; }

int qph_tx_pull_block(qph_tx_t *tx, qph_blk65_t *blk) { return qph_fifo_pop(&tx->blocks_out, blk); }

int64_t qph_tx_block_index(const qph_tx_t *tx) { return tx->block; }

static int payload_bit(void *source) {
  qph_tx_t *tx = (qph_tx_t *)source;
  int bit;

  if (tx->current_bit >= 65 || tx->current.ctrl < 0) {
    if (!qph_fifo_pop(&tx->blocks_in, &tx->current)) qph_enc65_next(&tx->enc, &tx->current);
    if (tx->trace_blocks) qph_fifo_push(&tx->blocks_out, &tx->current);
    if (tx->current_bit >= 65) tx->current_bit = 0;
  }
  bit = qph_blk65_bit(&tx->current, tx->current_bit++);
  return bit ^ qph_lfsr_next(&tx->bscr);
}

static void start_block(qph_tx_t *tx) {
  qph_hdr_fields_t fields = tx->header;
  uint8_t msg[QPH_HDR_MSG_BITS];
  int phase_now = tx->current_bit % 65;

  /* Send a block as in S1-only after a restart */
  tx->s1_only = tx->s1_only_blocks > 0;
  if (tx->s1_only) {
    tx->s1_only_blocks--;
    tx->next_start = tx->block + 1;
    return;
  }

  /* Stop on a broken phase count, which no input can cause */
  if (phase_now != tx->phase) {
    fprintf(stderr, "qph_tx: 65-bit phase %d, expected %d\n", phase_now, tx->phase);
    abort();
  }

  /* Switch to the announced set */
  if (tx->pending && tx->block >= tx->switch_block) {
    tx->tx_set = tx->next_set;
    memcpy(tx->taps, tx->next_taps, sizeof(tx->taps));
    memcpy(tx->taps_float, tx->next_taps_float, sizeof(tx->taps_float));
    tx->pending = 0;
  }

  /* Build this block's header */
  fields.blk_count = (int)((tx->cfg.blk_count + tx->block) & 0xFFFF);
  fields.phase65 = (tx->phase + qph_phase65_step(tx->cfg.cw_per_sb)) % 65;
  fields.tx_set = tx->tx_set;
  if (tx->pending) {
    fields.next_set = tx->next_set;
    fields.countdown = (int)(tx->switch_block - tx->block);
  } else {
    fields.next_set = tx->tx_set;
    fields.countdown = 0;
  }
  qph_hdr_pack(&fields, msg);
  qph_hdr_encode(msg, tx->cfg.hdr_amp, tx->hdr_sym);

  /* Restart the scramblers */
  qph_bscr_init(&tx->bscr);
  qph_sscr_init(&tx->sscr);
  tx->next_start = tx->block + 1;
}

double qph_tx_pull(qph_tx_t *tx, qph_tx_sym_t *info) {
  qph_pos_t pos;
  double dac = 0.0;
  int enc_sym = 0, scr_bit = 0, thp_x = 0;
  double thp_x_float = 0.0;

  if (tx->index == 0) start_block(tx);
  qph_position(tx->cfg.cw_per_sb, tx->index, &pos);

  /* Send pilots, header symbols and guard zeros */
  if (tx->s1_only && pos.kind != QPH_SB_S1) {
    dac = 0.0;
  } else if (pos.kind != QPH_SB_DATA) {
    int active = pos.sym - QPH_GUARD_LEN;
    if (active >= 0 && active < QPH_PILOT_LEN) {
      if (pos.kind == QPH_SB_S1)
        dac = qph_pam2_level(tx->s1[active], tx->cfg.pilot_amp);
      else if (pos.kind == QPH_SB_S2)
        dac = qph_pam2_level(tx->s2[QPH_PILOT_LEN * pos.small_index + active], tx->cfg.pilot_amp);
      else
        dac = tx->hdr_sym[QPH_PILOT_LEN * pos.small_index + active];
    }
  } else {
    int v;

    /* Clear the precoder at every data sub-block */
    if (pos.sym == 0) {
      memset(tx->hist, 0, sizeof(tx->hist));
      memset(tx->hist_float, 0, sizeof(tx->hist_float));
    }

    /* Encode a point every other symbol */
    if (pos.cw_sym == 0) qph_bch_enc_reset(&tx->bch);
    if (!(pos.cw_sym & 1)) qph_mlcc_point(&tx->bch, pos.cw_sym / 2, payload_bit, tx, tx->point, NULL);
    enc_sym = tx->point[pos.cw_sym & 1];

    /* Scramble the sign, precode and scale */
    scr_bit = qph_lfsr_next(&tx->sscr);
    v = scr_bit ? -enc_sym : enc_sym;
    if (tx->cfg.fixed) {
      thp_x = qph_thp_step_fixed(tx->taps, tx->hist, v);
      dac = qph_data_scale(thp_x, tx->cfg.data_scale);
    } else {
      thp_x_float = qph_thp_step_float(tx->taps_float, tx->hist_float, v);
      dac = 16.0 * thp_x_float * tx->cfg.data_scale / (double)QPH_DATA_SCALE_UNIT;
    }
  }

  if (info) {
    info->block = tx->block;
    info->index = tx->index;
    info->pos = pos;
    info->dac = dac;
    info->enc_sym = enc_sym;
    info->scr_bit = scr_bit;
    info->thp_x = thp_x;
    info->thp_x_float = thp_x_float;
  }

  /* Advance the block position */
  if (++tx->index == tx->block_len) {
    tx->index = 0;
    tx->block++;
    tx->phase = (tx->phase + qph_phase65_step(tx->cfg.cw_per_sb)) % 65;

    /* Start the bit stream at the phase of the block after an S1-only one */
    if (tx->s1_only) {
      tx->current_bit = tx->phase ? tx->phase : 65;
      tx->current.ctrl = -1;
    }
  }
  return dac;
}
